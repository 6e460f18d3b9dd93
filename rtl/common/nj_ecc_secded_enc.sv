// nj_ecc_secded_enc: (72,64) Hsiao SECDED encoder.
//
// Combinational, no latency, no handshake. code_o[63:0] is the data, code_o[71:64] the check
// bits; check bit j is the XOR of the data bits whose parity-check column has bit j set.
// The columns are the table DataColumns: the 56 weight-3 8-bit vectors in increasing
// numeric order for data bits 0 to 55, then 8'h1f rotated left by 0 to 7 for data bits 56
// to 63 (minimal total weight, 26 data bits per check bit). The check bits' own columns
// are the unit vectors. The table is in nj_ecc_pkg.
module nj_ecc_secded_enc
  import nj_ecc_pkg::*;
(
    // Data word to protect
    input  logic [63:0] data_i,
    // Data in [63:0], check bits in [71:64]
    output logic [71:0] code_o
);

  logic [CheckBits-1:0] check;

  // Each check bit is one reduction XOR, which elaborates to a balanced tree.
  for (genvar j = 0; j < CheckBits; j++) begin : gen_check
    localparam logic [DataBits-1:0] RowMask = row_mask(3'(j));
    assign check[j] = ^(data_i & RowMask);
  end

  assign code_o = {check, data_i};

endmodule
