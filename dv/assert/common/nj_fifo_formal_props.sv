// nj_fifo_formal_props: proved properties of nj_fifo (bound from nj_common_formal_bind in
// simulation, instantiated by the proof harness in dv/formal).
//
// A shadow level follows the fill level from the handshakes (flush empties). Properties:
// count_o within [0, Depth] and equal to the shadow level; push_ready_o exactly while not
// full (no overflow: a push into a full FIFO is refused); pop_valid_o only while an element
// is held or, with FallThrough, offered by a push into the empty FIFO (no underflow), which
// is then presented at once; order and data by a tracked element: one pushed element,
// picked by track_i (free in the proof; every push while none is tracked in simulation), is
// followed with the number of elements ahead of it, and when none is left ahead the pop
// side presents exactly that element. A flush drops the tracked element. Under FORMAL the
// properties are immediate assertions; otherwise concurrent assertions.
module nj_fifo_formal_props #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 2,
    parameter bit FallThrough = 1'b0,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  flush_i,
    input logic                  push_valid_i,
    input logic                  push_ready_o,
    input data_t                 push_data_i,
    input logic                  pop_valid_o,
    input logic                  pop_ready_i,
    input data_t                 pop_data_o,
    input logic [CountWidth-1:0] count_o,
    input logic                  track_i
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
  else $error("nj_fifo_formal_props: rst_ni high at two clock edges and never asserted");
`endif

  logic [CountWidth-1:0] level_q;
  logic                  track_q;
  logic [CountWidth-1:0] track_ahead_q;
  data_t                 track_data_q;
  logic                  push_fire;
  logic                  pop_fire;
  logic                  through;
  logic                  track_head;

  assign push_fire = push_valid_i && push_ready_o;
  assign pop_fire = pop_valid_o && pop_ready_i;
  // A push into an empty FallThrough FIFO is presented at the pop side in the same cycle.
  assign through = FallThrough && (level_q == '0) && push_valid_i;
  assign track_head = track_q && (track_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_level
    if (!rst_ni) begin
      level_q <= '0;
    end else if (flush_i) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + CountWidth'(push_fire) - CountWidth'(pop_fire);
    end
  end

  // The tracked element: an element popped in the cycle it is pushed is not tracked.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_track_ctrl
    if (!rst_ni) begin
      track_q <= 1'b0;
      track_ahead_q <= '0;
    end else if (flush_i) begin
      track_q <= 1'b0;
    end else if (track_q) begin
      if (pop_fire) begin
        if (track_ahead_q == '0) begin
          track_q <= 1'b0;
        end else begin
          track_ahead_q <= track_ahead_q - 1'b1;
        end
      end
    end else if (track_i && push_fire && !(through && pop_fire)) begin
      track_q <= 1'b1;
      track_ahead_q <= level_q - CountWidth'(pop_fire);
    end
  end

  always_ff @(posedge clk_i) begin : proc_track_data
    if (!track_q && track_i && push_fire) begin
      track_data_q <= push_data_i;
    end
  end

`ifdef FORMAL
  always_comb begin : proc_assert
    if (rst_ni) begin
      assert (count_o <= CountWidth'(Depth));
      assert (count_o == level_q);
      assert (push_ready_o == (level_q != CountWidth'(Depth)));
      assert (pop_valid_o == ((level_q != '0) || through));
      if (through) assert (pop_data_o == push_data_i);
      if (track_q) assert (track_ahead_q < level_q);
      if (track_head) assert (pop_valid_o && (pop_data_o == track_data_q));
    end
  end

  // Reachability: a full FIFO and a tracked element popped from a full FIFO.
  always_comb begin : proc_cover
    if (rst_ni) begin
      cover (level_q == CountWidth'(Depth));
      cover (track_head && pop_fire && (level_q == CountWidth'(Depth)));
    end
  end
`else
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      count_o <= CountWidth'(Depth))
  else $error("fifo: count %0d above Depth", count_o);

  a_count_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) count_o == level_q)
  else $error("fifo: count %0d differs from the handshakes' level %0d", count_o, level_q);

  a_ready_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    push_ready_o == (level_q != CountWidth'(Depth)))
  else $error("fifo: push_ready_o differs from not full");

  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    pop_valid_o == ((level_q != '0) || through))
  else $error("fifo: pop_valid_o without an element");

  a_through_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      through |-> pop_data_o == push_data_i)
  else $error("fifo: fall-through data differs from the push");

  a_track_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      track_q |-> track_ahead_q < level_q)
  else $error("fifo: tracked element lost");

  a_track_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    track_head |-> pop_valid_o && (pop_data_o == track_data_q))
  else $error("fifo: tracked element out of order or changed");
`endif

endmodule
