// nj_common_formal_bind: attaches the proved properties of the FIFO cells
// (nj_fifo_formal_props, nj_cdc_fifo_formal_props) to every nj_fifo and nj_cdc_fifo. Every
// push while no element is tracked starts tracking one (track_i high).
module nj_common_formal_bind;

  bind nj_fifo nj_fifo_formal_props #(
      .data_t     (data_t),
      .Depth      (Depth),
      .FallThrough(FallThrough)
  ) u_formal_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready_o),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data_o),
      .count_o     (count_o),
      .track_i     (1'b1)
  );

  bind nj_cdc_fifo nj_cdc_fifo_formal_props #(
      .data_t   (data_t),
      .AddrWidth(AddrWidth),
      .PortFlags(PortFlags)
  ) u_formal_props (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_ni),
      .src_valid_i(src_valid_i),
      .src_ready_o(src_ready_o),
      .src_data_i (src_data_i),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_ni),
      .dst_valid_o(dst_valid_o),
      .dst_ready_i(dst_ready_i),
      .dst_data_o (dst_data_o),
      .track_i    (1'b1)
  );

endmodule
