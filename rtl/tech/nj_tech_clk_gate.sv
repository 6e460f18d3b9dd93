// nj_tech_clk_gate: integrated clock gate with test enable.
//
// clk_o runs while en_i or test_en_i is high. The enable is captured by a latch that is
// transparent while clk_i is low, so clk_o never glitches; a change of en_i takes effect
// at the next rising edge of clk_i. With NJ_TECH_ASAP7 defined the ASAP7 cell
// ICGx1_ASAP7_75t_R is used; otherwise a behavioural latch model.
module nj_tech_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef NJ_TECH_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic en_latched;

  always_latch begin : proc_en_latch
    if (!clk_i) begin
      en_latched = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && en_latched;
`endif

endmodule
