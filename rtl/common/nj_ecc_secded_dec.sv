// nj_ecc_secded_dec: (72,64) Hsiao SECDED decoder and corrector.
//
// Combinational, no latency, no handshake. code_i[63:0] is the data, code_i[71:64] the
// check bits (nj_ecc_secded_enc). syndrome_o is the recomputed check bits XOR the stored
// ones. A syndrome equal to a column of the parity-check matrix flips that bit (a check-bit
// column leaves the data unchanged) and raises single_err_o; any other nonzero syndrome
// (even weight: two errors, odd weight outside the matrix: three or more) raises
// double_err_o and returns the data uncorrected. The table is in nj_ecc_pkg.
module nj_ecc_secded_dec
  import nj_ecc_pkg::*;
(
    // Stored code word
    input  logic [71:0] code_i,
    // Corrected data, syndrome and error class
    output logic [63:0] data_o,
    output logic [ 7:0] syndrome_o,
    output logic        single_err_o,
    output logic        double_err_o
);

  if (!columns_ok()) begin : gen_columns_check
    $error("nj_ecc_secded_dec: DataColumns is not a valid Hsiao matrix");
  end

  logic [63:0] data;
  logic [ 7:0] check_stored;
  logic [ 7:0] syndrome;
  logic [63:0] data_flip;
  logic [ 7:0] check_flip;

  assign data = code_i[63:0];
  assign check_stored = code_i[71:64];

  for (genvar j = 0; j < CheckBits; j++) begin : gen_syndrome
    localparam logic [DataBits-1:0] RowMask = row_mask(3'(j));
    assign syndrome[j] = (^(data & RowMask)) ^ check_stored[j];
  end

  // One comparator per column; at most one matches a nonzero syndrome.
  for (genvar i = 0; i < DataBits; i++) begin : gen_data_flip
    assign data_flip[i] = (syndrome == DataColumns[i]);
  end

  for (genvar j = 0; j < CheckBits; j++) begin : gen_check_flip
    assign check_flip[j] = (syndrome == CheckBits'(1 << j));
  end

  assign data_o = data ^ data_flip;
  assign syndrome_o = syndrome;
  assign single_err_o = (|data_flip) || (|check_flip);
  assign double_err_o = (syndrome != '0) && !((|data_flip) || (|check_flip));

endmodule
