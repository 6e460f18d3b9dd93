// nj_fpu_fma: fused multiply-add unit, one lane per format.
//
// Routes an FMA-class operation (Fmadd to Mul) to the FP64 lane (FpFmtD), FP32 lane 0
// (FpFmtS and SIMD lane 0) or FP32 lane 1 (SIMD lane 1); with Cfg.Flen == 32 only FP32
// lane 0 is built. Latency: the result of an operation accepted in cycle t is presented
// combinationally (stage 4) in cycle t + 3 with valid_s3_o, and the caller registers it,
// giving FmaLatency. One operation per cycle, no stall: the caller reserves the output.
module nj_fpu_fma #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // operation, accepted this cycle
    input  logic                                          in_valid_i,
    input  nj_fp_pkg::nj_fpu_req_t                        in_req_i,
    // result, stage 4
    output logic                                          valid_s3_o,
    output logic                   [nj_fp_pkg::FpWidthMax-1:0] result_o,
    output nj_fp_pkg::nj_fp_flags_t                       flags_o
);

  import nj_fp_pkg::*;

  localparam bit HasD = (Cfg.Flen == 64);

  if ((Cfg.Flen != 32) && (Cfg.Flen != 64)) begin : gen_flen_check
    $error("nj_fpu_fma: Cfg.Flen must be 32 or 64");
  end

  logic valid_s1_q;
  logic valid_s2_q;
  logic valid_s3_q;
  nj_fp_fmt_e fmt_s1_q;
  nj_fp_fmt_e fmt_s2_q;
  nj_fp_fmt_e fmt_s3_q;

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

  always_ff @(posedge clk_i) begin : proc_fmt
    if (in_valid_i) fmt_s1_q <= in_req_i.fmt;
    if (valid_s1_q) fmt_s2_q <= fmt_s1_q;
    if (valid_s2_q) fmt_s3_q <= fmt_s2_q;
  end

  // FP32 lane 0: scalar FP32 and SIMD lane 0.
  logic lane0_valid;
  logic [31:0] lane0_result;
  nj_fp_flags_t lane0_flags;

  assign lane0_valid = in_valid_i && ((in_req_i.fmt == FpFmtS) || (in_req_i.fmt == FpFmtVs));

  nj_fpu_fma_lane #(
      .ExpBits(8),
      .ManBits(23)
  ) i_lane_s0 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(lane0_valid),
      .in_op_i   (in_req_i.op),
      .in_rm_i   (in_req_i.rm),
      .in_op0_i  (in_req_i.operands[0][31:0]),
      .in_op1_i  (in_req_i.operands[1][31:0]),
      .in_op2_i  (in_req_i.operands[2][31:0]),
      .result_o  (lane0_result),
      .flags_o   (lane0_flags)
  );

  logic [31:0] lane1_result;
  nj_fp_flags_t lane1_flags;
  logic [63:0] lane_d_result;
  nj_fp_flags_t lane_d_flags;

  if (HasD) begin : gen_fp64
    logic lane1_valid;
    logic lane_d_valid;

    assign lane1_valid = in_valid_i && (in_req_i.fmt == FpFmtVs);
    assign lane_d_valid = in_valid_i && (in_req_i.fmt == FpFmtD);

    nj_fpu_fma_lane #(
        .ExpBits(8),
        .ManBits(23)
    ) i_lane_s1 (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .in_valid_i(lane1_valid),
        .in_op_i   (in_req_i.op),
        .in_rm_i   (in_req_i.rm),
        .in_op0_i  (in_req_i.operands[0][63:32]),
        .in_op1_i  (in_req_i.operands[1][63:32]),
        .in_op2_i  (in_req_i.operands[2][63:32]),
        .result_o  (lane1_result),
        .flags_o   (lane1_flags)
    );

    nj_fpu_fma_lane #(
        .ExpBits(11),
        .ManBits(52)
    ) i_lane_d (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .in_valid_i(lane_d_valid),
        .in_op_i   (in_req_i.op),
        .in_rm_i   (in_req_i.rm),
        .in_op0_i  (in_req_i.operands[0]),
        .in_op1_i  (in_req_i.operands[1]),
        .in_op2_i  (in_req_i.operands[2]),
        .result_o  (lane_d_result),
        .flags_o   (lane_d_flags)
    );
  end else begin : gen_fp32_only
    assign lane1_result  = '0;
    assign lane1_flags   = '0;
    assign lane_d_result = '0;
    assign lane_d_flags  = '0;
  end

  always_comb begin : proc_result
    unique case (fmt_s3_q)
      FpFmtD: begin
        result_o = lane_d_result;
        flags_o  = lane_d_flags;
      end
      FpFmtVs: begin
        result_o = {lane1_result, lane0_result};
        flags_o  = lane1_flags | lane0_flags;
      end
      default: begin
        result_o = {32'h0, lane0_result};
        flags_o  = lane0_flags;
      end
    endcase
  end

  assign valid_s3_o = valid_s3_q;

  // Fields of the request that only other units use.
  logic unused_req_fields;
  assign unused_req_fields = ^{in_req_i.dst_fmt, in_req_i.int_unsigned, in_req_i.tag};

endmodule
