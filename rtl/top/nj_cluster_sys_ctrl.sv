// nj_cluster_sys_ctrl: the cluster's system control: resets, debug, control and power.
//
// The reset tree (nj_cluster_resets: power-on and system resets per domain; ndmreset
// starts its sequence: SoC faces in drain mode, soc_drain_o, system resets held until the
// faces have nothing open, face_open_i), the debug module (nj_debug, DMI from the SoC
// domain, power-on resets only), the
// control block (nj_ctrl: registers behind its AXI window and the harts' peripheral ports,
// hart control, mtime for the cores, interrupts) behind one peripheral demux per hart (the
// DMA window leaves on dma_req_*), the power controller (nj_power: Q-channel, mtime counted
// from rtc_i edges in the SoC domain) with its host gate (nj_power_host_gate, between the
// host slave's bridge and the interconnect), and the two-flop synchronizers of irq_ext_i.
// The power controller watches the host slave below the gate, the refill and core managers
// and the narrow master at the cluster side of its bridge (the *_mon_* ports), and takes a
// hart as quiet only while the shared L1 instruction cache is idle too.
// Latency: the units' own (host gate and demuxes none; irq_ext_i two cluster cycles to the
// control block; an idle cluster accepts a Q-channel request 6 cycles after QREQn is
// sampled low). Handshakes: AXI4 valid/ready (host gate, control window; the watched ports
// observed only), nj_mem32 valid/ready on the peripheral ports, DMI valid/ready, AMBA
// Q-channel.
module nj_cluster_sys_ctrl
  import nj_pkg::*;
#(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned NumHarts = Cfg.NumHarts
) (
    // clocks, power-on resets, straps
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      soc_clk_i,
    input  logic                                      soc_rst_ni,
    input  logic                                      test_mode_i,
    input  logic [                          XLen-1:0] hart_id_base_i,
    // reset tree: power-on (rst_no, soc_rst_no) and system resets of both domains
    output logic                                      rst_no,
    output logic                                      soc_rst_no,
    output logic                                      sys_rst_no,
    output logic                                      soc_sys_rst_no,
    // SoC domain: drain mode of the SoC faces (a register); the faces have anything open
    output logic                                      soc_drain_o,
    input  logic                                      face_open_i,
    // debug module interface, SoC domain
    input  logic                                      dmi_req_valid_i,
    output logic                                      dmi_req_ready_o,
    input  nj_debug_pkg::nj_dmi_req_t                 dmi_req_i,
    output logic                                      dmi_rsp_valid_o,
    input  logic                                      dmi_rsp_ready_i,
    output nj_debug_pkg::nj_dmi_rsp_t                 dmi_rsp_o,
    // harts: debug requests and responses, control, status, events, timer
    output nj_dbg_req_t               [NumHarts-1:0] dbg_req_o,
    input  nj_dbg_rsp_t               [NumHarts-1:0] dbg_rsp_i,
    output nj_hart_ctrl_t             [NumHarts-1:0] hart_ctrl_o,
    input  nj_hart_status_t           [NumHarts-1:0] hart_status_i,
    input  nj_perf_event_t            [NumHarts-1:0] hart_perf_i,
    input  logic                      [NumHarts-1:0] hart_mtie_i,
    output logic                      [        63:0] mtime_o,
    // harts' peripheral ports: the control block's window here, the DMA's window out
    input  logic                      [NumHarts-1:0] periph_req_valid_i,
    input  nj_mem32_req_t             [NumHarts-1:0] periph_req_i,
    output logic                      [NumHarts-1:0] periph_req_ready_o,
    output nj_mem32_rsp_t             [NumHarts-1:0] periph_rsp_o,
    output logic                      [NumHarts-1:0] dma_req_valid_o,
    output nj_mem32_req_t             [NumHarts-1:0] dma_req_o,
    input  logic                      [NumHarts-1:0] dma_req_ready_i,
    input  nj_mem32_rsp_t             [NumHarts-1:0] dma_rsp_i,
    // DMA engine: the harts' DMA completion interrupts (into hart_ctrl_o)
    input  logic                      [NumHarts-1:0] dma_hart_irq_i,
    // host slave between its bridge (host_*) and the interconnect (host_mon_*), clk_i
    input  nj_axi_req_t                               host_req_i,
    output nj_axi_rsp_t                               host_rsp_o,
    output nj_axi_req_t                               host_mon_req_o,
    input  nj_axi_rsp_t                               host_mon_rsp_i,
    // host slave at its SoC face (watched for QACTIVE), soc_clk_i
    input  nj_axi_req_t                               soc_host_req_i,
    input  nj_axi_rsp_t                               soc_host_rsp_i,
    // control window, an interconnect subordinate
    input  nj_axi_req_t                               ctrl_req_i,
    output nj_axi_rsp_t                               ctrl_rsp_o,
    // watched manager ports (refill, cores) and the narrow master before its bridge
    input  nj_axi_req_t                               refill_mon_req_i,
    input  nj_axi_rsp_t                               refill_mon_rsp_i,
    input  nj_axi_req_t                               core_mon_req_i,
    input  nj_axi_rsp_t                               core_mon_rsp_i,
    input  nj_axi_req_t                               ext_mon_req_i,
    input  nj_axi_rsp_t                               ext_mon_rsp_i,
    // shared L1 instruction cache: miss event and idle level
    input  logic                                      l1_miss_i,
    input  logic                                      l1_idle_i,
    // DMA engine: events, idle level, held launches
    input  logic                      [         7:0] dma_evt_rd_beats_i,
    input  logic                      [         7:0] dma_evt_wr_beats_i,
    input  logic                                      dma_evt_busy_i,
    input  logic                                      dma_evt_done_i,
    input  logic                                      dma_evt_err_i,
    input  logic                                      dma_idle_i,
    output logic                                      dma_launch_stop_o,
    // TCDM: configuration, status, ECC events
    output nj_tcdm_cfg_t                              tcdm_cfg_o,
    input  nj_tcdm_status_t                           tcdm_status_i,
    input  nj_tcdm_ecc_evt_t                          tcdm_ecc_i,
    // interrupts and time
    input  logic                      [NumHarts-1:0] irq_ext_i,
    input  logic                                      rtc_i,
    output logic                                      irq_eoc_o,
    output logic                                      irq_dma_o,
    output logic                                      irq_err_o,
    // AMBA Q-channel (QREQn asynchronous, QACTIVE on soc_clk_i, the others on clk_i)
    input  logic                                      qreqn_i,
    output logic                                      qacceptn_o,
    output logic                                      qdeny_o,
    output logic                                      qactive_o
);

  // ---------------------------------------------------------------------------------------
  // Resets and synchronized levels
  // ---------------------------------------------------------------------------------------
  logic                ndmreset;
  logic                sys_rst_held;
  logic                soc_face_hold;
  logic [NumHarts-1:0] irq_ext_sync;

  // ndmreset is a register of the debug module (cluster domain); the reset sequence puts
  // the faces in drain mode (soc_drain_o, a register) before the system resets assert and
  // releases them once the faces have nothing open (face_open_i, from the drains' flops).
  nj_cluster_resets u_resets (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .soc_clk_i      (soc_clk_i),
      .soc_rst_ni     (soc_rst_ni),
      .test_mode_i    (test_mode_i),
      .ndmreset_i     (ndmreset),
      .face_open_i    (face_open_i),
      .rst_no         (rst_no),
      .soc_rst_no     (soc_rst_no),
      .sys_rst_no     (sys_rst_no),
      .soc_sys_rst_no (soc_sys_rst_no),
      .soc_drain_o    (soc_drain_o),
      .soc_face_hold_o(soc_face_hold),
      .sys_rst_held_o (sys_rst_held)
  );

  nj_cdc_sync #(
      .Width(NumHarts)
  ) u_level_sync (
      .clk_i (clk_i),
      .rst_ni(sys_rst_no),
      .d_i   (irq_ext_i),
      .q_o   (irq_ext_sync)
  );

  // ---------------------------------------------------------------------------------------
  // Debug module (power-on reset only)
  // ---------------------------------------------------------------------------------------
  // Debug activity for the power controller (cluster and SoC domain levels).
  logic dmi_pending;
  logic soc_dmi_pending;

  nj_debug #(
      .Cfg(Cfg)
  ) u_debug (
      .clk_i            (clk_i),
      .rst_ni           (rst_no),
      .soc_clk_i        (soc_clk_i),
      .soc_rst_ni       (soc_rst_no),
      .dmi_req_valid_i  (dmi_req_valid_i),
      .dmi_req_ready_o  (dmi_req_ready_o),
      .dmi_req_i        (dmi_req_i),
      .dmi_rsp_valid_o  (dmi_rsp_valid_o),
      .dmi_rsp_ready_i  (dmi_rsp_ready_i),
      .dmi_rsp_o        (dmi_rsp_o),
      .soc_dmi_pending_o(soc_dmi_pending),
      .dbg_req_o        (dbg_req_o),
      .dbg_rsp_i        (dbg_rsp_i),
      .sys_rst_held_i   (sys_rst_held),
      .ndmreset_o       (ndmreset),
      .dmi_pending_o    (dmi_pending)
  );

  // ---------------------------------------------------------------------------------------
  // Control block
  // ---------------------------------------------------------------------------------------
  logic            [NumHarts-1:0] ctrl_periph_req_valid;
  nj_mem32_req_t   [NumHarts-1:0] ctrl_periph_req;
  logic            [NumHarts-1:0] ctrl_periph_req_ready;
  nj_mem32_rsp_t   [NumHarts-1:0] ctrl_periph_rsp;
  nj_hart_ctrl_t   [NumHarts-1:0] hart_ctrl_ctrl;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_periph_demux
    nj_cluster_periph_demux u_periph_demux (
        .clk_i           (clk_i),
        .rst_ni          (sys_rst_no),
        .hart_req_valid_i(periph_req_valid_i[h]),
        .hart_req_i      (periph_req_i[h]),
        .hart_req_ready_o(periph_req_ready_o[h]),
        .hart_rsp_o      (periph_rsp_o[h]),
        .ctrl_req_valid_o(ctrl_periph_req_valid[h]),
        .ctrl_req_o      (ctrl_periph_req[h]),
        .ctrl_req_ready_i(ctrl_periph_req_ready[h]),
        .ctrl_rsp_i      (ctrl_periph_rsp[h]),
        .dma_req_valid_o (dma_req_valid_o[h]),
        .dma_req_o       (dma_req_o[h]),
        .dma_req_ready_i (dma_req_ready_i[h]),
        .dma_rsp_i       (dma_rsp_i[h])
    );

    // The control block leaves dma_irq low; the DMA engine drives it.
    always_comb begin : proc_hart_ctrl
      hart_ctrl_o[h]         = hart_ctrl_ctrl[h];
      hart_ctrl_o[h].dma_irq = dma_hart_irq_i[h];
    end
  end

  nj_ctrl_pkg::nj_ctrl_evt_t cluster_event;

  // mtime from the power controller (SoC-domain count, cluster-domain copy), and the least
  // MTIMECMP from the control block to the power controller's SoC-side compare.
  logic [63:0] pwr_mtime;
  logic [63:0] mtimecmp_min;
  logic        mtimecmp_settling;
  logic [15:0] qch_timeout;
  logic        evt_qch_deny;

  always_comb begin : proc_cluster_event
    cluster_event              = '0;
    cluster_event.qch_deny     = evt_qch_deny;
    cluster_event.l1_miss      = l1_miss_i;
    cluster_event.dma_rd_beats = dma_evt_rd_beats_i;
    cluster_event.dma_wr_beats = dma_evt_wr_beats_i;
    cluster_event.dma_busy     = dma_evt_busy_i;
    cluster_event.dma_done     = dma_evt_done_i;
    cluster_event.dma_err      = dma_evt_err_i;
  end

  nj_ctrl #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (sys_rst_no),
      .axi_req_i          (ctrl_req_i),
      .axi_rsp_o          (ctrl_rsp_o),
      .periph_req_valid_i (ctrl_periph_req_valid),
      .periph_req_i       (ctrl_periph_req),
      .periph_req_ready_o (ctrl_periph_req_ready),
      .periph_rsp_o       (ctrl_periph_rsp),
      .hart_ctrl_o        (hart_ctrl_ctrl),
      .hart_status_i      (hart_status_i),
      .perf_i             (hart_perf_i),
      .mtie_i             (hart_mtie_i),
      .hart_id_base_i     (hart_id_base_i),
      .irq_ext_i          (irq_ext_sync),
      .mtime_i            (pwr_mtime),
      .evt_i              (cluster_event),
      .tcdm_cfg_o         (tcdm_cfg_o),
      .tcdm_ecc_i         (tcdm_ecc_i),
      .tcdm_status_i      (tcdm_status_i),
      .qch_timeout_o      (qch_timeout),
      .mtime_o            (mtime_o),
      .mtimecmp_min_o     (mtimecmp_min),
      .mtimecmp_settling_o(mtimecmp_settling),
      .irq_eoc_o          (irq_eoc_o),
      .irq_dma_o          (irq_dma_o),
      .irq_err_o          (irq_err_o)
  );

  // ---------------------------------------------------------------------------------------
  // Power controller: Q-channel, quiesce of the host slave, the DMA and the AXI ports
  // ---------------------------------------------------------------------------------------
  localparam int unsigned NumAxiMon = 4;

  logic host_stop;
  logic host_closed;
  logic host_waiting;

  // New host AW and AR wait in the bridge's CDC FIFOs while the power controller stops them.
  nj_power_host_gate u_host_gate (
      .clk_i    (clk_i),
      .rst_ni   (sys_rst_no),
      .stop_i   (host_stop),
      .closed_o (host_closed),
      .waiting_o(host_waiting),
      .up_req_i (host_req_i),
      .up_rsp_o (host_rsp_o),
      .dn_req_o (host_mon_req_o),
      .dn_rsp_i (host_mon_rsp_i)
  );

  nj_axi_req_t     [NumAxiMon-1:0] pwr_axi_req;
  nj_axi_rsp_t     [NumAxiMon-1:0] pwr_axi_rsp;
  nj_hart_status_t [ NumHarts-1:0] pwr_hart_status;

  // A hart is quiet for the power controller only while the shared instruction fetch is
  // idle too: the L0s and the L1 run on the ungated clock, and a sleeping hart's L0 looks
  // up nothing (nj_core_complex), so an idle L1 (its register: the previous cycle, which
  // includes the L0 requests of that cycle) means no refill can start any more.
  always_comb begin : proc_pwr_hart_status
    for (int unsigned h = 0; h < NumHarts; h++) begin
      pwr_hart_status[h]          = hart_status_i[h];
      pwr_hart_status[h].parked   = hart_status_i[h].parked && l1_idle_i;
      pwr_hart_status[h].sleeping = hart_status_i[h].sleeping && l1_idle_i;
    end
  end

  // Watched ports: the host slave after the gate, the refill and core managers, and the
  // narrow master at the cluster side of its bridge. Their monitors, and the SoC face's
  // counters of QACTIVE, take the system resets of those ports; the channel state takes the
  // power-on resets.
  assign pwr_axi_req = {ext_mon_req_i, core_mon_req_i, refill_mon_req_i, host_mon_req_o};
  assign pwr_axi_rsp = {ext_mon_rsp_i, core_mon_rsp_i, refill_mon_rsp_i, host_mon_rsp_i};

  nj_power #(
      .Cfg      (Cfg),
      .NumAxiMon(NumAxiMon)
  ) u_power (
      .clk_i              (clk_i),
      .rst_ni             (rst_no),
      .sys_rst_ni         (sys_rst_no),
      .soc_clk_i          (soc_clk_i),
      .soc_rst_ni         (soc_rst_no),
      .soc_sys_rst_ni     (soc_sys_rst_no),
      .qreqn_i            (qreqn_i),
      .qacceptn_o         (qacceptn_o),
      .qdeny_o            (qdeny_o),
      .qactive_o          (qactive_o),
      .hart_status_i      (pwr_hart_status),
      .dma_idle_i         (dma_idle_i),
      .sys_rst_held_i     (sys_rst_held),
      .axi_req_i          (pwr_axi_req),
      .axi_rsp_i          (pwr_axi_rsp),
      .host_closed_i      (host_closed),
      .host_waiting_i     (host_waiting),
      .dmi_pending_i      (dmi_pending),
      .timeout_i          (qch_timeout),
      .soc_host_req_i     (soc_host_req_i),
      .soc_host_rsp_i     (soc_host_rsp_i),
      .soc_dmi_pending_i  (soc_dmi_pending),
      .soc_face_hold_i    (soc_face_hold),
      .irq_ext_i          (irq_ext_i),
      .rtc_i              (rtc_i),
      .mtimecmp_min_i     (mtimecmp_min),
      .mtimecmp_settling_i(mtimecmp_settling),
      .mtime_o            (pwr_mtime),
      .host_stop_o        (host_stop),
      .dma_launch_stop_o  (dma_launch_stop_o),
      .evt_deny_o         (evt_qch_deny)
  );

endmodule
