// nj_lzc: leading-zero counter.
//
// cnt_o is the number of zeros above the most significant set bit of in_i; empty_o is
// high when in_i is zero (cnt_o is then undefined). Combinational, a log2(Width)-deep
// tree of two-input merges: each node passes its upper child's count when the upper child
// has a set bit and otherwise the lower child's count with the node's weight bit set.
module nj_lzc #(
    parameter int unsigned Width = 32,
    localparam int unsigned CntWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [   Width-1:0] in_i,
    output logic [CntWidth-1:0] cnt_o,
    output logic                empty_o
);

  localparam int unsigned Levels = CntWidth;
  localparam int unsigned Leaves = 1 << Levels;

  logic [Leaves-1:0] padded;

  always_comb begin : proc_pad
    padded = '0;
    padded[Leaves-1-:Width] = in_i;
  end

  // Level l has Leaves >> l nodes; node j covers the j-th group of 2^l bits from the MSB.
  for (genvar l = 0; l <= Levels; l++) begin : gen_level
    localparam int unsigned Nodes = Leaves >> l;
    logic [Nodes-1:0]    node_valid;
    logic [CntWidth-1:0] node_cnt  [Nodes];
    if (l == 0) begin : gen_leaves
      for (genvar j = 0; j < Nodes; j++) begin : gen_leaf
        assign node_valid[j] = padded[Leaves-1-j];
        assign node_cnt[j]   = '0;
      end
    end else begin : gen_merge
      for (genvar j = 0; j < Nodes; j++) begin : gen_node
        assign node_valid[j] = gen_level[l-1].node_valid[2*j] || gen_level[l-1].node_valid[2*j+1];
        assign node_cnt[j] = gen_level[l-1].node_valid[2*j] ? gen_level[l-1].node_cnt[2*j] :
                             (gen_level[l-1].node_cnt[2*j+1] | CntWidth'(1 << (l - 1)));
      end
    end
  end

  assign cnt_o   = gen_level[Levels].node_cnt[0];
  assign empty_o = !gen_level[Levels].node_valid[0];

endmodule
