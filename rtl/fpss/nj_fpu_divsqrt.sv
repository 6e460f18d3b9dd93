// nj_fpu_divsqrt: division and square root unit, one operation at a time.
//
// An accepted operation (in_valid_i) enters a one-entry input register; the engine lanes
// (FP64, FP32 lane 0, FP32 lane 1 for SIMD; FP32 lane 0 only with Cfg.Flen == 32) take it
// from there when idle and run in parallel. The result waits in the lanes with out_valid_o
// until out_ready_i. hold_full_next_o tells the issue logic (which registers it) that the
// input register will be occupied and not taken next cycle, so that no further division
// may be accepted then; busy_next_o likewise gives next cycle's busy state.
// Variable latency; the lanes do not block the pipelined units.
module nj_fpu_divsqrt #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // operation, accepted this cycle
    input  logic                                               in_valid_i,
    input  nj_fp_pkg::nj_fpu_req_t                             in_req_i,
    output logic                                               hold_full_next_o,
    // result
    output logic                                               out_valid_o,
    input  logic                                               out_ready_i,
    output nj_fp_pkg::nj_fpu_rsp_t                             out_rsp_o,
    // an operation will be held or executing next cycle
    output logic                                               busy_next_o
);

  import nj_fp_pkg::*;

  localparam bit HasD = (Cfg.Flen == 64);

  if ((Cfg.Flen != 32) && (Cfg.Flen != 64)) begin : gen_flen_check
    $error("nj_fpu_divsqrt: Cfg.Flen must be 32 or 64");
  end

  typedef struct packed {
    logic is_sqrt;
    nj_fp_fmt_e fmt;
    nj_fp_rm_e rm;
    logic [FpWidthMax-1:0] op_a;
    logic [FpWidthMax-1:0] op_b;
    logic [FpuTagWidth-1:0] tag;
  } op_t;

  logic hold_valid_q;
  logic hold_valid_d;
  op_t hold_q;
  logic exec_valid_q;
  nj_fp_fmt_e exec_fmt_q;
  logic [FpuTagWidth-1:0] exec_tag_q;
  logic lanes_idle;
  logic take;

  // The engine takes the held operation when all lanes are idle and nothing executes.
  assign take = hold_valid_q && !exec_valid_q;

  logic exec_valid_d;

  always_comb begin : proc_hold_next
    hold_valid_d = hold_valid_q;
    if (take) hold_valid_d = 1'b0;
    if (in_valid_i) hold_valid_d = 1'b1;
  end

  always_comb begin : proc_exec_next
    exec_valid_d = exec_valid_q;
    if (out_valid_o && out_ready_i) exec_valid_d = 1'b0;
    if (take) exec_valid_d = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      exec_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= hold_valid_d;
      exec_valid_q <= exec_valid_d;
    end
  end

  // Next cycle the input register stays full unless the engine is free to take it then.
  assign hold_full_next_o = hold_valid_d && exec_valid_d;
  assign busy_next_o = hold_valid_d || exec_valid_d;

  always_ff @(posedge clk_i) begin : proc_hold
    if (in_valid_i) begin
      hold_q <= '{
          is_sqrt: (in_req_i.op == FpOpSqrt),
          fmt: in_req_i.fmt,
          rm: in_req_i.rm,
          op_a: in_req_i.operands[0],
          op_b: in_req_i.operands[1],
          tag: in_req_i.tag
      };
    end
    if (take) begin
      exec_fmt_q <= hold_q.fmt;
      exec_tag_q <= hold_q.tag;
    end
  end

  // Lanes.
  logic lane0_start;
  logic lane0_idle;
  logic lane0_done;
  logic [31:0] lane0_result;
  nj_fp_flags_t lane0_flags;
  logic lanes_done;
  logic [31:0] lane1_result;
  nj_fp_flags_t lane1_flags;
  logic [63:0] lane_d_result;
  nj_fp_flags_t lane_d_flags;

  assign lane0_start = take && (hold_q.fmt != FpFmtD);

  nj_fpu_divsqrt_lane #(
      .ExpBits(8),
      .ManBits(23)
  ) i_lane_s0 (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (lane0_start),
      .is_sqrt_i(hold_q.is_sqrt),
      .rm_i     (hold_q.rm),
      .op_a_i   (hold_q.op_a[31:0]),
      .op_b_i   (hold_q.op_b[31:0]),
      .idle_o   (lane0_idle),
      .done_o   (lane0_done),
      .ack_i    (out_valid_o && out_ready_i),
      .result_o (lane0_result),
      .flags_o  (lane0_flags)
  );

  if (HasD) begin : gen_fp64
    logic lane1_start;
    logic lane1_idle;
    logic lane1_done;
    logic lane_d_start;
    logic lane_d_idle;
    logic lane_d_done;

    assign lane1_start  = take && (hold_q.fmt == FpFmtVs);
    assign lane_d_start = take && (hold_q.fmt == FpFmtD);

    nj_fpu_divsqrt_lane #(
        .ExpBits(8),
        .ManBits(23)
    ) i_lane_s1 (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .start_i  (lane1_start),
        .is_sqrt_i(hold_q.is_sqrt),
        .rm_i     (hold_q.rm),
        .op_a_i   (hold_q.op_a[63:32]),
        .op_b_i   (hold_q.op_b[63:32]),
        .idle_o   (lane1_idle),
        .done_o   (lane1_done),
        .ack_i    (out_valid_o && out_ready_i),
        .result_o (lane1_result),
        .flags_o  (lane1_flags)
    );

    nj_fpu_divsqrt_lane #(
        .ExpBits(11),
        .ManBits(52)
    ) i_lane_d (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .start_i  (lane_d_start),
        .is_sqrt_i(hold_q.is_sqrt),
        .rm_i     (hold_q.rm),
        .op_a_i   (hold_q.op_a),
        .op_b_i   (hold_q.op_b),
        .idle_o   (lane_d_idle),
        .done_o   (lane_d_done),
        .ack_i    (out_valid_o && out_ready_i),
        .result_o (lane_d_result),
        .flags_o  (lane_d_flags)
    );

    assign lanes_idle = lane0_idle && lane1_idle && lane_d_idle;
    always_comb begin : proc_done
      unique case (exec_fmt_q)
        FpFmtD:  lanes_done = lane_d_done;
        FpFmtVs: lanes_done = lane0_done && lane1_done;
        default: lanes_done = lane0_done;
      endcase
    end
  end else begin : gen_fp32_only
    assign lanes_idle    = lane0_idle;
    assign lanes_done    = lane0_done;
    assign lane1_result  = '0;
    assign lane1_flags   = '0;
    assign lane_d_result = '0;
    assign lane_d_flags  = '0;
  end

  // Observed by the bound checker: the lanes are idle whenever nothing executes.
  logic unused_lanes_idle;
  assign unused_lanes_idle = lanes_idle;

  // Fields of the request that only other units use.
  logic unused_req_fields;
  assign unused_req_fields = ^{in_req_i.dst_fmt, in_req_i.int_unsigned, in_req_i.operands[2]};

  assign out_valid_o = exec_valid_q && lanes_done;

  always_comb begin : proc_result
    out_rsp_o.tag = exec_tag_q;
    unique case (exec_fmt_q)
      FpFmtD: begin
        out_rsp_o.result = lane_d_result;
        out_rsp_o.flags  = lane_d_flags;
      end
      FpFmtVs: begin
        out_rsp_o.result = {lane1_result, lane0_result};
        out_rsp_o.flags  = lane1_flags | lane0_flags;
      end
      default: begin
        out_rsp_o.result = {32'h0, lane0_result};
        out_rsp_o.flags  = lane0_flags;
      end
    endcase
  end

endmodule
