// nj_power_checker: Q-channel protocol rules of nj_power. Attached by bind
// (nj_power_bind.sv); no effect on the design.
//
// Device side: during reset the controller is in STOPPED with QACCEPTn and QDENY low and the
// stops high (AMBA Low Power Interface Specification, Q-Channel interface, device reset);
// QACCEPTn and QDENY never both asserted; QACCEPTn falls only from REQUEST with
// the synchronized QREQn low and rises only from EXIT with it high; QDENY rises only from
// REQUEST and falls only with QREQn high; every denial pulses evt_deny_o once; the stops
// are high exactly in REQUEST and STOPPED; in STOPPED the quiet condition held and the host
// gate is closed; in the first cycle of STOPPED every watched AXI port is idle (nothing
// presented, nothing outstanding: the monitors' idle flags), and later in STOPPED an AR or
// AW is presented on a watched port only while some hart is not quiet (a hart woken by an
// interrupt; a sleeping hart's instruction fetch must not start a refill after the accept;
// the host gate holds a W beat with its AW, nj_power_host_gate_checker); while the reset
// tree requests or holds the system reset after ndmreset (sys_rst_held_i) the next quiet
// condition is false. Controller side (the SoC or the bench): QREQn changes only while
// QACCEPTn equals QREQn and QDENY is low (RUN, STOPPED), or rises while QDENY is high
// (DENIED).
module nj_power_checker #(
    parameter int unsigned NumAxiMon = 4,
    parameter int unsigned NumHarts  = 8
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 qreqn_sync_i,
    input logic                 qacceptn_i,
    input logic                 qdeny_i,
    input logic [          2:0] state_i,
    input logic                 quiet_i,
    input logic                 host_closed_i,
    input logic                 stop_i,
    input logic                 evt_deny_i,
    input logic [NumAxiMon-1:0] axi_idle_i,
    input logic [ NumHarts-1:0] hart_quiet_i,
    input nj_pkg::nj_axi_req_t [NumAxiMon-1:0] axi_req_i,
    input logic                 sys_rst_held_i
);

  // Reset seen: the properties hold once the checker has seen its reset asserted. A reset
  // net that starts low has no falling edge, so the flops it resets (and this checker's
  // own state) keep random initial values up to the first clock edge, where a reset net
  // driven by a synchronizer flop may still show its random initial high value. A reset
  // never seen asserted while its clock runs fails the rst_seen assertion (never disabled).
  logic rst_seen_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  a_rst_seen :
  assert property (@(posedge clk_i) disable iff (1'b0)
      rst_ni && !rst_seen_q |=> !rst_ni || rst_seen_q)
  else $error("nj_power_checker: rst_ni high at two clock edges and never asserted");

  logic [NumAxiMon-1:0] axi_ax_valid;

  a_held_not_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      sys_rst_held_i |=> !quiet_i)
  else $error("nj_power: quiet while the system reset after ndmreset is requested or held");

  always_comb begin : proc_ax_valid
    for (int unsigned m = 0; m < NumAxiMon; m++) begin
      axi_ax_valid[m] = axi_req_i[m].aw_valid || axi_req_i[m].ar_valid;
    end
  end

  localparam logic [2:0] StRun = 3'd0;
  localparam logic [2:0] StRequest = 3'd1;
  localparam logic [2:0] StStopped = 3'd2;
  localparam logic [2:0] StExit = 3'd3;
  localparam logic [2:0] StDenied = 3'd4;
  localparam logic [2:0] StContinue = 3'd5;

  // Sampled at clock edges while reset is asserted (the outputs are reset asynchronously).
  a_reset_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_seen_q)
      !rst_ni |-> (state_i == StStopped) && !qacceptn_i && !qdeny_i && stop_i && !evt_deny_i)
  else $error("power: not in STOPPED with QACCEPTn and QDENY low during reset");

  a_accept_deny_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) !(!qacceptn_i && qdeny_i))
  else $error("power: QACCEPTn and QDENY asserted together");

  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) state_i <= StContinue)
  else $error("power: illegal Q-channel state");

  a_accept_from_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $fell(
      qacceptn_i
  ) |-> ($past(
      state_i
  ) == StRequest) && !$past(
      qreqn_sync_i
  ))
  else $error("power: QACCEPTn fell outside REQUEST");

  a_accept_rise_from_exit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $rose(
      qacceptn_i
  ) |-> ($past(
      state_i
  ) == StExit) && $past(
      qreqn_sync_i
  ))
  else $error("power: QACCEPTn rose outside EXIT");

  a_deny_from_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $rose(
      qdeny_i
  ) |-> ($past(
      state_i
  ) == StRequest) && !$past(
      qreqn_sync_i
  ) && qacceptn_i)
  else $error("power: QDENY rose outside REQUEST");

  a_deny_fall_on_qreqn :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $fell(
      qdeny_i
  ) |-> $past(
      qreqn_sync_i
  ) && ($past(
      state_i
  ) == StDenied))
  else $error("power: QDENY fell while QREQn was low");

  a_deny_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) evt_deny_i == $rose(
      qdeny_i
  ))
  else $error("power: denial event without a denial, or a denial without an event");

  a_stop_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    stop_i == ((state_i == StRequest) || (state_i == StStopped)))
  else $error("power: stops do not match the state");

  a_stopped_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (state_i == StStopped) && ($past(
      state_i
  ) == StRequest) |-> $past(
      quiet_i
  ) && host_closed_i)
  else $error("power: accepted without the quiet condition");

  // A transaction that reached a watched port by the cycle of the quiet condition has kept
  // it false; one that first appears later would show here.
  a_stopped_ports_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (state_i == StStopped) && ($past(
      state_i
  ) == StRequest) |-> &axi_idle_i)
  else
    $error(
        "power: accepted with a transaction presented or outstanding on a watched port (idle %b)",
        axi_idle_i
    );

  // Once stopped, only a hart that has left its quiet status (woken by an interrupt) may
  // start a transaction on a watched port: with every hart quiet, no AR or AW is presented
  // (a refill started by a sleeping hart's instruction fetch would show here).
  a_stopped_no_request_while_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) (state_i == StStopped) &&
    (&hart_quiet_i) |-> !(|axi_ax_valid))
  else
    $error(
        "power: AR or AW presented while stopped with every hart quiet (ports %b)", axi_ax_valid
    );

  a_stopped_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (state_i == StStopped) |-> host_closed_i)
  else $error("power: host gate open while stopped");

  // Controller side, on the synchronized QREQn (a change reaches it two cycles late).
  a_qreqn_fall_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $fell(
      qreqn_sync_i
  ) |-> qacceptn_i && !qdeny_i && ($past(
      state_i
  ) inside {StRun, StContinue}))
  else $error("power: QREQn fell outside RUN (Q-channel controller violation)");

  a_qreqn_rise_stopped_denied :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $rose(
      qreqn_sync_i
  ) |-> ($past(
      state_i
  ) inside {StStopped, StDenied}))
  else $error("power: QREQn rose outside STOPPED or DENIED (Q-channel controller violation)");

  c_accept :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $fell(qacceptn_i));
  c_deny :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $rose(qdeny_i));

endmodule
