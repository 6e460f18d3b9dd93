// nj_core_caq: consistency address queue of offloaded FP loads and stores.
//
// Holds the TCDM word address of every FP load or store between its offload (push_i, in
// program order) and its retirement in the FP subsystem: completed by the FP LSU, or
// discarded by an abort. Retirements arrive as a level, retire_cnt_i, the wrapping count of
// retired entries kept in the ungated clock domain (so none is lost while the core clock is
// stopped); entries retire in offload order. The queue's head is that count, its tail the
// wrapping count of pushes; valid_o marks the entries between them, so all live entries
// are visible (valid_o, addr_o) and the data port can hold back a core access to a word an
// older FP access has not finished with. full_o: Depth entries live; a push while full is
// not allowed (the core stalls the offload). Depth is a power of two.
module nj_core_caq #(
    parameter  int unsigned Depth    = nj_pkg::CaqDepth,
    localparam int unsigned PtrWidth = $clog2(Depth),
    localparam int unsigned CntWidth = PtrWidth + 1
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // push at offload
    input  logic                                    push_i,
    input  nj_pkg::nj_tcdm_addr_t                   push_addr_i,
    // retirement count (completed or discarded), from the ungated domain
    input  logic                   [CntWidth-1:0]   retire_cnt_i,
    // entries
    output logic                   [   Depth-1:0]   valid_o,
    output nj_pkg::nj_tcdm_addr_t  [   Depth-1:0]   addr_o,
    output logic                                    full_o,
    output logic                                    empty_o
);

  if ((Depth < 2) || !nj_cfg_pkg::is_pow2(Depth)) begin : gen_depth_check
    $error("nj_core_caq: Depth must be a power of two of at least 2");
  end

  nj_pkg::nj_tcdm_addr_t [   Depth-1:0] addr_q;
  logic                  [CntWidth-1:0] tail_q;
  logic                  [CntWidth-1:0] used;
  logic                  [PtrWidth-1:0] head;
  logic                                 push_fire;

  assign used = tail_q - retire_cnt_i;
  assign head = retire_cnt_i[PtrWidth-1:0];
  assign full_o = (used == CntWidth'(Depth));
  assign empty_o = (used == '0);
  assign push_fire = push_i && !full_o;

  // Entry i is live when its distance from the head is below the number of live entries.
  always_comb begin : proc_valid
    for (int unsigned i = 0; i < Depth; i++) begin
      logic [PtrWidth-1:0] head_dist;
      head_dist = PtrWidth'(i) - head;
      valid_o[i] = (CntWidth'(head_dist) < used);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      tail_q <= '0;
    end else if (push_fire) begin
      tail_q <= tail_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin : proc_addr_regs
    if (push_fire) begin
      addr_q[tail_q[PtrWidth-1:0]] <= push_addr_i;
    end
  end

  assign addr_o = addr_q;

endmodule
