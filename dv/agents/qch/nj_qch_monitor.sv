// nj_qch_monitor: protocol checker and event monitor of the Q-channel (AMBA Low Power
// Interface Specification, Q-Channel interface), sampling QREQn, QACCEPTn, QDENY and
// QACTIVE at every falling edge of the free-running cluster clock (clk_free), so it keeps
// checking while the SoC has stopped the cluster clock.
//
// Rules checked (each violation is an error that fails the test):
//   * QACCEPTn low together with QDENY high never occurs;
//   * the controller lowers QREQn only in Q_RUN and raises it only in Q_STOPPED or
//     Q_DENIED;
//   * the device lowers QACCEPTn only with QREQn low and QDENY low (Q_REQUEST to
//     Q_STOPPED), raises it only with QREQn high (Q_EXIT to Q_RUN), raises QDENY only with
//     QREQn low and QACCEPTn high (Q_REQUEST to Q_DENIED) and lowers it only with QREQn high
//     (Q_CONTINUE to Q_RUN);
//   * during reset the device drives QACCEPTn and QDENY low, so it leaves reset in Q_STOPPED
//     (QREQn low) or Q_EXIT (QREQn high; it then raises QACCEPTn), as the specification's
//     device reset rule says; the interface's rst_n is the cluster's reset;
//   * QACCEPTn and QDENY do not change while the cluster clock is stopped, and the SoC stops
//     the clock only in Q_STOPPED.
// Events go to the covergroups (nj_qch_cov): each request with its outcome and latency,
// exits and continues, QACTIVE rising per state.
class nj_qch_monitor;
  virtual nj_qch_if vif;
  nj_qch_cov cov;
  int unsigned errors = 0;
  int unsigned requests = 0;
  // Channel state (nj_qch_cov::qstate_e) and the time of its last change.
  int state = nj_qch_cov::QRun;
  longint unsigned t_request = 0;
  longint unsigned t_qactive_change = 0;
  bit qactive_at_request = 0;
  longint unsigned since_at_request = 0;
  // Set by the agent: the exit or continue was started because QACTIVE rose.
  bit leave_by_qactive = 0;
  bit clock_was_stopped = 0;
  // The device has left reset and QACCEPTn has not risen since: that rise ends the reset's
  // Q_EXIT or Q_STOPPED (counted by reset_exit), not a stop of a handshake.
  bit after_reset = 0;

  function new(virtual nj_qch_if vif, nj_qch_cov cov);
    this.vif = vif;
    this.cov = cov;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 10) $display("QCH MONITOR ERROR: %s (cycle %0d)", msg, vif.cycles);
  endfunction

  function int decode(bit qreqn, bit qacceptn, bit qdeny);
    case ({
      qreqn, qacceptn, qdeny
    })
      3'b110: return nj_qch_cov::QRun;
      3'b010: return nj_qch_cov::QRequest;
      3'b000: return nj_qch_cov::QStopped;
      3'b100: return nj_qch_cov::QExit;
      3'b011: return nj_qch_cov::QDenied;
      3'b111: return nj_qch_cov::QContinue;
      default: return -1;
    endcase
  endfunction

  task automatic run();
    bit p_req = 1'b1;
    bit p_acc = 1'b0;
    bit p_deny = 1'b0;
    bit p_act = 1'b0;
    bit p_run = 1'b1;
    bit in_reset = 1'b1;
    bit c_req;
    bit c_acc;
    bit c_deny;
    bit c_act;
    forever begin
      @(negedge vif.clk_free);
      c_req = (vif.qreqn === 1'b1);
      c_acc = (vif.qacceptn === 1'b1);
      c_deny = (vif.qdeny === 1'b1);
      c_act = (vif.qactive === 1'b1);
      if (!vif.rst_n) begin
        // The reset is asserted asynchronously: from the first sample on, QACCEPTn and QDENY
        // are low; QREQn may take either level (the device is released in Q_STOPPED or
        // Q_EXIT).
        if (vif.qacceptn !== 1'b0 || vif.qdeny !== 1'b0) begin
          error($sformatf("QACCEPTn %b QDENY %b during reset", vif.qacceptn, vif.qdeny));
        end
        in_reset = 1'b1;
        p_req = c_req;
        p_acc = 1'b0;
        p_deny = 1'b0;
        p_act = c_act;
        p_run = vif.clk_run;
        state = decode(c_req, 1'b0, 1'b0);
        continue;
      end
      if (in_reset) begin
        in_reset = 1'b0;
        after_reset = 1'b1;
        cov.reset_exit(!p_req);
      end
      if (!c_acc && c_deny) error("QACCEPTn low with QDENY high");
      // Controller (QREQn).
      if (!c_req && p_req && !(p_acc && !p_deny)) error("QREQn fell outside Q_RUN");
      if (c_req && !p_req && !(!p_acc || p_deny)) error("QREQn rose outside Q_STOPPED/Q_DENIED");
      // Device (QACCEPTn, QDENY), against QREQn before and after this interval.
      if (!c_acc && p_acc && (p_req || c_req || p_deny)) error("QACCEPTn fell outside Q_REQUEST");
      if (c_acc && !p_acc && (!p_req || !c_req)) error("QACCEPTn rose with QREQn low");
      if (c_deny && !p_deny && (p_req || c_req || !p_acc)) error("QDENY rose outside Q_REQUEST");
      if (!c_deny && p_deny && (!p_req || !c_req)) error("QDENY fell with QREQn low");
      // Clock controller.
      if ((c_acc != p_acc || c_deny != p_deny) && !p_run) begin
        error("QACCEPTn or QDENY changed while the cluster clock was stopped");
      end
      if (!vif.clk_run && p_run && !(!p_req && !p_acc)) error("clock stopped outside Q_STOPPED");
      events(p_req, p_acc, p_deny, c_req, c_acc, c_deny, c_act != p_act, c_act);
      p_req = c_req;
      p_acc = c_acc;
      p_deny = c_deny;
      p_act = c_act;
      p_run = vif.clk_run;
    end
  endtask

  function void events(bit p_req, bit p_acc, bit p_deny, bit c_req, bit c_acc, bit c_deny,
                       bit act_changed, bit act);
    int next = decode(c_req, c_acc, c_deny);
    if (act_changed) begin
      if (act) cov.qactive((next < 0) ? state : next, !vif.clk_run);
      t_qactive_change = vif.cycles;
    end
    if (!c_req && p_req) begin
      requests++;
      t_request = vif.cycles;
      qactive_at_request = act;
      since_at_request = vif.cycles - t_qactive_change;
      clock_was_stopped = 0;
    end
    if (!vif.clk_run) clock_was_stopped = 1;
    if (!c_acc && p_acc) begin
      cov.request(qactive_at_request, since_at_request, nj_qch_cov::OutAccept);
    end
    if (c_deny && !p_deny) begin
      cov.request(qactive_at_request, since_at_request, nj_qch_cov::OutDeny);
      // A denial by the drain timeout comes QCH_TIMEOUT cycles after the gate closed.
      cov.deny(vif.cycles - t_request >= longint'(vif.drain_timeout), vif.cycles - t_request);
    end
    if (c_acc && !p_acc) begin
      if (!after_reset) cov.leave(1'b1, leave_by_qactive, clock_was_stopped);
      after_reset = 0;
    end
    if (!c_deny && p_deny) cov.leave(1'b0, leave_by_qactive, 1'b0);
    if (next >= 0) state = next;
  endfunction
endclass
