// test_uncorr: uncorrectable words. Double-bit errors (data and check bits) and three-bit
// errors whose syndrome is no column of H: a read, LR, SC, AMO or partial write answers err
// with the stored data bits uncorrected; the event in g + 4 carries the word address, the
// syndrome and the port's master class; the partial write, SC and AMO write nothing (the
// word stays bad and unchanged), an SC fails even with its reservation, no repair is
// queued; a full write heals the word. Out-of-range requests: granted at once, err,
// rdata 0, sc_fail for an SC, no ECC event, no bank access.
task automatic test_uncorr();
  done_t d;
  power_on_reset();
  wait_init();
  for (int i = 0; i < 40; i++) begin
    int unsigned a = addr_of(i % B, rng_test.urange(Rows - 1));
    logic [63:0] v = rng_test.next64();
    code_t m = (i < 28) ? rand_mask(rng_test, 2) : rand_triple_detected(rng_test);
    logic [63:0] bad = v ^ m[63:0];
    logic [7:0] syn = decode(encode(v) ^ m).syndrome;
    nj_tcdm_src_e s = nj_tcdm_src_e'(rng_test.urange(4));
    int unsigned p = rng_test.urange(P - 1);
    int unsigned r0;
    int unsigned u0;
    nj_tcdm_req_t r;
    write_word(a, v);
    flip(a, m);
    r0 = repairs_seen;
    u0 = uncorr_seen;
    case (i % 5)
      0: r = mk_rd(a);
      1: r = mk(a, 1'b1, 8'h81, 64'hffff_ffff_ffff_ffff);
      2: r = mk(a, 1'b0, 8'hf0, 64'h1234_5678_0000_0000, TcdmAmoAdd);
      3: r = mk(a, 1'b0, 8'h0f, '0, TcdmAmoLr, 1);
      default: r = mk(a, 1'b0, 8'h0f, 64'h77, TcdmAmoSc, 1);
    endcase
    if (i % 5 == 4) begin
      do_req(p, mk(a, 1'b0, 8'h0f, '0, TcdmAmoLr, 1), d, s);
      wait_quiet(8);
    end
    u0 = uncorr_seen;
    do_req(p, r, d, s);
    if (!d.rsp.err) fail($sformatf("case %0d: uncorrectable word answered without err", i));
    if ((i % 5 != 1) && d.rsp.rdata !== bad) begin
      fail($sformatf("case %0d: rdata %h, expected the stored bits %h", i, d.rsp.rdata, bad));
    end
    if ((i % 5 == 4) && !d.rsp.sc_fail) fail("SC on an uncorrectable word succeeded");
    wait_quiet(8);
    if (uncorr_seen != u0 + 1)
      fail($sformatf("case %0d: %0d uncorrectable events", i, uncorr_seen - u0));
    if (!log_valid || log_last_addr != a || log_last_syn != syn || log_last_src != s) begin
      fail($sformatf(
           "case %0d: log last %0d %h %0d, expected %0d %h %0d",
           i,
           log_last_addr,
           log_last_syn,
           log_last_src,
           a,
           syn,
           s
           ));
    end
    if (repairs_seen != r0) fail($sformatf("case %0d: repair of an uncorrectable word", i));
    // Nothing was written: the word still reads bad with the same bits.
    do_req(0, mk_rd(a), d);
    if (!d.rsp.err || d.rsp.rdata !== bad) fail($sformatf("case %0d: bad word was written", i));
    write_word(a, ~v);
    do_req(0, mk_rd(a), d);
    if (d.rsp.err || d.rsp.rdata !== ~v) fail($sformatf("case %0d: full write did not heal", i));
  end
  // Out of range.
  begin
    int unsigned oor[4] = '{W, W + 1, W + B + 3, 65535};
    int unsigned u0 = uncorr_seen;
    int unsigned c0 = corr_seen;
    for (int i = 0; i < 4; i++) begin
      do_req(i, mk_rd(oor[i]), d);
      if (!d.rsp.err || d.rsp.rdata !== '0 || d.rsp.sc_fail) fail("out-of-range read");
      do_req(i, mk_wr(oor[i], 64'h1), d);
      if (!d.rsp.err || d.rsp.sc_fail) fail("out-of-range write");
      do_req(i, mk(oor[i], 1'b0, 8'h0f, 64'h1, TcdmAmoSc, 0), d);
      if (!d.rsp.err || !d.rsp.sc_fail || d.rsp.rdata !== '0) fail("out-of-range SC");
      do_req(i, mk(oor[i], 1'b0, 8'hf0, 64'h1, TcdmAmoSwap, 0), d);
      if (!d.rsp.err || d.rsp.sc_fail || d.rsp.rdata !== '0) fail("out-of-range AMO");
    end
    wait_quiet(8);
    if (uncorr_seen != u0 || corr_seen != c0) fail("ECC event from an out-of-range request");
  end
endtask
