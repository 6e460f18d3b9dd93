// nj_power: power controller, device side of the AMBA Q-channel, and mtime.
//
// QREQn crosses through nj_cdc_sync (reset 0). Reset state STOPPED (QACCEPTn and QDENY low,
// stops high): with QREQn high at the release the controller passes EXIT and raises QACCEPTn
// 4 cycles after the release; with QREQn low it stays STOPPED until QREQn rises. On a request
// (RUN -> REQUEST) host_stop_o and dma_launch_stop_o rise; the controller accepts (STOPPED,
// QACCEPTn low) once the registered quiet condition holds (harts parked or asleep with idle
// FP subsystems, DMA idle, watched AXI ports idle, the timer compare's SoC copy current, host
// gate closed), or denies (DENIED, QDENY high, evt_deny_o pulse) on activity (host request
// waiting at the closed gate, DMI request) or when the quiet condition is not met timeout_i
// cycles after the gate closed. sys_rst_held_i (a register of the reset tree: the system
// reset after ndmreset is requested or held) keeps the quiet condition false;
// soc_face_hold_i (a SoC-domain register of the reset tree: the SoC faces drain after
// ndmreset) raises QACTIVE. A raised QREQn leads through EXIT or CONTINUE back to RUN; the
// stops drop with EXIT or DENIED. QACCEPTn, QDENY and the stops are registers loaded from
// the next state. QACTIVE is formed in the SoC domain (nj_power_qactive), mtime in the SoC
// domain (nj_power_mtime). The channel state takes the power-on resets (rst_ni, soc_rst_ni);
// the transaction counters and mtime take the system resets of the ports they watch
// (sys_rst_ni, soc_sys_rst_ni). Latency: an idle cluster accepts 6 cycles after QREQn is
// sampled low.
module nj_power #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    parameter int unsigned NumAxiMon = 4,
    localparam int unsigned NumHarts = Cfg.NumHarts
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   sys_rst_ni,
    input  logic                                   soc_clk_i,
    input  logic                                   soc_rst_ni,
    input  logic                                   soc_sys_rst_ni,
    // Q-channel (QREQn asynchronous, QACCEPTn and QDENY on clk_i, QACTIVE on soc_clk_i)
    input  logic                                   qreqn_i,
    output logic                                   qacceptn_o,
    output logic                                   qdeny_o,
    output logic                                   qactive_o,
    // quiesce conditions
    input  nj_pkg::nj_hart_status_t [NumHarts-1:0] hart_status_i,
    input  logic                                   dma_idle_i,
    input  logic                                   sys_rst_held_i,
    input  nj_pkg::nj_axi_req_t     [NumAxiMon-1:0] axi_req_i,
    input  nj_pkg::nj_axi_rsp_t     [NumAxiMon-1:0] axi_rsp_i,
    input  logic                                   host_closed_i,
    input  logic                                   host_waiting_i,
    input  logic                                   dmi_pending_i,
    input  logic                    [        15:0] timeout_i,
    // QACTIVE sources in the SoC domain (SoC faces of the host bridge and the DMI crossing,
    // raw interrupt lines)
    input  nj_pkg::nj_axi_req_t                    soc_host_req_i,
    input  nj_pkg::nj_axi_rsp_t                    soc_host_rsp_i,
    input  logic                                   soc_dmi_pending_i,
    input  logic                                   soc_face_hold_i,
    input  logic                    [NumHarts-1:0] irq_ext_i,
    // mtime (rtc_i asynchronous; the others on clk_i)
    input  logic                                   rtc_i,
    input  logic                    [        63:0] mtimecmp_min_i,
    input  logic                                   mtimecmp_settling_i,
    output logic                    [        63:0] mtime_o,
    // stops and events
    output logic                                   host_stop_o,
    output logic                                   dma_launch_stop_o,
    output logic                                   evt_deny_o
);

  if (!nj_cfg_pkg::cfg_check(Cfg)) begin : gen_cfg_check
    $error("nj_power: invalid configuration");
  end
  if (NumAxiMon < 1) begin : gen_mon_check
    $error("nj_power: at least one AXI port must be watched");
  end

  // The watched ports are manager and subordinate ports of the narrow interconnect: each
  // monitor's counters hold the larger of the two limits.
  localparam int unsigned AxiMonMaxTxn =
      (nj_pkg::AxiIcMgrPortMaxTxn > nj_pkg::AxiIcSubPortMaxTxn) ? nj_pkg::AxiIcMgrPortMaxTxn :
                                                                  nj_pkg::AxiIcSubPortMaxTxn;

  typedef enum logic [2:0] {
    QchRun      = 3'd0,
    QchRequest  = 3'd1,
    QchStopped  = 3'd2,
    QchExit     = 3'd3,
    QchDenied   = 3'd4,
    QchContinue = 3'd5
  } nj_qch_state_e;

  nj_qch_state_e                 state_q;
  nj_qch_state_e                 state_d;
  logic                          qreqn_sync;
  logic          [NumAxiMon-1:0] axi_idle;
  logic          [ NumHarts-1:0] hart_quiet;
  logic                          busy_d;
  logic                          busy_q;
  logic                          quiet_q;
  logic                          activity_q;
  logic                          drain_started_q;
  logic          [         15:0] drain_cnt_q;
  logic                          timed_out;
  logic                          qacceptn_q;
  logic                          qdeny_q;
  logic                          stop_q;
  logic                          evt_deny_q;
  logic                          timer_busy;
  logic                          soc_timer_pending;

  // Reset value 0, the QREQn of STOPPED: a QREQn held low through reset shows no edge, a
  // QREQn high at the release rises two cycles later (STOPPED to EXIT).
  nj_cdc_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_qreqn_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (qreqn_i),
      .q_o   (qreqn_sync)
  );

  for (genvar m = 0; m < NumAxiMon; m++) begin : gen_axi_mon
    nj_power_axi_mon #(
        .MaxTxn(AxiMonMaxTxn)
    ) u_axi_mon (
        .clk_i    (clk_i),
        .rst_ni   (sys_rst_ni),
        .axi_req_i(axi_req_i[m]),
        .axi_rsp_i(axi_rsp_i[m]),
        .idle_o   (axi_idle[m])
    );
  end

  // -------------------------------------------------------------------------------------
  // mtime and the timer's QACTIVE term. timer_busy: the SoC copy of the least MTIMECMP may
  // lag (a quiet term: once the clock stops, the SoC side alone must see the compare).
  // -------------------------------------------------------------------------------------
  nj_power_mtime u_mtime (
      .clk_i              (clk_i),
      .rst_ni             (sys_rst_ni),
      .soc_clk_i          (soc_clk_i),
      .soc_rst_ni         (soc_sys_rst_ni),
      .rtc_i              (rtc_i),
      .mtimecmp_min_i     (mtimecmp_min_i),
      .mtimecmp_settling_i(mtimecmp_settling_i),
      .mtime_o            (mtime_o),
      .cmp_busy_o         (timer_busy),
      .soc_timer_pending_o(soc_timer_pending)
  );

  // -------------------------------------------------------------------------------------
  // Quiet condition and deny reasons (registered). busy: the cluster has work apart from
  // the host gate's and the timer crossing's state (also a QACTIVE source; it resets to 0,
  // so an idle cluster's QACTIVE stays low through and after reset, whichever reset is
  // released first). Every term describes the same cycle:
  // the hart status and dma_idle_i are levels of that cycle, and the monitors' idle flags
  // are combinational from the ports' valids and their count registers, so a transaction
  // that first appears on a watched port in the cycle in which a hart's status turns quiet
  // keeps that cycle's condition false.
  // -------------------------------------------------------------------------------------
  always_comb begin : proc_quiet
    for (int unsigned h = 0; h < NumHarts; h++) begin
      hart_quiet[h] = (hart_status_i[h].parked || hart_status_i[h].sleeping) &&
          !hart_status_i[h].fp_busy;
    end
    busy_d = !((&hart_quiet) && dma_idle_i && (&axi_idle)) || sys_rst_held_i;
  end

  // The drain timeout counts cycles of REQUEST after the gate has closed.
  assign timed_out = drain_started_q && (drain_cnt_q >= timeout_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_cond_regs
    if (!rst_ni) begin
      busy_q          <= 1'b0;
      quiet_q         <= 1'b0;
      activity_q      <= 1'b0;
      drain_started_q <= 1'b0;
      drain_cnt_q     <= '0;
    end else begin
      busy_q     <= busy_d;
      quiet_q    <= !busy_d && !timer_busy && host_closed_i;
      activity_q <= host_waiting_i || dmi_pending_i;
      if (state_q != QchRequest) begin
        drain_started_q <= 1'b0;
        drain_cnt_q     <= '0;
      end else if (drain_started_q) begin
        if (drain_cnt_q != '1) begin
          drain_cnt_q <= drain_cnt_q + 16'd1;
        end
      end else begin
        drain_started_q <= host_closed_i;
      end
    end
  end

  // -------------------------------------------------------------------------------------
  // Channel state machine.
  // -------------------------------------------------------------------------------------
  always_comb begin : proc_state_next
    state_d = state_q;
    unique case (state_q)
      QchRun: begin
        if (!qreqn_sync) begin
          state_d = QchRequest;
        end
      end
      QchRequest: begin
        if (activity_q) begin
          state_d = QchDenied;
        end else if (quiet_q) begin
          state_d = QchStopped;
        end else if (timed_out) begin
          state_d = QchDenied;
        end
      end
      QchStopped: begin
        if (qreqn_sync) begin
          state_d = QchExit;
        end
      end
      QchExit: state_d = QchRun;
      QchDenied: begin
        if (qreqn_sync) begin
          state_d = QchContinue;
        end
      end
      QchContinue: state_d = QchRun;
      default: state_d = QchRun;
    endcase
  end

  // Reset into STOPPED (QACCEPTn low, QDENY low, host gate and DMA launches stopped).
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state_regs
    if (!rst_ni) begin
      state_q    <= QchStopped;
      qacceptn_q <= 1'b0;
      qdeny_q    <= 1'b0;
      stop_q     <= 1'b1;
      evt_deny_q <= 1'b0;
    end else begin
      state_q    <= state_d;
      qacceptn_q <= !((state_d == QchStopped) || (state_d == QchExit));
      qdeny_q    <= (state_d == QchDenied);
      stop_q     <= (state_d == QchRequest) || (state_d == QchStopped);
      evt_deny_q <= (state_q == QchRequest) && (state_d == QchDenied);
    end
  end

  // -------------------------------------------------------------------------------------
  // QACTIVE (SoC domain).
  // -------------------------------------------------------------------------------------
  nj_power_qactive #(
      .NumIrqs(NumHarts)
  ) u_qactive (
      .soc_clk_i          (soc_clk_i),
      .soc_rst_ni         (soc_rst_ni),
      .soc_sys_rst_ni     (soc_sys_rst_ni),
      .soc_host_req_i     (soc_host_req_i),
      .soc_host_rsp_i     (soc_host_rsp_i),
      .irq_ext_i          (irq_ext_i),
      .soc_dmi_pending_i  (soc_dmi_pending_i),
      .soc_face_hold_i    (soc_face_hold_i),
      .soc_timer_pending_i(soc_timer_pending),
      .cluster_busy_i     (busy_q),
      .qactive_o          (qactive_o)
  );

  assign qacceptn_o        = qacceptn_q;
  assign qdeny_o           = qdeny_q;
  assign host_stop_o       = stop_q;
  assign dma_launch_stop_o = stop_q;
  assign evt_deny_o        = evt_deny_q;

endmodule
