// nj_core_mul: two-stage pipelined 32 x 32 multiplier (mul, mulh, mulhsu, mulhu).
//
// Stage 1 (the execute cycle of the instruction): the operands, extended to 33 bits by
// their signedness, are split into a 16-bit unsigned low part and a 17-bit signed high
// part; the four partial products are registered. Stage 2: the partial products are summed
// and the selected half is registered as the result, which waits for the late write-back
// arbiter (result_ready_i). One operation per cycle; start_ready_o is registered state:
// low while both stages hold an operation (the result register is waiting).
module nj_core_mul (
    input  logic        clk_i,
    input  logic        rst_ni,
    // start from execute
    input  logic        start_i,
    output logic        start_ready_o,
    input  logic [ 1:0] op_i,           // funct3[1:0]: mul, mulh, mulhsu, mulhu
    input  logic [31:0] op_a_i,
    input  logic [31:0] op_b_i,
    input  logic [ 4:0] rd_i,
    // result to the late write-back
    output logic        result_valid_o,
    input  logic        result_ready_i,
    output logic [ 4:0] result_rd_o,
    output logic [31:0] result_data_o,
    // state
    output logic        busy_o
);

  localparam logic [1:0] OpMul = 2'b00;
  localparam logic [1:0] OpMulh = 2'b01;
  localparam logic [1:0] OpMulhsu = 2'b10;

  logic               a_signed;
  logic               b_signed;
  logic        [16:0] a_hi;
  logic        [16:0] b_hi;
  logic        [15:0] a_lo;
  logic        [15:0] b_lo;
  logic        [31:0] pp_ll;
  logic signed [33:0] pp_lh;
  logic signed [33:0] pp_hl;
  logic signed [33:0] pp_hh;

  logic               s1_valid_q;
  logic               s1_high_q;
  logic        [ 4:0] s1_rd_q;
  logic        [31:0] s1_ll_q;
  logic signed [33:0] s1_lh_q;
  logic signed [33:0] s1_hl_q;
  logic signed [33:0] s1_hh_q;
  logic               s1_load;
  logic               s1_advance;

  logic signed [63:0] sum;
  logic               res_valid_q;
  logic        [ 4:0] res_rd_q;
  logic        [31:0] res_data_q;

  assign a_signed = (op_i == OpMulh) || (op_i == OpMulhsu);
  assign b_signed = (op_i == OpMulh);
  assign a_hi = {a_signed && op_a_i[31], op_a_i[31:16]};
  assign b_hi = {b_signed && op_b_i[31], op_b_i[31:16]};
  assign a_lo = op_a_i[15:0];
  assign b_lo = op_b_i[15:0];

  // Stage 1: four partial products, each at most 17 x 17 bits.
  assign pp_ll = a_lo * b_lo;
  assign pp_lh = $signed({1'b0, a_lo}) * $signed(b_hi);
  assign pp_hl = $signed(a_hi) * $signed({1'b0, b_lo});
  assign pp_hh = $signed(a_hi) * $signed(b_hi);

  assign start_ready_o = !(s1_valid_q && res_valid_q);
  assign s1_load = start_i && start_ready_o;
  assign s1_advance = s1_valid_q && (!res_valid_q || result_ready_i);

  // Stage 2: weighted sum of the partial products.
  assign sum = $signed({32'd0, s1_ll_q}) + (64'(s1_lh_q) <<< 16) + (64'(s1_hl_q) <<< 16) +
      (64'(s1_hh_q) <<< 32);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      res_valid_q <= 1'b0;
    end else begin
      if (s1_load) begin
        s1_valid_q <= 1'b1;
      end else if (s1_advance) begin
        s1_valid_q <= 1'b0;
      end
      if (s1_advance) begin
        res_valid_q <= 1'b1;
      end else if (result_ready_i) begin
        res_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_data_regs
    if (s1_load) begin
      s1_high_q <= (op_i != OpMul);
      s1_rd_q   <= rd_i;
      s1_ll_q   <= pp_ll;
      s1_lh_q   <= pp_lh;
      s1_hl_q   <= pp_hl;
      s1_hh_q   <= pp_hh;
    end
    if (s1_advance) begin
      res_rd_q   <= s1_rd_q;
      res_data_q <= s1_high_q ? sum[63:32] : sum[31:0];
    end
  end

  assign result_valid_o = res_valid_q;
  assign result_rd_o = res_rd_q;
  assign result_data_o = res_data_q;
  assign busy_o = s1_valid_q || res_valid_q;

endmodule
