// nj_tcdm_amo_alu: new word of a merging TCDM request (partial write, SC or RV32A AMO).
//
// Combinational, used in the bank's s3 stage from the corrected old word. A partial write
// (amo_i = None) takes wdata_i's bytes where be_i is set. SC and the AMOs act on the 32-bit
// half selected by be_i[4] (1: bits [63:32]); SC stores wdata_i's half, an AMO stores
// op(old half, wdata_i half); the other half keeps the old word.
module nj_tcdm_amo_alu (
    // Corrected old word and the request's operands
    input  logic                 [63:0] old_i,
    input  logic                 [63:0] wdata_i,
    input  logic                 [ 7:0] be_i,
    input  nj_pkg::nj_tcdm_amo_e        amo_i,
    // Word to encode and write back
    output logic                 [63:0] word_o
);

  import nj_pkg::*;

  localparam int unsigned HalfBits = 32;

  logic                high_half;
  logic [HalfBits-1:0] old_half;
  logic [HalfBits-1:0] operand_half;
  logic [HalfBits-1:0] result_half;
  logic                less_signed;
  logic                less_unsigned;
  logic [      63:0] byte_merged;

  assign high_half = be_i[4];
  assign old_half = high_half ? old_i[63:32] : old_i[31:0];
  assign operand_half = high_half ? wdata_i[63:32] : wdata_i[31:0];
  assign less_signed = $signed(old_half) < $signed(operand_half);
  assign less_unsigned = old_half < operand_half;

  always_comb begin : proc_result_half
    unique case (amo_i)
      TcdmAmoAdd:  result_half = old_half + operand_half;
      TcdmAmoXor:  result_half = old_half ^ operand_half;
      TcdmAmoAnd:  result_half = old_half & operand_half;
      TcdmAmoOr:   result_half = old_half | operand_half;
      TcdmAmoMin:  result_half = less_signed ? old_half : operand_half;
      TcdmAmoMax:  result_half = less_signed ? operand_half : old_half;
      TcdmAmoMinu: result_half = less_unsigned ? old_half : operand_half;
      TcdmAmoMaxu: result_half = less_unsigned ? operand_half : old_half;
      // Swap and SC store the operand.
      default:     result_half = operand_half;
    endcase
  end

  for (genvar k = 0; k < 8; k++) begin : gen_byte_merge
    assign byte_merged[8*k+:8] = be_i[k] ? wdata_i[8*k+:8] : old_i[8*k+:8];
  end

  always_comb begin : proc_word
    if (amo_i == TcdmAmoNone) begin
      word_o = byte_merged;
    end else if (high_half) begin
      word_o = {result_half, old_i[31:0]};
    end else begin
      word_o = {old_i[63:32], result_half};
    end
  end

endmodule
