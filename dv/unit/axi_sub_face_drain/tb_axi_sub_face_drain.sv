// tb_axi_sub_face_drain: self-checking unit bench of nj_axi_sub_face_drain, written from
// its specification (the host slave's SoC-face drain across the reset sequence after
// ndmreset). Three parameter sets, one active per run: +set=dflt (IdWidth 4, MaxRdOpen 16,
// MaxWrOpen 16, the unit's defaults), +set=cluster (IdWidth 4, MaxRdOpen 36, MaxWrOpen 36,
// as the cluster's host slave instance) and +set=small (IdWidth 3, MaxRdOpen 2, MaxWrOpen
// 3, so the open limits close often): random reads and writes of 1 to 256 beats with
// backpressure on both sides, W beats before their AW, drains at random points of the
// traffic, power-on resets under traffic, and a throughput phase of single-beat writes
// (PERF line). Plusargs: +set=NAME, +seed=N, +drains=N, +max_cycles=N (time-out, default
// 3,000,000).
`timescale 1ns / 1ps
module tb_axi_sub_face_drain;

  localparam int unsigned NumSets = 3;

  logic               clk;
  logic [NumSets-1:0] active;
  logic [NumSets-1:0] done;
  string              set;

  initial clk = 1'b0;
  always #1 clk = !clk;

  initial begin : proc_select
    if (!$value$plusargs("set=%s", set)) set = "dflt";
    active = {set == "cluster", set == "small", set == "dflt"};
    if (active == '0) begin
      $display("TEST FAILED: unknown parameter set %s", set);
      $fatal(1);
    end
  end

  nj_sub_drain_tb_env #(
      .Name     ("dflt"),
      .IdWidth  (4),
      .MaxRdOpen(16),
      .MaxWrOpen(16)
  ) u_dflt (
      .clk_i   (clk),
      .active_i(active[0]),
      .done_o  (done[0])
  );

  nj_sub_drain_tb_env #(
      .Name     ("small"),
      .IdWidth  (3),
      .MaxRdOpen(2),
      .MaxWrOpen(3)
  ) u_small (
      .clk_i   (clk),
      .active_i(active[1]),
      .done_o  (done[1])
  );

  nj_sub_drain_tb_env #(
      .Name     ("cluster"),
      .IdWidth  (4),
      .MaxRdOpen(36),
      .MaxWrOpen(36)
  ) u_cluster (
      .clk_i   (clk),
      .active_i(active[2]),
      .done_o  (done[2])
  );

  initial begin : proc_end
    wait ((done & active) != '0);
    if (nj_sub_drain_tb_pkg::errors != 0) begin
      $display("TEST FAILED: %0d errors", nj_sub_drain_tb_pkg::errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin : proc_timeout
    int unsigned max_cycles;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    repeat (max_cycles) @(posedge clk);
    $display("TEST FAILED: timeout after %0d cycles", max_cycles);
    $fatal(1);
  end

endmodule
