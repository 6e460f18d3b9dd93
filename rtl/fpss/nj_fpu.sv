// nj_fpu: floating-point unit of one core complex.
//
// Accepts one operation per cycle (in_valid_i && in_ready_o) and routes it to the FMA,
// the non-computational unit, the conversion unit (all pipelined, latency FmaLatency,
// sharing one write slot per issue cycle) or the iterative divide/square-root unit.
// Results enter an output queue (a FIFO and a register slice: out_valid_o and out_rsp_o
// leave a register; out_strm_push_o, a register, is out_valid_o with a tag that names write
// stream s in the FP subsystem's layout) and leave on
// out_valid_o/out_ready_i with the request's tag, out of order between the divider and the
// pipelined units. A credit counter reserves a queue entry for every pipelined operation at
// issue, so pipelines never stall; the divider writes in a free slot when a credit is left.
// in_ready_o and busy_o are register outputs; in_ready_o does not depend on the operation.
// Late forwarding: an operand with in_fwd_i set takes this cycle's result (out_rsp_o, a
// register) in place of in_req_i, boxed or unboxed per in_fwd_mode_i, so every input is a
// register output of the FP subsystem. With Cfg.Flen == 32 only FP32 datapaths are built.
module nj_fpu #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // requests from the FP subsystem
    input  logic                    in_valid_i,
    output logic                    in_ready_o,
    input  nj_fp_pkg::nj_fpu_req_t  in_req_i,
    input  logic [2:0]              in_fwd_i,       // operand j is this cycle's result
    input  logic [2:0][1:0]         in_fwd_mode_i,  // bit 0 box, bit 1 then unbox
    // results to the FP subsystem
    output logic                    out_valid_o,
    input  logic                    out_ready_i,
    output nj_fp_pkg::nj_fpu_rsp_t  out_rsp_o,
    // the result is for write stream s (nj_fpss_pkg tag layout), registered
    output logic [Cfg.NumStreams-1:0] out_strm_push_o,
    // an accepted operation has not left the FPU
    output logic                    busy_o
);

  import nj_fp_pkg::*;

  localparam int unsigned OutDepth = FmaLatency + 2;
  localparam int unsigned CountBits = $clog2(OutDepth + 1);
  localparam int unsigned FwdBoxBit = 0;
  localparam int unsigned FwdUnboxBit = 1;

  if (!nj_cfg_pkg::cfg_check(Cfg)) begin : gen_cfg_check
    $error("nj_fpu: invalid configuration");
  end
  if (FmaLatency != 4) begin : gen_latency_check
    $error("nj_fpu: the pipelined units are built for FmaLatency == 4");
  end

  // ---------------------------------------------------------------------------------
  // Late forwarding
  // ---------------------------------------------------------------------------------

  nj_fpu_req_t in_req;  // the request after late forwarding
  logic [2:0][FpWidthMax-1:0] fwd_value;

  // The result as the FP register file would hold it (FP32 NaN-boxed when the producer's
  // destination is boxed), then unboxed when the consumer is an FP32 operation. The path
  // runs from the output register to the units' first stage inside this block.
  always_comb begin : proc_fwd_value
    logic [FpWidthMax-1:0] boxed;
    for (int unsigned j = 0; j < 3; j++) begin
      boxed = in_fwd_mode_i[j][FwdBoxBit] ? {32'hffff_ffff, out_rsp_o.result[31:0]} :
          out_rsp_o.result;
      fwd_value[j] = boxed;
      if (in_fwd_mode_i[j][FwdUnboxBit]) begin
        fwd_value[j] = (boxed[63:32] == 32'hffff_ffff) ? {32'h0, boxed[31:0]} : {32'h0, CanonNanS};
      end
    end
  end

  always_comb begin : proc_in_req
    in_req = in_req_i;
    for (int unsigned j = 0; j < 3; j++) begin
      if (in_fwd_i[j]) begin
        in_req.operands[j] = fwd_value[j];
      end
    end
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
    unique case (in_req.op)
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
      .in_req_i  (in_req),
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
      .in_req_i  (in_req),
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
      .in_req_i  (in_req),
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
      .in_req_i        (in_req),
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
    if (accept_pipe) pipe_tag_q[0] <= in_req.tag;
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

  // Output register slice: two entries (the output register and a skid register that
  // catches a result arriving while the output stalls), so out_valid_o, out_rsp_o and the
  // queue's pop leave registers at one transfer per cycle. Beside the output register, the
  // write-stream push strobes of the FP subsystem: loaded with the decode of the tag the
  // output register loads and cleared when it empties, so the FP subsystem's stream push
  // port leaves a register of its own (the tag bits fan out to the whole write-back).
  logic out_valid_q;
  logic out_valid_d;
  nj_fpu_rsp_t out_rsp_q;
  logic [Cfg.NumStreams-1:0] out_strm_push_q;
  logic [Cfg.NumStreams-1:0] out_strm_push_d;
  logic skid_valid_q;
  logic skid_valid_d;
  nj_fpu_rsp_t skid_rsp_q;
  logic slice_fire;
  logic out_fire;
  logic out_load;
  logic skid_load;
  nj_fpu_rsp_t out_rsp_d;

  assign slice_ready = !skid_valid_q;
  assign slice_fire = slice_valid && slice_ready;
  assign out_fire = out_valid_q && out_ready_i;
  // The output register loads when it is empty or draining, from the skid register first.
  assign out_load = (out_fire || !out_valid_q) && (skid_valid_q || slice_fire);
  assign skid_load = slice_fire && out_valid_q && !out_ready_i;
  assign out_rsp_d = skid_valid_q ? skid_rsp_q : slice_data;

  always_comb begin : proc_slice_next
    out_valid_d = out_valid_q;
    if (out_load) out_valid_d = 1'b1;
    else if (out_fire) out_valid_d = 1'b0;
    skid_valid_d = skid_valid_q;
    if (skid_load) skid_valid_d = 1'b1;
    else if (out_load) skid_valid_d = 1'b0;
  end

  always_comb begin : proc_strm_push_next
    for (int unsigned s = 0; s < Cfg.NumStreams; s++) begin
      out_strm_push_d[s] = (nj_fpss_pkg::nj_fpss_dest_e'(out_rsp_d.tag[6:5]) ==
          nj_fpss_pkg::DestStream) && (out_rsp_d.tag[1:0] == 2'(s));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_slice_ctrl
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      out_strm_push_q <= '0;
    end else begin
      out_valid_q <= out_valid_d;
      skid_valid_q <= skid_valid_d;
      if (out_load) out_strm_push_q <= out_strm_push_d;
      else if (out_fire) out_strm_push_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin : proc_slice_data
    if (out_load) out_rsp_q <= out_rsp_d;
    if (skid_load) skid_rsp_q <= slice_data;
  end

  assign out_valid_o = out_valid_q;
  assign out_rsp_o = out_rsp_q;
  assign out_strm_push_o = out_strm_push_q;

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
