// nj_cdc_handshake_checker: concurrent assertions for nj_cdc_handshake, attached by bind.
//
// The destination holds valid and the payload until taken; the source's request stays
// high until the acknowledge is seen; the source is not ready while a transfer is open.
module nj_cdc_handshake_checker #(
    parameter type data_t = logic
) (
    input logic  src_clk_i,
    input logic  src_rst_ni,
    input logic  src_ready_o,
    input logic  src_req_q,
    input logic  src_ack_sync,
    input logic  dst_clk_i,
    input logic  dst_rst_ni,
    input logic  dst_valid_o,
    input logic  dst_ready_i,
    input data_t dst_data_o
);

  // Reset seen: the properties hold once the checker has seen its reset asserted. A reset
  // net that starts low has no falling edge, so the flops it resets (and this checker's
  // own state) keep random initial values up to the first clock edge, where a reset net
  // driven by a synchronizer flop may still show its random initial high value. A reset
  // never seen asserted while its clock runs fails the rst_seen assertion (never disabled).
  logic src_rst_seen_q;
  initial src_rst_seen_q = 1'b0;
  always @(posedge src_clk_i or negedge src_rst_ni) begin : proc_src_rst_seen
    if (!src_rst_ni) src_rst_seen_q <= 1'b1;
  end
  a_src_rst_seen :
  assert property (@(posedge src_clk_i) disable iff (1'b0)
      src_rst_ni && !src_rst_seen_q |=> !src_rst_ni || src_rst_seen_q)
  else $error("nj_cdc_handshake_checker: src_rst_ni high at two clock edges and never asserted");

  logic dst_rst_seen_q;
  initial dst_rst_seen_q = 1'b0;
  always @(posedge dst_clk_i or negedge dst_rst_ni) begin : proc_dst_rst_seen
    if (!dst_rst_ni) dst_rst_seen_q <= 1'b1;
  end
  a_dst_rst_seen :
  assert property (@(posedge dst_clk_i) disable iff (1'b0)
      dst_rst_ni && !dst_rst_seen_q |=> !dst_rst_ni || dst_rst_seen_q)
  else $error("nj_cdc_handshake_checker: dst_rst_ni high at two clock edges and never asserted");

  a_dst_hold :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni || !dst_rst_seen_q)
    dst_valid_o && !dst_ready_i |=> dst_valid_o && $stable(
      dst_data_o
  ))
  else $error("nj_cdc_handshake: payload changed while waiting");

  a_src_req_hold :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni || !src_rst_seen_q)
    src_req_q && !src_ack_sync |=> src_req_q)
  else $error("nj_cdc_handshake: request dropped before the acknowledge");

  a_src_busy :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni || !src_rst_seen_q)
      src_req_q |-> !src_ready_o)
  else $error("nj_cdc_handshake: source ready during an open transfer");

endmodule
