// Test scatter: scatters with repeated indices (the later index wins), 8- and 32-bit
// indices, partner idle and busy; the memory is compared with the bench's replay of the
// writes, and the stream fence state (drained) must return.
task automatic run_scatter(string name, int size, int n, bit busy_partner);
  logic [31:0] ia = TcdmBase + 32'h100;
  logic [31:0] dbase = TcdmBase + 32'h2000;
  logic [31:0] st;
  int unsigned vals[$];
  logic [63:0] expect_mem[int];
  for (int k = 0; k < n; k++) vals.push_back(rng_test.urange(40));
  put_indices(ia, size, 1 << size, vals);
  for (int k = 0; k < n; k++) begin
    logic [63:0] d = rng_test.next64();
    longint unsigned e = longint'(dbase) + (longint'(vals[k]) << ElemShift);
    int w = int'((e - longint'(TcdmBase)) >> 3);
    logic [63:0] old = expect_mem.exists(w) ? expect_mem[w] : u_mem.mem[w];
    push_q.push_back(d);
    if (Flen == 64) expect_mem[w] = d;
    else if (e[2]) expect_mem[w] = {d[31:0], old[31:0]};
    else expect_mem[w] = {old[63:32], d[31:0]};
  end
  if (busy_partner) begin
    scfgw(1, RegBound, 32'd2000);
    scfgw(1, RegStride, 32'(ElemBytes));
    scfgw(1, RegRptr, TcdmBase + 32'h6000);
  end
  launch_indirect(0, 1'b1, size, ElemShift, dbase, ia, n, 1 << size);
  wait_idle(0, st);
  while (!drained[0]) @(posedge clk);
  foreach (expect_mem[w]) begin
    if (u_mem.mem[w] != expect_mem[w]) begin
      fail($sformatf("%s: word %0d = %h, expected %h", name, w, u_mem.mem[w], expect_mem[w]));
    end
  end
  if (push_q.size() != 0) fail({name, ": pushed elements left"});
  if (busy_partner) wait_idle(1, st);
  if (st[3]) fail({name, ": ERROR set"});
endtask

task automatic test_scatter();
  u_mem.gnt_pct = 60;
  pop_pct[1] = 50;
  run_scatter("scatter size 0", 0, 90, 1'b0);
  run_scatter("scatter size 2", 2, 70, 1'b0);
  run_scatter("scatter size 1 busy", 1, 50, 1'b1);
endtask
