// nj_fpu_divsqrt_lane: iterative division and square root of one format.
//
// Radix-2 restoring digit recurrence, one quotient or root bit per cycle. start_i (only
// while idle_o) latches the operands; the engine then prenormalizes subnormal operands
// and detects special cases (1 cycle), iterates (Prec + 3 cycles for division, Prec + 2
// for square root, none for a special case), computes the exponent and denormalizes
// (1 cycle), rounds (1 cycle) and holds result_o/flags_o with done_o high until ack_i.
// The cycle after ack_i the engine is idle again.
module nj_fpu_divsqrt_lane #(
    parameter int unsigned ExpBits = 8,
    parameter int unsigned ManBits = 23,
    localparam int unsigned FpBits = ExpBits + ManBits + 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // operation
    input  logic                                 start_i,
    input  logic                                 is_sqrt_i,
    input  nj_fp_pkg::nj_fp_rm_e                 rm_i,
    input  logic                  [FpBits-1:0]   op_a_i,
    input  logic                  [FpBits-1:0]   op_b_i,
    output logic                                 idle_o,
    // result
    output logic                                 done_o,
    input  logic                                 ack_i,
    output logic                  [FpBits-1:0]   result_o,
    output nj_fp_pkg::nj_fp_flags_t              flags_o
);

  import nj_fp_pkg::*;

  localparam int unsigned Prec = ManBits + 1;
  localparam int unsigned QuotBits = Prec + 3;  // quotient bits, weights 2^0 .. 2^-(Prec+2)
  localparam int unsigned RootBits = Prec + 2;  // root bits, weights 2^0 .. 2^-(Prec+1)
  localparam int unsigned RadBits = 2 * RootBits;  // radicand bits
  localparam int unsigned RemBits = Prec + 5;  // square root: 4 * rem + 3 < 2^(Prec+5)
  localparam int unsigned CntBits = $clog2(QuotBits + 1);
  localparam int unsigned ExpWidth = ExpBits + 3;
  localparam int unsigned RndExpWidth = ExpBits + 2;
  localparam int unsigned LzcBits = $clog2(Prec);
  localparam int signed Bias = (1 << (ExpBits - 1)) - 1;
  localparam logic [FpBits-1:0] CanonNan = {1'b0, {ExpBits{1'b1}}, 1'b1, {(ManBits - 1) {1'b0}}};

  typedef logic signed [ExpWidth-1:0] exp_t;

  typedef enum logic [2:0] {
    StIdle,
    StPrenorm,
    StIterate,
    StPost,
    StRound,
    StDone
  } state_e;

  state_e state_q;
  state_e state_d;
  logic [CntBits-1:0] count_q;
  logic special_found;

  // ---------------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------------

  always_comb begin : proc_state_next
    state_d = state_q;
    unique case (state_q)
      StIdle: if (start_i) state_d = StPrenorm;
      StPrenorm: state_d = special_found ? StDone : StIterate;
      StIterate: if (count_q == CntBits'(1)) state_d = StPost;
      StPost: state_d = StRound;
      StRound: state_d = StDone;
      StDone: if (ack_i) state_d = StIdle;
      default: state_d = StIdle;
    endcase
  end

  logic is_sqrt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state
    if (!rst_ni) begin
      state_q <= StIdle;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == StPrenorm) begin
        count_q <= is_sqrt_q ? CntBits'(RootBits) : CntBits'(QuotBits);
      end else if (state_q == StIterate) begin
        count_q <= count_q - CntBits'(1);
      end
    end
  end

  assign idle_o = (state_q == StIdle);
  assign done_o = (state_q == StDone);

  // ---------------------------------------------------------------------------------
  // Operand registers and prenormalization
  // ---------------------------------------------------------------------------------

  nj_fp_rm_e rm_q;
  logic [FpBits-1:0] op_a_q;
  logic [FpBits-1:0] op_b_q;

  always_ff @(posedge clk_i) begin : proc_operands
    if (start_i && idle_o) begin
      is_sqrt_q <= is_sqrt_i;
      rm_q <= rm_i;
      op_a_q <= op_a_i;
      op_b_q <= op_b_i;
    end
  end

  typedef struct packed {
    logic sign;
    logic is_zero;
    logic is_inf;
    logic is_nan;
    logic is_snan;
    logic [Prec-1:0] sig;  // normalized, leading one at the top unless zero
    exp_t exp;  // unbiased exponent of the leading bit
  } operand_t;

  operand_t opa;
  operand_t opb;
  logic [LzcBits-1:0] lz_a;
  logic [LzcBits-1:0] lz_b;
  logic unused_empty_a;
  logic unused_empty_b;

  nj_lzc #(
      .Width(Prec)
  ) i_lzc_a (
      .in_i   ({op_a_q[FpBits-2:ManBits] != '0, op_a_q[ManBits-1:0]}),
      .cnt_o  (lz_a),
      .empty_o(unused_empty_a)
  );

  nj_lzc #(
      .Width(Prec)
  ) i_lzc_b (
      .in_i   ({op_b_q[FpBits-2:ManBits] != '0, op_b_q[ManBits-1:0]}),
      .cnt_o  (lz_b),
      .empty_o(unused_empty_b)
  );

  function automatic operand_t unpack(logic [FpBits-1:0] value, logic [LzcBits-1:0] lz);
    operand_t op;
    logic exp_zero;
    logic exp_ones;
    logic man_zero;
    exp_zero = (value[FpBits-2:ManBits] == '0);
    exp_ones = (value[FpBits-2:ManBits] == '1);
    man_zero = (value[ManBits-1:0] == '0);
    op.sign = value[FpBits-1];
    op.is_zero = exp_zero && man_zero;
    op.is_inf = exp_ones && man_zero;
    op.is_nan = exp_ones && !man_zero;
    op.is_snan = exp_ones && !man_zero && !value[ManBits-1];
    if (exp_zero) begin
      op.sig = {1'b0, value[ManBits-1:0]} << lz;
      op.exp = exp_t'(1) - exp_t'(Bias) - exp_t'({1'b0, lz});
    end else begin
      op.sig = {1'b1, value[ManBits-1:0]};
      op.exp = exp_t'({1'b0, value[FpBits-2:ManBits]}) - exp_t'(Bias);
    end
    return op;
  endfunction

  assign opa = unpack(op_a_q, lz_a);
  assign opb = unpack(op_b_q, lz_b);

  // Special results.
  logic [FpBits-1:0] special_result;
  nj_fp_flags_t special_flags;
  logic result_sign;

  always_comb begin : proc_special
    special_found = 1'b1;
    special_result = CanonNan;
    special_flags = '0;
    result_sign = is_sqrt_q ? opa.sign : (opa.sign ^ opb.sign);
    if (is_sqrt_q) begin
      if (opa.is_nan) begin
        special_flags[FlagNv] = opa.is_snan;
      end else if (opa.sign && !opa.is_zero) begin
        special_flags[FlagNv] = 1'b1;
      end else if (opa.is_zero || opa.is_inf) begin
        special_result = op_a_q;
      end else begin
        special_found = 1'b0;
      end
    end else begin
      if (opa.is_nan || opb.is_nan) begin
        special_flags[FlagNv] = opa.is_snan || opb.is_snan;
      end else if ((opa.is_inf && opb.is_inf) || (opa.is_zero && opb.is_zero)) begin
        special_flags[FlagNv] = 1'b1;
      end else if (opa.is_inf || opb.is_zero) begin
        special_result = {result_sign, {ExpBits{1'b1}}, {ManBits{1'b0}}};
        special_flags[FlagDz] = !opa.is_inf;
      end else if (opa.is_zero || opb.is_inf) begin
        special_result = {result_sign, {(FpBits - 1) {1'b0}}};
      end else begin
        special_found = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------
  // Recurrence
  // ---------------------------------------------------------------------------------
  // Division: rem < 2 * divisor; each step subtracts the divisor when it fits and shifts.
  // Square root: two radicand bits enter per step; the trial value is 4 * root + 1.

  logic [RemBits-1:0] rem_q;
  logic [QuotBits-1:0] quot_q;
  logic [RadBits-1:0] radicand_q;
  logic [Prec-1:0] divisor_q;
  exp_t exp_q;
  logic result_sign_q;
  logic [RemBits-1:0] rem_d;
  logic [QuotBits-1:0] quot_d;
  logic [RadBits-1:0] radicand_d;

  always_comb begin : proc_step
    logic [RemBits:0] diff;
    logic [RemBits-1:0] rem_shifted;
    logic [RemBits-1:0] trial;
    if (is_sqrt_q) begin
      rem_shifted = {rem_q[RemBits-3:0], radicand_q[RadBits-1-:2]};
      trial = {quot_q[RemBits-3:0], 2'b01};
    end else begin
      rem_shifted = rem_q;
      trial = RemBits'(divisor_q);
    end
    diff = {1'b0, rem_shifted} - {1'b0, trial};
    if (is_sqrt_q) begin
      rem_d = diff[RemBits] ? rem_shifted : diff[RemBits-1:0];
    end else begin
      rem_d = diff[RemBits] ? {rem_q[RemBits-2:0], 1'b0} : {diff[RemBits-2:0], 1'b0};
    end
    quot_d = {quot_q[QuotBits-2:0], !diff[RemBits]};
    radicand_d = {radicand_q[RadBits-3:0], 2'b00};
  end

  always_ff @(posedge clk_i) begin : proc_datapath
    if (state_q == StPrenorm) begin
      rem_q <= is_sqrt_q ? '0 : RemBits'(opa.sig);
      quot_q <= '0;
      divisor_q <= opb.sig;
      // Square root of an odd exponent: the radicand doubles and the exponent drops by 1.
      radicand_q <= opa.exp[0] ? {opa.sig, {(RadBits - Prec) {1'b0}}} :
          {1'b0, opa.sig, {(RadBits - Prec - 1) {1'b0}}};
      // Square root: (exp - exp[0]) / 2 is the arithmetic shift right by one, written
      // bitwise: no one-bit term is converted to the signed type, which a synthesis front
      // end may sign-extend.
      exp_q <= is_sqrt_q ? exp_t'({opa.exp[ExpWidth-1], opa.exp[ExpWidth-1:1]}) :
          (opa.exp - opb.exp);
      result_sign_q <= result_sign;
    end else if (state_q == StIterate) begin
      rem_q <= rem_d;
      quot_q <= quot_d;
      radicand_q <= radicand_d;
    end
  end

  // ---------------------------------------------------------------------------------
  // Exponent, denormalization, rounding
  // ---------------------------------------------------------------------------------

  logic signed [RndExpWidth:0] post_exp;
  logic [Prec-1:0] post_sig;
  logic post_round;
  logic post_guard;
  logic post_sticky;
  logic [RndExpWidth:0] denorm_exp;
  logic [Prec-1:0] denorm_sig;
  logic denorm_round;
  logic denorm_guard;
  logic denorm_sticky;

  always_comb begin : proc_post
    logic rem_nonzero;
    rem_nonzero = (rem_q != '0);
    if (is_sqrt_q) begin
      post_exp = (RndExpWidth + 1)'(exp_q + exp_t'(Bias));
      post_sig = quot_q[RootBits-1:2];
      post_round = quot_q[1];
      post_guard = quot_q[0];
      post_sticky = rem_nonzero;
    end else if (quot_q[QuotBits-1]) begin
      post_exp = (RndExpWidth + 1)'(exp_q + exp_t'(Bias));
      post_sig = quot_q[QuotBits-1:3];
      post_round = quot_q[2];
      post_guard = quot_q[1];
      post_sticky = quot_q[0] || rem_nonzero;
    end else begin
      post_exp = (RndExpWidth + 1)'(exp_q + exp_t'(Bias) - exp_t'(1));
      post_sig = quot_q[QuotBits-2:2];
      post_round = quot_q[1];
      post_guard = quot_q[0];
      post_sticky = rem_nonzero;
    end
  end

  nj_fpu_denorm #(
      .SigBits (Prec),
      .ExpWidth(RndExpWidth + 1)
  ) i_denorm (
      .exp_i   (post_exp),
      .sig_i   (post_sig),
      .round_i (post_round),
      .guard_i (post_guard),
      .sticky_i(post_sticky),
      .exp_o   (denorm_exp),
      .sig_o   (denorm_sig),
      .round_o (denorm_round),
      .guard_o (denorm_guard),
      .sticky_o(denorm_sticky)
  );

  typedef struct packed {
    logic [RndExpWidth-1:0] exp;
    logic [Prec-1:0] sig;
    logic round;
    logic guard;
    logic sticky;
  } unrounded_t;

  unrounded_t unrounded_q;
  logic [FpBits-1:0] rounded;
  logic round_of;
  logic round_uf;
  logic round_nx;

  // Overflowing exponents saturate to the rounder's overflow range.
  always_ff @(posedge clk_i) begin : proc_unrounded
    if (state_q == StPost) begin
      unrounded_q.exp <= denorm_exp[RndExpWidth] ? '1 : denorm_exp[RndExpWidth-1:0];
      unrounded_q.sig <= denorm_sig;
      unrounded_q.round <= denorm_round;
      unrounded_q.guard <= denorm_guard;
      unrounded_q.sticky <= denorm_sticky;
    end
  end

  nj_fpu_round #(
      .ExpBits (ExpBits),
      .ManBits (ManBits),
      .ExpWidth(RndExpWidth)
  ) i_round (
      .sign_i  (result_sign_q),
      .exp_i   (unrounded_q.exp),
      .sig_i   (unrounded_q.sig),
      .round_i (unrounded_q.round),
      .guard_i (unrounded_q.guard),
      .sticky_i(unrounded_q.sticky),
      .rm_i    (rm_q),
      .result_o(rounded),
      .of_o    (round_of),
      .uf_o    (round_uf),
      .nx_o    (round_nx)
  );

  always_ff @(posedge clk_i) begin : proc_result
    if (state_q == StPrenorm) begin
      result_o <= special_result;
      flags_o  <= special_flags;
    end else if (state_q == StRound) begin
      result_o <= rounded;
      flags_o  <= {2'b00, round_of, round_uf, round_nx};
    end
  end

endmodule
