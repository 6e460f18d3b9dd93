// nj_power_formal_bind: attaches the proved Q-channel properties
// (nj_power_formal_props) to every nj_power.
module nj_power_formal_bind;

  // QREQn as the power controller sees it: the synchronized level. The pin is asynchronous
  // to clk_i, so sampling it on clk_i can show it changing in the same cycle as the device
  // output the SoC's controller reacted to (DENIED and CONTINUE in one sample).
  bind nj_power nj_power_formal_props u_formal_props (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .qreqn_i   (qreqn_sync),
      .qacceptn_i(qacceptn_o),
      .qdeny_i   (qdeny_o)
  );

endmodule
