// power_timer: mtime and the timer term of QACTIVE (power chapter, "mtime"; registers
// chapter, MTIME). rtc_i toggles throughout and mtime_o is checked at every cluster edge
// against the bench's count of rtc_i edges (tb_power), as is the timer term of QACTIVE.
// 1. In RUN, mtimecmp_min_i 5 edges ahead: QACTIVE rises once the count reaches it, and
//    falls once mtimecmp_min_i is all ones again.
// 2. mtimecmp_min_i far ahead and, two cycles later, 24 edges ahead (the second value waits
//    for the crossing), then a quiesce: the accept waits for the crossing. The cluster clock
//    is stopped after the accept for 4,000 SoC cycles: QACTIVE rises while it is stopped,
//    once the count reaches mtimecmp_min_i, and mtime advances by the edges of the stop.
// 3. mtimecmp_settling_i held high: the quiet condition is false, a denial by the timeout.

task automatic timer_wait_count(longint unsigned target, int unsigned limit = 20000);
  int unsigned n = 0;
  while ((rtc_rises < target) && (n < limit)) begin
    @(posedge soc_clk);
    n++;
  end
  if (rtc_rises < target) fail($sformatf("rtc_i edge %0d not reached", target));
endtask

task automatic test_timer();
  bit acc;
  longint unsigned target;
  longint unsigned mtime_before;
  longint unsigned rises_before;
  longint unsigned rises_stop;
  longint unsigned rises_rise;
  int unsigned n_stop;
  int unsigned t_rise;
  all_harts_parked();
  drain_ports();
  // 1. RUN.
  @(negedge clk) mtimecmp_min = 64'(rtc_rises + 5);
  target = rtc_rises + 5;
  timer_wait_count(target);
  wait_qactive(1'b1, "timer: count at mtimecmp_min_i", 40);
  repeat (20) @(posedge soc_clk);
  if (qactive !== 1'b1) fail("timer: QACTIVE fell with the timer pending");
  @(negedge clk) mtimecmp_min = '1;
  repeat (40) @(posedge soc_clk);
  wait_qactive(1'b0, "timer: mtimecmp_min_i all ones", 40);
  // 2. A compare value that crosses after the request; the accept waits for it.
  check_en = 1'b0;
  @(negedge clk) mtimecmp_min = 64'(rtc_rises + 100000);
  wait_clk(2);
  @(negedge clk) mtimecmp_min = 64'(rtc_rises + 24);
  target = rtc_rises + 24;
  qch_request(acc);
  if (!acc) fail("timer: idle cluster denied");
  $display("PERF power_timer_accept_cycles = %0d", t_accept - t_qreqn_fall + 1);
  if (t_accept - t_qreqn_fall + 1 <= 6) fail("timer: accepted before the crossing took the value");
  if (rtc_rises >= target) fail("timer: the compare value passed before the stop");
  mtime_before = mtime;
  rises_before = rtc_rises;
  @(negedge clk_free) clk_run = 1'b0;
  @(negedge clk_free);
  rises_stop = rtc_rises;
  t_rise = 0;
  rises_rise = 0;
  for (n_stop = 0; n_stop < 4000; n_stop++) begin
    @(posedge soc_clk);
    if ((t_rise == 0) && (qactive === 1'b1)) begin
      t_rise = n_stop;
      rises_rise = rtc_rises;
    end
  end
  if (t_rise == 0) fail("timer: QACTIVE never rose while the cluster clock was stopped");
  else if (rises_rise < target) fail("timer: QACTIVE rose before the count reached mtimecmp_min_i");
  $display("power bench: clock stopped %0d SoC cycles, %0d rtc_i edges, QACTIVE at edge %0d",
           n_stop, rtc_rises - rises_stop, rises_rise - rises_before);
  @(negedge clk_free) clk_run = 1'b1;
  qch_release();
  wait_clk(10);
  $display("PERF power_mtime_stop_advance = %0d (rtc_i edges %0d)", mtime - mtime_before,
           rises_until($realtime - 15ns) - rises_before);
  // mtime against the edge count (the same bounds as the check at every cluster edge).
  if ((mtime < rises_until($realtime - 15ns)) || (mtime > rises_until($realtime - 8ns))) begin
    fail($sformatf("timer: mtime %0d after the stop, %0d rtc_i edges", mtime, rtc_rises));
  end
  @(negedge clk) mtimecmp_min = '1;
  repeat (40) @(posedge soc_clk);
  wait_qactive(1'b0, "timer: mtimecmp_min_i all ones after the stop", 40);
  @(negedge clk) check_en = 1'b1;
  // 3. The settling flag keeps the quiet condition false.
  @(negedge clk) timeout = 16'd20;
  mtimecmp_settling = 1'b1;
  qch_request(acc);
  if (acc) fail("timer: accepted while mtimecmp_min_i was settling");
  qch_release();
  @(negedge clk) mtimecmp_settling = 1'b0;
  qch_request(acc);
  if (!acc) fail("timer: idle cluster denied");
  expect_latency("idle_accept", t_accept, t_qreqn_fall, 6);
  wait_clk(5);
  qch_release();
endtask
