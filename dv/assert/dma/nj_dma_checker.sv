// nj_dma_checker: unit-level properties of nj_dma.
//
// The descriptor queue and the completion-order FIFO are never pushed while full (the
// in-flight bound covers both); evt_err_o implies evt_done_o; idle and busy exclude each
// other. The internal streams between the back-end stages obey valid/ready
// (nj_dma_handshake_checker instances in the bind file); the launch unit's in-flight
// counter has its own checker.
module nj_dma_checker (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              launch_valid_i,
    input logic              launch_ready_i,
    input logic              cpl_start_valid_i,
    input logic              cpl_start_ready_i,
    input logic              evt_done_i,
    input logic              evt_err_i,
    input logic              idle_i,
    input logic              busy_i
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
  else $error("nj_dma_checker: rst_ni high at two clock edges and never asserted");

  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      launch_valid_i |-> launch_ready_i)
  else $error("dma: descriptor pushed into a full queue");

  a_cpl_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      cpl_start_valid_i |-> cpl_start_ready_i)
  else $error("dma: completion-order FIFO full at a transfer start");

  a_err_implies_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) evt_err_i |-> evt_done_i)
  else $error("dma: error event without a completion");

  a_idle_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) idle_i |-> !busy_i)
  else $error("dma: idle and busy at once");

endmodule
