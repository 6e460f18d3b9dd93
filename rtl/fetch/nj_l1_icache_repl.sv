// nj_l1_icache_repl: valid bits, prefetch marks and tree pseudo-LRU of the L1 cache.
//
// Sets x Ways valid and prefetch bits and Ways-1 tree bits per set, all in flops with
// reset, so a flush clears every valid bit in one cycle (clear_i). Read: rd_valid_o and
// rd_pf_o give the bits of set rd_set_i combinationally. Per cycle, in order of precedence
// from low to high: a hit updates the tree of touch_set_i to point away from touch_way_i
// and clears that way's prefetch mark; inval_way_i clears valid bits of inval_set_i; a
// fill sets the valid bit of the victim way of fill_set_i, sets its prefetch mark to
// fill_pf_i and points the tree away from it; clear_i clears every valid bit. fill_way_o
// is the one-hot victim: the lowest-numbered invalid way, else the way the tree points at.
// Tree bit value 0 points the victim search to the lower half, 1 to the upper half.
module nj_l1_icache_repl #(
    parameter int unsigned Sets = 64,
    parameter int unsigned Ways = 4,
    localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1,
    localparam int unsigned WayWidth = (Ways > 1) ? $clog2(Ways) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // lookup read
    input  logic [SetWidth-1:0] rd_set_i,
    output logic [    Ways-1:0] rd_valid_o,
    output logic [    Ways-1:0] rd_pf_o,
    // hit: update the tree
    input  logic                touch_i,
    input  logic [SetWidth-1:0] touch_set_i,
    input  logic [    Ways-1:0] touch_way_i,
    // parity invalidation
    input  logic [SetWidth-1:0] inval_set_i,
    input  logic [    Ways-1:0] inval_way_i,
    // refill
    input  logic                fill_i,
    input  logic [SetWidth-1:0] fill_set_i,
    input  logic                fill_pf_i,
    output logic [    Ways-1:0] fill_way_o,
    // flush
    input  logic                clear_i
);

  localparam int unsigned TreeBits = (Ways > 1) ? (Ways - 1) : 1;
  localparam int unsigned Levels = (Ways > 1) ? $clog2(Ways) : 0;

  if ((Ways & (Ways - 1)) != 0) begin : gen_ways_check
    $error("nj_l1_icache_repl: Ways must be a power of two");
  end

  logic [Sets-1:0][    Ways-1:0] valid_q;
  logic [Sets-1:0][    Ways-1:0] valid_d;
  logic [Sets-1:0][    Ways-1:0] pf_q;
  logic [Sets-1:0][    Ways-1:0] pf_d;
  logic [Sets-1:0][TreeBits-1:0] tree_q;
  logic [Sets-1:0][TreeBits-1:0] tree_d;
  logic [    Ways-1:0]           fill_valid;
  logic [    Ways-1:0]           fill_invalid_first;
  logic [    Ways-1:0]           tree_victim;
  logic [WayWidth-1:0]           touch_idx;

  assign rd_valid_o = valid_q[rd_set_i];
  assign rd_pf_o = pf_q[rd_set_i];
  assign fill_valid = valid_q[fill_set_i];

  // Tree path of a way index: at level l the direction is bit (Levels-1-l) of the index.
  function automatic logic [TreeBits-1:0] tree_point_away(logic [TreeBits-1:0] tree,
                                                          logic [WayWidth-1:0] way);
    int unsigned node;
    logic [TreeBits-1:0] result;
    result = tree;
    node   = 0;
    for (int unsigned l = 0; l < Levels; l++) begin
      result[node] = !way[Levels-1-l];
      node = 2 * node + 1 + 32'(way[Levels-1-l]);
    end
    return result;
  endfunction

  function automatic logic [WayWidth-1:0] onehot_to_idx(logic [Ways-1:0] onehot);
    logic [WayWidth-1:0] idx;
    idx = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (onehot[w]) begin
        idx = idx | WayWidth'(w);
      end
    end
    return idx;
  endfunction

  assign touch_idx = onehot_to_idx(touch_way_i);

  always_comb begin : proc_fill_victim
    logic seen;
    logic [TreeBits-1:0] tree;
    int unsigned node;
    logic [WayWidth-1:0] way;
    seen = 1'b0;
    for (int unsigned w = 0; w < Ways; w++) begin
      fill_invalid_first[w] = !fill_valid[w] && !seen;
      seen = seen || !fill_valid[w];
    end
    tree = tree_q[fill_set_i];
    node = 0;
    for (int unsigned l = 0; l < Levels; l++) begin
      node = 2 * node + 1 + 32'(tree[node]);
    end
    way = WayWidth'(node - (Ways - 1));
    tree_victim = '0;
    tree_victim[way] = 1'b1;
    fill_way_o = seen ? fill_invalid_first : tree_victim;
  end

  always_comb begin : proc_valid_next
    valid_d = valid_q;
    valid_d[inval_set_i] = valid_d[inval_set_i] & ~inval_way_i;
    if (fill_i) begin
      valid_d[fill_set_i] = valid_d[fill_set_i] | fill_way_o;
    end
    if (clear_i) begin
      valid_d = '0;
    end
  end

  // A prefetch mark is only read together with its valid bit, so a flush leaves it.
  always_comb begin : proc_pf_next
    pf_d = pf_q;
    if (touch_i) begin
      pf_d[touch_set_i] = pf_d[touch_set_i] & ~touch_way_i;
    end
    if (fill_i) begin
      pf_d[fill_set_i] = (pf_d[fill_set_i] & ~fill_way_o) | (fill_pf_i ? fill_way_o : '0);
    end
  end

  always_comb begin : proc_tree_next
    tree_d = tree_q;
    if (Ways > 1) begin
      if (touch_i) begin
        tree_d[touch_set_i] = tree_point_away(tree_q[touch_set_i], touch_idx);
      end
      if (fill_i) begin
        tree_d[fill_set_i] = tree_point_away(tree_d[fill_set_i], onehot_to_idx(fill_way_o));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state_reg
    if (!rst_ni) begin
      valid_q <= '0;
      pf_q    <= '0;
      tree_q  <= '0;
    end else begin
      valid_q <= valid_d;
      pf_q    <= pf_d;
      tree_q  <= tree_d;
    end
  end

endmodule
