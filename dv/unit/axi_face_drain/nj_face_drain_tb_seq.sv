// nj_face_drain_tb_seq: the test of one parameter set of the nj_axi_face_drain bench. With
// active_i: power-on reset, then events of random traffic (knobs drawn anew each time)
// followed by a system reset request at a random time under traffic (at the rising or the
// falling edge), held 1 to 80 cycles, at times repeated right after the release; the
// system reset releases through the hold model once the drain is no longer busy. One event
// is a power-on reset under traffic, one a power-on reset during a busy drain. Then traffic
// after the last release until everything has completed, the checker's end check, the
// counts, and checks that the run drained something of every kind. Without active_i the
// set stays in power-on reset. Plusarg +drains=N: system reset requests (default 16).
`timescale 1ns / 1ps
module nj_face_drain_tb_seq #(
    parameter string       Name = "narrow",
    parameter int unsigned DataWidth = 64,
    parameter int unsigned MaxWrOpen = 4,
    parameter int unsigned MaxOpen = 8,
    parameter int unsigned DrainTimeout = 40000
) (
    input  logic                                      clk_i,
    input  logic                                      active_i,
    // resets
    output logic                                      por_no,
    output logic                                      ndm_req_o,
    input  logic                                      sys_rst_ni,
    input  logic                                      busy_i,
    // traffic
    output logic [nj_face_drain_tb_pkg::EpochBits-1:0] epoch_o,
    output logic                                      enable_o,
    output nj_face_drain_tb_pkg::mgr_knobs_t          mgr_knobs_o,
    output nj_face_drain_tb_pkg::sub_knobs_t          sub_knobs_o,
    input  logic                                      mgr_idle_i,
    input  logic                                      sub_idle_i,
    // end of the run
    output logic                                      end_o,
    output logic                                      done_o
);
  import nj_face_drain_tb_pkg::*;

  nj_tb_rand_pkg::nj_tb_rand rng;
  int unsigned               n_ndm;  // system reset requests issued in normal mode

  function automatic void set_knobs();
    mgr_knobs_t m;
    sub_knobs_t s;
    m.aw_pct = 8'(rng.urange(100, 15));
    m.w_pct = 8'(rng.urange(100, 15));
    m.ar_pct = 8'(rng.urange(100, 15));
    m.b_ready_pct = 8'(rng.chance(30) ? 100 : rng.urange(100, 10));
    m.r_ready_pct = 8'(rng.chance(30) ? 100 : rng.urange(100, 10));
    m.w_lead = rng.chance(50);
    m.aw_ahead = 8'(rng.chance(50) ? rng.urange(MaxOpen, 3) : rng.urange(2));
    // Slow address channels at times, so that an AW / AR is often presented at a switch.
    s.aw_pct = 8'(rng.chance(30) ? rng.urange(20, 5) : rng.urange(100, 20));
    s.w_pct = 8'(rng.urange(100, 20));
    s.ar_pct = 8'(rng.chance(30) ? rng.urange(20, 5) : rng.urange(100, 20));
    s.aw_wait_w = rng.chance(30);
    s.w_wait_aw = rng.chance(30);
    s.long_pct = 8'(rng.chance(50) ? rng.urange(10, 2) : 0);
    s.err_pct = 8'(rng.urange(20));
    s.gap_pct = 8'(rng.urange(30));
    mgr_knobs_o <= m;
    sub_knobs_o <= s;
  endfunction

  task automatic stop(string msg);
    err(msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1);
  endtask

  // Waits for the system reset's release (the hold model keeps it while busy_o).
  task automatic wait_release();
    int unsigned n;
    n = 0;
    while (!sys_rst_ni) begin
      @(posedge clk_i);
      n++;
      if (n == DrainTimeout) begin
        stop($sformatf(
             "%m: hang: system reset still held %0d cycles after the request ended (busy_o %b)",
             n,
             busy_i
             ));
      end
    end
  endtask

  task automatic assert_at_random_phase();
    if (rng.chance(40)) @(negedge clk_i);
    else @(posedge clk_i);
  endtask

  // A system reset request under traffic (the debugger's ndmreset), repeated at times.
  task automatic system_reset();
    do begin
      assert_at_random_phase();
      ndm_req_o <= 1'b1;
      n_ndm++;
      @(posedge clk_i);
      epoch_o <= epoch_o + 1'b1;
      repeat (rng.chance(60) ? rng.urange(3) : rng.urange(79, 4)) @(posedge clk_i);
      ndm_req_o <= 1'b0;
      wait_release();
      if (!rng.chance(15)) break;
      repeat (rng.urange(3)) @(posedge clk_i);
    end while (1'b1);
  endtask

  task automatic power_on_reset();
    assert_at_random_phase();
    por_no <= 1'b0;
    stats.por_resets++;
    @(posedge clk_i);
    epoch_o <= epoch_o + 1'b1;
    repeat (rng.urange(9)) @(posedge clk_i);
    por_no <= 1'b1;
    wait_release();
  endtask

  // A system reset request, then a power-on reset once the drain is busy.
  task automatic power_on_reset_in_drain();
    int unsigned n;
    assert_at_random_phase();
    ndm_req_o <= 1'b1;
    n_ndm++;
    @(posedge clk_i);
    epoch_o <= epoch_o + 1'b1;
    n = 0;
    while (!busy_i && (n < 50)) begin
      @(posedge clk_i);
      n++;
    end
    if (busy_i) stats.por_in_drain++;
    repeat (rng.urange(5)) @(posedge clk_i);
    assert_at_random_phase();
    por_no <= 1'b0;
    stats.por_resets++;
    @(posedge clk_i);
    epoch_o <= epoch_o + 1'b1;
    ndm_req_o <= 1'b0;
    repeat (rng.urange(9)) @(posedge clk_i);
    por_no <= 1'b1;
    wait_release();
  endtask

  task automatic require(longint unsigned count, string what);
    if (count == 0) err($sformatf("%m: %s: never happened in this run", what));
  endtask

  task automatic run();
    int unsigned n_events;
    int unsigned por_ev;
    int unsigned por_drain_ev;
    int unsigned idle;
    int unsigned waited;
    rng = new($sformatf("%m"));
    if (!$value$plusargs("drains=%d", n_events)) n_events = 16;
    stats = '{default: 0};
    errors = 0;
    n_ndm = 0;
    $display("axi_face_drain %s: DataWidth %0d MaxWrOpen %0d MaxOpen %0d, seed %0d", Name,
             DataWidth, MaxWrOpen, MaxOpen, nj_tb_rand_pkg::test_seed());
    set_knobs();
    repeat (rng.urange(8, 3)) @(posedge clk_i);
    por_no <= 1'b1;
    @(posedge clk_i);
    wait_release();
    por_ev = rng.urange(n_events / 2, 1);
    por_drain_ev = rng.urange(n_events, n_events / 2 + 1);
    for (int unsigned ev = 0; ev <= n_events; ev++) begin
      set_knobs();
      enable_o <= 1'b1;
      repeat (rng.urange(600, 30)) @(posedge clk_i);
      if (ev == por_ev) power_on_reset();
      else if (ev == por_drain_ev) power_on_reset_in_drain();
      else system_reset();
    end
    // Traffic after the last release, then everything completes.
    set_knobs();
    repeat (400) @(posedge clk_i);
    enable_o <= 1'b0;
    idle = 0;
    waited = 0;
    while (idle < 8) begin
      @(posedge clk_i);
      waited++;
      idle = (mgr_idle_i && sub_idle_i && sys_rst_ni && !busy_i) ? idle + 1 : 0;
      if (waited == DrainTimeout) stop($sformatf("%m: hang: traffic not complete at the end"));
    end
    end_o <= 1'b1;
    repeat (4) @(posedge clk_i);

    $display("axi_face_drain %s: passed in normal mode: AW %0d, W beats %0d, AR %0d, ", Name,
             stats.aw, stats.w_beats, stats.ar, "R beats %0d, B %0d", stats.r_beats, stats.b);
    $display("axi_face_drain %s: completed at the manager: writes %0d, reads %0d", Name,
             stats.m_wr_done, stats.m_rd_done);
    $display("axi_face_drain %s: drains %0d (busy %0d, requests %0d), ", Name, stats.drains,
             stats.drains_busy, n_ndm, "power-on resets %0d (%0d during a busy drain), ",
             stats.por_resets, stats.por_in_drain, "longest drain %0d cycles, busy %0d cycles",
             stats.max_drain, stats.busy_cycles);
    $display("axi_face_drain %s: open at the switches: ARs %0d, Bs %0d; ", Name,
             stats.open_ar_switch, stats.open_b_switch, "held AW %0d, AR %0d; ", stats.held_aw,
             stats.held_ar, "absorbed R beats %0d, Bs %0d", stats.abs_r, stats.abs_b);
    $display("axi_face_drain %s: owed W beats %0d in %0d bursts (%0d begun in normal mode), ",
             Name, stats.owed_beats, stats.owed_bursts, stats.partial_bursts,
             "W beats pending at a switch %0d", stats.w_pend_switch);
    $display("axi_face_drain %s: AW at MaxWrOpen %0d cycles, ", Name, stats.gate_closed,
             "W held back for its AWVALID %0d cycles, ", stats.w_held_back,
             "W beats ahead of their AW handshake %0d, ", stats.w_ahead_aw_hs,
             "manager W before its AW %0d cycles", stats.mgr_w_first);
    $display("axi_face_drain %s: handshakes after the last release %0d", Name,
             stats.txn_after_last);

    if (stats.drains != n_ndm) begin
      err($sformatf("%m: %0d drains seen for %0d system reset requests", stats.drains, n_ndm));
    end
    require(stats.drains_busy, "a busy drain");
    require(stats.held_aw, "an AW held into drain mode");
    require(stats.held_ar, "an AR held into drain mode");
    require(stats.abs_r, "an absorbed R beat");
    require(stats.abs_b, "an absorbed B");
    require(stats.owed_beats, "an owed W beat");
    require(stats.partial_bursts, "a W burst begun in normal mode and ended in drain mode");
    require(stats.w_pend_switch, "a W beat pending at the switch");
    require(stats.gate_closed, "an AW waiting at MaxWrOpen");
    require(stats.w_held_back, "a W beat held back for its AWVALID");
    require(stats.w_ahead_aw_hs, "a W beat ahead of its AW handshake");
    require(stats.por_resets, "a power-on reset under traffic");
    require(stats.por_in_drain, "a power-on reset during a busy drain");
    require(stats.m_wr_done, "a completed write");
    require(stats.m_rd_done, "a completed read");
    require(stats.txn_after_last, "traffic after the last release");
    done_o <= 1'b1;
  endtask

  initial begin : proc_test
    por_no = 1'b0;
    ndm_req_o = 1'b0;
    epoch_o = '0;
    enable_o = 1'b0;
    end_o = 1'b0;
    done_o = 1'b0;
    mgr_knobs_o = '0;
    sub_knobs_o = '0;
    @(posedge clk_i);
    if (active_i) run();
  end

endmodule
