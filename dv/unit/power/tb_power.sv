// tb_power: unit bench of the power controller (rtl/power), written from the power chapter
// and the AMBA Low Power Interface Specification, Q-Channel interface.
//
// DUT: nj_power with nj_power_host_gate between the host slave's CDC bridge
// (nj_axi_cdc_bridge, SoC face driven by a bench AXI manager in the SoC clock domain) and a
// bench AXI subordinate memory; three more watched AXI ports carry random traffic between
// bench managers and subordinates (random backpressure and latency). Hart status, DMA idle,
// DMI pending, interrupt lines and QCH_TIMEOUT are bench inputs. Clocks: cluster 500 MHz,
// SoC 400 MHz, edges never coincide; inputs change at a falling edge of their clock.
// Checks: every cycle the design's QACCEPTn, QDENY, stops, denial event, gate state and host
// waiting flag against the reference model nj_power_tb_ref, and during reset their reset
// values (STOPPED: QACCEPTn and QDENY low, stops high, gate closed); latencies of the chapter
// (accept 6, exit 4 also out of reset, timeout denial timeout + 6, QDENY fall 3, counted
// from the edge at which the synchronizer samples QREQn as cycle 1); QACTIVE rules in the
// SoC domain; no
// watched transaction outstanding at an accept; host data after held accesses; the
// Q-channel monitor of dv/agents/qch; the bound checkers of dv/assert/power; the host
// bridge's checker (nj_axi_cdc_bridge_checker).
// mtime: rtc_i toggles with random half periods of 8 to 20 ns in every test; mtime_o is
// checked against the bench's count of rising edges (within the chapter's latency) and the
// timer term of QACTIVE against that count and the bench's mtimecmp_min_i. The system
// resets (sys_rst_n, soc_sys_rst_n: the bench's ndmreset request through two flops per
// domain) reset the host bridge, the gate and the ports' bench models, as in the cluster.
// Tests (+test=): accept_deny, gate_enables, quiet_window, reset_idle, reset_stopped,
// ndmreset, timer (one file each). The reset tree's inputs (sys_rst_held_i,
// soc_face_hold_i) are held low (the cluster's benches drive them).
// Plusargs: +seed=, +bp= (ready percent of the subordinates), +lat= (maximum response
// latency), +iters= (random rounds). Every random source (each bench model, the test
// sequence) draws from a generator of its own, seeded from +seed= and its name
// (nj_tb_rand_pkg), so a test's rounds do not depend on the build (RTL or netlist).
// With NJ_TB_PORTS_ONLY (dv/unit/power_ports, also the routed netlist's smoke bench) the
// core complex is left out (hart status from the bench only; no gate_enables) and the three
// other watched ports' subordinates answer SLVERR in the upper half of their windows.
`timescale 1ns / 1ps
`ifndef NJ_CFG_SEL
`define NJ_CFG_SEL 0
`endif
module tb_power;
  import nj_pkg::*;

  localparam nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::cfg_select(`NJ_CFG_SEL);
  localparam int unsigned N = Cfg.NumHarts;
  localparam int unsigned NumMon = 4;
  localparam logic [31:0] HostBase = 32'h1000_0000;
  // The hart whose status the directed tests change.
  localparam int unsigned TestHart = (N > 3) ? 3 : N - 1;
`ifdef NJ_TB_PORTS_ONLY
  localparam bit ErrResp = 1'b1;
`else
  localparam bit ErrResp = 1'b0;
`endif

  localparam int StRun = 0;
  localparam int StRequest = 1;
  localparam int StStopped = 2;
  localparam int StExit = 3;
  localparam int StDenied = 4;
  localparam int StContinue = 5;

  // ---------------------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------------------
  logic clk;
  logic clk_free;
  logic clk_run;
  logic clk_run_q;
  logic soc_clk;
  logic rst_n;
  logic soc_rst_n;
  initial clk_free = 1'b0;
  always #1 clk_free = !clk_free;
  // The SoC's clock gate of the cluster clock: clk_run applied at a falling edge of clk_free.
  initial clk_run = 1'b1;
  initial clk_run_q = 1'b1;
  always @(negedge clk_free) clk_run_q <= clk_run;
  assign clk = clk_free && clk_run_q;
  initial begin
    soc_clk = 1'b0;
    #0.3;
    forever #1.25 soc_clk = !soc_clk;
  end

  // System resets: the power-on reset, or the bench's ndmreset request (a cluster-domain
  // level) through two flops of each domain (the cluster's nj_rst_sync request inputs).
  logic ndm_req;
  logic [1:0] ndm_clk_q;
  logic [1:0] ndm_soc_q;
  logic sys_rst_n;
  logic soc_sys_rst_n;
  initial ndm_req = 1'b0;
  initial ndm_clk_q = '0;
  initial ndm_soc_q = '0;
  always @(posedge clk) ndm_clk_q <= {ndm_clk_q[0], ndm_req};
  always @(posedge soc_clk) ndm_soc_q <= {ndm_soc_q[0], ndm_req};
  assign sys_rst_n = rst_n && !ndm_clk_q[1];
  assign soc_sys_rst_n = soc_rst_n && !ndm_soc_q[1];

  // Real-time clock: random half periods of 8 to 20 ns (at most a quarter of the SoC clock).
  logic rtc;
  logic rtc_run;
  initial rtc = 1'b0;
  initial rtc_run = 1'b1;
  initial begin : proc_rtc
    nj_tb_rand_pkg::nj_tb_rand rng_rtc;
    rng_rtc = new("tb_power.rtc");
    forever begin
      #(1ns * (8 + rng_rtc.urange(12)));
      if (rtc_run) rtc = !rtc;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Bench inputs
  // ---------------------------------------------------------------------------------------
  logic                      qreqn;
  nj_hart_status_t [N-1:0]   hart_status;
  logic                      dma_idle;
  logic                      dmi_pending;
  logic                      soc_dmi_pending;
  logic            [N-1:0]   irq_ext;
  logic            [15:0]    timeout;
  logic            [63:0]    mtimecmp_min;
  logic                      mtimecmp_settling;
  int unsigned               bp_pct;
  int unsigned               lat_max;
  logic            [NumMon-1:1] port_rand_en;
  logic                      host_rand_en;
  // The test sequence's random draws.
  nj_tb_rand_pkg::nj_tb_rand rng_test;

  // ---------------------------------------------------------------------------------------
  // DUT and its surroundings
  // ---------------------------------------------------------------------------------------
  nj_axi_req_t soc_host_req;
  nj_axi_rsp_t soc_host_rsp;
  nj_axi_req_t host_up_req;
  nj_axi_rsp_t host_up_rsp;
  nj_axi_req_t host_dn_req;
  nj_axi_rsp_t host_dn_rsp;
  nj_axi_req_t [NumMon-1:0] mon_req;
  nj_axi_rsp_t [NumMon-1:0] mon_rsp;
  logic qacceptn;
  logic qdeny;
  logic qactive;
  logic host_stop;
  logic dma_launch_stop;
  logic evt_deny;
  logic host_closed;
  logic host_waiting;
  logic [63:0] mtime;

  nj_power #(
      .Cfg      (Cfg),
      .NumAxiMon(NumMon)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .sys_rst_ni       (sys_rst_n),
      .soc_clk_i        (soc_clk),
      .soc_rst_ni       (soc_rst_n),
      .soc_sys_rst_ni   (soc_sys_rst_n),
      .qreqn_i          (qreqn),
      .qacceptn_o       (qacceptn),
      .qdeny_o          (qdeny),
      .qactive_o        (qactive),
      .hart_status_i    (hart_status),
      .dma_idle_i       (dma_idle),
      .sys_rst_held_i   (1'b0),
      .axi_req_i        (mon_req),
      .axi_rsp_i        (mon_rsp),
      .host_closed_i    (host_closed),
      .host_waiting_i   (host_waiting),
      .dmi_pending_i    (dmi_pending),
      .timeout_i        (timeout),
      .soc_host_req_i   (soc_host_req),
      .soc_host_rsp_i   (soc_host_rsp),
      .soc_dmi_pending_i(soc_dmi_pending),
      .soc_face_hold_i  (1'b0),
      .irq_ext_i        (irq_ext),
      .rtc_i            (rtc),
      .mtimecmp_min_i   (mtimecmp_min),
      .mtimecmp_settling_i(mtimecmp_settling),
      .mtime_o          (mtime),
      .host_stop_o      (host_stop),
      .dma_launch_stop_o(dma_launch_stop),
      .evt_deny_o       (evt_deny)
  );

  nj_power_host_gate u_gate (
      .clk_i    (clk),
      .rst_ni   (sys_rst_n),
      .stop_i   (host_stop),
      .closed_o (host_closed),
      .waiting_o(host_waiting),
      .up_req_i (host_up_req),
      .up_rsp_o (host_up_rsp),
      .dn_req_o (host_dn_req),
      .dn_rsp_i (host_dn_rsp)
  );

  nj_axi_cdc_bridge #(
      .Depth (HostCdcDepth),
      .RDepth(HostCdcRDepth)
  ) u_host_bridge (
      .src_clk_i (soc_clk),
      .src_rst_ni(soc_sys_rst_n),
      .src_req_i (soc_host_req),
      .src_rsp_o (soc_host_rsp),
      .dst_clk_i (clk),
      .dst_rst_ni(sys_rst_n),
      .dst_req_o (host_up_req),
      .dst_rsp_i (host_up_rsp)
  );

  // The bridge's checker (no drain on either face).
  nj_axi_cdc_bridge_checker u_host_bridge_checker (
      .src_clk_i  (soc_clk),
      .src_rst_ni (soc_sys_rst_n),
      .src_req_i  (soc_host_req),
      .src_rsp_i  (soc_host_rsp),
      .src_drain_i(1'b0),
      .dst_clk_i  (clk),
      .dst_rst_ni (sys_rst_n),
      .dst_req_i  (host_up_req),
      .dst_rsp_i  (host_up_rsp),
      .dst_drain_i(1'b0)
  );

  // Host manager (SoC domain) and the memory behind the gate.
  logic                 host_cmd_valid;
  logic                 host_cmd_write;
  logic        [31:0]   host_cmd_addr;
  logic        [63:0]   host_cmd_wdata;
  logic                 host_cmd_done;
  logic        [63:0]   host_cmd_rdata;
  nj_axi_resp_e         host_cmd_resp;
  int unsigned          host_outstanding;

  nj_power_tb_axi_mgr u_host_mgr (
      .clk_i        (soc_clk),
      .rst_ni       (soc_sys_rst_n),
      .rand_en_i    (host_rand_en),
      .addr_base_i  (HostBase + 32'h100),
      .issue_pct_i  (10),
      .bp_pct_i     (bp_pct),
      .cmd_valid_i  (host_cmd_valid),
      .cmd_write_i  (host_cmd_write),
      .cmd_addr_i   (host_cmd_addr),
      .cmd_wdata_i  (host_cmd_wdata),
      .cmd_done_o   (host_cmd_done),
      .cmd_rdata_o  (host_cmd_rdata),
      .cmd_resp_o   (host_cmd_resp),
      .req_o        (soc_host_req),
      .rsp_i        (soc_host_rsp),
      .outstanding_o(host_outstanding)
  );

  // host_ar_hold stalls the host memory's AR channel (AR ready low towards the gate, AR
  // valid hidden from the memory), as the interconnect stalls a host AR queued behind a
  // LAUNCH read that the DMA launch stop holds. host_b_hold withholds the memory's B (a
  // write stays outstanding on the watched port).
  logic        host_ar_hold;
  logic        host_b_hold;
  nj_axi_req_t host_sub_req;
  nj_axi_rsp_t host_sub_rsp;
  always_comb begin
    host_sub_req          = host_dn_req;
    host_sub_req.ar_valid = host_dn_req.ar_valid && !host_ar_hold;
    host_sub_req.b_ready  = host_dn_req.b_ready && !host_b_hold;
    host_dn_rsp           = host_sub_rsp;
    host_dn_rsp.ar_ready  = host_sub_rsp.ar_ready && !host_ar_hold;
    host_dn_rsp.b_valid   = host_sub_rsp.b_valid && !host_b_hold;
  end

  nj_power_tb_axi_sub u_host_sub (
      .clk_i      (clk),
      .rst_ni     (sys_rst_n),
      .ready_pct_i(100 - bp_pct),
      .lat_max_i  (lat_max),
      .req_i      (host_sub_req),
      .rsp_o      (host_sub_rsp)
  );

  assign mon_req[0] = host_dn_req;
  assign mon_rsp[0] = host_dn_rsp;

  // The other watched ports (refill, cores' external accesses, narrow master), each with
  // random traffic and one directed access at a time (port_cmd_*, held until done).
  // port_rsp_hold withholds a port's B and R (its transactions stay outstanding).
  int unsigned port_outstanding[NumMon];
  logic [NumMon-1:1] port_cmd_valid;
  logic [NumMon-1:1] port_cmd_write;
  logic [NumMon-1:1] port_cmd_done;
  logic [NumMon-1:1] port_rsp_hold;
  for (genvar m = 1; m < NumMon; m++) begin : gen_port
    logic [63:0] unused_rdata;
    nj_axi_resp_e unused_resp;
    nj_axi_req_t mgr_req;
    nj_axi_rsp_t mgr_rsp;
    nj_axi_req_t sub_req;
    nj_axi_rsp_t sub_rsp;
    always_comb begin
      sub_req         = mgr_req;
      sub_req.b_ready = mgr_req.b_ready && !port_rsp_hold[m];
      sub_req.r_ready = mgr_req.r_ready && !port_rsp_hold[m];
      mgr_rsp         = sub_rsp;
      mgr_rsp.b_valid = sub_rsp.b_valid && !port_rsp_hold[m];
      mgr_rsp.r_valid = sub_rsp.r_valid && !port_rsp_hold[m];
      mon_req[m]      = mgr_req;
      mon_rsp[m]      = mgr_rsp;
    end
    nj_power_tb_axi_mgr u_mgr (
        .clk_i        (clk),
        .rst_ni       (sys_rst_n),
        .rand_en_i    (port_rand_en[m]),
        .addr_base_i  (32'h2000_0000 + 32'(m) * 32'h1000),
        .issue_pct_i  (15),
        .bp_pct_i     (bp_pct),
        .cmd_valid_i  (port_cmd_valid[m]),
        .cmd_write_i  (port_cmd_write[m]),
        .cmd_addr_i   (32'h2000_0000 + 32'(m) * 32'h1000),
        .cmd_wdata_i  (64'h0123_4567_0000_0000 + 64'(m)),
        .cmd_done_o   (port_cmd_done[m]),
        .cmd_rdata_o  (unused_rdata),
        .cmd_resp_o   (unused_resp),
        .req_o        (mgr_req),
        .rsp_i        (mgr_rsp),
        .outstanding_o(port_outstanding[m])
    );
    nj_power_tb_axi_sub #(
        .ErrUpper(ErrResp)
    ) u_sub (
        .clk_i      (clk),
        .rst_ni     (sys_rst_n),
        .ready_pct_i(100 - bp_pct),
        .lat_max_i  (lat_max),
        .req_i      (sub_req),
        .rsp_o      (sub_rsp)
    );
    nj_axi_protocol_checker u_port_checker (
        .clk_i (clk),
        .rst_ni(sys_rst_n),
        .req_i (mgr_req),
        .rsp_i (mgr_rsp)
    );
  end

  nj_axi_protocol_checker u_soc_host_checker (
      .clk_i (soc_clk),
      .rst_ni(soc_sys_rst_n),
      .req_i (soc_host_req),
      .rsp_i (soc_host_rsp)
  );
  nj_axi_protocol_checker u_host_dn_checker (
      .clk_i (clk),
      .rst_ni(sys_rst_n),
      .req_i (host_dn_req),
      .rsp_i (host_dn_rsp)
  );

  // One core complex of the bench's configuration for the clock-gate enables
  // (power_gate_enables).
  logic cc_run;
  logic cc_msip;
  logic cc_status_to_power;
  nj_hart_status_t cc_status;
  int unsigned cc_marker;
  longint unsigned cc_marker_cnt;
  longint unsigned cc_core_edges;
  longint unsigned cc_fpu_edges;
  longint unsigned cc_stream_edges;
  logic cc_proto_err;

`ifdef NJ_TB_PORTS_ONLY
  assign cc_status       = '0;
  assign cc_marker       = 0;
  assign cc_marker_cnt   = 0;
  assign cc_core_edges   = 0;
  assign cc_fpu_edges    = 0;
  assign cc_stream_edges = 0;
  assign cc_proto_err    = 1'b0;
`else
  nj_power_tb_cc #(
      .Cfg(Cfg)
  ) u_cc_env (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .bp_pct_i      (bp_pct),
      .lat_max_i     (lat_max),
      .run_i         (cc_run),
      .msip_i        (cc_msip),
      .hart_status_o (cc_status),
      .marker_o      (cc_marker),
      .marker_cnt_o  (cc_marker_cnt),
      .core_edges_o  (cc_core_edges),
      .fpu_edges_o   (cc_fpu_edges),
      .stream_edges_o(cc_stream_edges),
      .proto_err_o   (cc_proto_err)
  );
`endif

  // With cc_status_to_power the core complex's status is hart 0's status at nj_power.
  always @(negedge clk) begin
    if (cc_status_to_power) hart_status[0] = cc_status;
  end

  // ---------------------------------------------------------------------------------------
  // Reference model and Q-channel monitor
  // ---------------------------------------------------------------------------------------
  logic exp_qacceptn;
  logic exp_qdeny;
  logic exp_stop;
  logic exp_evt_deny;
  logic exp_aw_block;
  logic exp_ar_block;
  logic exp_closed;
  logic exp_waiting;
  logic exp_busy;
  logic exp_quiet;
  logic exp_ports_idle;
  int   exp_state;
  logic exp_deny_by_activity;
  logic exp_qreqn_sampled;

  nj_power_tb_ref #(
      .NumHarts(N),
      .NumPorts(NumMon)
  ) u_ref (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .sys_rst_ni        (sys_rst_n),
      .qreqn_i           (qreqn),
      .hart_status_i     (hart_status),
      .dma_idle_i        (dma_idle),
      .dmi_pending_i     (dmi_pending),
      .timeout_i         (timeout),
      .timer_busy_i      (mtimecmp_settling),
      .host_up_req_i     (host_up_req),
      .host_dn_rsp_i     (host_dn_rsp),
      .port_req_i        (mon_req),
      .port_rsp_i        (mon_rsp),
      .qacceptn_o        (exp_qacceptn),
      .qdeny_o           (exp_qdeny),
      .stop_o            (exp_stop),
      .evt_deny_o        (exp_evt_deny),
      .aw_block_o        (exp_aw_block),
      .ar_block_o        (exp_ar_block),
      .closed_o          (exp_closed),
      .waiting_o         (exp_waiting),
      .busy_o            (exp_busy),
      .quiet_o           (exp_quiet),
      .ports_idle_o      (exp_ports_idle),
      .state_o           (exp_state),
      .deny_by_activity_o(exp_deny_by_activity),
      .qreqn_sampled_o   (exp_qreqn_sampled)
  );

  nj_qch_if u_qch_if (
      .clk     (clk),
      .clk_free(clk_free),
      .soc_clk (soc_clk),
      .rst_n   (rst_n)
  );
  assign u_qch_if.qreqn = qreqn;
  assign u_qch_if.qacceptn = qacceptn;
  assign u_qch_if.qdeny = qdeny;
  assign u_qch_if.qactive = qactive;
  assign u_qch_if.host_rsp_valid = soc_host_rsp.r_valid || soc_host_rsp.b_valid;
  assign u_qch_if.dmi_rsp_valid = 1'b0;
  assign u_qch_if.drain_timeout = timeout;

  nj_qch_cov qch_cov;
  nj_qch_monitor qch_mon;

  // ---------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------
  int unsigned errors;
  longint unsigned cyc;
  bit check_en;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR t=%0t cycle %0d: %s", $time, cyc, msg);
  endfunction

  always @(posedge clk) cyc <= cyc + 1;

  // Edge indices (cyc after the edge) of the last QREQn samples and output changes.
  longint unsigned t_qreqn_fall;
  longint unsigned t_qreqn_rise;
  longint unsigned t_accept;
  longint unsigned t_exit;
  longint unsigned t_deny;
  longint unsigned t_deny_fall;
  int unsigned n_accept;
  int unsigned n_deny_activity;
  int unsigned n_deny_timeout;
  int unsigned n_exit;
  int unsigned n_continue;
  int unsigned n_held;
  int unsigned n_err_rsp;
  int unsigned n_checked;
  int unsigned n_state[6];
  logic p_sampled;
  logic p_qacceptn;
  logic p_qdeny;
  bit in_reset_q = 1'b0;

  always @(negedge clk) begin : proc_check
    if (!rst_n) begin
      // Reset values (power chapter, "Q-channel states"): STOPPED. Checked from the second
      // falling edge of the reset on (the reset may fall at this edge, and at time 0 the
      // flops hold their random initial values until the first clock edge).
      if (in_reset_q && (cyc != 0)) begin
        if (qacceptn !== 1'b0 || qdeny !== 1'b0) begin
          fail($sformatf("QACCEPTn %b QDENY %b during reset, expected 0 0", qacceptn, qdeny));
        end
        if (host_stop !== 1'b1 || dma_launch_stop !== 1'b1 || evt_deny !== 1'b0) begin
          fail("stops not high (or a denial event) during reset");
        end
        if (host_closed !== 1'b1) fail("host gate not closed during reset");
      end
      in_reset_q = 1'b1;
      p_sampled  = 1'b0;
      p_qacceptn = 1'b0;
      p_qdeny    = 1'b0;
    end else begin
      in_reset_q = 1'b0;
      if (check_en) begin
        n_checked++;
        if (qacceptn !== exp_qacceptn)
          fail($sformatf("QACCEPTn %b expected %b", qacceptn, exp_qacceptn));
        if (qdeny !== exp_qdeny) fail($sformatf("QDENY %b expected %b", qdeny, exp_qdeny));
        if (host_stop !== exp_stop)
          fail($sformatf("host_stop %b expected %b", host_stop, exp_stop));
        if (dma_launch_stop !== exp_stop) fail("dma_launch_stop differs from the expected stop");
        if (evt_deny !== exp_evt_deny)
          fail($sformatf("evt_deny %b expected %b", evt_deny, exp_evt_deny));
        if (host_closed !== exp_closed)
          fail($sformatf("host gate closed %b expected %b", host_closed, exp_closed));
        if (host_waiting !== exp_waiting)
          fail($sformatf("host waiting %b expected %b", host_waiting, exp_waiting));
        if (host_dn_req.aw_valid !== (host_up_req.aw_valid && !exp_aw_block)) begin
          fail("host AW downstream differs from the expected gate");
        end
        if (host_dn_req.ar_valid !== (host_up_req.ar_valid && !exp_ar_block)) begin
          fail("host AR downstream differs from the expected gate");
        end
      end
      if (exp_state >= 0 && exp_state < 6) n_state[exp_state]++;
      if (p_sampled && !exp_qreqn_sampled) t_qreqn_fall = cyc;
      if (!p_sampled && exp_qreqn_sampled) t_qreqn_rise = cyc;
      if (p_qacceptn && !qacceptn) begin
        t_accept = cyc;
        n_accept++;
        for (int m = 0; m < NumMon; m++) begin
          if (u_ref.wr_cnt[m] != 0 || u_ref.rd_cnt[m] != 0 || mon_req[m].aw_valid ||
              mon_req[m].w_valid || mon_req[m].ar_valid) begin
            fail($sformatf(
                 {
                   "accepted with a transaction outstanding on watched port %0d ",
                   "(writes %0d, reads %0d, AW %b W %b AR %b)"
                 },
                 m,
                 u_ref.wr_cnt[m],
                 u_ref.rd_cnt[m],
                 mon_req[m].aw_valid,
                 mon_req[m].w_valid,
                 mon_req[m].ar_valid
                 ));
          end
        end
      end
      if (!p_qacceptn && qacceptn) begin
        t_exit = cyc;
        n_exit++;
      end
      if (!p_qdeny && qdeny) begin
        t_deny = cyc;
        if (exp_deny_by_activity) n_deny_activity++;
        else n_deny_timeout++;
      end
      if (p_qdeny && !qdeny) begin
        t_deny_fall = cyc;
        n_continue++;
      end
      if (host_closed && (host_up_req.aw_valid || host_up_req.ar_valid)) n_held++;
      for (int m = 0; m < NumMon; m++) begin
        if (mon_rsp[m].b_valid && mon_req[m].b_ready && (mon_rsp[m].b.resp != AxiRespOkay))
          n_err_rsp++;
        if (mon_rsp[m].r_valid && mon_req[m].r_ready && mon_rsp[m].r.last &&
            (mon_rsp[m].r.resp != AxiRespOkay))
          n_err_rsp++;
      end
      p_sampled  = exp_qreqn_sampled;
      p_qacceptn = qacceptn;
      p_qdeny    = qdeny;
    end
  end

  // mtime reference: rising edges of rtc_i since the SoC system reset, counted once rtc_i has
  // been sampled low by a SoC clock edge after that reset (a level high at the release is no
  // edge), with their times.
  longint unsigned rtc_rises;
  realtime rtc_rise_t[$];
  bit rtc_low_seen;
  initial rtc_rises = 0;
  initial rtc_low_seen = 1'b0;
  always @(posedge soc_clk or negedge soc_sys_rst_n) begin : proc_rtc_low
    if (!soc_sys_rst_n) rtc_low_seen = 1'b0;
    else if (!rtc) rtc_low_seen = 1'b1;
  end
  always @(negedge soc_sys_rst_n) begin : proc_rtc_reset
    rtc_rises = 0;
    rtc_rise_t.delete();
  end
  always @(posedge rtc) begin : proc_rtc_count
    if (soc_sys_rst_n && rtc_low_seen) begin
      rtc_rises++;
      rtc_rise_t.push_back($realtime);
      if (rtc_rise_t.size() > 64) void'(rtc_rise_t.pop_front());
    end
  end

  // Edges of rtc_i counted up to time t.
  function automatic longint unsigned rises_until(realtime t);
    longint unsigned n = rtc_rises;
    for (int i = rtc_rise_t.size() - 1; i >= 0; i--) begin
      if (rtc_rise_t[i] <= t) break;
      n--;
    end
    return n;
  endfunction

  // mtime_o (power chapter, "mtime"): an edge shows 3 SoC edges and 3 cluster edges after
  // it, each with its sampling phase, 9 to 14.5 ns: at a falling edge of clk, mtime_o lies
  // between the edges counted 15 ns and 8 ns earlier. Not checked while a system reset is
  // asserted (either domain's clears mtime_o at once; the guard below is set by another
  // process at the same edge) nor in the 8 cluster cycles after a reset or a restart of the
  // clock (the copy is then being loaded).
  int unsigned mtime_guard;
  longint unsigned n_mtime_checked;
  realtime mtime_lat_min;
  realtime mtime_lat_max;
  logic [63:0] p_mtime;
  initial mtime_guard = 8;
  initial n_mtime_checked = 0;
  initial mtime_lat_min = 1e9;
  initial mtime_lat_max = 0;
  always @(negedge clk_free) begin : proc_mtime_guard
    if (!sys_rst_n || !soc_sys_rst_n || !clk_run_q) mtime_guard = 8;
  end
  always @(negedge clk) begin : proc_mtime_check
    if (!sys_rst_n || !soc_sys_rst_n) begin
      mtime_guard = 8;
    end else if (mtime_guard != 0) begin
      mtime_guard--;
    end else begin
      automatic longint unsigned lo = rises_until($realtime - 15ns);
      automatic longint unsigned hi = rises_until($realtime - 8ns);
      n_mtime_checked++;
      if ((mtime < lo) || (mtime > hi)) begin
        fail($sformatf("mtime %0d, expected %0d to %0d (rtc_i edges)", mtime, lo, hi));
      end
      // Latency of each edge, from its time to the first falling edge of clk showing it.
      if ((mtime == p_mtime + 1) && (mtime == rtc_rises - 0) && (rtc_rise_t.size() != 0)) begin
        automatic realtime lat = $realtime - rtc_rise_t[rtc_rise_t.size()-1] - 1ns;
        if (lat < mtime_lat_min) mtime_lat_min = lat;
        if (lat > mtime_lat_max) mtime_lat_max = lat;
      end
    end
    p_mtime = mtime;
  end

  // QACTIVE (SoC domain): one SoC cycle after a host request or a DMI request at the SoC
  // face; within three SoC cycles (plus one for the asynchronous sampling) of an interrupt
  // line or the cluster's busy level; low once every source has been low that long. The
  // timer term (the bench's edge count at or above mtimecmp_min): within 32 SoC cycles
  // (the count's latency, the crossing of a new mtimecmp_min and the compare).
  int unsigned soc_wr_out;
  int unsigned soc_rd_out;
  logic soc_face_q;
  logic [4:0] level_hist;
  logic [31:0] timer_hist;
  int unsigned n_qactive_stopped;
  logic p_qactive;

  always @(posedge soc_clk or negedge soc_rst_n) begin : proc_qactive
    if (!soc_rst_n) begin
      soc_wr_out = 0;
      soc_rd_out = 0;
      soc_face_q <= 1'b0;
      level_hist <= '0;
      timer_hist <= '0;
      p_qactive  <= 1'b0;
    end else begin
      // Pending before this edge's handshakes (a B or last R ends it from the next cycle).
      automatic bit face;
      // The host bridge's face takes the SoC system reset: nothing is outstanding after it.
      if (!soc_sys_rst_n) begin
        soc_wr_out = 0;
        soc_rd_out = 0;
      end
      face = soc_host_req.aw_valid || soc_host_req.w_valid ||
          soc_host_req.ar_valid || (soc_wr_out != 0) || (soc_rd_out != 0) || soc_dmi_pending;
      if (soc_host_req.aw_valid && soc_host_rsp.aw_ready) soc_wr_out++;
      if (soc_host_rsp.b_valid && soc_host_req.b_ready) soc_wr_out--;
      if (soc_host_req.ar_valid && soc_host_rsp.ar_ready) soc_rd_out++;
      if (soc_host_rsp.r_valid && soc_host_req.r_ready && soc_host_rsp.r.last) soc_rd_out--;
      if (check_en && rst_n) begin
        // qactive now reflects the sources before this edge.
        if (soc_face_q && !qactive) fail("QACTIVE low one SoC cycle after a host/DMI request");
        if ((&level_hist[3:0]) && !qactive) fail("QACTIVE low with a level source held high");
        if ((&timer_hist) && !qactive) fail("QACTIVE low with a timer interrupt pending");
        if (!soc_face_q && (level_hist == '0) && (timer_hist == '0) && qactive) begin
          fail("QACTIVE high with no source");
        end
      end
      if (qactive && !p_qactive && !qacceptn) n_qactive_stopped++;
      p_qactive  <= qactive;
      soc_face_q <= face;
      level_hist <= {level_hist[3:0], (|irq_ext) || exp_busy};
      timer_hist <= {timer_hist[30:0], soc_sys_rst_n && (64'(rtc_rises) >= mtimecmp_min)};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Cover points (--coverage-user), named after the test plan's power.* points
  // ---------------------------------------------------------------------------------------
  power_qch_state__run :
  cover property (@(negedge clk) disable iff (!rst_n) exp_state == StRun);
  power_qch_state__request :
  cover property (@(negedge clk) disable iff (!rst_n) exp_state == StRequest);
  power_qch_state__stopped :
  cover property (@(negedge clk) disable iff (!rst_n) exp_state == StStopped);
  power_qch_state__exit :
  cover property (@(negedge clk) disable iff (!rst_n) exp_state == StExit);
  power_qch_state__denied :
  cover property (@(negedge clk) disable iff (!rst_n) exp_state == StDenied);
  power_qch_state__continue :
  cover property (@(negedge clk) disable iff (!rst_n) exp_state == StContinue);
  power_qch_accept :
  cover property (@(negedge clk) disable iff (!rst_n) $fell(qacceptn));
  power_qch_deny_activity :
  cover property (@(negedge clk) disable iff (!rst_n) $rose(qdeny) && exp_deny_by_activity);
  power_qch_deny_timeout :
  cover property (@(negedge clk) disable iff (!rst_n) $rose(qdeny) && !exp_deny_by_activity);
  power_host_held :
  cover property (@(negedge clk) disable iff (!rst_n)
    host_closed && (host_up_req.aw_valid || host_up_req.ar_valid));
  power_qactive_stopped :
  cover property (@(posedge soc_clk) disable iff (!soc_rst_n) qactive && !qacceptn);

  // ---------------------------------------------------------------------------------------
  // Bench tasks
  // ---------------------------------------------------------------------------------------
  function automatic nj_hart_status_t st(bit parked, bit sleeping, bit fp_busy);
    nj_hart_status_t s;
    s.parked   = parked;
    s.sleeping = sleeping;
    s.fp_busy  = fp_busy;
    return s;
  endfunction

  task automatic all_harts_parked();
    @(negedge clk);
    for (int h = 0; h < N; h++) hart_status[h] = st(1, 0, 0);
  endtask

  task automatic set_hart(int unsigned h, nj_hart_status_t s);
    @(negedge clk);
    hart_status[h] = s;
  endtask

  task automatic wait_clk(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // QREQn is driven by the SoC's controller: it changes at a falling edge of the SoC clock.
  task automatic drive_qreqn(logic v);
    @(negedge soc_clk);
    qreqn = v;
  endtask

  // Lowers QREQn and waits for the accept (1) or the denial (0); fails after limit cycles.
  task automatic qch_request(output bit accepted, input int unsigned limit = 70000);
    int unsigned n;
    drive_qreqn(1'b0);
    n = 0;
    while (qacceptn && !qdeny && (n < limit)) begin
      @(negedge clk);
      n++;
    end
    if (qacceptn && !qdeny) fail("no accept and no denial within the limit");
    accepted = !qacceptn;
    // Let proc_check record this falling edge first.
    #0.1;
  endtask

  // Raises QREQn and waits for RUN (QACCEPTn high and QDENY low).
  task automatic qch_release();
    int unsigned n;
    drive_qreqn(1'b1);
    n = 0;
    while ((!qacceptn || qdeny) && (n < 100)) begin
      @(negedge clk);
      n++;
    end
    if (!qacceptn || qdeny) fail("no return to RUN after QREQn rose");
    #0.1;
    wait_clk(2);
  endtask

  task automatic expect_latency(string what, longint unsigned t_out, longint unsigned t_in,
                                longint unsigned exp);
    longint unsigned got = t_out - t_in + 1;
    $display("PERF power_%s_cycles = %0d", what, got);
    if (got != exp) fail($sformatf("%s latency %0d cycles, chapter %0d", what, got, exp));
  endtask

  // Host accesses on the SoC face (blocking).
  task automatic host_access_start(bit write, logic [31:0] addr, logic [63:0] data);
    @(negedge soc_clk);
    host_cmd_valid = 1'b1;
    host_cmd_write = write;
    host_cmd_addr  = addr;
    host_cmd_wdata = data;
  endtask

  task automatic host_access_wait(output logic [63:0] rdata, output nj_axi_resp_e resp,
                                  input int unsigned limit = 20000);
    int unsigned n = 0;
    do begin
      @(posedge soc_clk);
      n++;
    end while (!host_cmd_done && (n < limit));
    if (!host_cmd_done) fail("host access did not complete");
    rdata = host_cmd_rdata;
    resp  = host_cmd_resp;
    @(negedge soc_clk);
    host_cmd_valid = 1'b0;
  endtask

  task automatic host_write(logic [31:0] addr, logic [63:0] data);
    logic [63:0] d;
    nj_axi_resp_e r;
    host_access_start(1'b1, addr, data);
    host_access_wait(d, r);
    if (r != AxiRespOkay) fail("host write response not OKAY");
  endtask

  task automatic host_read_expect(logic [31:0] addr, logic [63:0] exp);
    logic [63:0] d;
    nj_axi_resp_e r;
    host_access_start(1'b0, addr, '0);
    host_access_wait(d, r);
    if (r != AxiRespOkay) fail("host read response not OKAY");
    if (d !== exp) fail($sformatf("host read %h: %h expected %h", addr, d, exp));
  endtask

  // Waits until every port (the host's too) is idle, with random traffic off.
  task automatic drain_ports();
    int unsigned n = 0;
    host_rand_en = 1'b0;
    port_rand_en = '0;
    while (n < 5000) begin
      bit busy = host_outstanding != 0 || soc_host_req.aw_valid || soc_host_req.ar_valid ||
          soc_host_req.w_valid;
      for (int m = 1; m < NumMon; m++) begin
        busy |= (port_outstanding[m] != 0) || mon_req[m].aw_valid || mon_req[m].ar_valid ||
            mon_req[m].w_valid;
      end
      for (int m = 0; m < NumMon; m++) busy |= (u_ref.wr_cnt[m] != 0) || (u_ref.rd_cnt[m] != 0);
      if (!busy) break;
      @(negedge clk);
      n++;
    end
    if (n >= 5000) fail("ports did not drain");
    wait_clk(8);
  endtask

  // Both resets together (the host bridge's rule); QREQn high while reset is released. The
  // controller leaves reset in STOPPED and passes EXIT: QACCEPTn rises 4 cycles after the
  // release (the first clock edge with the reset released is cycle 1; power chapter,
  // "Latencies"), compared with the reference model from the release on.
  longint unsigned t_release;

  task automatic release_cluster_reset();
    @(negedge clk);
    rst_n = 1'b1;
    t_release = cyc + 1;
    check_en = 1'b1;
  endtask

  task automatic wait_reset_exit();
    int unsigned n = 0;
    while ((!qacceptn || qdeny) && (n < 20)) begin
      @(negedge clk);
      n++;
    end
    if (!qacceptn || qdeny) fail("no RUN after the reset with QREQn high");
    #0.1;
    expect_latency("reset_exit", t_exit, t_release, 4);
  endtask

  task automatic apply_reset();
    check_en = 1'b0;
    rst_n = 1'b0;
    soc_rst_n = 1'b0;
    qreqn = 1'b1;
    repeat (4) @(posedge soc_clk);
    release_cluster_reset();
    @(negedge soc_clk);
    soc_rst_n = 1'b1;
    wait_reset_exit();
    wait_clk(2);
  endtask

  `include "nj_power_tb_test_accept_deny.svh"
`ifndef NJ_TB_PORTS_ONLY
  `include "nj_power_tb_test_gate_enables.svh"
`else
  task automatic test_gate_enables();
    fail("gate_enables drives the core complex, which the ports-only bench leaves out");
  endtask
`endif
  `include "nj_power_tb_test_quiet_window.svh"
  `include "nj_power_tb_test_reset_idle.svh"
  `include "nj_power_tb_test_reset_stopped.svh"
  `include "nj_power_tb_test_ndmreset.svh"
  `include "nj_power_tb_test_timer.svh"

  initial begin : proc_main
    int unsigned seed;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "accept_deny";
    if (!$value$plusargs("bp=%d", bp_pct)) bp_pct = 30;
    if (!$value$plusargs("lat=%d", lat_max)) lat_max = 8;
    rng_test = new("tb_power.test");
    errors = 0;
    cyc = 0;
    check_en = 1'b0;
    qreqn = 1'b1;
    for (int h = 0; h < N; h++) hart_status[h] = st(1, 0, 0);
    dma_idle = 1'b1;
    dmi_pending = 1'b0;
    soc_dmi_pending = 1'b0;
    irq_ext = '0;
    timeout = 16'd256;
    port_rand_en = '0;
    port_cmd_valid = '0;
    port_cmd_write = '0;
    host_rand_en = 1'b0;
    host_cmd_valid = 1'b0;
    host_cmd_write = 1'b0;
    host_cmd_addr = '0;
    host_cmd_wdata = '0;
    host_ar_hold = 1'b0;
    host_b_hold = 1'b0;
    port_rsp_hold = '0;
    mtimecmp_min = '1;
    mtimecmp_settling = 1'b0;
    cc_run = 1'b0;
    cc_msip = 1'b0;
    cc_status_to_power = 1'b0;
    qch_cov = new();
    qch_mon = new(u_qch_if, qch_cov);
    fork
      qch_mon.run();
    join_none
    apply_reset();
    if (test == "accept_deny") test_accept_deny();
    else if (test == "gate_enables") test_gate_enables();
    else if (test == "quiet_window") test_quiet_window();
    else if (test == "reset_idle") test_reset_idle();
    else if (test == "reset_stopped") test_reset_stopped();
    else if (test == "ndmreset") test_ndmreset();
    else if (test == "timer") test_timer();
    else fail({"unknown test ", test});
    wait_clk(10);
    $display("power bench: %0d accepts, %0d denials by activity, %0d by timeout", n_accept,
             n_deny_activity, n_deny_timeout);
    $display("power bench: %0d exits, %0d continues, %0d cycles with a host request held", n_exit,
             n_continue, n_held);
    $display("power bench: %0d QACTIVE rises while stopped", n_qactive_stopped);
    $display("power bench: %0d cycles (%0d compared with the reference model)", cyc, n_checked);
    $display("power bench: %0d error responses on watched ports", n_err_rsp);
    $display("power bench: %0d rtc_i edges, mtime checked at %0d cluster edges", rtc_rises,
             n_mtime_checked);
    if (mtime_lat_max > 0) begin
      $display("PERF power_mtime_latency_ns = %0.1f to %0.1f", mtime_lat_min, mtime_lat_max);
    end
    if (n_mtime_checked == 0) fail("mtime never checked");
    if (ErrResp && (test == "accept_deny") && (n_err_rsp == 0)) begin
      fail("no error response on a watched port");
    end
    for (int s = 0; s < 6; s++) begin
      if (n_state[s] == 0) fail($sformatf("channel state %0d never reached", s));
    end
    if (qch_mon.errors != 0) fail($sformatf("%0d Q-channel monitor errors", qch_mon.errors));
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin : proc_timeout
    #(5ms);
    $display("TEST FAILED: timeout");
    $fatal(1);
  end

endmodule
