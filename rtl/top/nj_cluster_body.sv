// nj_cluster_body: the cluster behind its SoC boundary, with packed-struct ports.
//
// Cluster domain (clk_i): NumHarts core complexes, the shared L1 instruction cache, the
// TCDM (crossbar and SECDED banks), the narrow AXI interconnect with the AXI-to-TCDM
// adapter, and the control block. SoC domain (soc_clk_i): the SoC faces of the AXI CDC
// bridges of the 64-bit host slave and the 64-bit narrow master, as nj_axi_req_t and
// nj_axi_rsp_t. Each domain has its own reset synchronizer; levels (irq_ext_i, rtc_i)
// cross through two-flop synchronizers. nj_cluster maps the flat SoC ports onto these.
// Debug: the debug module (with its DMI crossing) is reset by the power-on resets only;
// its ndmreset resets everything else through a second reset synchronizer per domain,
// except the TCDM (power-on reset, so ndmreset keeps its contents).
// Latency: host access to TCDM about 12 cluster cycles plus the two crossings.
module nj_cluster_body
  import nj_pkg::*;
#(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned NumHarts = Cfg.NumHarts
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
    // interrupts and time
    input  logic [NumHarts-1:0] irq_ext_i,
    input  logic                rtc_i,
    output logic                irq_eoc_o,
    output logic                irq_dma_o,
    output logic                irq_err_o,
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
  localparam int unsigned NumBanks = Cfg.TcdmBanks;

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
  // Resets and synchronized levels
  // ---------------------------------------------------------------------------------------
  // rst_n, soc_rst_n: power-on resets (debug module, DMI crossing, TCDM). sys_rst_n,
  // soc_sys_rst_n: power-on reset or ndmreset (everything else).
  logic                rst_n;
  logic                soc_rst_n;
  logic                sys_rst_n;
  logic                soc_sys_rst_n;
  logic                ndmreset;
  logic [NumHarts-1:0] irq_ext_sync;
  logic                rtc_sync;

  nj_rst_sync u_rst_sync (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_mode_i),
      .rst_no   (rst_n)
  );

  nj_rst_sync u_soc_rst_sync (
      .clk_i    (soc_clk_i),
      .rst_ni   (soc_rst_ni),
      .test_en_i(test_mode_i),
      .rst_no   (soc_rst_n)
  );

  // ndmreset is a register of the debug module (cluster domain): it asserts both system
  // resets asynchronously; each releases synchronously in its own domain.
  nj_rst_sync u_sys_rst_sync (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni && !ndmreset),
      .test_en_i(test_mode_i),
      .rst_no   (sys_rst_n)
  );

  nj_rst_sync u_soc_sys_rst_sync (
      .clk_i    (soc_clk_i),
      .rst_ni   (soc_rst_ni && !ndmreset),
      .test_en_i(test_mode_i),
      .rst_no   (soc_sys_rst_n)
  );

  nj_cdc_sync #(
      .Width(NumHarts + 1)
  ) u_level_sync (
      .clk_i (clk_i),
      .rst_ni(sys_rst_n),
      .d_i   ({rtc_i, irq_ext_i}),
      .q_o   ({rtc_sync, irq_ext_sync})
  );

  // ---------------------------------------------------------------------------------------
  // CDC bridges of the host slave and the narrow master
  // ---------------------------------------------------------------------------------------
  nj_axi_req_t [NumMgrs-1:0] mgr_req;
  nj_axi_rsp_t [NumMgrs-1:0] mgr_rsp;
  nj_axi_req_t [NumSubs-1:0] sub_req;
  nj_axi_rsp_t [NumSubs-1:0] sub_rsp;

  nj_axi_cdc_bridge u_host_bridge (
      .src_clk_i (soc_clk_i),
      .src_rst_ni(soc_sys_rst_n),
      .src_req_i (soc_host_req_i),
      .src_rsp_o (soc_host_rsp_o),
      .dst_clk_i (clk_i),
      .dst_rst_ni(sys_rst_n),
      .dst_req_o (mgr_req[MgrHost]),
      .dst_rsp_i (mgr_rsp[MgrHost])
  );

  nj_axi_cdc_bridge u_ext_bridge (
      .src_clk_i (clk_i),
      .src_rst_ni(sys_rst_n),
      .src_req_i (sub_req[SubExt]),
      .src_rsp_o (sub_rsp[SubExt]),
      .dst_clk_i (soc_clk_i),
      .dst_rst_ni(soc_sys_rst_n),
      .dst_req_o (soc_ext_req_o),
      .dst_rsp_i (soc_ext_rsp_i)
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
  logic         [NumTcdmPorts-1:0] tcdm_req_valid;
  logic         [NumTcdmPorts-1:0] tcdm_gnt;
  nj_tcdm_rsp_t [NumTcdmPorts-1:0] tcdm_rsp;

  nj_axi_to_tcdm #(
      .Cfg(Cfg)
  ) u_axi_to_tcdm (
      .clk_i           (clk_i),
      .rst_ni          (sys_rst_n),
      .axi_req_i       (sub_req[SubTcdm]),
      .axi_rsp_o       (sub_rsp[SubTcdm]),
      .tcdm_req_valid_o(tcdm_req_valid[HostTcdmPort]),
      .tcdm_req_o      (tcdm_req[HostTcdmPort]),
      .tcdm_gnt_i      (tcdm_gnt[HostTcdmPort]),
      .tcdm_rsp_i      (tcdm_rsp[HostTcdmPort])
  );

  // The DMA window answers DECERR until the DMA engine is part of the cluster.
  nj_axi_err_sub u_dma_window_err (
      .clk_i    (clk_i),
      .rst_ni   (sys_rst_n),
      .axi_req_i(sub_req[SubDma]),
      .axi_rsp_o(sub_rsp[SubDma])
  );

  // ---------------------------------------------------------------------------------------
  // Core complexes
  // ---------------------------------------------------------------------------------------
  nj_hart_ctrl_t   [NumHarts-1:0] hart_ctrl;
  nj_hart_status_t [NumHarts-1:0] hart_status;
  nj_perf_event_t  [NumHarts-1:0] hart_perf;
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
  // The control block's mtime: zero until the control block exports it.
  logic [63:0] mtime;

  assign mtime = '0;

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
      .ndmreset_o       (ndmreset),
      .dmi_pending_o    (dmi_pending)
  );

  // Consumed by the power controller when it is part of the cluster.
  logic unused_dmi_pending;
  assign unused_dmi_pending = dmi_pending ^ soc_dmi_pending;

  for (genvar h = 0; h < NumHarts; h++) begin : gen_hart
    localparam int unsigned PortBase = h * PortsPerHart;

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

  // The DMA lanes stay idle until the DMA engine is part of the cluster.
  for (genvar l = 0; l < Cfg.DmaLanes; l++) begin : gen_dma_lane_idle
    assign tcdm_req_valid[DmaPortBase+l] = 1'b0;
    assign tcdm_req[DmaPortBase+l]       = '0;
  end

  // ---------------------------------------------------------------------------------------
  // Shared L1 instruction cache and the cores' external accesses
  // ---------------------------------------------------------------------------------------
  logic l1_miss;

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
      .l1_miss_o      (l1_miss)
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
  logic [NumBanks-1:0] ecc_corr;
  logic [NumBanks-1:0] ecc_uncorr;
  // Event address and syndrome feed the ECC log, which is not in this release.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumBanks-1:0][8:0] ecc_addr;
  logic [NumBanks-1:0][7:0] ecc_syndrome;
  /* verilator lint_on UNUSEDSIGNAL */

  nj_tcdm #(
      .Cfg(Cfg)
  ) u_tcdm (
      .clk_i           (clk_i),
      // Power-on reset only: ndmreset does not touch the TCDM (its memory initialization
      // must not run on ndmreset; see the debug chapter).
      .rst_ni          (rst_n),
      .port_req_valid_i(tcdm_req_valid),
      .port_req_i      (tcdm_req),
      .port_gnt_o      (tcdm_gnt),
      .port_rsp_o      (tcdm_rsp),
      .ecc_corr_o      (ecc_corr),
      .ecc_uncorr_o    (ecc_uncorr),
      .ecc_addr_o      (ecc_addr),
      .ecc_syndrome_o  (ecc_syndrome)
  );

  // ---------------------------------------------------------------------------------------
  // Control block
  // ---------------------------------------------------------------------------------------
  nj_ctrl_pkg::nj_ctrl_evt_t cluster_event;

  // Events of the units not in this release (DMA, Q-channel) are zero.
  always_comb begin : proc_cluster_event
    cluster_event            = '0;
    cluster_event.ecc_corr   = 8'($countones(ecc_corr));
    cluster_event.ecc_uncorr = 8'($countones(ecc_uncorr));
    cluster_event.l1_miss    = l1_miss;
  end

  nj_ctrl #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (sys_rst_n),
      .axi_req_i         (sub_req[SubCtrl]),
      .axi_rsp_o         (sub_rsp[SubCtrl]),
      .periph_req_valid_i(periph_req_valid),
      .periph_req_i      (periph_req),
      .periph_req_ready_o(periph_req_ready),
      .periph_rsp_o      (periph_rsp),
      .hart_ctrl_o       (hart_ctrl),
      .hart_status_i     (hart_status),
      .perf_i            (hart_perf),
      .hart_id_base_i    (hart_id_base_i),
      .irq_ext_i         (irq_ext_sync),
      .rtc_i             (rtc_sync),
      .evt_i             (cluster_event),
      .irq_eoc_o         (irq_eoc_o),
      .irq_dma_o         (irq_dma_o),
      .irq_err_o         (irq_err_o)
  );

endmodule
