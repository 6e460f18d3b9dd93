// nj_fpss_hazard: in-flight write tracking of the FP register file.
//
// One pending bit per FP register: set when S0 issues an instruction that writes the
// register (FPU operation with an FP destination, FP load), cleared when its result is
// written through write-back port A (FPU) or B (FP LSU), or dropped (FP load with an error
// response). A set and a clear of the same register in one cycle leave the bit set: the
// older write completes in the cycle the younger writer issues. S0 may also issue an FPU
// writer while an older pipelined writer of the register completes in the next cycle
// (set_skip_i); that older clear is then ignored and reported as not effective, so S0's
// bypass does not take the overtaken value. Latency: the bit is visible the cycle after
// the set; S0 covers the clear cycle through its bypass.
module nj_fpss_hazard (
    input  logic        clk_i,
    input  logic        rst_ni,
    // set at issue
    input  logic        set_i,
    input  logic [4:0]  set_rd_i,
    input  logic        set_skip_i,
    // clears at write-back
    input  logic        clr_a_i,
    input  logic [4:0]  clr_a_rd_i,
    input  logic        clr_b_i,
    input  logic [4:0]  clr_b_rd_i,
    // pending bits; clr_a_eff_o is clr_a_i unless it belongs to an overtaken writer
    output logic [31:0] pending_o,
    output logic        clr_a_eff_o,
    output logic        clr_a_skip_o  // clr_a_rd_i is the overtaken writer's register
);

  logic [31:0] pending_q;
  logic [31:0] pending_d;
  logic        skip_q;
  logic [4:0]  skip_rd_q;

  // A writer that issued while an older pipelined writer of the same register completes in
  // the next cycle (set_skip_i) keeps its bit across that older write-back.
  assign clr_a_skip_o = skip_q && (skip_rd_q == clr_a_rd_i);
  assign clr_a_eff_o = clr_a_i && !clr_a_skip_o;

  always_comb begin : proc_pending_next
    pending_d = pending_q;
    if (clr_a_eff_o) pending_d[clr_a_rd_i] = 1'b0;
    if (clr_b_i) pending_d[clr_b_rd_i] = 1'b0;
    if (set_i) pending_d[set_rd_i] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_pending_reg
    if (!rst_ni) begin
      pending_q <= '0;
      skip_q <= 1'b0;
      skip_rd_q <= '0;
    end else begin
      pending_q <= pending_d;
      skip_q <= set_skip_i;
      skip_rd_q <= set_rd_i;
    end
  end

  assign pending_o = pending_q;

endmodule
