// power_ndmreset: counts of transactions dropped by ndmreset (power chapter, "Resets"; debug
// chapter, "Reset and ndmreset": the ports take the system reset, transactions outstanding
// at ndmreset are dropped, the power controller keeps its Q-channel state). A host write
// whose B the host memory withholds is outstanding on the watched host port and at the SoC
// face of the host bridge, and a write or read whose response its subordinate withholds on
// each other watched port; QACTIVE is high and a quiesce is denied by the timeout. Then the
// bench's ndmreset request for 20 cycles, the directed accesses withdrawn: 200 cycles later
// nothing is offered anywhere, QACTIVE is low and stays low, an idle quiesce is accepted 6
// cycles after QREQn is sampled low (the figure of a cluster that never had the
// transactions), the channel leaves STOPPED, and the host port works again. Two rounds.

task automatic ndmreset_round(int unsigned round);
  bit acc;
  int unsigned n;
  int unsigned n_high;
  // Outstanding transactions on every watched port.
  @(negedge clk);
  host_b_hold = 1'b1;
  port_rsp_hold = '1;
  host_access_start(1'b1, HostBase + 32'h40 + 32'(8 * round), 64'hfeed_0000_0000_0000 + 64'(round));
  @(negedge clk);
  for (int m = 1; m < NumMon; m++) begin
    port_cmd_write[m] = (m == 1);
    port_cmd_valid[m] = 1'b1;
  end
  n = 0;
  while ((n < 2000) && !((u_ref.wr_cnt[0] == 1) && (u_ref.wr_cnt[1] == 1) &&
                         (u_ref.rd_cnt[2] == 1) && (u_ref.rd_cnt[3] == 1))) begin
    @(negedge clk);
    n++;
  end
  if (n >= 2000) fail("ndmreset: the held transactions did not become outstanding");
  wait_clk(20);
  wait_qactive(1'b1, "ndmreset: host write outstanding at the SoC face");
  @(negedge clk) timeout = 16'd20;
  qch_request(acc);
  if (acc) fail("ndmreset: accepted with transactions outstanding");
  qch_release();
  // ndmreset for 20 cycles; the host and the ports' managers withdraw their accesses.
  @(negedge clk);
  check_en = 1'b0;
  ndm_req = 1'b1;
  wait_clk(20);
  @(negedge clk);
  ndm_req = 1'b0;
  host_cmd_valid = 1'b0;
  port_cmd_valid = '0;
  host_b_hold = 1'b0;
  port_rsp_hold = '0;
  wait_clk(8);
  @(negedge clk) check_en = 1'b1;
  wait_clk(192);
  if (soc_host_req.aw_valid || soc_host_req.w_valid || soc_host_req.ar_valid) begin
    fail("ndmreset: a host request offered after the reset");
  end
  wait_qactive(1'b0, "ndmreset: 200 cycles after the reset, nothing offered", 4);
  n_high = 0;
  for (int i = 0; i < 200; i++) begin
    @(posedge soc_clk);
    if (qactive !== 1'b0) n_high++;
  end
  if (n_high != 0) fail($sformatf("ndmreset: QACTIVE high at %0d of 200 SoC edges", n_high));
  @(negedge clk) timeout = 16'd256;
  qch_request(acc);
  if (!acc) fail("ndmreset: idle cluster denied after ndmreset");
  expect_latency("ndmreset_idle_accept", t_accept, t_qreqn_fall, 6);
  wait_clk(5);
  qch_release();
  host_write(HostBase + 32'h80, 64'h0bad_cafe_0000_0000 + 64'(round));
  host_read_expect(HostBase + 32'h80, 64'h0bad_cafe_0000_0000 + 64'(round));
endtask

task automatic test_ndmreset();
  bit acc;
  all_harts_parked();
  drain_ports();
  qch_request(acc);
  if (!acc) fail("ndmreset: idle cluster denied");
  expect_latency("idle_accept", t_accept, t_qreqn_fall, 6);
  wait_clk(5);
  qch_release();
  for (int unsigned r = 0; r < 2; r++) ndmreset_round(r);
  // Every channel state: one denial by the timeout with a running hart.
  @(negedge clk) timeout = 16'd10;
  set_hart(TestHart, st(0, 0, 0));
  qch_request(acc);
  if (acc) fail("ndmreset: accepted with a running hart");
  qch_release();
  set_hart(TestHart, st(1, 0, 0));
endtask
