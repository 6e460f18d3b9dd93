// nj_axi_formal_bind: attaches the proved properties of the AXI-to-TCDM adapter's response
// credits and subordinate handshakes (nj_axi_to_tcdm_formal_props, each next AR and AW
// tracked) and the lemmas of their inductive proof (nj_axi_to_tcdm_formal_lemmas) to every
// nj_axi_to_tcdm, and those of the CDC bridge's faces (nj_axi_cdc_bridge_formal_props) to
// every nj_axi_cdc_bridge (its channels' crossing properties are bound to each nj_cdc_fifo
// by nj_common_formal_bind).
module nj_axi_formal_bind;

  bind nj_axi_cdc_bridge nj_axi_cdc_bridge_formal_props u_formal_props (
      .src_clk_i (src_clk_i),
      .src_rst_ni(src_rst_ni),
      .src_req_i (src_req_i),
      .src_rsp_i (src_rsp_o),
      .dst_clk_i (dst_clk_i),
      .dst_rst_ni(dst_rst_ni),
      .dst_req_i (dst_req_o),
      .dst_rsp_i (dst_rsp_i)
  );

  bind nj_axi_to_tcdm nj_axi_to_tcdm_formal_props #(
      .RDepth   (RDepth),
      .BDepth   (BDepth),
      .RCntWidth(RCntWidth),
      .BCntWidth(BCntWidth)
  ) u_formal_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .axi_req_i     (axi_req_i),
      .axi_rsp_i     (axi_rsp_o),
      .track_i        (1'b1),
      .r_credit_i     (r_credit_q),
      .b_credit_i     (b_credit_q),
      .rd_beat_valid_i(rd_beat_valid),
      .rd_beat_take_i (rd_beat_ready),
      .rd_beat_id_i   (rd_beat_id),
      .rd_beat_last_i (rd_beat_last),
      .wr_beat_valid_i(wr_beat_valid),
      .wr_beat_take_i (wr_beat_ready),
      .wr_beat_id_i   (wr_beat_id),
      .wr_beat_last_i (wr_beat_last),
      .r_push_i      (r_push),
      .b_push_i      (b_push)
  );

  bind nj_axi_to_tcdm nj_axi_to_tcdm_formal_lemmas #(
      .Depth(RDepth)
  ) u_formal_lemmas (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (1'b1),
      .r_count_i  (u_r_fifo.count_q),
      .r_rd_ptr_i (u_r_fifo.rd_ptr_q),
      .r_wr_ptr_i (u_r_fifo.wr_ptr_q),
      .r_mem_i    (u_r_fifo.mem_q),
      .b_count_i  (u_b_fifo.count_q),
      .b_rd_ptr_i (u_b_fifo.rd_ptr_q),
      .b_wr_ptr_i (u_b_fifo.wr_ptr_q),
      .b_mem_i    (u_b_fifo.mem_q),
      .tag_valid_i({
        u_req_slice.skid_valid_q,
        u_req_slice.out_valid_q,
        tag_valid_s1_q,
        tag_valid_s2_q
      }),
      .tag_write_i({
        u_req_slice.skid_data_q.tag.write,
        u_req_slice.out_data_q.tag.write,
        tag_s1_q.write,
        tag_s2_q.write
      }),
      .tag_last_i ({
        u_req_slice.skid_data_q.tag.last,
        u_req_slice.out_data_q.tag.last,
        tag_s1_q.last,
        tag_s2_q.last
      }),
      .tag_id_i   ('{
        tag_s2_q.id,
        tag_s1_q.id,
        u_req_slice.out_data_q.tag.id,
        u_req_slice.skid_data_q.tag.id
      }),
      .r_level_i  (u_formal_props.r_level_q),
      .r_flight_i (u_formal_props.r_flight_q),
      .b_level_i  (u_formal_props.b_level_q),
      .b_flight_i (u_formal_props.b_flight_q),
      .tr_valid_i (u_formal_props.tr_q),
      .tr_ahead_i (u_formal_props.tr_ahead_q),
      .tr_id_i    (u_formal_props.tr_id_q),
      .tr_last_i  (u_formal_props.tr_last_q),
      .tb_valid_i (u_formal_props.tb_q),
      .tb_ahead_i (u_formal_props.tb_ahead_q),
      .tb_id_i    (u_formal_props.tb_id_q)
  );

endmodule
