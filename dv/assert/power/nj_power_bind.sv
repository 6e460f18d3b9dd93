// nj_power_bind: attaches the power unit's checkers to every instance of its modules.
module nj_power_bind;

  bind nj_power nj_power_checker #(
      .NumAxiMon(NumAxiMon),
      .NumHarts (NumHarts)
  ) u_checker (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .qreqn_sync_i (qreqn_sync),
      .qacceptn_i   (qacceptn_o),
      .qdeny_i      (qdeny_o),
      .state_i      (state_q),
      .quiet_i      (quiet_q),
      .host_closed_i(host_closed_i),
      .stop_i       (host_stop_o),
      .evt_deny_i   (evt_deny_o),
      .axi_idle_i   (axi_idle),
      .hart_quiet_i (hart_quiet),
      .axi_req_i    (axi_req_i),
      .sys_rst_held_i(sys_rst_held_i)
  );

  bind nj_power_host_gate nj_power_host_gate_checker #(
      .MaxWOwed(MaxWOwed)
  ) u_checker (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .stop_i    (stop_i),
      .closed_i  (closed_o),
      .aw_block_i(aw_block_q),
      .ar_block_i(ar_block_q),
      .up_req_i  (up_req_i),
      .up_rsp_i  (up_rsp_o),
      .dn_req_i  (dn_req_o),
      .dn_rsp_i  (dn_rsp_i)
  );

  bind nj_power_axi_mon nj_power_axi_mon_checker #(
      .MaxTxn  (MaxTxn),
      .CntWidth(CntWidth)
  ) u_checker (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_cnt_i    (wr_cnt_q),
      .rd_cnt_i    (rd_cnt_q),
      .aw_fire_i   (aw_fire),
      .b_fire_i    (b_fire),
      .ar_fire_i   (ar_fire),
      .rlast_fire_i(rlast_fire)
  );

  bind nj_power_mtime nj_power_mtime_checker u_checker (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .soc_clk_i      (soc_clk_i),
      .soc_rst_ni     (soc_rst_ni),
      .soc_mtime_i    (soc_mtime_q),
      .soc_gray_i     (soc_gray_q),
      .mtime_i        (mtime_q),
      .soc_cmp_i      (soc_cmp_q),
      .soc_cmp_valid_i(soc_cmp_valid)
  );

  // The SoC face's counters of QACTIVE, in the SoC clock domain (SoC system reset).
  bind nj_power_qactive nj_power_axi_mon_checker #(
      .MaxTxn  (MaxTxn),
      .CntWidth(CntWidth)
  ) u_checker (
      .clk_i       (soc_clk_i),
      .rst_ni      (soc_sys_rst_ni),
      .wr_cnt_i    (wr_cnt_q),
      .rd_cnt_i    (rd_cnt_q),
      .aw_fire_i   (aw_fire),
      .b_fire_i    (b_fire),
      .ar_fire_i   (ar_fire),
      .rlast_fire_i(rlast_fire)
  );

endmodule
