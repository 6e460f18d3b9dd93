// nj_axi_bind: attaches the AXI unit's checkers to every instance of its modules. The CDC
// bridge's checker needs the drain mode of the drains around the bridge, which the bridge
// does not see: it is bound per bridge into nj_cluster_soc_face, and a bench that
// instantiates a bridge instantiates its checker beside it.
module nj_axi_bind;

  // The host slave's bridge: its subordinate face behind the host slave's drain (AW, W and
  // AR withdrawn in drain mode), its manager face at the interconnect.
  bind nj_cluster_soc_face nj_axi_cdc_bridge_checker u_host_bridge_checker (
      .src_clk_i  (soc_clk_i),
      .src_rst_ni (soc_sys_rst_ni),
      .src_req_i  (soc_host_req),
      .src_rsp_i  (soc_host_rsp),
      .src_drain_i(drain_i),
      .dst_clk_i  (clk_i),
      .dst_rst_ni (sys_rst_ni),
      .dst_req_i  (host_req_o),
      .dst_rsp_i  (host_rsp_i),
      .dst_drain_i(1'b0)
  );

  // The narrow master's bridge: its subordinate face at the interconnect, its manager face
  // in front of the narrow master's drain (B and R withdrawn in drain mode).
  bind nj_cluster_soc_face nj_axi_cdc_bridge_checker u_ext_bridge_checker (
      .src_clk_i  (clk_i),
      .src_rst_ni (sys_rst_ni),
      .src_req_i  (ext_req_i),
      .src_rsp_i  (ext_rsp_o),
      .src_drain_i(1'b0),
      .dst_clk_i  (soc_clk_i),
      .dst_rst_ni (soc_sys_rst_ni),
      .dst_req_i  (ext_bridge_req),
      .dst_rsp_i  (ext_bridge_rsp),
      .dst_drain_i(drain_i)
  );

  bind nj_axi_err_sub nj_axi_err_sub_checker u_checker (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .axi_req_i(axi_req_i),
      .axi_rsp_i(axi_rsp_o)
  );

  bind nj_axi_interconnect nj_axi_interconnect_checker #(
      .NumMgr     (NumMgr),
      .NumSubInt  (NumSubInt),
      .MaxTxn     (MaxTxn),
      .TxnCntWidth(TxnCntWidth),
      .SubIdxWidth(SubIdxWidth),
      .MgrIdxWidth(MgrIdxWidth),
      .IdLowWidth (MgrIdLowWidth)
  ) u_checker (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .mgr_req_i        (mgr_req_i),
      .mgr_rsp_i        (mgr_rsp_o),
      .sub_req_i        (int_sub_req),
      .sub_rsp_i        (int_sub_rsp),
      .wr_cnt_i         (wr_cnt_q),
      .rd_cnt_i         (rd_cnt_q),
      .wr_sub_i         (wr_sub_q),
      .mgr_aw_fire_i    (mgr_aw_fire),
      .mgr_ar_fire_i    (mgr_ar_fire),
      .mgr_b_fire_i     (mgr_b_fire),
      .mgr_r_last_fire_i(mgr_r_last_fire),
      .aw_gnt_i         (aw_gnt),
      .ar_gnt_i         (ar_gnt),
      .sub_w_fire_i     (sub_w_fire),
      .wroute_mgr_i     (wroute_mgr)
  );

  bind nj_axi_to_tcdm nj_axi_to_tcdm_checker #(
      .RDepth   (RDepth),
      .BDepth   (BDepth),
      .RCntWidth(RCntWidth),
      .BCntWidth(BCntWidth)
  ) u_checker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .axi_req_i       (axi_req_i),
      .axi_rsp_i       (axi_rsp_o),
      .tcdm_req_valid_i(tcdm_req_valid_o),
      .tcdm_req_i      (tcdm_req_o),
      .tcdm_gnt_i      (tcdm_gnt_i),
      .tcdm_rsp_valid_i(tcdm_rsp_i.valid),
      .r_credit_i      (r_credit_q),
      .b_credit_i      (b_credit_q),
      .r_push_i        (r_push),
      .b_push_i        (b_push),
      .r_fire_i        (r_fire),
      .b_fire_i        (b_fire),
      .tag_valid_s2_i  (tag_valid_s2_q),
      .beat_gnt_i      (beat_gnt)
  );

  bind nj_axi_from_mem32 nj_axi_from_mem32_checker #(
      .NumHarts      (NumHarts),
      .MaxOutstanding(MaxOutstanding)
  ) u_checker (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .mem_req_valid_i(mem_req_valid_i),
      .mem_req_ready_i(mem_req_ready_o),
      .mem_rsp_i      (mem_rsp_o),
      .axi_req_i      (axi_req_o),
      .axi_rsp_i      (axi_rsp_i),
      .wr_gnt_i       (wr_gnt),
      .rd_gnt_i       (rd_gnt)
  );

  bind nj_axi_face_drain nj_axi_face_drain_checker #(
      .AxWidth     (AxWidth),
      .DataWidth   (DataWidth),
      .MaxOpen     (MaxOpen),
      .MaxWrOpen   (MaxWrOpen),
      .OpenCntWidth(OpenCntWidth),
      .WrCntWidth  (WrCntWidth),
      .AxiLenWidth (AxiLenWidth)
  ) u_checker (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .drain_i     (drain_i),
      .m_aw_ready_i(m_aw_ready_o),
      .m_w_valid_i (m_w_valid_i),
      .m_w_ready_i (m_w_ready_o),
      .m_w_last_i  (m_w_last_i),
      .m_b_valid_i (m_b_valid_o),
      .m_ar_ready_i(m_ar_ready_o),
      .m_r_valid_i (m_r_valid_o),
      .s_aw_valid_i(s_aw_valid_o),
      .s_aw_ready_i(s_aw_ready_i),
      .s_aw_i      (s_aw_o),
      .s_aw_len_i  (s_aw_len_o),
      .s_w_valid_i (s_w_valid_o),
      .s_w_ready_i (s_w_ready_i),
      .s_w_data_i  (s_w_data_o),
      .s_w_strb_i  (s_w_strb_o),
      .s_w_last_i  (s_w_last_o),
      .s_b_valid_i (s_b_valid_i),
      .s_b_ready_i (s_b_ready_o),
      .s_ar_valid_i(s_ar_valid_o),
      .s_ar_ready_i(s_ar_ready_i),
      .s_ar_i      (s_ar_o),
      .s_r_valid_i (s_r_valid_i),
      .s_r_ready_i (s_r_ready_o),
      .s_r_last_i  (s_r_last_i),
      .ar_open_i   (ar_open_q),
      .b_open_i    (b_open_q),
      .w_len_cnt_i   (w_len_cnt),
      .w_len_push_i  (w_len_push),
      .w_burst_last_i(w_burst_last),
      .open_i        (open_o),
      .busy_i        (busy_o)
  );

  bind nj_axi_sub_face_drain nj_axi_sub_face_drain_checker #(
      .IdWidth   (IdWidth),
      .MaxRdOpen (MaxRdOpen),
      .MaxWrOpen (MaxWrOpen),
      .RdCntWidth(RdCntWidth),
      .WrCntWidth(WrCntWidth)
  ) u_checker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drain_i      (drain_i),
      .soc_req_i    (soc_req_i),
      .soc_rsp_i    (soc_rsp_o),
      .bridge_req_i (bridge_req_o),
      .bridge_rsp_i (bridge_rsp_i),
      .open_i       (open_o),
      .busy_i       (busy_o),
      .rd_cnt_i     (rd_cnt),
      .b_cnt_i      (b_cnt),
      .w_cnt_i      (w_cnt),
      .r_beat_i     (r_beat_q),
      .w_beat_i     (w_beat_q),
      .w_reg_valid_i(w_reg_valid_q)
  );

endmodule
