// nj_tcdm_arbiter_formal_props: proved properties of nj_tcdm_arbiter (bound from
// nj_tcdm_formal_bind in simulation and from the proof harness in dv/formal).
//
// Grant: one-hot or zero, only to a requester, present whenever a request is, and
// gnt_idx_i names the granted requester. Aging class: while any aged request is present,
// the grant goes to an aged request. Aged bound: a request whose old flag is set (the
// arbiter's copy, old_next_i registered) is granted after at most NumReq - 1 grants to
// other requesters while it stays requested and old; cycles in which no requester at all
// is present (the bank held or busy in the crossbar) neither count nor end the wait. A
// counter per tracked requester (passed_q) counts the grants that pass over its waiting
// aged request; it must stay below NumReq, and at NumReq - 1 the aged request must be the
// one granted. TrackAll tracks every requester (simulation); otherwise the one named by
// track_idx_i (a free constant in the proof). Inductive lemmas on the priority mask: it
// covers the indices above one position, and the passes plus the requesters still ahead
// of the tracked one in round-robin order stay below NumReq. Under FORMAL the properties
// are immediate assertions (what the Yosys front end proves); otherwise they are concurrent
// assertions for simulation.
module nj_tcdm_arbiter_formal_props #(
    parameter int unsigned NumReq = 41,
    parameter bit TrackAll = 1'b1,
    localparam int unsigned IdxWidth = (NumReq > 1) ? $clog2(NumReq) : 1,
    localparam int unsigned PassWidth = $clog2(NumReq + 1),
    localparam int unsigned NumTrack = TrackAll ? NumReq : 1
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [  NumReq-1:0] req_i,
    input logic [  NumReq-1:0] old_next_i,
    input logic [  NumReq-1:0] gnt_i,
    input logic [IdxWidth-1:0] gnt_idx_i,
    input logic                gnt_valid_i,
    input logic [  NumReq-1:0] prio_mask_i,
    input logic [IdxWidth-1:0] track_idx_i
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
  else $error("nj_tcdm_arbiter_formal_props: rst_ni high at two clock edges and never asserted");
`endif

  typedef logic [PassWidth:0] dist_t;

  logic  [   NumReq-1:0] old_q;
  logic  [   NumReq-1:0] aged;
  logic                  none_req;
  dist_t                 mask_ones;
  logic  [ NumTrack-1:0] t_aged;
  logic  [ NumTrack-1:0] t_gnt;
  logic  [ NumTrack-1:0] t_waiting;
  dist_t                 t_ahead   [NumTrack];
  logic  [PassWidth-1:0] passed_q  [NumTrack];

  // The old flags as the arbiter sees them: the next-state flags, registered.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_old_q
    if (!rst_ni) begin
      old_q <= '0;
    end else begin
      old_q <= old_next_i;
    end
  end

  assign aged = req_i & old_q;
  assign none_req = (req_i == '0);

  always_comb begin : proc_mask_ones
    mask_ones = '0;
    for (int unsigned i = 0; i < NumReq; i++) begin
      mask_ones = mask_ones + dist_t'(prio_mask_i[i]);
    end
  end

  for (genvar k = 0; k < NumTrack; k++) begin : gen_passed
    logic [IdxWidth-1:0] idx;

    assign idx = TrackAll ? IdxWidth'(k) : track_idx_i;
    assign t_aged[k] = aged[idx];
    assign t_gnt[k] = gnt_i[idx];
    // An aged request keeps waiting through cycles without any request.
    assign t_waiting[k] = t_aged[k] || (none_req && (passed_q[k] != '0));
    // Requesters served before idx in round-robin order (the mask starts above the last
    // winner, which is NumReq - 1 - mask_ones).
    assign t_ahead[k] = prio_mask_i[idx] ? dist_t'(idx) - (dist_t'(NumReq) - mask_ones) :
                                           mask_ones + dist_t'(idx);

    always_ff @(posedge clk_i or negedge rst_ni) begin : proc_passed
      if (!rst_ni) begin
        passed_q[k] <= '0;
      end else if (!t_waiting[k] || t_gnt[k]) begin
        passed_q[k] <= '0;
      end else if (gnt_valid_i && (passed_q[k] != PassWidth'(NumReq))) begin
        passed_q[k] <= passed_q[k] + 1'b1;
      end
    end
  end

`ifdef FORMAL
  always_comb begin : proc_assert
    if (rst_ni) begin
      assert ((gnt_i & (gnt_i - 1'b1)) == '0);
      assert ((gnt_i & ~req_i) == '0);
      assert (gnt_valid_i == !none_req);
      assert (none_req || (gnt_i == (NumReq'(1) << gnt_idx_i)));
      if (aged != '0) assert ((gnt_i & aged) != '0);
      assert (((prio_mask_i << 1) & ~prio_mask_i) == '0);
      for (int unsigned k = 0; k < NumTrack; k++) begin
        assert (passed_q[k] < PassWidth'(NumReq));
        if (t_aged[k] && (passed_q[k] == PassWidth'(NumReq - 1))) assert (t_gnt[k]);
        assert (dist_t'(passed_q[k]) + t_ahead[k] < dist_t'(NumReq));
      end
    end
  end

  // Reachability: an aged request served after NumReq - 1 grants to others.
  always_comb begin : proc_cover
    if (rst_ni) begin
      cover (t_aged[0] && (passed_q[0] == PassWidth'(NumReq - 1)) && t_gnt[0]);
    end
  end
`else
  a_gnt_onehot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(gnt_i))
  else $error("tcdm arbiter: grant not one-hot");

  a_gnt_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) (gnt_i & ~req_i) == '0)
  else $error("tcdm arbiter: grant without a request");

  a_gnt_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) gnt_valid_i == !none_req)
  else $error("tcdm arbiter: gnt_valid differs from any request");

  a_gnt_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    !none_req |-> gnt_i == (NumReq'(1) << gnt_idx_i))
  else $error("tcdm arbiter: grant index does not match the grant");

  a_aged_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (aged != '0) |-> (gnt_i & aged) != '0)
  else $error("tcdm arbiter: an aged request waits while a younger one is granted");

  a_mask_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      ((prio_mask_i << 1) & ~prio_mask_i) == '0)
  else $error("tcdm arbiter: priority mask is not the set above one index");

  for (genvar k = 0; k < NumTrack; k++) begin : gen_aged_sva
    a_aged_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        passed_q[k] < PassWidth'(NumReq))
    else $error("tcdm arbiter: aged request %0d passed over %0d times", k, passed_q[k]);

    a_aged_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      t_aged[k] && (passed_q[k] == PassWidth'(NumReq - 1)) |-> t_gnt[k])
    else $error("tcdm arbiter: aged request %0d not granted after NumReq - 1 others", k);

    a_aged_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      dist_t'(passed_q[k]) + t_ahead[k] < dist_t'(NumReq))
    else $error("tcdm arbiter: request %0d has more than NumReq - 1 grants before it", k);
  end
`endif

endmodule
