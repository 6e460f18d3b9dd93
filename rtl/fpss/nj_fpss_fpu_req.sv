// nj_fpss_fpu_req: FPU request register (S1) with late forwarding.
//
// S1 drives nj_fpu's request port from a register (in_valid_i = S1 valid); the FPU takes it
// when its registered in_ready_o is high. The FPU output is never back-pressured, so a
// pipelined operation (every unit except divide/square root, latency FmaLatency) accepted
// in cycle a is at the FPU output in cycle a + 4. A three-stage record of accepted pipelined
// operations with an FP destination tells S0 in cycle a + 3 that a source will be on the
// FPU output in a + 4; S0 then loads S1 with a forward flag, which goes to the FPU with the
// mode (NaN-boxed or unboxed) from registers: the FPU's operand mux selects its own output
// register, so no FPU input passes through logic here. If S1 is not accepted in that cycle,
// the forwarded value is captured into S1 and the flag cleared.
// Also counts FPU operations in flight (S1 plus accepted, not yet returned); clk_en_o, the
// FPU clock enable, is a register loaded with "next count not zero" (S1 valid or FPU busy).
module nj_fpss_fpu_req (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // from S0
    input  logic                   load_i,
    input  nj_fp_pkg::nj_fpu_req_t req_i,
    input  logic [2:0]             fwd_i,
    input  logic [2:0][1:0]        fwd_mode_i,
    output logic                   free_o,
    // to and from the FPU
    output logic                   fpu_in_valid_o,
    input  logic                   fpu_in_ready_i,
    output nj_fp_pkg::nj_fpu_req_t fpu_in_req_o,
    output logic [2:0]             fpu_in_fwd_o,
    output logic [2:0][1:0]        fpu_in_fwd_mode_o,
    input  logic                   fpu_out_valid_i,
    input  logic [63:0]            fpu_out_result_i,
    // forwarding record, stage k = accepted k + 1 cycles ago
    output logic                   acc_valid_o,
    output logic [4:0]             acc_rd_o,
    output logic                   acc_box_o,
    // status
    output logic                   valid_o,
    output logic                   accept_o,
    output logic [3:0]             inflight_o,
    output logic                   clk_en_o
);

  import nj_fp_pkg::*;
  import nj_fpss_pkg::*;

  typedef struct packed {
    logic       valid;
    logic [4:0] rd;
    logic       box;
  } acc_t;

  logic             valid_q;
  nj_fpu_req_t      req_q;
  logic [2:0]       fwd_q;
  logic [2:0][1:0]  fwd_mode_q;
  acc_t [2:0]       acc_q;
  acc_t             acc_new;
  logic [3:0]       inflight_q;
  logic [3:0]       inflight_d;
  logic             clk_en_q;
  logic             accept;
  logic             pipelined;
  logic [2:0][63:0] fwd_val;

  assign accept = valid_q && fpu_in_ready_i;
  assign free_o = !valid_q || accept;
  assign pipelined = (req_q.op != FpOpDiv) && (req_q.op != FpOpSqrt);

  // Forwarded operand, captured when S1 waits: the FPU result as the register file would
  // hold it, then unboxed when the consumer is an FP32 operation (the FPU's own operand mux
  // computes the same value).
  always_comb begin : proc_fwd_val
    logic [63:0] boxed;
    for (int unsigned j = 0; j < 3; j++) begin
      boxed = fwd_mode_q[j][0] ? {32'hffff_ffff, fpu_out_result_i[31:0]}
                               : fpu_out_result_i;
      fwd_val[j] = boxed;
      if (fwd_mode_q[j][1]) begin
        fwd_val[j] = (boxed[63:32] == 32'hffff_ffff) ? {32'h0, boxed[31:0]} : {32'h0, CanonNanS};
      end
    end
  end

  assign fpu_in_valid_o = valid_q;
  assign fpu_in_req_o = req_q;
  assign fpu_in_fwd_o = fwd_q;
  assign fpu_in_fwd_mode_o = fwd_mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      valid_q <= 1'b0;
      fwd_q <= '0;
    end else begin
      if (free_o) begin
        valid_q <= load_i;
        fwd_q <= load_i ? fwd_i : 3'b000;
      end else begin
        // Not accepted in the forwarding cycle: the value is captured below.
        fwd_q <= 3'b000;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_data_regs
    if (free_o && load_i) begin
      req_q <= req_i;
      fwd_mode_q <= fwd_mode_i;
    end else if (!free_o) begin
      for (int unsigned j = 0; j < 3; j++) begin
        if (fwd_q[j]) begin
          req_q.operands[j] <= fwd_val[j];
        end
      end
    end
  end

  // Record of accepted pipelined operations with an FP register destination.
  always_comb begin : proc_acc_new
    acc_new.valid = accept && pipelined && (req_q.tag[6:5] == DestFp);
    acc_new.rd = req_q.tag[4:0];
    acc_new.box = req_q.tag[7];
  end

  // An operation counts from its S1 load to its result at the FPU output (never
  // back-pressured). S1 valid or FPU busy_o is exactly a non-zero count, so the clock
  // enable is the next count's test, from a register.
  assign inflight_d = inflight_q + 4'(load_i && free_o) - 4'(fpu_out_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_acc_regs
    if (!rst_ni) begin
      acc_q <= '0;
      inflight_q <= '0;
      clk_en_q <= 1'b0;
    end else begin
      acc_q <= {acc_q[1:0], acc_new};
      inflight_q <= inflight_d;
      clk_en_q <= (inflight_d != '0);
    end
  end

  assign acc_valid_o = acc_q[2].valid;
  assign acc_rd_o = acc_q[2].rd;
  assign acc_box_o = acc_q[2].box;
  assign valid_o = valid_q;
  assign accept_o = accept;
  assign inflight_o = inflight_q;
  assign clk_en_o = clk_en_q;

endmodule
