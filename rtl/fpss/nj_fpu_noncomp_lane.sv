// nj_fpu_noncomp_lane: non-computational operations of one format, combinational.
//
// Sign injection (Sgnj, Sgnjn, Sgnjx) on the bit patterns; Min and Max by the F extension
// 2.2 rules (one NaN operand: the other operand; two NaNs: the canonical NaN; -0 below +0;
// NV on a signalling NaN); Feq (quiet), Flt and Fle (signalling) giving 0 or 1; Class giving
// the RISC-V 10-bit class mask of op_a. fp_result_o carries the FP result of sign injection
// and min/max, int_result_o the integer result of compares and classify. Latency 0.
module nj_fpu_noncomp_lane #(
    parameter int unsigned ExpBits = 8,
    parameter int unsigned ManBits = 23,
    localparam int unsigned FpBits = ExpBits + ManBits + 1
) (
    input  nj_fp_pkg::nj_fpu_op_e                op_i,
    input  logic                  [FpBits-1:0]   op_a_i,
    input  logic                  [FpBits-1:0]   op_b_i,
    output logic                  [FpBits-1:0]   fp_result_o,
    output logic                  [       9:0]   int_result_o,
    output nj_fp_pkg::nj_fp_flags_t              flags_o
);

  import nj_fp_pkg::*;

  localparam logic [FpBits-1:0] CanonNan = {1'b0, {ExpBits{1'b1}}, 1'b1, {(ManBits - 1) {1'b0}}};

  typedef struct packed {
    logic sign;
    logic is_zero;
    logic is_subnormal;
    logic is_inf;
    logic is_nan;
    logic is_snan;
  } class_t;

  function automatic class_t classify(logic [FpBits-1:0] value);
    class_t c;
    logic exp_zero;
    logic exp_ones;
    logic man_zero;
    exp_zero = (value[FpBits-2:ManBits] == '0);
    exp_ones = (value[FpBits-2:ManBits] == '1);
    man_zero = (value[ManBits-1:0] == '0);
    c.sign = value[FpBits-1];
    c.is_zero = exp_zero && man_zero;
    c.is_subnormal = exp_zero && !man_zero;
    c.is_inf = exp_ones && man_zero;
    c.is_nan = exp_ones && !man_zero;
    c.is_snan = exp_ones && !man_zero && !value[ManBits-1];
    return c;
  endfunction

  class_t cls_a;
  class_t cls_b;
  logic magnitude_less;
  logic magnitude_equal;
  logic both_zero;
  logic less;
  logic equal;
  logic any_nan;
  logic any_snan;

  assign cls_a = classify(op_a_i);
  assign cls_b = classify(op_b_i);
  assign magnitude_less = (op_a_i[FpBits-2:0] < op_b_i[FpBits-2:0]);
  assign magnitude_equal = (op_a_i[FpBits-2:0] == op_b_i[FpBits-2:0]);
  assign both_zero = cls_a.is_zero && cls_b.is_zero;
  assign any_nan = cls_a.is_nan || cls_b.is_nan;
  assign any_snan = cls_a.is_snan || cls_b.is_snan;

  // Only op_a is classified; op_b's class bits beyond NaN and zero are not needed.
  logic unused_class_b;
  assign unused_class_b = ^{cls_b.is_subnormal, cls_b.is_inf};

  // Ordered comparison of non-NaN values; +0 and -0 are equal.
  always_comb begin : proc_compare
    equal = both_zero || (op_a_i == op_b_i);
    if (cls_a.sign != cls_b.sign) begin
      less = cls_a.sign && !both_zero;
    end else if (cls_a.sign) begin
      less = !magnitude_less && !magnitude_equal;
    end else begin
      less = magnitude_less;
    end
  end

  // Min and max with -0 below +0: a total order on signs and magnitudes.
  logic a_below_b;
  always_comb begin : proc_order
    if (cls_a.sign != cls_b.sign) begin
      a_below_b = cls_a.sign;
    end else if (cls_a.sign) begin
      a_below_b = !magnitude_less && !magnitude_equal;
    end else begin
      a_below_b = magnitude_less;
    end
  end

  always_comb begin : proc_result
    fp_result_o  = op_a_i;
    int_result_o = '0;
    flags_o      = '0;
    unique case (op_i)
      FpOpSgnj: fp_result_o = {op_b_i[FpBits-1], op_a_i[FpBits-2:0]};
      FpOpSgnjn: fp_result_o = {!op_b_i[FpBits-1], op_a_i[FpBits-2:0]};
      FpOpSgnjx: fp_result_o = {op_a_i[FpBits-1] ^ op_b_i[FpBits-1], op_a_i[FpBits-2:0]};
      FpOpMin, FpOpMax: begin
        flags_o[FlagNv] = any_snan;
        if (cls_a.is_nan && cls_b.is_nan) begin
          fp_result_o = CanonNan;
        end else if (cls_a.is_nan) begin
          fp_result_o = op_b_i;
        end else if (cls_b.is_nan) begin
          fp_result_o = op_a_i;
        end else if (a_below_b == (op_i == FpOpMin)) begin
          fp_result_o = op_a_i;
        end else begin
          fp_result_o = op_b_i;
        end
      end
      FpOpFeq: begin
        flags_o[FlagNv] = any_snan;
        int_result_o[0] = !any_nan && equal;
      end
      FpOpFlt: begin
        flags_o[FlagNv] = any_nan;
        int_result_o[0] = !any_nan && less && !equal;
      end
      FpOpFle: begin
        flags_o[FlagNv] = any_nan;
        int_result_o[0] = !any_nan && (less || equal);
      end
      FpOpClass: begin
        int_result_o[0] = cls_a.sign && cls_a.is_inf;
        int_result_o[1] = cls_a.sign && !cls_a.is_inf && !cls_a.is_nan && !cls_a.is_zero &&
            !cls_a.is_subnormal;
        int_result_o[2] = cls_a.sign && cls_a.is_subnormal;
        int_result_o[3] = cls_a.sign && cls_a.is_zero;
        int_result_o[4] = !cls_a.sign && cls_a.is_zero;
        int_result_o[5] = !cls_a.sign && cls_a.is_subnormal;
        int_result_o[6] = !cls_a.sign && !cls_a.is_inf && !cls_a.is_nan && !cls_a.is_zero &&
            !cls_a.is_subnormal;
        int_result_o[7] = !cls_a.sign && cls_a.is_inf;
        int_result_o[8] = cls_a.is_snan;
        int_result_o[9] = cls_a.is_nan && !cls_a.is_snan;
      end
      default: ;
    endcase
  end

endmodule
