// Test errors: configuration errors (base below, at the end of and beyond the TCDM,
// misaligned base, a job that walks out of the TCDM: nothing outside is accessed, ERROR is
// set, a read job ends with one erroneous entry), bound 0 in every dimension (one element),
// an uncorrectable word prefetched but never consumed (no fault: the flush discards it),
// the same word consumed (err on pop, ERROR set), a write error response (wr_err_o, ERROR),
// and a flush with responses outstanding (BUSY until they return, DONE not set).
task automatic clear_error();
  logic [31:0] st;
  scfg_write(RegStatus, 32'h8);
  scfg_read(RegStatus, st);
  if (st[StError]) fail("ERROR not cleared by a status write with bit 3");
endtask

task automatic test_errors();
  logic [31:0] st;
  int id;
  job_cfg_t j;
  logic [31:0] bad_base[$];
  int g0;
  bad_base = '{TcdmBase - 32'(ElemBytes), TcdmBase + TcdmBytes, TcdmBase + TcdmBytes + 32'h40,
               32'h0, TcdmBase + 32'h100 + 32'(ElemBytes / 2), TcdmBase + 32'h102};
  u_mem.gnt_pct = 60;
  // Bad base, read and write jobs, every dimension count.
  foreach (bad_base[b]) begin
    for (int w = 0; w < 2; w++) begin
      j = rand_job(1 + (b % Dims), w[0]);
      j.base = bad_base[b];
      g0 = grant_log_cnt;
      launch(j, id);
      if (!w[0]) begin
        // the consumer pops the error entry, then the FP subsystem would abort
        while (err_pops == 0) @(negedge clk);
        err_pops = 0;
        do_flush();
      end
      wait_done(st);
      if (grant_log_cnt != g0) fail("a job with a bad base accessed the TCDM");
      if (!st[StError]) fail($sformatf("ERROR not set for base %h", j.base));
      clear_error();
    end
  end
  // A job that walks below the TCDM: elements before the failing one are accessed.
  for (int w = 0; w < 2; w++) begin
    j = rand_job(2 <= Dims ? 2 : 1, w[0]);
    j.bound[0] = 3;
    j.stride[0] = -32'(ElemBytes);
    j.bound[1] = 3;
    j.stride[1] = -32'(ElemBytes * 4);
    j.base = TcdmBase + 32'(ElemBytes * 9);  // element 10 is below the TCDM
    j.rep = 1;
    g0 = grant_log_cnt;
    launch(j, id);
    if (!w[0]) begin
      while (err_pops == 0) @(negedge clk);
      err_pops = 0;
      do_flush();
    end
    wait_done(st);
    if (grant_log_cnt - g0 != job_elems[id]) fail("elements before the bad one not accessed");
    if (!st[StError]) fail("ERROR not set for a job leaving the TCDM");
    clear_error();
  end
  // Bound 0 in every dimension: exactly one element.
  for (int d = 1; d <= Dims; d++) begin
    j = rand_job(d, 1'b0);
    for (int x = 0; x < 4; x++) j.bound[x] = '0;
    j.base = TcdmBase + 32'h200;
    g0 = grant_log_cnt;
    launch(j, id);
    wait_done(st);
    if (grant_log_cnt - g0 != 1) fail("bound 0 job did not access exactly one element");
  end
  // Error on a prefetched element that is never consumed.
  u_mem.gnt_pct = 100;
  for (int k = 0; k < 3; k++) begin
    j = rand_job(1, 1'b0);
    j.rep = 0;
    j.bound[0] = 15;
    j.stride[0] = 32'(ElemBytes);
    j.base = TcdmBase + 32'h1000;
    u_mem.set_err((j.base - TcdmBase + 32'(2 * ElemBytes)) >> 3, 1'b1);
    pop_pct = 100;
    pop_limit = pops_total + 2;
    launch(j, id);
    // consume two elements; the FIFO fills with the bad one inside (k = 1: flush while
    // responses are still outstanding)
    while (pops_total < pop_limit) @(negedge clk);
    idle(k == 1 ? 2 : 20);
    if (k != 1 && !rd_valid) fail("FIFO did not fill");
    do_flush();
    pop_limit = 32'h7fff_ffff;
    if (rd_valid) fail("FIFO not emptied by the flush");
    wait_done(st);
    if (st[StError]) fail("an erroneous element that was never consumed set ERROR");
    if (st[StDone]) fail("DONE set by a flush");
    if (err_pops != 0) fail("err raised for an element that was never consumed");
    u_mem.set_err((j.base - TcdmBase + 32'(2 * ElemBytes)) >> 3, 1'b0);
    // the unit works normally afterwards (no stale element delivered)
    j.base = TcdmBase + 32'h3000;
    launch(j, id);
    wait_done(st);
    if (!st[StDone]) fail("DONE not set after the job following a flush");
  end
  // Error on a consumed element.
  u_mem.gnt_pct = 50;
  j = rand_job(1, 1'b0);
  j.rep = 2;
  j.bound[0] = 7;
  j.stride[0] = 32'(ElemBytes);
  j.base = TcdmBase + 32'h1800;
  u_mem.set_err((j.base - TcdmBase + 32'(5 * ElemBytes)) >> 3, 1'b1);
  launch(j, id);
  while (err_pops == 0) @(negedge clk);
  err_pops = 0;
  idle(1);
  scfg_read(RegStatus, st);
  if (!st[StError]) fail("ERROR not set by popping an erroneous element");
  do_flush();
  wait_done(st);
  clear_error();
  u_mem.set_err((j.base - TcdmBase + 32'(5 * ElemBytes)) >> 3, 1'b0);
  // Write error response.
  j = rand_job(1, 1'b1);
  j.bound[0] = 5;
  j.stride[0] = 32'(ElemBytes);
  j.base = TcdmBase + 32'h2800;
  u_mem.set_err((j.base - TcdmBase + 32'(3 * ElemBytes)) >> 3, 1'b1);
  launch(j, id);
  wait_done(st);
  idle(3);
  // one pulse per element written to the uncorrectable word (two FP32 elements share one)
  if (wr_err_cnt != exp_wr_err || wr_err_cnt != 64 / Flen) begin
    fail($sformatf("%0d wr_err_o pulses, expected %0d", wr_err_cnt, 64 / Flen));
  end
  scfg_read(RegStatus, st);
  if (!st[StError]) fail("ERROR not set by a write error response");
  clear_error();
  u_mem.set_err((j.base - TcdmBase + 32'(3 * ElemBytes)) >> 3, 1'b0);
  // Flush with responses outstanding, read and write jobs.
  for (int w = 0; w < 2; w++) begin
    u_mem.gnt_pct = 100;
    j = rand_job(1, w[0]);
    j.bound[0] = 30;
    j.stride[0] = 32'(ElemBytes);
    j.base = TcdmBase + 32'h4000;
    launch(j, id);
    idle(6);
    do_flush();
    scfg_read(RegStatus, st);
    wait_done(st);
    if (st[StDone]) fail("DONE set by a flush");
    launch(j, id);
    wait_done(st);
    if (!st[StDone]) fail("DONE not set after a job following a flush");
  end
endtask
