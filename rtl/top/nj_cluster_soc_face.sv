// nj_cluster_soc_face: the cluster's AXI faces toward the SoC.
//
// The AXI CDC bridges of the 64-bit host slave (SoC to cluster) and of the 64-bit narrow
// master (cluster to SoC), and the SoC-face drains in the SoC domain: the host slave's
// (nj_axi_sub_face_drain) between the SoC and its bridge, the narrow master's
// (nj_axi_face_drain) between its bridge and the SoC, and the DMA manager's
// (nj_axi_face_drain) between the DMA engine's SoC face (nj_dma, whose own CDC bridge sits
// in front of it) and the SoC. The drains take the power-on reset soc_rst_ni and follow the
// reset sequence's drain mode (drain_i, a SoC register of nj_cluster_resets): in drain mode
// the bridges' SoC sides see no handshake, the host slave's drain answers every transaction
// accepted at s_axi (SLVERR where the reset cut it), the managers' drains finish what the
// faces had accepted, and face_open_o (from their flops) keeps the sequence's release
// waiting while anything accepted at a face is unanswered.
// Latency: each bridge two to three cycles of the receiving clock per crossing; the drains
// none outside drain mode (one mux level on every channel; the host slave's W beats one
// register).
// Handshakes: AXI4 valid/ready on every channel of every face.
module nj_cluster_soc_face
  import nj_pkg::*;
#(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned DmaWidth = Cfg.DmaDataWidth
) (
    // clocks and resets: power-on reset (SoC domain), system resets (both domains)
    input  logic                              clk_i,
    input  logic                              sys_rst_ni,
    input  logic                              soc_clk_i,
    input  logic                              soc_rst_ni,
    input  logic                              soc_sys_rst_ni,
    // host AXI4 slave: SoC face (soc_clk_i), cluster side of the bridge (clk_i)
    input  nj_axi_req_t                       soc_host_req_i,
    output nj_axi_rsp_t                       soc_host_rsp_o,
    output nj_axi_req_t                       host_req_o,
    input  nj_axi_rsp_t                       host_rsp_i,
    // narrow AXI4 master: cluster side of the bridge (clk_i), SoC face (soc_clk_i)
    input  nj_axi_req_t                       ext_req_i,
    output nj_axi_rsp_t                       ext_rsp_o,
    output nj_axi_req_t                       soc_ext_req_o,
    input  nj_axi_rsp_t                       soc_ext_rsp_i,
    // DMA AXI4 manager, the DMA engine's SoC face (soc_clk_i, after the engine's bridge)
    input  logic                              dma_aw_valid_i,
    output logic                              dma_aw_ready_o,
    input  nj_dma_pkg::nj_dma_ax_t            dma_aw_i,
    input  logic                              dma_w_valid_i,
    output logic                              dma_w_ready_o,
    input  logic [DmaWidth-1:0]               dma_w_data_i,
    input  logic [DmaWidth/8-1:0]             dma_w_strb_i,
    input  logic                              dma_w_last_i,
    output logic                              dma_b_valid_o,
    input  logic                              dma_b_ready_i,
    output nj_dma_pkg::nj_dma_b_t             dma_b_o,
    input  logic                              dma_ar_valid_i,
    output logic                              dma_ar_ready_o,
    input  nj_dma_pkg::nj_dma_ax_t            dma_ar_i,
    output logic                              dma_r_valid_o,
    input  logic                              dma_r_ready_i,
    output logic [nj_dma_pkg::DmaIdWidth-1:0] dma_r_id_o,
    output logic [DmaWidth-1:0]               dma_r_data_o,
    output nj_axi_resp_e                      dma_r_resp_o,
    output logic                              dma_r_last_o,
    // DMA AXI4 manager, SoC face (soc_clk_i)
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
    // SoC domain: drain mode (reset sequence register); a drain has anything open or owed
    input  logic                              drain_i,
    output logic                              face_open_o
);

  // SoC-face drains. The host slave's face: as many reads (writes) open as the path behind
  // it holds: the bridge's AR (AW) FIFO, the interconnect's host manager port and the
  // bridge's R (B) FIFO, each with at least one beat of its own. The narrow master's face:
  // at most 4 accepted AWs with W beats owed (its AW gate's bound). The DMA's face: the
  // engine's outstanding-burst limits, so its AW gate never closes.
  localparam int unsigned HostFaceMaxOpen = HostCdcDepth + AxiIcMgrPortMaxTxn + HostCdcRDepth;
  localparam int unsigned ExtFaceMaxWrOpen = 4;
  localparam int unsigned DmaFaceMaxWrOpen = Cfg.DmaMaxWrites;
  localparam int unsigned DmaFaceMaxOpen =
      (Cfg.DmaMaxReads > Cfg.DmaMaxWrites) ? Cfg.DmaMaxReads : Cfg.DmaMaxWrites;
  localparam int unsigned DmaRWidth = nj_dma_pkg::DmaIdWidth + DmaWidth + 2;

  logic host_drain_open;
  logic ext_drain_open;
  logic dma_drain_open;

  assign face_open_o = host_drain_open || ext_drain_open || dma_drain_open;

  // ---------------------------------------------------------------------------------------
  // The host slave: its SoC-face drain and CDC bridge
  // ---------------------------------------------------------------------------------------
  nj_axi_req_t soc_host_req;
  nj_axi_rsp_t soc_host_rsp;

  nj_axi_sub_face_drain #(
      .IdWidth  (AxiSlvIdWidth),
      .MaxRdOpen(HostFaceMaxOpen),
      .MaxWrOpen(HostFaceMaxOpen)
  ) u_host_drain (
      .clk_i       (soc_clk_i),
      .rst_ni      (soc_rst_ni),
      .drain_i     (drain_i),
      .soc_req_i   (soc_host_req_i),
      .soc_rsp_o   (soc_host_rsp_o),
      .bridge_req_o(soc_host_req),
      .bridge_rsp_i(soc_host_rsp),
      .open_o      (host_drain_open),
      .busy_o      ()
  );

  nj_axi_cdc_bridge #(
      .Depth (HostCdcDepth),
      .RDepth(HostCdcRDepth)
  ) u_host_bridge (
      .src_clk_i (soc_clk_i),
      .src_rst_ni(soc_sys_rst_ni),
      .src_req_i (soc_host_req),
      .src_rsp_o (soc_host_rsp),
      .dst_clk_i (clk_i),
      .dst_rst_ni(sys_rst_ni),
      .dst_req_o (host_req_o),
      .dst_rsp_i (host_rsp_i)
  );

  // ---------------------------------------------------------------------------------------
  // The narrow master's CDC bridge
  // ---------------------------------------------------------------------------------------
  nj_axi_req_t ext_bridge_req;
  nj_axi_rsp_t ext_bridge_rsp;

  nj_axi_cdc_bridge u_ext_bridge (
      .src_clk_i (clk_i),
      .src_rst_ni(sys_rst_ni),
      .src_req_i (ext_req_i),
      .src_rsp_o (ext_rsp_o),
      .dst_clk_i (soc_clk_i),
      .dst_rst_ni(soc_sys_rst_ni),
      .dst_req_o (ext_bridge_req),
      .dst_rsp_i (ext_bridge_rsp)
  );

  // ---------------------------------------------------------------------------------------
  // SoC face of the narrow master. AW and AR pass as whole records (the drain takes the AW
  // length from its len field), B whole, R without last. At most every interconnect
  // manager's counted transactions are open there: a transaction stays counted until its
  // answer has crossed back.
  // ---------------------------------------------------------------------------------------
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
      .rst_ni      (soc_rst_ni),
      .drain_i     (drain_i),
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
  // SoC face of the DMA manager. R passes as ID, data and response; the drain takes the
  // AW length from the record's len field.
  // ---------------------------------------------------------------------------------------
  logic [DmaRWidth-1:0] dma_face_r;
  logic [DmaRWidth-1:0] soc_dma_r;

  assign {dma_r_id_o, dma_r_data_o, dma_r_resp_o} = dma_face_r;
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
      .rst_ni      (soc_rst_ni),
      .drain_i     (drain_i),
      .m_aw_valid_i(dma_aw_valid_i),
      .m_aw_ready_o(dma_aw_ready_o),
      .m_aw_i      (dma_aw_i),
      .m_aw_len_i  (dma_aw_i.len),
      .m_w_valid_i (dma_w_valid_i),
      .m_w_ready_o (dma_w_ready_o),
      .m_w_data_i  (dma_w_data_i),
      .m_w_strb_i  (dma_w_strb_i),
      .m_w_last_i  (dma_w_last_i),
      .m_b_valid_o (dma_b_valid_o),
      .m_b_ready_i (dma_b_ready_i),
      .m_b_o       (dma_b_o),
      .m_ar_valid_i(dma_ar_valid_i),
      .m_ar_ready_o(dma_ar_ready_o),
      .m_ar_i      (dma_ar_i),
      .m_r_valid_o (dma_r_valid_o),
      .m_r_ready_i (dma_r_ready_i),
      .m_r_o       (dma_face_r),
      .m_r_last_o  (dma_r_last_o),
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

endmodule
