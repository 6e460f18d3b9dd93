// Binds the control block's checkers into nj_ctrl, nj_ctrl_reg_arb, nj_ctrl_timer,
// nj_ctrl_ecc and the AXI and hart ports.
module nj_ctrl_bind;

  bind nj_ctrl nj_ctrl_checker #(
      .Cfg(Cfg)
  ) u_nj_ctrl_checker (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .axi_req_i         (axi_req_i),
      .axi_rsp_o         (axi_rsp_o),
      .periph_req_valid_i(periph_req_valid_i),
      .periph_req_i      (periph_req_i),
      .periph_req_ready_o(periph_req_ready_o),
      .periph_rsp_o      (periph_rsp_o),
      .hart_ctrl_o       (hart_ctrl_o),
      .barrier_mask      (barrier_mask),
      .barrier_arrived   (barrier_arrived),
      .barrier_release   (barrier_release)
  );

  bind nj_ctrl_reg_arb nj_ctrl_reg_arb_checker #(
      .NumReq(NumReq)
  ) u_nj_ctrl_reg_arb_checker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (req_valid_i),
      .req_i         (req_i),
      .gnt_o         (gnt_o),
      .rsp_valid_o   (rsp_valid_o),
      .cpuif_rd_ack_i(cpuif_rd_ack_i),
      .cpuif_wr_ack_i(cpuif_wr_ack_i)
  );

  bind nj_ctrl_timer nj_ctrl_timer_checker #(
      .NumHarts(NumHarts)
  ) u_nj_ctrl_timer_checker (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .mtimecmp_i         (mtimecmp_i),
      .mtimecmp_write_i   (mtimecmp_write_i),
      .mtie_i             (mtie_i),
      .mtimecmp_min_o     (mtimecmp_min_o),
      .mtimecmp_settling_o(mtimecmp_settling_o)
  );

  bind nj_ctrl_ecc nj_ctrl_ecc_checker u_nj_ctrl_ecc_checker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_counts_i(clear_counts_i),
      .clear_log_i   (clear_log_i),
      .ecc_q         (ecc_q),
      .corr_count_q  (corr_count_q),
      .uncorr_count_q(uncorr_count_q),
      .log_valid_q   (log_valid_q),
      .log_multiple_q(log_multiple_q),
      .log_overflow_q(log_overflow_q),
      .first_q       (32'(first_q)),
      .last_q        (32'(last_q))
  );

  bind nj_ctrl_axi_port nj_ctrl_ready_checker #(
      .Width(3)
  ) u_nj_ctrl_ready_checker (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ready_q ({aw_free_q, w_free_q, ar_free_q}),
      .expected(~{aw_held_q, w_held_q, ar_held_q})
  );

  bind nj_ctrl_hart_port nj_ctrl_ready_checker #(
      .Width(1)
  ) u_nj_ctrl_ready_checker (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ready_q (ready_q),
      .expected(state_q == PortIdle)
  );

endmodule
