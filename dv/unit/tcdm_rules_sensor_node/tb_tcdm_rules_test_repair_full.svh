// test_repair_full: the one-entry repair queue. With the bank busy every cycle (and
// SCRUB_WAIT long), two corrected reads of one bank: the first queued row is repaired once
// the bank is idle, the second (arriving with the entry full) is dropped and found by the
// next sweep. A master write after the queuing read: the repair rereads a clean word and
// writes nothing. rst_ni empties the entry. A repair keeps the row's reservations (LR,
// repair, successful SC).
task automatic busy_bank(int unsigned b, int unsigned row, int unsigned n);
  for (int p = 2; p < P; p++) for (int i = 0; i < n; i++) push(p, mk_rd(addr_of(b, row)));
endtask

task automatic test_repair_full();
  int unsigned b = rng_test.urange(B - 1);
  int unsigned a1 = addr_of(b, 20);
  int unsigned a2 = addr_of(b, 21);
  int unsigned a4 = addr_of(b, 23);
  int unsigned a5 = addr_of(b, 24);
  int unsigned first;
  int unsigned second;
  int unsigned r0;
  int unsigned c0;
  int unsigned n0;
  done_t d0;
  done_t d1;
  done_t d;
  power_on_reset();
  wait_init();
  tcfg.scrub_wait = 16'd200;
  write_word(a1, 64'h1111);
  write_word(a2, 64'h2222);
  flip(a1, code_t'(1) << 5);
  flip(a2, code_t'(1) << 66);
  r0 = repairs_seen;
  @(negedge clk);
  busy_bank(b, 22, 30);
  push(0, mk_rd(a1));
  push(1, mk_rd(a2));
  wait_quiet();
  d0 = last_done[0];
  d1 = last_done[1];
  first = (d0.g < d1.g) ? a1 : a2;
  second = (d0.g < d1.g) ? a2 : a1;
  if (repairs_seen != r0 + 1) fail($sformatf("%0d repairs for a full queue", repairs_seen - r0));
  c0 = corr_seen;
  do_req(0, mk_rd(first), d);
  wait_quiet(8);
  if (corr_seen != c0) fail("the first queued row was not the one repaired");
  // The dropped row: found by the next sweep.
  r0 = repairs_seen;
  tcfg.scrub_interval = 16'd4;
  tcfg.scrub_wait = 16'd1;
  tcfg.scrub_enable = 1'b1;
  n0 = sweeps_seen;
  while (sweeps_seen < n0 + 1) @(negedge clk);
  tcfg.scrub_enable = 1'b0;
  scrub_quiet_from = cycle + 16;
  repeat (16) @(negedge clk);
  if (repairs_seen != r0 + 1) fail("the dropped row was not repaired by the sweep");
  if (sweep_corr_seen != 1) fail($sformatf("sweep corrected %0d words", sweep_corr_seen));
  c0 = corr_seen;
  do_req(0, mk_rd(second), d);
  wait_quiet(8);
  if (corr_seen != c0) fail("the dropped row still has its error after the sweep");
  // A master write after the queuing read: the repair writes nothing.
  tcfg.scrub_wait = 16'd200;
  write_word(a4, 64'h4444);
  flip(a4, code_t'(1) << 40);
  r0 = repairs_seen;
  @(negedge clk);
  busy_bank(b, 22, 30);
  push(0, mk_rd(a4));
  push(0, mk_wr(a4, 64'h4545));
  wait_quiet();
  if (repairs_seen != r0) fail("a repair wrote after a newer master write");
  do_req(0, mk_rd(a4), d);
  if (d.rsp.rdata !== 64'h4545) fail("master write lost");
  // rst_ni empties the entry: a row queued while the bank is busy is not repaired.
  write_word(a4, 64'h4646);
  flip(a4, code_t'(1) << 41);
  r0 = repairs_seen;
  @(negedge clk);
  busy_bank(b, 22, 10);
  begin
    longint t0 = cycle;
    push(0, mk_rd(a4));
    while (m_last_g[a4] < t0) @(negedge clk);
  end
  repeat (4) @(negedge clk);
  cluster_reset(2);
  wait_quiet();
  if (repairs_seen != r0) fail("a repair queued before rst_ni was written");
  c0 = corr_seen;
  do_req(0, mk_rd(a4), d);
  wait_quiet(8);
  if (corr_seen != c0 + 1) fail("the row queued before rst_ni lost its error");
  // A repair keeps the reservation.
  write_word(a5, 64'h5555);
  flip(a5, code_t'(1) << 1);
  r0 = repairs_seen;
  do_req(0, mk(a5, 1'b0, 8'hf0, '0, TcdmAmoLr, 1), d);
  wait_quiet();
  if (repairs_seen != r0 + 1) fail("corrected LR: no repair");
  do_req(0, mk(a5, 1'b0, 8'hf0, 64'h0000_0066_0000_0000, TcdmAmoSc, 1), d);
  if (d.rsp.sc_fail) fail("SC failed after a repair of its row");
  do_req(0, mk_rd(a5), d);
  if (d.rsp.rdata !== 64'h0000_0066_0000_5555) fail("SC result after the repair");
endtask
