// tb_fpu: self-checking bench of nj_fpu, written from the FPU chapter and nj_fp_pkg.
//
// Expected results and flags come from vector files that gen_vectors.py writes from
// softfloatpy (and from the RISC-V rules where SoftFloat has no function); the design is
// never consulted. Tests (+test=):
//   traffic  every vector of the +vec files, shuffled into one random mix of operations,
//            issued back to back or with random gaps, random output back-pressure and
//            stalls, unique tags, results checked by tag in any order, one per accept;
//            optionally one reset under traffic (+reset_at=N accepts), then fresh vectors.
//   perf     latency per operation class into an idle FPU, FMA and pipelined throughput,
//            a division behind an FMA stream (nj_fpu_tb_perf), all results checked.
// Plusargs: +vec=<file>[,<file>...] relative to the repository root (found from
// +bench_dir, which the runner passes, else +root=, else the working directory), +seed=N,
// +gap_pct, +gap_burst_pct, +bp_pct, +stall_pct, +reset_at, +fill=0|1, +shuffle=0|1,
// +max_vecs=N, +require_ooo=1 (at least one out-of-order completion must be seen).

`ifndef NJ_CFG_SEL
`define NJ_CFG_SEL 0
`endif

module tb_fpu;
  localparam nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::cfg_select(`NJ_CFG_SEL);
  localparam int unsigned MaxCycles = 4_000_000;

  logic clk;
  initial clk = 1'b0;
  always #5 clk = !clk;

  nj_fpu_tb_if fpu_if (.clk_i(clk));

  nj_fpu #(
      .Cfg(Cfg)
  ) i_dut (
      .clk_i      (clk),
      .rst_ni     (fpu_if.rst_n),
      // requests
      .in_valid_i (fpu_if.in_valid),
      .in_ready_o (fpu_if.in_ready),
      .in_req_i   (fpu_if.in_req),
      // late forwarding off: the FP subsystem bench exercises it
      .in_fwd_i   (3'b000),
      .in_fwd_mode_i('0),
      // results
      .out_valid_o(fpu_if.out_valid),
      .out_ready_i(fpu_if.out_ready),
      .out_rsp_o  (fpu_if.out_rsp),
      .out_strm_push_o(),
      .busy_o     (fpu_if.busy)
  );

  function automatic int unsigned plus_int(string name, int unsigned dflt);
    int unsigned v;
    if ($value$plusargs({name, "=%d"}, v)) return v;
    return dflt;
  endfunction

  task automatic finish_fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "tb_fpu: %s", reason);
  endtask

  // Fisher-Yates shuffle with the bench's seeded generator.
  function automatic void shuffle(ref nj_fpu_tb_vec q[$]);
    for (int i = q.size() - 1; i > 0; i--) begin
      int j;
      nj_fpu_tb_vec t;
      j = $urandom_range(0, i);
      t = q[i];
      q[i] = q[j];
      q[j] = t;
    end
  endfunction

  initial begin : main
    string test;
    string vec_list;
    string root;
    string bench_dir;
    string items[$];
    int unsigned seed;
    int unsigned max_vecs;
    nj_fpu_tb_vec vecs[$];
    nj_fpu_tb_scoreboard sb;
    nj_fpu_tb_agent agent;
    nj_fpu_tb_perf perf;
    string reason;
    int start;

    // a falling edge on rst_n, whatever its random initial value, so that the asynchronous
    // reset takes effect at once
    fpu_if.rst_n = 1'b1;
    fpu_if.in_valid = 1'b0;
    fpu_if.out_ready = 1'b0;
    #1;
    fpu_if.rst_n = 1'b0;
    seed = plus_int("seed", 1);
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test)) test = "traffic";
    if (!$value$plusargs("vec=%s", vec_list)) finish_fail("no +vec= vector files named");
    if ($value$plusargs("bench_dir=%s", bench_dir)) root = {bench_dir, "/../../.."};
    else if (!$value$plusargs("root=%s", root)) root = ".";
    $display("tb_fpu: configuration %0d (Flen %0d), test %s, seed %0d", `NJ_CFG_SEL, Cfg.Flen,
             test, seed);

    // vector files
    start = 0;
    for (int i = 0; i <= vec_list.len(); i++) begin
      if (i == vec_list.len() || vec_list[i] == ",") begin
        if (i > start) items.push_back(vec_list.substr(start, i - 1));
        start = i + 1;
      end
    end
    foreach (items[i]) begin
      int n;
      n = nj_fpu_tb_vec_reader::load({root, "/", items[i]}, items[i], vecs);
      if (n <= 0) finish_fail($sformatf("cannot read vector file %s/%s", root, items[i]));
      $display("tb_fpu: %0d vectors from %s", n, items[i]);
    end
    foreach (vecs[i]) begin
      if (Cfg.Flen == 32 && vecs[i].needs_flen64()) begin
        finish_fail($sformatf(
                    "vector %s needs FP64 datapaths, absent with Flen 32", vecs[i].describe()));
      end
    end
    if (plus_int("shuffle", 1) != 0) shuffle(vecs);
    max_vecs = plus_int("max_vecs", 0);
    while (max_vecs != 0 && vecs.size() > max_vecs) void'(vecs.pop_back());

    sb = new();
    agent = new(fpu_if, sb);
    agent.fill = plus_int("fill", 1) != 0;
    agent.reset_cycles(4);
    agent.idle(3);

    reason = "";
    if (test == "perf") begin
      perf = new(agent, sb);
      perf.per_class = plus_int("per_class", 8);
      perf.run(vecs);
      if (perf.failures != 0) reason = perf.first_failure;
    end else if (test == "traffic") begin
      agent.gap_pct = plus_int("gap_pct", 0);
      agent.gap_burst_pct = plus_int("gap_burst_pct", 0);
      agent.bp_pct = plus_int("bp_pct", 0);
      agent.stall_pct = plus_int("stall_pct", 0);
      agent.reset_at = plus_int("reset_at", 0);
      agent.run(vecs);
      if (agent.reset_at != 0 && !agent.reset_done)
        reason = "the reset under traffic did not happen";
      if (plus_int("require_ooo", 0) != 0 && sb.out_of_order == 0) begin
        reason = "no out-of-order completion was seen";
      end
    end else begin
      finish_fail({"unknown test ", test});
    end
    agent.idle(20);

    sb.report();
    $display("simulated %0d cycles", agent.cycle);
    if (sb.in_flight() != 0) reason = $sformatf("%0d operations never completed", sb.in_flight());
    if (sb.checked + sb.discarded != sb.issued) begin
      reason = $sformatf("%0d accepted, %0d results, %0d discarded by reset", sb.issued, sb.checked,
                         sb.discarded);
    end
    if (sb.protocol_errors != 0) begin
      reason =
          $sformatf("%0d protocol errors, first: %s", sb.protocol_errors, sb.first_protocol_error);
    end
    if (sb.errors != 0) begin
      reason = $sformatf(
          "%0d of %0d results differ from the reference, first: %s",
          sb.errors,
          sb.checked,
          sb.first_error
      );
    end
    if (reason != "") finish_fail(reason);
    $display("TEST PASSED");
    $finish;
  end

  initial begin : watchdog
    repeat (MaxCycles) @(posedge clk);
    $display("TEST FAILED: no end after %0d cycles", MaxCycles);
    $fatal(1, "tb_fpu: timeout");
  end
endmodule
