// nj_ctrl_reg_arb_checker: concurrent assertions on the register-access arbiter of nj_ctrl.
//
// Grants are one-hot, only to requesting requesters, and a requester holds its request
// stable until granted; the register block never acknowledges a read and a write in one
// cycle; responses are one-hot and go only to a requester with an access in flight.
module nj_ctrl_reg_arb_checker #(
    parameter int unsigned NumReq = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                          [NumReq-1:0] req_valid_i,
    input nj_ctrl_pkg::nj_ctrl_reg_req_t [NumReq-1:0] req_i,
    input logic                          [NumReq-1:0] gnt_o,
    input logic                          [NumReq-1:0] rsp_valid_o,
    input logic                                       cpuif_rd_ack_i,
    input logic                                       cpuif_wr_ack_i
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
  else $error("nj_ctrl_reg_arb_checker: rst_ni high at two clock edges and never asserted");

  logic [NumReq-1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= (in_flight_q | gnt_o) & ~rsp_valid_o;
    end
  end

  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(gnt_o))
  else $error("nj_ctrl_reg_arb: grant is not one-hot");

  a_gnt_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (gnt_o & ~req_valid_i) == '0)
  else $error("nj_ctrl_reg_arb: grant without a request");

  a_rsp_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(rsp_valid_o))
  else $error("nj_ctrl_reg_arb: response to more than one requester");

  a_rsp_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (rsp_valid_o & ~in_flight_q) == '0)
  else $error("nj_ctrl_reg_arb: response to a requester without an access in flight");

  a_acks_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !(cpuif_rd_ack_i && cpuif_wr_ack_i))
  else $error("nj_ctrl_reg_arb: read and write acknowledged in one cycle");

  for (genvar r = 0; r < NumReq; r++) begin : gen_req
    a_req_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        req_valid_i[r] && !gnt_o[r] |=> req_valid_i[r] && $stable(
        req_i[r]
    ))
    else $error("nj_ctrl_reg_arb: requester %0d dropped or changed its request", r);

    a_no_req_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        in_flight_q[r] |-> !req_valid_i[r])
    else $error("nj_ctrl_reg_arb: requester %0d requested with an access in flight", r);
  end

endmodule
