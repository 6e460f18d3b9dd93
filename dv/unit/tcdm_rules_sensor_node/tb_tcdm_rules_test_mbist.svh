// test_mbist: the MBIST port with the cluster idle. Raw reads of words written through the
// crossbar equal the bench's own encoding (an independent check of the encoder); read
// latency 3 cycles; one access per cycle in any mix, answers in order, a read in the cycle
// after a write to the same row returns the new word; a bank index at or beyond B writes
// nothing and reads zero; while enabled nothing is granted (a waiting request is granted in
// the cycle after the registered enable falls), the scrubber issues nothing (interval 1)
// and mbist_active is set; afterwards, words written with one or two wrong bits are
// corrected or reported by the normal path.
task automatic test_mbist();
  int unsigned wa[32];
  logic [63:0] wv[32];
  done_t d;
  longint t0;
  int unsigned n0;
  int unsigned ev;
  int unsigned r0;
  int unsigned dc0;
  power_on_reset();
  wait_init();
  for (int i = 0; i < 32; i++) begin
    wa[i] = rng_test.urange(W - 1);
    for (int j = 0; j < i; j++) if (wa[j] == wa[i]) wa[i] = (wa[i] + 1) % W;
    wv[i] = rng_test.next64();
    write_word(wa[i], wv[i], i % P);
  end
  wait_quiet(4);
  tcfg.scrub_interval = 16'd1;
  tcfg.scrub_wait = 16'd1;
  @(negedge clk);
  mb_en = 1'b1;
  tcfg.scrub_enable = 1'b1;
  scrub_lenient = 1'b1;
  @(negedge clk);
  dc0 = done_cnt[0];
  push(0, mk_rd(wa[0]));
  ev = 0;
  r0 = repairs_seen;
  fork
    begin : watch
      while (mb_en) begin
        @(posedge clk);
        ev += ecc.corr_count + ecc.uncorr_count;
      end
    end
  join_none
  // Latency of the first read.
  n0 = mb_reads_done;
  t0 = cycle + 1;
  mbist_access(1'b0, bank_of(wa[0]), row_of(wa[0]), '0);
  while (mb_reads_done == n0) @(negedge clk);
  // The falling edge after the data cycle: cycle - 1 is the cycle of mbist_rvalid_o.
  $display("PERF tcdm_rules_mbist_read_latency = %0d cycles", cycle - 1 - t0);
  if (cycle - 1 - t0 != MbistLatency) fail($sformatf("MBIST read latency %0d", cycle - 1 - t0));
  // Raw words of crossbar writes: the bench's encoding.
  for (int i = 0; i < 32; i++) begin
    n0 = mb_reads_done;
    mbist_access(1'b0, bank_of(wa[i]), row_of(wa[i]), '0);
    while (mb_reads_done == n0) @(negedge clk);
    if (mb_last_rdata !== encode(wv[i])) begin
      fail($sformatf(
           "stored code word %h of %h, bench encoding %h", mb_last_rdata, wv[i], encode(wv[i])));
    end
  end
  if (status.mbist_active !== 1'b1) fail("mbist_active not set");
  // Back-to-back mixed accesses on a few rows (the model checks every read).
  @(negedge clk);
  for (int i = 0; i < 200; i++) begin
    mb_req = 1'b1;
    mb_we = rng_test.urange(1);
    if (rng_test.urange(15) == 0) mb_bank = 8'(B + rng_test.urange(255 - B));
    else mb_bank = 8'(rng_test.urange(B - 1));
    mb_row = 9'(rng_test.urange(3));
    mb_wdata = {rng_test.urandom(), rng_test.urandom(), rng_test.urandom()};
    if (i % 7 == 6) begin
      mb_we = 1'b0;
      mb_row = 9'((rng_test.urange(1) == 0) ? mb_row : 9'(rng_test.urange(3)));
    end
    @(negedge clk);
  end
  mb_req = 1'b0;
  // A write and a read of the same row in the next cycle.
  mb_req = 1'b1;
  mb_we = 1'b1;
  mb_bank = 8'(B - 1);
  mb_row = 9'd300;
  mb_wdata = encode(64'h00c0_ffee);
  @(negedge clk);
  mb_we = 1'b0;
  @(negedge clk);
  // Words with one and two wrong bits for the normal path.
  mb_we = 1'b1;
  mb_bank = 8'(1);
  mb_row = 9'd301;
  mb_wdata = encode(64'h1) ^ (code_t'(1) << 40);
  @(negedge clk);
  mb_bank = 8'(2);
  mb_wdata = encode(64'h2) ^ (code_t'(1) << 40) ^ (code_t'(1) << 70);
  @(negedge clk);
  mb_req = 1'b0;
  repeat (20) @(negedge clk);
  if (ev != 0) fail("ECC events while MBIST was enabled (scrubber or crossbar active)");
  if (repairs_seen != r0) fail("repair while MBIST was enabled");
  if (done_cnt[0] != dc0 || req_valid[0] !== 1'b1) fail("request granted while MBIST was enabled");
  tcfg.scrub_enable = 1'b0;
  @(negedge clk);
  mb_en = 1'b0;
  t0 = cycle;
  while (!granted_q[0]) @(negedge clk);
  // granted_q is set at the edge that ends the grant cycle: this edge is in grant + 1.
  $display("PERF tcdm_rules_mbist_release_to_grant = %0d cycles", cycle - 1 - t0);
  if (cycle - 1 - t0 != 1)
    fail($sformatf("first grant %0d cycles after the enable fell", cycle - 1 - t0));
  repeat (8) @(negedge clk);
  if (status.mbist_active !== 1'b0) fail("mbist_active still set");
  wait_quiet();
  scrub_lenient = 1'b0;
  scrub_quiet_from = cycle + 4;
  repeat (4) @(negedge clk);
  do_req(1, mk_rd(addr_of(B - 1, 300)), d);
  if (d.rsp.err || d.rsp.rdata !== 64'h00c0_ffee) fail("MBIST-written word");
  do_req(1, mk_rd(addr_of(1, 301)), d);
  if (d.rsp.err || d.rsp.rdata !== 64'h1) fail("MBIST word with one wrong bit");
  do_req(1, mk_rd(addr_of(2, 301)), d);
  if (!d.rsp.err) fail("MBIST word with two wrong bits not reported");
endtask
