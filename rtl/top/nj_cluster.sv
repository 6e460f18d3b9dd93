// nj_cluster: Nightjar-CC cluster top level, the SoC boundary.
//
// Flat AXI4, interrupt, Q-channel, DMI and MBIST ports as an SoC integrates them. This file
// only maps the flat ports onto the packed-struct ports of nj_cluster_body (which holds the
// cluster) and drives the ports of units not in this release to their idle values (see the
// known-issues list). No logic and no register of its own.
// Latency: none (wiring only).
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

  if (!nj_cfg_pkg::cfg_check(Cfg)) begin : gen_cfg_check
    $error("nj_cluster: the configuration record fails nj_cfg_pkg::cfg_check");
  end

  nj_axi_req_t soc_host_req;
  nj_axi_rsp_t soc_host_rsp;
  nj_axi_req_t soc_ext_req;
  nj_axi_rsp_t soc_ext_rsp;
  nj_debug_pkg::nj_dmi_req_t dmi_req;
  nj_debug_pkg::nj_dmi_rsp_t dmi_rsp;

  // ---------------------------------------------------------------------------------------
  // Host slave: flat ports to the SoC face of its CDC bridge (in the body)
  // ---------------------------------------------------------------------------------------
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

  // ---------------------------------------------------------------------------------------
  // Narrow master: SoC face of its CDC bridge to flat ports
  // ---------------------------------------------------------------------------------------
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
  // Debug module interface
  // ---------------------------------------------------------------------------------------
  assign dmi_req.addr = dmi_req_addr_i;
  assign dmi_req.op = nj_debug_pkg::nj_dmi_op_e'(dmi_req_op_i);
  assign dmi_req.data = dmi_req_data_i;
  assign dmi_rsp_data_o = dmi_rsp.data;
  assign dmi_rsp_resp_o = dmi_rsp.resp;

  // ---------------------------------------------------------------------------------------
  // Cluster body
  // ---------------------------------------------------------------------------------------
  nj_cluster_body #(
      .Cfg(Cfg)
  ) u_body (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .soc_clk_i     (soc_clk_i),
      .soc_rst_ni    (soc_rst_ni),
      .test_mode_i   (test_mode_i),
      .hart_id_base_i(hart_id_base_i),
      .soc_host_req_i(soc_host_req),
      .soc_host_rsp_o(soc_host_rsp),
      .soc_ext_req_o (soc_ext_req),
      .soc_ext_rsp_i (soc_ext_rsp),
      .irq_ext_i     (irq_ext_i),
      .rtc_i         (rtc_i),
      .irq_eoc_o     (irq_eoc_o),
      .irq_dma_o     (irq_dma_o),
      .irq_err_o     (irq_err_o),
      .mbist_en_i    (mbist_en_i),
      .mbist_req_i   (mbist_req_i),
      .mbist_we_i    (mbist_we_i),
      .mbist_bank_i  (mbist_bank_i),
      .mbist_addr_i  (mbist_addr_i),
      .mbist_wdata_i (mbist_wdata_i),
      .mbist_rdata_o (mbist_rdata_o),
      .mbist_rvalid_o(mbist_rvalid_o),
      .qreqn_i       (qreqn_i),
      .qacceptn_o    (qacceptn_o),
      .qdeny_o       (qdeny_o),
      .qactive_o     (qactive_o),
      .dmi_req_valid_i(dmi_req_valid_i),
      .dmi_req_ready_o(dmi_req_ready_o),
      .dmi_req_i     (dmi_req),
      .dmi_rsp_valid_o(dmi_rsp_valid_o),
      .dmi_rsp_ready_i(dmi_rsp_ready_i),
      .dmi_rsp_o     (dmi_rsp)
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



  // Inputs of the units not in this release.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{d_axi_awready, d_axi_wready, d_axi_bid, d_axi_bresp, d_axi_bvalid,
                           d_axi_arready, d_axi_rid, d_axi_rdata, d_axi_rresp, d_axi_rlast,
                           d_axi_rvalid};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
