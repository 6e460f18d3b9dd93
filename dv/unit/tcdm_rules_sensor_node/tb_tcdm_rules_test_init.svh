// test_init: memory initialization. Requests on every port wait through it (hold) and are
// granted from the first cycle of init_done; it takes Rows cycles from the first cycle with
// init_rst_ni high; every word then reads zero without error (the SRAMs start from random
// contents); a partial write and an AMO on never-written words behave as on any word. A
// reset of rst_ni alone neither reruns nor disturbs it (also in its middle), keeps the
// contents and cuts a merge in s3 (the word keeps its old value). MBIST enabled during
// the initialization pauses it by exactly the enabled cycles.
task automatic init_measure(int unsigned pause_at, int unsigned pause_len, int unsigned rst_at,
                            output longint took);
  power_on_reset();
  for (int p = 0; p < P; p++) push(p, mk_rd(rng_test.urange(W - 1)));
  while (!status.init_done) begin
    @(negedge clk);
    if (init_seen && (cycle - init_start == pause_at) && pause_len != 0) begin
      mb_en = 1'b1;
      repeat (pause_len) @(negedge clk);
      mb_en = 1'b0;
    end
    if (init_seen && (cycle - init_start == rst_at)) cluster_reset(3);
  end
  // init_done is a register: the first cycle it is high is cycle init_start + Rows.
  took = cycle - init_start;
  wait_quiet(4);
endtask

task automatic test_init();
  longint took;
  done_t d;
  logic [63:0] v;
  int unsigned a;
  int unsigned x;
  code_t c;
  init_measure(0, 0, 0, took);
  $display("PERF tcdm_rules_init_cycles = %0d", took);
  if (took != InitCycles) fail($sformatf("initialization took %0d cycles", took));
  // Every word reads zero, from every port.
  for (int i = 0; i < W; i++) push(i % P, mk_rd(i), nj_tcdm_src_e'(i % 5));
  wait_quiet();
  if (corr_seen != 0 || uncorr_seen != 0) fail("ECC events on the initialized memory");
  for (int i = 0; i < 4; i++) begin
    mbist_peek(rng_test.urange(W - 1), c);
    if (c !== '0) fail($sformatf("initialized code word %h, expected zero", c));
  end
  // Partial write and AMO on words never written.
  a = rng_test.urange(W - 1);
  do_req(1, mk(a, 1'b1, 8'h3c, 64'h1122_3344_5566_7788), d);
  do_req(2, mk_rd(a), d);
  if (d.rsp.rdata !== 64'h0000_3344_5566_0000 || d.rsp.err) fail("partial write after init");
  x = (a + 1) % W;
  do_req(3, mk(x, 1'b0, 8'hf0, 64'h0000_0005_0000_0000, TcdmAmoAdd), d);
  if (d.rsp.rdata !== '0 || d.rsp.err) fail("AMO old value after init");
  do_req(3, mk_rd(x), d);
  if (d.rsp.rdata !== 64'h0000_0005_0000_0000) fail("AMO result after init");
  // rst_ni alone: contents kept, no rerun, init_done stays.
  v = rng_test.next64();
  write_word(a, v);
  fork
    cluster_reset(4);
    repeat (8) begin
      @(negedge clk);
      if (!status.init_done && rst_n) fail("init_done fell on rst_ni alone");
    end
  join
  do_req(0, mk_rd(a), d);
  if (d.rsp.rdata !== v) fail("contents changed by rst_ni");
  // A merge cut by rst_ni in s3: the word keeps its old value.
  v = rng_test.next64();
  write_word(a, v);
  wait_quiet(4);
  begin
    longint t0 = cycle;
    push(1, mk(a, 1'b1, 8'h0f, 64'hdead_beef_dead_beef));
    while (m_last_g[a] < t0) @(negedge clk);
    // Grant in g; this falling edge is in g + 1; the next one in g + 2, before s3.
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  end
  do_req(0, mk_rd(a), d);
  if (d.rsp.rdata !== v || d.rsp.err) begin
    fail($sformatf("merge cut by rst_ni in s3 wrote: %h, old %h", d.rsp.rdata, v));
  end
  m_code[a] = encode(v);
  m_known[a] = 1'b1;
  // rst_ni in the middle of the initialization does not restart or stop it.
  init_measure(0, 0, 100, took);
  $display("PERF tcdm_rules_init_cycles_with_rst_ni = %0d", took);
  if (took != InitCycles) fail($sformatf("initialization with rst_ni took %0d cycles", took));
  // MBIST pauses it by the enabled cycles.
  init_measure(200, 20, 0, took);
  $display("PERF tcdm_rules_init_cycles_mbist_pause_20 = %0d", took);
  if (took != InitCycles + 20)
    fail($sformatf("initialization with a 20-cycle MBIST pause took %0d", took));
  for (int i = 0; i < W; i++) push(i % P, mk_rd(i));
  wait_quiet();
  if (corr_seen != 0 || uncorr_seen != 0) fail("ECC events after the paused initialization");
endtask
