// tb_common_lzc: nj_lzc against a reference count for every position of the leading one.
//
// For each position p of the most significant set bit (lower bits random, several draws)
// cnt_o must be Width-1-p and empty_o low; a zero input raises empty_o. Random inputs with
// random leading-zero runs follow, checked against a bit-by-bit reference.
`timescale 1ns / 1ps

module tb_common_lzc #(
    parameter int unsigned Width = 32,
    parameter int unsigned Id = 0
) (
    output logic done_o
);
  import tb_common_pkg::*;

  localparam int unsigned CntWidth = (Width > 1) ? $clog2(Width) : 1;

  logic [   Width-1:0] in;
  logic [CntWidth-1:0] cnt;
  logic                empty;
  int unsigned         num_checked;

  nj_lzc #(
      .Width(Width)
  ) u_dut (
      .in_i   (in),
      .cnt_o  (cnt),
      .empty_o(empty)
  );

  function automatic int ref_lz(logic [Width-1:0] value);
    for (int i = Width - 1; i >= 0; i--) begin
      if (value[i]) return Width - 1 - i;
    end
    return -1;
  endfunction

  function automatic logic [Width-1:0] random_bits();
    logic [Width-1:0] value;
    for (int unsigned i = 0; i < Width; i++) value[i] = 1'($urandom);
    return value;
  endfunction

  task automatic apply(logic [Width-1:0] value);
    int expected;
    in = value;
    #1;
    expected = ref_lz(value);
    num_checked++;
    if (expected < 0) begin
      if (empty !== 1'b1) tb_fail($sformatf("nj_lzc Width=%0d: empty_o low for zero", Width));
    end else if (empty !== 1'b0 || cnt !== CntWidth'(expected)) begin
      tb_fail($sformatf(
              "nj_lzc Width=%0d: in %h: cnt_o %0d empty_o %b, expected %0d",
              Width,
              value,
              cnt,
              empty,
              expected
              ));
    end
  endtask

  initial begin : proc_test
    logic [Width-1:0] lower;
    process::self().srandom(tb_seed(Id));
    done_o = 1'b0;
    num_checked = 0;
    apply('0);
    for (int p = 0; p < int'(Width); p++) begin
      apply(Width'(1) << p);
      for (int k = 0; k < 8; k++) begin
        lower = random_bits();
        apply((Width'(1) << p) | (lower & ((Width'(1) << p) - 1)));
      end
      apply((Width'(1) << p) | ((Width'(1) << p) - 1));
    end
    for (int k = 0; k < 2000; k++) begin
      apply(random_bits() >> $urandom_range(Width));
    end
    $display("nj_lzc Width=%0d: %0d inputs checked", Width, num_checked);
    done_o = 1'b1;
  end

endmodule
