// nj_cdc_sync_formal: proof harness of nj_cdc_sync for SymbiYosys with free clocks
// (multiclock on) and synchronizers with metastability (dv/formal/nj_tech_sync.sv).
//
// Each input bit is a flop on its own free clock (src_clk_i[b]) loading a free value: an
// asynchronous level changing at any time, at most once per two solver steps. The reset
// comes from a free pin through an nj_rst_sync on clk_i, as in the cluster (asserted in the
// first step and at any later time). Per bit, age counts the clk_i edges since the input
// last changed (the first edge after the change is 1; 0 in reset). Proved: q_o is
// ResetValue while the reset is asserted, and equals the input once it has been stable for
// FollowEdges (3) edges: two stages plus one edge at which the first stage may resolve
// late. With MinHold 2 every input level is assumed held across at least two clk_i edges
// out of reset (rtc_i at most clk_i/4, QREQn held by the Q-channel handshake): then no level
// is lost or added: the changes of the input seen at clk_i edges (from ResetValue) and the
// changes of q_o differ by at most MaxLag (1) and by none once the input is stable for
// FollowEdges edges. Without FORMAL the same properties are concurrent assertions on clk_i.
module nj_cdc_sync_formal #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0,
    parameter int unsigned MinHold = 0
) (
    input logic [Width-1:0] src_clk_i,
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Width-1:0] d_i
);

  typedef logic [1:0] age_t;
  typedef logic [2:0] cnt_t;

  // Edges of clk_i after which a stable input is certainly at the output.
  localparam age_t FollowEdges = age_t'(3);
  // Input changes on their way to the output, at most (MinHold 2).
  localparam cnt_t MaxLag = cnt_t'(1);

  logic             rst_n;
  logic [Width-1:0] src_d_q;
  logic [Width-1:0] q;

  nj_rst_sync u_rst_sync (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (1'b0),
      .test_en_i(1'b0),
      .rst_no   (rst_n)
  );

  nj_cdc_sync #(
      .Width     (Width),
      .ResetValue(ResetValue)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (src_d_q),
      .q_o   (q)
  );

  // Reset seen (simulation): a reset net that starts low has no falling edge, so the flops
  // it resets keep their initial values up to the first clock edge.
`ifdef FORMAL
  logic rst_seen_q;
  assign rst_seen_q = 1'b1;
`else
  logic rst_seen_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_n) begin : proc_rst_seen
    if (!rst_n) rst_seen_q <= 1'b1;
  end
`endif

  for (genvar b = 0; b < Width; b++) begin : gen_bit
    logic chg_set_q;
    logic chg_clr_q;
    logic chg_pending;
    age_t age_q;
    logic d_ref_q;
    cnt_t d_cnt_q;
    cnt_t q_cnt_q;
    cnt_t lag;
    logic q_next;
    logic settled;

    // The driving flop, and a flag "changed since the last clk_i edge" (set by a toggle
    // in the source domain, cleared by a toggle at each clk_i edge). A change in the step
    // of an edge with the flag already set is counted at that edge: the synchronizer
    // samples the old value there and the new one settled at the next edge.
    always_ff @(posedge src_clk_i[b]) begin : proc_src
      src_d_q[b] <= d_i[b];
      if ((d_i[b] != src_d_q[b]) && !chg_pending) begin
        chg_set_q <= !chg_set_q;
      end
    end

    always_ff @(posedge clk_i) begin : proc_chg_clr
      chg_clr_q <= chg_set_q;
    end

    assign chg_pending = chg_set_q ^ chg_clr_q;

    // Stable for FollowEdges edges and unchanged since the last edge.
    assign settled = (age_q == FollowEdges) && !chg_pending;

    always_ff @(posedge clk_i or negedge rst_n) begin : proc_age
      if (!rst_n) begin
        age_q <= '0;
      end else if (chg_pending) begin
        age_q <= age_t'(1);
      end else if (age_q != FollowEdges) begin
        age_q <= age_q + 1'b1;
      end
    end

    // Changes of the input as seen at clk_i edges, from ResetValue, and changes of the
    // output (its next value is the first stage's).
    assign q_next = u_dut.gen_bit[b].u_sync.sync_q[0];
    assign lag = d_cnt_q - q_cnt_q;

    always_ff @(posedge clk_i or negedge rst_n) begin : proc_cnt
      if (!rst_n) begin
        d_ref_q <= ResetValue[b];
        d_cnt_q <= '0;
        q_cnt_q <= '0;
      end else begin
        if (src_d_q[b] != d_ref_q) begin
          d_ref_q <= src_d_q[b];
          d_cnt_q <= d_cnt_q + 1'b1;
        end
        if (q_next != q[b]) begin
          q_cnt_q <= q_cnt_q + 1'b1;
        end
      end
    end

`ifdef FORMAL
    always_comb begin : proc_assume
      if ((MinHold != 0) && rst_n && (d_i[b] != src_d_q[b])) begin
        assume (!chg_pending && (age_q >= age_t'(MinHold)));
      end
    end

    always_comb begin : proc_assert
      if (!rst_n) assert (q[b] == ResetValue[b]);
      if (rst_n && settled) assert (q[b] == src_d_q[b]);
      if (MinHold != 0) begin
        if (rst_n) assert (lag <= MaxLag);
        if (rst_n && (age_q == FollowEdges)) assert (lag == '0);
      end
    end

    // Reachability: the output still old two edges after a change (the bound is tight),
    // and with MinHold a change on its way.
    always_comb begin : proc_cover
      if (rst_n) begin
        cover ((age_q == FollowEdges - 1'b1) && (q[b] != src_d_q[b]));
        if (MinHold != 0) cover (lag == MaxLag);
      end
    end
`else
    a_reset_value :
    assert property (@(posedge clk_i) disable iff (!rst_seen_q) !rst_n |-> q[b] == ResetValue[b])
    else $error("cdc sync: bit %0d not at its reset value in reset", b);

    a_follow :
    assert property (@(posedge clk_i) disable iff (!rst_n || !rst_seen_q)
      settled |-> q[b] == src_d_q[b])
    else $error("cdc sync: bit %0d stable %0d edges and not at the output", b, FollowEdges);

    if (MinHold != 0) begin : gen_hold_sva
      a_lag :
      assert property (@(posedge clk_i) disable iff (!rst_n || !rst_seen_q) lag <= MaxLag)
      else $error("cdc sync: bit %0d lost or added a level", b);

      a_caught_up :
      assert property (@(posedge clk_i) disable iff (!rst_n || !rst_seen_q)
        (age_q == FollowEdges) |-> lag == '0)
      else $error("cdc sync: bit %0d lost or added a level", b);
    end
`endif
  end

`ifdef FORMAL
  // The reset pin is low until the first clk_i edge.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume_init
    if (init_q) assume (!rst_ni);
  end
`endif

endmodule
