// Test same_cycle: write jobs whose slots are pushed in the same cycle as they are reserved
// (the stream chapter allows a reserve and a push in one cycle, and the unit's checker
// allows a push of the slot reserved in that cycle), including the first slot of a write
// job on an idle unit. The FP subsystem itself always pushes at least four cycles after
// the reservation; this test covers the port as specified.
task automatic test_same_cycle();
  logic [31:0] st;
  int id;
  job_cfg_t j;
  push_delay_min = 0;
  push_delay_max = 0;
  for (int n = 0; n < 10; n++) begin
    u_mem.gnt_pct = 30 + 70 * (n % 2);
    j = rand_job(1 + rng_test.urange(Dims - 1), 1'b1);
    launch(j, id);
    wait_done(st);
    j.write = 1'b0;
    j.rep = 0;
    launch(j, id);
    wait_done(st);
  end
  push_delay_min = 1;
  push_delay_max = 5;
endtask
