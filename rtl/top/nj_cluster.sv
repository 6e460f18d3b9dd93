// nj_cluster: Nightjar-CC cluster top level.
//
// Cluster domain (clk_i): NumHarts core complexes, the shared L1 instruction cache, the
// TCDM (crossbar and SECDED banks), the narrow AXI interconnect with the AXI-to-TCDM
// adapter, and the control block. SoC domain (soc_clk_i): the SoC faces of the AXI CDC
// bridges for the 64-bit host slave and the 64-bit narrow master. Each domain has its own
// reset synchronizer; levels (irq_ext_i, rtc_i) cross through two-flop synchronizers.
// Ports of units not in this release (DMA master, Q-channel, debug module interface,
// MBIST) are driven to their idle values; see the known-issues list.
// Latency: host access to TCDM about 12 cluster cycles plus the two crossings.
module nj_cluster
  import nj_pkg::*;
#(
    parameter int unsigned CfgSel = nj_cfg_pkg::CfgSelEdgeMain,
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::cfg_select(CfgSel),
    localparam int unsigned NumHarts = Cfg.NumHarts,
    localparam int unsigned DmaWidth = Cfg.DmaDataWidth,
    localparam int unsigned DmaIdWidth = 4
) (
    // clocks, resets, straps
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      soc_clk_i,
    input  logic                      soc_rst_ni,
    input  logic                      test_mode_i,
    input  logic [          XLen-1:0] hart_id_base_i,
    // host AXI4 slave, 64-bit, SoC clock
    input  logic [ AxiSlvIdWidth-1:0] s_axi_awid,
    input  logic [  AxiAddrWidth-1:0] s_axi_awaddr,
    input  logic [               7:0] s_axi_awlen,
    input  logic [               2:0] s_axi_awsize,
    input  logic [               1:0] s_axi_awburst,
    input  logic                      s_axi_awlock,
    input  logic [               3:0] s_axi_awcache,
    input  logic [               2:0] s_axi_awprot,
    input  logic [               3:0] s_axi_awqos,
    input  logic                      s_axi_awvalid,
    output logic                      s_axi_awready,
    input  logic [  AxiDataWidth-1:0] s_axi_wdata,
    input  logic [  AxiStrbWidth-1:0] s_axi_wstrb,
    input  logic                      s_axi_wlast,
    input  logic                      s_axi_wvalid,
    output logic                      s_axi_wready,
    output logic [ AxiSlvIdWidth-1:0] s_axi_bid,
    output logic [               1:0] s_axi_bresp,
    output logic                      s_axi_bvalid,
    input  logic                      s_axi_bready,
    input  logic [ AxiSlvIdWidth-1:0] s_axi_arid,
    input  logic [  AxiAddrWidth-1:0] s_axi_araddr,
    input  logic [               7:0] s_axi_arlen,
    input  logic [               2:0] s_axi_arsize,
    input  logic [               1:0] s_axi_arburst,
    input  logic                      s_axi_arlock,
    input  logic [               3:0] s_axi_arcache,
    input  logic [               2:0] s_axi_arprot,
    input  logic [               3:0] s_axi_arqos,
    input  logic                      s_axi_arvalid,
    output logic                      s_axi_arready,
    output logic [ AxiSlvIdWidth-1:0] s_axi_rid,
    output logic [  AxiDataWidth-1:0] s_axi_rdata,
    output logic [               1:0] s_axi_rresp,
    output logic                      s_axi_rlast,
    output logic                      s_axi_rvalid,
    input  logic                      s_axi_rready,
    // narrow AXI4 master, 64-bit, SoC clock
    output logic [ AxiMstIdWidth-1:0] m_axi_awid,
    output logic [  AxiAddrWidth-1:0] m_axi_awaddr,
    output logic [               7:0] m_axi_awlen,
    output logic [               2:0] m_axi_awsize,
    output logic [               1:0] m_axi_awburst,
    output logic                      m_axi_awlock,
    output logic [               3:0] m_axi_awcache,
    output logic [               2:0] m_axi_awprot,
    output logic [               3:0] m_axi_awqos,
    output logic                      m_axi_awvalid,
    input  logic                      m_axi_awready,
    output logic [  AxiDataWidth-1:0] m_axi_wdata,
    output logic [  AxiStrbWidth-1:0] m_axi_wstrb,
    output logic                      m_axi_wlast,
    output logic                      m_axi_wvalid,
    input  logic                      m_axi_wready,
    input  logic [ AxiMstIdWidth-1:0] m_axi_bid,
    input  logic [               1:0] m_axi_bresp,
    input  logic                      m_axi_bvalid,
    output logic                      m_axi_bready,
    output logic [ AxiMstIdWidth-1:0] m_axi_arid,
    output logic [  AxiAddrWidth-1:0] m_axi_araddr,
    output logic [               7:0] m_axi_arlen,
    output logic [               2:0] m_axi_arsize,
    output logic [               1:0] m_axi_arburst,
    output logic                      m_axi_arlock,
    output logic [               3:0] m_axi_arcache,
    output logic [               2:0] m_axi_arprot,
    output logic [               3:0] m_axi_arqos,
    output logic                      m_axi_arvalid,
    input  logic                      m_axi_arready,
    input  logic [ AxiMstIdWidth-1:0] m_axi_rid,
    input  logic [  AxiDataWidth-1:0] m_axi_rdata,
    input  logic [               1:0] m_axi_rresp,
    input  logic                      m_axi_rlast,
    input  logic                      m_axi_rvalid,
    output logic                      m_axi_rready,
    // DMA AXI4 master, Cfg.DmaDataWidth, SoC clock
    output logic [    DmaIdWidth-1:0] d_axi_awid,
    output logic [  AxiAddrWidth-1:0] d_axi_awaddr,
    output logic [               7:0] d_axi_awlen,
    output logic [               2:0] d_axi_awsize,
    output logic [               1:0] d_axi_awburst,
    output logic                      d_axi_awlock,
    output logic [               3:0] d_axi_awcache,
    output logic [               2:0] d_axi_awprot,
    output logic [               3:0] d_axi_awqos,
    output logic                      d_axi_awvalid,
    input  logic                      d_axi_awready,
    output logic [      DmaWidth-1:0] d_axi_wdata,
    output logic [    DmaWidth/8-1:0] d_axi_wstrb,
    output logic                      d_axi_wlast,
    output logic                      d_axi_wvalid,
    input  logic                      d_axi_wready,
    input  logic [    DmaIdWidth-1:0] d_axi_bid,
    input  logic [               1:0] d_axi_bresp,
    input  logic                      d_axi_bvalid,
    output logic                      d_axi_bready,
    output logic [    DmaIdWidth-1:0] d_axi_arid,
    output logic [  AxiAddrWidth-1:0] d_axi_araddr,
    output logic [               7:0] d_axi_arlen,
    output logic [               2:0] d_axi_arsize,
    output logic [               1:0] d_axi_arburst,
    output logic                      d_axi_arlock,
    output logic [               3:0] d_axi_arcache,
    output logic [               2:0] d_axi_arprot,
    output logic [               3:0] d_axi_arqos,
    output logic                      d_axi_arvalid,
    input  logic                      d_axi_arready,
    input  logic [    DmaIdWidth-1:0] d_axi_rid,
    input  logic [      DmaWidth-1:0] d_axi_rdata,
    input  logic [               1:0] d_axi_rresp,
    input  logic                      d_axi_rlast,
    input  logic                      d_axi_rvalid,
    output logic                      d_axi_rready,
    // interrupts and time
    input  logic [      NumHarts-1:0] irq_ext_i,
    input  logic                      rtc_i,
    output logic                      irq_eoc_o,
    output logic                      irq_dma_o,
    output logic                      irq_err_o,
    // AMBA Q-channel, SoC clock
    input  logic                      qreqn_i,
    output logic                      qacceptn_o,
    output logic                      qdeny_o,
    output logic                      qactive_o,
    // debug module interface, SoC clock
    input  logic                      dmi_req_valid_i,
    output logic                      dmi_req_ready_o,
    input  logic [               6:0] dmi_req_addr_i,
    input  logic [               1:0] dmi_req_op_i,
    input  logic [              31:0] dmi_req_data_i,
    output logic                      dmi_rsp_valid_o,
    input  logic                      dmi_rsp_ready_i,
    output logic [              31:0] dmi_rsp_data_o,
    output logic [               1:0] dmi_rsp_resp_o,
    // memory built-in self-test port, cluster clock, test mode only
    input  logic                      mbist_en_i,
    input  logic                      mbist_req_i,
    input  logic                      mbist_we_i,
    input  logic [               7:0] mbist_bank_i,
    input  logic [               8:0] mbist_addr_i,
    input  logic [              71:0] mbist_wdata_i,
    output logic [              71:0] mbist_rdata_o,
    output logic                      mbist_rvalid_o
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
    $error("nj_cluster: the configuration record fails nj_cfg_pkg::cfg_check");
  end

  // ---------------------------------------------------------------------------------------
  // Resets and synchronized levels
  // ---------------------------------------------------------------------------------------
  logic                rst_n;
  logic                soc_rst_n;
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

  nj_cdc_sync #(
      .Width(NumHarts + 1)
  ) u_level_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   ({rtc_i, irq_ext_i}),
      .q_o   ({rtc_sync, irq_ext_sync})
  );

  // ---------------------------------------------------------------------------------------
  // Host slave: flat ports to the SoC face of its CDC bridge
  // ---------------------------------------------------------------------------------------
  nj_axi_req_t soc_host_req;
  nj_axi_rsp_t soc_host_rsp;
  nj_axi_req_t [NumMgrs-1:0] mgr_req;
  nj_axi_rsp_t [NumMgrs-1:0] mgr_rsp;
  nj_axi_req_t [NumSubs-1:0] sub_req;
  nj_axi_rsp_t [NumSubs-1:0] sub_rsp;
  nj_axi_req_t soc_ext_req;
  nj_axi_rsp_t soc_ext_rsp;

  always_comb begin : proc_host_slave_in
    soc_host_req          = '0;
    soc_host_req.aw.id    = AxiIdWidth'(s_axi_awid);
    soc_host_req.aw.addr  = s_axi_awaddr;
    soc_host_req.aw.len   = s_axi_awlen;
    soc_host_req.aw.size  = s_axi_awsize;
    soc_host_req.aw.burst = nj_axi_burst_e'(s_axi_awburst);
    soc_host_req.aw.lock  = s_axi_awlock;
    soc_host_req.aw.cache = s_axi_awcache;
    soc_host_req.aw.prot  = s_axi_awprot;
    soc_host_req.aw.qos   = s_axi_awqos;
    soc_host_req.aw_valid = s_axi_awvalid;
    soc_host_req.w.data   = s_axi_wdata;
    soc_host_req.w.strb   = s_axi_wstrb;
    soc_host_req.w.last   = s_axi_wlast;
    soc_host_req.w_valid  = s_axi_wvalid;
    soc_host_req.b_ready  = s_axi_bready;
    soc_host_req.ar.id    = AxiIdWidth'(s_axi_arid);
    soc_host_req.ar.addr  = s_axi_araddr;
    soc_host_req.ar.len   = s_axi_arlen;
    soc_host_req.ar.size  = s_axi_arsize;
    soc_host_req.ar.burst = nj_axi_burst_e'(s_axi_arburst);
    soc_host_req.ar.lock  = s_axi_arlock;
    soc_host_req.ar.cache = s_axi_arcache;
    soc_host_req.ar.prot  = s_axi_arprot;
    soc_host_req.ar.qos   = s_axi_arqos;
    soc_host_req.ar_valid = s_axi_arvalid;
    soc_host_req.r_ready  = s_axi_rready;
  end

  // The bridge returns the IDs it was given; the upper bits are zero by construction.
  assign s_axi_awready = soc_host_rsp.aw_ready;
  assign s_axi_wready  = soc_host_rsp.w_ready;
  assign s_axi_bid     = soc_host_rsp.b.id[AxiSlvIdWidth-1:0];
  assign s_axi_bresp   = soc_host_rsp.b.resp;
  assign s_axi_bvalid  = soc_host_rsp.b_valid;
  assign s_axi_arready = soc_host_rsp.ar_ready;
  assign s_axi_rid     = soc_host_rsp.r.id[AxiSlvIdWidth-1:0];
  assign s_axi_rdata   = soc_host_rsp.r.data;
  assign s_axi_rresp   = soc_host_rsp.r.resp;
  assign s_axi_rlast   = soc_host_rsp.r.last;
  assign s_axi_rvalid  = soc_host_rsp.r_valid;

  nj_axi_cdc_bridge u_host_bridge (
      .src_clk_i (soc_clk_i),
      .src_rst_ni(soc_rst_n),
      .src_req_i (soc_host_req),
      .src_rsp_o (soc_host_rsp),
      .dst_clk_i (clk_i),
      .dst_rst_ni(rst_n),
      .dst_req_o (mgr_req[MgrHost]),
      .dst_rsp_i (mgr_rsp[MgrHost])
  );

  // ---------------------------------------------------------------------------------------
  // Narrow master: the external subordinate port through its CDC bridge to flat ports
  // ---------------------------------------------------------------------------------------
  nj_axi_cdc_bridge u_ext_bridge (
      .src_clk_i (clk_i),
      .src_rst_ni(rst_n),
      .src_req_i (sub_req[SubExt]),
      .src_rsp_o (sub_rsp[SubExt]),
      .dst_clk_i (soc_clk_i),
      .dst_rst_ni(soc_rst_n),
      .dst_req_o (soc_ext_req),
      .dst_rsp_i (soc_ext_rsp)
  );

  assign m_axi_awid    = soc_ext_req.aw.id;
  assign m_axi_awaddr  = soc_ext_req.aw.addr;
  assign m_axi_awlen   = soc_ext_req.aw.len;
  assign m_axi_awsize  = soc_ext_req.aw.size;
  assign m_axi_awburst = soc_ext_req.aw.burst;
  assign m_axi_awlock  = soc_ext_req.aw.lock;
  assign m_axi_awcache = soc_ext_req.aw.cache;
  assign m_axi_awprot  = soc_ext_req.aw.prot;
  assign m_axi_awqos   = soc_ext_req.aw.qos;
  assign m_axi_awvalid = soc_ext_req.aw_valid;
  assign m_axi_wdata   = soc_ext_req.w.data;
  assign m_axi_wstrb   = soc_ext_req.w.strb;
  assign m_axi_wlast   = soc_ext_req.w.last;
  assign m_axi_wvalid  = soc_ext_req.w_valid;
  assign m_axi_bready  = soc_ext_req.b_ready;
  assign m_axi_arid    = soc_ext_req.ar.id;
  assign m_axi_araddr  = soc_ext_req.ar.addr;
  assign m_axi_arlen   = soc_ext_req.ar.len;
  assign m_axi_arsize  = soc_ext_req.ar.size;
  assign m_axi_arburst = soc_ext_req.ar.burst;
  assign m_axi_arlock  = soc_ext_req.ar.lock;
  assign m_axi_arcache = soc_ext_req.ar.cache;
  assign m_axi_arprot  = soc_ext_req.ar.prot;
  assign m_axi_arqos   = soc_ext_req.ar.qos;
  assign m_axi_arvalid = soc_ext_req.ar_valid;
  assign m_axi_rready  = soc_ext_req.r_ready;

  always_comb begin : proc_ext_master_in
    soc_ext_rsp          = '0;
    soc_ext_rsp.aw_ready = m_axi_awready;
    soc_ext_rsp.w_ready  = m_axi_wready;
    soc_ext_rsp.b.id     = m_axi_bid;
    soc_ext_rsp.b.resp   = nj_axi_resp_e'(m_axi_bresp);
    soc_ext_rsp.b_valid  = m_axi_bvalid;
    soc_ext_rsp.ar_ready = m_axi_arready;
    soc_ext_rsp.r.id     = m_axi_rid;
    soc_ext_rsp.r.data   = m_axi_rdata;
    soc_ext_rsp.r.resp   = nj_axi_resp_e'(m_axi_rresp);
    soc_ext_rsp.r.last   = m_axi_rlast;
    soc_ext_rsp.r_valid  = m_axi_rvalid;
  end

  // ---------------------------------------------------------------------------------------
  // Narrow AXI interconnect and its subordinates
  // ---------------------------------------------------------------------------------------
  nj_axi_interconnect #(
      .Cfg(Cfg)
  ) u_interconnect (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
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
      .rst_ni          (rst_n),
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
      .rst_ni   (rst_n),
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
        .rst_ni          (rst_n),
        .test_en_i       (test_mode_i),
        .hart_id_i       (hart_id_base_i + XLen'(h)),
        .hart_ctrl_i     (hart_ctrl[h]),
        .hart_status_o   (hart_status[h]),
        .perf_o          (hart_perf[h]),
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
      .rst_ni         (rst_n),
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
      .rst_ni         (rst_n),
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
      .rst_ni            (rst_n),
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

  // ---------------------------------------------------------------------------------------
  // Ports of units not in this release: idle values
  // ---------------------------------------------------------------------------------------
  assign d_axi_awid     = '0;
  assign d_axi_awaddr   = '0;
  assign d_axi_awlen    = '0;
  assign d_axi_awsize   = '0;
  assign d_axi_awburst  = '0;
  assign d_axi_awlock   = 1'b0;
  assign d_axi_awcache  = '0;
  assign d_axi_awprot   = '0;
  assign d_axi_awqos    = '0;
  assign d_axi_awvalid  = 1'b0;
  assign d_axi_wdata    = '0;
  assign d_axi_wstrb    = '0;
  assign d_axi_wlast    = 1'b0;
  assign d_axi_wvalid   = 1'b0;
  assign d_axi_bready   = 1'b1;
  assign d_axi_arid     = '0;
  assign d_axi_araddr   = '0;
  assign d_axi_arlen    = '0;
  assign d_axi_arsize   = '0;
  assign d_axi_arburst  = '0;
  assign d_axi_arlock   = 1'b0;
  assign d_axi_arcache  = '0;
  assign d_axi_arprot   = '0;
  assign d_axi_arqos    = '0;
  assign d_axi_arvalid  = 1'b0;
  assign d_axi_rready   = 1'b1;

  // Q-channel: never accepts a quiesce (QACCEPTn high), never denies, reports activity.
  assign qacceptn_o     = 1'b1;
  assign qdeny_o        = 1'b0;
  assign qactive_o      = 1'b1;

  assign dmi_req_ready_o = 1'b0;
  assign dmi_rsp_valid_o = 1'b0;
  assign dmi_rsp_data_o  = '0;
  assign dmi_rsp_resp_o  = '0;

  assign mbist_rdata_o  = '0;
  assign mbist_rvalid_o = 1'b0;

  // Inputs of the units not in this release.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{d_axi_awready, d_axi_wready, d_axi_bid, d_axi_bresp, d_axi_bvalid,
                           d_axi_arready, d_axi_rid, d_axi_rdata, d_axi_rresp, d_axi_rlast,
                           d_axi_rvalid, qreqn_i, dmi_req_valid_i, dmi_req_addr_i,
                           dmi_req_op_i, dmi_req_data_i, dmi_rsp_ready_i, mbist_en_i,
                           mbist_req_i, mbist_we_i, mbist_bank_i, mbist_addr_i,
                           mbist_wdata_i};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
