// test_amo: AMOs, partial writes and a successful SC on a word with a single-bit error: the
// response carries the corrected old word without err, one corrected event, the merged
// result is computed from the corrected word and written back clean (no repair is queued,
// the next read corrects nothing; under continuous load on the bank the merge costs only its
// own two hold cycles).
task automatic merge_on_corrected(nj_tcdm_req_t r, int unsigned k);
  done_t d;
  int unsigned a = int'(r.addr);
  logic [63:0] v;
  logic [63:0] exp;
  int unsigned c0;
  int unsigned r0;
  case (k % 4)
    0: v = rng_test.next64();
    1: v = 64'h8000_0000_7fff_ffff;
    2: v = 64'hffff_ffff_0000_0000;
    default: v = 64'h7fff_ffff_8000_0001;
  endcase
  write_word(a, v);
  if (r.amo == TcdmAmoSc) do_req(0, mk(a, 1'b0, r.be, '0, TcdmAmoLr, int'(r.hart)), d);
  flip(a, code_t'(1) << rng_test.urange(71));
  c0 = corr_seen;
  r0 = repairs_seen;
  do_req(k % P, r, d);
  if (d.rsp.err) fail($sformatf("merge %0d on a corrected word answered err", r.amo));
  if (r.amo != TcdmAmoNone && d.rsp.rdata !== v) begin
    fail($sformatf("amo %0d: old value %h, expected the corrected %h", r.amo, d.rsp.rdata, v));
  end
  if (r.amo == TcdmAmoSc && d.rsp.sc_fail) fail("SC on a corrected word failed");
  exp = (r.amo == TcdmAmoNone) ? merge_bytes(v, r.wdata, r.be) :
      amo_result(r.amo, v, r.wdata, r.be);
  wait_quiet(8);
  if (corr_seen != c0 + 1) fail($sformatf("amo %0d: %0d corrected events", r.amo, corr_seen - c0));
  if (repairs_seen != r0) fail($sformatf("amo %0d: a repair was queued", r.amo));
  do_req(0, mk_rd(a), d);
  wait_quiet(8);
  if (d.rsp.rdata !== exp)
    fail($sformatf("amo %0d be %h: result %h, expected %h", r.amo, r.be, d.rsp.rdata, exp));
  if (corr_seen != c0 + 1) fail($sformatf("amo %0d: the write-back left the error", r.amo));
endtask

// Under continuous load on its bank, a merge on a corrected word costs the bank's masters
// its own two hold cycles and nothing more: no repair is queued and claimed.
bit amo_load_on;

task automatic amo_under_load(nj_tcdm_amo_e op, logic [7:0] be, logic we);
  int unsigned b = rng_test.urange(B - 1);
  int unsigned a = addr_of(b, 7);
  done_t d;
  write_word(a, 64'h0000_0010_0000_0010);
  flip(a, code_t'(1) << rng_test.urange(71));
  tcfg.scrub_wait = 16'd4;
  amo_load_on = 1'b1;
  fork
    while (amo_load_on) begin
      @(negedge clk);
      for (int p = 1; p < P; p++) begin
        if (pq[p].size() < 2) push(p, mk_rd(addr_of(b, rng_load.urange(Rows - 1, 100))));
      end
    end
  join_none
  repeat (20) @(negedge clk);
  steal_q[b].delete();
  watch_steal = 1'b1;
  do_req(0, mk(a, we, be, 64'h0000_0001_0000_0001, op, 0), d);
  repeat (40) @(negedge clk);
  watch_steal = 1'b0;
  amo_load_on = 1'b0;
  wait_quiet();
  if (steal_q[b].size() != 2 || steal_q[b][0] != d.g + 1 || steal_q[b][1] != d.g + 2) begin
    fail($sformatf(
         "merge %0d on a corrected word under load: %0d bank cycles lost", op, steal_q[b].size()));
  end
endtask

task automatic test_amo();
  int unsigned k = 0;
  power_on_reset();
  wait_init();
  for (int op = int'(TcdmAmoSwap); op <= int'(TcdmAmoMaxu); op++) begin
    for (int hi = 0; hi < 2; hi++) begin
      for (int rep = 0; rep < 2; rep++) begin
        int unsigned a = rng_test.urange(W - 1);
        logic [63:0] w = (rep == 0) ? rng_test.next64() : 64'h8000_0000_8000_0000;
        merge_on_corrected(mk(a, 1'b0, hi ? 8'hf0 : 8'h0f, w, nj_tcdm_amo_e'(op), 0), k);
        k++;
      end
    end
  end
  for (int i = 0; i < 6; i++) begin
    logic [7:0] be = (i == 0) ? 8'h00 : 8'(rng_test.urange(254, 1));
    merge_on_corrected(mk(rng_test.urange(W - 1), 1'b1, be, rng_test.next64()), k++);
  end
  for (int hi = 0; hi < 2; hi++) begin
    merge_on_corrected(
        mk(rng_test.urange(W - 1), 1'b0, hi ? 8'hf0 : 8'h0f, rng_test.next64(), TcdmAmoSc, 1),
        k++);
  end
  amo_under_load(TcdmAmoAdd, 8'h0f, 1'b0);
  amo_under_load(TcdmAmoNone, 8'h0f, 1'b1);
endtask
