// tb_common_clk_gate: nj_tech_clk_gate pulses only in enabled cycles and never glitches.
//
// From the header: clk_o runs while en_i or test_en_i is high, the enable is captured
// while clk_i is low, and a change of en_i takes effect at the next rising edge. The clock
// generator records the enable just before each rising edge. Checked: every rising edge
// of clk_o coincides with a rising edge of clk_i whose recorded enable was high, every
// falling edge of clk_o with a falling edge of clk_i, each enabled cycle gives exactly one
// pulse, and clk_o holds while the enables toggle during the high phase. The enables change
// several times per cycle at random points away from the edges.
`timescale 1ns / 1ps

module tb_common_clk_gate #(
    parameter int unsigned Id = 0,
    parameter realtime HalfPeriod = 1.0ns
) (
    output logic done_o
);
  import tb_common_pkg::*;

  logic        clk;
  logic        en;
  logic        test_en;
  logic        clk_gated;
  logic        run;
  logic        enabled_at_rise;
  realtime     t_rise;
  realtime     t_fall;
  int unsigned num_enabled;
  int unsigned num_pulses;
  int unsigned num_cycles;
  int unsigned test_pct;

  nj_tech_clk_gate u_dut (
      .clk_i    (clk),
      .en_i     (en),
      .test_en_i(test_en),
      .clk_o    (clk_gated)
  );

  initial begin : proc_clk
    clk = 1'b0;
    t_rise = 0;
    t_fall = 0;
    enabled_at_rise = 1'b0;
    forever begin
      #(HalfPeriod);
      enabled_at_rise = en || test_en;
      t_rise = $realtime;
      clk = 1'b1;
      #(HalfPeriod);
      t_fall = $realtime;
      clk = 1'b0;
    end
  end

  always @(posedge clk_gated) begin : proc_rise
    if (run) begin
      if ($realtime != t_rise || !clk)
        tb_fail("nj_tech_clk_gate: clk_o rose outside a rising edge");
      if (!enabled_at_rise) tb_fail("nj_tech_clk_gate: clk_o pulsed in a disabled cycle");
      num_pulses++;
    end
  end

  always @(negedge clk_gated) begin : proc_fall
    if (run && ($realtime != t_fall || clk)) begin
      tb_fail("nj_tech_clk_gate: clk_o fell outside a falling edge of clk_i");
    end
  end

  // One pulse per enabled cycle, and the level held through each phase.
  always @(posedge clk) begin : proc_cycle
    #(HalfPeriod / 16);
    if (run) begin
      num_cycles++;
      if (enabled_at_rise) num_enabled++;
      if (clk_gated !== enabled_at_rise) begin
        tb_fail($sformatf(
                "nj_tech_clk_gate: clk_o %b in a cycle enabled %b", clk_gated, enabled_at_rise));
      end
    end
    #(HalfPeriod * 0.85);
    if (run && clk_gated !== enabled_at_rise) begin
      tb_fail("nj_tech_clk_gate: clk_o changed during the high phase");
    end
  end

  always @(negedge clk) begin : proc_low
    #(HalfPeriod / 16);
    if (run && clk_gated !== 1'b0) tb_fail("nj_tech_clk_gate: clk_o high while clk_i low");
  end

  initial begin : proc_test
    int unsigned cycles;
    process::self().srandom(tb_seed(Id));
    cycles = tb_cycles(2000);
    done_o = 1'b0;
    run = 1'b0;
    en = 1'b0;
    test_en = 1'b0;
    test_pct = 0;
    num_enabled = 0;
    num_pulses = 0;
    num_cycles = 0;
    @(negedge clk);
    run = 1'b1;
    for (int unsigned k = 0; k < 2 * cycles; k++) begin
      // k counts phases: up to three enable changes in each, away from the edges.
      @(clk);
      if (k == cycles) test_pct = 20;
      for (int n = $urandom_range(0, 3); n > 0; n--) begin
        #(HalfPeriod * ($urandom_range(3, 28) / 100.0));
        en = tb_chance(50);
        test_en = tb_chance(test_pct);
      end
    end
    @(negedge clk);
    run = 1'b0;
    if (num_pulses != num_enabled) begin
      tb_fail($sformatf(
              "nj_tech_clk_gate: %0d pulses for %0d enabled cycles", num_pulses, num_enabled));
    end
    if (num_enabled == 0 || num_enabled == num_cycles) tb_fail("nj_tech_clk_gate: no mix");
    $display("nj_tech_clk_gate: %0d cycles, %0d enabled, %0d pulses", num_cycles, num_enabled,
             num_pulses);
    done_o = 1'b1;
  end

endmodule
