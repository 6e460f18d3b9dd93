// nj_fpu_conv: conversions F2F (FP32 <-> FP64), F2I and I2F (signed or unsigned 32 bit).
//
// Four stages: 1 unpack the FP source or take the integer magnitude; 2 leading-zero count
// and normalization of the 64-bit source significand; 3 target exponent and FP32
// denormalization, or the right shift to the integer position; 4 (combinational on the
// stage 3 registers, presented with valid_s3_o and registered by the caller) rounding,
// packing, saturation and flags. Latency FmaLatency, one operation per cycle, no stall.
// With Cfg.Flen == 32 only FP32 sources and targets are built. F2I results are
// sign-extended from bit 31 into [63:32]; FP32 results have zero upper bits.
module nj_fpu_conv #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // operation, accepted this cycle
    input  logic                                               in_valid_i,
    input  nj_fp_pkg::nj_fpu_req_t                             in_req_i,
    // result, stage 4
    output logic                                               valid_s3_o,
    output logic                        [nj_fp_pkg::FpWidthMax-1:0] result_o,
    output nj_fp_pkg::nj_fp_flags_t                            flags_o
);

  import nj_fp_pkg::*;

  localparam bit HasD = (Cfg.Flen == 64);

  if ((Cfg.Flen != 32) && (Cfg.Flen != 64)) begin : gen_flen_check
    $error("nj_fpu_conv: Cfg.Flen must be 32 or 64");
  end
  localparam int unsigned ExpWidth = 13;  // signed unbiased exponents
  localparam int unsigned SigBits = 64;
  localparam int unsigned LzcBits = 6;

  typedef logic signed [ExpWidth-1:0] exp_t;

  typedef enum logic [1:0] {
    ConvF2F,
    ConvF2I,
    ConvI2F
  } conv_kind_e;

  typedef struct packed {
    conv_kind_e kind;
    logic to_d;  // FP target is FP64
    logic int_unsigned;
    nj_fp_rm_e rm;
    logic sign;
    logic is_zero;
    logic is_inf;
    logic is_nan;
    logic is_snan;
  } ctrl_t;

  // ---------------------------------------------------------------------------------
  // Stage 1: unpack
  // ---------------------------------------------------------------------------------

  ctrl_t ctrl_s0;
  logic [SigBits-1:0] raw_sig_s0;
  exp_t raw_exp_s0;

  always_comb begin : proc_unpack
    logic src_d;
    logic [10:0] exp_field;
    logic [51:0] man_field;
    logic exp_zero;
    logic exp_ones;
    logic man_zero;
    logic [31:0] int_value;
    ctrl_s0 = '0;
    int_value = in_req_i.operands[0][31:0];
    ctrl_s0.rm = in_req_i.rm;
    ctrl_s0.int_unsigned = in_req_i.int_unsigned;
    unique case (in_req_i.op)
      FpOpF2I: ctrl_s0.kind = ConvF2I;
      FpOpI2F: ctrl_s0.kind = ConvI2F;
      default: ctrl_s0.kind = ConvF2F;
    endcase
    ctrl_s0.to_d = HasD && ((in_req_i.op == FpOpF2F) ? (in_req_i.dst_fmt == FpFmtD) :
                            (in_req_i.fmt == FpFmtD));
    src_d = HasD && (in_req_i.fmt == FpFmtD);
    if (src_d) begin
      exp_field = in_req_i.operands[0][62:52];
      man_field = in_req_i.operands[0][51:0];
      ctrl_s0.sign = in_req_i.operands[0][63];
    end else begin
      exp_field = {3'b000, in_req_i.operands[0][30:23]};
      man_field = {in_req_i.operands[0][22:0], 29'h0};
      ctrl_s0.sign = in_req_i.operands[0][31];
    end
    exp_zero = (exp_field == '0);
    exp_ones = src_d ? (exp_field == 11'h7ff) : (exp_field[7:0] == 8'hff);
    man_zero = (man_field == '0);
    ctrl_s0.is_zero = exp_zero && man_zero;
    ctrl_s0.is_inf = exp_ones && man_zero;
    ctrl_s0.is_nan = exp_ones && !man_zero;
    ctrl_s0.is_snan = exp_ones && !man_zero && !man_field[51];
    raw_sig_s0 = {!exp_zero, man_field, 11'h0};
    raw_exp_s0 = exp_t'({2'b00, exp_zero ? 11'd1 : exp_field}) -
        (src_d ? exp_t'(1023) : exp_t'(127));
    if (in_req_i.op == FpOpI2F) begin
      // Integer source: magnitude and sign, value = raw_sig * 2^(raw_exp - 63).
      ctrl_s0.sign = !in_req_i.int_unsigned && int_value[31];
      ctrl_s0.is_zero = (int_value == '0);
      ctrl_s0.is_inf = 1'b0;
      ctrl_s0.is_nan = 1'b0;
      ctrl_s0.is_snan = 1'b0;
      raw_sig_s0 = {(ctrl_s0.sign ? (~int_value + 32'd1) : int_value), 32'h0};
      raw_exp_s0 = exp_t'(31);
    end
  end

  logic valid_s1_q;
  ctrl_t ctrl_s1_q;
  logic [SigBits-1:0] raw_sig_s1_q;
  exp_t raw_exp_s1_q;

  always_ff @(posedge clk_i) begin : proc_data_s1
    if (in_valid_i) begin
      ctrl_s1_q <= ctrl_s0;
      raw_sig_s1_q <= raw_sig_s0;
      raw_exp_s1_q <= raw_exp_s0;
    end
  end

  // ---------------------------------------------------------------------------------
  // Stage 2: normalize
  // ---------------------------------------------------------------------------------

  logic [LzcBits-1:0] lz_count_s1;
  logic sig_zero_s1;
  logic [SigBits-1:0] norm_sig_s1;
  exp_t norm_exp_s1;

  nj_lzc #(
      .Width(SigBits)
  ) i_lzc (
      .in_i   (raw_sig_s1_q),
      .cnt_o  (lz_count_s1),
      .empty_o(sig_zero_s1)
  );

  assign norm_sig_s1 = sig_zero_s1 ? '0 : (raw_sig_s1_q << lz_count_s1);
  // A zero source gets an exponent far below every target's range.
  assign norm_exp_s1 = sig_zero_s1 ? exp_t'(-256) : (raw_exp_s1_q - exp_t'({1'b0, lz_count_s1}));

  logic valid_s2_q;
  ctrl_t ctrl_s2_q;
  logic [SigBits-1:0] norm_sig_s2_q;
  exp_t norm_exp_s2_q;

  always_ff @(posedge clk_i) begin : proc_data_s2
    if (valid_s1_q) begin
      ctrl_s2_q <= ctrl_s1_q;
      norm_sig_s2_q <= norm_sig_s1;
      norm_exp_s2_q <= norm_exp_s1;
    end
  end

  // ---------------------------------------------------------------------------------
  // Stage 3: target exponent and denormalization, or integer alignment
  // ---------------------------------------------------------------------------------

  typedef struct packed {
    logic [9:0] exp;
    logic [23:0] sig;
    logic round;
    logic guard;
    logic sticky;
  } rnd_s_t;

  typedef struct packed {
    logic [12:0] exp;
    logic [52:0] sig;
    logic round;
    logic guard;
    logic sticky;
  } rnd_d_t;

  typedef struct packed {
    logic too_large;  // magnitude at least 2^32
    logic [31:0] value;
    logic round;
    logic sticky;
  } rnd_i_t;

  rnd_s_t rnd_s_s2;
  rnd_d_t rnd_d_s2;
  rnd_i_t rnd_i_s2;
  logic unused_aligned_top;

  // FP32 target: biased exponent, clamped above (overflow) and denormalized below.
  logic signed [9:0] exp_s_biased_s2;
  always_comb begin : proc_exp_s
    exp_t biased;
    biased = norm_exp_s2_q + exp_t'(127);
    if (biased > exp_t'(300)) begin
      exp_s_biased_s2 = 10'sd300;
    end else if (biased < exp_t'(-100)) begin
      exp_s_biased_s2 = -10'sd100;
    end else begin
      exp_s_biased_s2 = 10'(biased);
    end
  end

  nj_fpu_denorm #(
      .SigBits (24),
      .ExpWidth(10)
  ) i_denorm_s (
      .exp_i   (exp_s_biased_s2),
      .sig_i   (norm_sig_s2_q[63:40]),
      .round_i (norm_sig_s2_q[39]),
      .guard_i (norm_sig_s2_q[38]),
      .sticky_i(|norm_sig_s2_q[37:0]),
      .exp_o   (rnd_s_s2.exp),
      .sig_o   (rnd_s_s2.sig),
      .round_o (rnd_s_s2.round),
      .guard_o (rnd_s_s2.guard),
      .sticky_o(rnd_s_s2.sticky)
  );

  // FP64 target: every FP32 or integer source is a normal FP64 number.
  always_comb begin : proc_rnd_d
    rnd_d_s2.exp = 13'(norm_exp_s2_q + exp_t'(1023));
    rnd_d_s2.sig = norm_sig_s2_q[63:11];
    rnd_d_s2.round = norm_sig_s2_q[10];
    rnd_d_s2.guard = norm_sig_s2_q[9];
    rnd_d_s2.sticky = |norm_sig_s2_q[8:0];
  end

  // Integer: value * 2^64 = norm_sig << (E + 1); the integer part lands in [127:64].
  always_comb begin : proc_rnd_i
    logic [127:0] aligned;
    logic [6:0] shift;
    if (norm_exp_s2_q < exp_t'(-64)) begin
      shift = 7'd127;
    end else begin
      shift = 7'(exp_t'(63) - norm_exp_s2_q);
    end
    aligned = {norm_sig_s2_q, 64'h0} >> shift;
    // Bits above 2^31 only occur with too_large set.
    rnd_i_s2.too_large = (norm_exp_s2_q >= exp_t'(32));
    unused_aligned_top = ^aligned[127:96];
    rnd_i_s2.value = aligned[95:64];
    rnd_i_s2.round = aligned[63];
    rnd_i_s2.sticky = |aligned[62:0];
  end

  logic valid_s3_q;
  ctrl_t ctrl_s3_q;
  rnd_s_t rnd_s_s3_q;
  rnd_d_t rnd_d_s3_q;
  rnd_i_t rnd_i_s3_q;

  always_ff @(posedge clk_i) begin : proc_data_s3
    if (valid_s2_q) begin
      ctrl_s3_q  <= ctrl_s2_q;
      rnd_s_s3_q <= rnd_s_s2;
      rnd_d_s3_q <= rnd_d_s2;
      rnd_i_s3_q <= rnd_i_s2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_valid
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
    end else begin
      valid_s1_q <= in_valid_i;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= valid_s2_q;
    end
  end

  // ---------------------------------------------------------------------------------
  // Stage 4: round, pack, saturate
  // ---------------------------------------------------------------------------------

  logic [31:0] round_s_result;
  logic round_s_of;
  logic round_s_uf;
  logic round_s_nx;
  logic [63:0] round_d_result;
  logic round_d_of;
  logic round_d_uf;
  logic round_d_nx;

  nj_fpu_round #(
      .ExpBits (8),
      .ManBits (23),
      .ExpWidth(10)
  ) i_round_s (
      .sign_i  (ctrl_s3_q.sign),
      .exp_i   (rnd_s_s3_q.exp),
      .sig_i   (rnd_s_s3_q.sig),
      .round_i (rnd_s_s3_q.round),
      .guard_i (rnd_s_s3_q.guard),
      .sticky_i(rnd_s_s3_q.sticky),
      .rm_i    (ctrl_s3_q.rm),
      .result_o(round_s_result),
      .of_o    (round_s_of),
      .uf_o    (round_s_uf),
      .nx_o    (round_s_nx)
  );

  if (HasD) begin : gen_round_d
    nj_fpu_round #(
        .ExpBits (11),
        .ManBits (52),
        .ExpWidth(13)
    ) i_round_d (
        .sign_i  (ctrl_s3_q.sign),
        .exp_i   (rnd_d_s3_q.exp),
        .sig_i   (rnd_d_s3_q.sig),
        .round_i (rnd_d_s3_q.round),
        .guard_i (rnd_d_s3_q.guard),
        .sticky_i(rnd_d_s3_q.sticky),
        .rm_i    (ctrl_s3_q.rm),
        .result_o(round_d_result),
        .of_o    (round_d_of),
        .uf_o    (round_d_uf),
        .nx_o    (round_d_nx)
    );
  end else begin : gen_no_round_d
    assign round_d_result = '0;
    assign round_d_of = 1'b0;
    assign round_d_uf = 1'b0;
    assign round_d_nx = 1'b0;
  end

  // FP result.
  logic [FpWidthMax-1:0] fp_result;
  nj_fp_flags_t fp_flags;

  always_comb begin : proc_fp_result
    fp_flags = '0;
    if (ctrl_s3_q.is_nan) begin
      fp_result = ctrl_s3_q.to_d ? CanonNanD : {32'h0, CanonNanS};
      fp_flags[FlagNv] = ctrl_s3_q.is_snan;
    end else if (ctrl_s3_q.is_inf) begin
      fp_result = ctrl_s3_q.to_d ? {ctrl_s3_q.sign, 11'h7ff, 52'h0} :
          {32'h0, ctrl_s3_q.sign, 8'hff, 23'h0};
    end else if (ctrl_s3_q.is_zero) begin
      fp_result = ctrl_s3_q.to_d ? {ctrl_s3_q.sign, 63'h0} : {32'h0, ctrl_s3_q.sign, 31'h0};
    end else if (ctrl_s3_q.to_d) begin
      fp_result = round_d_result;
      fp_flags[FlagOf] = round_d_of;
      fp_flags[FlagUf] = round_d_uf;
      fp_flags[FlagNx] = round_d_nx;
    end else begin
      fp_result = {32'h0, round_s_result};
      fp_flags[FlagOf] = round_s_of;
      fp_flags[FlagUf] = round_s_uf;
      fp_flags[FlagNx] = round_s_nx;
    end
  end

  // Integer result: one adder rounds and negates, -(v + u) = ~v + (1 - u).
  logic [31:0] int_result;
  nj_fp_flags_t int_flags;

  always_comb begin : proc_int_result
    logic round_up;
    logic [31:0] limit;
    logic limit_exceeded;
    logic [31:0] saturated;
    logic invalid;
    unique case (ctrl_s3_q.rm)
      FpRmRne: round_up = rnd_i_s3_q.round && (rnd_i_s3_q.sticky || rnd_i_s3_q.value[0]);
      FpRmRdn: round_up = ctrl_s3_q.sign && (rnd_i_s3_q.round || rnd_i_s3_q.sticky);
      FpRmRup: round_up = !ctrl_s3_q.sign && (rnd_i_s3_q.round || rnd_i_s3_q.sticky);
      FpRmRmm: round_up = rnd_i_s3_q.round;
      default: round_up = 1'b0;
    endcase
    // Largest magnitude that still converts: the rounded magnitude may not exceed it.
    if (ctrl_s3_q.int_unsigned) begin
      limit = ctrl_s3_q.sign ? 32'h0 : 32'hffff_ffff;
    end else begin
      limit = ctrl_s3_q.sign ? 32'h8000_0000 : 32'h7fff_ffff;
    end
    limit_exceeded = rnd_i_s3_q.too_large || (rnd_i_s3_q.value > limit) ||
        ((rnd_i_s3_q.value == limit) && round_up);
    invalid = ctrl_s3_q.is_nan || ctrl_s3_q.is_inf || limit_exceeded;
    if (ctrl_s3_q.is_nan || !ctrl_s3_q.sign) begin
      saturated = ctrl_s3_q.int_unsigned ? 32'hffff_ffff : 32'h7fff_ffff;
    end else begin
      saturated = ctrl_s3_q.int_unsigned ? 32'h0 : 32'h8000_0000;
    end
    int_flags = '0;
    if (invalid) begin
      int_result = saturated;
      int_flags[FlagNv] = 1'b1;
    end else begin
      int_result = (ctrl_s3_q.sign ? ~rnd_i_s3_q.value : rnd_i_s3_q.value) +
          32'(ctrl_s3_q.sign ? !round_up : round_up);
      int_flags[FlagNx] = rnd_i_s3_q.round || rnd_i_s3_q.sticky;
    end
  end

  always_comb begin : proc_result
    if (ctrl_s3_q.kind == ConvF2I) begin
      result_o = {{32{int_result[31]}}, int_result};
      flags_o  = int_flags;
    end else begin
      result_o = fp_result;
      flags_o  = fp_flags;
    end
  end

  assign valid_s3_o = valid_s3_q;

  // The tag travels in the top-level pipeline; without FP64 the FP64 rounder is not built.
  logic unused_fields;
  assign unused_fields = ^{in_req_i.tag, rnd_d_s3_q};

endmodule
