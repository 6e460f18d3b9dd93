// power_quiet_window: the quiet condition sees a watched port's activity in the same cycle
// as the harts' status (power chapter, "Quiesce conditions": every hart parked or asleep,
// and nothing presented or outstanding on any watched port). In REQUEST, with the host gate
// closed and every other condition met, one directed access (a write: AW with its W beat;
// a read: AR) first appears on a watched port in the cycle in which the status of the last
// running hart turns quiet (asleep in WFI), or one cycle before it. The controller must not
// accept before the access has completed (tb_power: no watched transaction outstanding at
// the accept), and accepts three cycles after the cycle of its completion (B or last R
// handshake; the port is idle from the next cycle, the quiet condition is registered one
// cycle later, QACCEPTn one after that). Every port of the refill manager, the cores'
// external accesses and the narrow master, both directions, both offsets; then one denial
// by the timeout (every channel state is reached).

task automatic quiet_window_round(int unsigned m, bit write, int unsigned lead);
  bit done = 1'b0;
  longint unsigned t_done = 0;
  longint unsigned t_acc = 0;
  int unsigned n;
  drain_ports();
  @(negedge clk) timeout = 16'd200;
  set_hart(TestHart, st(0, 0, 0));
  drive_qreqn(1'b0);
  wait_gate_closed();
  wait_clk(4);
  if (!qacceptn || qdeny) fail("quiet window: left REQUEST with a running hart");
  // The manager presents the access from the next rising edge on; the status turns quiet
  // lead cycles after that presentation.
  @(negedge clk);
  port_cmd_write[m] = write;
  port_cmd_valid[m] = 1'b1;
  repeat (lead + 1) @(negedge clk);
  hart_status[TestHart] = st(0, 1, 0);
  n = 0;
  while (qacceptn && !qdeny && (n < 400)) begin
    @(negedge clk);
    if (port_cmd_done[m] && !done) begin
      done   = 1'b1;
      t_done = cyc;
    end
    n++;
  end
  t_acc = cyc;
  if (qdeny) fail($sformatf("quiet window: port %0d %s lead %0d denied", m,
                            write ? "write" : "read", lead));
  if (qacceptn) fail("quiet window: no accept");
  // port_cmd_done is a register: it is high in the cycle after the B or last R handshake.
  if (!done) begin
    fail($sformatf("quiet window: accepted before the %s on port %0d completed (lead %0d)",
                   write ? "write" : "read", m, lead));
  end else begin
    $display("PERF power_quiet_window_accept_after_rsp_cycles = %0d (port %0d %s lead %0d)",
             t_acc - t_done + 1, m, write ? "write" : "read", lead);
    if (t_acc - t_done + 1 != 3) fail("quiet window: accept not 3 cycles after the response");
  end
  n = 0;
  while (!done && (n < 400)) begin
    @(negedge clk);
    done = port_cmd_done[m];
    n++;
  end
  port_cmd_valid[m] = 1'b0;
  #0.1;
  wait_clk(3);
  qch_release();
endtask

task automatic test_quiet_window();
  bit acc;
  lat_max = 6;
  for (int unsigned m = 1; m < NumMon; m++) begin
    for (int unsigned lead = 0; lead < 2; lead++) begin
      quiet_window_round(m, 1'b1, lead);
      quiet_window_round(m, 1'b0, lead);
    end
  end
  // A running hart: denial by the timeout (DENIED and CONTINUE).
  @(negedge clk) timeout = 16'd10;
  set_hart(TestHart, st(0, 0, 0));
  qch_request(acc);
  if (acc) fail("accepted with a running hart");
  qch_release();
  set_hart(TestHart, st(1, 0, 0));
  drain_ports();
endtask
