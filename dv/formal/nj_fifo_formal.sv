// nj_fifo_formal: proof harness of nj_fifo for SymbiYosys (immediate assertions only).
//
// All inputs are free. Reset is asserted in the first cycle and may be asserted again at
// any time. A shadow counter follows the fill level from the transfers (flush empties).
// Proved: count_o within [0, Depth] and equal to the shadow level; push_ready_o exactly
// when not full (no overflow); pop_valid_o only when an element is held or, with
// FallThrough, offered (no underflow); a push into an empty FallThrough FIFO is visible at
// the pop side at once; and order: one pushed element, picked by the free input track_i,
// is followed with the number of elements ahead of it, and when none is left ahead the pop
// side presents exactly that element. A pop in a flush cycle is not specified by the cell
// and is excluded by an assumption. Without FORMAL the same properties are concurrent
// assertions for simulation.
module nj_fifo_formal #(
    parameter int unsigned Depth = 3,
    parameter bit FallThrough = 1'b0,
    parameter int unsigned DataWidth = 8,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 flush_i,
    input logic                 push_valid_i,
    input logic [DataWidth-1:0] push_data_i,
    input logic                 pop_ready_i,
    input logic                 track_i
);

  typedef logic [DataWidth-1:0] data_t;

  logic                  push_ready;
  logic                  pop_valid;
  data_t                 pop_data;
  logic [CountWidth-1:0] count;

  nj_fifo #(
      .data_t     (data_t),
      .Depth      (Depth),
      .FallThrough(FallThrough)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  logic [CountWidth-1:0] level_q;
  logic                  track_q;
  logic [CountWidth-1:0] track_ahead_q;
  data_t                 track_data_q;
  logic                  push_fire;
  logic                  pop_fire;
  logic                  through;

  assign push_fire = push_valid_i && push_ready;
  assign pop_fire  = pop_valid && pop_ready_i;
  // A push into an empty FallThrough FIFO is presented at the pop side in the same cycle.
  assign through   = FallThrough && (level_q == '0) && push_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_level
    if (!rst_ni) begin
      level_q <= '0;
    end else if (flush_i) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + CountWidth'(push_fire) - CountWidth'(pop_fire);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_track
    if (!rst_ni) begin
      track_q <= 1'b0;
      track_ahead_q <= '0;
      track_data_q <= '0;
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
      track_data_q <= push_data_i;
      track_ahead_q <= level_q - CountWidth'(pop_fire);
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
    assume (!(flush_i && pop_ready_i));
  end

  always_comb begin : proc_assert
    if (rst_ni && !init_q) begin
      assert (count <= CountWidth'(Depth));
      assert (count == level_q);
      assert (push_ready == (level_q != CountWidth'(Depth)));
      if (!flush_i) begin
        assert (pop_valid == ((level_q != '0) || through));
        if (through) assert (pop_data == push_data_i);
      end
      if (track_q) begin
        assert (track_ahead_q < level_q);
        if (track_ahead_q == '0) begin
          assert (pop_valid);
          assert (pop_data == track_data_q);
        end
      end
    end
  end

  // Reachability: a full FIFO, an element tracked from behind Depth-1 others, and a
  // tracked element popped from a full FIFO.
  always_comb begin : proc_cover
    if (rst_ni && !init_q) begin
      cover (level_q == CountWidth'(Depth));
      cover (!track_q && track_i && push_fire && !pop_fire && !flush_i &&
             (level_q == CountWidth'(Depth - 1)));
      cover (track_q && (track_ahead_q == '0) && pop_fire && (level_q == CountWidth'(Depth)));
    end
  end
`else
  // The same properties as concurrent assertions, for simulation (tb_common drives this
  // harness with random inputs).
  m_no_pop_in_flush :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !(flush_i && pop_ready_i));

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= CountWidth'(Depth));

  a_count_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == level_q);

  a_ready_not_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_ready == (level_q != CountWidth'(Depth)));

  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush_i |-> pop_valid == ((level_q != '0) || through));

  a_through_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !flush_i && through |-> pop_data == push_data_i);

  a_track_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_q |-> track_ahead_q < level_q);

  a_track_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_q && (track_ahead_q == '0) |-> pop_valid && (pop_data == track_data_q));
`endif

endmodule
