// Tests of tb_ctrl for the registers beside the TCDM and the other units, written from the
// registers chapter: QCH_TIMEOUT and qch_timeout_o, mtime_o, TCDM_STATUS and INJ_STATUS,
// the scrubber and injection registers on tcdm_cfg_o (arm and disarm as single pulses), the
// GATED counter, and the ECC log: saturating counts, first and last uncorrectable
// error with master class and bank, multiple and overflow (a third error, two banks in one
// cycle), the clear semantics (an event in the clear cycle is counted and logged after the
// clear, none lost and none counted twice) and the error interrupt. Included by tb_ctrl.

localparam logic [11:0] RegTcdmStatus = 12'h058;
localparam logic [11:0] RegQchTimeout = 12'h060;
localparam logic [11:0] RegEccCorrCount = 12'h800;
localparam logic [11:0] RegEccUncorrCount = 12'h804;
localparam logic [11:0] RegEccStatus = 12'h808;
localparam logic [11:0] RegEccClear = 12'h80c;
localparam logic [11:0] RegEccFirstAddr = 12'h810;
localparam logic [11:0] RegEccFirstInfo = 12'h814;
localparam logic [11:0] RegEccLastAddr = 12'h818;
localparam logic [11:0] RegEccLastInfo = 12'h81c;
localparam logic [11:0] RegScrubCtrl = 12'h900;
localparam logic [11:0] RegScrubInterval = 12'h904;
localparam logic [11:0] RegScrubWait = 12'h908;
localparam logic [11:0] RegScrubSweeps = 12'h90c;
localparam logic [11:0] RegScrubRepairs = 12'h910;
localparam logic [11:0] RegInjBank = 12'ha00;
localparam logic [11:0] RegInjDataLo = 12'ha04;
localparam logic [11:0] RegInjDataHi = 12'ha08;
localparam logic [11:0] RegInjCheck = 12'ha0c;
localparam logic [11:0] RegInjCtrl = 12'ha10;
localparam logic [11:0] RegInjStatus = 12'ha14;

int unsigned arm_pulses;
int unsigned disarm_pulses;

always @(posedge clk) begin : proc_count_pulses
  if (rst_n && tcdm_cfg.inj_arm) arm_pulses++;
  if (rst_n && tcdm_cfg.inj_disarm) disarm_pulses++;
end

// One uncorrectable event in the next cycle (bench drives at the falling edge).
task automatic ecc_uncorr_event(logic [15:0] addr, logic [7:0] syn, nj_tcdm_src_e src,
                                int unsigned banks = 1);
  @(negedge clk);
  tcdm_ecc = '0;
  tcdm_ecc.uncorr_count = 6'(banks);
  tcdm_ecc.uncorr_valid = 1'b1;
  tcdm_ecc.uncorr_addr = addr;
  tcdm_ecc.uncorr_syndrome = syn;
  tcdm_ecc.uncorr_src = src;
  @(negedge clk);
  tcdm_ecc = '0;
  repeat (3) @(posedge clk);
endtask

task automatic test_tcdm_regs();
  logic [31:0] d;
  // Q-channel timeout and mtime.
  hexpect(RegQchTimeout, 32'd256);
  expect_eq("qch_timeout_o reset", 32'(qch_timeout), 32'd256);
  hwr(RegQchTimeout, 32'h0001_1234);
  hexpect(RegQchTimeout, 32'h0000_1234);
  expect_eq("qch_timeout_o", 32'(qch_timeout), 32'h1234);
  hwr(RegQchTimeout, 32'd256);
  // mtime_i is registered once: mtime_o and MTIME show it from the next cycle.
  @(negedge clk) mtime_in = 64'h0123_4567_89ab_cdef;
  @(negedge clk);
  if (mtime !== 64'h0123_4567_89ab_cdef) fail("mtime_o does not follow mtime_i after a cycle");
  hexpect(RegMtimeLo, 32'h89ab_cdef);
  hexpect(RegMtimeHi, 32'h0123_4567);
  @(negedge clk) mtime_in = mtime_in + 64'd2;
  repeat (3) @(posedge clk);
  hrd(RegMtimeLo, d);
  expect_eq("mtime_o matches MTIME_LO", mtime[31:0], d);
  expect_eq("MTIME_LO after two increments", d, 32'h89ab_cdf1);
  @(negedge clk) mtime_in = '0;
  // TCDM status and injection state.
  @(negedge clk) tcdm_status = '{init_done: 1'b1, mbist_active: 1'b0, inj_armed: 1'b1,
                                 sweep_done: 1'b0, repairs: '0};
  repeat (3) @(posedge clk);
  hexpect(RegTcdmStatus, 32'h1);
  hexpect(RegInjStatus, 32'h1);
  @(negedge clk) tcdm_status.mbist_active = 1'b1;
  @(negedge clk) tcdm_status.inj_armed = 1'b0;
  repeat (3) @(posedge clk);
  hexpect(RegTcdmStatus, 32'h3);
  hexpect(RegInjStatus, 32'h0);
  // Scrubber counters.
  for (int i = 0; i < 3; i++) begin
    @(negedge clk);
    tcdm_status.sweep_done = 1'b1;
    tcdm_status.repairs = 6'(i + 2);
    @(negedge clk);
    tcdm_status.sweep_done = 1'b0;
    tcdm_status.repairs = '0;
  end
  repeat (3) @(posedge clk);
  hexpect(RegScrubSweeps, 32'd3);
  hexpect(RegScrubRepairs, 32'd9);
  tcdm_status = '0;
  // Scrubber and injection registers on tcdm_cfg_o.
  hexpect(RegScrubCtrl, 32'h0);
  hexpect(RegScrubInterval, 32'd256);
  hexpect(RegScrubWait, 32'd64);
  expect_eq("scrub_interval reset", 32'(tcdm_cfg.scrub_interval), 32'd256);
  expect_eq("scrub_wait reset", 32'(tcdm_cfg.scrub_wait), 32'd64);
  hwr(RegScrubCtrl, 32'h1);
  hwr(RegScrubInterval, 32'd40);
  hwr(RegScrubWait, 32'd7);
  expect_eq("scrub_enable", 32'(tcdm_cfg.scrub_enable), 32'd1);
  expect_eq("scrub_interval", 32'(tcdm_cfg.scrub_interval), 32'd40);
  expect_eq("scrub_wait", 32'(tcdm_cfg.scrub_wait), 32'd7);
  hwr(RegInjBank, 32'h0000_0013);
  hwr(RegInjDataLo, 32'h8000_0001);
  hwr(RegInjDataHi, 32'h0000_0100);
  hwr(RegInjCheck, 32'h0000_0082);
  expect_eq("inj_bank", 32'(tcdm_cfg.inj_bank), 32'h13);
  if (tcdm_cfg.inj_mask !== 72'h82_0000_0100_8000_0001) fail("inj_mask");
  hexpect(RegInjCtrl, 32'h0);
  arm_pulses = 0;
  disarm_pulses = 0;
  hwr(RegInjCtrl, 32'h1);
  hwr(RegInjCtrl, 32'h2);
  repeat (3) @(posedge clk);
  expect_eq("arm pulses", arm_pulses, 1);
  expect_eq("disarm pulses", disarm_pulses, 1);
  hwr(RegScrubCtrl, 32'h0);
  hwr(RegScrubInterval, 32'd256);
  hwr(RegScrubWait, 32'd64);
endtask

task automatic test_gated_counter();
  int unsigned n;
  logic [31:0] lo;
  hwr(RegPerfCtrl, 32'h3);
  repeat (4) @(posedge clk);
  n = 0;
  for (int c = 0; c < 200; c++) begin
    @(negedge clk);
    perf[5].cycle_gated = $urandom_range(1);
    n += perf[5].cycle_gated;
  end
  @(negedge clk) perf[5] = '0;
  repeat (5) @(posedge clk);
  hwr(RegPerfCtrl, 32'h5);
  hrd(RegPerfCore + 12'h140 + 12'h38, lo);
  expect_eq("PERF_CORE[5].GATED", lo, n);
endtask

task automatic test_ecc_log();
  logic [31:0] d;
  logic [31:0] first;
  logic [31:0] last;
  int unsigned n_corr;
  hwr(RegEccClear, 32'h3);
  hwr(RegIrqEnable, 32'h4);
  hwr(RegIrqClear, 32'h7);
  hexpect(RegEccStatus, 32'h0);
  hexpect(RegEccUncorrCount, 32'h0);
  // Corrected events are counted (several banks per cycle).
  n_corr = 0;
  for (int c = 0; c < 50; c++) begin
    @(negedge clk);
    tcdm_ecc = '0;
    tcdm_ecc.corr_count = 6'($urandom_range(32));
    n_corr += tcdm_ecc.corr_count;
  end
  @(negedge clk) tcdm_ecc = '0;
  repeat (3) @(posedge clk);
  hexpect(RegEccCorrCount, n_corr);
  hexpect(RegEccStatus, 32'h0);
  if (irq_err) fail("irq_err_o after corrected errors only");
  // First error: first and last describe it, the host error interrupt rises.
  ecc_uncorr_event(16'h1234, 8'h5a, TcdmSrcStream);
  hexpect(RegEccStatus, 32'h1);
  hexpect(RegEccFirstAddr, 32'h1234 << 3);
  hexpect(RegEccFirstInfo, 32'h0014_015a);  // bank 0x1234 % 32 = 20, source 1
  hexpect(RegEccLastAddr, 32'h1234 << 3);
  hexpect(RegEccLastInfo, 32'h0014_015a);
  if (!irq_err) fail("irq_err_o did not rise on an uncorrectable error");
  // Second: multiple, last replaced, first kept; third: overflow.
  ecc_uncorr_event(16'h0101, 8'h33, TcdmSrcHost);
  hexpect(RegEccStatus, 32'h3);
  hexpect(RegEccFirstAddr, 32'h1234 << 3);
  hexpect(RegEccLastAddr, 32'h0101 << 3);
  hexpect(RegEccLastInfo, 32'h0001_0333);
  ecc_uncorr_event(16'h0222, 8'h44, TcdmSrcScrub);
  hexpect(RegEccStatus, 32'h7);
  hexpect(RegEccFirstAddr, 32'h1234 << 3);
  hexpect(RegEccLastInfo, 32'h0002_0544);
  hexpect(RegEccUncorrCount, 32'd3);
  // Clearing the counts keeps the log, clearing the log keeps the counts.
  hwr(RegEccClear, 32'h1);
  hexpect(RegEccUncorrCount, 32'd0);
  hexpect(RegEccCorrCount, 32'd0);
  hexpect(RegEccStatus, 32'h7);
  hwr(RegEccClear, 32'h2);
  hexpect(RegEccStatus, 32'h0);
  hexpect(RegEccFirstAddr, 32'h0);
  hexpect(RegEccLastInfo, 32'h0);
  // Two banks in one cycle: logged once, counted twice, multiple (two errors) and overflow.
  ecc_uncorr_event(16'h0040, 8'h11, TcdmSrcDma, 2);
  hexpect(RegEccStatus, 32'h7);
  hexpect(RegEccUncorrCount, 32'd2);
  hexpect(RegEccFirstInfo, 32'h0000_0211);
  // Saturation: the corrected count is preset near 2**32 through the hierarchy, then events
  // push it past the limit. A ports-only build (a netlist in place of nj_ctrl) has no such
  // hierarchy; it runs this test only at sensor_node, where the ECC log test is not run.
  @(negedge clk);
`ifndef NJ_TB_PORTS_ONLY
  force u_ctrl.u_ecc.corr_count_q = 32'hffff_fff0;
  @(negedge clk);
  release u_ctrl.u_ecc.corr_count_q;
`else
  fail("ECC counter saturation needs nj_ctrl's hierarchy");
`endif
  for (int c = 0; c < 4; c++) begin
    @(negedge clk);
    tcdm_ecc = '0;
    tcdm_ecc.corr_count = 6'd7;
  end
  @(negedge clk) tcdm_ecc = '0;
  repeat (3) @(posedge clk);
  hexpect(RegEccCorrCount, 32'hffff_ffff);
  hwr(RegEccClear, 32'h1);
  hexpect(RegEccCorrCount, 32'h0);
  // Clear under a stream of events, one per cycle with the cycle number as address: the
  // event of the clear cycle becomes the first one, and every later one is counted once.
  fork
    begin
      for (int c = 0; c < 40; c++) begin
        @(negedge clk);
        tcdm_ecc = '0;
        tcdm_ecc.uncorr_count = 6'd1;
        tcdm_ecc.uncorr_valid = 1'b1;
        tcdm_ecc.uncorr_addr = 16'(16'h100 + c);
        tcdm_ecc.uncorr_src = TcdmSrcCore;
      end
      @(negedge clk) tcdm_ecc = '0;
    end
    begin
      repeat (10) @(posedge clk);
      hwr(RegEccClear, 32'h3);
    end
  join
  repeat (3) @(posedge clk);
  hrd(RegEccFirstAddr, first);
  hrd(RegEccLastAddr, last);
  hrd(RegEccUncorrCount, d);
  expect_eq("last event after a clear under traffic", last, (16'h100 + 39) << 3);
  if ((first <= (16'h100 << 3)) || (first > last)) fail("first event after the clear");
  expect_eq("count after a clear under traffic", d, ((last - first) >> 3) + 1);
  hexpect(RegEccStatus, 32'h7);
  hwr(RegEccClear, 32'h3);
  hwr(RegIrqClear, 32'h4);
  hwr(RegIrqEnable, 32'h0);
endtask
