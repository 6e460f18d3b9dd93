// test_scrub_load: progress of scrub work under continuous requester load (every bank has a
// waiting read in every cycle, so no bank cycle is ever idle). A repair queued by a
// corrected read issues within max(SCRUB_WAIT, 1) + 2 cycles of becoming pending and costs
// the bank's masters exactly three cycles (SCRUB_WAIT 4 and 0). Sweep with SCRUB_INTERVAL 16
// and SCRUB_WAIT 4: each bank loses exactly one cycle per step, 512 per sweep, consecutive
// sweep reads of a bank lie SCRUB_INTERVAL +- (SCRUB_WAIT + 2) apart, and the sweep period
// stays 512 * SCRUB_INTERVAL.
bit load_on;

task automatic load_fill();
  while (load_on) begin
    @(negedge clk);
    for (int p = 0; p < P; p++) begin
      if (pq[p].size() < 2) push(p, mk_rd(addr_of(p % B, rng_load.urange(Rows - 1, 100))));
    end
  end
endtask

task automatic load_repair(int unsigned wt);
  int unsigned a = addr_of(0, 3);
  longint g;
  int unsigned bound = ((wt == 0) ? 1 : wt) + 2;
  tcfg.scrub_wait = 16'(wt);
  write_word(a, 64'h0123);
  flip(a, code_t'(1) << 17);
  load_on = 1'b1;
  watch_steal = 1'b1;
  fork
    load_fill();
  join_none
  repeat (40) @(negedge clk);
  for (int b = 0; b < B; b++) steal_q[b].delete();
  g = cycle;
  push(0, mk_rd(a));
  while (m_last_g[a] < g) @(negedge clk);
  g = m_last_g[a];
  repeat (60) @(negedge clk);
  load_on = 1'b0;
  watch_steal = 1'b0;
  wait_quiet();
  // The row is pending from g + 3 (queued by s2 in g + 2).
  if (steal_q[0].size() != 3) begin
    fail($sformatf("wait %0d: %0d bank cycles taken for one repair", wt, steal_q[0].size()));
  end else begin
    $display("PERF tcdm_rules_repair_issue_under_load = %0d cycles after pending (wait %0d)",
             steal_q[0][0] - (g + 3), wt);
    if (steal_q[0][0] > g + 3 + bound)
      fail($sformatf("wait %0d: repair issued %0d cycles late", wt, steal_q[0][0] - (g + 3)));
    if (steal_q[0][1] != steal_q[0][0] + 1 || steal_q[0][2] != steal_q[0][0] + 2) begin
      fail("the repair's cycles are not consecutive");
    end
  end
  for (int b = 1; b < B; b++) if (steal_q[b].size() != 0) fail("cycles taken in another bank");
endtask

task automatic test_scrub_load();
  localparam int unsigned Interval = 16;
  localparam int unsigned Wt = 4;
  longint te;
  int unsigned n0;
  int unsigned worst;
  power_on_reset();
  wait_init();
  load_on = 1'b0;
  load_repair(4);
  load_repair(0);
  // Sweep under load.
  tcfg.scrub_interval = 16'(Interval);
  tcfg.scrub_wait = 16'(Wt);
  load_on = 1'b1;
  fork
    load_fill();
  join_none
  repeat (20) @(negedge clk);
  for (int b = 0; b < B; b++) steal_q[b].delete();
  watch_steal = 1'b1;
  tcfg.scrub_enable = 1'b1;
  te = cycle;
  n0 = sweeps_seen;
  while (sweeps_seen < n0 + 2 && cycle - te < 3 * Rows * Interval) @(negedge clk);
  watch_steal = 1'b0;
  tcfg.scrub_enable = 1'b0;
  load_on = 1'b0;
  scrub_quiet_from = cycle + 16;
  wait_quiet();
  if (sweeps_seen < n0 + 2) begin
    fail("no two sweeps under load");
    return;
  end
  begin
    longint p = sweep_done_cycle_q[$] - sweep_done_cycle_q[$-1];
    $display("PERF tcdm_rules_scrub_sweep_cycles_loaded = %0d (interval %0d, wait %0d)", p,
             Interval, Wt);
    if (p + Wt + 2 < Rows * Interval || p > Rows * Interval + Wt + 2)
      fail("sweep period under load");
  end
  worst = 0;
  for (int b = 0; b < B; b++) begin
    if (steal_q[b].size() < 2 * Rows || steal_q[b].size() > 2 * Rows + 2) begin
      fail($sformatf("bank %0d: %0d cycles taken for two sweeps", b, steal_q[b].size()));
    end
    if (steal_q[b].size() > 0 && steal_q[b][0] > te + Interval + Wt + 2) begin
      fail($sformatf("bank %0d: first sweep read %0d cycles after the enable", b, steal_q[b][0] - te
           ));
    end
    for (int i = 1; i < steal_q[b].size(); i++) begin
      longint dt = steal_q[b][i] - steal_q[b][i-1];
      int unsigned dev = (dt > Interval) ? dt - Interval : Interval - dt;
      if (dev > worst) worst = dev;
      if (dev > Wt + 2) fail($sformatf("bank %0d: sweep reads %0d cycles apart", b, dt));
    end
  end
  $display("PERF tcdm_rules_scrub_loaded_step_jitter = %0d cycles (bound %0d)", worst, Wt + 2);
endtask
