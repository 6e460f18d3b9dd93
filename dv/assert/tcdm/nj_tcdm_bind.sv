// nj_tcdm_bind: attaches the TCDM checkers to every nj_tcdm_xbar, nj_tcdm_bank and
// nj_tcdm_ctrl.
module nj_tcdm_bind;

  bind nj_tcdm_xbar nj_tcdm_xbar_checker #(
      .NumPorts    (NumPorts),
      .NumBanks    (NumBanks),
      .AgeThreshold(AgeThreshold)
  ) u_xbar_checker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hold_i          (hold_i),
      .port_req_valid_i(port_req_valid_i),
      .port_req_i      (port_req_i),
      .port_gnt_o      (port_gnt_o),
      .port_rsp_o      (port_rsp_o),
      .bank_req_valid_o(bank_req_valid_o),
      .bank_busy_i     (bank_busy_i),
      .bank_rsp_i      (bank_rsp_i),
      .bank_gnt        (bank_gnt),
      .bank_valid_s2_q (bank_valid_s2_q),
      .port_rsp_sel    (port_rsp_sel)
  );

  bind nj_tcdm_bank nj_tcdm_bank_checker #(
      .NumBanks(NumBanks),
      .NumHarts(NumHarts),
      .Words   (Words)
  ) u_bank_checker (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid_i),
      .busy_o      (busy_o),
      .rsp_valid_i (rsp_o.valid),
      .valid_s1_q  (valid_s1_q),
      .merge_s1_q  (merge_s1_q),
      .write_s3_q  (write_s3_q),
      .res_hart_s1 (res_hart_s1),
      .ecc_corr_o  (ecc_corr_o),
      .ecc_uncorr_o(ecc_uncorr_o),
      .merge_busy  (merge_busy),
      .scrub_issue (scrub_issue),
      .scrub_claim (scrub_claim),
      .init_i      (init_i),
      .mbist_en_i  (mbist_en_i),
      .repair_o    (repair_o),
      .inj_en_i    (inj_en_i),
      .inj_used_o  (inj_used_o),
      .master_write(master_write),
      .sram_req       (sram_req),
      .sram_we        (sram_we),
      .sram_addr      (sram_addr),
      .encode_data    (encode_data),
      .encode_code    (encode_code),
      .sram_rdata     (sram_rdata),
      .read_checked_s2(read_checked_s2),
      .row_s2_q       (row_s2_q),
      .dec_data       (dec_data),
      .dec_single_err (dec_single_err),
      .dec_double_err (dec_double_err),
      .req_i          (req_i),
      .rsp_o          (rsp_o),
      .res_clear_o    (res_clear_o),
      .res_clear_i    (res_clear_i),
      .init_row_i     (init_row_i),
      .mbist_req_i    (mbist_req_i),
      .mbist_we_i     (mbist_we_i),
      .mbist_row_i    (mbist_row_i),
      .scrub_wait_i   (scrub_wait_i),
      .scrub_work     (u_scrub.work),
      .scrub_repair_hold((valid_s1_q && scrub_s1_q && merge_s1_q) ||
                         (valid_s2_q && scrub_s2_q && merge_s2_q))
  );

  bind nj_tcdm_ctrl nj_tcdm_ctrl_checker #(
      .NumBanks(NumBanks)
  ) u_ctrl_checker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hold_o          (hold_o),
      .init_o          (init_o),
      .init_q          (init_q),
      .mbist_en_q      (mbist_en_q),
      .inj_armed_q     (inj_armed_q),
      .inj_used_i      (inj_used_i),
      .bank_mbist_req_o(bank_mbist_req_o),
      .mbist_rd        (mbist_rd),
      .mbist_rvalid_o  (mbist_rvalid_o)
  );

endmodule
