// nj_core_offload: offload register and credit counter towards the FP subsystem.
//
// Execute loads the offload register (push_i) when an offloaded instruction commits; the
// register drives offload_valid_o for exactly one cycle per instruction (the interface has
// no ready: the core sends only with a credit). Credits start at Depth, one is consumed per
// offload and one returned per credit_return_i pulse. can_push_o is registered state (a
// credit is free). An abort request (abort_req_i, after an illegal instruction inside an
// frep body) is remembered and sent as the synthetic nj_fpstat write before any further
// offload; execute holds offloads while abort_pending_o is high.
// The core clock may be gated while the FP subsystem still works, so credit_return_i and
// the CAQ pops can be lost. A lost pulse only under-counts; whenever the FP subsystem has
// been idle for two cycles and nothing was offloaded in the last three, the credits are
// set to Depth and the CAQ is emptied (resync_o), which is exact then. Credits saturate.
module nj_core_offload #(
    parameter int unsigned Depth = 8
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // push from execute
    input  logic                           push_i,
    input  nj_pkg::nj_offload_req_t        push_req_i,
    output logic                           can_push_o,
    // synthetic abort
    input  logic                           abort_req_i,
    output logic                           abort_pending_o,
    // offload interface
    output logic                           offload_valid_o,
    output nj_pkg::nj_offload_req_t        offload_req_o,
    input  logic                           credit_return_i,
    input  logic                           fpss_idle_i,
    // state
    output logic                           credits_all_o,   // nothing sent or queued
    output logic                           resync_o         // FP subsystem idle: empty the CAQ
);

  localparam int unsigned CreditWidth = $clog2(Depth + 1);

  if (Depth < 1) begin : gen_depth_check
    $error("nj_core_offload: Depth must be at least 1");
  end

  logic                   [CreditWidth-1:0] credits_q;
  logic                                     abort_pending_q;
  logic                                     valid_q;
  nj_pkg::nj_offload_req_t                  req_q;
  logic                                     abort_send;
  logic                                     send;
  logic                   [            2:0] sent_hist_q;
  logic                                     idle_q;
  logic                                     resync;
  logic                                     credits_full;

  assign can_push_o = (credits_q != '0);
  // The abort is sent when no instruction is pushed (execute holds them while it pends).
  assign abort_send = abort_pending_q && can_push_o && !push_i;
  assign send = (push_i && can_push_o) || abort_send;
  assign credits_full = (credits_q == CreditWidth'(Depth));
  assign resync = fpss_idle_i && idle_q && (sent_hist_q == '0) && !send;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      credits_q       <= CreditWidth'(Depth);
      abort_pending_q <= 1'b0;
      valid_q         <= 1'b0;
      sent_hist_q     <= '0;
      idle_q          <= 1'b0;
    end else begin
      valid_q     <= send;
      sent_hist_q <= {sent_hist_q[1:0], send};
      idle_q      <= fpss_idle_i;
      if (resync) begin
        credits_q <= CreditWidth'(Depth);
      end else if (send && !credit_return_i) begin
        credits_q <= credits_q - 1'b1;
      end else if (!send && credit_return_i && !credits_full) begin
        credits_q <= credits_q + 1'b1;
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
  assign credits_all_o = credits_full && !valid_q && !abort_pending_q;
  assign resync_o = resync;

endmodule
