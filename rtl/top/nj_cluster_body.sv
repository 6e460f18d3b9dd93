// nj_cluster_body: the cluster behind its SoC boundary, with packed-struct ports.
//
// Cluster domain (clk_i): NumHarts core complexes, the shared L1 instruction cache, the
// TCDM (crossbar and SECDED banks), the narrow AXI interconnect with the AXI-to-TCDM
// adapter and the DMA engine. The SoC faces (nj_cluster_soc_face): the AXI CDC bridges of
// the 64-bit host slave and the 64-bit narrow master, as nj_axi_req_t and nj_axi_rsp_t, and
// the SoC-face drains of the host slave, the narrow master and the DMA manager.
// System control (nj_cluster_sys_ctrl): the reset tree (a reset synchronizer per domain,
// a second one per domain for the system resets), the debug module with its DMI crossing,
// the control block, the power controller with the host gate (Q-channel, mtime counted in
// the SoC domain so that it runs while clk_i is stopped) and the two-flop synchronizers of
// irq_ext_i. nj_cluster maps the flat SoC ports onto these.
// Debug: the debug module is reset by the power-on resets only; its ndmreset resets
// everything else, except the TCDM's memory initialization and contents and the SoC-face
// drains, for which the system resets stay asserted until every transaction accepted at a
// SoC face is answered and every owed W beat has been taken.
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

  if (!nj_cfg_pkg::cfg_check(Cfg)) begin : gen_cfg_check
    $error("nj_cluster_body: the configuration record fails nj_cfg_pkg::cfg_check");
  end

  // ---------------------------------------------------------------------------------------
  // Resets (nj_cluster_sys_ctrl) and the SoC faces
  // ---------------------------------------------------------------------------------------
  // rst_n, soc_rst_n: power-on resets (debug module, DMI crossing, TCDM). sys_rst_n,
  // soc_sys_rst_n: power-on reset or ndmreset (everything else).
  logic rst_n;
  logic soc_rst_n;
  logic sys_rst_n;
  logic soc_sys_rst_n;
  logic soc_drain;
  logic soc_face_open;

  nj_axi_req_t [NumMgrs-1:0] mgr_req;
  nj_axi_rsp_t [NumMgrs-1:0] mgr_rsp;
  nj_axi_req_t [NumSubs-1:0] sub_req;
  nj_axi_rsp_t [NumSubs-1:0] sub_rsp;

  // The host slave between its bridge and the power controller's host gate.
  nj_axi_req_t host_bridge_req;
  nj_axi_rsp_t host_bridge_rsp;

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

  nj_cluster_soc_face #(
      .Cfg(Cfg)
  ) u_soc_face (
      .clk_i             (clk_i),
      .sys_rst_ni        (sys_rst_n),
      .soc_clk_i         (soc_clk_i),
      .soc_rst_ni        (soc_rst_n),
      .soc_sys_rst_ni    (soc_sys_rst_n),
      .soc_host_req_i    (soc_host_req_i),
      .soc_host_rsp_o    (soc_host_rsp_o),
      .host_req_o        (host_bridge_req),
      .host_rsp_i        (host_bridge_rsp),
      .ext_req_i         (sub_req[SubExt]),
      .ext_rsp_o         (sub_rsp[SubExt]),
      .soc_ext_req_o     (soc_ext_req_o),
      .soc_ext_rsp_i     (soc_ext_rsp_i),
      .dma_aw_valid_i    (dma_face_aw_valid),
      .dma_aw_ready_o    (dma_face_aw_ready),
      .dma_aw_i          (dma_face_aw),
      .dma_w_valid_i     (dma_face_w_valid),
      .dma_w_ready_o     (dma_face_w_ready),
      .dma_w_data_i      (dma_face_w_data),
      .dma_w_strb_i      (dma_face_w_strb),
      .dma_w_last_i      (dma_face_w_last),
      .dma_b_valid_o     (dma_face_b_valid),
      .dma_b_ready_i     (dma_face_b_ready),
      .dma_b_o           (dma_face_b),
      .dma_ar_valid_i    (dma_face_ar_valid),
      .dma_ar_ready_o    (dma_face_ar_ready),
      .dma_ar_i          (dma_face_ar),
      .dma_r_valid_o     (dma_face_r_valid),
      .dma_r_ready_i     (dma_face_r_ready),
      .dma_r_id_o        (dma_face_r_id),
      .dma_r_data_o      (dma_face_r_data),
      .dma_r_resp_o      (dma_face_r_resp),
      .dma_r_last_o      (dma_face_r_last),
      .soc_dma_aw_valid_o(soc_dma_aw_valid_o),
      .soc_dma_aw_ready_i(soc_dma_aw_ready_i),
      .soc_dma_aw_o      (soc_dma_aw_o),
      .soc_dma_w_valid_o (soc_dma_w_valid_o),
      .soc_dma_w_ready_i (soc_dma_w_ready_i),
      .soc_dma_w_data_o  (soc_dma_w_data_o),
      .soc_dma_w_strb_o  (soc_dma_w_strb_o),
      .soc_dma_w_last_o  (soc_dma_w_last_o),
      .soc_dma_b_valid_i (soc_dma_b_valid_i),
      .soc_dma_b_ready_o (soc_dma_b_ready_o),
      .soc_dma_b_i       (soc_dma_b_i),
      .soc_dma_ar_valid_o(soc_dma_ar_valid_o),
      .soc_dma_ar_ready_i(soc_dma_ar_ready_i),
      .soc_dma_ar_o      (soc_dma_ar_o),
      .soc_dma_r_valid_i (soc_dma_r_valid_i),
      .soc_dma_r_ready_o (soc_dma_r_ready_o),
      .soc_dma_r_id_i    (soc_dma_r_id_i),
      .soc_dma_r_data_i  (soc_dma_r_data_i),
      .soc_dma_r_resp_i  (soc_dma_r_resp_i),
      .soc_dma_r_last_i  (soc_dma_r_last_i),
      .drain_i           (soc_drain),
      .face_open_o       (soc_face_open)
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


  // Debug requests and responses of the harts (debug module in nj_cluster_sys_ctrl).
  nj_dbg_req_t [NumHarts-1:0] dbg_req;
  nj_dbg_rsp_t [NumHarts-1:0] dbg_rsp;
  // The control block's mtime, read by the cores' time and timeh CSRs.
  logic [63:0] mtime;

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
  // DMA engine: host window on the interconnect, the harts' peripheral ports from the demux
  // per hart (nj_cluster_sys_ctrl), lanes on the crossbar ports reserved at DmaPortBase
  // ---------------------------------------------------------------------------------------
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
  // Between the DMA and the power controller: held launches and the idle level.
  logic                         dma_launch_stop;
  logic                         dma_idle;

  nj_dma #(
      .Cfg(Cfg)
  ) u_dma (
      .clk_i             (clk_i),
      .clk_front_i       (clk_i),
      .clk_cdc_i         (clk_i),
      .clk_tcdm_i        (clk_i),
      .clk_realign_i     (clk_i),
      .clk_evt_i         (clk_i),
      .rst_ni            (sys_rst_n),
      .blk_rst_ni        (sys_rst_n),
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
  // System control: reset tree, debug module, control block, power controller
  // ---------------------------------------------------------------------------------------
  nj_cluster_sys_ctrl #(
      .Cfg(Cfg)
  ) u_sys_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .soc_clk_i         (soc_clk_i),
      .soc_rst_ni        (soc_rst_ni),
      .test_mode_i       (test_mode_i),
      .hart_id_base_i    (hart_id_base_i),
      .rst_no            (rst_n),
      .soc_rst_no        (soc_rst_n),
      .sys_rst_no        (sys_rst_n),
      .soc_sys_rst_no    (soc_sys_rst_n),
      .soc_drain_o       (soc_drain),
      .face_open_i       (soc_face_open),
      .dmi_req_valid_i   (dmi_req_valid_i),
      .dmi_req_ready_o   (dmi_req_ready_o),
      .dmi_req_i         (dmi_req_i),
      .dmi_rsp_valid_o   (dmi_rsp_valid_o),
      .dmi_rsp_ready_i   (dmi_rsp_ready_i),
      .dmi_rsp_o         (dmi_rsp_o),
      .dbg_req_o         (dbg_req),
      .dbg_rsp_i         (dbg_rsp),
      .hart_ctrl_o       (hart_ctrl),
      .hart_status_i     (hart_status),
      .hart_perf_i       (hart_perf),
      .hart_mtie_i       (hart_mtie),
      .mtime_o           (mtime),
      .periph_req_valid_i(periph_req_valid),
      .periph_req_i      (periph_req),
      .periph_req_ready_o(periph_req_ready),
      .periph_rsp_o      (periph_rsp),
      .dma_req_valid_o   (dma_periph_req_valid),
      .dma_req_o         (dma_periph_req),
      .dma_req_ready_i   (dma_periph_req_ready),
      .dma_rsp_i         (dma_periph_rsp),
      .dma_hart_irq_i    (dma_hart_irq),
      .host_req_i        (host_bridge_req),
      .host_rsp_o        (host_bridge_rsp),
      .host_mon_req_o    (mgr_req[MgrHost]),
      .host_mon_rsp_i    (mgr_rsp[MgrHost]),
      .soc_host_req_i    (soc_host_req_i),
      .soc_host_rsp_i    (soc_host_rsp_o),
      .ctrl_req_i        (sub_req[SubCtrl]),
      .ctrl_rsp_o        (sub_rsp[SubCtrl]),
      .refill_mon_req_i  (mgr_req[MgrRefill]),
      .refill_mon_rsp_i  (mgr_rsp[MgrRefill]),
      .core_mon_req_i    (mgr_req[MgrCores]),
      .core_mon_rsp_i    (mgr_rsp[MgrCores]),
      .ext_mon_req_i     (sub_req[SubExt]),
      .ext_mon_rsp_i     (sub_rsp[SubExt]),
      .l1_miss_i         (l1_miss),
      .l1_idle_i         (l1_idle),
      .dma_evt_rd_beats_i(dma_evt_rd_beats),
      .dma_evt_wr_beats_i(dma_evt_wr_beats),
      .dma_evt_busy_i    (dma_evt_busy),
      .dma_evt_done_i    (dma_evt_done),
      .dma_evt_err_i     (dma_evt_err),
      .dma_idle_i        (dma_idle),
      .dma_launch_stop_o (dma_launch_stop),
      .tcdm_cfg_o        (tcdm_cfg),
      .tcdm_status_i     (tcdm_status),
      .tcdm_ecc_i        (tcdm_ecc),
      .irq_ext_i         (irq_ext_i),
      .rtc_i             (rtc_i),
      .irq_eoc_o         (irq_eoc_o),
      .irq_dma_o         (irq_dma_o),
      .irq_err_o         (irq_err_o),
      .qreqn_i           (qreqn_i),
      .qacceptn_o        (qacceptn_o),
      .qdeny_o           (qdeny_o),
      .qactive_o         (qactive_o)
  );

endmodule
