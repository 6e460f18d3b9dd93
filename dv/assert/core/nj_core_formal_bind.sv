// nj_core_formal_bind: attaches the proved properties of the scoreboard
// (nj_core_scoreboard_formal_props) to every nj_core_scoreboard.
module nj_core_formal_bind;

  bind nj_core_scoreboard nj_core_scoreboard_formal_props #(
      .Depth(Depth)
  ) u_formal_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (alloc_i),
      .alloc_rd_i  (alloc_rd_i),
      .release_i   (release_i),
      .release_rd_i(release_rd_i),
      .busy_o      (busy_o),
      .full_o      (full_o),
      .empty_o     (empty_o),
      .count_i     (count_q)
  );

endmodule
