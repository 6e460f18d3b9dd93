// nj_fpu_noncomp: sign injection, min/max, compares and classify.
//
// The lanes (FP64, FP32 lane 0, FP32 lane 1 for SIMD; FP32 lane 0 only with
// Cfg.Flen == 32) compute in stage 1, combinationally on the request; the result then
// moves through the stage 2 and 3 registers so that it completes in the same slot as an
// FMA operation accepted in the same cycle: it is presented in cycle t + 3 with
// valid_s3_o and registered by the caller (latency FmaLatency). Compares and classify
// return their integer result in [31:0] (zero above). One operation per cycle, no stall.
module nj_fpu_noncomp #(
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
    $error("nj_fpu_noncomp: Cfg.Flen must be 32 or 64");
  end

  typedef struct packed {
    logic [FpWidthMax-1:0] result;
    nj_fp_flags_t flags;
  } stage_t;

  logic is_int_result;
  logic [31:0] lane0_fp;
  logic [9:0] lane0_int;
  nj_fp_flags_t lane0_flags;
  logic [31:0] lane1_fp;
  logic [9:0] lane1_int;
  nj_fp_flags_t lane1_flags;
  logic [63:0] lane_d_fp;
  logic [9:0] lane_d_int;
  nj_fp_flags_t lane_d_flags;
  stage_t result_s0;

  assign is_int_result = (in_req_i.op == FpOpFeq) || (in_req_i.op == FpOpFlt) ||
      (in_req_i.op == FpOpFle) || (in_req_i.op == FpOpClass);

  nj_fpu_noncomp_lane #(
      .ExpBits(8),
      .ManBits(23)
  ) i_lane_s0 (
      .op_i        (in_req_i.op),
      .op_a_i      (in_req_i.operands[0][31:0]),
      .op_b_i      (in_req_i.operands[1][31:0]),
      .fp_result_o (lane0_fp),
      .int_result_o(lane0_int),
      .flags_o     (lane0_flags)
  );

  if (HasD) begin : gen_fp64
    nj_fpu_noncomp_lane #(
        .ExpBits(8),
        .ManBits(23)
    ) i_lane_s1 (
        .op_i        (in_req_i.op),
        .op_a_i      (in_req_i.operands[0][63:32]),
        .op_b_i      (in_req_i.operands[1][63:32]),
        .fp_result_o (lane1_fp),
        .int_result_o(lane1_int),
        .flags_o     (lane1_flags)
    );

    nj_fpu_noncomp_lane #(
        .ExpBits(11),
        .ManBits(52)
    ) i_lane_d (
        .op_i        (in_req_i.op),
        .op_a_i      (in_req_i.operands[0]),
        .op_b_i      (in_req_i.operands[1]),
        .fp_result_o (lane_d_fp),
        .int_result_o(lane_d_int),
        .flags_o     (lane_d_flags)
    );
  end else begin : gen_fp32_only
    assign lane1_fp     = '0;
    assign lane1_int    = '0;
    assign lane1_flags  = '0;
    assign lane_d_fp    = '0;
    assign lane_d_int   = '0;
    assign lane_d_flags = '0;
  end

  always_comb begin : proc_select
    unique case (in_req_i.fmt)
      FpFmtD: begin
        result_s0.result = is_int_result ? 64'(lane_d_int) : lane_d_fp;
        result_s0.flags  = lane_d_flags;
      end
      FpFmtVs: begin
        result_s0.result = {lane1_fp, lane0_fp};
        result_s0.flags  = lane1_flags | lane0_flags;
      end
      default: begin
        result_s0.result = is_int_result ? 64'(lane0_int) : {32'h0, lane0_fp};
        result_s0.flags  = lane0_flags;
      end
    endcase
  end

  // Stages 1 to 3 only carry the result.
  logic valid_s1_q;
  logic valid_s2_q;
  logic valid_s3_q;
  stage_t result_s1_q;
  stage_t result_s2_q;
  stage_t result_s3_q;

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

  always_ff @(posedge clk_i) begin : proc_data
    if (in_valid_i) result_s1_q <= result_s0;
    if (valid_s1_q) result_s2_q <= result_s1_q;
    if (valid_s2_q) result_s3_q <= result_s2_q;
  end

  assign valid_s3_o = valid_s3_q;

  // Fields of the request that only other units use; SIMD has no integer results.
  logic unused_fields;
  assign unused_fields = ^{in_req_i.dst_fmt, in_req_i.int_unsigned, in_req_i.rm, in_req_i.tag,
                           in_req_i.operands[2], lane1_int};
  assign result_o   = result_s3_q.result;
  assign flags_o    = result_s3_q.flags;

endmodule
