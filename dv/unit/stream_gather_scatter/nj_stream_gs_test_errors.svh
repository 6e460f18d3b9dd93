// Test errors: error elements of a gather (index beyond the TCDM, shifted index beyond 2^32,
// index word with an uncorrectable error) delivered in place with err and the job going on;
// a scatter's error element not written and reported on wr_err; configuration errors
// (IDX_SIZE 3, 3-D indirect launch, misaligned index base) delivering one err entry; a flush
// in the middle of a gather with responses outstanding, then a clean gather.
task automatic test_errors();
  logic [31:0] ia = TcdmBase + 32'h100;
  logic [31:0] dbase = TcdmBase + 32'h2000;
  logic [31:0] st;
  int unsigned vals[$];
  int n = 24;
  int wr0;
  u_mem.gnt_pct = 80;
  pop_pct[0] = 70;
  for (int k = 0; k < n; k++) vals.push_back(rng_test.urange(255));
  vals[5] = 32'h0010_0000;  // far beyond the TCDM
  vals[9] = 32'hffff_fff0;  // shifted beyond 2^32
  put_indices(ia, 2, 4, vals);
  u_mem.err_word[((ia-TcdmBase)>>3)+7] = 1'b1;  // indices 14 and 15
  got[0].delete();
  launch_indirect(0, 1'b0, 2, ElemShift, dbase, ia, n, 4);
  wait_idle(0, st);
  check_gather("gather errors", ia, 2, ElemShift, dbase, n, 4);
  if (!got[0][5].err || !got[0][9].err || !got[0][14].err || !got[0][15].err ||
      got[0][13].err) begin
    fail("gather errors: error elements not where expected");
  end
  scfgr(0, RegStatus, st);
  if (!st[3]) fail("ERROR not set after popping error elements");
  scfgw(0, RegStatus, 32'h8);
  u_mem.clear_err();
  // Scatter with one bad index: not written, wr_err once, ERROR set.
  wr0 = wr_err_cnt;
  vals.delete();
  for (int k = 0; k < 8; k++) vals.push_back(32'(k));
  vals[3] = 32'h0800_0000;
  put_indices(ia, 2, 4, vals);
  for (int k = 0; k < 8; k++) push_q.push_back(rng_test.next64());
  launch_indirect(0, 1'b1, 2, ElemShift, dbase, ia, 8, 4);
  wait_idle(0, st);
  while (!drained[0] || push_q.size() != 0) @(posedge clk);
  repeat (4) @(posedge clk);
  if (wr_err_cnt != wr0 + 1) fail($sformatf("scatter error: %0d wr_err pulses", wr_err_cnt - wr0));
  scfgr(0, RegStatus, st);
  if (!st[3]) fail("scatter error: ERROR not set");
  scfgw(0, RegStatus, 32'h8);
  // Configuration errors: one err entry each, nothing else.
  got[0].delete();
  scfgw(0, RegIdxCfg, 32'h3 | (32'h1 << 8));
  scfgw(0, RegBound, 32'd9);
  scfgw(0, RegRptr, ia);
  wait_idle(0, st);
  scfgw(0, RegIdxCfg, 32'h2 | (32'h1 << 8));
  scfgw(0, RegRptr, ia + 32'h2);
  wait_idle(0, st);
  if (Cfg.StreamDims > 2) begin
    scfgw(0, RegRptr + 2, ia);
    wait_idle(0, st);
  end
  scfgw(0, RegIdxCfg, 32'h0);
  repeat (20) @(posedge clk);
  if (got[0].size() != ((Cfg.StreamDims > 2) ? 3 : 2)) begin
    fail($sformatf("configuration errors: %0d entries", got[0].size()));
  end
  foreach (got[0][k]) if (!got[0][k].err) fail("configuration error entry without err");
  if (!st[3]) fail("configuration error: ERROR not set");
  scfgw(0, RegStatus, 32'h8);
  // Flush during a gather, then a clean one.
  vals.delete();
  for (int k = 0; k < 200; k++) vals.push_back(rng_test.urange(255));
  put_indices(ia, 0, 1, vals);
  pop_pct[0] = 20;
  launch_indirect(0, 1'b0, 0, ElemShift, dbase, ia, 200, 1);
  repeat (40) @(posedge clk);
  @(negedge clk);
  flush = 1'b1;
  @(negedge clk);
  flush = 1'b0;
  wait_idle(0, st);
  if (rd_valid[0]) fail("flush: element left");
  if (st[3]) fail("flush: ERROR set");
  pop_pct[0] = 70;
  got[0].delete();
  launch_indirect(0, 1'b0, 0, ElemShift, dbase, ia, 50, 1);
  wait_idle(0, st);
  check_gather("gather after flush", ia, 0, ElemShift, dbase, 50, 1);
endtask
