// tb_common_pkg: failure report and seed handling shared by the common-cell tests.
//
// tb_fail prints the single failure line the regression looks for and stops the
// simulation with a non-zero exit code. tb_seed reads +seed=N (default 1); each test adds
// its own offset so that the tests draw independent streams from one run seed.
package tb_common_pkg;

  function automatic int unsigned tb_seed(int unsigned offset);
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    return seed * 32'd7919 + offset;
  endfunction

  function automatic int unsigned tb_cycles(int unsigned fallback);
    int unsigned cycles;
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = fallback;
    end
    return cycles;
  endfunction

  task automatic tb_fail(string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "%s", msg);
  endtask

  function automatic bit tb_chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

endpackage
