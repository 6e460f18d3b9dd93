// nj_axi_err_sub_checker: assertions bound into nj_axi_err_sub.
//
// AXI4 protocol on the port (R beat count len + 1 with last on the final beat, B only
// after the W burst, known IDs); every B and R beat answers DECERR.
module nj_axi_err_sub_checker (
    input logic                clk_i,
    input logic                rst_ni,
    input nj_pkg::nj_axi_req_t axi_req_i,
    input nj_pkg::nj_axi_rsp_t axi_rsp_i
);

  import nj_pkg::*;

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
  else $error("nj_axi_err_sub_checker: rst_ni high at two clock edges and never asserted");

  nj_axi_protocol_checker #(
      .CheckIdLow(1'b0)
  ) u_port (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (axi_req_i),
      .rsp_i (axi_rsp_i)
  );

  a_b_decerr :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    axi_rsp_i.b_valid |-> (axi_rsp_i.b.resp == AxiRespDecerr))
  else $error("axi_err_sub: B not DECERR");
  a_r_decerr :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    axi_rsp_i.r_valid |-> (axi_rsp_i.r.resp == AxiRespDecerr))
  else $error("axi_err_sub: R not DECERR");

endmodule
