// nj_cluster_body: the cluster behind its SoC boundary, with packed-struct ports.
//
// Cluster domain (clk_i): NumHarts core complexes, the shared L1 instruction cache, the
// TCDM (crossbar and SECDED banks), the narrow AXI interconnect with the AXI-to-TCDM
// adapter, the control block and the DMA engine. SoC domain (soc_clk_i): the SoC faces of
// the AXI CDC bridges of the 64-bit host slave and the 64-bit narrow master, as
// nj_axi_req_t and nj_axi_rsp_t, and of the DMA manager (Cfg.DmaDataWidth data). Each
// domain has its own reset synchronizer; irq_ext_i crosses through two-flop synchronizers.
// The power controller (nj_power) answers the Q-channel, holds new host requests in
// nj_power_host_gate and counts mtime (rtc_i edges) in the SoC domain, so that it runs while
// clk_i is stopped. nj_cluster maps the flat SoC ports onto these.
// Debug: the debug module (with its DMI crossing) is reset by the power-on resets only;
// its ndmreset resets everything else through a second reset synchronizer per domain,
// except the TCDM's memory initialization and contents and the SoC-face drains
// (nj_axi_face_drain, one each at the narrow master's and the DMA's SoC face), which drain
// the faces through the reset sequence of nj_cluster_resets.
// Latency: host access to TCDM about 12 cluster cycles plus the two crossings.
module nj_cluster_body
  import nj_pkg::*;
#(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned NumHarts = Cfg.NumHarts,
    localparam int unsigned DmaWidth = Cfg.DmaDataWidth
) (
    // clocks, resets, straps
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                soc_clk_i,
    input  logic                soc_rst_ni,
    input  logic                test_mode_i,
    input  logic [    XLen-1:0] hart_id_base_i,
    // host AXI4 slave, SoC face of its CDC bridge
    input  nj_axi_req_t         soc_host_req_i,
    output nj_axi_rsp_t         soc_host_rsp_o,
    // narrow AXI4 master, SoC face of its CDC bridge
    output nj_axi_req_t         soc_ext_req_o,
    input  nj_axi_rsp_t         soc_ext_rsp_i,
    // DMA AXI4 manager, SoC face of its CDC bridge
    output logic                              soc_dma_aw_valid_o,
    input  logic                              soc_dma_aw_ready_i,
    output nj_dma_pkg::nj_dma_ax_t            soc_dma_aw_o,
    output logic                              soc_dma_w_valid_o,
    input  logic                              soc_dma_w_ready_i,
    output logic [DmaWidth-1:0]               soc_dma_w_data_o,
    output logic [DmaWidth/8-1:0]             soc_dma_w_strb_o,
    output logic                              soc_dma_w_last_o,
    input  logic                              soc_dma_b_valid_i,
    output logic                              soc_dma_b_ready_o,
    input  nj_dma_pkg::nj_dma_b_t             soc_dma_b_i,
    output logic                              soc_dma_ar_valid_o,
    input  logic                              soc_dma_ar_ready_i,
    output nj_dma_pkg::nj_dma_ax_t            soc_dma_ar_o,
    input  logic                              soc_dma_r_valid_i,
    output logic                              soc_dma_r_ready_o,
    input  logic [nj_dma_pkg::DmaIdWidth-1:0] soc_dma_r_id_i,
    input  logic [DmaWidth-1:0]               soc_dma_r_data_i,
    input  nj_axi_resp_e                      soc_dma_r_resp_i,
    input  logic                              soc_dma_r_last_i,
    // interrupts and time
    input  logic [NumHarts-1:0] irq_ext_i,
    input  logic                rtc_i,
    output logic                irq_eoc_o,
    output logic                irq_dma_o,
    output logic                irq_err_o,
    // memory built-in self-test port (cluster clock, effective in test mode only)
    input  logic                mbist_en_i,
    input  logic                mbist_req_i,
    input  logic                mbist_we_i,
    input  logic [         7:0] mbist_bank_i,
    input  logic [         8:0] mbist_addr_i,
    input  logic [        71:0] mbist_wdata_i,
    output logic [        71:0] mbist_rdata_o,
    output logic                mbist_rvalid_o,
    // AMBA Q-channel (QREQn asynchronous, QACTIVE on soc_clk_i, the others on clk_i)
    input  logic                qreqn_i,
    output logic                qacceptn_o,
    output logic                qdeny_o,
    output logic                qactive_o,
    // debug module interface, SoC domain
    input  logic                dmi_req_valid_i,
    output logic                dmi_req_ready_o,
    input  nj_debug_pkg::nj_dmi_req_t dmi_req_i,
    output logic                dmi_rsp_valid_o,
    input  logic                dmi_rsp_ready_i,
    output nj_debug_pkg::nj_dmi_rsp_t dmi_rsp_o
);

  localparam int unsigned NumStreams = Cfg.NumStreams;
  localparam int unsigned PortsPerHart = 1 + NumStreams;
  localparam int unsigned NumTcdmPorts = nj_cfg_pkg::tcdm_ports(Cfg);
  localparam int unsigned DmaPortBase = NumHarts * PortsPerHart;
  localparam int unsigned HostTcdmPort = NumTcdmPorts - 1;

  localparam int unsigned MgrHost = 0;
  localparam int unsigned MgrRefill = 1;
  localparam int unsigned MgrCores = 2;
  localparam int unsigned NumMgrs = 3;
  localparam int unsigned SubTcdm = 0;
  localparam int unsigned SubCtrl = 1;
  localparam int unsigned SubDma = 2;
  localparam int unsigned SubExt = 3;
  localparam int unsigned NumSubs = 4;

  // SoC-face drains. The narrow master's face: at most 4 accepted AWs with W beats owed
  // (its AW gate's bound). The DMA's face: the engine's outstanding-burst limits, so its
  // AW gate never closes.
  localparam int unsigned ExtFaceMaxWrOpen = 4;
  localparam int unsigned DmaFaceMaxWrOpen = Cfg.DmaMaxWrites;
  localparam int unsigned DmaFaceMaxOpen =
      (Cfg.DmaMaxReads > Cfg.DmaMaxWrites) ? Cfg.DmaMaxReads : Cfg.DmaMaxWrites;
  localparam int unsigned DmaRWidth = nj_dma_pkg::DmaIdWidth + DmaWidth + 2;

  if (!nj_cfg_pkg::cfg_check(Cfg)) begin : gen_cfg_check
    $error("nj_cluster_body: the configuration record fails nj_cfg_pkg::cfg_check");
  end

  // ---------------------------------------------------------------------------------------
  // Resets and synchronized levels
  // ---------------------------------------------------------------------------------------
  // rst_n, soc_rst_n: power-on resets (debug module, DMI crossing, TCDM). sys_rst_n,
  // soc_sys_rst_n: power-on reset or ndmreset (everything else).
  logic                rst_n;
  logic                soc_rst_n;
  logic                sys_rst_n;
  logic                soc_sys_rst_n;
  logic                ndmreset;
  logic                sys_rst_held;
  logic                soc_drain;
  logic                soc_face_hold;
  logic                ext_drain_open;
  logic                dma_drain_open;
  logic                soc_face_open;
  logic [NumHarts-1:0] irq_ext_sync;

  assign soc_face_open = ext_drain_open || dma_drain_open;

  // ndmreset is a register of the debug module (cluster domain); the reset sequence puts
  // the faces in drain mode (soc_drain, a register) before the system resets assert and
  // releases them once the faces have nothing open (soc_face_open, from the drains' flops).
  nj_cluster_resets u_resets (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .soc_clk_i     (soc_clk_i),
      .soc_rst_ni    (soc_rst_ni),
      .test_mode_i   (test_mode_i),
      .ndmreset_i    (ndmreset),
      .face_open_i    (soc_face_open),
      .rst_no         (rst_n),
      .soc_rst_no     (soc_rst_n),
      .sys_rst_no     (sys_rst_n),
      .soc_sys_rst_no (soc_sys_rst_n),
      .soc_drain_o    (soc_drain),
      .soc_face_hold_o(soc_face_hold),
      .sys_rst_held_o (sys_rst_held)
  );

  nj_cdc_sync #(
      .Width(NumHarts)
  ) u_level_sync (
      .clk_i (clk_i),
      .rst_ni(sys_rst_n),
      .d_i   (irq_ext_i),
      .q_o   (irq_ext_sync)
  );

  // ---------------------------------------------------------------------------------------
  // CDC bridges of the host slave and the narrow master
  // ---------------------------------------------------------------------------------------
  nj_axi_req_t [NumMgrs-1:0] mgr_req;
  nj_axi_rsp_t [NumMgrs-1:0] mgr_rsp;
  nj_axi_req_t [NumSubs-1:0] sub_req;
  nj_axi_rsp_t [NumSubs-1:0] sub_rsp;

  nj_axi_req_t host_bridge_req;
  nj_axi_rsp_t host_bridge_rsp;
  logic        host_stop;
  logic        host_closed;
  logic        host_waiting;

  // The host slave's SoC face passes no handshake in drain mode (soc_drain, a register):
  // the reset sequence resets the bridge's cluster side before its SoC side, and between
  // the two the SoC side's synchronized pointers of the side in reset would show entries
  // that are not there.
  nj_axi_req_t soc_host_req;
  nj_axi_rsp_t soc_host_rsp;

  always_comb begin : proc_host_face
    soc_host_req            = soc_host_req_i;
    soc_host_req.aw_valid   = soc_host_req_i.aw_valid && !soc_drain;
    soc_host_req.w_valid    = soc_host_req_i.w_valid && !soc_drain;
    soc_host_req.ar_valid   = soc_host_req_i.ar_valid && !soc_drain;
    soc_host_req.b_ready    = soc_host_req_i.b_ready && !soc_drain;
    soc_host_req.r_ready    = soc_host_req_i.r_ready && !soc_drain;
    soc_host_rsp_o          = soc_host_rsp;
    soc_host_rsp_o.aw_ready = soc_host_rsp.aw_ready && !soc_drain;
    soc_host_rsp_o.w_ready  = soc_host_rsp.w_ready && !soc_drain;
    soc_host_rsp_o.ar_ready = soc_host_rsp.ar_ready && !soc_drain;
    soc_host_rsp_o.b_valid  = soc_host_rsp.b_valid && !soc_drain;
    soc_host_rsp_o.r_valid  = soc_host_rsp.r_valid && !soc_drain;
  end

  nj_axi_cdc_bridge #(
      .Depth (HostCdcDepth),
      .RDepth(HostCdcRDepth)
  ) u_host_bridge (
      .src_clk_i (soc_clk_i),
      .src_rst_ni(soc_sys_rst_n),
      .src_req_i (soc_host_req),
      .src_rsp_o (soc_host_rsp),
      .dst_clk_i (clk_i),
      .dst_rst_ni(sys_rst_n),
      .dst_req_o (host_bridge_req),
      .dst_rsp_i (host_bridge_rsp)
  );

  // New host AW and AR wait in the bridge's CDC FIFOs while the power controller stops them.
  nj_power_host_gate u_host_gate (
      .clk_i    (clk_i),
      .rst_ni   (sys_rst_n),
      .stop_i   (host_stop),
      .closed_o (host_closed),
      .waiting_o(host_waiting),
      .up_req_i (host_bridge_req),
      .up_rsp_o (host_bridge_rsp),
      .dn_req_o (mgr_req[MgrHost]),
      .dn_rsp_i (mgr_rsp[MgrHost])
  );

  nj_axi_req_t ext_bridge_req;
  nj_axi_rsp_t ext_bridge_rsp;

  nj_axi_cdc_bridge u_ext_bridge (
      .src_clk_i (clk_i),
      .src_rst_ni(sys_rst_n),
      .src_req_i (sub_req[SubExt]),
      .src_rsp_o (sub_rsp[SubExt]),
      .dst_clk_i (soc_clk_i),
      .dst_rst_ni(soc_sys_rst_n),
      .dst_req_o (ext_bridge_req),
      .dst_rsp_i (ext_bridge_rsp)
  );

  // SoC face of the narrow master. AW and AR pass as whole records (the drain takes the AW
  // length from its len field), B whole, R without last. At most every interconnect
  // manager's counted transactions are open there: a transaction stays counted until its
  // answer has crossed back.
  localparam int unsigned ExtRWidth = $bits(nj_axi_r_t) - 1;

  logic [ExtRWidth-1:0] ext_bridge_r;
  logic                 ext_bridge_r_last;

  assign ext_bridge_rsp.r = {ext_bridge_r, ext_bridge_r_last};

  nj_axi_face_drain #(
      .AxWidth  ($bits(nj_axi_ax_t)),
      .DataWidth(AxiDataWidth),
      .BWidth   ($bits(nj_axi_b_t)),
      .RWidth   (ExtRWidth),
      .MaxOpen  (AxiIcSubPortMaxTxn),
      .MaxWrOpen(ExtFaceMaxWrOpen)
  ) u_ext_drain (
      .clk_i       (soc_clk_i),
      .rst_ni      (soc_rst_n),
      .drain_i     (soc_drain),
      .m_aw_valid_i(ext_bridge_req.aw_valid),
      .m_aw_ready_o(ext_bridge_rsp.aw_ready),
      .m_aw_i      (ext_bridge_req.aw),
      .m_aw_len_i  (ext_bridge_req.aw.len),
      .m_w_valid_i (ext_bridge_req.w_valid),
      .m_w_ready_o (ext_bridge_rsp.w_ready),
      .m_w_data_i  (ext_bridge_req.w.data),
      .m_w_strb_i  (ext_bridge_req.w.strb),
      .m_w_last_i  (ext_bridge_req.w.last),
      .m_b_valid_o (ext_bridge_rsp.b_valid),
      .m_b_ready_i (ext_bridge_req.b_ready),
      .m_b_o       (ext_bridge_rsp.b),
      .m_ar_valid_i(ext_bridge_req.ar_valid),
      .m_ar_ready_o(ext_bridge_rsp.ar_ready),
      .m_ar_i      (ext_bridge_req.ar),
      .m_r_valid_o (ext_bridge_rsp.r_valid),
      .m_r_ready_i (ext_bridge_req.r_ready),
      .m_r_o       (ext_bridge_r),
      .m_r_last_o  (ext_bridge_r_last),
      .s_aw_valid_o(soc_ext_req_o.aw_valid),
      .s_aw_ready_i(soc_ext_rsp_i.aw_ready),
      .s_aw_o      (soc_ext_req_o.aw),
      .s_aw_len_o  (),
      .s_w_valid_o (soc_ext_req_o.w_valid),
      .s_w_ready_i (soc_ext_rsp_i.w_ready),
      .s_w_data_o  (soc_ext_req_o.w.data),
      .s_w_strb_o  (soc_ext_req_o.w.strb),
      .s_w_last_o  (soc_ext_req_o.w.last),
      .s_b_valid_i (soc_ext_rsp_i.b_valid),
      .s_b_ready_o (soc_ext_req_o.b_ready),
      .s_b_i       (soc_ext_rsp_i.b),
      .s_ar_valid_o(soc_ext_req_o.ar_valid),
      .s_ar_ready_i(soc_ext_rsp_i.ar_ready),
      .s_ar_o      (soc_ext_req_o.ar),
      .s_r_valid_i (soc_ext_rsp_i.r_valid),
      .s_r_ready_o (soc_ext_req_o.r_ready),
      .s_r_i       (soc_ext_rsp_i.r[ExtRWidth:1]),
      .s_r_last_i  (soc_ext_rsp_i.r.last),
      .open_o      (ext_drain_open),
      .busy_o      ()
  );

  // ---------------------------------------------------------------------------------------
  // Narrow AXI interconnect and its subordinates
  // ---------------------------------------------------------------------------------------
  nj_axi_interconnect #(
      .Cfg(Cfg)
  ) u_interconnect (
      .clk_i    (clk_i),
      .rst_ni   (sys_rst_n),
      .mgr_req_i(mgr_req),
      .mgr_rsp_o(mgr_rsp),
      .sub_req_o(sub_req),
      .sub_rsp_i(sub_rsp)
  );

  nj_tcdm_req_t [NumTcdmPorts-1:0] tcdm_req;
  nj_tcdm_src_e [NumTcdmPorts-1:0] tcdm_src;
  logic         [NumTcdmPorts-1:0] tcdm_req_valid;
  logic         [NumTcdmPorts-1:0] tcdm_gnt;
  nj_tcdm_rsp_t [NumTcdmPorts-1:0] tcdm_rsp;

  nj_axi_to_tcdm #(
      .Cfg     (Cfg),
      .MgrFetch(MgrRefill),
      .MgrCore (MgrCores)
  ) u_axi_to_tcdm (
      .clk_i           (clk_i),
      .rst_ni          (sys_rst_n),
      .axi_req_i       (sub_req[SubTcdm]),
      .axi_rsp_o       (sub_rsp[SubTcdm]),
      .tcdm_req_valid_o(tcdm_req_valid[HostTcdmPort]),
      .tcdm_req_o      (tcdm_req[HostTcdmPort]),
      .tcdm_src_o      (tcdm_src[HostTcdmPort]),
      .tcdm_gnt_i      (tcdm_gnt[HostTcdmPort]),
      .tcdm_rsp_i      (tcdm_rsp[HostTcdmPort])
  );

  // ---------------------------------------------------------------------------------------
  // Core complexes
  // ---------------------------------------------------------------------------------------
  nj_hart_ctrl_t   [NumHarts-1:0] hart_ctrl;
  nj_hart_ctrl_t   [NumHarts-1:0] hart_ctrl_ctrl;
  nj_hart_status_t [NumHarts-1:0] hart_status;
  nj_perf_event_t  [NumHarts-1:0] hart_perf;
  logic            [NumHarts-1:0] hart_mtie;
  logic            [NumHarts-1:0] l1_req_valid;
  nj_l1_req_t      [NumHarts-1:0] l1_req;
  logic            [NumHarts-1:0] l1_req_ready;
  nj_l1_rsp_t      [NumHarts-1:0] l1_rsp;
  logic            [NumHarts-1:0] l1_flush_req;
  logic            [NumHarts-1:0] l1_flush_ack;
  logic            [NumHarts-1:0] periph_req_valid;
  nj_mem32_req_t   [NumHarts-1:0] periph_req;
  logic            [NumHarts-1:0] periph_req_ready;
  nj_mem32_rsp_t   [NumHarts-1:0] periph_rsp;
  logic            [NumHarts-1:0] ext_req_valid;
  nj_mem32_req_t   [NumHarts-1:0] ext_req;
  logic            [NumHarts-1:0] ext_req_ready;
  nj_mem32_rsp_t   [NumHarts-1:0] ext_rsp;

  // ---------------------------------------------------------------------------------------
  // Debug module (power-on reset only)
  // ---------------------------------------------------------------------------------------
  nj_dbg_req_t [NumHarts-1:0] dbg_req;
  nj_dbg_rsp_t [NumHarts-1:0] dbg_rsp;
  // Debug activity for the power controller (cluster and SoC domain levels).
  logic dmi_pending;
  logic soc_dmi_pending;
  // The control block's mtime, read by the cores' time and timeh CSRs.
  logic [63:0] mtime;
  // mtime from the power controller (SoC-domain count, cluster-domain copy), and the least
  // MTIMECMP from the control block to the power controller's SoC-side compare.
  logic [63:0] pwr_mtime;
  logic [63:0] mtimecmp_min;
  logic        mtimecmp_settling;

  nj_debug #(
      .Cfg(Cfg)
  ) u_debug (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .soc_clk_i        (soc_clk_i),
      .soc_rst_ni       (soc_rst_n),
      .dmi_req_valid_i  (dmi_req_valid_i),
      .dmi_req_ready_o  (dmi_req_ready_o),
      .dmi_req_i        (dmi_req_i),
      .dmi_rsp_valid_o  (dmi_rsp_valid_o),
      .dmi_rsp_ready_i  (dmi_rsp_ready_i),
      .dmi_rsp_o        (dmi_rsp_o),
      .soc_dmi_pending_o(soc_dmi_pending),
      .dbg_req_o        (dbg_req),
      .dbg_rsp_i        (dbg_rsp),
      .sys_rst_held_i   (sys_rst_held),
      .ndmreset_o       (ndmreset),
      .dmi_pending_o    (dmi_pending)
  );

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart
    localparam int unsigned PortBase = h * PortsPerHart;

    // Master classes of the ECC log: the data port, then the stream ports.
    assign tcdm_src[PortBase] = TcdmSrcCore;
    for (genvar s = 0; s < NumStreams; s++) begin : gen_stream_src
      assign tcdm_src[PortBase+1+s] = TcdmSrcStream;
    end

    // Commit trace: read by the testbench through the hierarchy, unused in the design.
    /* verilator lint_off UNUSEDSIGNAL */
    nj_trace_int_t      trace_int;
    nj_trace_int_wb_t   trace_int_wb;
    nj_trace_fp_issue_t trace_fp_issue;
    nj_trace_fp_wb_t    trace_fp_wb;
    /* verilator lint_on UNUSEDSIGNAL */

    nj_core_complex #(
        .Cfg    (Cfg),
        .HartIdx(h)
    ) u_core_complex (
        .clk_i           (clk_i),
        .rst_ni          (sys_rst_n),
        .test_en_i       (test_mode_i),
        .hart_id_i       (hart_id_base_i + XLen'(h)),
        .hart_ctrl_i     (hart_ctrl[h]),
        .hart_status_o   (hart_status[h]),
        .perf_o          (hart_perf[h]),
        .mtime_i         (mtime),
        .mtie_o          (hart_mtie[h]),
        .dbg_req_i       (dbg_req[h]),
        .dbg_rsp_o       (dbg_rsp[h]),
        .l1_req_valid_o  (l1_req_valid[h]),
        .l1_req_o        (l1_req[h]),
        .l1_req_ready_i  (l1_req_ready[h]),
        .l1_rsp_i        (l1_rsp[h]),
        .l1_flush_req_o  (l1_flush_req[h]),
        .l1_flush_ack_i  (l1_flush_ack[h]),
        .tcdm_req_valid_o(tcdm_req_valid[PortBase+:PortsPerHart]),
        .tcdm_req_o      (tcdm_req[PortBase+:PortsPerHart]),
        .tcdm_gnt_i      (tcdm_gnt[PortBase+:PortsPerHart]),
        .tcdm_rsp_i      (tcdm_rsp[PortBase+:PortsPerHart]),
        .periph_req_valid_o(periph_req_valid[h]),
        .periph_req_o    (periph_req[h]),
        .periph_req_ready_i(periph_req_ready[h]),
        .periph_rsp_i    (periph_rsp[h]),
        .ext_req_valid_o (ext_req_valid[h]),
        .ext_req_o       (ext_req[h]),
        .ext_req_ready_i (ext_req_ready[h]),
        .ext_rsp_i       (ext_rsp[h]),
        .trace_int_o     (trace_int),
        .trace_int_wb_o  (trace_int_wb),
        .trace_fp_issue_o(trace_fp_issue),
        .trace_fp_wb_o   (trace_fp_wb)
    );
  end

  // ---------------------------------------------------------------------------------------
  // DMA engine: host window on the interconnect, the harts' peripheral ports through a
  // demux per hart, lanes on the crossbar ports reserved at DmaPortBase
  // ---------------------------------------------------------------------------------------
  logic          [NumHarts-1:0] ctrl_periph_req_valid;
  nj_mem32_req_t [NumHarts-1:0] ctrl_periph_req;
  logic          [NumHarts-1:0] ctrl_periph_req_ready;
  nj_mem32_rsp_t [NumHarts-1:0] ctrl_periph_rsp;
  logic          [NumHarts-1:0] dma_periph_req_valid;
  nj_mem32_req_t [NumHarts-1:0] dma_periph_req;
  logic          [NumHarts-1:0] dma_periph_req_ready;
  nj_mem32_rsp_t [NumHarts-1:0] dma_periph_rsp;
  logic          [NumHarts-1:0] dma_hart_irq;
  logic          [         7:0] dma_evt_rd_beats;
  logic          [         7:0] dma_evt_wr_beats;
  logic                         dma_evt_busy;
  logic                         dma_evt_done;
  logic                         dma_evt_err;
  // The DMA's SoC face (its bridge side), in front of the drain.
  logic                              dma_face_aw_valid;
  logic                              dma_face_aw_ready;
  nj_dma_pkg::nj_dma_ax_t            dma_face_aw;
  logic                              dma_face_w_valid;
  logic                              dma_face_w_ready;
  logic [DmaWidth-1:0]               dma_face_w_data;
  logic [DmaWidth/8-1:0]             dma_face_w_strb;
  logic                              dma_face_w_last;
  logic                              dma_face_b_valid;
  logic                              dma_face_b_ready;
  nj_dma_pkg::nj_dma_b_t             dma_face_b;
  logic                              dma_face_ar_valid;
  logic                              dma_face_ar_ready;
  nj_dma_pkg::nj_dma_ax_t            dma_face_ar;
  logic                              dma_face_r_valid;
  logic                              dma_face_r_ready;
  logic [nj_dma_pkg::DmaIdWidth-1:0] dma_face_r_id;
  logic [DmaWidth-1:0]               dma_face_r_data;
  nj_axi_resp_e                      dma_face_r_resp;
  logic                              dma_face_r_last;
  // Between the DMA and the power controller: held launches and the idle level.
  logic                         dma_launch_stop;
  logic                         dma_idle;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_periph_demux
    nj_cluster_periph_demux u_periph_demux (
        .clk_i           (clk_i),
        .rst_ni          (sys_rst_n),
        .hart_req_valid_i(periph_req_valid[h]),
        .hart_req_i      (periph_req[h]),
        .hart_req_ready_o(periph_req_ready[h]),
        .hart_rsp_o      (periph_rsp[h]),
        .ctrl_req_valid_o(ctrl_periph_req_valid[h]),
        .ctrl_req_o      (ctrl_periph_req[h]),
        .ctrl_req_ready_i(ctrl_periph_req_ready[h]),
        .ctrl_rsp_i      (ctrl_periph_rsp[h]),
        .dma_req_valid_o (dma_periph_req_valid[h]),
        .dma_req_o       (dma_periph_req[h]),
        .dma_req_ready_i (dma_periph_req_ready[h]),
        .dma_rsp_i       (dma_periph_rsp[h])
    );

    // The control block leaves dma_irq low; the DMA engine drives it.
    always_comb begin : proc_hart_ctrl
      hart_ctrl[h]         = hart_ctrl_ctrl[h];
      hart_ctrl[h].dma_irq = dma_hart_irq[h];
    end
  end

  nj_dma #(
      .Cfg(Cfg)
  ) u_dma (
      .clk_i             (clk_i),
      .clk_front_i       (clk_i),
      .clk_cdc_i         (clk_i),
      .clk_tcdm_i        (clk_i),
      .clk_realign_i     (clk_i),
      .rst_ni            (sys_rst_n),
      .soc_clk_i         (soc_clk_i),
      .soc_rst_ni        (soc_sys_rst_n),
      .axi_req_i         (sub_req[SubDma]),
      .axi_rsp_o         (sub_rsp[SubDma]),
      .periph_req_valid_i(dma_periph_req_valid),
      .periph_req_i      (dma_periph_req),
      .periph_req_ready_o(dma_periph_req_ready),
      .periph_rsp_o      (dma_periph_rsp),
      .tcdm_req_valid_o  (tcdm_req_valid[DmaPortBase+:Cfg.DmaLanes]),
      .tcdm_req_o        (tcdm_req[DmaPortBase+:Cfg.DmaLanes]),
      .tcdm_gnt_i        (tcdm_gnt[DmaPortBase+:Cfg.DmaLanes]),
      .tcdm_rsp_i        (tcdm_rsp[DmaPortBase+:Cfg.DmaLanes]),
      .launch_stop_i     (dma_launch_stop),
      .idle_o            (dma_idle),
      .evt_rd_beats_o    (dma_evt_rd_beats),
      .evt_wr_beats_o    (dma_evt_wr_beats),
      .evt_busy_o        (dma_evt_busy),
      .evt_done_o        (dma_evt_done),
      .evt_err_o         (dma_evt_err),
      .hart_irq_o        (dma_hart_irq),
      .soc_aw_valid_o    (dma_face_aw_valid),
      .soc_aw_ready_i    (dma_face_aw_ready),
      .soc_aw_o          (dma_face_aw),
      .soc_w_valid_o     (dma_face_w_valid),
      .soc_w_ready_i     (dma_face_w_ready),
      .soc_w_data_o      (dma_face_w_data),
      .soc_w_strb_o      (dma_face_w_strb),
      .soc_w_last_o      (dma_face_w_last),
      .soc_b_valid_i     (dma_face_b_valid),
      .soc_b_ready_o     (dma_face_b_ready),
      .soc_b_i           (dma_face_b),
      .soc_ar_valid_o    (dma_face_ar_valid),
      .soc_ar_ready_i    (dma_face_ar_ready),
      .soc_ar_o          (dma_face_ar),
      .soc_r_valid_i     (dma_face_r_valid),
      .soc_r_ready_o     (dma_face_r_ready),
      .soc_r_id_i        (dma_face_r_id),
      .soc_r_data_i      (dma_face_r_data),
      .soc_r_resp_i      (dma_face_r_resp),
      .soc_r_last_i      (dma_face_r_last)
  );

  // SoC face of the DMA manager. R passes as ID, data and response; the drain takes the
  // AW length from the record's len field.
  logic [DmaRWidth-1:0] dma_face_r;
  logic [DmaRWidth-1:0] soc_dma_r;

  assign {dma_face_r_id, dma_face_r_data, dma_face_r_resp} = dma_face_r;
  assign soc_dma_r = {soc_dma_r_id_i, soc_dma_r_data_i, soc_dma_r_resp_i};

  nj_axi_face_drain #(
      .AxWidth  ($bits(nj_dma_pkg::nj_dma_ax_t)),
      .DataWidth(DmaWidth),
      .BWidth   ($bits(nj_dma_pkg::nj_dma_b_t)),
      .RWidth   (DmaRWidth),
      .MaxOpen  (DmaFaceMaxOpen),
      .MaxWrOpen(DmaFaceMaxWrOpen)
  ) u_dma_drain (
      .clk_i       (soc_clk_i),
      .rst_ni      (soc_rst_n),
      .drain_i     (soc_drain),
      .m_aw_valid_i(dma_face_aw_valid),
      .m_aw_ready_o(dma_face_aw_ready),
      .m_aw_i      (dma_face_aw),
      .m_aw_len_i  (dma_face_aw.len),
      .m_w_valid_i (dma_face_w_valid),
      .m_w_ready_o (dma_face_w_ready),
      .m_w_data_i  (dma_face_w_data),
      .m_w_strb_i  (dma_face_w_strb),
      .m_w_last_i  (dma_face_w_last),
      .m_b_valid_o (dma_face_b_valid),
      .m_b_ready_i (dma_face_b_ready),
      .m_b_o       (dma_face_b),
      .m_ar_valid_i(dma_face_ar_valid),
      .m_ar_ready_o(dma_face_ar_ready),
      .m_ar_i      (dma_face_ar),
      .m_r_valid_o (dma_face_r_valid),
      .m_r_ready_i (dma_face_r_ready),
      .m_r_o       (dma_face_r),
      .m_r_last_o  (dma_face_r_last),
      .s_aw_valid_o(soc_dma_aw_valid_o),
      .s_aw_ready_i(soc_dma_aw_ready_i),
      .s_aw_o      (soc_dma_aw_o),
      .s_aw_len_o  (),
      .s_w_valid_o (soc_dma_w_valid_o),
      .s_w_ready_i (soc_dma_w_ready_i),
      .s_w_data_o  (soc_dma_w_data_o),
      .s_w_strb_o  (soc_dma_w_strb_o),
      .s_w_last_o  (soc_dma_w_last_o),
      .s_b_valid_i (soc_dma_b_valid_i),
      .s_b_ready_o (soc_dma_b_ready_o),
      .s_b_i       (soc_dma_b_i),
      .s_ar_valid_o(soc_dma_ar_valid_o),
      .s_ar_ready_i(soc_dma_ar_ready_i),
      .s_ar_o      (soc_dma_ar_o),
      .s_r_valid_i (soc_dma_r_valid_i),
      .s_r_ready_o (soc_dma_r_ready_o),
      .s_r_i       (soc_dma_r),
      .s_r_last_i  (soc_dma_r_last_i),
      .open_o      (dma_drain_open),
      .busy_o      ()
  );

  for (genvar l = 0; l < Cfg.DmaLanes; l++) begin : gen_dma_lane_src
    assign tcdm_src[DmaPortBase+l] = TcdmSrcDma;
  end

  // ---------------------------------------------------------------------------------------
  // Shared L1 instruction cache and the cores' external accesses
  // ---------------------------------------------------------------------------------------
  logic l1_miss;
  logic l1_idle;

  nj_l1_icache #(
      .Cfg(Cfg)
  ) u_l1_icache (
      .clk_i          (clk_i),
      .rst_ni         (sys_rst_n),
      .l0_req_valid_i (l1_req_valid),
      .l0_req_i       (l1_req),
      .l0_req_ready_o (l1_req_ready),
      .l0_rsp_o       (l1_rsp),
      .l0_flush_req_i (l1_flush_req),
      .l0_flush_ack_o (l1_flush_ack),
      .axi_req_o      (mgr_req[MgrRefill]),
      .axi_rsp_i      (mgr_rsp[MgrRefill]),
      .l1_miss_o      (l1_miss),
      .idle_o         (l1_idle)
  );

  nj_axi_from_mem32 #(
      .Cfg(Cfg)
  ) u_core_ext (
      .clk_i          (clk_i),
      .rst_ni         (sys_rst_n),
      .mem_req_valid_i(ext_req_valid),
      .mem_req_i      (ext_req),
      .mem_req_ready_o(ext_req_ready),
      .mem_rsp_o      (ext_rsp),
      .axi_req_o      (mgr_req[MgrCores]),
      .axi_rsp_i      (mgr_rsp[MgrCores])
  );

  // ---------------------------------------------------------------------------------------
  // TCDM
  // ---------------------------------------------------------------------------------------
  nj_tcdm_cfg_t     tcdm_cfg;
  nj_tcdm_status_t  tcdm_status;
  nj_tcdm_ecc_evt_t tcdm_ecc;
  logic             mbist_en;

  // The MBIST port acts only in test mode.
  assign mbist_en = mbist_en_i && test_mode_i;

  // init_rst_ni is the power-on reset alone: a debug-module reset of the cluster must not
  // rerun the memory initialization.
  nj_tcdm #(
      .Cfg(Cfg)
  ) u_tcdm (
      .clk_i           (clk_i),
      // ndmreset resets the crossbar and the bank pipelines with their masters; the memory
      // initialization runs after the power-on reset only, so ndmreset keeps the contents.
      .rst_ni          (sys_rst_n),
      .init_rst_ni     (rst_n),
      .port_req_valid_i(tcdm_req_valid),
      .port_req_i      (tcdm_req),
      .port_src_i      (tcdm_src),
      .port_gnt_o      (tcdm_gnt),
      .port_rsp_o      (tcdm_rsp),
      .cfg_i           (tcdm_cfg),
      .status_o        (tcdm_status),
      .ecc_o           (tcdm_ecc),
      .mbist_en_i      (mbist_en),
      .mbist_req_i     (mbist_req_i),
      .mbist_we_i      (mbist_we_i),
      .mbist_bank_i    (mbist_bank_i),
      .mbist_row_i     (mbist_addr_i),
      .mbist_wdata_i   (mbist_wdata_i),
      .mbist_rdata_o   (mbist_rdata_o),
      .mbist_rvalid_o  (mbist_rvalid_o)
  );

  // ---------------------------------------------------------------------------------------
  // Control block
  // ---------------------------------------------------------------------------------------
  nj_ctrl_pkg::nj_ctrl_evt_t cluster_event;

  logic [15:0] qch_timeout;
  logic        evt_qch_deny;

  always_comb begin : proc_cluster_event
    cluster_event              = '0;
    cluster_event.qch_deny     = evt_qch_deny;
    cluster_event.l1_miss      = l1_miss;
    cluster_event.dma_rd_beats = dma_evt_rd_beats;
    cluster_event.dma_wr_beats = dma_evt_wr_beats;
    cluster_event.dma_busy     = dma_evt_busy;
    cluster_event.dma_done     = dma_evt_done;
    cluster_event.dma_err      = dma_evt_err;
  end

  nj_ctrl #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (sys_rst_n),
      .axi_req_i         (sub_req[SubCtrl]),
      .axi_rsp_o         (sub_rsp[SubCtrl]),
      .periph_req_valid_i(ctrl_periph_req_valid),
      .periph_req_i      (ctrl_periph_req),
      .periph_req_ready_o(ctrl_periph_req_ready),
      .periph_rsp_o      (ctrl_periph_rsp),
      .hart_ctrl_o       (hart_ctrl_ctrl),
      .hart_status_i     (hart_status),
      .perf_i            (hart_perf),
      .mtie_i            (hart_mtie),
      .hart_id_base_i    (hart_id_base_i),
      .irq_ext_i         (irq_ext_sync),
      .mtime_i           (pwr_mtime),
      .evt_i             (cluster_event),
      .tcdm_cfg_o        (tcdm_cfg),
      .tcdm_ecc_i        (tcdm_ecc),
      .tcdm_status_i     (tcdm_status),
      .qch_timeout_o     (qch_timeout),
      .mtime_o           (mtime),
      .mtimecmp_min_o    (mtimecmp_min),
      .mtimecmp_settling_o(mtimecmp_settling),
      .irq_eoc_o         (irq_eoc_o),
      .irq_dma_o         (irq_dma_o),
      .irq_err_o         (irq_err_o)
  );

  // ---------------------------------------------------------------------------------------
  // Power controller: Q-channel, quiesce of the host slave, the DMA and the AXI ports
  // ---------------------------------------------------------------------------------------
  localparam int unsigned NumAxiMon = 4;

  nj_axi_req_t     [NumAxiMon-1:0] pwr_axi_req;
  nj_axi_rsp_t     [NumAxiMon-1:0] pwr_axi_rsp;
  nj_hart_status_t [ NumHarts-1:0] pwr_hart_status;

  // A hart is quiet for the power controller only while the shared instruction fetch is
  // idle too: the L0s and the L1 run on the ungated clock, and a sleeping hart's L0 looks
  // up nothing (nj_core_complex), so an idle L1 (its register: the previous cycle, which
  // includes the L0 requests of that cycle) means no refill can start any more.
  always_comb begin : proc_pwr_hart_status
    for (int unsigned h = 0; h < NumHarts; h++) begin
      pwr_hart_status[h]          = hart_status[h];
      pwr_hart_status[h].parked   = hart_status[h].parked && l1_idle;
      pwr_hart_status[h].sleeping = hart_status[h].sleeping && l1_idle;
    end
  end

  // Watched ports: the host slave after the gate, the refill and core managers, and the
  // narrow master at the cluster side of its bridge. Their monitors, and the SoC face's
  // counters of QACTIVE, take the system resets of those ports; the channel state takes the
  // power-on resets.
  assign pwr_axi_req = {sub_req[SubExt], mgr_req[MgrCores], mgr_req[MgrRefill], mgr_req[MgrHost]};
  assign pwr_axi_rsp = {sub_rsp[SubExt], mgr_rsp[MgrCores], mgr_rsp[MgrRefill], mgr_rsp[MgrHost]};

  nj_power #(
      .Cfg      (Cfg),
      .NumAxiMon(NumAxiMon)
  ) u_power (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .sys_rst_ni       (sys_rst_n),
      .soc_clk_i        (soc_clk_i),
      .soc_rst_ni       (soc_rst_n),
      .soc_sys_rst_ni   (soc_sys_rst_n),
      .qreqn_i          (qreqn_i),
      .qacceptn_o       (qacceptn_o),
      .qdeny_o          (qdeny_o),
      .qactive_o        (qactive_o),
      .hart_status_i    (pwr_hart_status),
      .dma_idle_i       (dma_idle),
      .sys_rst_held_i   (sys_rst_held),
      .axi_req_i        (pwr_axi_req),
      .axi_rsp_i        (pwr_axi_rsp),
      .host_closed_i    (host_closed),
      .host_waiting_i   (host_waiting),
      .dmi_pending_i    (dmi_pending),
      .timeout_i        (qch_timeout),
      .soc_host_req_i   (soc_host_req_i),
      .soc_host_rsp_i   (soc_host_rsp_o),
      .soc_dmi_pending_i(soc_dmi_pending),
      .soc_face_hold_i  (soc_face_hold),
      .irq_ext_i        (irq_ext_i),
      .rtc_i            (rtc_i),
      .mtimecmp_min_i   (mtimecmp_min),
      .mtimecmp_settling_i(mtimecmp_settling),
      .mtime_o          (pwr_mtime),
      .host_stop_o      (host_stop),
      .dma_launch_stop_o(dma_launch_stop),
      .evt_deny_o       (evt_qch_deny)
  );

endmodule
