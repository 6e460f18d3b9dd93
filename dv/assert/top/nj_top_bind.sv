// nj_top_bind: attaches the checkers of the core complex's own logic and of the reset tree.
module nj_top_bind;

  bind nj_core_complex_dport_mux nj_core_complex_dport_mux_checker u_checker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .core_req_valid_i(core_req_valid_i),
      .fp_req_valid_i  (fp_req_valid_i),
      .sel_i           (sel_o),
      .port_req_valid_i(port_req_valid_o),
      .port_req_i      (port_req_o),
      .port_gnt_i      (port_gnt_i),
      .core_gnt_i      (core_gnt_o),
      .fp_gnt_i        (fp_gnt_o),
      .core_rsp_valid_i(core_rsp_o.valid),
      .fp_rsp_valid_i  (fp_rsp_o.valid)
  );

  bind nj_cluster_resets nj_cluster_resets_checker u_checker (
      .clk_i         (clk_i),
      .rst_ni        (rst_no),
      .ndmreset_i    (ndmreset_i),
      .cl_req_i      (cl_req_q),
      .soc_ack_i     (soc_ack),
      .sys_rst_ni    (sys_rst_no),
      .sys_rst_held_i(sys_rst_held_o),
      .soc_clk_i     (soc_clk_i),
      .soc_rst_ni    (soc_rst_no),
      .face_open_i   (face_open_i),
      .soc_req_i     (soc_req_q),
      .soc_sys_req_i (soc_sys_req_q),
      .cl_rst_seen_i (cl_rst_seen),
      .soc_sys_rst_ni(soc_sys_rst_no),
      .soc_drain_i   (soc_drain_o)
  );

endmodule
