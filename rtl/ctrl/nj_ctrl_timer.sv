// nj_ctrl_timer: mtime, the per-hart timer interrupts, the least mtimecmp and the external
// interrupt registers.
//
// mtime_i is the power controller's copy of mtime (a cluster-domain register), registered
// once into mtime_o. mtip of a hart is mtime >= mtimecmp (unsigned, 64 bits) in two
// registered stages: the 32-bit comparisons of the halves, then their combination, so mtip
// follows a change of mtime_o or mtimecmp three cycles later. mtimecmp_min_o is the least
// mtimecmp of the present harts whose timer interrupt is enabled, a tree of registered
// pairwise minima (CmpLevels levels) over leaves that are mtimecmp while the hart's mie.MTIE
// (mtie_i, registered once here) is 1 and all ones while it is 0 or the hart is absent.
// mtimecmp_settling_o (a register) is high from the cycle after a MTIMECMP write
// (mtimecmp_write_i) or a change of mtie_i until mtimecmp_min_o shows it: CmpLevels cycles.
// meip is irq_ext_i registered once.
module nj_ctrl_timer #(
    parameter int unsigned NumHarts = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [NumHarts-1:0]        irq_ext_i,         // synchronized external interrupts
    input  logic [63:0]                mtime_i,           // mtime (power controller)
    input  logic [NumHarts-1:0][63:0]  mtimecmp_i,        // MTIMECMP registers
    input  logic                       mtimecmp_write_i,  // a MTIMECMP register written
    input  logic [NumHarts-1:0]        mtie_i,            // mie.MTIE of each hart
    output logic [63:0]                mtime_o,
    output logic [NumHarts-1:0]        mtip_o,
    output logic [NumHarts-1:0]        meip_o,
    output logic [63:0]                mtimecmp_min_o,
    output logic                       mtimecmp_settling_o
);

  if (NumHarts < 1 || NumHarts > nj_ctrl_pkg::MapHarts) begin : gen_check_num_harts
    $error("nj_ctrl_timer: NumHarts must be 1 to 8");
  end

  // Minimum tree: CmpLeaves leaves (the harts, padded with all ones), heap-numbered inner
  // nodes 1 to CmpLeaves-1 (node k takes the smaller of nodes 2k and 2k+1, each a leaf or an
  // inner node), one register per node, so the root follows the leaves CmpLevels cycles late.
  localparam int unsigned CmpLevels = (NumHarts > 1) ? $clog2(NumHarts) : 1;
  localparam int unsigned CmpLeaves = 2 ** CmpLevels;
  localparam int unsigned SettleWidth = $clog2(CmpLevels + 1);

  logic [63:0] mtime_q;

  logic [NumHarts-1:0] hi_gt_q;
  logic [NumHarts-1:0] hi_eq_q;
  logic [NumHarts-1:0] lo_ge_q;
  logic [NumHarts-1:0] mtip_q;
  logic [NumHarts-1:0] meip_q;

  logic [NumHarts-1:0] mtie_q;
  logic mtie_change;
  logic leaf_change;
  logic [63:0] cmp_leaf[CmpLeaves];
  logic [63:0] cmp_node_q[1:CmpLeaves-1];
  logic [SettleWidth-1:0] settle_cnt_q;
  logic settling_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mtime_q <= '0;
    end else begin
      mtime_q <= mtime_i;
    end
  end

  // Stage 1: compare the halves; stage 2: combine.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hi_gt_q <= '0;
      hi_eq_q <= '0;
      lo_ge_q <= '0;
      mtip_q  <= '0;
      meip_q  <= '0;
    end else begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        hi_gt_q[h] <= (mtime_q[63:32] > mtimecmp_i[h][63:32]);
        hi_eq_q[h] <= (mtime_q[63:32] == mtimecmp_i[h][63:32]);
        lo_ge_q[h] <= (mtime_q[31:0] >= mtimecmp_i[h][31:0]);
      end
      mtip_q <= hi_gt_q | (hi_eq_q & lo_ge_q);
      meip_q <= irq_ext_i;
    end
  end

  // Least mtimecmp. mtie_q: mie.MTIE as the leaves use it; a change of mtie_i reaches the
  // leaves at the end of its cycle, as a MTIMECMP write does.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_mtie
    if (!rst_ni) begin
      mtie_q <= '0;
    end else begin
      mtie_q <= mtie_i;
    end
  end

  assign mtie_change = (mtie_i != mtie_q);

  for (genvar l = 0; l < CmpLeaves; l++) begin : gen_cmp_leaf
    if (l < NumHarts) begin : gen_present
      assign cmp_leaf[l] = mtimecmp_i[l] | {64{!mtie_q[l]}};
    end else begin : gen_absent
      assign cmp_leaf[l] = '1;
    end
  end

  for (genvar k = 1; k < CmpLeaves; k++) begin : gen_cmp_node
    logic [63:0] left;
    logic [63:0] right;
    if (2 * k >= CmpLeaves) begin : gen_from_leaves
      assign left  = cmp_leaf[2*k-CmpLeaves];
      assign right = cmp_leaf[2*k+1-CmpLeaves];
    end else begin : gen_from_nodes
      assign left  = cmp_node_q[2*k];
      assign right = cmp_node_q[2*k+1];
    end
    always_ff @(posedge clk_i or negedge rst_ni) begin : proc_node
      if (!rst_ni) begin
        cmp_node_q[k] <= '1;
      end else begin
        cmp_node_q[k] <= (right < left) ? right : left;
      end
    end
  end

  // A write or a change of mtie_i changes the leaves at the end of its cycle; the root shows
  // it CmpLevels cycles later. settling_q is high in those CmpLevels cycles: set by the
  // event, then held while settle_cnt_q (loaded with CmpLevels - 1) counts down.
  assign leaf_change = mtimecmp_write_i || mtie_change;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_settle
    if (!rst_ni) begin
      settle_cnt_q <= '0;
      settling_q   <= 1'b0;
    end else begin
      if (leaf_change) begin
        settle_cnt_q <= SettleWidth'(CmpLevels - 1);
      end else if (settle_cnt_q != '0) begin
        settle_cnt_q <= settle_cnt_q - SettleWidth'(1);
      end
      settling_q <= leaf_change || (settle_cnt_q != '0);
    end
  end

  assign mtime_o             = mtime_q;
  assign mtip_o              = mtip_q;
  assign meip_o              = meip_q;
  assign mtimecmp_min_o      = cmp_node_q[1];
  assign mtimecmp_settling_o = settling_q;

endmodule
