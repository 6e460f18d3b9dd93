// test_scrub: the background sweep on an idle TCDM, SCRUB_INTERVAL 8 and SCRUB_WAIT 4. One
// single-bit error per bank, a double and a three-bit error: the first sweep repairs every
// single-bit error (one repair write each, the stored code words then equal the bench's
// encoding of the data, read raw through MBIST) and reports the two uncorrectable words
// with class 5 and their addresses; sweeps complete every 512 * SCRUB_INTERVAL cycles;
// disabling keeps the sweep pointers (the sweep after a re-enable completes after the
// remaining rows only); rst_ni returns them to row 0; SCRUB_INTERVAL 0 counts as 1; the step
// timer stops while MBIST holds the TCDM.
task automatic test_scrub();
  localparam int unsigned Interval = 8;
  int unsigned sa[B];
  logic [63:0] sv[B];
  int unsigned bad2;
  int unsigned bad3;
  int unsigned r0;
  longint te;
  longint t1;
  longint t2;
  longint t3;
  int unsigned n0;
  code_t c;
  power_on_reset();
  wait_init();
  for (int b = 0; b < B; b++) begin
    sa[b] = addr_of(b, rng_test.urange(Rows - 1));
    sv[b] = rng_test.next64();
    write_word(sa[b], sv[b], b % P);
    flip(sa[b], code_t'(1) << rng_test.urange(71));
  end
  // The bad words stay off row 0: the next sweep reads row 0 in the cycle the first one
  // completes, which the count of the first sweep's reports below would include.
  bad2 = addr_of(1, (row_of(sa[1]) + 7) % (Rows - 1) + 1);
  bad3 = addr_of(2, (row_of(sa[2]) + 9) % (Rows - 1) + 1);
  flip(bad2, rand_mask(rng_test, 2));
  flip(bad3, rand_triple_detected(rng_test));
  r0 = repairs_seen;
  // The interval is written before the enable, as software does (SCRUB_INTERVAL, then
  // SCRUB_CTRL).
  @(negedge clk);
  tcfg.scrub_interval = 16'(Interval);
  tcfg.scrub_wait = 16'd4;
  repeat (2) @(negedge clk);
  tcfg.scrub_enable = 1'b1;
  te = cycle;
  n0 = sweeps_seen;
  while (sweeps_seen == n0 && cycle - te < 2 * Rows * Interval) @(negedge clk);
  t1 = sweep_done_cycle_q[$];
  $display("PERF tcdm_rules_scrub_first_sweep_cycles = %0d (interval %0d, from the enable)",
           t1 - te, Interval);
  if (t1 - te > Rows * Interval + Interval + 12) fail("first sweep too late");
  repeat (12) @(negedge clk);
  if (repairs_seen - r0 != B) fail($sformatf("sweep repaired %0d of %0d", repairs_seen - r0, B));
  if (sweep_corr_seen != B) fail($sformatf("sweep corrected %0d of %0d", sweep_corr_seen, B));
  if (sweep_uncorr_seen != 2)
    fail($sformatf("sweep reported %0d uncorrectable", sweep_uncorr_seen));
  if (sweep_uncorr_addr_q.size() != 2 ||
      !((sweep_uncorr_addr_q[0] == bad2 && sweep_uncorr_addr_q[1] == bad3) ||
        (sweep_uncorr_addr_q[0] == bad3 && sweep_uncorr_addr_q[1] == bad2))) begin
    fail("uncorrectable sweep reads not reported with class 5 and their addresses");
  end
  // The next sweep, 512 * SCRUB_INTERVAL later; the bad words are reported again.
  n0 = sweeps_seen;
  while (sweeps_seen == n0) @(negedge clk);
  t2 = sweep_done_cycle_q[$];
  $display("PERF tcdm_rules_scrub_sweep_cycles = %0d (interval %0d, between two sweeps)", t2 - t1,
           Interval);
  if (t2 - t1 != Rows * Interval) fail($sformatf("sweep period %0d", t2 - t1));
  if (sweep_uncorr_seen != 4) fail("second sweep: uncorrectable words not reported again");
  if (repairs_seen - r0 != B) fail("second sweep repaired again");
  // Disable after 100 steps, wait, re-enable: the pointers kept their rows.
  wait_cycle(t2 + 100 * Interval + Interval / 2);
  tcfg.scrub_enable = 1'b0;
  repeat (50) @(negedge clk);
  tcfg.scrub_enable = 1'b1;
  te = cycle;
  n0 = sweeps_seen;
  while (sweeps_seen == n0 && cycle - te < 2 * Rows * Interval) @(negedge clk);
  t3 = sweep_done_cycle_q[$];
  $display("PERF tcdm_rules_scrub_resume_sweep_cycles = %0d (after 100 of 512 steps)", t3 - te);
  if ((t3 - te < (Rows - 102) * Interval) || (t3 - te > (Rows - 99) * Interval + 12)) begin
    fail($sformatf("sweep after a re-enable took %0d cycles: pointers not kept", t3 - te));
  end
  // rst_ni returns the pointers to row 0: after 100 steps and a reset, a full sweep.
  wait_cycle(t3 + 100 * Interval + Interval / 2);
  tcfg.scrub_enable = 1'b0;
  cluster_reset(2);
  repeat (4) @(negedge clk);
  tcfg.scrub_enable = 1'b1;
  te = cycle;
  n0 = sweeps_seen;
  while (sweeps_seen == n0 && cycle - te < 2 * Rows * Interval) @(negedge clk);
  $display("PERF tcdm_rules_scrub_sweep_after_rst_ni_cycles = %0d", sweep_done_cycle_q[$] - te);
  if ((sweep_done_cycle_q[$] - te < (Rows - 1) * Interval) ||
      (sweep_done_cycle_q[$] - te > Rows * Interval + 12)) begin
    fail("sweep after rst_ni: pointers not back at row 0");
  end
  // SCRUB_INTERVAL 0 counts as 1: a sweep every 512 cycles.
  tcfg.scrub_interval = 16'd0;
  n0 = sweeps_seen;
  while (sweeps_seen < n0 + 2) @(negedge clk);
  $display("PERF tcdm_rules_scrub_sweep_cycles_interval0 = %0d",
           sweep_done_cycle_q[$] - sweep_done_cycle_q[$-1]);
  if (sweep_done_cycle_q[$] - sweep_done_cycle_q[$-1] != Rows) fail("interval 0 sweep period");
  // The step timer does not run while MBIST holds the TCDM: 100 enabled cycles in a sweep
  // lengthen it by 100.
  tcfg.scrub_interval = 16'(Interval);
  n0 = sweeps_seen;
  while (sweeps_seen < n0 + 1) @(negedge clk);
  wait_cycle(sweep_done_cycle_q[$] + 1000 + Interval / 2);
  mb_en = 1'b1;
  repeat (100) @(negedge clk);
  mb_en = 1'b0;
  while (sweeps_seen < n0 + 2) @(negedge clk);
  $display("PERF tcdm_rules_scrub_sweep_cycles_mbist_100 = %0d",
           sweep_done_cycle_q[$] - sweep_done_cycle_q[$-1]);
  if (sweep_done_cycle_q[$] - sweep_done_cycle_q[$-1] != Rows * Interval + 100) begin
    fail("the step timer ran while MBIST held the TCDM");
  end
  tcfg.scrub_enable = 1'b0;
  scrub_quiet_from = cycle + 16;
  repeat (16) @(negedge clk);
  for (int b = 0; b < B; b++) begin
    mbist_peek(sa[b], c);
    if (c !== encode(sv[b])) fail($sformatf("bank %0d: stored %h after the sweep", b, c));
  end
endtask
