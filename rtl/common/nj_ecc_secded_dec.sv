// nj_ecc_secded_dec: (72,64) Hsiao SECDED decoder and corrector.
//
// Combinational, no latency, no handshake. code_i[63:0] is the data, code_i[71:64] the
// check bits (nj_ecc_secded_enc). syndrome_o is the recomputed check bits XOR the stored
// ones. A syndrome equal to a column of the parity-check matrix flips that bit (a check-bit
// column leaves the data unchanged) and raises single_err_o; any other nonzero syndrome
// (even weight: two errors, odd weight outside the matrix: three or more) raises
// double_err_o and returns the data uncorrected. DataColumns is the encoder's table.
module nj_ecc_secded_dec (
    // Stored code word
    input  logic [71:0] code_i,
    // Corrected data, syndrome and error class
    output logic [63:0] data_o,
    output logic [ 7:0] syndrome_o,
    output logic        single_err_o,
    output logic        double_err_o
);

  localparam int unsigned DataBits = 64;
  localparam int unsigned CheckBits = 8;

  // Parity-check matrix column of each data bit (index = data bit).
  localparam logic [CheckBits-1:0] DataColumns[DataBits] = '{
      8'h07,
      8'h0b,
      8'h0d,
      8'h0e,
      8'h13,
      8'h15,
      8'h16,
      8'h19,
      8'h1a,
      8'h1c,
      8'h23,
      8'h25,
      8'h26,
      8'h29,
      8'h2a,
      8'h2c,
      8'h31,
      8'h32,
      8'h34,
      8'h38,
      8'h43,
      8'h45,
      8'h46,
      8'h49,
      8'h4a,
      8'h4c,
      8'h51,
      8'h52,
      8'h54,
      8'h58,
      8'h61,
      8'h62,
      8'h64,
      8'h68,
      8'h70,
      8'h83,
      8'h85,
      8'h86,
      8'h89,
      8'h8a,
      8'h8c,
      8'h91,
      8'h92,
      8'h94,
      8'h98,
      8'ha1,
      8'ha2,
      8'ha4,
      8'ha8,
      8'hb0,
      8'hc1,
      8'hc2,
      8'hc4,
      8'hc8,
      8'hd0,
      8'he0,
      8'h1f,
      8'h3e,
      8'h7c,
      8'hf8,
      8'hf1,
      8'he3,
      8'hc7,
      8'h8f
  };

  // Row j of the matrix over the data bits.
  function automatic logic [DataBits-1:0] row_mask(logic [2:0] row);
    logic [DataBits-1:0] mask;
    for (int unsigned i = 0; i < DataBits; i++) begin
      mask[i] = DataColumns[i][row];
    end
    return mask;
  endfunction

  // Elaboration check of the table: distinct columns of odd weight three or more.
  function automatic bit columns_ok();
    bit ok;
    ok = 1'b1;
    for (int unsigned i = 0; i < DataBits; i++) begin
      ok &= ($countones(DataColumns[i]) % 2 == 1) && ($countones(DataColumns[i]) >= 3);
      for (int unsigned k = 0; k < i; k++) begin
        ok &= (DataColumns[i] != DataColumns[k]);
      end
    end
    return ok;
  endfunction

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
