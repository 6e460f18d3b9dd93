// nj_cdc_fifo_formal_props: proved properties of nj_cdc_fifo (bound from
// nj_common_formal_bind in simulation, instantiated by the proof harness in dv/formal).
//
// A push count in the source domain and a pop count in the destination domain (from the
// handshakes; each reset with its own domain) give the true fill level. Properties: the
// level never exceeds Depth (no overflow); dst_valid_o only while the level is above zero
// (no underflow); order and data by a tracked element: one pushed element, picked by
// track_i in the source domain (free in the proof; every push while none is tracked in
// simulation), is recorded with its push number, and whenever the pop count reaches that
// number the destination presents exactly that element. The tracked flag is set in the
// source domain and cleared in the destination domain (two toggles), as the element
// itself crosses. Flags never wrong for long: the tracked element, once at the head and
// pushed SyncEdges destination edges ago, is presented (dst_valid_o high), and once the
// pop count has been the same at SyncEdges source edges, src_ready_o is high unless that
// pop count leaves the FIFO full. SyncEdges is 3: two synchronizer stages plus one edge
// at which a first stage may resolve late; 4 with PortFlags (the FIFO's parameter), whose
// flag flops load the compare one edge after the last stage. Under FORMAL the properties
// are immediate assertions (checked in every step of the two-clock model); otherwise
// concurrent assertions on the clock of the side they concern.
module nj_cdc_fifo_formal_props #(
    parameter type data_t = logic,
    parameter int unsigned AddrWidth = 3,
    parameter bit PortFlags = 1'b0,
    localparam int unsigned Depth = 1 << AddrWidth
) (
    input logic  src_clk_i,
    input logic  src_rst_ni,
    input logic  src_valid_i,
    input logic  src_ready_o,
    input data_t src_data_i,
    input logic  dst_clk_i,
    input logic  dst_rst_ni,
    input logic  dst_valid_o,
    input logic  dst_ready_i,
    input data_t dst_data_o,
    input logic  track_i
);

  // Reset seen: the properties hold once the checker has seen its reset asserted. A reset
  // net that starts low has no falling edge, so the flops it resets (and this checker's
  // own state) keep random initial values up to the first clock edge, where a reset net
  // driven by a synchronizer flop may still show its random initial high value. A reset
  // never seen asserted while its clock runs fails the rst_seen assertion (never disabled).
`ifdef FORMAL
  logic src_rst_seen_q;
  assign src_rst_seen_q = 1'b1;
`else
  logic src_rst_seen_q;
  initial src_rst_seen_q = 1'b0;
  always @(posedge src_clk_i or negedge src_rst_ni) begin : proc_src_rst_seen
    if (!src_rst_ni) src_rst_seen_q <= 1'b1;
  end
  a_src_rst_seen :
  assert property (@(posedge src_clk_i) disable iff (1'b0)
      src_rst_ni && !src_rst_seen_q |=> !src_rst_ni || src_rst_seen_q)
  else $error("nj_cdc_fifo_formal_props: src_rst_ni high at two clock edges and never asserted");
`endif

`ifdef FORMAL
  logic dst_rst_seen_q;
  assign dst_rst_seen_q = 1'b1;
`else
  logic dst_rst_seen_q;
  initial dst_rst_seen_q = 1'b0;
  always @(posedge dst_clk_i or negedge dst_rst_ni) begin : proc_dst_rst_seen
    if (!dst_rst_ni) dst_rst_seen_q <= 1'b1;
  end
  a_dst_rst_seen :
  assert property (@(posedge dst_clk_i) disable iff (1'b0)
      dst_rst_ni && !dst_rst_seen_q |=> !dst_rst_ni || dst_rst_seen_q)
  else $error("nj_cdc_fifo_formal_props: dst_rst_ni high at two clock edges and never asserted");
`endif

  typedef logic [AddrWidth:0] cnt_t;

  // Receiving-clock edges after which a pointer change is certainly synchronized and, with
  // PortFlags, loaded into the flag flop.
  localparam int unsigned SyncEdges = PortFlags ? 4 : 3;

  typedef logic [$clog2(SyncEdges+1)-1:0] age_t;

  cnt_t  push_cnt_q;
  cnt_t  pop_cnt_q;
  cnt_t  level;
  logic  push;
  logic  pop;
  logic  track_set_q;
  logic  track_clr_q;
  logic  tracking;
  cnt_t  track_num_q;
  data_t track_data_q;
  logic  track_head;

  age_t  track_age_q;
  cnt_t  pop_seen_q;
  age_t  pop_age_q;
  cnt_t  level_seen;

  assign push = src_valid_i && src_ready_o;
  assign pop = dst_valid_o && dst_ready_i;
  assign level = push_cnt_q - pop_cnt_q;
  assign tracking = track_set_q ^ track_clr_q;
  assign track_head = tracking && (pop_cnt_q == track_num_q);

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin : proc_src
    if (!src_rst_ni) begin
      push_cnt_q  <= '0;
      track_set_q <= 1'b0;
      track_num_q <= '0;
    end else begin
      if (push) begin
        push_cnt_q <= push_cnt_q + 1'b1;
      end
      if (push && track_i && !tracking) begin
        track_set_q <= !track_set_q;
        track_num_q <= push_cnt_q;
      end
    end
  end

  always_ff @(posedge src_clk_i) begin : proc_src_data
    if (push && track_i && !tracking) begin
      track_data_q <= src_data_i;
    end
  end

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin : proc_dst
    if (!dst_rst_ni) begin
      pop_cnt_q   <= '0;
      track_clr_q <= 1'b0;
    end else begin
      if (pop) begin
        pop_cnt_q <= pop_cnt_q + 1'b1;
      end
      if (pop && track_head) begin
        track_clr_q <= !track_clr_q;
      end
    end
  end

  // Destination edges since the tracked element's push (counted from the first edge that
  // sees it tracked), saturating; cleared when it is popped.
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin : proc_track_age
    if (!dst_rst_ni) begin
      track_age_q <= '0;
    end else if (pop && track_head) begin
      track_age_q <= '0;
    end else if (tracking && (track_age_q != age_t'(SyncEdges))) begin
      track_age_q <= track_age_q + 1'b1;
    end
  end

  // Source edges at which the pop count was unchanged (1 at the edge that sees a change),
  // saturating; level_seen is the level by the pop count as the source last sampled it.
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin : proc_pop_age
    if (!src_rst_ni) begin
      pop_seen_q <= '0;
      pop_age_q  <= '0;
    end else begin
      pop_seen_q <= pop_cnt_q;
      if (pop_cnt_q != pop_seen_q) begin
        pop_age_q <= age_t'(1);
      end else if (pop_age_q != age_t'(SyncEdges)) begin
        pop_age_q <= pop_age_q + 1'b1;
      end
    end
  end

  assign level_seen = push_cnt_q - pop_seen_q;

`ifdef FORMAL
  always_comb begin : proc_assert
    if (src_rst_ni && dst_rst_ni) begin
      assert (level <= cnt_t'(Depth));
      if (dst_valid_o) assert (level != '0);
      if (tracking) assert (cnt_t'(track_num_q - pop_cnt_q) < level);
      if (track_head && dst_valid_o) assert (dst_data_o == track_data_q);
      if (track_head && (track_age_q == age_t'(SyncEdges))) assert (dst_valid_o);
      if ((pop_age_q == age_t'(SyncEdges)) && (level_seen != cnt_t'(Depth))) begin
        assert (src_ready_o);
      end
    end
  end

  always_comb begin : proc_cover
    if (src_rst_ni && dst_rst_ni) begin
      cover (level == cnt_t'(Depth));
      cover (track_head && pop && (level == cnt_t'(Depth)));
    end
  end
`else
  a_no_overflow :
  assert property (@(posedge src_clk_i)
      disable iff (!src_rst_ni || !src_rst_seen_q || !dst_rst_ni || !dst_rst_seen_q)
    level <= cnt_t'(Depth))
  else $error("cdc fifo: %0d elements held", level);

  a_no_underflow :
  assert property (@(posedge dst_clk_i)
      disable iff (!src_rst_ni || !src_rst_seen_q || !dst_rst_ni || !dst_rst_seen_q)
    dst_valid_o |-> level != '0)
  else $error("cdc fifo: dst_valid_o while empty");

  a_track_held :
  assert property (@(posedge dst_clk_i)
      disable iff (!src_rst_ni || !src_rst_seen_q || !dst_rst_ni || !dst_rst_seen_q)
    tracking |-> cnt_t'(track_num_q - pop_cnt_q) < level)
  else $error("cdc fifo: tracked element lost");

  a_track_data :
  assert property (@(posedge dst_clk_i)
      disable iff (!src_rst_ni || !src_rst_seen_q || !dst_rst_ni || !dst_rst_seen_q)
    track_head && dst_valid_o |-> dst_data_o == track_data_q)
  else $error("cdc fifo: tracked element out of order or changed");

  a_valid_latency :
  assert property (@(posedge dst_clk_i)
      disable iff (!src_rst_ni || !src_rst_seen_q || !dst_rst_ni || !dst_rst_seen_q)
    track_head && (track_age_q == age_t'(SyncEdges)) |-> dst_valid_o)
  else $error("cdc fifo: head element pushed %0d edges ago not presented", SyncEdges);

  a_ready_latency :
  assert property (@(posedge src_clk_i)
      disable iff (!src_rst_ni || !src_rst_seen_q || !dst_rst_ni || !dst_rst_seen_q)
    (pop_age_q == age_t'(SyncEdges)) && (level_seen != cnt_t'(Depth)) |-> src_ready_o)
  else $error("cdc fifo: not full for %0d source edges and src_ready_o low", SyncEdges);
`endif

endmodule
