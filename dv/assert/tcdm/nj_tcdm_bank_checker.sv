// nj_tcdm_bank_checker: concurrent assertions on nj_tcdm_bank (bound from nj_tcdm_bind).
//
// The crossbar gives no request while the bank is held; a merging request holds the bank
// for the two cycles after its s1 cycle, so its input register is untouched until its s3
// write; the s3 write never meets an s1 access; the response comes exactly two cycles
// after the request; the per-hart selects of the reservation table are one-hot. Scrub work
// issues only in a cycle without grant and merge hold, never during initialization or
// MBIST, and within two cycles of its claim; a repair write is an s3 write; an injection
// is taken only while enabled and by a master write. The SECDED properties of
// nj_tcdm_bank_ecc_formal_props hold on every pipeline write (the encoder's code word is
// the TCDM chapter's) and on every decoded read of a row whose written data word is known:
// a shadow of the bank records the data word of every SRAM write (zero for
// initialization), and an MBIST write makes its row unknown. The error pattern is what the
// SRAM returns XOR the code word of that data word, so injected errors (inj_mask_i) and
// flips of the SRAM model (inject_flip) are both covered. The control properties of
// nj_tcdm_bank_formal_props (responses, LR/SC, holds, scrub bounds, data) follow every row.
module nj_tcdm_bank_checker #(
    parameter int unsigned NumBanks = 32,
    parameter int unsigned NumHarts = 8,
    parameter int unsigned Words = 512,
    localparam int unsigned RowWidth = $clog2(Words)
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
    input logic                      ecc_uncorr_o,
    input logic                      merge_busy,
    input logic                      scrub_issue,
    input logic                      scrub_claim,
    input logic                      init_i,
    input logic                      mbist_en_i,
    input logic                      repair_o,
    input logic                      inj_en_i,
    input logic                      inj_used_o,
    input logic                      master_write,
    // SRAM port and decoder, for the SECDED properties
    input logic                      sram_req,
    input logic                      sram_we,
    input logic [RowWidth-1:0]       sram_addr,
    input logic [63:0]               encode_data,
    input logic [71:0]               encode_code,
    input logic [71:0]               sram_rdata,
    input logic                      read_checked_s2,
    input logic [RowWidth-1:0]       row_s2_q,
    input logic [63:0]               dec_data,
    input logic                      dec_single_err,
    input logic                      dec_double_err,
    // Crossbar side, reservations, initialization, MBIST and scrub, for the control
    // properties (nj_tcdm_bank_formal_props)
    input nj_pkg::nj_tcdm_req_t      req_i,
    input nj_pkg::nj_tcdm_rsp_t      rsp_o,
    input logic [NumHarts-1:0]       res_clear_o,
    input logic [NumHarts-1:0]       res_clear_i,
    input logic [RowWidth-1:0]       init_row_i,
    input logic                      mbist_req_i,
    input logic                      mbist_we_i,
    input logic [RowWidth-1:0]       mbist_row_i,
    input logic [15:0]               scrub_wait_i,
    input logic                      scrub_work,
    input logic                      scrub_repair_hold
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
  else $error("nj_tcdm_bank_checker: rst_ni high at two clock edges and never asserted");

  logic [1:0] claim_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_claim_wait
    if (!rst_ni) begin
      claim_wait_q <= '0;
    end else if (!scrub_claim || scrub_issue) begin
      claim_wait_q <= '0;
    end else if (claim_wait_q != 2'd3) begin
      claim_wait_q <= claim_wait_q + 2'd1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      scrub_issue |-> !req_valid_i && !merge_busy && !init_i && !mbist_en_i)
  else $error("TCDM bank: scrub work issued into a granted, held or initializing bank");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (init_i || mbist_en_i) |-> !req_valid_i)
  else $error("TCDM bank: request during initialization or MBIST");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) claim_wait_q <= 2'd2)
  else $error("TCDM bank: claimed scrub work did not issue within two cycles");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) repair_o |-> write_s3_q)
  else $error("TCDM bank: repair without an s3 write");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      inj_used_o |-> inj_en_i && master_write)
  else $error("TCDM bank: injection taken without enable or master write");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) req_valid_i |-> !busy_o)
  else $error("TCDM bank: request accepted while held");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      valid_s1_q && merge_s1_q |-> busy_o && !req_valid_i ##1 busy_o && !req_valid_i)
  else $error("TCDM bank: merge not held for two cycles");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !(valid_s1_q && write_s3_q))
  else $error("TCDM bank: s3 write collides with an s1 access");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      req_valid_i |-> ##2 rsp_valid_i)
  else $error("TCDM bank: no response two cycles after the request");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) rsp_valid_i |-> $past(
      req_valid_i, 2
  ))
  else $error("TCDM bank: response without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(res_hart_s1))
  else $error("TCDM bank: reservation hart select not one-hot");

  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !(ecc_corr_o && ecc_uncorr_o))
  else $error("TCDM bank: corrected and uncorrectable events together");

  // Shadow of the data word written to each row. The SRAM keeps its contents through a
  // reset, so the shadow is not reset either; rows not written since time zero are unknown.
  logic [63:0] written_q[Words];
  logic        known_q  [Words];

  initial begin
    for (int unsigned r = 0; r < Words; r++) known_q[r] = 1'b0;
  end

  always_ff @(posedge clk_i) begin : proc_shadow
    if (sram_req && sram_we) begin
      known_q[sram_addr]   <= !mbist_en_i;
      written_q[sram_addr] <= init_i ? '0 : encode_data;
    end
  end

  nj_tcdm_bank_ecc_formal_props u_ecc_formal_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .check_i     (read_checked_s2 && known_q[row_s2_q]),
      .written_i   (written_q[row_s2_q]),
      .code_i      (sram_rdata),
      .data_i      (dec_data),
      .single_err_i(dec_single_err),
      .double_err_i(dec_double_err),
      .enc_check_i (sram_req && sram_we && !mbist_en_i && !init_i),
      .enc_data_i  (encode_data),
      .enc_code_i  (encode_code)
  );

  // The bank's control against the TCDM chapter's pipeline, every row followed.
  nj_tcdm_bank_formal_props #(
      .NumBanks(NumBanks),
      .Words   (Words),
      .NumHarts(NumHarts),
      .TrackAll(1'b1)
  ) u_ctrl_formal_props (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .req_valid_i        (req_valid_i),
      .req_i              (req_i),
      .busy_i             (busy_o),
      .rsp_i              (rsp_o),
      .bank_res_clear_i   (res_clear_o),
      .res_clear_i        (res_clear_i),
      .init_i             (init_i),
      .init_row_i         (init_row_i),
      .mbist_en_i         (mbist_en_i),
      .mbist_req_i        (mbist_req_i),
      .mbist_we_i         (mbist_we_i),
      .mbist_row_i        (mbist_row_i),
      .scrub_wait_i       (scrub_wait_i),
      .scrub_work_i       (scrub_work),
      .scrub_issue_i      (scrub_issue),
      .scrub_repair_hold_i(scrub_repair_hold),
      .track_row_i        ('0),
      .track_clean_i      (1'b0)
  );

endmodule
