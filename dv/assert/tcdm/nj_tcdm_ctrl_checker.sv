// nj_tcdm_ctrl_checker: concurrent assertions on nj_tcdm_ctrl (bound from nj_tcdm_bind).
//
// The crossbar is held while the initialization runs or MBIST is enabled, initialization
// writes only while held and not under MBIST; at most one bank takes an injection per
// cycle and only while armed; the MBIST bank selects are one-hot; every MBIST read answers
// exactly two cycles after its SRAM access.
module nj_tcdm_ctrl_checker #(
    parameter int unsigned NumBanks = 32
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                hold_o,
    input logic                init_o,
    input logic                init_q,
    input logic                mbist_en_q,
    input logic                inj_armed_q,
    input logic [NumBanks-1:0] inj_used_i,
    input logic [NumBanks-1:0] bank_mbist_req_o,
    input logic                mbist_rd,
    input logic                mbist_rvalid_o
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
  else $error("nj_tcdm_ctrl_checker: rst_ni high at two clock edges and never asserted");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (init_q || mbist_en_q) |-> hold_o)
  else $error("TCDM control: crossbar not held during initialization or MBIST");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      init_o |-> hold_o && !mbist_en_q)
  else $error("TCDM control: initialization write outside its window");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(inj_used_i))
  else $error("TCDM control: two banks took the injection");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (inj_used_i != '0) |-> inj_armed_q)
  else $error("TCDM control: injection taken while not armed");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(bank_mbist_req_o))
  else $error("TCDM control: MBIST selects more than one bank");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      mbist_rd |-> ##2 mbist_rvalid_o)
  else $error("TCDM control: MBIST read not answered two cycles after its access");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) mbist_rvalid_o |-> $past(
      mbist_rd, 2
  ))
  else $error("TCDM control: MBIST read data without a read");

endmodule
