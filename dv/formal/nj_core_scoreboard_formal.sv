// nj_core_scoreboard_formal: proof harness of nj_core_scoreboard for SymbiYosys.
//
// Allocations and releases are free inputs constrained by the core's interface rules, which
// nj_core_scoreboard_formal_props (dv/assert/core) states as assumptions under FORMAL; reset
// is asserted in the first cycle and may be asserted again at any time.
module nj_core_scoreboard_formal #(
    parameter int unsigned Depth = 8
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       alloc_i,
    input logic [4:0] alloc_rd_i,
    input logic       release_i,
    input logic [4:0] release_rd_i
);

  logic [31:0] busy;
  logic        full;
  logic        empty;

  nj_core_scoreboard #(
      .Depth(Depth)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (alloc_i),
      .alloc_rd_i  (alloc_rd_i),
      .release_i   (release_i),
      .release_rd_i(release_rd_i),
      .busy_o      (busy),
      .full_o      (full),
      .empty_o     (empty)
  );

  nj_core_scoreboard_formal_props #(
      .Depth(Depth)
  ) u_formal_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (alloc_i),
      .alloc_rd_i  (alloc_rd_i),
      .release_i   (release_i),
      .release_rd_i(release_rd_i),
      .busy_o      (busy),
      .full_o      (full),
      .empty_o     (empty),
      .count_i     (u_dut.count_q)
  );

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
  end

endmodule
