// Test reset: reset under traffic (read and write jobs with requests and responses in
// flight), then the unit starts from its reset state: status idle, drained, no request,
// and new jobs run normally.
task automatic test_reset();
  logic [31:0] st;
  int id;
  job_cfg_t j;
  for (int r = 0; r < 6; r++) begin
    u_mem.gnt_pct = 50;
    j = rand_job(Dims, r[0]);
    launch(j, id);
    j = rand_job(1, !r[0]);
    launch(j, id);
    idle(3 + rng_test.urange(20));
    cons_hold = 1'b1;
    check_drained = 1'b0;
    rst_n = 1'b0;
    idle(2);
    model_flush();
    stale_valid = 1'b0;
    wr_inflight = 0;
    wr_pending = 0;
    wr_pending_prev = 0;
    exp_wr_err = 0;
    wr_err_cnt = 0;
    rst_n = 1'b1;
    cons_hold = 1'b0;
    idle(1);
    if (tcdm_req_valid || rd_valid) fail("request or element valid after reset");
    if (!scfg_ready || !drained) fail("not ready or not drained after reset");
    check_drained = 1'b1;
    scfg_read(RegStatus, st);
    if (st[3:0] != 4'b0) fail($sformatf("status %h after reset", st));
    j = rand_job(1 + rng_test.urange(Dims - 1), r[1]);
    launch(j, id);
    wait_done(st);
    if (!st[StDone]) fail("DONE not set after reset and a job");
  end
endtask
