// nj_stream_fifo: data FIFO of a stream unit.
//
// Depth entries of {data, err, repeat} in flops (circular, power-of-two depth). One push and
// one pop per cycle; push_i into a full FIFO and pop_i from an empty one are protocol
// errors (bound checker). head_o is the oldest entry (a read of the storage flops);
// count_o is registered and count_next_o is the fill level after this cycle, which the
// stream unit uses to register its valid and ready flags. flush_i empties the FIFO and
// wins over a push in the same cycle. Latency: an entry pushed in cycle t is at the head in
// cycle t + 1.
module nj_stream_fifo #(
    parameter int unsigned Depth = 4,
    localparam int unsigned CntWidth = $clog2(Depth + 1),
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                flush_i,
    // push
    input  logic                push_i,
    input  logic [63:0]         push_data_i,
    input  logic                push_err_i,
    input  logic [7:0]          push_rep_i,
    // head and pop
    input  logic                pop_i,
    output logic [63:0]         head_data_o,
    output logic                head_err_o,
    output logic [7:0]          head_rep_o,
    // fill level
    output logic [CntWidth-1:0] count_o,
    output logic [CntWidth-1:0] count_next_o
);

  if (!nj_cfg_pkg::is_pow2(Depth)) begin : gen_depth_check
    $error("nj_stream_fifo: Depth must be a power of two");
  end

  typedef struct packed {
    logic [63:0] data;
    logic        err;
    logic [7:0]  rep;
  } entry_t;

  entry_t                mem_q[Depth];
  logic [PtrWidth-1:0]   wr_ptr_q;
  logic [PtrWidth-1:0]   rd_ptr_q;
  logic [CntWidth-1:0]   count_q;
  logic [CntWidth-1:0]   count_d;
  logic                  push;
  logic                  pop;

  assign push = push_i && !flush_i;
  assign pop = pop_i && !flush_i;

  always_comb begin : proc_count_next
    count_d = count_q + CntWidth'(push) - CntWidth'(pop);
    if (flush_i) count_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
    end else begin
      count_q <= count_d;
      if (flush_i) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        wr_ptr_q <= wr_ptr_q + PtrWidth'(push);
        rd_ptr_q <= rd_ptr_q + PtrWidth'(pop);
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_mem
    if (push) begin
      mem_q[wr_ptr_q] <= '{data: push_data_i, err: push_err_i, rep: push_rep_i};
    end
  end

  assign head_data_o = mem_q[rd_ptr_q].data;
  assign head_err_o = mem_q[rd_ptr_q].err;
  assign head_rep_o = mem_q[rd_ptr_q].rep;
  assign count_o = count_q;
  assign count_next_o = count_d;

endmodule
