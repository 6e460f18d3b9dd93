// nj_core_caq: consistency address queue of offloaded FP loads and stores.
//
// Holds the TCDM word address of every FP load or store between its offload (push_i, in
// program order) and its completion in the FP subsystem (pop_i, one pulse per completed
// access, in offload order). All entries are visible (valid_o, addr_o) so that the data
// port can hold back a core access to a word an older FP access has not finished with.
// full_o is registered state; a push while full is not allowed (the core stalls the
// offload), a pop while empty is ignored. flush_i (FP subsystem idle, no push in the same
// cycle) empties the queue.
module nj_core_caq #(
    parameter int unsigned Depth = 8
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // push at offload
    input  logic                                    push_i,
    input  nj_pkg::nj_tcdm_addr_t                   push_addr_i,
    // pop at completion
    input  logic                                    pop_i,
    input  logic                                    flush_i,
    // entries
    output logic                   [Depth-1:0]      valid_o,
    output nj_pkg::nj_tcdm_addr_t  [Depth-1:0]      addr_o,
    output logic                                    full_o,
    output logic                                    empty_o
);

  localparam int unsigned PtrWidth = nj_cfg_pkg::clog2_min1(Depth);

  if (Depth < 2) begin : gen_depth_check
    $error("nj_core_caq: Depth must be at least 2");
  end

  logic                  [   Depth-1:0] valid_q;
  logic                  [   Depth-1:0] valid_d;
  nj_pkg::nj_tcdm_addr_t [   Depth-1:0] addr_q;
  logic                  [PtrWidth-1:0] head_q;
  logic                  [PtrWidth-1:0] tail_q;
  logic                                 push_fire;
  logic                                 pop_fire;

  assign push_fire = push_i && !full_o;
  assign pop_fire = pop_i && valid_q[head_q];

  always_comb begin : proc_valid_next
    valid_d = valid_q;
    if (pop_fire) begin
      valid_d[head_q] = 1'b0;
    end
    if (push_fire) begin
      valid_d[tail_q] = 1'b1;
    end
    if (flush_i) begin
      valid_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      valid_q <= valid_d;
      if (flush_i) begin
        head_q <= '0;
        tail_q <= '0;
      end else if (pop_fire) begin
        head_q <= (head_q == PtrWidth'(Depth - 1)) ? '0 : head_q + 1'b1;
      end
      if (push_fire && !flush_i) begin
        tail_q <= (tail_q == PtrWidth'(Depth - 1)) ? '0 : tail_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_addr_regs
    if (push_fire) begin
      addr_q[tail_q] <= push_addr_i;
    end
  end

  assign valid_o = valid_q;
  assign addr_o = addr_q;
  assign full_o = &valid_q;
  assign empty_o = ~|valid_q;

endmodule
