// nj_qch_cov: functional coverage of the Q-channel, sampled by the Q-channel monitor at each
// handshake. Covergroups feed Verilator's --coverage-user database; since get_coverage()
// returns 0 under Verilator, every point is also counted by name (q.<point>) and written to
// cover_counts.txt at the end of the test.
//
//   cg_request  request timing against activity: QACTIVE at the fall of QREQn and the
//               cycles since QACTIVE last changed, crossed with the outcome
//   cg_accept   accept latency classes, clock stopped after it or not
//   cg_deny     denial by activity or by the drain timeout, latency classes
//   cg_leave    exit (STOPPED) and continue (DENIED): what ended the state, clock state
//   cg_qactive  QACTIVE rising per channel state, with the cluster clock running or stopped
//   cg_reset    the state the device is released from reset in: Q_STOPPED (QREQn low) or
//               Q_EXIT (QREQn high)
class nj_qch_cov;
  int unsigned counts[string];

  typedef enum int {
    OutAccept = 0,
    OutDeny = 1
  } outcome_e;

  // Channel states of the AMBA Low Power Interface Specification, Q-Channel.
  typedef enum int {
    QRun = 0,
    QRequest = 1,
    QStopped = 2,
    QExit = 3,
    QDenied = 4,
    QContinue = 5
  } qstate_e;

  covergroup cg_request with function sample (
      bit qactive, longint unsigned since_change, int outcome
  );
    cp_qactive: coverpoint qactive {bins idle = {0}; bins active = {1};}
    cp_since: coverpoint since_change {
      bins near = {[0 : 3]}; bins recent = {[4 : 31]}; bins settled = {[32 : $]};
    }
    cp_outcome: coverpoint outcome {bins accept = {OutAccept}; bins deny = {OutDeny};}
    x_activity_outcome: cross cp_qactive, cp_outcome;
    x_since_outcome: cross cp_since, cp_outcome;
  endgroup

  covergroup cg_accept with function sample (longint unsigned cycles, bit clock_stop);
    cp_cycles: coverpoint cycles {
      bins idle = {[0 : 7]}; bins within_target = {[8 : 20]}; bins drained = {[21 : $]};
    }
    cp_clock_stop: coverpoint clock_stop;
  endgroup

  covergroup cg_deny with function sample (bit by_timeout, longint unsigned cycles);
    cp_reason: coverpoint by_timeout {bins activity = {0}; bins timeout = {1};}
    cp_cycles: coverpoint cycles {bins fast = {[0 : 20]}; bins slow = {[21 : $]};}
    x_reason_cycles: cross cp_reason, cp_cycles;
  endgroup

  covergroup cg_leave with function sample (bit from_stopped, bit by_qactive, bit clock_stopped);
    cp_from: coverpoint from_stopped {bins continue_ = {0}; bins exit_ = {1};}
    cp_trigger: coverpoint by_qactive {bins controller = {0}; bins qactive = {1};}
    cp_clock: coverpoint clock_stopped;
    x_from_trigger: cross cp_from, cp_trigger;
  endgroup

  covergroup cg_qactive with function sample (int state, bit clock_stopped);
    cp_state: coverpoint state {
      bins run = {QRun};
      bins request = {QRequest};
      bins stopped = {QStopped};
      bins exit_ = {QExit};
      bins denied = {QDenied};
      bins continue_ = {QContinue};
    }
    cp_clock: coverpoint clock_stopped;
    x_state_clock: cross cp_state, cp_clock;
  endgroup

  covergroup cg_reset with function sample (bit qreqn_low);
    cp_release: coverpoint qreqn_low {bins exit_ = {0}; bins stopped = {1};}
  endgroup

  function new();
    cg_reset = new();
    cg_request = new();
    cg_accept = new();
    cg_deny = new();
    cg_leave = new();
    cg_qactive = new();
  endfunction

  function void hit(string point);
    string key;
    key = {"q.", point};
    if (counts.exists(key)) counts[key]++;
    else counts[key] = 1;
  endfunction

  function string state_name(int state);
    case (state)
      QRun: return "run";
      QRequest: return "request";
      QStopped: return "stopped";
      QExit: return "exit";
      QDenied: return "denied";
      default: return "continue";
    endcase
  endfunction

  function void request(bit qactive, longint unsigned since_change, int outcome);
    cg_request.sample(qactive, since_change, outcome);
    hit("request");
    hit(qactive ? "request_while_active" : "request_while_idle");
    if (since_change < 4) hit("request_near_activity_change");
  endfunction

  function void accept(longint unsigned cycles, bit clock_stop);
    cg_accept.sample(cycles, clock_stop);
    hit("accept");
    if (cycles <= 20) hit("accept_within_20");
    if (clock_stop) hit("clock_stopped");
  endfunction

  function void deny(bit by_timeout, longint unsigned cycles);
    cg_deny.sample(by_timeout, cycles);
    hit(by_timeout ? "deny_timeout" : "deny_busy");
  endfunction

  function void leave(bit from_stopped, bit by_qactive, bit clock_stopped);
    cg_leave.sample(from_stopped, by_qactive, clock_stopped);
    hit(from_stopped ? "exit" : "continue");
    if (from_stopped && by_qactive) hit("exit_on_qactive");
    if (from_stopped && clock_stopped) hit("exit_clock_restarted");
  endfunction

  function void qactive(int state, bit clock_stopped);
    cg_qactive.sample(state, clock_stopped);
    hit({"qactive_", state_name(state)});
    if (clock_stopped) hit("qactive_clock_stopped");
  endfunction

  // The device leaves reset: in Q_STOPPED (QREQn low at the release) or Q_EXIT.
  function void reset_exit(bit qreqn_low);
    cg_reset.sample(qreqn_low);
    hit(qreqn_low ? "reset_stopped" : "reset_exit");
  endfunction

  function void dump(int fd);
    foreach (counts[k]) $fdisplay(fd, "%s %0d", k, counts[k]);
  endfunction
endclass
