// power_reset_stopped: the device side of the Q-channel at reset (AMBA Low Power Interface
// Specification, Q-Channel interface, device reset; power chapter, "Q-channel states"). The
// bench plays a standard Q-channel controller that resets into Q_STOPPED: QREQn low before
// and through reset, released in either order with 0 to 7 SoC cycles between the two
// resets. The controller must stay in STOPPED (QACCEPTn and QDENY low, stops high, host gate
// closed) for as long as QREQn stays low (20 to 200 cycles); a host write or read issued
// while it does is held at the closed gate, raises QACTIVE and gets no response. Then QREQn
// rises: QACCEPTn rises 4 cycles after QREQn is sampled high (STOPPED to EXIT to RUN), and
// the held access completes with its data. Alternate rounds reset with QREQn high at the
// release (QACCEPTn 4 cycles after the release, tb_power's apply_reset). Every cycle is
// also compared with the reference model. The rounds end with an accept and a denial by the
// timeout (every channel state is reached).

task automatic reset_stopped_round(int unsigned round, bit soc_first, int unsigned gap,
                                   bit write);
  int unsigned hold;
  int unsigned n;
  logic [63:0] d;
  logic [63:0] wdata;
  logic [31:0] addr;
  nj_axi_resp_e r;
  wdata = 64'h0bad_cafe_0000_0000 | 64'(round);
  addr  = HostBase + 32'h40 + 32'(round % 8) * 32'h8;
  check_en = 1'b0;
  // The controller resets with the SoC: QREQn low before the resets are asserted.
  drive_qreqn(1'b0);
  @(negedge clk);
  rst_n = 1'b0;
  soc_rst_n = 1'b0;
  repeat (4) @(posedge soc_clk);
  if (soc_first) begin
    @(negedge soc_clk) soc_rst_n = 1'b1;
    repeat (gap) @(negedge soc_clk);
    release_cluster_reset();
  end else begin
    release_cluster_reset();
    repeat (gap) @(negedge soc_clk);
    @(negedge soc_clk) soc_rst_n = 1'b1;
  end
  // STOPPED for as long as QREQn stays low; a host access waits at the closed gate.
  hold = rng_test.urange(200, 20);
  host_access_start(write, addr, wdata);
  n = 0;
  while (n < hold) begin
    @(negedge clk);
    n++;
    if (qacceptn !== 1'b0 || qdeny !== 1'b0) begin
      fail($sformatf("reset stopped: QACCEPTn %b QDENY %b with QREQn low after reset", qacceptn,
                     qdeny));
      break;
    end
    if (!host_stop || !dma_launch_stop || !host_closed) begin
      fail("reset stopped: stops low or host gate open with QREQn low after reset");
      break;
    end
    if (host_cmd_done) begin
      fail("reset stopped: host access completed while stopped");
      break;
    end
  end
  if (qactive !== 1'b1) fail("reset stopped: QACTIVE low with a host access held");
  // QREQn rises: EXIT, then RUN.
  drive_qreqn(1'b1);
  n = 0;
  while ((!qacceptn || qdeny) && (n < 20)) begin
    @(negedge clk);
    n++;
  end
  #0.1;
  if (!qacceptn || qdeny) begin
    fail("reset stopped: no RUN after QREQn rose");
  end else begin
    expect_latency("reset_stopped_exit", t_exit, t_qreqn_rise, 4);
  end
  host_access_wait(d, r);
  if (r != AxiRespOkay) fail("reset stopped: held host access not OKAY");
  if (write) begin
    host_read_expect(addr, wdata);
  end else if (d !== {addr, ~addr}) begin
    // A word the bench memory has not written reads as its address and its complement.
    fail($sformatf("reset stopped: held host read returned %h", d));
  end
  wait_clk(2);
endtask

task automatic test_reset_stopped();
  bit acc;
  all_harts_parked();
  for (int unsigned round = 0; round < 8; round++) begin
    reset_stopped_round(round, round[0], rng_test.urange(7), round[1]);
    // QREQn high at the release: through EXIT to RUN.
    apply_reset();
  end
  @(negedge clk) timeout = 16'd10;
  qch_request(acc);
  if (!acc) fail("reset stopped: idle cluster denied");
  qch_release();
  set_hart(TestHart, st(0, 0, 0));
  qch_request(acc);
  if (acc) fail("reset stopped: accepted with a running hart");
  qch_release();
  set_hart(TestHart, st(1, 0, 0));
endtask
