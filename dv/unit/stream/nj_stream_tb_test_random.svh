// Test random: a long sequence of random jobs (dimension count, bounds, strides of either
// sign or zero, repeat, direction) launched with random gaps, so they queue through the
// shadow, with random grants, pops, reservations and push delays, and uncorrectable
// words under write jobs (write errors, ERROR cleared by polling); a later read job that
// consumes such a word gets err and the bench flushes at once, as the FP subsystem's abort
// does (the queued jobs are cancelled).
task automatic test_random();
  logic [31:0] st;
  int id;
  int njobs;
  job_cfg_t j;
  if (!$value$plusargs("jobs=%d", njobs)) njobs = 150;
  auto_flush = 1'b1;
  u_mem.gnt_pct = 30 + rng_test.urange(70);
  pop_pct = 40 + rng_test.urange(60);
  reserve_pct = 40 + rng_test.urange(60);
  $display("random: %0d jobs, grant %0d%%, pop %0d%%, reserve %0d%%", njobs, u_mem.gnt_pct,
           pop_pct, reserve_pct);
  for (int n = 0; n < njobs; n++) begin
    j = rand_job(1 + rng_test.urange(Dims - 1), rng_test.urange(2) == 0);
    if (j.write && rng_test.urange(5) == 0) begin
      u_mem.set_err((j.base - TcdmBase) >> 3, 1'b1);
    end
    launch(j, id);
    if (rng_test.urange(3) == 0) idle(rng_test.urange(40));
    if (rng_test.urange(9) == 0) begin
      wait_done(st);
      if (st[StError]) clear_error();
      if (!st[StDone] && !flushed_since_launch) fail("DONE not set after the queue ran empty");
    end
    if (rng_test.urange(19) == 0) u_mem.gnt_pct = 10 + rng_test.urange(90);
  end
  wait_done(st);
  $display("random: %0d erroneous elements consumed and flushed", err_pops);
  auto_flush = 1'b0;
endtask
