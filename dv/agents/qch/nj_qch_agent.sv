// nj_qch_agent: Q-channel agent of the test bench. Plays the SoC's power controller (QREQn)
// and its clock controller (the cluster clock enable clk_run), serving the host mailbox's
// Q-channel requests (nj_ral_dpi.c: the driver's nj_quiesce and nj_unquiesce, and the
// bench's own ops), and holds the protocol monitor and the covergroups (nj_qch_monitor,
// nj_qch_cov). Every wait counts cycles of the free-running cluster clock (clk_free),
// sampled at its falling edge, so the agent works while the cluster clock is stopped.
//
// request() (op 0): in Q_RUN, lowers QREQn at a SoC clock edge and waits for QACCEPTn low
// (accept: returns 0; the clock controller then stops the cluster clock after 1 to 4
// cycles) or QDENY high (denial: raises QREQn, waits for QDENY low, returns 5), or the
// timeout (returns 4, QREQn left low: the protocol allows no withdrawal). release_stop()
// (op 1): in Q_STOPPED, restarts the cluster clock, lets 2 to 8 cycles pass, raises QREQn
// and waits for QACCEPTn high. Every accept prints "PERF qch_accept_cycles = <n> cycles".
// +qch_no_clock_stop keeps the clock running through Q_STOPPED. +qch_min_stop=<n> makes the
// clock controller keep the cluster clock stopped for at least n cycles once it has stopped
// it: release_stop() waits until then, so a quiesce ended at once still stops the clock for
// n cycles (each restart prints "PERF qch_stopped_cycles = <n> cycles").
//
// Op 2 (request_auto_exit): a request as op 0; after an accept a watcher waits for QACTIVE
// (a host access, DMI request or external interrupt waiting while stopped), records the
// cycles from the accept, records any host-slave response (R or B valid) or DMI response
// while QACCEPTn is low, and ends the stop as release_stop() does. Op 3 (status): bit 0
// QACTIVE seen while stopped, bit 1 the watcher ended the stop, bit 2 a host or DMI
// response appeared while stopped, bit 3 the cluster clock was stopped, bits 63:32 the
// cycles from the accept to QACTIVE. Op 4 (served by the host agent): QACTIVE's level now,
// in bit 0. Op 5 (request_post): a request as op 0, started in the background `delay` SoC
// cycles later, so the host program can go on (e.g. with DMI writes) while QREQn is low; op
// 6 (post_result): bit 32 the request has completed, bits 31:0 its cycles (QREQn falling to
// QACCEPTn or QDENY), bits 47:40 its response; the host program waits for completion before
// any other Q-channel request. qreqn_fall_cycle: the clk_free cycle (vif.cycles) of the last
// QREQn fall (op 7).
//
// Reset (AMBA Low Power Interface Specification, Q-Channel interface, device reset): the
// device leaves reset in Q_EXIT (QREQn high at the release; it raises QACCEPTn, printed as
// "PERF qch_reset_exit_cycles", cluster cycles from the release of the cluster's reset pin)
// or in Q_STOPPED (QREQn low). By default the controller holds QREQn high through reset.
// With +qch_reset_stopped it behaves as a controller that resets into Q_STOPPED: QREQn low
// before and through every reset; after the release the clock controller stops the cluster
// clock (4 to 8 cycles after the release, so the cluster's reset synchronizers have
// released, then 1 to 4 more) and a watcher ends the stop as for op 2 when QACTIVE rises
// (the host program's first access waits at the closed host gate): the clock restarts, QREQn
// rises, QACCEPTn rises ("PERF qch_reset_stopped_exit_cycles", QREQn rising to QACCEPTn
// rising). Op 3 then reports that stop.
//
// Every accept is checked against the SoC's memory models (soc_mems, set by the environment):
// QACCEPTn must not fall while one of them holds an accepted request it has not answered
// (power chapter, quiet condition: every accepted AR has had its last R, every AW its B).
class nj_qch_agent;
  virtual nj_qch_if vif;
  nj_qch_cov cov;
  nj_qch_monitor mon;
  bit clock_stop = 1;
  bit reset_stopped = 0;
  bit stop_from_reset = 0;
  int unsigned accepts = 0;
  int unsigned denials = 0;
  int unsigned errors = 0;
  bit stopped = 0;
  bit clock_stopped = 0;
  bit qactive_seen = 0;
  bit auto_exited = 0;
  bit rsp_while_stopped = 0;
  longint unsigned qactive_cycles = 0;
  longint unsigned stopped_cycles = 0;
  longint unsigned min_stop = 0;
  longint unsigned last_stop = 0;
  nj_axi_mem_probe soc_mems[$];
  bit post_done = 1;
  int post_resp = 0;
  longint post_cycles = 0;
  longint unsigned qreqn_fall_cycle = 0;

  function new(virtual nj_qch_if vif);
    this.vif = vif;
    cov = new();
    mon = new(vif, cov);
    clock_stop = !$test$plusargs("qch_no_clock_stop");
    reset_stopped = $test$plusargs("qch_reset_stopped");
    if (!$value$plusargs("qch_min_stop=%d", min_stop)) min_stop = 0;
    vif.qreqn = !reset_stopped;
    vif.clk_run = 1'b1;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 10) $display("QCH AGENT ERROR: %s", msg);
  endfunction

  task automatic run();
    fork
      mon.run();
      reset_control();
    join_none
  endtask

  // The controller through each reset of the cluster (vif.rst_n, the cluster's reset pin).
  task automatic reset_control();
    longint cycles;
    forever begin
      if (vif.rst_n !== 1'b0) @(negedge vif.rst_n);
      // The controller and the clock controller reset with the cluster: clock running, QREQn
      // high (Q_EXIT at the release) or, with +qch_reset_stopped, low (Q_STOPPED).
      vif.qreqn <= !reset_stopped;
      vif.clk_run <= 1'b1;
      stopped = reset_stopped;
      stop_from_reset = reset_stopped;
      @(posedge vif.rst_n);
      if (!reset_stopped) begin
        wait_outputs(1'b1, 1'b0, 1'b0, 100, cycles);
        if (cycles < 0) error("QACCEPTn did not rise after the reset with QREQn high");
        else $display("PERF qch_reset_exit_cycles = %0d cycles", cycles);
      end else begin
        qactive_seen = 0;
        auto_exited = 0;
        rsp_while_stopped = 0;
        clock_stopped = 0;
        repeat ($urandom_range(8, 4)) @(negedge vif.clk_free);
        if (vif.qacceptn !== 1'b0 || vif.qdeny !== 1'b0) begin
          error("not in Q_STOPPED after the reset with QREQn low");
        end
        stop_clock();
        fork
          watch_stopped();
        join_none
      end
    end
  endtask

  // Waits until the QACCEPTn/QDENY condition holds; cycles is the count waited or -1.
  task automatic wait_outputs(bit want_acceptn, bit want_deny, bit any_of, longint unsigned limit,
                              output longint cycles);
    cycles = 0;
    forever begin
      @(negedge vif.clk_free);
      cycles++;
      if (any_of ? (vif.qacceptn == want_acceptn || vif.qdeny == want_deny) :
          (vif.qacceptn == want_acceptn && vif.qdeny == want_deny)) begin
        return;
      end
      if (limit != '1 && cycles > limit) begin
        cycles = -1;
        return;
      end
    end
  endtask

  // Clock controller: stops the cluster clock in Q_STOPPED.
  task automatic stop_clock();
    if (!clock_stop) return;
    repeat ($urandom_range(4, 1)) @(negedge vif.clk_free);
    vif.clk_run <= 1'b0;
    clock_stopped = 1;
    stopped_cycles = vif.cycles;
  endtask

  // Clock controller: restarts the cluster clock before QREQn rises.
  task automatic start_clock();
    if (vif.clk_run) return;
    while (vif.cycles - stopped_cycles < min_stop) @(negedge vif.clk_free);
    vif.clk_run <= 1'b1;
    last_stop = vif.cycles - stopped_cycles;
    $display("QCH: cluster clock restarted after %0d stopped cycles", last_stop);
    $display("PERF qch_stopped_cycles = %0d cycles", last_stop);
    repeat ($urandom_range(8, 2)) @(negedge vif.clk_free);
  endtask

  task automatic request(longint unsigned timeout, output longint cycles, output int resp);
    longint waited;
    wait_outputs(1'b1, 1'b0, 1'b0, timeout, waited);
    if (waited < 0) begin
      resp = 4;
      cycles = 0;
      return;
    end
    @(posedge vif.soc_clk);
    vif.qreqn <= 1'b0;
    qreqn_fall_cycle = vif.cycles;
    wait_outputs(1'b0, 1'b1, 1'b1, timeout, cycles);
    if (cycles < 0) begin
      resp = 4;
      return;
    end
    if (vif.qdeny) begin
      denials++;
      $display("QCH: denied after %0d cluster cycles", cycles);
      @(posedge vif.soc_clk);
      vif.qreqn <= 1'b1;
      wait_outputs(1'b1, 1'b0, 1'b0, '1, waited);
      resp = 5;
      return;
    end
    accepts++;
    stopped = 1;
    clock_stopped = 0;
    foreach (soc_mems[i]) begin
      longint unsigned open = soc_mems[i].query(nj_axi_mem_probe::QOpen, 0);
      if (open != 0) begin
        error($sformatf(
              "QACCEPTn fell while the SoC memory %s holds %0d unanswered requests",
              soc_mems[i].probe_name(),
              open
              ));
      end
    end
    $display("PERF qch_accept_cycles = %0d cycles", cycles);
    cov.accept(longint'(cycles), clock_stop);
    stop_clock();
    resp = 0;
  endtask

  // Op 5: request() in the background, delay SoC cycles from now; op 6 reads the outcome.
  task automatic request_post(int unsigned delay, longint unsigned timeout);
    post_done = 0;
    fork
      begin
        repeat (delay) @(posedge vif.soc_clk);
        request(timeout, post_cycles, post_resp);
        post_done = 1;
      end
    join_none
  endtask

  function longint unsigned post_result();
    return {16'h0, 8'(post_resp), 7'h0, post_done, 32'(post_cycles)};
  endfunction

  task automatic request_auto_exit(longint unsigned timeout, output longint cycles,
                                   output int resp);
    qactive_seen = 0;
    auto_exited = 0;
    rsp_while_stopped = 0;
    request(timeout, cycles, resp);
    if (resp != 0) return;
    fork
      watch_stopped();
    join_none
  endtask

  task automatic watch_stopped();
    longint unsigned t0;
    longint exit_cycles;
    int exit_resp;
    t0 = vif.cycles;
    forever begin
      @(negedge vif.clk_free);
      if (vif.qacceptn === 1'b0 &&
          (vif.host_rsp_valid === 1'b1 || vif.dmi_rsp_valid === 1'b1)) begin
        rsp_while_stopped = 1;
      end
      if (!stopped) return;  // ended by the host program
      if (vif.qactive === 1'b1) break;
    end
    qactive_seen = 1;
    qactive_cycles = vif.cycles - t0;
    $display("QCH: QACTIVE %0d cluster cycles after the %s; ending the stop", qactive_cycles,
             stop_from_reset ? "clock stop out of reset" : "accept");
    mon.leave_by_qactive = 1;
    release_stop(100000, exit_cycles, exit_resp);
    mon.leave_by_qactive = 0;
    if (exit_resp != 0) error("QACCEPTn did not rise after QREQn");
    else if (stop_from_reset) begin
      $display("PERF qch_reset_stopped_exit_cycles = %0d cycles", exit_cycles);
    end
    stop_from_reset = 0;
    auto_exited = 1;
  endtask

  function longint unsigned status();
    return {
      32'(qactive_cycles), 28'h0, clock_stopped, rsp_while_stopped, auto_exited, qactive_seen
    };
  endfunction

  task automatic release_stop(longint unsigned timeout, output longint cycles, output int resp);
    if (vif.qacceptn) begin
      resp = 0;
      cycles = 0;
      return;
    end
    start_clock();
    @(posedge vif.soc_clk);
    vif.qreqn <= 1'b1;
    wait_outputs(1'b1, 1'b0, 1'b0, timeout, cycles);
    stopped = 0;
    resp = (cycles < 0) ? 4 : 0;
  endtask

  function int unsigned all_errors();
    return errors + mon.errors;
  endfunction

  function void dump(int fd);
    cov.dump(fd);
  endfunction
endclass
