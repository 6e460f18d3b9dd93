// nj_fpu: floating-point unit of one core complex.
//
// Accepts one operation per cycle (in_valid_i && in_ready_o) and routes it to the FMA,
// the non-computational unit, the conversion unit (all pipelined, latency FmaLatency,
// sharing one write slot per issue cycle) or the iterative divide/square-root unit.
// Results enter an output queue (a FIFO and a register slice: out_valid_o and out_rsp_o
// leave a register) and leave on out_valid_o/out_ready_i with the request's tag, out of
// order between the divider and the pipelined units. A credit counter reserves a queue
// entry for every pipelined operation at issue, so pipelines never stall; the divider
// writes in a free slot when a credit is left. in_ready_o and
// busy_o are register outputs; in_ready_o does not depend on the operation presented.
// With Cfg.Flen == 32 only FP32 datapaths are built.
module nj_fpu #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // requests from the FP subsystem
    input  logic                    in_valid_i,
    output logic                    in_ready_o,
    input  nj_fp_pkg::nj_fpu_req_t  in_req_i,
    // results to the FP subsystem
    output logic                    out_valid_o,
    input  logic                    out_ready_i,
    output nj_fp_pkg::nj_fpu_rsp_t  out_rsp_o,
    // an accepted operation has not left the FPU
    output logic                    busy_o
);

  import nj_fp_pkg::*;

  localparam int unsigned OutDepth = FmaLatency + 2;
  localparam int unsigned CountBits = $clog2(OutDepth + 1);

  if (!nj_cfg_pkg::cfg_check(Cfg)) begin : gen_cfg_check
    $error("nj_fpu: invalid configuration");
  end
  if (FmaLatency != 4) begin : gen_latency_check
    $error("nj_fpu: the pipelined units are built for FmaLatency == 4");
  end

  // ---------------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------------

  logic in_ready_q;
  logic accept;
  logic is_fma;
  logic is_divsqrt;
  logic is_noncomp;
  logic is_conv;
  logic accept_pipe;

  always_comb begin : proc_decode
    is_fma = 1'b0;
    is_divsqrt = 1'b0;
    is_noncomp = 1'b0;
    is_conv = 1'b0;
    unique case (in_req_i.op)
      FpOpFmadd, FpOpFmsub, FpOpFnmsub, FpOpFnmadd, FpOpAdd, FpOpSub, FpOpMul: is_fma = 1'b1;
      FpOpDiv, FpOpSqrt: is_divsqrt = 1'b1;
      FpOpF2F, FpOpF2I, FpOpI2F: is_conv = 1'b1;
      default: is_noncomp = 1'b1;
    endcase
  end

  assign in_ready_o = in_ready_q;
  assign accept = in_valid_i && in_ready_q;
  assign accept_pipe = accept && !is_divsqrt;

  // ---------------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------------

  logic fma_valid_s3;
  logic [FpWidthMax-1:0] fma_result;
  nj_fp_flags_t fma_flags;
  logic noncomp_valid_s3;
  logic [FpWidthMax-1:0] noncomp_result;
  nj_fp_flags_t noncomp_flags;
  logic conv_valid_s3;
  logic [FpWidthMax-1:0] conv_result;
  nj_fp_flags_t conv_flags;
  logic div_hold_full_next;
  logic div_busy_next;
  logic div_out_valid;
  logic div_push;
  nj_fpu_rsp_t div_rsp;

  nj_fpu_fma #(
      .Cfg(Cfg)
  ) i_fma (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(accept && is_fma),
      .in_req_i  (in_req_i),
      .valid_s3_o(fma_valid_s3),
      .result_o  (fma_result),
      .flags_o   (fma_flags)
  );

  nj_fpu_noncomp #(
      .Cfg(Cfg)
  ) i_noncomp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(accept && is_noncomp),
      .in_req_i  (in_req_i),
      .valid_s3_o(noncomp_valid_s3),
      .result_o  (noncomp_result),
      .flags_o   (noncomp_flags)
  );

  nj_fpu_conv #(
      .Cfg(Cfg)
  ) i_conv (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(accept && is_conv),
      .in_req_i  (in_req_i),
      .valid_s3_o(conv_valid_s3),
      .result_o  (conv_result),
      .flags_o   (conv_flags)
  );

  nj_fpu_divsqrt #(
      .Cfg(Cfg)
  ) i_divsqrt (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (accept && is_divsqrt),
      .in_req_i        (in_req_i),
      .hold_full_next_o(div_hold_full_next),
      .out_valid_o     (div_out_valid),
      .out_ready_i     (div_push),
      .out_rsp_o       (div_rsp),
      .busy_next_o     (div_busy_next)
  );

  // ---------------------------------------------------------------------------------
  // Tags of pipelined operations and the shared write slot
  // ---------------------------------------------------------------------------------

  logic [2:0] pipe_valid_q;  // stages 1 to 3
  logic [2:0][FpuTagWidth-1:0] pipe_tag_q;
  logic pipe_push;
  nj_fpu_rsp_t pipe_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_pipe_valid
    if (!rst_ni) pipe_valid_q <= '0;
    else pipe_valid_q <= {pipe_valid_q[1:0], accept_pipe};
  end

  always_ff @(posedge clk_i) begin : proc_pipe_tag
    if (accept_pipe) pipe_tag_q[0] <= in_req_i.tag;
    if (pipe_valid_q[0]) pipe_tag_q[1] <= pipe_tag_q[0];
    if (pipe_valid_q[1]) pipe_tag_q[2] <= pipe_tag_q[1];
  end

  // Exactly one unit presents a result when stage 3 holds a valid operation.
  assign pipe_push = pipe_valid_q[2];

  // The unit valids are one-hot (one issue per cycle, equal latency): an AND-OR select.
  always_comb begin : proc_pipe_result
    pipe_rsp.tag = pipe_tag_q[2];
    pipe_rsp.result = ({FpWidthMax{fma_valid_s3}} & fma_result) |
        ({FpWidthMax{noncomp_valid_s3}} & noncomp_result) |
        ({FpWidthMax{conv_valid_s3}} & conv_result);
    pipe_rsp.flags = ({$bits(nj_fp_flags_t) {fma_valid_s3}} & fma_flags) |
        ({$bits(nj_fp_flags_t) {noncomp_valid_s3}} & noncomp_flags) |
        ({$bits(nj_fp_flags_t) {conv_valid_s3}} & conv_flags);
  end

  // ---------------------------------------------------------------------------------
  // Output queue and credits
  // ---------------------------------------------------------------------------------

  logic [CountBits-1:0] credit_used_q;
  logic [CountBits-1:0] credit_used_d;
  logic queue_push;
  logic queue_push_ready;
  nj_fpu_rsp_t queue_push_data;
  logic queue_pop;
  logic [$clog2(OutDepth)-1:0] queue_count;
  logic slice_valid;
  logic slice_ready;
  nj_fpu_rsp_t slice_data;
  logic div_bubble;
  logic in_ready_d;

  // The divider writes when no pipelined result does and a queue entry is unreserved.
  assign div_push = div_out_valid && !pipe_push &&
      ((credit_used_q + CountBits'(accept_pipe)) < CountBits'(OutDepth));
  assign queue_push = pipe_push || div_push;
  assign queue_push_data = pipe_push ? pipe_rsp : div_rsp;
  assign queue_pop = out_valid_o && out_ready_i;

  // Output queue: a fall-through FIFO of OutDepth - 1 entries in front of a two-entry
  // register slice, so out_valid_o and out_rsp_o leave a register with the latency of a
  // plain FIFO (a result written in cycle t leaves in t + 1). The credits bound the results
  // held in both to OutDepth, and the FIFO holds an entry only while the slice holds one, so
  // the FIFO is never full at a push.
  nj_fifo #(
      .data_t     (nj_fpu_rsp_t),
      .Depth      (OutDepth - 1),
      .FallThrough(1'b1)
  ) i_out_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(queue_push),
      .push_ready_o(queue_push_ready),
      .push_data_i (queue_push_data),
      .pop_valid_o (slice_valid),
      .pop_ready_i (slice_ready),
      .pop_data_o  (slice_data),
      .count_o     (queue_count)
  );

  nj_skid_buffer #(
      .data_t(nj_fpu_rsp_t)
  ) i_out_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (slice_valid),
      .in_ready_o (slice_ready),
      .in_data_i  (slice_data),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_rsp_o)
  );

  // Credits in use: pipelined operations in flight plus queued results.
  always_comb begin : proc_credit_next
    credit_used_d = credit_used_q + CountBits'(accept_pipe) + CountBits'(div_push) -
        CountBits'(queue_pop);
  end

  // A waiting divider result with the next three write slots taken forces one issue
  // bubble, which frees the slot four cycles later.
  assign div_bubble = div_out_valid && !div_push && pipe_valid_q[0] && pipe_valid_q[1] &&
      accept_pipe;

  assign in_ready_d = (credit_used_d < CountBits'(OutDepth)) && !div_hold_full_next &&
      !div_bubble;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_issue_state
    if (!rst_ni) begin
      credit_used_q <= '0;
      in_ready_q <= 1'b0;
      busy_o <= 1'b0;
    end else begin
      credit_used_q <= credit_used_d;
      in_ready_q <= in_ready_d;
      busy_o <= (credit_used_d != '0) || div_busy_next;
    end
  end

  // Observed by the bound checker; the credits guarantee a free entry at every push.
  logic unused_queue_status;
  assign unused_queue_status = ^{queue_push_ready, queue_count, queue_pop};

endmodule
