// Test gather: gathers with 8-, 16- and 32-bit indices, shifts, 1-D and 2-D index walks and
// index strides that skip words, under random grants and pop gaps, with unit 1 idle (index
// fetches on its port) and busy with an affine read job (index fetches on the own port).
task automatic run_gather(string name, int size, int shift, int n, int stride, bit busy_partner);
  logic [31:0] ia = TcdmBase + 32'h100;
  logic [31:0] dbase = TcdmBase + 32'h2000;
  logic [31:0] st;
  int unsigned vals[$];
  int g0 = lend_grants;
  for (int k = 0; k < n; k++) vals.push_back(rng_test.urange((1 << (8 << size)) - 1) & 32'h3ff);
  put_indices(ia, size, stride, vals);
  got[0].delete();
  if (busy_partner) begin
    got[1].delete();
    scfgw(1, RegBound, 32'd2000);
    scfgw(1, RegStride, 32'(ElemBytes));
    scfgw(1, RegRptr, TcdmBase + 32'h6000);
  end
  launch_indirect(0, 1'b0, size, shift, dbase, ia, n, stride);
  wait_idle(0, st);
  check_gather(name, ia, size, shift, dbase, n, stride);
  if (busy_partner) wait_idle(1, st);
  $display("%s: %0d elements, %0d index fetches on the partner's port", name, n, lend_grants - g0);
  if (!busy_partner && lend_grants == g0) fail({name, ": no index fetch on the partner's port"});
endtask

task automatic test_gather();
  logic [31:0] st;
  logic [31:0] ia = TcdmBase + 32'h100;
  logic [31:0] dbase = TcdmBase + 32'h2000;
  int unsigned vals[$];
  u_mem.gnt_pct = 70;
  pop_pct[0] = 60;
  for (int size = 0; size < 3; size++) begin
    run_gather($sformatf("gather size %0d", size), size, ElemShift, 77, 1 << size, 1'b0);
    run_gather($sformatf("gather size %0d busy", size), size, ElemShift, 61, 1 << size, 1'b1);
  end
  run_gather("gather stride 24", 1, ElemShift, 40, 24, 1'b0);
  run_gather("gather shift +1", 2, ElemShift + 1, 33, 4, 1'b0);
  // 2-D index walk: 5 rows of 7 16-bit indices, rows 64 bytes apart.
  for (int r = 0; r < 5; r++) begin
    for (int c = 0; c < 7; c++) vals.push_back(rng_test.urange(511));
  end
  for (int r = 0; r < 5; r++) begin
    int unsigned row[$];
    for (int c = 0; c < 7; c++) row.push_back(vals[r*7+c]);
    put_indices(ia + 32'(r * 64), 1, 2, row);
  end
  got[0].delete();
  scfgw(0, RegIdxCfg, 32'h1 | (32'(ElemShift) << 4) | (32'h1 << 8));
  scfgw(0, RegDataBase, dbase);
  scfgw(0, RegBound, 32'd6);
  scfgw(0, RegStride, 32'd2);
  scfgw(0, RegBound + 1, 32'd4);
  scfgw(0, RegStride + 1, 32'd64);
  scfgw(0, RegRptr + 1, ia);
  scfgw(0, RegIdxCfg, 32'h0);
  wait_idle(0, st);
  for (int t = 0; t < 1000 && got[0].size() < 35; t++) @(posedge clk);
  if (got[0].size() != 35) fail($sformatf("2-D gather: %0d elements", got[0].size()));
  for (int k = 0; k < got[0].size() && k < 35; k++) begin
    elem_t e = expect_elem(ia + 32'((k / 7) * 64 + (k % 7) * 2), 1, ElemShift, dbase);
    if (e.data != got[0][k].data || e.err != got[0][k].err) begin
      fail($sformatf("2-D gather element %0d: %h, expected %h", k, got[0][k].data, e.data));
    end
  end
  if (!st[2] || st[3]) fail($sformatf("status after gathers %h: DONE expected, no ERROR", st));
endtask
