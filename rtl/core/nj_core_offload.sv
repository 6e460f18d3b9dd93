// nj_core_offload: offload register and credit count towards the FP subsystem.
//
// Execute loads the offload register (push_i) when an offloaded instruction commits; the
// register drives offload_valid_o for exactly one cycle per instruction (the interface has
// no ready: the core sends only with a credit). Credits are levels: credit_cnt_i is the
// wrapping count of credits the FP subsystem has returned (kept by the core complex in the
// ungated clock domain), sent_cnt_q the wrapping count of offloads sent; their difference is
// the number of instructions the FP subsystem holds. As both are counts, a credit returned
// while the core clock is stopped is seen at the next enabled edge. can_push_o (a credit is
// free) compares two registers. An abort request (abort_req_i, after an illegal instruction
// inside an frep body) is remembered and sent as the synthetic nj_fpstat write before any
// further offload; execute holds offloads while abort_pending_o is high.
module nj_core_offload #(
    parameter  int unsigned Depth    = 8,
    localparam int unsigned CntWidth = $clog2(Depth) + 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // push from execute
    input  logic                    push_i,
    input  nj_pkg::nj_offload_req_t push_req_i,
    output logic                    can_push_o,
    // synthetic abort
    input  logic                    abort_req_i,
    output logic                    abort_pending_o,
    // offload interface
    output logic                    offload_valid_o,
    output nj_pkg::nj_offload_req_t offload_req_o,
    input  logic [    CntWidth-1:0] credit_cnt_i,
    // state
    output logic                    credits_all_o     // nothing sent or queued
);

  if (Depth < 1) begin : gen_depth_check
    $error("nj_core_offload: Depth must be at least 1");
  end

  logic                    [CntWidth-1:0] sent_cnt_q;
  logic                    [CntWidth-1:0] held;
  logic                                   abort_pending_q;
  logic                                   valid_q;
  nj_pkg::nj_offload_req_t                req_q;
  logic                                   abort_send;
  logic                                   send;

  // Instructions sent and not yet returned (never more than Depth, so the wrapping
  // difference of CntWidth bits is exact).
  assign held = sent_cnt_q - credit_cnt_i;
  assign can_push_o = (held != CntWidth'(Depth));
  // The abort is sent when no instruction is pushed (execute holds them while it pends).
  assign abort_send = abort_pending_q && can_push_o && !push_i;
  assign send = (push_i && can_push_o) || abort_send;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      sent_cnt_q      <= '0;
      abort_pending_q <= 1'b0;
      valid_q         <= 1'b0;
    end else begin
      valid_q <= send;
      if (send) begin
        sent_cnt_q <= sent_cnt_q + 1'b1;
      end
      if (abort_req_i) begin
        abort_pending_q <= 1'b1;
      end else if (abort_send) begin
        abort_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_data_regs
    if (abort_send) begin
      req_q.instr      <= nj_core_pkg::FpstatAbortInstr;
      req_q.op_a       <= nj_core_pkg::FpstatAbortValue;
      req_q.op_b       <= '0;
      req_q.int_result <= 1'b0;
    end else if (push_i) begin
      req_q <= push_req_i;
    end
  end

  assign abort_pending_o = abort_pending_q;
  assign offload_valid_o = valid_q;
  assign offload_req_o = req_q;
  assign credits_all_o = (held == '0) && !valid_q && !abort_pending_q;

endmodule
