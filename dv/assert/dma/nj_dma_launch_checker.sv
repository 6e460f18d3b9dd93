// nj_dma_launch_checker: the launch unit's grant and in-flight counter.
//
// At most one launch is granted per cycle, and only while fewer than QueueDepth transfers
// are in flight and launches are not held; the in-flight counter stays within
// 0..QueueDepth, never wraps on a completion, and changes only by an allocation or a
// completion; a launch response goes to exactly one requester; the queue push register
// equals the allocation in every cycle.
module nj_dma_launch_checker #(
    parameter int unsigned QueueDepth = 8,
    parameter int unsigned NumReq     = 9
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NumReq-1:0] gnt_i,
    input logic [NumReq-1:0] rsp_valid_i,
    input logic              launch_stop_i,
    input logic [       7:0] count_i,
    input logic              alloc_i,
    input logic              desc_valid_i,
    input logic              done_i
);

  // Reset seen: the properties hold once the checker has seen its reset asserted. A reset
  // net that starts low has no falling edge, so the flops it resets (and this checker's
  // own state) keep random initial values up to the first clock edge, where a reset net
  // driven by a synchronizer flop may still show its random initial high value. A reset
  // never seen asserted while its clock runs fails the rst_seen assertion (never disabled).
  logic rst_seen_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  a_rst_seen :
  assert property (@(posedge clk_i) disable iff (1'b0)
      rst_ni && !rst_seen_q |=> !rst_ni || rst_seen_q)
  else $error("nj_dma_launch_checker: rst_ni high at two clock edges and never asserted");

  a_push_is_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) desc_valid_i == alloc_i)
  else $error("dma launch: queue push register differs from the allocation");

  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(gnt_i))
  else $error("dma launch: more than one launch granted");

  a_gnt_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    (gnt_i != '0) |-> (count_i < 8'(QueueDepth)) && !launch_stop_i)
  else $error("dma launch: granted with the queue full or launches held");

  a_rsp_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(rsp_valid_i))
  else $error("dma launch: response to more than one requester");

  a_count_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) count_i <= 8'(QueueDepth))
  else $error("dma launch: more transfers in flight than the queue depth");

  a_done_needs_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      done_i && !alloc_i |-> count_i != '0)
  else $error("dma launch: completion with no transfer in flight");

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) 1'b1 |=> (count_i == $past(
      count_i
  ) + 8'($past(
      alloc_i
  )) - 8'($past(
      done_i
  ))))
  else $error("dma launch: in-flight counter changed without an allocation or completion");

  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) count_i == 8'(QueueDepth));

endmodule
