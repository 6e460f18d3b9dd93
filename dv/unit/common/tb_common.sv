// tb_common: self-checking bench of the common cells (rtl/common, rtl/tech).
//
// Each cell configuration runs in its own test module with its own clock and reference
// model, all in parallel; expected behaviour comes from the cells' header comments. The
// bench passes when every test has reported done and none has failed; a test that finds a
// mismatch prints TEST FAILED and stops with a non-zero exit code. The bound checkers of
// dv/assert/common run on every instance, and the proof harnesses of dv/formal run
// with their properties as concurrent assertions. Plusargs: +seed=N, +cycles=N (random phase
// length per test, default 2000).
`timescale 1ns / 1ps

module tb_common;
  import tb_common_pkg::*;

  localparam int unsigned NumTests = 39;

  logic [NumTests-1:0] done;

  // Synchronous FIFO: depths 1 to 8, powers of two and not, both FallThrough settings.
  tb_common_fifo #(
      .Depth(1),
      .FallThrough(1'b0),
      .Id(1)
  ) u_fifo_d1 (
      .done_o(done[0])
  );
  tb_common_fifo #(
      .Depth(1),
      .FallThrough(1'b1),
      .Id(2)
  ) u_fifo_d1_ft (
      .done_o(done[1])
  );
  tb_common_fifo #(
      .Depth(2),
      .FallThrough(1'b0),
      .Id(3)
  ) u_fifo_d2 (
      .done_o(done[2])
  );
  tb_common_fifo #(
      .Depth(3),
      .FallThrough(1'b0),
      .Id(4)
  ) u_fifo_d3 (
      .done_o(done[3])
  );
  tb_common_fifo #(
      .Depth(3),
      .FallThrough(1'b1),
      .Id(5)
  ) u_fifo_d3_ft (
      .done_o(done[4])
  );
  tb_common_fifo #(
      .Depth(4),
      .FallThrough(1'b1),
      .Id(6)
  ) u_fifo_d4_ft (
      .done_o(done[5])
  );
  tb_common_fifo #(
      .Depth(5),
      .FallThrough(1'b0),
      .Id(7)
  ) u_fifo_d5 (
      .done_o(done[6])
  );
  tb_common_fifo #(
      .Depth(7),
      .FallThrough(1'b1),
      .Id(8)
  ) u_fifo_d7_ft (
      .done_o(done[7])
  );
  tb_common_fifo #(
      .Depth(8),
      .FallThrough(1'b0),
      .Id(9)
  ) u_fifo_d8 (
      .done_o(done[8])
  );

  tb_common_skid #(.Id(10)) u_skid (.done_o(done[9]));

  tb_common_arb #(
      .NumReq(1),
      .Id(11)
  ) u_arb_1 (
      .done_o(done[10])
  );
  tb_common_arb #(
      .NumReq(3),
      .Id(12)
  ) u_arb_3 (
      .done_o(done[11])
  );
  tb_common_arb #(
      .NumReq(4),
      .Id(13)
  ) u_arb_4 (
      .done_o(done[12])
  );
  tb_common_arb #(
      .NumReq(8),
      .Id(14)
  ) u_arb_8 (
      .done_o(done[13])
  );

  // Asynchronous FIFO without PortFlags (the AXI bridges' FIFOs): cluster 500 MHz to SoC
  // 400 MHz and back, slow to fast, fast to slow.
  tb_common_cdc_fifo #(
      .Id(20),
      .SrcHalfPeriod(1.0ns),
      .DstHalfPeriod(1.25ns),
      .DstOffset(0.37ns)
  ) u_cdc_fifo_500_400 (
      .done_o(done[14])
  );
  tb_common_cdc_fifo #(
      .Id(22),
      .SrcHalfPeriod(1.25ns),
      .DstHalfPeriod(1.0ns),
      .DstOffset(0.61ns)
  ) u_cdc_fifo_400_500 (
      .done_o(done[15])
  );
  tb_common_cdc_fifo #(
      .Id(24),
      .SrcHalfPeriod(5.0ns),
      .DstHalfPeriod(0.95ns),
      .DstOffset(0.37ns)
  ) u_cdc_fifo_slow_fast (
      .done_o(done[16])
  );
  tb_common_cdc_fifo #(
      .Id(26),
      .SrcHalfPeriod(0.95ns),
      .DstHalfPeriod(6.85ns),
      .DstOffset(0.13ns)
  ) u_cdc_fifo_fast_slow (
      .done_o(done[17])
  );

  // With PortFlags (the DMA bridge's FIFOs): AW, W and AR at Depth 8 from the cluster to
  // the SoC, B (Depth 8) and R (Depth 16) with the head register back; both ratios
  // without the head register, and far-apart clocks at Depth 8 and the minimum Depth 4
  // (rate not checked at Depth 4: the pointer round trip exceeds four entries).
  tb_common_cdc_fifo #(
      .PortFlags(1'b1),
      .Id(50),
      .SrcHalfPeriod(1.0ns),
      .DstHalfPeriod(1.25ns),
      .DstOffset(0.37ns)
  ) u_cdc_fifo_port_500_400 (
      .done_o(done[30])
  );
  tb_common_cdc_fifo #(
      .PortFlags(1'b1),
      .Id(52),
      .SrcHalfPeriod(1.25ns),
      .DstHalfPeriod(1.0ns),
      .DstOffset(0.61ns)
  ) u_cdc_fifo_port_400_500 (
      .done_o(done[31])
  );
  tb_common_cdc_fifo #(
      .PortFlags(1'b1),
      .DstHeadReg(1'b1),
      .Id(54),
      .SrcHalfPeriod(1.25ns),
      .DstHalfPeriod(1.0ns),
      .DstOffset(0.29ns)
  ) u_cdc_fifo_port_head_400_500 (
      .done_o(done[32])
  );
  tb_common_cdc_fifo #(
      .Depth(16),
      .PortFlags(1'b1),
      .DstHeadReg(1'b1),
      .Id(56),
      .SrcHalfPeriod(1.25ns),
      .DstHalfPeriod(1.0ns),
      .DstOffset(0.83ns)
  ) u_cdc_fifo_port_head_d16_400_500 (
      .done_o(done[33])
  );
  tb_common_cdc_fifo #(
      .PortFlags(1'b1),
      .Id(58),
      .SrcHalfPeriod(5.0ns),
      .DstHalfPeriod(0.95ns),
      .DstOffset(0.37ns)
  ) u_cdc_fifo_port_slow_fast (
      .done_o(done[34])
  );
  tb_common_cdc_fifo #(
      .PortFlags(1'b1),
      .DstHeadReg(1'b1),
      .Id(60),
      .SrcHalfPeriod(0.95ns),
      .DstHalfPeriod(6.85ns),
      .DstOffset(0.13ns)
  ) u_cdc_fifo_port_head_fast_slow (
      .done_o(done[35])
  );
  tb_common_cdc_fifo #(
      .Depth(4),
      .PortFlags(1'b1),
      .DstHeadReg(1'b1),
      .CheckRate(1'b0),
      .Id(62),
      .SrcHalfPeriod(4.1ns),
      .DstHalfPeriod(1.05ns),
      .DstOffset(0.21ns)
  ) u_cdc_fifo_port_head_d4_slow_fast (
      .done_o(done[36])
  );
  tb_common_cdc_fifo #(
      .Depth(4),
      .PortFlags(1'b1),
      .CheckRate(1'b0),
      .Id(64),
      .SrcHalfPeriod(1.0ns),
      .DstHalfPeriod(1.25ns),
      .DstOffset(0.37ns)
  ) u_cdc_fifo_port_d4_500_400 (
      .done_o(done[37])
  );
  // The head register alone.
  tb_common_cdc_fifo #(
      .DstHeadReg(1'b1),
      .Id(66),
      .SrcHalfPeriod(1.0ns),
      .DstHalfPeriod(1.25ns),
      .DstOffset(0.53ns)
  ) u_cdc_fifo_head_500_400 (
      .done_o(done[38])
  );

  tb_common_cdc_sync #(.Id(30)) u_cdc_sync (.done_o(done[18]));

  tb_common_cdc_hs #(
      .Id(31),
      .SrcHalfPeriod(1.0ns),
      .DstHalfPeriod(1.25ns),
      .DstOffset(0.37ns)
  ) u_cdc_hs_500_400 (
      .done_o(done[19])
  );
  tb_common_cdc_hs #(
      .Id(33),
      .SrcHalfPeriod(5.0ns),
      .DstHalfPeriod(0.95ns),
      .DstOffset(0.13ns)
  ) u_cdc_hs_slow_fast (
      .done_o(done[20])
  );

  tb_common_rst_sync #(.Id(35)) u_rst_sync (.done_o(done[21]));

  tb_common_lzc #(
      .Width(32),
      .Id(36)
  ) u_lzc_32 (
      .done_o(done[22])
  );
  tb_common_lzc #(
      .Width(53),
      .Id(37)
  ) u_lzc_53 (
      .done_o(done[23])
  );
  tb_common_lzc #(
      .Width(106),
      .Id(38)
  ) u_lzc_106 (
      .done_o(done[24])
  );

  tb_common_sram_sp #(
      .Words(64),
      .Width(72),
      .Id(40)
  ) u_sram_sp_64 (
      .done_o(done[25])
  );
  tb_common_sram_sp #(
      .Words(512),
      .Width(72),
      .Id(41)
  ) u_sram_sp_512 (
      .done_o(done[26])
  );
  tb_common_sram_tp #(
      .Words(64),
      .Width(64),
      .Id(42)
  ) u_sram_tp_64 (
      .done_o(done[27])
  );

  tb_common_clk_gate #(.Id(43)) u_clk_gate (.done_o(done[28]));

  // The proof harnesses' properties as concurrent assertions under random inputs.
  tb_common_props #(.Id(44)) u_props (.done_o(done[29]));

  initial begin : proc_end
    int unsigned limit_us;
    if (!$value$plusargs("limit_us=%d", limit_us)) limit_us = 2000;
    // The tests clear done_o at time 0; wait past that before looking at it.
    #1ns;
    fork
      begin
        wait (done === '1);
      end
      begin
        #(limit_us * 1us);
        tb_fail($sformatf("timeout after %0d us, tests done %b", limit_us, done));
      end
    join_any
    disable fork;
    $display("TEST PASSED");
    $finish;
  end

endmodule
