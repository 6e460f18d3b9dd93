// nj_dma_bind: attaches the DMA engine's checkers to every instance of its modules, and
// the peripheral demux checker to every nj_cluster_periph_demux.
module nj_dma_bind;

  bind nj_dma nj_dma_checker u_checker (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .launch_valid_i   (launch_valid),
      .launch_ready_i   (launch_ready),
      .cpl_start_valid_i(queue_valid && agen_desc_ready),
      .cpl_start_ready_i(cpl_start_ready),
      .evt_done_i       (evt_done_o),
      .evt_err_i        (evt_err_o),
      .idle_i           (idle_o),
      .busy_i           (busy)
  );

  bind nj_dma nj_dma_axi_checker #(
      .DataWidth(DataWidth),
      .MaxReads (Cfg.DmaMaxReads),
      .MaxWrites(Cfg.DmaMaxWrites)
  ) u_axi_checker (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .aw_valid_i(aw_valid),
      .aw_ready_i(aw_ready),
      .aw_i      (aw),
      .w_valid_i (w_valid),
      .w_ready_i (w_ready),
      .w_strb_i  (w_strb),
      .w_last_i  (w_last),
      .b_valid_i (b_valid),
      .b_ready_i (b_ready),
      .ar_valid_i(ar_valid),
      .ar_ready_i(ar_ready),
      .ar_i      (ar),
      .r_valid_i (r_valid),
      .r_ready_i (r_ready),
      .r_last_i  (r_last)
  );

  // Streams between the back-end stages.
  bind nj_dma nj_dma_handshake_checker #(
      .Width($bits(nj_dma_pkg::nj_dma_desc_t)),
      .Name ("queue")
  ) u_queue_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(queue_valid),
      .ready_i(queue_ready),
      .data_i (queue_desc)
  );

  bind nj_dma nj_dma_handshake_checker #(
      .Width($bits(nj_dma_pkg::nj_dma_row_t)),
      .Name ("row")
  ) u_row_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(row_valid),
      .ready_i(row_ready),
      .data_i (row)
  );

  bind nj_dma nj_dma_handshake_checker #(
      .Width($bits(nj_dma_pkg::nj_dma_burst_t)),
      .Name ("read burst")
  ) u_rd_burst_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rd_burst_valid),
      .ready_i(rd_burst_ready),
      .data_i (rd_burst)
  );

  bind nj_dma nj_dma_handshake_checker #(
      .Width($bits(nj_dma_pkg::nj_dma_burst_t)),
      .Name ("write burst")
  ) u_wr_burst_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(wr_burst_valid),
      .ready_i(wr_burst_ready),
      .data_i (wr_burst)
  );

  // Beats of bursts that were not issued carry no data: the valid rule only.
  bind nj_dma nj_dma_handshake_checker #(
      .Width    (1),
      .CheckData(1'b0),
      .Name     ("AXI source beat")
  ) u_axi_src_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(axi_src_valid),
      .ready_i(axi_src_ready),
      .data_i (1'b0)
  );

  bind nj_dma nj_dma_handshake_checker #(
      .Width    (1),
      .CheckData(1'b0),
      .Name     ("read engine beat")
  ) u_ard_beat_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ard_beat_valid),
      .ready_i(ard_beat_ready),
      .data_i (1'b0)
  );

  bind nj_dma nj_dma_handshake_checker #(
      .Width($bits(awr_beat)),
      .Name ("write engine beat")
  ) u_awr_beat_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(awr_beat_valid),
      .ready_i(awr_beat_ready),
      .data_i (awr_beat)
  );

  bind nj_dma nj_dma_handshake_checker #(
      .Width(DataWidth),
      .Name ("TCDM source beat")
  ) u_tcdm_src_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(tcdm_src_valid),
      .ready_i(tcdm_src_ready),
      .data_i (tcdm_src_data)
  );

  bind nj_dma nj_dma_handshake_checker #(
      .Width(DataWidth + StrbWidth + 32 + nj_dma_pkg::SeqWidth + 2),
      .Name ("destination beat")
  ) u_dst_hs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(dst_valid),
      .ready_i(dst_ready),
      .data_i ({dst_data, dst_strb, dst_addr, dst_seq, dst_end, dst_to_tcdm})
  );

  bind nj_dma_hart_port nj_dma_hart_port_checker u_checker (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .periph_req_valid_i(periph_req_valid_i),
      .periph_req_i      (periph_req_i),
      .periph_req_ready_i(periph_req_ready_o),
      .port_idle_i       (state_q == PortIdle),
      .periph_rsp_valid_i(periph_rsp_o.valid),
      .reg_req_valid_i   (reg_req_valid_o),
      .reg_req_i         (reg_req_o),
      .reg_gnt_i         (reg_gnt_i)
  );

  // The host's AXI4 port into the DMA window.
  bind nj_dma_front nj_axi_protocol_checker #(
      .CheckIdLow(1'b0)
  ) u_axi_checker (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (axi_req_i),
      .rsp_i (axi_rsp_o)
  );

  bind nj_dma_launch nj_dma_launch_checker #(
      .QueueDepth(Cfg.DmaQueueDepth),
      .NumReq    (NumReq)
  ) u_checker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .gnt_i        (gnt_o),
      .rsp_valid_i  (rsp_valid_o),
      .launch_stop_i(launch_stop_i),
      .count_i      (count_q),
      .alloc_i      (alloc_o),
      .desc_valid_i (desc_valid_o),
      .done_i       (done_i)
  );

  bind nj_dma_lane nj_dma_lane_checker #(
      .RspDepth   (RspDepth),
      .CreditWidth(CreditWidth)
  ) u_checker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tcdm_req_valid_i(tcdm_req_valid_o),
      .tcdm_req_i      (tcdm_req_o),
      .tcdm_gnt_i      (tcdm_gnt_i),
      .tcdm_rsp_i      (tcdm_rsp_i),
      .tag_valid_s2_i  (tag_valid_s2_q),
      .tag_access_s2_i (tag_s2_q.access),
      .credit_i        (credit_q),
      .rd_pop_i        (rd_pop),
      .rsp_pop_i       (rsp_pop),
      .pick_i          (pick),
      .slice_valid_i   (slice_valid),
      .slice_access_i  (slice_out.tag.access),
      .tag_write_s2_i  (tag_s2_q.write),
      .tag_end_s2_i    (tag_s2_q.end_xfer),
      .wr_end_i        (wr_end_o),
      .wr_end_next_i   (wr_end_next_o),
      .wr_ready_i      (wr_ready_o),
      .wr_ready_next_i (wr_ready_next_o),
      .rsp_valid_i     (rsp_valid_o),
      .rsp_valid_next_i(rsp_valid_next_o),
      .rsp_tag_i       (rsp_tag_o),
      .rsp_data_i      (rsp_data_o),
      .rsp_err_i       (rsp_err_o),
      .rsp_push_i      (rsp_push_valid),
      .rsp_push_tag_i  (rsp_push.tag),
      .rsp_push_data_i (rsp_push.data),
      .rsp_push_err_i  (rsp_push.err && rsp_push.access),
      .rsp_fifo_valid_i(rsp_fifo_valid)
  );

  bind nj_dma_tcdm nj_dma_tcdm_checker #(
      .Lanes      (Lanes),
      .EndCntWidth(EndCntWidth)
  ) u_checker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .src_valid_i   (src_valid_o),
      .lane_rsp_valid_i(lane_rsp_valid),
      .dst_ready_i   (dst_ready_o),
      .lane_wr_ready_i(lane_wr_ready),
      .xfer_done_i   (xfer_done_o),
      .end_cnt_i     (end_cnt_q),
      .lane_wr_end_i (lane_wr_end)
  );

  bind nj_cluster_periph_demux nj_cluster_periph_demux_checker #(
      .MaxOutstanding(MaxOutstanding),
      .CntWidth      (CntWidth)
  ) u_checker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ctrl_req_valid_i(ctrl_req_valid_o),
      .dma_req_valid_i (dma_req_valid_o),
      .ctrl_rsp_valid_i(ctrl_rsp_i.valid),
      .dma_rsp_valid_i (dma_rsp_i.valid),
      .outstanding_i   (outstanding_q),
      .target_dma_i    (target_dma_q)
  );

  bind nj_dma_head_fifo nj_dma_head_fifo_checker #(
      .Width     ($bits(data_t)),
      .CountWidth(CountWidth),
      .Depth     (Depth)
  ) u_head_checker (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_ready_i(push_ready_o),
      .pop_valid_i (pop_valid_o),
      .pop_ready_i (pop_ready_i),
      .pop_data_i  (pop_data_o),
      .count_i     (count_q),
      .mem_head_i  (mem_q[rd_ptr_q])
  );

endmodule
