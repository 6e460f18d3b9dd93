// nj_tcdm_bind: attaches the TCDM checkers to every nj_tcdm_xbar and nj_tcdm_bank.
module nj_tcdm_bind;

  bind nj_tcdm_xbar nj_tcdm_xbar_checker #(
      .NumPorts    (NumPorts),
      .NumBanks    (NumBanks),
      .AgeThreshold(AgeThreshold)
  ) u_xbar_checker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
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
      .NumHarts(NumHarts)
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
      .ecc_uncorr_o(ecc_uncorr_o)
  );

endmodule
