// test_inj: error injection through cfg_i (INJ_BANK, masks, arm, disarm) and
// status_o.inj_armed. Each injection is verified in the stored code word, read raw through
// MBIST against the bench's encoding XOR the mask. Taken by: a full write (one data bit, one
// check bit, two bits), the s3 write of a partial write, of a successful SC and of an AMO.
// Not taken by: reads, LR, a failed SC, a partial write to an uncorrectable word (no write),
// a write to another bank, any bank for an index at or beyond B, repair writes, MBIST
// writes, the initialization. The mask is the one at the write; disarm; arm and disarm
// together arm; rst_ni disarms; the arm's first cycle: a full write granted in the arm
// pulse's cycle takes it (s1 one cycle later), one granted a cycle earlier does not; a
// merge granted two cycles before the pulse takes it (s3 after it), three cycles before
// does not. The monitor checks inj_armed every cycle (high from the cycle after the arm
// pulse, low from the cycle after the injected write).
int unsigned ib;

task automatic arm_inj(int unsigned bank, code_t mask);
  @(negedge clk);
  tcfg.inj_bank = 8'(bank);
  tcfg.inj_mask = mask;
  pulse_arm(1'b1, 1'b0);
  @(negedge clk);
  if (!status.inj_armed) fail("not armed two cycles after the arm");
endtask

task automatic expect_raw(int unsigned a, code_t exp, string what);
  code_t c;
  mbist_peek(a, c);
  if (c !== exp) fail($sformatf("%s: stored %h, expected %h", what, c, exp));
endtask

task automatic expect_armed(bit v, string what);
  repeat (3) @(negedge clk);
  if (status.inj_armed !== v)
    fail($sformatf("%s: inj_armed %b, expected %b", what, status.inj_armed, v));
endtask

task automatic test_inj();
  done_t d;
  int unsigned a;
  logic [63:0] v;
  logic [63:0] w;
  code_t m;
  ib = 3 % B;
  // Armed during the initialization: its writes do not take it.
  power_on_reset();
  repeat (10) @(negedge clk);
  arm_inj(ib, code_t'(1) << 1);
  wait_init();
  expect_armed(1'b1, "after the initialization");
  for (int r = 0; r < Rows; r++) push(r % P, mk_rd(addr_of(ib, r)));
  wait_quiet();
  expect_armed(1'b1, "after reads and the initialization");
  if (corr_seen != 0) fail("the initialization took the injection");
  // Full write, one data bit.
  a = addr_of(ib, 30);
  v = rng_test.next64();
  write_word(a, v);
  expect_armed(1'b0, "after the injected write");
  expect_raw(a, encode(v) ^ (code_t'(1) << 1), "full write, data bit 1");
  // Full write, one check bit; then two bits.
  for (int k = 0; k < 3; k++) begin
    code_t mk_mask = (k == 0) ? code_t'(1) << 69 : (k == 1) ? (code_t'(1) << 5 |
                      code_t'(1) << 60) : (code_t'(1) << 64 | code_t'(1) << 71);
    a = addr_of(ib, 31 + k);
    v = rng_test.next64();
    arm_inj(ib, mk_mask);
    write_word(a, v);
    expect_raw(a, encode(v) ^ mk_mask, "full write");
    do_req(1, mk_rd(a), d);
    if (k == 0 && (d.rsp.err || d.rsp.rdata !== v)) fail("injected check bit not corrected");
    if (k > 0 && (!d.rsp.err || d.rsp.rdata !== (v ^ mk_mask[63:0]))) begin
      fail("injected double error not reported");
    end
    write_word(a, v);
    do_req(1, mk_rd(a), d);
    if (d.rsp.err || d.rsp.rdata !== v) fail("full write did not heal the injected word");
  end
  // Partial write, successful SC, AMO: the s3 write takes it.
  a = addr_of(ib, 40);
  v = rng_test.next64();
  w = rng_test.next64();
  write_word(a, v);
  m = code_t'(1) << 7 | code_t'(1) << 8;
  arm_inj(ib, m);
  do_req(0, mk(a, 1'b1, 8'h0f, w), d);
  expect_armed(1'b0, "after the partial write");
  expect_raw(a, encode(merge_bytes(v, w, 8'h0f)) ^ m, "partial write");
  a = addr_of(ib, 41);
  write_word(a, v);
  do_req(0, mk(a, 1'b0, 8'hf0, '0, TcdmAmoLr, 1), d);
  m = code_t'(1) << 50;
  arm_inj(ib, m);
  do_req(0, mk(a, 1'b0, 8'hf0, w, TcdmAmoSc, 1), d);
  if (d.rsp.sc_fail) fail("SC failed");
  expect_raw(a, encode(amo_result(TcdmAmoSc, v, w, 8'hf0)) ^ m, "successful SC");
  a = addr_of(ib, 42);
  write_word(a, v);
  m = code_t'(1) << 65;
  arm_inj(ib, m);
  do_req(0, mk(a, 1'b0, 8'h0f, w, TcdmAmoAdd, 0), d);
  expect_raw(a, encode(amo_result(TcdmAmoAdd, v, w, 8'h0f)) ^ m, "AMO");
  // Not taken: a failed SC, a partial write to an uncorrectable word, reads, LR.
  a = addr_of(ib, 43);
  write_word(a, v);
  write_word(addr_of(ib, 44), v);
  m = code_t'(1) << 9;
  arm_inj(ib, m);
  do_req(0, mk(a, 1'b0, 8'h0f, w, TcdmAmoSc, 1), d);
  if (!d.rsp.sc_fail) fail("SC without a reservation succeeded");
  do_req(0, mk_rd(a), d);
  do_req(0, mk(a, 1'b0, 8'h0f, '0, TcdmAmoLr, 0), d);
  expect_armed(1'b1, "after a failed SC, a read and an LR");
  a = addr_of(ib, 44);
  flip(a, code_t'(1) << 2 | code_t'(1) << 3);
  do_req(0, mk(a, 1'b1, 8'hf0, w), d);
  if (!d.rsp.err) fail("partial write to a bad word without err");
  expect_armed(1'b1, "after a partial write to a bad word");
  write_word(a, w);
  expect_raw(a, encode(w) ^ m, "full write after the skipped ones");
  write_word(a, w);
  // Another bank; indices at or beyond B.
  arm_inj((ib + 1) % B, code_t'(1) << 11);
  write_word(addr_of(ib, 45), v);
  expect_armed(1'b1, "after a write to another bank");
  for (int k = 0; k < 2; k++) begin
    arm_inj((k == 0) ? B : 255, code_t'(1) << 11);
    for (int b = 0; b < B; b++) write_word(addr_of(b, 46), v, b % P);
    expect_armed(1'b1, "bank index beyond B");
  end
  expect_raw(addr_of(0, 46), encode(v), "bank index beyond B");
  expect_raw(addr_of(B - 1, 46), encode(v), "bank index beyond B");
  pulse_arm(1'b0, 1'b1);
  expect_armed(1'b0, "after the disarm");
  // Arm and disarm together arm.
  tcfg.inj_bank = 8'(ib);
  pulse_arm(1'b1, 1'b1);
  expect_armed(1'b1, "arm with disarm");
  pulse_arm(1'b0, 1'b1);
  write_word(addr_of(ib, 47), v);
  expect_raw(addr_of(ib, 47), encode(v), "write after the disarm");
  // The mask is read at the write.
  a = addr_of(ib, 48);
  arm_inj(ib, code_t'(1) << 20);
  @(negedge clk) tcfg.inj_mask = code_t'(1) << 21;
  write_word(a, v);
  expect_raw(a, encode(v) ^ (code_t'(1) << 21), "mask changed after the arm");
  write_word(a, v);
  // Repair writes do not take it.
  a = addr_of(ib, 49);
  write_word(a, v);
  flip(a, code_t'(1) << 30);
  arm_inj(ib, code_t'(1) << 31);
  begin
    int unsigned r0 = repairs_seen;
    do_req(0, mk_rd(a), d);
    wait_quiet();
    if (repairs_seen != r0 + 1) fail("no repair");
  end
  expect_armed(1'b1, "after a repair write");
  expect_raw(a, encode(v), "repaired word");
  // MBIST writes do not take it.
  a = addr_of(ib, 50);
  wait_quiet(4);
  @(negedge clk) mb_en = 1'b1;
  mbist_access(1'b1, ib, 50, encode(w));
  repeat (3) @(negedge clk);
  mb_en = 1'b0;
  expect_armed(1'b1, "after an MBIST write");
  expect_raw(a, encode(w), "MBIST write");
  // rst_ni disarms.
  cluster_reset(2);
  expect_armed(1'b0, "after rst_ni");
  write_word(a, v);
  expect_raw(a, encode(v), "write after rst_ni");
  // The arm's first cycle, full writes: granted in the pulse's cycle t takes it, in t - 1
  // does not.
  begin
    longint t;
    int unsigned x = addr_of(ib, 51);
    int unsigned y = addr_of(ib, 52);
    tcfg.inj_mask = code_t'(1) << 33;
    tcfg.inj_bank = 8'(ib);
    wait_quiet(2);
    t = cycle + 6;
    push(0, mk_wr(x, v), TcdmSrcCore, 0, t - 1);
    push(1, mk_wr(y, w), TcdmSrcCore, 0, t);
    wait_cycle(t);
    tcfg.inj_arm = 1'b1;
    @(negedge clk) tcfg.inj_arm = 1'b0;
    wait_quiet();
    if (m_last_g[x] != t - 1 || m_last_g[y] != t) fail("boundary writes not granted as placed");
    expect_raw(x, encode(v), "full write granted a cycle before the arm pulse");
    expect_raw(y, encode(w) ^ (code_t'(1) << 33), "full write granted with the arm pulse");
  end
  // Merges: granted in t - 3 (s3 in t) does not take it, in t - 2 (s3 in t + 1) does.
  for (int k = 0; k < 2; k++) begin
    longint t;
    int unsigned x = addr_of(ib, 53 + k);
    write_word(x, v);
    wait_quiet(2);
    t = cycle + 6;
    push(0, mk(x, 1'b1, 8'h01, w), TcdmSrcCore, 0, t - 3 + k);
    wait_cycle(t);
    tcfg.inj_arm = 1'b1;
    @(negedge clk) tcfg.inj_arm = 1'b0;
    wait_quiet();
    if (m_last_g[x] != t - 3 + k) fail("boundary merge not granted as placed");
    expect_raw(x, encode(merge_bytes(v, w, 8'h01)) ^ ((k == 1) ? code_t'(1) << 33 : '0),
               (k == 0) ? "merge with s3 in the pulse's cycle" : "merge with s3 after it");
    pulse_arm(1'b0, 1'b1);
  end
endtask
