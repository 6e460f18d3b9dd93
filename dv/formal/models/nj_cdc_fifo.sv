// nj_cdc_fifo (formal contract model): the ports of rtl/common/nj_cdc_fifo.sv with only the
// behaviour its proofs show, read in place of the RTL by the proofs of blocks built on it.
//
// Same parameters and ports. src_ready_o, dst_valid_o and dst_data_o are free in every
// solver step, constrained by the properties that nj_cdc_fifo_formal_props states and the
// cdc_fifo_* proofs prove of the RTL, here assumed on this instance's own ports with the
// same auxiliary state (push count in the source domain, pop count in the destination
// domain, one tracked element, edge ages): while both resets are released the level never
// exceeds Depth, dst_valid_o only with a level above zero, the tracked element stays
// until popped, the tracked element at the head is presented within SyncEdges destination
// edges of its push and src_ready_o is high once the pop count has been the same at
// SyncEdges source edges unless it leaves the FIFO full (SyncEdges 3, with PortFlags 4, as
// the properties have it for the same parameter). dst_data_o is the tracked element while
// it is at the head and dst_valid_o is high (the tracked-data property), anything
// otherwise. In reset nothing is constrained. The tracked element is picked by the
// harness's free track_i (upward reference), so that the harness's own properties of the
// block follow the same element through every instance.
module nj_cdc_fifo #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 8,
    parameter bit PortFlags = 1'b0,
    parameter bit DstHeadReg = 1'b0,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    // source domain
    input  logic  src_clk_i,
    input  logic  src_rst_ni,
    input  logic  src_valid_i,
    output logic  src_ready_o,
    input  data_t src_data_i,
    // destination domain
    input  logic  dst_clk_i,
    input  logic  dst_rst_ni,
    output logic  dst_valid_o,
    input  logic  dst_ready_i,
    output data_t dst_data_o
);

  if ((Depth < 4) || ((Depth & (Depth - 1)) != 0)) begin : gen_depth_check
    $error("nj_cdc_fifo formal model: Depth must be a power of two of at least 4");
  end

  typedef logic [AddrWidth:0] cnt_t;

  // Receiving-clock edges after which a pointer change is certainly synchronized and, with
  // PortFlags, loaded into the flag flop, as in nj_cdc_fifo_formal_props.
  localparam int unsigned SyncEdges = PortFlags ? 4 : 3;

  typedef logic [$clog2(SyncEdges+1)-1:0] age_t;

  localparam int unsigned DataBits = $bits(data_t);

  // Free outputs, a new value in every solver step (nj_formal_anyseq, one per bit).
  logic                src_ready_free;
  logic                dst_valid_free;
  logic [DataBits-1:0] dst_data_free;

  logic  track_sel;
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

  nj_formal_anyseq u_src_ready_free (.q_o(src_ready_free));

  nj_formal_anyseq u_dst_valid_free (.q_o(dst_valid_free));

  for (genvar b = 0; b < DataBits; b++) begin : gen_dst_data_free
    nj_formal_anyseq u_free (.q_o(dst_data_free[b]));
  end

  assign track_sel = nj_dma_cdc_bridge_formal.track_i;

  assign src_ready_o = src_ready_free;
  assign dst_valid_o = dst_valid_free;
  assign dst_data_o = (track_head && dst_valid_o) ? track_data_q : data_t'(dst_data_free);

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
      if (push && track_sel && !tracking) begin
        track_set_q <= !track_set_q;
        track_num_q <= push_cnt_q;
      end
    end
  end

  always_ff @(posedge src_clk_i) begin : proc_src_data
    if (push && track_sel && !tracking) begin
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

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin : proc_track_age
    if (!dst_rst_ni) begin
      track_age_q <= '0;
    end else if (pop && track_head) begin
      track_age_q <= '0;
    end else if (tracking && (track_age_q != age_t'(SyncEdges))) begin
      track_age_q <= track_age_q + 1'b1;
    end
  end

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

  // The proved properties of nj_cdc_fifo_formal_props, as assumptions (the tracked-data
  // property holds by the dst_data_o assignment above).
  always_comb begin : proc_contract
    if (src_rst_ni && dst_rst_ni) begin
      assume (level <= cnt_t'(Depth));
      if (dst_valid_o) assume (level != '0);
      if (tracking) assume (cnt_t'(track_num_q - pop_cnt_q) < level);
      if (track_head && (track_age_q == age_t'(SyncEdges))) assume (dst_valid_o);
      if ((pop_age_q == age_t'(SyncEdges)) && (level_seen != cnt_t'(Depth))) begin
        assume (src_ready_o);
      end
    end
  end

endmodule
