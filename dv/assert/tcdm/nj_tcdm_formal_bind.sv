// nj_tcdm_formal_bind: attaches the proved properties of the TCDM arbiter
// (nj_tcdm_arbiter_formal_props, every requester tracked) to every nj_tcdm_arbiter.
module nj_tcdm_formal_bind;

  bind nj_tcdm_arbiter nj_tcdm_arbiter_formal_props #(
      .NumReq  (NumReq),
      .TrackAll(1'b1)
  ) u_formal_props (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .old_next_i (old_next_i),
      .gnt_i      (gnt_o),
      .gnt_idx_i  (gnt_idx_o),
      .gnt_valid_i(gnt_valid_o),
      .prio_mask_i(prio_mask_q),
      .track_idx_i('0)
  );

endmodule
