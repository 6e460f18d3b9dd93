// nj_sub_drain_tb_seq: the test of one parameter set of the nj_axi_sub_face_drain bench.
// With active_i: power-on reset, then events of random traffic (knobs drawn anew each
// time, at times a profile that fills the open limits) each ended by a drain request at a
// random time under traffic (at times with the traffic stopped and answered first), held
// 1 to 80 cycles and at times repeated right after the drain ends; drain mode ends through
// the reset-tree model once open_o has been low. Some events (at least one of each) are
// power-on resets instead: under traffic, or in a drain with transactions open. Then a
// throughput phase (the coupled manager: single-beat writes with AW and W together, no
// backpressure, a bridge model with ready always high and B at once) measured over
// PerfCycles cycles, which must reach PerfMin writes per cycle (PERF line); then traffic
// until everything has completed, the checker's end check, the counts, and checks that the
// run reached every scenario. Without active_i the set stays in power-on reset.
// Plusargs: +drains=N events (default 24).
`timescale 1ns / 1ps
module nj_sub_drain_tb_seq #(
    parameter string       Name = "dflt",
    parameter int unsigned IdWidth = 4,
    parameter int unsigned MaxRdOpen = 16,
    parameter int unsigned MaxWrOpen = 16,
    parameter int unsigned DrainBound = 30000
) (
    input  logic                            clk_i,
    input  logic                            active_i,
    // resets and drain
    output logic                            por_no,
    output logic                            drain_req_o,
    output nj_sub_drain_tb_pkg::rst_knobs_t rst_knobs_o,
    input  logic                            drain_i,
    input  logic                            open_i,
    // traffic
    output logic                            enable_o,
    output nj_sub_drain_tb_pkg::mgr_knobs_t mgr_knobs_o,
    output nj_sub_drain_tb_pkg::sub_knobs_t sub_knobs_o,
    input  logic                            mgr_idle_i,
    input  logic                            sub_idle_i,
    // end of the run
    output logic                            end_o,
    output logic                            done_o
);
  import nj_sub_drain_tb_pkg::*;

  localparam int unsigned PerfWarmup = 50;
  localparam int unsigned PerfCycles = 600;
  localparam real PerfMin = 0.95;

  nj_tb_rand_pkg::nj_tb_rand rng;
  int unsigned               n_req;   // drain requests issued
  logic                      drain_q;

  function automatic void set_knobs();
    mgr_knobs_t m;
    sub_knobs_t s;
    logic       fill;
    fill = rng.chance(35);
    m.aw_pct = 8'(rng.urange(100, 10));
    m.w_pct = 8'(rng.chance(30) ? 100 : rng.urange(100, 30));
    m.ar_pct = 8'(rng.urange(100, 10));
    m.b_ready_pct = 8'(rng.chance(30) ? 100 : rng.urange(100, 10));
    m.r_ready_pct = 8'(rng.chance(30) ? 100 : rng.urange(100, 10));
    m.w_lead = rng.chance(50);
    m.coupled = 1'b0;
    m.long_pct = 8'(rng.chance(50) ? rng.urange(8, 1) : 0);
    s.aw_pct = 8'(rng.urange(100, 20));
    s.w_pct = 8'(rng.urange(100, 30));
    s.ar_pct = 8'(rng.urange(100, 20));
    s.max_out = 8'(rng.urange(MaxRdOpen + MaxWrOpen + 4, 2));
    s.lat_max = 8'(rng.urange(40));
    s.long_pct = 8'(rng.chance(40) ? rng.urange(10, 1) : 0);
    s.err_pct = 8'(rng.chance(30) ? 0 : rng.urange(25, 1));
    s.gap_pct = 8'(rng.urange(40));
    s.junk = rng.chance(40);
    // Fill the open limits: many short bursts, answers slow or not taken for a while.
    if (fill) begin
      m.aw_pct = 8'(rng.urange(100, 60));
      m.ar_pct = 8'(rng.urange(100, 60));
      m.w_pct = 100;
      m.long_pct = 0;
      m.b_ready_pct = 8'(rng.urange(30, 5));
      m.r_ready_pct = 8'(rng.urange(30, 5));
      s.max_out = 8'(MaxRdOpen + MaxWrOpen + 4);
      s.aw_pct = 100;
      s.ar_pct = 100;
      s.w_pct = 100;
      s.lat_max = 8'(rng.urange(200, 60));
    end
    mgr_knobs_o <= m;
    sub_knobs_o <= s;
  endfunction

  function automatic void set_rst_knobs();
    rst_knobs_t k;
    k.rst_dly = 4'(rng.chance(30) ? 1 : rng.urange(12, 1));
    k.tail = 2'(rng.urange(3));
    rst_knobs_o <= k;
  endfunction

  task automatic stop(string msg);
    err(msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1);
  endtask

  task automatic at_random_phase();
    if (rng.chance(40)) @(negedge clk_i);
    else @(posedge clk_i);
  endtask

  // Waits until drain mode has ended.
  task automatic wait_drain_end();
    int unsigned n;
    n = 0;
    while (drain_i) begin
      @(posedge clk_i);
      n++;
      if (n == 2 * DrainBound) begin
        stop($sformatf(
             "%m: hang: drain mode %0d cycles after the request ended (open_o %b)", n, open_i));
      end
    end
  endtask

  // A drain request under traffic (at times with the traffic stopped and everything
  // answered first), repeated at times right after the drain.
  task automatic drain();
    if (rng.chance(10)) begin
      int unsigned n;
      enable_o <= 1'b0;
      n = 0;
      while (!mgr_idle_i || open_i) begin
        @(posedge clk_i);
        n++;
        if (n == 4 * DrainBound) stop($sformatf("%m: hang: traffic not complete"));
      end
      repeat (rng.urange(3)) @(posedge clk_i);
    end
    do begin
      set_rst_knobs();
      at_random_phase();
      drain_req_o <= 1'b1;
      n_req++;
      @(posedge clk_i);
      repeat (rng.chance(50) ? rng.urange(3) : rng.urange(79, 4)) @(posedge clk_i);
      drain_req_o <= 1'b0;
      @(posedge clk_i);
      wait_drain_end();
      if (!rng.chance(15)) break;
      repeat (rng.urange(3)) @(posedge clk_i);
    end while (1'b1);
  endtask

  task automatic power_on_reset();
    at_random_phase();
    if (open_i || !mgr_idle_i) stats.por_traffic++;
    if (open_i && drain_i) stats.por_in_drain++;
    por_no <= 1'b0;
    drain_req_o <= 1'b0;
    stats.por_resets++;
    repeat (rng.urange(10, 1)) @(posedge clk_i);
    @(negedge clk_i);
    por_no <= 1'b1;
  endtask

  // A drain request, then a power-on reset in drain mode with something open.
  task automatic power_on_reset_in_drain();
    int unsigned n;
    set_rst_knobs();
    at_random_phase();
    drain_req_o <= 1'b1;
    n_req++;
    n = 0;
    do begin
      @(posedge clk_i);
      n++;
    end while (!(drain_i && open_i) && (n < 100));
    repeat (rng.urange(5)) @(posedge clk_i);
    power_on_reset();
  endtask

  // Stops the traffic and waits until everything is answered.
  task automatic quiesce(string what);
    int unsigned n;
    enable_o <= 1'b0;
    n = 0;
    while (!mgr_idle_i || !sub_idle_i || open_i || drain_i) begin
      @(posedge clk_i);
      n++;
      if (n == 4 * DrainBound) stop($sformatf("%m: hang: traffic not complete before %s", what));
    end
    repeat (2) @(posedge clk_i);
  endtask

  // Throughput: the coupled manager, no backpressure on either side, B at once.
  task automatic perf_phase();
    mgr_knobs_t m;
    sub_knobs_t s;
    real wr_rate;
    real w_rate;
    real br_rate;
    real b_rate;
    real rate;
    quiesce("the throughput phase");
    m = '0;
    m.aw_pct = 100;
    m.w_pct = 100;
    m.b_ready_pct = 100;
    m.r_ready_pct = 100;
    m.coupled = 1'b1;
    s = '0;
    s.aw_pct = 100;
    s.w_pct = 100;
    s.ar_pct = 100;
    s.max_out = 8'hff;
    mgr_knobs_o <= m;
    sub_knobs_o <= s;
    @(posedge clk_i);
    enable_o <= 1'b1;
    repeat (PerfWarmup) @(posedge clk_i);
    @(negedge clk_i);
    perf_on = 1'b1;
    repeat (PerfCycles) @(posedge clk_i);
    @(negedge clk_i);
    perf_on = 1'b0;
    quiesce("the end of the throughput phase");
    wr_rate = real'(stats.perf_aw) / real'(stats.perf_cycles);
    w_rate = real'(stats.perf_w) / real'(stats.perf_cycles);
    br_rate = real'(stats.perf_bridge_w) / real'(stats.perf_cycles);
    b_rate = real'(stats.perf_b) / real'(stats.perf_cycles);
    rate = wr_rate;
    if (w_rate < rate) rate = w_rate;
    if (br_rate < rate) rate = br_rate;
    if (b_rate < rate) rate = b_rate;
    $display("PERF axi_sub_face_drain %s: %.3f writes/cycle over %0d cycles (AW %.3f, ", Name,
             rate, stats.perf_cycles, wr_rate, "SoC W %.3f, bridge W %.3f, B %.3f; min %.2f)",
             w_rate, br_rate, b_rate, PerfMin);
    if (rate < PerfMin) begin
      err($sformatf("%m: %.3f writes per cycle with a coupled manager, below %.2f", rate, PerfMin));
    end
  endtask

  task automatic require(longint unsigned count, string what);
    if (count == 0) err($sformatf("%m: %s: never happened in this run", what));
  endtask

  task automatic report();
    $display("axi_sub_face_drain %s: passed in normal mode: AR %0d, R beats %0d, ", Name, stats.ar,
             stats.r_beats, "AW %0d, W beats %0d, B %0d; ", stats.aw, stats.w_beats, stats.b,
             "SLVERR/DECERR passed: B %0d, R beats %0d", stats.b_err_pass, stats.r_err_pass);
    $display("axi_sub_face_drain %s: answered at the manager: reads %0d, writes %0d, ", Name,
             stats.rd_done, stats.wr_done, "256-beat bursts %0d, R beats data-checked %0d",
             stats.long_bursts, stats.r_data_checked);
    $display("axi_sub_face_drain %s: drains %0d (requests %0d, nothing open %0d, ", Name,
             stats.drains, n_req, stats.drains_idle, "random bridge outputs %0d), ",
             stats.junk_drains, "longest %0d cycles (bound %0d)", stats.max_drain, DrainBound);
    $display("axi_sub_face_drain %s: drains entered with: reads open %0d, writes open %0d, ", Name,
             stats.drains_rd_open, stats.drains_wr_open, "W owed %0d, W burst begun %0d, ",
             stats.drains_w_owed, stats.drains_w_part, "W beat waiting for its AW %0d, ",
             stats.drains_w_reg_wait, "R burst begun %0d, ", stats.drains_r_part,
             "held B %0d, held R %0d", stats.drains_b_held, stats.drains_r_held,
             ", at an open limit %0d", stats.drains_limit);
    $display("axi_sub_face_drain %s: drain answers: B %0d (SLVERR %0d), R beats %0d ", Name,
             stats.drain_b, stats.drain_b_err, stats.drain_r, "(SLVERR %0d), W beats dropped %0d",
             stats.drain_r_err, stats.drain_w);
    $display("axi_sub_face_drain %s: gates: AR at MaxRdOpen %0d cycles, AW at MaxWrOpen %0d ",
             Name, stats.ar_gate, stats.aw_gate, "cycles, W waiting for its AW %0d cycles, ",
             stats.w_wait, "manager W before its AW handshake %0d cycles", stats.mgr_w_first);
    $display("axi_sub_face_drain %s: W register: beats taken before their AW handshake %0d ", Name,
             stats.w_ahead, "(in drain mode %0d), in its cycle %0d; ", stats.w_ahead_drain,
             stats.w_with_aw, "drains ended with a beat in it %0d, forwarded after the release %0d",
             stats.w_reg_after_drain, stats.w_carried, ", of their words read back %0d",
             stats.r_carried_checked);
    $display("axi_sub_face_drain %s: power-on resets %0d (under traffic %0d, in drain %0d)", Name,
             stats.por_resets, stats.por_traffic, stats.por_in_drain);
  endtask

  task automatic run();
    int unsigned n_events;
    int unsigned por_ev;
    int unsigned por_drain_ev;
    int unsigned idle;
    int unsigned waited;
    rng = new($sformatf("%m"));
    if (!$value$plusargs("drains=%d", n_events)) n_events = 24;
    stats = '{default: 0};
    perf_on = 1'b0;
    errors = 0;
    n_req = 0;
    $display("axi_sub_face_drain %s: IdWidth %0d MaxRdOpen %0d MaxWrOpen %0d, seed %0d", Name,
             IdWidth, MaxRdOpen, MaxWrOpen, nj_tb_rand_pkg::test_seed());
    set_knobs();
    set_rst_knobs();
    repeat (rng.urange(8, 3)) @(posedge clk_i);
    @(negedge clk_i);
    por_no <= 1'b1;
    por_ev = rng.urange(n_events / 2, 1);
    por_drain_ev = rng.urange(n_events, n_events / 2 + 1);
    for (int unsigned ev = 0; ev <= n_events; ev++) begin
      set_knobs();
      enable_o <= 1'b1;
      repeat (rng.urange(2500, 100)) @(posedge clk_i);
      if ((ev == por_ev) || rng.chance(3)) power_on_reset();
      else if ((ev == por_drain_ev) || rng.chance(3)) power_on_reset_in_drain();
      else drain();
    end
    perf_phase();
    // Traffic after the last drain, then everything completes.
    set_knobs();
    enable_o <= 1'b1;
    repeat (500) @(posedge clk_i);
    enable_o <= 1'b0;
    idle = 0;
    waited = 0;
    while (idle < 8) begin
      @(posedge clk_i);
      waited++;
      idle = (mgr_idle_i && sub_idle_i && !drain_i && !open_i) ? idle + 1 : 0;
      if (waited == 4 * DrainBound) stop($sformatf("%m: hang: traffic not complete at the end"));
    end
    end_o <= 1'b1;
    repeat (4) @(posedge clk_i);
    report();
    require(stats.rd_done, "a read answered");
    require(stats.wr_done, "a write answered");
    require(stats.r_data_checked, "an R beat compared with the memory");
    require(stats.long_bursts, "a 256-beat burst answered");
    require(stats.b_err_pass, "an error B passed from the bridge");
    require(stats.r_err_pass, "an error R beat passed from the bridge");
    require(stats.drains_rd_open, "a drain entered with a read open");
    require(stats.drains_wr_open, "a drain entered with a write open");
    require(stats.drains_w_owed, "a drain entered with W beats owed");
    require(stats.drains_w_part, "a drain entered with a W burst begun");
    require(stats.drains_w_reg_wait, "a drain entered with a W beat waiting for its AW");
    require(stats.w_ahead, "a W beat taken before its AW handshake");
    require(stats.w_ahead_drain, "a W beat taken in drain mode before its AW handshake");
    require(stats.w_carried, "a W beat carried over a drain, forwarded after the release");
    require(stats.r_carried_checked, "a word of a carried-over W beat read back and compared");
    require(stats.drains_r_part, "a drain entered with an R burst begun");
    require(stats.drains_b_held, "a drain entered with a B held");
    require(stats.drains_r_held, "a drain entered with an R beat held");
    require(stats.drains_idle, "a drain with nothing open");
    require(stats.drains_limit, "a drain entered at an open limit");
    require(stats.drain_b_err, "a SLVERR B made in drain mode");
    require(stats.drain_r_err, "a SLVERR R beat made in drain mode");
    require(stats.drain_w, "a W beat dropped in drain mode");
    require(stats.junk_drains, "a drain with random bridge outputs");
    require(stats.ar_gate, "an AR waiting at MaxRdOpen");
    require(stats.aw_gate, "an AW waiting at MaxWrOpen");
    require(stats.w_wait, "a W beat waiting for its AW handshake");
    require(stats.mgr_w_first, "a W beat presented before its AW handshake");
    require(stats.por_traffic, "a power-on reset under traffic");
    require(stats.por_in_drain, "a power-on reset in a drain with something open");
    done_o <= 1'b1;
  endtask

  initial begin : proc_test
    por_no = 1'b0;
    drain_req_o = 1'b0;
    rst_knobs_o = '0;
    enable_o = 1'b0;
    end_o = 1'b0;
    done_o = 1'b0;
    mgr_knobs_o = '0;
    sub_knobs_o = '0;
    @(posedge clk_i);
    if (active_i) run();
  end

  // Drains with random bridge outputs, counted at their first cycle.
  always @(posedge clk_i) begin : proc_count
    if (active_i && drain_i && !drain_q && sub_knobs_o.junk) stats.junk_drains++;
    drain_q <= drain_i;
  end

endmodule
