// nj_cluster_periph_demux_checker: the per-hart peripheral demux.
//
// Exactly one target sees a request; requests are forwarded only while no response of the
// other target is outstanding; the outstanding count stays within its limit; a response
// arrives only while a request is outstanding, and never from both targets at once.
module nj_cluster_periph_demux_checker #(
    parameter int unsigned MaxOutstanding = 3,
    parameter int unsigned CntWidth       = 2
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                ctrl_req_valid_i,
    input logic                dma_req_valid_i,
    input logic                ctrl_rsp_valid_i,
    input logic                dma_rsp_valid_i,
    input logic [CntWidth-1:0] outstanding_i,
    input logic                target_dma_i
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
  else $error("nj_cluster_periph_demux_checker: rst_ni high at two clock edges and never asserted");

  a_one_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !(ctrl_req_valid_i && dma_req_valid_i))
  else $error("periph demux: request to both targets");

  a_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    (outstanding_i != '0) |-> !(target_dma_i ? ctrl_req_valid_i : dma_req_valid_i))
  else $error("periph demux: target switched with a response outstanding");

  a_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    outstanding_i <= CntWidth'(MaxOutstanding))
  else $error("periph demux: outstanding count beyond its limit");

  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    (ctrl_rsp_valid_i || dma_rsp_valid_i) |-> (outstanding_i != '0))
  else $error("periph demux: response without an outstanding request");

  a_rsp_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !(ctrl_rsp_valid_i && dma_rsp_valid_i))
  else $error("periph demux: responses from both targets");

endmodule
