// tb_axi_face_drain: self-checking unit bench of nj_axi_face_drain, written from its
// specification (the SoC-face drain and the held system reset). Three parameter sets, one
// active per run (+set=narrow: 64-bit data, MaxWrOpen 4; wide4: 512-bit data, MaxWrOpen 4;
// wide2: 512-bit data, MaxWrOpen 2): random AR/AW/W traffic with backpressure on both
// sides, system resets under traffic released through the hold model, power-on resets.
// Plusargs: +set=NAME, +seed=N, +drains=N, +max_cycles=N (time-out, default 2,000,000).
`timescale 1ns / 1ps
module tb_axi_face_drain;
  import nj_face_drain_tb_pkg::*;

  localparam int unsigned NumSets = 3;

  logic               clk;
  logic [NumSets-1:0] active;
  logic [NumSets-1:0] done;
  string              set;

  initial clk = 1'b0;
  always #1 clk = !clk;

  initial begin : proc_select
    if (!$value$plusargs("set=%s", set)) set = "narrow";
    active = {set == "wide2", set == "wide4", set == "narrow"};
    if (active == '0) begin
      $display("TEST FAILED: unknown parameter set %s", set);
      $fatal(1);
    end
  end

  nj_face_drain_tb_env #(
      .Name     ("narrow"),
      .AxWidth  (48),
      .DataWidth(64),
      .BWidth   (26),
      .MaxOpen  (8),
      .MaxWrOpen(4)
  ) u_narrow (
      .clk_i   (clk),
      .active_i(active[0]),
      .done_o  (done[0])
  );

  nj_face_drain_tb_env #(
      .Name     ("wide4"),
      .AxWidth  (61),
      .DataWidth(512),
      .BWidth   (30),
      .MaxOpen  (16),
      .MaxWrOpen(4)
  ) u_wide4 (
      .clk_i   (clk),
      .active_i(active[1]),
      .done_o  (done[1])
  );

  nj_face_drain_tb_env #(
      .Name     ("wide2"),
      .AxWidth  (61),
      .DataWidth(512),
      .BWidth   (30),
      .MaxOpen  (8),
      .MaxWrOpen(2)
  ) u_wide2 (
      .clk_i   (clk),
      .active_i(active[2]),
      .done_o  (done[2])
  );

  initial begin : proc_end
    wait ((done & active) != '0);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin : proc_timeout
    int unsigned max_cycles;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    repeat (max_cycles) @(posedge clk);
    $display("TEST FAILED: timeout after %0d cycles", max_cycles);
    $fatal(1);
  end

endmodule
