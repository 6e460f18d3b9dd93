// nj_power_formal_bind: attaches the proved Q-channel properties
// (nj_power_formal_props) to every nj_power.
module nj_power_formal_bind;

  bind nj_power nj_power_formal_props u_formal_props (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .qreqn_i   (qreqn_i),
      .qacceptn_i(qacceptn_o),
      .qdeny_i   (qdeny_o)
  );

endmodule
