// Tests of the indirect-stream bench (included in tb_stream_indirect). The unit under test
// is unit 0; its partner (the unit whose port carries its index fetches while idle) is
// unit 1. Every test checks all requests, pops and writes against the reference.
//   widths    every index size and SHIFT, 1-D and 2-D index walks, gathers with repeat
//             and scatters with repeated indices, index arrays starting anywhere in a word
//   partner   partner free (index fetches on its port) and busy (on the own port), and a
//             partner that becomes busy during a gather; PERF lines of the element rates
//   conflicts every unit at once, random grant delays, bank conflicts on index and data
//             words, pops and pushes with random gaps
//   errors    out-of-range and misaligned elements, uncorrectable index words (raised only
//             when popped, never for an element not consumed), scatter error elements,
//             configuration errors, idx_cfg and data_base read back
//   flush     abort with index fetches in flight on either port, then clean jobs
//   reset     reset under traffic, then clean jobs
//   random    random gathers, scatters and affine reads on every unit

localparam int unsigned Dut = 0;
localparam int unsigned Partner = 1 % N;

task automatic check_status(int n, logic [31:0] st, bit err_exp, string what);
  if (st[StError] !== err_exp) begin
    fail($sformatf("unit %0d %s: status %h, ERROR expected %0d", n, what, st, err_exp));
  end
endtask

task automatic clear_error(int n);
  scfg_write(n, RegStatus, 32'h8);
endtask

task automatic run_job(int n, job_t j, output logic [31:0] st);
  int id;
  launch(n, j, id);
  wait_done(n, st);
endtask

// ---------------------------------------------------------------------------------------
task automatic test_widths();
  logic [31:0] st;
  job_t j;
  u[Dut].flush_on_err = 1'b0;  // error elements are popped and the job goes on
  for (int size = 0; size < 3; size++) begin
    for (int shift = 0; shift < 8; shift++) begin
      // indices small enough for any SHIFT to stay in the read region; SHIFT below
      // log2(Flen/8) makes odd indices misaligned (error elements)
      j = make_indirect(Dut, 1'b0, size, 24, 1, 0, 0, -1, 1, 40);
      j.idx_cfg = idx_cfg_of(size, shift);
      run_job(Dut, j, st);
      check_status(Dut, st, last_sum.err_elems != 0, "gather");
      if (st[StError]) clear_error(Dut);
    end
    // 2-D walk, repeat, index array at a random offset in its first word
    j = make_indirect(Dut, 1'b0, size, 48, 4, 0, int'(rng_test.urange(1, 3)));
    run_job(Dut, j, st);
    check_status(Dut, st, 1'b0, "2-D gather with repeat");
    // 2-D walk with every other index (stride two indices)
    j = make_indirect(Dut, 1'b0, size, 32, 2, 0, 0, -1, 2);
    run_job(Dut, j, st);
    // scatter with repeated indices (small index range), 1-D and 2-D
    j = make_indirect(Dut, 1'b1, size, 40, 1, 0, 0, -1, 1, 6);
    run_job(Dut, j, st);
    check_status(Dut, st, 1'b0, "scatter");
    j = make_indirect(Dut, 1'b1, size, 48, 3, 0, 0, -1, 1, 9);
    run_job(Dut, j, st);
    check_status(Dut, st, 1'b0, "2-D scatter");
  end
  // a gather and a scatter queued behind each other (shadow job), then a gather
  begin
    int id;
    j = make_indirect(Dut, 1'b0, 1, 16, 1, 0, 0);
    launch(Dut, j, id);
    idle(40);
    j = make_indirect(Dut, 1'b1, 0, 16, 1, 0, 0, 0, 1, 3, 1);
    launch(Dut, j, id);
    wait_done(Dut, st);
  end
endtask

// ---------------------------------------------------------------------------------------
// Element rate of one job of unit n from its first to its last pop.
function automatic real pop_rate(int n, int pops0);
  int p;
  p = u[n].pops - pops0;
  if (p < 2 || u[n].last_pop_cyc <= u[n].first_pop_cyc) return 0.0;
  return real'(p - 1) / real'(u[n].last_pop_cyc - u[n].first_pop_cyc);
endfunction

task automatic rate_job(int n, job_t j, string name, real expect_rate);
  logic [31:0] st;
  int id;
  int pops0;
  real r;
  pops0 = u[n].pops;
  u[n].first_pop_cyc = -1;
  launch(n, j, id);
  wait_done(n, st);
  r = pop_rate(n, pops0);
  $display("PERF %s = %0.4f elements/cycle (chapter: %0.4f)", name, r, expect_rate);
  if (r < 0.93 * expect_rate) begin
    fail($sformatf("%s: %0.4f elements per cycle, the chapter gives %0.4f", name, r,
                   expect_rate));
  end
endtask

task automatic test_partner();
  logic [31:0] st;
  job_t j;
  job_t pj;
  int id;
  real rd_bound;
  real idx_cycles;
  string cfg_name;
  cfg_name = (`NJ_CFG_SEL == 0) ? "edge_main" : "sensor_node";
  // Read data credits: StreamFifoDepth + 1 over the four-cycle round trip.
  rd_bound = real'(Depth + 1) / 4.0;
  if (rd_bound > 1.0) rd_bound = 1.0;
  if (N < 2) return;
  // Index credits: IdxWords = StreamFifoDepth words, each in use six cycles from its fetch
  // to its first unpack, or five where the index word buffer falls through (the chapter:
  // where 2 * IdxWords 32-bit indices per six cycles are below the read data rate).
  idx_cycles = (real'(2 * Depth) / 6.0 < rd_bound) ? 5.0 : 6.0;
  for (int size = 0; size < 3; size++) begin
    int ipw;
    real own_rate;
    real idx_bound;
    ipw = 8 >> size;
    idx_bound = real'(Depth * ipw) / idx_cycles;
    // Partner free: every index fetch on the partner's port.
    u[Dut].port_expect = PortPartner;
    u[Dut].idx_own = 0;
    u[Dut].idx_lend = 0;
    j = make_indirect(Dut, 1'b0, size, 192, 1, 0, 0, 0);
    rate_job(Dut, j, $sformatf("sidx_%s_gather_i%0d_partner_free", cfg_name, 8 << size),
             (idx_bound < rd_bound) ? idx_bound : rd_bound);
    if (u[Dut].idx_own != 0 || u[Dut].idx_lend != last_sum.idx_words) begin
      fail($sformatf({"partner free: %0d index fetches on the own port, %0d on the ",
                      "partner's, expected 0 and %0d"},
                     u[Dut].idx_own, u[Dut].idx_lend, last_sum.idx_words));
    end
    j = make_indirect(Dut, 1'b1, size, 160, 1, 0, 0, 0);
    run_job(Dut, j, st);
    // Partner busy for the whole job: index fetches share the own port.
    u[Dut].port_expect = PortOwn;
    u[Dut].idx_own = 0;
    pj = make_affine_read(Partner, 1000);
    launch(Partner, pj, id);
    idle(8);
    own_rate = real'(ipw) / real'(ipw + 1);
    if (own_rate > rd_bound) own_rate = rd_bound;
    if (own_rate > idx_bound) own_rate = idx_bound;
    j = make_indirect(Dut, 1'b0, size, 192, 1, 0, 0, 0);
    rate_job(Dut, j, $sformatf("sidx_%s_gather_i%0d_partner_busy", cfg_name, 8 << size),
             own_rate);
    if (u[Dut].idx_own != last_sum.idx_words) begin
      fail($sformatf("partner busy: %0d index fetches on the own port, expected %0d",
                     u[Dut].idx_own, last_sum.idx_words));
    end
    wait_done(Partner, st);
    u[Dut].port_expect = PortAny;
  end
  // The partner becomes busy during a gather: both ports carry index fetches, the
  // partner's job runs, nothing is lost or duplicated.
  u[Dut].idx_own = 0;
  u[Dut].idx_lend = 0;
  u[Dut].pop_pct = 50;
  j = make_indirect(Dut, 1'b0, 1, 256, 1, 0, 0, 0);
  launch(Dut, j, id);
  idle(60);
  pj = make_affine_read(Partner, 64);
  launch(Partner, pj, id);
  wait_all();
  u[Dut].pop_pct = 100;
  $display({"partner busy from the middle of a gather: %0d index fetches on the partner's ",
            "port, %0d on the own port"},
           u[Dut].idx_lend, u[Dut].idx_own);
  if (u[Dut].idx_lend == 0 || u[Dut].idx_own == 0) begin
    fail("a partner that becomes busy during a gather: the index fetches did not move ports");
  end
endtask

// ---------------------------------------------------------------------------------------
task automatic test_conflicts();
  logic [31:0] st;
  int id;
  u_mem.gnt_pct = 60;
  for (int n = 0; n < N; n++) begin
    u[n].pop_pct = 60;
    u[n].reserve_pct = 70;
  end
  for (int round = 0; round < 6; round++) begin
    for (int n = 0; n < N; n++) begin
      job_t j;
      int size;
      size = int'(rng_test.urange(2));
      case ((round + n) % 3)
        0: j = make_indirect(n, 1'b0, size, 64, (rng_test.urange(1) ? 4 : 1), 0,
                             int'(rng_test.urange(1)));
        1: j = make_indirect(n, 1'b1, size, 48, 1, 0, 0, -1, 1, 12);
        default: j = make_affine_read(n, 64);
      endcase
      launch(n, j, id);
    end
    wait_all();
  end
  u_mem.gnt_pct = 100;
  for (int n = 0; n < N; n++) begin
    u[n].pop_pct = 100;
    u[n].reserve_pct = 100;
  end
endtask

// A job of unit 0 whose index walk starts 8 bytes above the TCDM's base and steps down by
// one index: the index address below the base is a configuration error. The indices walked
// before it are small (in range).
function automatic job_t walk_out(bit write, int size);
  job_t j;
  j = make_indirect(Dut, write, size, 16, 1, 0, 0, -1, 1, 5);
  j.base = TcdmBase + 32'd8;
  j.stride[0] = -32'(1 << size);
  for (int a = 0; a <= 8; a += (1 << size)) put_index(TcdmBase + 32'(a), size, a / 2);
  return j;
endfunction

// ---------------------------------------------------------------------------------------
task automatic test_errors();
  logic [31:0] st;
  logic [31:0] v;
  job_t j;
  int id;
  logic [15:0] w;
  // idx_cfg and data_base: fields only, reset 0
  scfg_read(Dut, RegIdxCfg, v);
  if (v !== 32'h0) fail($sformatf("idx_cfg after reset %h, expected 0", v));
  scfg_read(Dut, RegDataBase, v);
  if (v !== 32'h0) fail($sformatf("data_base after reset %h, expected 0", v));
  scfg_write(Dut, RegIdxCfg, 32'hffff_ffff);
  scfg_read(Dut, RegIdxCfg, v);
  if (v !== IdxCfgMask) fail($sformatf("idx_cfg reads %h, expected %h", v, IdxCfgMask));
  scfg_write(Dut, RegDataBase, 32'hdead_beef);
  scfg_read(Dut, RegDataBase, v);
  if (v !== 32'hdead_beef) fail($sformatf("data_base reads %h", v));
  for (int r = 12; r < 24; r++) begin
    scfg_write(Dut, r, 32'hffff_ffff);
    scfg_read(Dut, r, v);
    if (v !== 0) fail($sformatf("reserved register %0d reads %h", r, v));
  end

  // (1) Error elements popped: out of range and uncorrectable index word; the unit raises
  // err with those elements only and goes on with the next ones.
  u[Dut].flush_on_err = 1'b0;
  for (int size = 0; size < 3; size++) begin
    j = make_indirect(Dut, 1'b0, size, 40, 1, 15, 0);
    w = waddr_of(j.base + 32'(8 << size) * 2);  // an index word in the middle of the array
    u_mem.set_err(w, 1'b1);
    run_job(Dut, j, st);
    u_mem.set_err(w, 1'b0);
    $display("gather i%0d: %0d error elements popped of %0d", 8 << size, last_sum.err_elems,
             last_sum.elems);
    if (last_sum.err_elems == 0) fail("no error element in the error gather");
    check_status(Dut, st, 1'b1, "error elements popped");
    clear_error(Dut);
  end
  // uncorrectable data word of a gathered element: err from the response
  j = make_indirect(Dut, 1'b0, 1, 8, 1, 0, 0);
  begin
    logic [63:0] iw;
    iw = word_at(j.base);
    w = waddr_of(j.data_base + (32'(iw[j.base[2:1]*16+:16]) << log2_elem()));
  end
  u_mem.set_err(w, 1'b1);
  run_job(Dut, j, st);
  u_mem.set_err(w, 1'b0);
  check_status(Dut, st, 1'b1, "uncorrectable gathered element popped");
  clear_error(Dut);

  // (2) Error elements never consumed: the gather's element k is an error element (its
  // index word uncorrectable, already fetched for element k - 1 in the same word, or out
  // of range); the FP side pops elements 0 .. k-1 and flushes. No error is raised.
  for (int c = 0; c < 4; c++) begin
    int k;
    int size;
    int pops0;
    logic [31:0] ea;
    size = c % 3;
    // element k starts an index word, so the elements before it come from good words
    k = (8 >> size) * (1 + int'(rng_test.urange(2)));
    j = make_indirect(Dut, 1'b0, size, 32, 1, 0, 0, 0, 1, 60);
    ea = j.base + 32'(k << size);
    w = waddr_of(ea);
    if (c == 3) begin
      j.data_base = TcdmBase + TcdmBytes - 32'(64 * ElemBytes);
      put_index(ea, size, 255);  // beyond the top of the TCDM
    end else begin
      u_mem.set_err(w, 1'b1);  // uncorrectable index word, prefetched
    end
    pops0 = u[Dut].pops;
    u[Dut].pop_limit = pops0 + k;
    launch(Dut, j, id);
    while (u[Dut].pops - pops0 < k) @(negedge clk);
    idle(30);  // the error element waits at the head, never popped
    do_flush(Dut);
    u[Dut].pop_limit = 32'h7fff_ffff;
    if (c != 3) u_mem.set_err(w, 1'b0);
    begin
      logic [31:0] st2;
      do begin
        scfg_read(Dut, RegStatus, st2);
      end while (st2[StBusy]);
      check_status(Dut, st2, 1'b0, "error element not consumed");
      if (st2[StDone]) fail("DONE after a flush");
    end
    // a clean job afterwards
    j = make_indirect(Dut, 1'b0, 1, 16, 1, 0, 0);
    run_job(Dut, j, st);
    check_status(Dut, st, 1'b0, "clean gather after the flush");
  end

  // (3) Scatter error elements: not written, ERROR, one wr_err_o pulse each; the job goes
  // on. Also an uncorrectable index word of a scatter.
  for (int size = 0; size < 3; size++) begin
    j = make_indirect(Dut, 1'b1, size, 40, 1, 20, 0);
    w = waddr_of(j.base + 32'(8 << size) * 3);
    u_mem.set_err(w, 1'b1);
    run_job(Dut, j, st);
    u_mem.set_err(w, 1'b0);
    if (last_sum.err_elems == 0) fail("no error element in the error scatter");
    check_status(Dut, st, 1'b1, "scatter error elements");
    clear_error(Dut);
  end

  // (4) Configuration errors: nothing accessed past the failing index address; a read job
  // delivers one error entry after the elements before it, a write job writes nothing more.
  u[Dut].flush_on_err = 1'b1;
  begin
    job_t bad[$];
    j = make_indirect(Dut, 1'b0, 1, 16, 1, 0, 0);
    j.idx_cfg[1:0] = 2'd3;  // reserved index size
    bad.push_back(j);
    j = make_indirect(Dut, 1'b0, 1, 16, 1, 0, 0);
    j.base = j.base + 1;  // misaligned index base
    bad.push_back(j);
    j = make_indirect(Dut, 1'b0, 2, 16, 1, 0, 0);
    j.base = TcdmBase + TcdmBytes;  // outside the TCDM
    bad.push_back(j);
    j = walk_out(1'b0, 2);  // the walk leaves the TCDM (below its base) at element 3
    bad.push_back(j);
    j = make_indirect(Dut, 1'b0, 1, 16, 1, 0, 0);
    j.stride[0] = 32'd3;  // second index address misaligned
    bad.push_back(j);
    if (Dims > 2) begin
      j = make_indirect(Dut, 1'b0, 1, 16, 1, 0, 0);
      j.dims = 3;  // more than two dimensions with INDIRECT
      j.bound[2] = 32'd1;
      bad.push_back(j);
    end
    j = make_indirect(Dut, 1'b1, 1, 16, 1, 0, 0, -1, 1, 5);
    j.base = j.base - 32'd1;  // scatter with a misaligned index base: nothing written
    bad.push_back(j);
    j = walk_out(1'b1, 1);  // a scatter whose walk leaves the TCDM at element 5
    bad.push_back(j);
    foreach (bad[i]) begin
      run_job(Dut, bad[i], st);
      if (!last_sum.cfg_err) fail($sformatf("configuration error case %0d is not one", i));
      check_status(Dut, st, 1'b1, $sformatf("configuration error case %0d", i));
      clear_error(Dut);
      // the next job runs normally
      j = make_indirect(Dut, 1'b0, 0, 12, 1, 0, 0);
      run_job(Dut, j, st);
      check_status(Dut, st, 1'b0, "gather after a configuration error");
    end
    // an affine launch ignores IDX_SIZE, SHIFT and data_base
    scfg_write(Dut, RegIdxCfg, 32'h73);
    j = make_affine_read(Dut, 20);
    j.idx_cfg = 32'h73;
    run_job(Dut, j, st);
    check_status(Dut, st, 1'b0, "affine job with INDIRECT clear");
  end
endtask

// ---------------------------------------------------------------------------------------
task automatic test_flush();
  logic [31:0] st;
  job_t j;
  int id;
  for (int c = 0; c < 8; c++) begin
    // partner busy in odd rounds: index fetches in flight on the own port, else on the
    // partner's port
    if (c % 2 == 1 && N > 1) begin
      launch(Partner, make_affine_read(Partner, 200), id);
      idle(4);
    end
    u[Dut].pop_pct = (c < 4) ? 100 : 30;
    j = make_indirect(Dut, c % 4 == 3, c % 3, 96, 1, 0, 0);
    launch(Dut, j, id);
    if (c % 4 == 2) begin
      j = make_indirect(Dut, 1'b0, 2, 64, 1, 0, 0, -1, 1, -1, 1);  // a shadow job, cancelled too
      launch(Dut, j, id);
    end
    idle(int'(rng_test.urange(3, 40)));
    do_flush(Dut);
    do begin
      scfg_read(Dut, RegStatus, st);
    end while (st[StBusy]);
    if (st[StDone]) fail("DONE after a flush");
    if (st[StError]) fail("ERROR after a flush of good jobs");
    wait_all();
    for (int n = 0; n < N; n++) u[n].pop_pct = 100;
    // clean jobs afterwards, on both ports
    j = make_indirect(Dut, 1'b0, 1, 40, 1, 0, 1);
    run_job(Dut, j, st);
    j = make_indirect(Dut, 1'b1, 0, 24, 1, 0, 0, -1, 1, 7);
    run_job(Dut, j, st);
    check_status(Dut, st, 1'b0, "jobs after a flush");
  end
endtask

// ---------------------------------------------------------------------------------------
task automatic test_reset();
  logic [31:0] st;
  logic [31:0] v;
  job_t j;
  int id;
  for (int c = 0; c < 4; c++) begin
    u[Dut].pop_pct = 50;
    j = make_indirect(Dut, c % 2 == 1, (c + 1) % 3, 96, 1, 0, 0);
    launch(Dut, j, id);
    if (N > 1) launch(Partner, make_affine_read(Partner, 100), id);
    scfg_write(Dut, RegIdxCfg, idx_cfg_of(2, 3));
    idle(int'(rng_test.urange(5, 40)));
    // reset under traffic: every unit and the TCDM model's pipeline
    @(negedge clk);
    rst_n = 1'b0;
    for (int n = 0; n < N; n++) begin
      model_flush(n);
      u[n].wr_inflight = 0;
      u[n].stale_own = 1'b0;
      u[n].stale_lend = 1'b0;
      u[n].idx_gnt_cyc = -10;  // the bench's cycle count stops during reset
      u[n].wr_err_open = 1'b1;
      u[n].pop_pct = 100;
    end
    idle(3);
    rst_n = 1'b1;
    idle(2);
    scfg_read(Dut, RegIdxCfg, v);
    if (v !== 0) fail($sformatf("idx_cfg %h after reset", v));
    scfg_read(Dut, RegStatus, st);
    if (st[3:0] !== 4'b0) fail($sformatf("status %h after reset", st));
    j = make_indirect(Dut, 1'b0, c % 3, 48, 2, 0, 0);
    run_job(Dut, j, st);
    j = make_indirect(Dut, 1'b1, c % 3, 32, 1, 0, 0, -1, 1, 9);
    run_job(Dut, j, st);
    check_status(Dut, st, 1'b0, "jobs after reset");
  end
endtask

// ---------------------------------------------------------------------------------------
task automatic test_random();
  logic [31:0] st;
  int jobs;
  int id;
  bit scatter_busy[N];
  if (!$value$plusargs("jobs=%d", jobs)) jobs = 150;
  for (int n = 0; n < N; n++) begin
    fill_gather_indices(n);
    scatter_busy[n] = 1'b0;
  end
  for (int i = 0; i < jobs; i++) begin
    int n;
    int kind;
    job_t j;
    n = int'(rng_test.urange(N - 1));
    kind = int'(rng_test.urange(9));
    u_mem.gnt_pct = (i % 40 < 20) ? 100 : 50 + int'(rng_test.urange(50));
    u[n].pop_pct = (rng_test.urange(2) == 0) ? 100 : 20 + int'(rng_test.urange(80));
    u[n].reserve_pct = 40 + int'(rng_test.urange(60));
    if (kind < 6) begin
      j = rand_gather(n);
    end else if (kind < 8) begin
      // a scatter rewrites the unit's scatter index array: wait for the unit's jobs
      wait_done(n, st);
      if (st[StError]) clear_error(n);
      j = make_indirect(n, 1'b1, int'(rng_test.urange(2)), 8 + int'(rng_test.urange(40)),
                        (rng_test.urange(1) ? 1 : 2), (rng_test.urange(3) == 0) ? 10 : 0, 0,
                        -1, 1, int'(rng_test.urange(4, 60)));
    end else begin
      j = make_affine_read(n, 8 + int'(rng_test.urange(40)));
    end
    launch(n, j, id);
    if (i % 25 == 24) begin
      wait_all();
      for (int m = 0; m < N; m++) begin
        scfg_read(m, RegStatus, st);
        if (st[StError]) clear_error(m);
      end
    end
  end
  wait_all();
endtask

task automatic run_test(string name);
  case (name)
    "widths": test_widths();
    "partner": test_partner();
    "conflicts": test_conflicts();
    "errors": test_errors();
    "flush": test_flush();
    "reset": test_reset();
    "random": test_random();
    default: fail({"unknown test ", name});
  endcase
endtask
