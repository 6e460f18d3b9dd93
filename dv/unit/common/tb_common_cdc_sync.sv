// tb_common_cdc_sync: latency and reset value of nj_cdc_sync.
//
// From the header: each bit crosses through two flops, latency two clk_i cycles, reset
// value ResetValue. The input changes at random points of the cycle (away from the
// rising edge, as an asynchronous source would in a simulation without metastability):
// after rising edge n the output equals the input sampled at edge n-1. An asynchronous
// reset in mid-cycle returns the output to ResetValue at once.
`timescale 1ns / 1ps

module tb_common_cdc_sync #(
    parameter int unsigned Width = 4,
    parameter logic [Width-1:0] ResetValue = 4'b1010,
    parameter int unsigned Id = 0,
    parameter realtime HalfPeriod = 1.25ns
) (
    output logic done_o
);
  import tb_common_pkg::*;

  logic             clk;
  logic             rst_n;
  logic [Width-1:0] d;
  logic [Width-1:0] q;
  logic [Width-1:0] d_at_edge;
  logic             checking;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = !clk;

  nj_cdc_sync #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (d),
      .q_o   (q)
  );

  // After each rising edge the output must show the input of the previous edge.
  always @(posedge clk) begin : proc_check
    logic [Width-1:0] d_now;
    d_now = d;
    #(HalfPeriod / 8);
    if (checking && rst_n) begin
      if (q !== d_at_edge) begin
        tb_fail($sformatf("nj_cdc_sync: q_o %b, expected %b (input one edge earlier)", q, d_at_edge
                ));
      end
    end
    d_at_edge = rst_n ? d_now : ResetValue;
  end

  initial begin : proc_test
    int unsigned cycles;
    process::self().srandom(tb_seed(Id));
    cycles = tb_cycles(2000);
    done_o = 1'b0;
    checking = 1'b0;
    rst_n = 1'b0;
    d = ~ResetValue;
    d_at_edge = ResetValue;
    #(HalfPeriod * 0.3);
    if (q !== ResetValue) tb_fail($sformatf("nj_cdc_sync: reset value %b", q));
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;
    for (int unsigned k = 0; k < cycles; k++) begin
      @(clk);
      #(HalfPeriod * ($urandom_range(10, 90) / 100.0));
      if (tb_chance(50)) d = Width'($urandom);
      if (k % 500 == 250) begin
        rst_n = 1'b0;
        d_at_edge = ResetValue;
        #(HalfPeriod / 16);
        if (q !== ResetValue) tb_fail("nj_cdc_sync: asynchronous reset did not act at once");
        @(negedge clk);
        #(HalfPeriod / 4);
        rst_n = 1'b1;
      end
    end
    checking = 1'b0;
    done_o = 1'b1;
  end

endmodule
