// Test perf: sustained element rate of a read job of 1024 elements with the consumer
// popping whenever an element is valid, first with every request granted at once (target
// 1.0 element per cycle at edge_main, one per two cycles with two credits at sensor_node),
// then under random grant delays; and the write rate with pushes in every cycle.
task automatic measure_read(int gnt_pct, output real rate);
  logic [31:0] st;
  int id;
  job_cfg_t j;
  u_mem.gnt_pct = gnt_pct;
  pop_pct = 100;
  j = rand_job(1, 1'b0);
  j.rep = 0;
  j.bound[0] = 1023;
  j.stride[0] = 32'(ElemBytes);
  j.base = TcdmBase + 32'h100;
  first_pop_cyc = -1;
  launch(j, id);
  wait_done(st);
  rate = real'(1024) / real'(last_pop_cyc - first_pop_cyc + 1);
endtask

task automatic test_perf();
  real rate;
  real rate_rnd;
  real wrate;
  logic [31:0] st;
  int id;
  int g0;
  job_cfg_t j;
  measure_read(100, rate);
  $display("PERF stream_elements_per_cycle = %0.3f", rate);
  measure_read(70, rate_rnd);
  $display("PERF stream_elements_per_cycle_grant70 = %0.3f", rate_rnd);
  measure_read(40, rate_rnd);
  $display("PERF stream_elements_per_cycle_grant40 = %0.3f", rate_rnd);
  // write rate: reservations whenever a slot is free, pushes without delay
  u_mem.gnt_pct = 100;
  reserve_pct = 100;
  push_delay_max = 1;
  j = rand_job(1, 1'b1);
  j.bound[0] = 1023;
  j.stride[0] = 32'(ElemBytes);
  j.base = TcdmBase + 32'h100;
  g0 = grant_log_cnt;
  grant_mark = g0 + 1;
  launch(j, id);
  wait_done(st);
  wrate = real'(1024) / real'(last_grant_cyc - first_grant_cyc + 1);
  $display("PERF stream_write_elements_per_cycle = %0.3f", wrate);
  push_delay_max = 5;
  if (Depth >= 4 && rate < 0.99) begin
    fail($sformatf("read rate %0.3f elements per cycle below the target 1.0", rate));
  end
  if (Depth == 2 && rate < 0.49) fail($sformatf("read rate %0.3f below 0.5", rate));
endtask
