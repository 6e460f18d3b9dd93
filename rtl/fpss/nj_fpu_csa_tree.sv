// nj_fpu_csa_tree: carry-save reduction of NumIn rows to NumOut rows, combinational.
//
// Each level groups the rows in threes and replaces every group by a sum row and a carry
// row shifted left by one (3:2 compressors); leftover rows pass to the next level. The sum
// of the output rows equals the sum of the input rows modulo 2^Width. Levels stop once the
// row count is at most NumOut; unused output rows are zero. Latency 0, no handshake.
module nj_fpu_csa_tree #(
    parameter int unsigned Width = 16,
    parameter int unsigned NumIn = 3,
    parameter int unsigned NumOut = 2
) (
    input  logic [ NumIn-1:0][Width-1:0] rows_i,
    output logic [NumOut-1:0][Width-1:0] rows_o
);

  // Row count after one level of 3:2 compression.
  function automatic int unsigned rows_after(int unsigned rows);
    int unsigned groups;
    groups = 0;
    while (3 * (groups + 1) <= rows) groups++;
    return 2 * groups + (rows - 3 * groups);
  endfunction

  // Row count at a given level.
  function automatic int unsigned rows_at(int unsigned level);
    int unsigned rows;
    rows = NumIn;
    for (int unsigned l = 0; l < level; l++) begin
      if (rows > NumOut) rows = rows_after(rows);
    end
    return rows;
  endfunction

  function automatic int unsigned num_levels();
    int unsigned rows;
    int unsigned levels;
    rows = NumIn;
    levels = 0;
    while (rows > NumOut) begin
      rows = rows_after(rows);
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned Levels = num_levels();

  if (NumOut < 2) begin : gen_out_check
    $error("nj_fpu_csa_tree: NumOut must be at least 2");
  end

  for (genvar l = 0; l <= Levels; l++) begin : gen_level
    localparam int unsigned Rows = rows_at(l);
    logic [Rows-1:0][Width-1:0] rows;
    if (l == 0) begin : gen_input
      assign rows = rows_i;
    end else begin : gen_compress
      localparam int unsigned PrevRows = rows_at(l - 1);
      localparam int unsigned Groups = (PrevRows - rows_after(PrevRows));
      for (genvar g = 0; g < Groups; g++) begin : gen_group
        logic [Width-1:0] in_a;
        logic [Width-1:0] in_b;
        logic [Width-1:0] in_c;
        logic [Width-1:0] majority;
        assign in_a = gen_level[l-1].rows[3*g];
        assign in_b = gen_level[l-1].rows[3*g+1];
        assign in_c = gen_level[l-1].rows[3*g+2];
        assign majority = (in_a & in_b) | (in_a & in_c) | (in_b & in_c);
        assign rows[2*g] = in_a ^ in_b ^ in_c;
        assign rows[2*g+1] = {majority[Width-2:0], 1'b0};
        // The carry out of the top column is dropped: the sum is taken modulo 2^Width.
        logic unused_carry_out;
        assign unused_carry_out = majority[Width-1];
      end
      for (genvar r = 3 * Groups; r < PrevRows; r++) begin : gen_pass
        assign rows[r-Groups] = gen_level[l-1].rows[r];
      end
    end
  end

  for (genvar r = 0; r < NumOut; r++) begin : gen_out
    if (r < rows_at(Levels)) begin : gen_row
      assign rows_o[r] = gen_level[Levels].rows[r];
    end else begin : gen_zero
      assign rows_o[r] = '0;
    end
  end

endmodule
