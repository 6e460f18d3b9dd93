// Test perf (run with +axi_d_zero_wait +tcdm_gnt=100 +tcdm_stall=0): a hart's launch read
// latency; the cluster cycles from the launch response to the done pulse of one aligned
// beat AXI-to-TCDM and one TCDM-to-AXI (both include two crossings of the CDC bridge);
// and the throughput of an aligned AXI-to-TCDM and TCDM-to-AXI copy of a quarter of the
// TCDM against a zero-wait memory: R beats per SoC cycle from the first AR to the last R
// beat, W beats per SoC cycle from the first AW to the last W beat (PERF lines). At
// edge_main the read figure must reach the requirement's 0.9.

// One transfer launched from hart 0's set; returns the launch read's latency and the
// cycles from its response to the done pulse (counted after every clock edge).
task automatic perf_single(desc_t d, output longint unsigned launch_cycles,
                           output longint unsigned done_cycles);
  longint unsigned t0;
  longint unsigned done0;
  logic [31:0] v;
  xs.delete();
  stage(0, 0, d);
  done0 = done_pulses;
  t0 = cyc;
  reg_rd(0, set_reg(0, RLaunch), v);
  launch_cycles = cyc - t0;
  t0 = cyc;
  do begin
    @(posedge clk);
    #1;
  end while (done_pulses == done0 && cyc - t0 < 10000);
  done_cycles = cyc - t0;
  xs.push_back(mk(0, d));
  xs[0].ret = v;
  begin
    acc.delete();
    account();
    wait_done();
  end
  xs.delete();
endtask

task automatic test_perf();
  longint unsigned launch_cycles;
  longint unsigned rd_done;
  longint unsigned wr_done;
  real rd_bw;
  real wr_bw;
  int unsigned len = TcdmBytes / 4;
  perf_single(desc(TcdmDst, ExtSrc, B), launch_cycles, rd_done);
  $display("PERF dma_unit_launch_cycles %0d", launch_cycles);
  perf_single(desc(ExtDst, TcdmSrc, B), launch_cycles, wr_done);
  $display("PERF dma_unit_read_beat_done_cycles %0d", rd_done);
  $display("PERF dma_unit_write_beat_done_cycles %0d", wr_done);
  agent.stats_clear();
  agent.r_beats = 0;
  agent.w_beats = 0;
  rd_beat_evts = 0;
  wr_beat_evts = 0;
  xs.push_back(mk(HostSet, desc(TcdmDst, ExtSrc + 32'h10_0000, len)));
  run_batch(1'b0, "perf read");
  rd_bw = real'(agent.r_beats) / real'(agent.r_last - agent.ar_first + 1);
  xs.delete();
  agent.stats_clear();
  agent.r_beats = 0;
  agent.w_beats = 0;
  rd_beat_evts = 0;
  wr_beat_evts = 0;
  xs.push_back(mk(HostSet, desc(ExtDst + 32'h10_0000, TcdmSrc, len)));
  run_batch(1'b0, "perf write");
  wr_bw = real'(agent.w_beats) / real'(agent.w_last - agent.aw_first + 1);
  $display("PERF dma_unit_read_beats_per_soc_cycle %0.4f", rd_bw);
  $display("PERF dma_unit_write_beats_per_soc_cycle %0.4f", wr_bw);
  if (`NJ_CFG_SEL == 0 && rd_bw < 0.9) begin
    fail($sformatf("read throughput %0.4f beats per SoC cycle, target 0.9", rd_bw));
  end
endtask
