// nj_cdc_handshake_formal: proof harness of nj_cdc_handshake for SymbiYosys with two free
// clocks (multiclock on) and synchronizers with metastability (dv/formal/nj_tech_sync.sv).
//
// Inputs free: src_valid_i, src_data_i and dst_ready_i (no interface rule assumed).
// Assumption: both domain resets come from one free pin through an nj_rst_sync per domain
// (asserted in both domains at once, in the first step and at any later time, released on
// each clock), as in nj_debug_dmi, whose resets are the power-on resets that the
// integration chapter asserts together. A reset of one side alone can duplicate or lose a
// payload (verification chapter, findings). Shadow counts per side and the last accepted
// payload give the properties: at most one payload open (none lost); dst_valid_o only while
// one is open (none created or shown twice), with that payload, held until dst_ready_i;
// src_ready_o only once the destination's acknowledge and request synchronizer are idle
// (all four phases done), so the payload register changes only while the destination
// cannot sample it; dst_valid_o and the acknowledge low in reset. Phase bounds in edges of
// the receiving clock from the first edge after the level changed: request to dst_valid_o
// 3, acknowledge to request low 4, request low to acknowledge low 4, acknowledge low to
// src_ready_o 3. Without FORMAL the same properties are concurrent assertions (tb_common).
module nj_cdc_handshake_formal #(
    parameter int unsigned DataWidth = 2
) (
    input logic                 src_clk_i,
    input logic                 dst_clk_i,
    input logic                 rst_ni,
    input logic                 src_valid_i,
    input logic [DataWidth-1:0] src_data_i,
    input logic                 dst_ready_i
);

  typedef logic [DataWidth-1:0] data_t;
  typedef logic [1:0] cnt_t;
  typedef logic [2:0] age_t;

  // Receiving-clock edges per phase: two synchronizer stages, one edge at which the first
  // stage may resolve late, and one register after the synchronizer for the falling levels.
  localparam age_t ReqEdges = age_t'(3);
  localparam age_t AckEdges = age_t'(4);
  localparam age_t ReqLowEdges = age_t'(4);
  localparam age_t AckLowEdges = age_t'(3);

  logic  src_rst_n;
  logic  dst_rst_n;
  logic  src_ready;
  logic  dst_valid;
  data_t dst_data;

  nj_rst_sync u_src_rst_sync (
      .clk_i    (src_clk_i),
      .rst_ni   (rst_ni),
      .req_i    (1'b0),
      .test_en_i(1'b0),
      .rst_no   (src_rst_n)
  );

  nj_rst_sync u_dst_rst_sync (
      .clk_i    (dst_clk_i),
      .rst_ni   (rst_ni),
      .req_i    (1'b0),
      .test_en_i(1'b0),
      .rst_no   (dst_rst_n)
  );

  nj_cdc_handshake #(
      .data_t(data_t)
  ) u_dut (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_n),
      .src_valid_i(src_valid_i),
      .src_ready_o(src_ready),
      .src_data_i (src_data_i),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_n),
      .dst_valid_o(dst_valid),
      .dst_ready_i(dst_ready_i),
      .dst_data_o (dst_data)
  );

  // Levels of the cell (observed, not driven).
  logic src_req;
  logic src_ack_sync;
  logic dst_ack;
  logic dst_req_sync;
  logic dst_req_idle;
  data_t src_data_reg;

  assign src_req = u_dut.src_req_q;
  assign src_ack_sync = u_dut.src_ack_sync;
  assign dst_ack = u_dut.dst_ack_q;
  assign dst_req_sync = u_dut.dst_req_sync;
  assign dst_req_idle = (u_dut.u_req_sync.sync_q == '0);
  assign src_data_reg = u_dut.src_data_q;

  // Reset seen (simulation): a reset net that starts low has no falling edge, so the flops
  // it resets keep their initial values up to the first clock edge.
`ifdef FORMAL
  logic rst_seen_q;
  assign rst_seen_q = 1'b1;
`else
  logic src_rst_seen_q;
  logic dst_rst_seen_q;
  logic rst_seen_q;
  initial src_rst_seen_q = 1'b0;
  initial dst_rst_seen_q = 1'b0;
  always @(posedge src_clk_i or negedge src_rst_n) begin : proc_src_rst_seen
    if (!src_rst_n) src_rst_seen_q <= 1'b1;
  end
  always @(posedge dst_clk_i or negedge dst_rst_n) begin : proc_dst_rst_seen
    if (!dst_rst_n) dst_rst_seen_q <= 1'b1;
  end
  assign rst_seen_q = src_rst_seen_q && dst_rst_seen_q;
`endif

  // ---------------------------------------------------------------------------------------
  // Shadow counts and the accepted payload
  // ---------------------------------------------------------------------------------------
  logic  push;
  logic  pop;
  cnt_t  push_cnt_q;
  cnt_t  pop_cnt_q;
  cnt_t  level;
  data_t push_data_q;
  logic  both_rst_n;

  assign push = src_valid_i && src_ready;
  assign pop = dst_valid && dst_ready_i;
  assign level = push_cnt_q - pop_cnt_q;
  assign both_rst_n = src_rst_n && dst_rst_n && rst_seen_q;

  always_ff @(posedge src_clk_i or negedge src_rst_n) begin : proc_push_cnt
    if (!src_rst_n) begin
      push_cnt_q <= '0;
    end else if (push) begin
      push_cnt_q <= push_cnt_q + 1'b1;
    end
  end

  always_ff @(posedge src_clk_i) begin : proc_push_data
    if (push) begin
      push_data_q <= src_data_i;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_n) begin : proc_pop_cnt
    if (!dst_rst_n) begin
      pop_cnt_q <= '0;
    end else if (pop) begin
      pop_cnt_q <= pop_cnt_q + 1'b1;
    end
  end

  // Presented and not taken at the last destination edge, with that edge's payload.
  logic  dst_wait;
  logic  dst_wait_q;
  data_t dst_wait_data_q;

  assign dst_wait = dst_valid && !dst_ready_i;

  always_ff @(posedge dst_clk_i or negedge dst_rst_n) begin : proc_dst_wait
    if (!dst_rst_n) begin
      dst_wait_q <= 1'b0;
    end else begin
      dst_wait_q <= dst_wait;
    end
  end

  always_ff @(posedge dst_clk_i) begin : proc_dst_wait_data
    if (dst_wait) begin
      dst_wait_data_q <= dst_data;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Phase ages: receiving-clock edges at which the phase was open before the edge,
  // saturating at the bound, cleared at an edge where it was not open.
  // ---------------------------------------------------------------------------------------
  logic req_open;
  logic ack_open;
  logic req_low_open;
  logic ack_low_open;
  age_t req_age_q;
  age_t ack_age_q;
  age_t req_low_age_q;
  age_t ack_low_age_q;

  // Request raised, not yet taken by the destination.
  assign req_open = src_req && !dst_ack;
  // Acknowledge raised, request not yet dropped.
  assign ack_open = dst_ack && src_req;
  // Request dropped, acknowledge not yet dropped.
  assign req_low_open = !src_req && dst_ack;
  // Acknowledge dropped, source not yet ready.
  assign ack_low_open = !dst_ack && !src_req && src_ack_sync;

  always_ff @(posedge dst_clk_i or negedge dst_rst_n) begin : proc_dst_age
    if (!dst_rst_n) begin
      req_age_q     <= '0;
      req_low_age_q <= '0;
    end else begin
      if (!req_open || pop) begin
        req_age_q <= '0;
      end else if (req_age_q != ReqEdges) begin
        req_age_q <= req_age_q + 1'b1;
      end
      if (!req_low_open) begin
        req_low_age_q <= '0;
      end else if (req_low_age_q != ReqLowEdges) begin
        req_low_age_q <= req_low_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge src_clk_i or negedge src_rst_n) begin : proc_src_age
    if (!src_rst_n) begin
      ack_age_q     <= '0;
      ack_low_age_q <= '0;
    end else begin
      if (!ack_open) begin
        ack_age_q <= '0;
      end else if (ack_age_q != AckEdges) begin
        ack_age_q <= ack_age_q + 1'b1;
      end
      if (!ack_low_open) begin
        ack_low_age_q <= '0;
      end else if (ack_low_age_q != AckLowEdges) begin
        ack_low_age_q <= ack_low_age_q + 1'b1;
      end
    end
  end

`ifdef FORMAL
  // The reset pin is low until the first source clock edge.
  logic init_q = 1'b1;

  always_ff @(posedge src_clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
  end

  always_comb begin : proc_assert
    if (both_rst_n) begin
      // At most one payload open: none overwritten or lost.
      assert (level <= cnt_t'(1));
      // Presented only while open (none created, none presented twice), unchanged.
      if (dst_valid) assert (level == cnt_t'(1));
      if (dst_valid) assert (dst_data == push_data_q);
      // Held until taken with a stable payload, also between destination edges.
      if (dst_wait_q) assert (dst_valid && (dst_data == dst_wait_data_q));
      // Ready only after the four phases: the destination took the payload and its
      // acknowledge and request synchronizer are back to idle.
      if (src_ready) assert ((level == '0) && !dst_ack && dst_req_idle);
      // The payload register holds the open payload.
      if (level != '0) assert (src_data_reg == push_data_q);
      // Phase bounds in receiving-clock edges.
      if (req_age_q == ReqEdges) assert (dst_valid);
      if (ack_age_q == AckEdges) assert (!src_req);
      if (req_low_age_q == ReqLowEdges) assert (!dst_ack);
      if (ack_low_age_q == AckLowEdges) assert (src_ready);
    end
    if (!dst_rst_n) assert (!dst_valid && !dst_ack);
  end

  // Reachability: a payload waits, two payloads cross, and every phase can take one edge
  // less than its bound without ending (the bounds are tight under the model).
  always_comb begin : proc_cover
    if (both_rst_n) begin
      cover (dst_wait_q && dst_valid);
      cover (pop && (pop_cnt_q == cnt_t'(1)));
      cover ((req_age_q == ReqEdges - 1'b1) && !dst_valid);
      cover ((ack_age_q == AckEdges - 1'b1) && src_req);
      cover ((req_low_age_q == ReqLowEdges - 1'b1) && dst_ack);
      cover ((ack_low_age_q == AckLowEdges - 1'b1) && !src_ready);
    end
  end
`else
  a_one_open :
  assert property (@(posedge src_clk_i) disable iff (!both_rst_n) level <= cnt_t'(1))
  else $error("cdc handshake: a payload accepted while one is open");

  a_valid_open :
  assert property (@(posedge dst_clk_i) disable iff (!both_rst_n)
    dst_valid |-> (level == cnt_t'(1)) && (dst_data == push_data_q))
  else $error("cdc handshake: presented without an open payload, or changed");

  a_valid_held :
  assert property (@(posedge dst_clk_i) disable iff (!both_rst_n)
    dst_wait |=> dst_valid && (dst_data == dst_wait_data_q))
  else $error("cdc handshake: valid dropped or payload changed before ready");

  a_ready_idle :
  assert property (@(posedge src_clk_i) disable iff (!both_rst_n)
    src_ready |-> (level == '0) && !dst_ack && dst_req_idle)
  else $error("cdc handshake: source ready before the four phases completed");

  a_payload_reg :
  assert property (@(posedge dst_clk_i) disable iff (!both_rst_n)
    (level != '0) |-> src_data_reg == push_data_q)
  else $error("cdc handshake: payload register changed while open");

  a_req_bound :
  assert property (@(posedge dst_clk_i) disable iff (!both_rst_n)
    (req_age_q == ReqEdges) |-> dst_valid)
  else $error("cdc handshake: request not presented within %0d edges", ReqEdges);

  a_ack_bound :
  assert property (@(posedge src_clk_i) disable iff (!both_rst_n)
    (ack_age_q == AckEdges) |-> !src_req)
  else $error("cdc handshake: request not dropped within %0d edges", AckEdges);

  a_req_low_bound :
  assert property (@(posedge dst_clk_i) disable iff (!both_rst_n)
    (req_low_age_q == ReqLowEdges) |-> !dst_ack)
  else $error("cdc handshake: acknowledge not dropped within %0d edges", ReqLowEdges);

  a_ack_low_bound :
  assert property (@(posedge src_clk_i) disable iff (!both_rst_n)
    (ack_low_age_q == AckLowEdges) |-> src_ready)
  else $error("cdc handshake: source not ready within %0d edges", AckLowEdges);

  a_dst_reset :
  assert property (@(posedge dst_clk_i) disable iff (!rst_seen_q)
    !dst_rst_n |-> !dst_valid && !dst_ack)
  else $error("cdc handshake: valid or acknowledge in reset");
`endif

endmodule
