// nj_stream_formal_bind: attaches the proved read-credit properties
// (nj_stream_formal_props) to every nj_stream.
module nj_stream_formal_bind;

  bind nj_stream nj_stream_formal_props #(
      .Depth(Depth)
  ) u_formal_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rd_valid_o      (rd_valid_o),
      .rd_pop_i        (rd_pop_i),
      .wr_ready_o      (wr_ready_o),
      .wr_reserve_i    (wr_reserve_i),
      .wr_push_i       (wr_push_i),
      .wr_resv_i       (wr_resv_q),
      .tcdm_req_valid_o(tcdm_req_valid_o),
      .tcdm_gnt_i      (tcdm_gnt_i),
      .req_valid_i     (req_valid_q),
      .req_read_i      (req_meta_q.read),
      .req_drop_i      (req_meta_q.drop),
      .stage_valid_i   ({stage_q[1].valid, stage_q[0].valid}),
      .stage_read_i    ({stage_q[1].meta.read, stage_q[0].meta.read}),
      .stage_drop_i    ({stage_q[1].meta.drop, stage_q[0].meta.drop}),
      .req_load_i      (req_load),
      .agen_valid_i    (agen_valid),
      .job_write_i     (job_write_q),
      .fifo_count_i    (fifo_count),
      .fifo_pop_i      (fifo_pop),
      .rsp_read_push_i (rsp_read_push),
      .rd_used_i       (rd_used),
      .mode_wr_i       (mode_wr_q)
  );

endmodule
