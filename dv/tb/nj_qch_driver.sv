// nj_qch_driver: minimal Q-channel controller of the test bench, serving the host mailbox's
// Q-channel requests (nj_ral_dpi.c, the driver's nj_quiesce and nj_unquiesce).
//
// request(): in RUN, lowers QREQn at a SoC clock edge and counts cluster cycles until
// QACCEPTn falls (accept: the channel stays STOPPED, returns 0) or QDENY rises (denial:
// raises QREQn, waits for QDENY to fall, returns 5), or the timeout passes (returns 4 with
// QREQn left low, as the protocol allows no withdrawal). release(): in STOPPED, raises QREQn
// and waits for QACCEPTn to rise (returns 0). Every accept prints
// "PERF qch_accept_cycles = <n> cycles". Values sampled at the falling edge of the cluster
// clock. The full agent with covergroups is dv/agents/qch.
//
// Host mailbox op 2 (request_auto_exit): a request as op 0; after an accept a watcher acts
// as the SoC's power controller: it waits for QACTIVE (a host access or interrupt waiting
// while stopped), records the cluster cycles from the accept, checks that no host-slave
// response (R or B valid) appears while QACCEPTn is low (an error otherwise), and ends the
// stopped state. Op 3 (status) returns bit 0 QACTIVE seen while stopped, bit 1 the watcher
// ended the stop, bit 2 a host response appeared while stopped, bits 63:32 the cycles from
// the accept to QACTIVE.
class nj_qch_driver;
  virtual nj_qch_if vif;
  int unsigned accepts = 0;
  int unsigned denials = 0;
  int unsigned errors = 0;
  bit qactive_seen = 0;
  bit auto_exited = 0;
  bit rsp_while_stopped = 0;
  longint unsigned qactive_cycles = 0;

  function new(virtual nj_qch_if vif);
    this.vif = vif;
    vif.qreqn = 1'b1;
  endfunction

  // Waits until `cond` of QACCEPTn/QDENY holds; returns the cluster cycles waited or -1.
  task automatic wait_outputs(bit want_acceptn, bit want_deny, bit any_of, longint unsigned limit,
                              output longint cycles);
    cycles = 0;
    forever begin
      @(negedge vif.clk);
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
    $display("PERF qch_accept_cycles = %0d cycles", cycles);
    resp = 0;
  endtask

  task automatic request_auto_exit(longint unsigned timeout, output longint cycles,
                                   output int resp);
    request(timeout, cycles, resp);
    qactive_seen = 0;
    auto_exited = 0;
    rsp_while_stopped = 0;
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
      @(negedge vif.clk);
      if (vif.host_rsp_valid === 1'b1 && vif.qacceptn === 1'b0) rsp_while_stopped = 1;
      if (vif.qactive === 1'b1) break;
    end
    qactive_seen = 1;
    qactive_cycles = vif.cycles - t0;
    $display("QCH: QACTIVE %0d cluster cycles after the accept; ending the stop", qactive_cycles);
    release_stop(100000, exit_cycles, exit_resp);
    if (exit_resp != 0) begin
      errors++;
      $display("QCH ERROR: QACCEPTn did not rise after QREQn");
    end
    auto_exited = 1;
  endtask

  function longint unsigned status();
    return {32'(qactive_cycles), 29'h0, rsp_while_stopped, auto_exited, qactive_seen};
  endfunction

  task automatic release_stop(longint unsigned timeout, output longint cycles, output int resp);
    if (vif.qacceptn) begin
      resp = 0;
      cycles = 0;
      return;
    end
    @(posedge vif.soc_clk);
    vif.qreqn <= 1'b1;
    wait_outputs(1'b1, 1'b0, 1'b0, timeout, cycles);
    resp = (cycles < 0) ? 4 : 0;
  endtask
endclass
