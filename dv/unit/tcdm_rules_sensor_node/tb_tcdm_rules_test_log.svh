// test_log: the ECC log (registers chapter) fed by ecc_o: first and last error, multiple,
// the overflow rule (a third error replacing a LAST equal to FIRST loses nothing; one
// replacing a LAST that differs sets it), two banks in one cycle (lowest bank logged, both
// counted, overflow), independent clears, and a clear in the cycle the log takes an event
// (the event becomes the first) or in the next one (the event is cleared). Two banks in one
// cycle are two errors, so multiple is set (the registers chapter: "multiple: at least two").
task automatic log_expect(string what, bit v, bit mu, bit ov, int unsigned fa, nj_tcdm_src_e fs,
                          int unsigned la, nj_tcdm_src_e ls);
  if (log_valid !== v || log_multiple !== mu || log_overflow !== ov) begin
    fail($sformatf(
         "%s: valid %b multiple %b overflow %b, expected %b %b %b",
         what,
         log_valid,
         log_multiple,
         log_overflow,
         v,
         mu,
         ov
         ));
  end
  if (v && (log_first_addr != fa || log_first_src != fs || log_last_addr != la ||
            log_last_src != ls)) begin
    fail($sformatf(
         "%s: first %0d/%0d last %0d/%0d, expected %0d/%0d %0d/%0d",
         what,
         log_first_addr,
         log_first_src,
         log_last_addr,
         log_last_src,
         fa,
         fs,
         la,
         ls
         ));
  end
  if (!v && (log_first_addr != 0 || log_last_addr != 0 || log_first_syn != 0)) begin
    fail($sformatf("%s: log entries not zero while not valid", what));
  end
endtask

task automatic test_log();
  done_t d;
  int unsigned a[6];
  int unsigned u0;
  power_on_reset();
  wait_init();
  // Bad words in banks 1, 2, 3, 0, 2 and 4.
  a[0] = addr_of(1, 10);
  a[1] = addr_of(2, 11);
  a[2] = addr_of(3, 12);
  a[3] = addr_of(0, 13);
  a[4] = addr_of(2, 14);
  a[5] = addr_of(4, 15);
  for (int i = 0; i < 6; i++) begin
    write_word(a[i], rng_test.next64());
    flip(a[i], rand_mask(rng_test, 2));
  end
  log_expect("after reset", 0, 0, 0, 0, TcdmSrcCore, 0, TcdmSrcCore);
  do_req(0, mk_rd(a[0]), d, TcdmSrcCore);
  wait_quiet(4);
  log_expect("first error", 1, 0, 0, a[0], TcdmSrcCore, a[0], TcdmSrcCore);
  do_req(0, mk_rd(a[0]), d, TcdmSrcCore);
  wait_quiet(4);
  log_expect("same error again", 1, 1, 0, a[0], TcdmSrcCore, a[0], TcdmSrcCore);
  do_req(1, mk_rd(a[1]), d, TcdmSrcDma);
  wait_quiet(4);
  log_expect("third, LAST equal to FIRST", 1, 1, 0, a[0], TcdmSrcCore, a[1], TcdmSrcDma);
  do_req(2, mk_rd(a[2]), d, TcdmSrcStream);
  wait_quiet(4);
  log_expect("fourth, LAST differs", 1, 1, 1, a[0], TcdmSrcCore, a[2], TcdmSrcStream);
  if (log_uncorr_count != 4) fail($sformatf("ECC_UNCORR_COUNT %0d", log_uncorr_count));
  // Counts clear alone keeps the log; log clear alone keeps the counts.
  pulse_clear(1, 0);
  repeat (2) @(negedge clk);
  if (log_uncorr_count != 0) fail("counts clear");
  log_expect("after counts clear", 1, 1, 1, a[0], TcdmSrcCore, a[2], TcdmSrcStream);
  do_req(0, mk_rd(a[0]), d);
  wait_quiet(4);
  pulse_clear(0, 1);
  repeat (2) @(negedge clk);
  if (log_uncorr_count != 1) fail("log clear changed the counts");
  log_expect("after log clear", 0, 0, 0, 0, TcdmSrcCore, 0, TcdmSrcCore);
  // Two banks in one cycle: both counted, the lowest bank logged, overflow.
  u0 = log_uncorr_count;
  @(negedge clk);
  push(0, mk_rd(a[4]), TcdmSrcHost);
  push(1, mk_rd(a[3]), TcdmSrcFetch);
  wait_quiet(4);
  if (log_uncorr_count != u0 + 2) fail("two banks in one cycle: count");
  log_expect("two banks in one cycle", 1, 1, 1, a[3],
             TcdmSrcFetch, a[3], TcdmSrcFetch);
  // A clear in the cycle the log takes the event (ecc_o in g + 4, log input in g + 5).
  pulse_clear(0, 1);
  wait_quiet(4);
  do_req(3, mk_rd(a[5]), d, TcdmSrcStream);
  wait_cycle(d.g + 5);
  clr_log = 1'b1;
  @(negedge clk) clr_log = 1'b0;
  wait_quiet(4);
  log_expect("clear with the event", 1, 0, 0, a[5], TcdmSrcStream, a[5], TcdmSrcStream);
  // A clear one cycle later removes it.
  do_req(3, mk_rd(a[1]), d, TcdmSrcHost);
  wait_cycle(d.g + 6);
  clr_log = 1'b1;
  @(negedge clk) clr_log = 1'b0;
  wait_quiet(4);
  log_expect("clear after the event", 0, 0, 0, 0, TcdmSrcCore, 0, TcdmSrcCore);
endtask
