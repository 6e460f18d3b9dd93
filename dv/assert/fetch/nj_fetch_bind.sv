// nj_fetch_bind: attaches the fetch checkers to every nj_l0 and nj_l1_icache instance.
module nj_fetch_bind;

  bind nj_l0 nj_l0_checker #(
      .Cfg(Cfg)
  ) u_nj_l0_checker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fetch_req_i   (fetch_req_i),
      .fetch_rsp_o   (fetch_rsp_o),
      .flush_i       (flush_i),
      .flush_done_o  (flush_done_o),
      .l1_req_valid_o(l1_req_valid_o),
      .l1_req_o      (l1_req_o),
      .l1_req_ready_i(l1_req_ready_i),
      .l1_rsp_i      (l1_rsp_i),
      .l1_flush_req_o(l1_flush_req_o),
      .l1_flush_ack_i(l1_flush_ack_i),
      .cur_match     (cur_match),
      .rsp_match     (rsp_match),
      .alloc_sel     (alloc_sel),
      .queued_sel    (queued_sel),
      .lru_victim    (lru_victim),
      .entry_state   (entry_state_q),
      .entry_line    (entry_line_q)
  );

  bind nj_l1_icache nj_l1_icache_checker #(
      .Cfg(Cfg)
  ) u_nj_l1_icache_checker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .l0_req_valid_i(l0_req_valid_i),
      .l0_req_i      (l0_req_i),
      .l0_req_ready_o(l0_req_ready_o),
      .l0_rsp_o      (l0_rsp_o),
      .l0_flush_req_i(l0_flush_req_i),
      .l0_flush_ack_o(l0_flush_ack_o),
      .axi_req_o     (axi_req_o),
      .axi_rsp_i     (axi_rsp_i),
      .arb_gnt       (arb_gnt),
      .arb_gnt_valid (arb_gnt_valid),
      .way_hit       (way_hit),
      .wr_valid      (wr_valid),
      .rsp_hit_load  (rsp_hit_load),
      .mshr_rsp_valid(mshr_rsp_valid),
      .mshr_busy     (mshr_busy),
      .s1_valid      (s1_valid_q),
      .s1_miss       (s1_miss),
      .merge_match   (u_mshr.merge_match),
      .free_first    (u_mshr.free_first),
      .is_respond    (u_mshr.is_respond),
      .beat_take     (u_mshr.beat_take),
      .flush_state   (flush_state_q)
  );

endmodule
