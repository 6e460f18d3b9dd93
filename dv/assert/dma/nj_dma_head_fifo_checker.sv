// nj_dma_head_fifo_checker: the head registers of the DMA's head-register FIFOs.
//
// pop_valid_o and pop_data_o of nj_dma_head_fifo are registers loaded with their next
// values; in every cycle they equal the expressions of a plain FIFO they replace: the valid
// the fill level's "not empty", the head (while valid) the storage word at the read
// pointer. The FIFO's handshakes: no push while full, the pushed count and the level agree.
module nj_dma_head_fifo_checker #(
    parameter int unsigned Width      = 8,
    parameter int unsigned CountWidth = 2,
    parameter int unsigned Depth      = 2
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  push_valid_i,
    input logic                  push_ready_i,
    input logic                  pop_valid_i,
    input logic                  pop_ready_i,
    input logic [     Width-1:0] pop_data_i,
    input logic [CountWidth-1:0] count_i,
    input logic [     Width-1:0] mem_head_i
);

  // Reset seen: the properties hold once the checker has seen its reset asserted (see
  // nj_dma_tcdm_checker).
  logic rst_seen_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  a_rst_seen :
  assert property (@(posedge clk_i) disable iff (1'b0)
      rst_ni && !rst_seen_q |=> !rst_ni || rst_seen_q)
  else $error("nj_dma_head_fifo_checker: rst_ni high at two clock edges and never asserted");

  a_valid_reg :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      pop_valid_i == (count_i != '0))
  else $error("dma head fifo: valid register differs from the fill level's not empty");

  a_head_reg :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      pop_valid_i |-> (pop_data_i == mem_head_i))
  else $error("dma head fifo: head register differs from the storage word at the read pointer");

  a_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      count_i <= CountWidth'(Depth))
  else $error("dma head fifo: fill level above the depth");

  a_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      push_ready_i == (count_i != CountWidth'(Depth)))
  else $error("dma head fifo: push ready differs from not full");

  // A popped head stays until taken: the valid holds while the consumer is not ready.
  a_pop_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      pop_valid_i && !pop_ready_i |=> pop_valid_i && $stable(
      pop_data_i
  ))
  else $error("dma head fifo: head dropped or changed before it was popped");

  c_pop_push :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      pop_valid_i && pop_ready_i && push_valid_i && push_ready_i && (count_i == 1));

endmodule
