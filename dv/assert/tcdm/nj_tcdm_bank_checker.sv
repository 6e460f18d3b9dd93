// nj_tcdm_bank_checker: concurrent assertions on nj_tcdm_bank (bound from nj_tcdm_bind).
//
// The crossbar gives no request while the bank is held; a merging request holds the bank
// for the two cycles after its s1 cycle, so its input register is untouched until its s3
// write; the s3 write never meets an s1 access; the response comes exactly two cycles
// after the request; the per-hart selects of the reservation table are one-hot.
module nj_tcdm_bank_checker #(
    parameter int unsigned NumHarts = 8
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      req_valid_i,
    input logic                      busy_o,
    input logic                      rsp_valid_i,
    input logic                      valid_s1_q,
    input logic                      merge_s1_q,
    input logic                      write_s3_q,
    input logic [NumHarts-1:0]       res_hart_s1,
    input logic                      ecc_corr_o,
    input logic                      ecc_uncorr_o
);

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> !busy_o)
  else $error("TCDM bank: request accepted while held");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_s1_q && merge_s1_q |-> busy_o && !req_valid_i ##1 busy_o && !req_valid_i)
  else $error("TCDM bank: merge not held for two cycles");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(valid_s1_q && write_s3_q))
  else $error("TCDM bank: s3 write collides with an s1 access");

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> ##2 rsp_valid_i)
  else $error("TCDM bank: no response two cycles after the request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> $past(req_valid_i, 2))
  else $error("TCDM bank: response without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(res_hart_s1))
  else $error("TCDM bank: reservation hart select not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ecc_corr_o && ecc_uncorr_o))
  else $error("TCDM bank: corrected and uncorrectable events together");

endmodule
