// nj_core_div: iterative radix-2 restoring divider (div, divu, rem, remu).
//
// Accepts one operation when idle (start_ready_o, registered state). The accept cycle
// registers the operand magnitudes; 32 iteration cycles each subtract the divisor from the
// shifted partial remainder (one 33-bit subtraction per cycle, no divide operator); one
// cycle applies the signs; the result then waits for the late write-back arbiter. Division
// by zero gives all ones and the dividend; the signed overflow case gives the dividend and
// 0, as the ISA specifies. Result available 34 cycles after the accept cycle.
module nj_core_div (
    input  logic        clk_i,
    input  logic        rst_ni,
    // start from execute
    input  logic        start_i,
    output logic        start_ready_o,
    input  logic [ 1:0] op_i,           // funct3[1:0]: div, divu, rem, remu
    input  logic [31:0] op_a_i,         // dividend
    input  logic [31:0] op_b_i,         // divisor
    input  logic [ 4:0] rd_i,
    // result to the late write-back
    output logic        result_valid_o,
    input  logic        result_ready_i,
    output logic [ 4:0] result_rd_o,
    output logic [31:0] result_data_o,
    // state
    output logic        busy_o
);

  localparam int unsigned Iterations = 32;

  typedef enum logic [1:0] {
    DivIdle,
    DivIterate,
    DivFix,
    DivDone
  } nj_core_div_state_e;

  nj_core_div_state_e        state_q;
  nj_core_div_state_e        state_d;
  logic               [ 5:0] count_q;
  logic               [ 5:0] count_d;

  logic                      op_signed;
  logic                      start_fire;
  logic               [31:0] a_abs;
  logic               [31:0] b_abs;
  logic               [32:0] rem_shift;
  logic               [32:0] rem_diff;

  logic               [31:0] quo_q;
  logic               [31:0] rem_q;
  logic               [31:0] divisor_q;
  logic                      neg_quo_q;
  logic                      neg_rem_q;
  logic                      want_rem_q;
  logic               [ 4:0] rd_q;
  logic               [31:0] result_q;

  assign op_signed = !op_i[0];
  assign start_ready_o = (state_q == DivIdle);
  assign start_fire = start_i && start_ready_o;
  assign a_abs = (op_signed && op_a_i[31]) ? (32'd0 - op_a_i) : op_a_i;
  assign b_abs = (op_signed && op_b_i[31]) ? (32'd0 - op_b_i) : op_b_i;

  // One restoring step: shift the next dividend bit into the partial remainder.
  assign rem_shift = {rem_q, quo_q[31]};
  assign rem_diff = rem_shift - {1'b0, divisor_q};

  always_comb begin : proc_state_next
    state_d = state_q;
    count_d = count_q;
    unique case (state_q)
      DivIdle: begin
        if (start_fire) begin
          state_d = DivIterate;
          count_d = '0;
        end
      end
      DivIterate: begin
        count_d = count_q + 1'b1;
        if (count_q == 6'(Iterations - 1)) begin
          state_d = DivFix;
        end
      end
      DivFix: begin
        state_d = DivDone;
      end
      default: begin  // DivDone
        if (result_ready_i) begin
          state_d = DivIdle;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      state_q <= DivIdle;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin : proc_data_regs
    if (start_fire) begin
      quo_q      <= a_abs;
      rem_q      <= '0;
      divisor_q  <= b_abs;
      neg_quo_q  <= op_signed && (op_a_i[31] != op_b_i[31]) && (op_b_i != 32'd0);
      neg_rem_q  <= op_signed && op_a_i[31];
      want_rem_q <= op_i[1];
      rd_q       <= rd_i;
    end else if (state_q == DivIterate) begin
      if (!rem_diff[32]) begin
        rem_q <= rem_diff[31:0];
        quo_q <= {quo_q[30:0], 1'b1};
      end else begin
        rem_q <= rem_shift[31:0];
        quo_q <= {quo_q[30:0], 1'b0};
      end
    end
    if (state_q == DivFix) begin
      if (want_rem_q) begin
        result_q <= neg_rem_q ? (32'd0 - rem_q) : rem_q;
      end else begin
        result_q <= neg_quo_q ? (32'd0 - quo_q) : quo_q;
      end
    end
  end

  assign result_valid_o = (state_q == DivDone);
  assign result_rd_o = rd_q;
  assign result_data_o = result_q;
  assign busy_o = (state_q != DivIdle);

endmodule
