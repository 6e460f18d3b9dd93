// test_rand: random traffic on a fixed seed from every port: reads, full and partial writes (any
// byte enables, also none), every AMO, LR and SC from the hart ports, out-of-range addresses
// (aliasing the hot words' bank and row bits, so a bank access or reservation clear by one would
// show), random gaps, over a hot set of words and the whole memory, with random master classes.
// Traffic starts during the initialization (held), the banks' merges and scrub claims hold it
// further. Stored bits are flipped at random (single, double, three-bit); with +scrub the sweep
// runs meanwhile (SCRUB_INTERVAL 32, SCRUB_WAIT 6); +resets=N resets rst_ni N times under traffic
// (words with an access in flight become unknown and are rewritten before they are read again).
// Every response, ECC event and log value is checked by the monitor; at the end every stored code
// word is read raw through MBIST and compared with the model. +cycles=N (default 6000).
bit rand_on;
int unsigned rand_hot[16];

task automatic rand_fill(int unsigned gap_max);
  int unsigned hart_ports = NumHarts * (1 + Cfg.NumStreams);
  while (rand_on) begin
    @(negedge clk);
    for (int p = 0; p < P; p++) begin
      if (pq[p].size() < 2) begin
        int unsigned sel = rng_fill.urange(99);
        int unsigned a;
        int unsigned kind;
        nj_tcdm_req_t r;
        int unsigned h = (p < hart_ports) ? p / (1 + Cfg.NumStreams) : 0;
        if (sel < 60) a = rand_hot[rng_fill.urange(15)];
        else if (sel < 97) a = rng_fill.urange(W - 1);
        else a = rand_hot[rng_fill.urange(15)] + W * rng_fill.urange((65535 / W) - 1, 1);
        kind = rng_fill.urange(99);
        if (a < W && !m_known[a]) kind = 40;
        if (p >= hart_ports && kind >= 82) kind = rng_fill.urange(81);
        if (kind < 35) r = mk_rd(a);
        else if (kind < 55) r = mk_wr(a, rng_fill.next64());
        else if (kind < 70) r = mk(a, 1'b1, 8'(rng_fill.urange(254)), rng_fill.next64());
        else if (kind < 82) begin
          r = mk(
              a,
              1'b0,
              rng_fill.urange(
                  1
              ) ? 8'hf0 : 8'h0f,
              {
                rng_fill.urandom(), rng_fill.urandom()
              },
              nj_tcdm_amo_e'(rng_fill.urange(
                  int'(TcdmAmoMaxu), int'(TcdmAmoSwap)
              )),
              0
          );
        end else if (kind < 91)
          r = mk(a, 1'b0, rng_fill.urange(1) ? 8'hf0 : 8'h0f, '0, TcdmAmoLr, h);
        else r = mk(a, 1'b0, rng_fill.urange(1) ? 8'hf0 : 8'h0f, rng_fill.next64(), TcdmAmoSc, h);
        push(p, r, nj_tcdm_src_e'(p % 5), rng_fill.urange(gap_max));
      end
    end
  end
endtask

task automatic rand_flips();
  // The initialization overwrites every row: flips start after it.
  while (!status.init_done) @(negedge clk);
  while (rand_on) begin
    int unsigned a;
    int unsigned sel;
    repeat (rng_flip.urange(40, 10)) @(negedge clk);
    a = (rng_flip.urange(1) == 0) ? rand_hot[rng_flip.urange(15)] : rng_flip.urange(W - 1);
    if (!m_known[a] || decode(m_code[a]).syndrome != 0 || !rst_n) continue;
    sel = rng_flip.urange(99);
    flip(a, (sel < 75) ? rand_mask(rng_flip, 1) : (sel < 95) ? rand_mask(rng_flip, 2) :
            rand_triple_detected(rng_flip));
  end
endtask

task automatic test_rand();
  int unsigned ncycles;
  int unsigned nresets;
  longint t_end;
  if (!$value$plusargs("cycles=%d", ncycles)) ncycles = 6000;
  if (!$value$plusargs("resets=%d", nresets)) nresets = 0;
  for (int i = 0; i < 16; i++)
    rand_hot[i] = addr_of(i % B, (i < B) ? 5 : rng_test.urange(Rows - 1));
  if ($test$plusargs("scrub")) begin
    tcfg.scrub_interval = 16'd32;
    tcfg.scrub_wait = 16'd6;
    tcfg.scrub_enable = 1'b1;
  end
  // Traffic is queued before the initialization ends.
  power_on_reset();
  rand_on = 1'b1;
  fork
    rand_fill(3);
    rand_flips();
  join_none
  t_end = cycle + ncycles;
  for (int i = 0; i < nresets; i++) begin
    wait_cycle(cycle + (t_end - cycle) / (nresets + 1 - i));
    cluster_reset(rng_test.urange(4, 1));
  end
  wait_cycle(t_end);
  rand_on = 1'b0;
  repeat (2) @(negedge clk);
  wait_quiet();
  tcfg.scrub_enable = 1'b0;
  scrub_quiet_from = cycle + 16;
  repeat (16) @(negedge clk);
  $display("PERF tcdm_rules_rand: %0d responses, %0d corrected, %0d uncorrectable, %0d repairs",
           done_total(), corr_seen, uncorr_seen, repairs_seen);
  // Every stored code word against the model, raw through MBIST, one read per cycle.
  @(negedge clk) mb_en = 1'b1;
  @(negedge clk);
  for (int a = 0; a < W; a++) begin
    mb_req = 1'b1;
    mb_we = 1'b0;
    mb_bank = 8'(bank_of(a));
    mb_row = 9'(row_of(a));
    @(negedge clk);
  end
  mb_req = 1'b0;
  repeat (5) @(negedge clk);
  mb_en = 1'b0;
  if (mb_reads_done < W) fail("MBIST readout incomplete");
endtask
