// nj_common_bind: attaches the common-cell checkers to every instance of the cells.
module nj_common_bind;
  bind nj_fifo nj_fifo_checker #(
      .Depth      (Depth),
      .FallThrough(FallThrough),
      .CountWidth (CountWidth)
  ) u_nj_fifo_checker (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready_o),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_ready_i),
      .count_o     (count_o)
  );

  bind nj_skid_buffer nj_skid_buffer_checker #(
      .data_t(data_t)
  ) u_nj_skid_buffer_checker (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o)
  );

  bind nj_rr_arbiter nj_rr_arbiter_checker #(
      .NumReq(NumReq)
  ) u_nj_rr_arbiter_checker (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .advance_i  (advance_i),
      .gnt_o      (gnt_o),
      .gnt_valid_o(gnt_valid_o)
  );

  bind nj_cdc_fifo nj_cdc_fifo_checker #(
      .data_t   (data_t),
      .AddrWidth(AddrWidth),
      .PortFlags(PortFlags)
  ) u_nj_cdc_fifo_checker (
      .src_clk_i       (src_clk_i),
      .src_rst_ni      (src_rst_ni),
      .src_valid_i     (src_valid_i),
      .src_ready_o     (src_ready_o),
      .src_wr_gray_q   (src_wr_gray_q),
      .src_push        (src_push),
      .src_rd_gray_sync(src_rd_gray_sync),
      .dst_clk_i       (dst_clk_i),
      .dst_rst_ni      (dst_rst_ni),
      .dst_valid_o     (dst_valid_o),
      .dst_ready_i     (dst_ready_i),
      .dst_data_o      (dst_data_o),
      .dst_rd_gray_q   (dst_rd_gray_q),
      .dst_pop         (dst_pop),
      .dst_wr_gray_sync(dst_wr_gray_sync),
      .dst_mem_head    (mem_q[dst_rd_bin_q[AddrWidth-1:0]])
  );

  bind nj_cdc_handshake nj_cdc_handshake_checker #(
      .data_t(data_t)
  ) u_nj_cdc_handshake_checker (
      .src_clk_i   (src_clk_i),
      .src_rst_ni  (src_rst_ni),
      .src_ready_o (src_ready_o),
      .src_req_q   (src_req_q),
      .src_ack_sync(src_ack_sync),
      .dst_clk_i   (dst_clk_i),
      .dst_rst_ni  (dst_rst_ni),
      .dst_valid_o (dst_valid_o),
      .dst_ready_i (dst_ready_i),
      .dst_data_o  (dst_data_o)
  );
endmodule
