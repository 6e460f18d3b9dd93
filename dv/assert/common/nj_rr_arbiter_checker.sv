// nj_rr_arbiter_checker: concurrent assertions for nj_rr_arbiter, attached by bind.
//
// The grant is one-hot (or zero without requests), only grants a requester, and a
// requester that keeps requesting while grants are taken is served within NumReq grants.
module nj_rr_arbiter_checker #(
    parameter int unsigned NumReq = 2
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NumReq-1:0] req_i,
    input logic              advance_i,
    input logic [NumReq-1:0] gnt_o,
    input logic              gnt_valid_o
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
  else $error("nj_rr_arbiter_checker: rst_ni high at two clock edges and never asserted");

  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(gnt_o))
  else $error("nj_rr_arbiter: grant is not one-hot");

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) (gnt_o & ~req_i) == '0)
  else $error("nj_rr_arbiter: grant without a request");

  a_grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    (req_i != '0) |-> (gnt_o != '0) && gnt_valid_o)
  else $error("nj_rr_arbiter: requests present but no grant");

  // Fairness: count taken grants that pass over a waiting requester.
  for (genvar i = 0; i < NumReq; i++) begin : gen_fair
    int unsigned passed_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin : proc_passed
      if (!rst_ni) begin
        passed_q <= 0;
      end else if (!req_i[i] || (gnt_o[i] && advance_i)) begin
        passed_q <= 0;
      end else if (advance_i && gnt_valid_o) begin
        passed_q <= passed_q + 1;
      end
    end
    a_fair :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) passed_q < NumReq)
    else $error("nj_rr_arbiter: requester %0d passed over %0d times", i, passed_q);
  end

endmodule
