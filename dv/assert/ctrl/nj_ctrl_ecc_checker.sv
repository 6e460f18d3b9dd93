// nj_ctrl_ecc_checker: concurrent assertions on the ECC log of the control block.
//
// Counts: without a clear they never decrease, a saturated count stays saturated, and a
// clear leaves at most the events of its own cycle. Log: multiple implies valid, the first
// entry does not change while the log stays valid, the last entry changes only with an
// uncorrectable event, and a clear without an event empties the log.
module nj_ctrl_ecc_checker (
    input logic clk_i,
    input logic rst_ni,

    input logic                     clear_counts_i,
    input logic                     clear_log_i,
    input nj_pkg::nj_tcdm_ecc_evt_t ecc_q,
    input logic              [31:0] corr_count_q,
    input logic              [31:0] uncorr_count_q,
    input logic                     log_valid_q,
    input logic                     log_multiple_q,
    input logic                     log_overflow_q,
    input logic              [31:0] first_q,
    input logic              [31:0] last_q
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
  else $error("nj_ctrl_ecc_checker: rst_ni high at two clock edges and never asserted");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !clear_counts_i |=> (corr_count_q >= $past(
      corr_count_q
  )) && (uncorr_count_q >= $past(
      uncorr_count_q
  )))
  else $error("ECC log: a count decreased without a clear");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !clear_counts_i && (corr_count_q == '1) |=> (corr_count_q == '1))
  else $error("ECC log: the corrected count left saturation");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      clear_counts_i |=> (corr_count_q == 32'($past(
      ecc_q.corr_count
  ))) && (uncorr_count_q == 32'($past(
      ecc_q.uncorr_count
  ))))
  else $error("ECC log: a count clear kept older events or lost the cycle's events");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      log_multiple_q |-> log_valid_q)
  else $error("ECC log: multiple without valid");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      log_valid_q && !clear_log_i |=> log_valid_q && $stable(
      first_q
  ))
  else $error("ECC log: the first entry changed while the log was valid");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !ecc_q.uncorr_valid && !clear_log_i |=> $stable(
      last_q
  ) && $stable(
      log_overflow_q
  ))
  else $error("ECC log: the last entry or overflow changed without an event");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      clear_log_i && !ecc_q.uncorr_valid |=> !log_valid_q && !log_multiple_q &&
      !log_overflow_q)
  else $error("ECC log: a log clear without an event left state");

endmodule
