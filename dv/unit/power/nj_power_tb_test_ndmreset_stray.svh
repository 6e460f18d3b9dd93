// power_ndmreset_stray: responses after ndmreset to transactions it dropped (power chapter,
// "Q-channel states": a B or last R that finds its count at zero leaves it at zero; debug chapter,
// "Reset and ndmreset"). The SoC is not reset by ndmreset, so it may still answer what the
// cluster's managers issued before it. A read on port 1 (refill), a write on port 2 (the
// cores' external accesses) and a read on port 3 (the narrow master), each held without its
// response by its subordinate, are outstanding; the bench's ndmreset request for 20 cycles
// drops them. After the release the SoC's answers arrive on the watched ports, one cycle
// each: a last R on port 1, a B on port 2 and a last R on port 3, 1 to 5 cycles after the
// checks resume in round 0 and 100 cycles after in round 1. Then QACTIVE must stay low and
// an idle quiesce must be accepted 6 cycles after QREQn is sampled low, as without the
// responses (and as before the rounds), and the channel leaves STOPPED; then a directed
// access on each watched port and a host write and read complete. Two rounds, then a
// denial by the timeout with a running hart.

task automatic stray_pulse(int unsigned m, bit is_b);
  @(negedge clk);
  if (is_b) port_stray_b[m] = 1'b1;
  else port_stray_r[m] = 1'b1;
  @(negedge clk);
  port_stray_b[m] = 1'b0;
  port_stray_r[m] = 1'b0;
endtask

task automatic ndmreset_stray_round(int unsigned round);
  bit acc;
  int unsigned n;
  int unsigned n_high;
  // Outstanding transactions on the three managers' ports, their responses withheld.
  @(negedge clk);
  port_rsp_hold = '1;
  for (int m = 1; m < NumMon; m++) begin
    port_cmd_write[m] = (m == 2);
    port_cmd_valid[m] = 1'b1;
  end
  n = 0;
  while ((n < 2000) && !((u_ref.rd_cnt[1] == 1) && (u_ref.wr_cnt[2] == 1) &&
                         (u_ref.rd_cnt[3] == 1))) begin
    @(negedge clk);
    n++;
  end
  if (n >= 2000) fail("ndmreset_stray: the held transactions did not become outstanding");
  wait_clk(10);
  // ndmreset for 20 cycles; the managers withdraw their accesses.
  @(negedge clk);
  check_en = 1'b0;
  ndm_req = 1'b1;
  wait_clk(20);
  @(negedge clk);
  ndm_req = 1'b0;
  port_cmd_valid = '0;
  port_rsp_hold = '0;
  wait_clk(4);
  @(negedge clk) check_en = 1'b1;
  // The SoC's answers to the dropped transactions.
  wait_clk((round == 0) ? 1 + rng_test.urange(4) : 100);
  stray_pulse(1, 1'b0);
  stray_pulse(2, 1'b1);
  stray_pulse(3, 1'b0);
  wait_clk(20);
  wait_qactive(1'b0, "ndmreset_stray: after the stray responses, nothing offered", 4);
  n_high = 0;
  for (int i = 0; i < 100; i++) begin
    @(posedge soc_clk);
    if (qactive !== 1'b0) n_high++;
  end
  if (n_high != 0) begin
    fail($sformatf("ndmreset_stray: QACTIVE high at %0d of 100 SoC edges", n_high));
  end
  @(negedge clk) timeout = 16'd256;
  qch_request(acc);
  if (!acc) fail("ndmreset_stray: idle cluster denied after the stray responses");
  expect_latency("ndmreset_stray_idle_accept", t_accept, t_qreqn_fall, 6);
  wait_clk(5);
  qch_release();
  // Every port works: a directed access on each watched port and on the host port.
  @(negedge clk);
  for (int m = 1; m < NumMon; m++) begin
    port_cmd_write[m] = (m != 2);
    port_cmd_valid[m] = 1'b1;
  end
  n = 0;
  while ((n < 2000) && (port_cmd_valid != '0)) begin
    @(negedge clk);
    port_cmd_valid &= ~port_cmd_done;
    n++;
  end
  if (n >= 2000) fail("ndmreset_stray: a directed access after the reset did not complete");
  @(negedge clk) port_cmd_valid = '0;
  host_write(HostBase + 32'h90, 64'h5757_0000_0000_0000 + 64'(round));
  host_read_expect(HostBase + 32'h90, 64'h5757_0000_0000_0000 + 64'(round));
endtask

task automatic test_ndmreset_stray();
  bit acc;
  all_harts_parked();
  drain_ports();
  qch_request(acc);
  if (!acc) fail("ndmreset_stray: idle cluster denied");
  expect_latency("idle_accept", t_accept, t_qreqn_fall, 6);
  wait_clk(5);
  qch_release();
  for (int unsigned r = 0; r < 2; r++) ndmreset_stray_round(r);
  // Every channel state: one denial by the timeout with a running hart.
  @(negedge clk) timeout = 16'd10;
  set_hart(TestHart, st(0, 0, 0));
  qch_request(acc);
  if (acc) fail("ndmreset_stray: accepted with a running hart");
  qch_release();
  set_hart(TestHart, st(1, 0, 0));
endtask
