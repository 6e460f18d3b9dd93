// test_corr: single-bit correction. Every one of the 72 code bits flipped in turn (data bits
// corrected, check bits leave the data): the read returns the written word without err, one
// corrected event in g + 4, ECC_CORR_COUNT counts it, the row is repaired (one repair write,
// the next read corrects nothing). Corrected errors in every bank in one cycle give one
// event with corr_count = B. A full write is not checked (no event) and heals the word. A
// corrected LR and a failed SC queue a repair as a read does.
task automatic test_corr();
  done_t d;
  power_on_reset();
  wait_init();
  for (int k = 0; k < 72; k++) begin
    int unsigned a = addr_of(k % B, rng_test.urange(Rows - 1));
    logic [63:0] v = rng_test.next64();
    int unsigned c0;
    int unsigned r0;
    write_word(a, v, k % P);
    flip(a, code_t'(1) << k);
    c0 = corr_seen;
    r0 = repairs_seen;
    do_req((k + 1) % P, mk_rd(a), d, nj_tcdm_src_e'(k % 5));
    if (d.rsp.rdata !== v || d.rsp.err) begin
      fail($sformatf("bit %0d: read %h err %b, expected %h", k, d.rsp.rdata, d.rsp.err, v));
    end
    wait_quiet(8);
    if (corr_seen != c0 + 1) fail($sformatf("bit %0d: %0d corrected events", k, corr_seen - c0));
    if (repairs_seen != r0 + 1) fail($sformatf("bit %0d: %0d repairs", k, repairs_seen - r0));
    do_req(k % P, mk_rd(a), d);
    wait_quiet(6);
    if (corr_seen != c0 + 1) fail($sformatf("bit %0d: error left after the repair", k));
  end
  if (log_corr_count != 72) fail($sformatf("ECC_CORR_COUNT %0d, expected 72", log_corr_count));
  // One corrected error in every bank, all read in the same cycle.
  begin
    int unsigned a[B];
    int unsigned c0;
    bit hit = 1'b0;
    for (int b = 0; b < B; b++) begin
      a[b] = addr_of(b, rng_test.urange(Rows - 1));
      write_word(a[b], rng_test.next64(), b % P);
      flip(a[b], code_t'(1) << rng_test.urange(71));
    end
    c0 = corr_seen;
    @(negedge clk);
    for (int b = 0; b < B; b++) push(b, mk_rd(a[b]));
    repeat (10) begin
      @(posedge clk);
      if (ecc.corr_count == B) hit = 1'b1;
    end
    wait_quiet(8);
    if (!hit) fail($sformatf("no event with corr_count %0d", B));
    if (corr_seen != c0 + B) fail("corrected events of all banks not counted");
  end
  // A full write is not checked and heals the word.
  begin
    int unsigned a = addr_of(1, 77);
    int unsigned c0;
    write_word(a, 64'h1);
    flip(a, code_t'(1) << 12);
    c0 = corr_seen;
    write_word(a, 64'h2);
    do_req(1, mk_rd(a), d);
    wait_quiet(8);
    if (corr_seen != c0 || d.rsp.rdata !== 64'h2) fail("full write on a corrected word");
  end
  // A corrected LR and a failed SC queue the row.
  begin
    int unsigned a = addr_of(2, 99);
    int unsigned r0;
    write_word(a, 64'h55);
    flip(a, code_t'(1) << 70);
    r0 = repairs_seen;
    do_req(0, mk(a, 1'b0, 8'h0f, '0, TcdmAmoLr, 0), d);
    wait_quiet(8);
    if (repairs_seen != r0 + 1) fail("a corrected LR queued no repair");
    flip(a, code_t'(1) << 3);
    do_req(0, mk(a, 1'b0, 8'h0f, 64'h9, TcdmAmoSc, 1), d);
    if (!d.rsp.sc_fail) fail("SC without a reservation succeeded");
    wait_quiet(8);
    if (repairs_seen != r0 + 2) fail("a corrected failed SC queued no repair");
  end
endtask
