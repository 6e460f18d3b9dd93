// Test perf: sustained gather rate with every request granted and every element popped at
// once, 32-bit and 8-bit contiguous indices, with the partner idle (index fetches on its
// port: target one element per cycle at edge_main, the data credits' 0.75 at sensor_node)
// and busy (shared own port: n / (n + 1) of that at most).
task automatic perf_gather(int size, bit busy_partner, output real rate);
  logic [31:0] ia = TcdmBase + 32'h100;
  logic [31:0] dbase = TcdmBase + 32'h2000;
  logic [31:0] st;
  int unsigned vals[$];
  int n = 512;
  for (int k = 0; k < n; k++) vals.push_back(rng_test.urange(255));
  put_indices(ia, size, 1 << size, vals);
  got[0].delete();
  first_pop[0] = -1;
  if (busy_partner) begin
    scfgw(1, RegBound, 32'd3000);
    scfgw(1, RegStride, 32'(ElemBytes));
    scfgw(1, RegRptr, TcdmBase + 32'h5000);
  end
  launch_indirect(0, 1'b0, size, ElemShift, dbase, ia, n, 1 << size);
  wait_idle(0, st);
  check_gather("perf gather", ia, size, ElemShift, dbase, n, 1 << size);
  rate = real'(n) / real'(last_pop[0] - first_pop[0] + 1);
  if (busy_partner) wait_idle(1, st);
endtask

task automatic test_perf();
  real r32;
  real r8;
  real r32b;
  real r8b;
  u_mem.gnt_pct = 100;
  pop_pct[0] = 100;
  pop_pct[1] = 100;
  perf_gather(2, 1'b0, r32);
  perf_gather(0, 1'b0, r8);
  perf_gather(2, 1'b1, r32b);
  perf_gather(0, 1'b1, r8b);
  $display("PERF gather_idx32_elements_per_cycle = %0.3f", r32);
  $display("PERF gather_idx8_elements_per_cycle = %0.3f", r8);
  $display("PERF gather_idx32_shared_port_elements_per_cycle = %0.3f", r32b);
  $display("PERF gather_idx8_shared_port_elements_per_cycle = %0.3f", r8b);
  if (Cfg.StreamFifoDepth >= 4 && (r32 < 0.95 || r8 < 0.95)) fail("gather rate below 0.95");
  if (Cfg.StreamFifoDepth == 2 && (r8 < 0.7 || r32 < 0.6)) fail("gather rate below 0.7");
endtask
