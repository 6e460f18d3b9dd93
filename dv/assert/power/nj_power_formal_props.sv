// nj_power_formal_props: proved Q-channel properties of nj_power (bound from
// nj_power_formal_bind in simulation and from the proof harness in dv/formal).
//
// The channel state is the triple {QREQn, QACCEPTn, QDENY} sampled on clk_i. The AMBA Low
// Power Interface Specification (Q-Channel interface, handshake states and transitions)
// names six legal triples: RUN 110, REQUEST 010, STOPPED 000, EXIT 100, DENIED 011 and
// CONTINUE 111; every transition changes one signal: the controller lowers QREQn in RUN and
// raises it in STOPPED or DENIED, the device lowers QACCEPTn or raises QDENY in REQUEST,
// raises QACCEPTn in EXIT and lowers QDENY in CONTINUE. Device reset (same specification):
// QACCEPTn and QDENY low during reset, so the device leaves reset in STOPPED (QREQn low) or
// EXIT (QREQn high). Controller rules (assumptions in the proof, assertions in simulation):
// QREQn is free during reset and then changes only by its two transitions. Device
// properties: QACCEPTn and QDENY low during reset; the triple is always legal and changes
// only along the transitions of the state table (so QACCEPTn and QDENY are never asserted
// together and never change together or with QREQn), from the triple of the last reset
// cycle on; the triple stays EXIT for at most ExitCycles cycles (QACCEPTn rises that soon
// after QREQn, out of reset too). Under FORMAL the rules are assumptions and the properties
// immediate assertions; otherwise all are concurrent assertions.
module nj_power_formal_props #(
    // Cycles from QREQn rising in STOPPED to QACCEPTn rising, as this checker's QREQn shows
    // it: 4 at the pin (the proof harness), 2 after the synchronizer (the bind).
    parameter int unsigned ExitCycles = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic qreqn_i,
    input logic qacceptn_i,
    input logic qdeny_i
);

  // Reset seen: the properties hold once the checker has seen its reset asserted. A reset
  // net that starts low has no falling edge, so the flops it resets (and this checker's
  // own state) keep random initial values up to the first clock edge, where a reset net
  // driven by a synchronizer flop may still show its random initial high value. A reset
  // never seen asserted while its clock runs fails the rst_seen assertion (never disabled).
`ifdef FORMAL
  logic rst_seen_q;
  assign rst_seen_q = 1'b1;
`else
  logic rst_seen_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  a_rst_seen :
  assert property (@(posedge clk_i) disable iff (1'b0)
      rst_ni && !rst_seen_q |=> !rst_ni || rst_seen_q)
  else $error("nj_power_formal_props: rst_ni high at two clock edges and never asserted");
`endif

  typedef logic [2:0] qch_t;

  localparam qch_t QRun = 3'b110;
  localparam qch_t QRequest = 3'b010;
  localparam qch_t QStopped = 3'b000;
  localparam qch_t QExit = 3'b100;
  localparam qch_t QDenied = 3'b011;
  localparam qch_t QContinue = 3'b111;

  qch_t qch;
  qch_t qch_q;
  logic qch_valid_q;
  logic state_legal;
  logic edge_legal;
  logic ctl_legal;
  logic reset_legal;
  logic exit_legal;
  logic [2:0] exit_cnt_q;

  assign qch = {qreqn_i, qacceptn_i, qdeny_i};

  // The previous cycle's triple, sampled in reset too, so the first cycle after the release
  // is checked against the reset triple (STOPPED or EXIT). Valid once a clock edge has
  // sampled it.
  always_ff @(posedge clk_i) begin : proc_prev
    qch_q <= qch;
  end
`ifdef FORMAL
  assign qch_valid_q = 1'b1;
`else
  initial qch_valid_q = 1'b0;
  always @(posedge clk_i) qch_valid_q <= 1'b1;
`endif

  // Consecutive cycles out of reset in EXIT before this one.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_exit_cnt
    if (!rst_ni) begin
      exit_cnt_q <= '0;
    end else if ((qch == QExit) && (exit_cnt_q != '1)) begin
      exit_cnt_q <= exit_cnt_q + 3'd1;
    end else if (qch != QExit) begin
      exit_cnt_q <= '0;
    end
  end

  if (ExitCycles < 1 || ExitCycles > 6) begin : gen_exit_check
    $error("nj_power_formal_props: ExitCycles must be 1 to 6");
  end

  assign reset_legal = !qacceptn_i && !qdeny_i;
  assign exit_legal  = (qch != QExit) || (32'(exit_cnt_q) < ExitCycles);

  assign state_legal = (qch == QRun) || (qch == QRequest) || (qch == QStopped) ||
                       (qch == QExit) || (qch == QDenied) || (qch == QContinue);

  // Transitions of the state table (or none).
  always_comb begin : proc_edge_legal
    edge_legal = (qch == qch_q);
    unique case (qch_q)
      QRun:      edge_legal |= (qch == QRequest);
      QRequest:  edge_legal |= (qch == QStopped) || (qch == QDenied);
      QStopped:  edge_legal |= (qch == QExit);
      QExit:     edge_legal |= (qch == QRun);
      QDenied:   edge_legal |= (qch == QContinue);
      QContinue: edge_legal |= (qch == QRun);
      default:   edge_legal = 1'b0;
    endcase
  end

  // The controller lowers QREQn only in RUN and raises it only in STOPPED or DENIED.
  assign ctl_legal = (qreqn_i == qch_q[2]) ||
                     (!qreqn_i && (qch_q == QRun)) ||
                     (qreqn_i && ((qch_q == QStopped) || (qch_q == QDenied)));

`ifdef FORMAL
  always_comb begin : proc_assume
    if (rst_ni) begin
      assume (ctl_legal);
    end
  end

  always_comb begin : proc_assert
    if (!rst_ni) begin
      assert (reset_legal);
    end else begin
      assert (state_legal);
      assert (edge_legal);
      assert (exit_legal);
    end
  end

  // Reachability: both handshakes complete; each way out of reset.
  always_comb begin : proc_cover
    if (rst_ni) begin
      cover ((qch_q == QExit) && (qch == QRun));
      cover ((qch_q == QContinue) && (qch == QRun));
      cover ((qch_q == QStopped) && (qch == QStopped) && (exit_cnt_q == '0));
    end
  end
`else
  a_ctl_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) qch_valid_q |-> ctl_legal)
  else $error("Q-channel: QREQn changed outside RUN, STOPPED and DENIED (%b -> %b)", qch_q, qch);

  a_reset_legal :
  assert property (@(posedge clk_i) disable iff (!rst_seen_q) !rst_ni |-> reset_legal)
  else $error("Q-channel: QACCEPTn or QDENY high during reset (%b)", qch);

  a_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) state_legal)
  else $error("Q-channel: illegal state QREQn/QACCEPTn/QDENY %b", qch);

  a_edge_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) qch_valid_q |-> edge_legal)
  else $error("Q-channel: illegal transition %b -> %b", qch_q, qch);

  a_exit_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) exit_legal)
  else $error("Q-channel: QACCEPTn still low %0d cycles after QREQn rose", exit_cnt_q);
`endif

endmodule
