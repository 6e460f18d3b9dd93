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

  a_dst_hold :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni)
    dst_valid_o && !dst_ready_i |=> dst_valid_o && $stable(
      dst_data_o
  ))
  else $error("nj_cdc_handshake: payload changed while waiting");

  a_src_req_hold :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni)
    src_req_q && !src_ack_sync |=> src_req_q)
  else $error("nj_cdc_handshake: request dropped before the acknowledge");

  a_src_busy :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) src_req_q |-> !src_ready_o)
  else $error("nj_cdc_handshake: source ready during an open transfer");

endmodule
