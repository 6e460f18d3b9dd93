// nj_dma_head_fifo: synchronous FIFO with flop storage whose head leaves registers.
//
// Depth entries of data_t with the cycle behaviour of nj_fifo without fall-through or flush:
// push: push_valid_i/push_ready_o (ready while not full); pop: pop_valid_o/pop_ready_i
// (valid while not empty); data pushed in cycle t is poppable in cycle t+1. pop_valid_o and
// pop_data_o are registers loaded with their next values (not empty after this cycle's
// push and pop; the word at the next read pointer after a pop, or the word pushed at the
// read pointer), so the head reaches its consumer from flops and not through the read mux
// and the fill-level compare: the consumers are block macros whose input budget is 500 ps.
// Latency: one cycle from push to pop. Handshakes: valid/ready on both sides.
module nj_dma_head_fifo #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 2,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    // push side
    input  logic  push_valid_i,
    output logic  push_ready_o,
    input  data_t push_data_i,
    // pop side
    output logic  pop_valid_o,
    input  logic  pop_ready_i,
    output data_t pop_data_o
);

  if (Depth < 1) begin : gen_depth_check
    $error("nj_dma_head_fifo: Depth must be at least 1");
  end

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  data_t                  mem_q             [Depth];
  logic  [  PtrWidth-1:0] wr_ptr_q;
  logic  [  PtrWidth-1:0] wr_ptr_inc;
  logic  [  PtrWidth-1:0] rd_ptr_q;
  logic  [  PtrWidth-1:0] rd_ptr_inc;
  logic  [CountWidth-1:0] count_q;
  logic  [CountWidth-1:0] count_d;
  logic                   push_fire;
  logic                   pop_fire;
  logic                   head_valid_q;
  data_t                  head_q;
  data_t                  head_d;
  logic                   head_load;

  assign push_ready_o = (count_q != FullCount);
  assign push_fire = push_valid_i && push_ready_o;
  assign pop_fire = head_valid_q && pop_ready_i;

  assign wr_ptr_inc = (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
  assign rd_ptr_inc = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;

  always_comb begin : proc_count_next
    count_d = count_q;
    if (push_fire && !pop_fire) begin
      count_d = count_q + 1'b1;
    end else if (!push_fire && pop_fire) begin
      count_d = count_q - 1'b1;
    end
  end

  // The head register holds the storage word at the read pointer in every cycle. After a
  // pop it takes the word at the next read pointer, or the word pushed there in this cycle
  // (one element left); without a pop, a push at the read pointer (an empty FIFO) loads it.
  // The read mux works from the pointer flops; only the last select waits for pop_ready_i.
  always_comb begin : proc_head_next
    head_load = 1'b0;
    head_d    = head_q;
    if (pop_fire) begin
      head_load = 1'b1;
      head_d    = (push_fire && (wr_ptr_q == rd_ptr_inc)) ? push_data_i : mem_q[rd_ptr_inc];
    end else if (push_fire && (wr_ptr_q == rd_ptr_q)) begin
      head_load = 1'b1;
      head_d    = push_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      count_q      <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (push_fire) begin
        wr_ptr_q <= wr_ptr_inc;
      end
      if (pop_fire) begin
        rd_ptr_q <= rd_ptr_inc;
      end
      count_q      <= count_d;
      head_valid_q <= (count_d != '0);
    end
  end

  always_ff @(posedge clk_i) begin : proc_mem
    if (push_fire) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  always_ff @(posedge clk_i) begin : proc_head_reg
    if (head_load) begin
      head_q <= head_d;
    end
  end

  assign pop_valid_o = head_valid_q;
  assign pop_data_o  = head_q;

endmodule
