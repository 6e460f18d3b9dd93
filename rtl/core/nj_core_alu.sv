// nj_core_alu: execute-stage ALU and branch comparator.
//
// Combinational. The branch comparator works on rs1 and rs2 independently of the ALU
// operation. (The memory address and jalr target have their own adder in nj_core.)
module nj_core_alu (
    input  nj_core_pkg::nj_core_alu_op_e        alu_op_i,     // operation
    input  logic                         [31:0] op_a_i,       // operand a
    input  logic                         [31:0] op_b_i,       // operand b
    output logic                         [31:0] result_o,     // ALU result
    input  logic                         [ 2:0] br_funct3_i,  // branch condition
    input  logic                         [31:0] br_a_i,       // rs1 value
    input  logic                         [31:0] br_b_i,       // rs2 value
    output logic                                br_taken_o    // condition holds
);

  import nj_core_pkg::*;

  logic [32:0] diff;
  logic        lt_signed;
  logic        lt_unsigned;
  logic        br_eq;
  logic        br_lt;
  logic        br_ltu;
  logic [ 4:0] shamt;
  logic [31:0] shift_right;

  logic [31:0] sum;

  assign sum = op_a_i + op_b_i;
  assign diff = {1'b0, op_a_i} - {1'b0, op_b_i};
  assign lt_unsigned = diff[32];
  assign lt_signed = (op_a_i[31] != op_b_i[31]) ? op_a_i[31] : diff[31];
  assign shamt = op_b_i[4:0];
  assign shift_right = 32'($signed({(alu_op_i == AluSra) && op_a_i[31], op_a_i}) >>> shamt);

  always_comb begin : proc_result
    unique case (alu_op_i)
      AluSub:  result_o = diff[31:0];
      AluSll:  result_o = op_a_i << shamt;
      AluSlt:  result_o = {31'd0, lt_signed};
      AluSltu: result_o = {31'd0, lt_unsigned};
      AluXor:  result_o = op_a_i ^ op_b_i;
      AluSrl:  result_o = shift_right;
      AluSra:  result_o = shift_right;
      AluOr:   result_o = op_a_i | op_b_i;
      AluAnd:  result_o = op_a_i & op_b_i;
      default: result_o = sum;
    endcase
  end

  assign br_eq = (br_a_i == br_b_i);
  assign br_ltu = (br_a_i < br_b_i);
  assign br_lt = ($signed(br_a_i) < $signed(br_b_i));

  always_comb begin : proc_branch
    unique case (br_funct3_i)
      3'b000:  br_taken_o = br_eq;
      3'b001:  br_taken_o = !br_eq;
      3'b100:  br_taken_o = br_lt;
      3'b101:  br_taken_o = !br_lt;
      3'b110:  br_taken_o = br_ltu;
      3'b111:  br_taken_o = !br_ltu;
      default: br_taken_o = 1'b0;
    endcase
  end

endmodule
