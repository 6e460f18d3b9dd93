// nj_fifo: synchronous FIFO with flop storage.
//
// Depth entries of data_t. push: push_valid_i/push_ready_o (ready while not full). pop:
// pop_valid_o/pop_ready_i (valid while not empty). With FallThrough set, a push into an
// empty FIFO is visible at the pop side in the same cycle (zero latency); otherwise data
// written in cycle t is poppable in cycle t+1. flush_i empties the FIFO in one cycle and
// takes precedence over a push or a pop in the same cycle (a pop in a flush cycle still
// sees the head element). count_o is the registered fill level.
// Depth need not be a power of two: the pointers wrap by comparison, not by modulo.
module nj_fifo #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 2,
    parameter bit FallThrough = 1'b0,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    // push side
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  data_t                 push_data_i,
    // pop side
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output data_t                 pop_data_o,
    // fill level
    output logic [CountWidth-1:0] count_o
);

  if (Depth < 1) begin : gen_depth_check
    $error("nj_fifo: Depth must be at least 1");
  end

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  data_t                  mem_q      [Depth];
  logic  [  PtrWidth-1:0] wr_ptr_q;
  logic  [  PtrWidth-1:0] wr_ptr_d;
  logic  [  PtrWidth-1:0] rd_ptr_q;
  logic  [  PtrWidth-1:0] rd_ptr_d;
  logic  [CountWidth-1:0] count_q;
  logic  [CountWidth-1:0] count_d;
  logic                   empty;
  logic                   full;
  logic                   bypass;
  logic                   push_fire;
  logic                   pop_fire;
  logic                   mem_write;

  assign empty = (count_q == '0);
  assign full = (count_q == FullCount);

  // A fall-through FIFO passes a push straight to the pop side while it is empty.
  assign bypass = FallThrough && empty && push_valid_i;

  assign push_ready_o = !full;
  assign pop_valid_o = !empty || bypass;
  assign pop_data_o = (FallThrough && empty) ? push_data_i : mem_q[rd_ptr_q];

  assign push_fire = push_valid_i && push_ready_o;
  assign pop_fire = pop_valid_o && pop_ready_i;

  // A bypassed element that is popped in the same cycle is never stored.
  assign mem_write = push_fire && !(bypass && pop_ready_i) && !flush_i;

  always_comb begin : proc_ptr_next
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    if (mem_write) begin
      wr_ptr_d = (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
    end
    if (pop_fire && !(bypass && pop_ready_i)) begin
      rd_ptr_d = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
    end
    if (flush_i) begin
      wr_ptr_d = '0;
      rd_ptr_d = '0;
    end
  end

  always_comb begin : proc_count_next
    count_d = count_q;
    if (mem_write && !(pop_fire && !bypass)) begin
      count_d = count_q + 1'b1;
    end else if (!mem_write && pop_fire && !bypass) begin
      count_d = count_q - 1'b1;
    end
    if (flush_i) begin
      count_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin : proc_mem
    if (mem_write) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  assign count_o = count_q;

endmodule
