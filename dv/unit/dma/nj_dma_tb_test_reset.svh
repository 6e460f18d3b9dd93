// Test reset: both resets asserted while transfers of both directions are running (AXI
// bursts and TCDM requests outstanding), three times: afterwards every register is at its
// reset value, idle_o is high, nothing is outstanding, and a new batch runs normally. The
// destinations of the interrupted transfers are left unknown.
task automatic test_reset();
  for (int unsigned r = 0; r < 3; r++) begin
    int unsigned len = TcdmBytes / 16;
    xs.delete();
    acc.delete();
    xs.push_back(mk(HostSet, desc(TcdmDst + r, ExtSrc + 32'h1000 * r + 1, len)));
    xs.push_back(mk(0, desc(ExtDst + 32'h10000 * r + 3, TcdmSrc + 7, len)));
    xs.push_back(mk(NumHarts - 1, desc(TcdmDst + len + 128, ExtSrc + 32'h8000 + 5, len, 2, 0, 64)));
    launch_all(1'b1);
    foreach (xs[i]) xs[i].abort_ok = 1'b1;
    account();
    repeat ($urandom_range(200, 20)) @(posedge clk);
    reset_dut(5 + $urandom_range(10));
    repeat (5) @(posedge clk);
    if (agent.busy() != 0) fail("AXI bursts outstanding after reset");
    check_reset_state();
    xs.delete();
    xs.push_back(mk(rand_port(), desc(TcdmDst + 3 * len, ExtSrc + 32'h9000, 500, 2, 600, 520)));
    xs.push_back(mk(rand_port(), desc(ExtDst + 32'h40000 + 32'h1000 * r, TcdmSrc + 33, 700)));
    run_batch(1'b1, $sformatf("after reset %0d", r));
  end
endtask
