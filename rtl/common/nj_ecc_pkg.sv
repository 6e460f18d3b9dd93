// nj_ecc_pkg: the (72,64) Hsiao SECDED code shared by nj_ecc_secded_enc and
// nj_ecc_secded_dec.
//
// DataColumns is the parity-check matrix column of each data bit: the 56 weight-3 8-bit
// vectors in increasing numeric order for data bits 0 to 55, then 8'h1f rotated left by 0
// to 7 for data bits 56 to 63 (minimal total weight, 26 data bits per check bit). The check
// bits' own columns are the unit vectors. row_mask(j) lists the data bits of check bit j;
// columns_ok() is the elaboration check of the table.
package nj_ecc_pkg;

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

  // Row j of the matrix over the data bits: which data bits check bit j covers.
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

endpackage
