// nj_tcdm_bank_formal: proof harness of the TCDM bank's control (nj_tcdm_bank).
//
// The bank is instantiated unchanged (NumBanks and NumHarts of sensor_node or edge_main,
// the chapter's 512 rows) on the formal SRAM model (dv/formal/models: the word of the row
// track_row_i, a free input held constant, is stored; every other row reads free data).
// Requests, source class, reservation broadcast and scrub controls are free; the crossbar's
// rules are assumptions of nj_tcdm_bank_formal_props (dv/assert/tcdm), which follows that
// row. The harness flips any single bit of the word in any cycle in which it holds no
// error; the word starts as a valid code word of an arbitrary value. Initialization, MBIST
// and error injection are held off; SCRUB_WAIT is constant. The SECDED contract proved by
// tcdm_bank_ecc is assumed on the decoder. Added properties: the word is always the valid
// code word of the reference's value plus the flipped bit; a repair writes it only while
// it holds an error; a corrected read that queues it has the error gone within
// max(SCRUB_WAIT, 1) + 7 cycles. Lemmas: reservations and scrub wait count against the
// reference. ProofGroup 1: control, 2: data (k-induction); reset in the first cycle and
// at any time.
module nj_tcdm_bank_formal #(
    parameter int unsigned ProofGroup = 0,
    parameter int unsigned NumBanks = 8,
    parameter int unsigned Words = 512,
    parameter int unsigned NumHarts = 2,
    localparam int unsigned RowWidth = $clog2(Words)
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                req_valid_i,
    input nj_pkg::nj_tcdm_req_t                req_i,
    input nj_pkg::nj_tcdm_src_e                req_src_i,
    input logic                 [NumHarts-1:0] res_clear_i,
    input logic                                scrub_enable_i,
    input logic                                scrub_step_i,
    input logic                 [        15:0] scrub_wait_i,
    // Followed row (held constant), for the properties and the formal SRAM model
    input logic                 [RowWidth-1:0] track_row_i,
    // Formal SRAM model: error pattern flipped into the followed word, other rows' data
    input logic                 [        71:0] sram_flip_i,
    input logic                 [        71:0] sram_other_rdata_i
);

  import nj_pkg::*;

  localparam int unsigned CodeBits = 72;

  logic                busy;
  nj_tcdm_rsp_t        rsp;
  logic [NumHarts-1:0] res_clear;

  nj_tcdm_bank #(
      .NumBanks(NumBanks),
      .Words   (Words),
      .NumHarts(NumHarts)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (req_valid_i),
      .req_i         (req_i),
      .req_src_i     (req_src_i),
      .busy_o        (busy),
      .rsp_o         (rsp),
      .res_clear_o   (res_clear),
      .res_clear_i   (res_clear_i),
      .init_i        (1'b0),
      .init_row_i    ('0),
      .mbist_en_i    (1'b0),
      .mbist_req_i   (1'b0),
      .mbist_we_i    (1'b0),
      .mbist_row_i   ('0),
      .mbist_wdata_i ('0),
      .mbist_rdata_o (),
      .scrub_enable_i(scrub_enable_i),
      .scrub_step_i  (scrub_step_i),
      .scrub_wait_i  (scrub_wait_i),
      .sweep_wrap_o  (),
      .repair_o      (),
      .inj_en_i      (1'b0),
      .inj_mask_i    ('0),
      .inj_used_o    (),
      .ecc_corr_o    (),
      .ecc_uncorr_o  (),
      .ecc_addr_o    (),
      .ecc_syndrome_o(),
      .ecc_src_o     ()
  );

  logic [RowWidth-1:0] track_row_q;
  logic                scrub_repair_hold;

  logic [15:0] scrub_wait_q;

  always_ff @(posedge clk_i) begin : proc_track
    track_row_q  <= track_row_i;
    scrub_wait_q <= scrub_wait_i;
  end

  assign scrub_repair_hold = (u_dut.valid_s1_q && u_dut.scrub_s1_q && u_dut.merge_s1_q) ||
      (u_dut.valid_s2_q && u_dut.scrub_s2_q && u_dut.merge_s2_q);

  nj_tcdm_bank_formal_props #(
      .NumBanks(NumBanks),
      .Words   (Words),
      .NumHarts(NumHarts),
      .TrackAll  (1'b0),
      .ProofGroup(ProofGroup)
  ) u_formal_props (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .req_valid_i        (req_valid_i),
      .req_i              (req_i),
      .busy_i             (busy),
      .rsp_i              (rsp),
      .bank_res_clear_i   (res_clear),
      .res_clear_i        (res_clear_i),
      .init_i             (1'b0),
      .init_row_i         ('0),
      .mbist_en_i         (1'b0),
      .mbist_req_i        (1'b0),
      .mbist_we_i         (1'b0),
      .mbist_row_i        ('0),
      .scrub_wait_i       (scrub_wait_i),
      .scrub_work_i       (u_dut.u_scrub.work),
      .scrub_issue_i      (u_dut.scrub_issue),
      .scrub_repair_hold_i(scrub_repair_hold),
      .track_row_i        (track_row_i),
      .track_clean_i      (1'b1)
  );

  // ---------------------------------------------------------------------------------------
  // The SRAM word of the followed row and the SECDED contract
  // ---------------------------------------------------------------------------------------
  localparam int unsigned DataBits = 64;

  logic [CodeBits-1:0] err_mask;
  logic [CodeBits-1:0] rd_err;
  logic                repair_track;

  assign err_mask = u_dut.u_sram.err_mask_q;
  assign rd_err = u_dut.u_sram.rd_err_q;
  assign repair_track = u_dut.repair_o && (u_dut.row_s1_q == track_row_i);

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) begin
      assume (!rst_ni);
      assume (u_formal_props.known_q[0]);
      assume (u_dut.u_sram.written_q[DataBits-1:0] == u_formal_props.shadow_q[0]);
      assume (u_dut.u_sram.written_valid_q);
      assume (err_mask == '0);
    end
    // The followed row is constant; SCRUB_WAIT, a control register, is too (the properties
    // restart their count when it changes).
    if (!init_q) begin
      assume (track_row_i == track_row_q);
      assume (scrub_wait_i == scrub_wait_q);
    end
    // Single-bit errors, one at a time.
    assume ((sram_flip_i & (sram_flip_i - CodeBits'(1))) == '0);
    if (err_mask != '0) begin
      assume (sram_flip_i == '0);
    end
    // The SECDED contract that tcdm_bank_ecc proves of nj_ecc_secded_enc and
    // nj_ecc_secded_dec: a valid code word with at most one flipped bit decodes to its data,
    // flagged correctable exactly when a bit is flipped, never uncorrectable.
    if (u_dut.u_sram.rd_track_q && u_dut.u_sram.rd_valid_q &&
        ((rd_err & (rd_err - CodeBits'(1))) == '0)) begin
      assume (u_dut.dec_data == u_dut.u_sram.rd_written_q[DataBits-1:0]);
      assume (u_dut.dec_single_err == (rd_err != '0));
      assume (!u_dut.dec_double_err);
    end
  end

  // The followed word always holds a valid code word of the reference's value (no write
  // but the reference's changes it; a repair rewrites the same value), with at most one
  // injected error, and a repair writes it only while it holds one.
  always_comb begin : proc_assert
    if (!init_q && (ProofGroup != 1)) begin
      assert (u_formal_props.known_q[0]);
      assert (u_dut.u_sram.written_q[DataBits-1:0] == u_formal_props.shadow_q[0]);
      assert (u_dut.u_sram.written_valid_q);
      assert ((err_mask & (err_mask - CodeBits'(1))) == '0);
      if (repair_track) begin
        assert (err_mask != '0);
      end
    end
  end

  // Lemmas (make the properties k-inductive): the bank's reservations are the reference's,
  // and the scrub sequencer's wait count is the properties' count until the claim.
  logic [15:0] scrub_wait_min;
  logic [17:0] scrub_wait_cnt;

  assign scrub_wait_min = (scrub_wait_i == '0) ? 16'd1 : scrub_wait_i;
  assign scrub_wait_cnt = u_formal_props.scrub_wait_cnt_q;

  always_comb begin : proc_lemma
    if (!init_q && rst_ni) begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        assert (u_dut.res_valid_q[h] == u_formal_props.res_valid_q[h]);
        if (u_dut.res_valid_q[h]) begin
          assert (u_dut.res_row_q[h] == u_formal_props.res_row_q[h]);
        end
      end
      assert (u_dut.u_scrub.wait_q < scrub_wait_min);
      if (!u_dut.u_scrub.claim_q) begin
        assert (scrub_wait_cnt == 18'(u_dut.u_scrub.wait_q));
      end else begin
        assert (u_dut.u_scrub.wait_q == scrub_wait_min - 16'd1);
        assert (scrub_wait_cnt >= 18'(scrub_wait_min));
        assert (scrub_wait_cnt <= 18'(scrub_wait_min) + 18'd2);
      end
    end
  end

  // Repair progress: a master read of the followed row that corrects its error and does
  // not write it back (a read, an LR, a failed SC) queues the row when the repair entry is
  // free; the error is then gone (repaired, or overwritten by a write) within
  // max(SCRUB_WAIT, 1) + 2 cycles to the issue and 5 more to the repair write.
  logic        repair_due;
  logic        repair_due_q;
  logic [17:0] repair_wait_q;
  logic        entry_free;

  assign entry_free = !u_dut.u_scrub.repair_valid_q || u_dut.scrub_issue;
  assign repair_due = u_formal_props.valid_s2_q && !u_formal_props.req_s2_q.full_write &&
      (u_formal_props.req_s2_q.row == track_row_i) && u_dut.u_sram.rd_track_q &&
      (rd_err != '0) && !u_formal_props.write_s3_d && entry_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_repair_wait
    if (!rst_ni) begin
      repair_due_q  <= 1'b0;
      repair_wait_q <= '0;
    end else if (repair_due) begin
      repair_due_q  <= 1'b1;
      repair_wait_q <= '0;
    end else if (err_mask == '0) begin
      repair_due_q <= 1'b0;
    end else if (repair_due_q && (repair_wait_q != '1)) begin
      repair_wait_q <= repair_wait_q + 18'd1;
    end
  end

  // Lemmas: the due repair waits in the entry (no longer than the scrub's own count) or is
  // in the bank's s1, s2 or s3 stage.
  logic        repair_queued;
  logic        repair_in_s1;
  logic        repair_in_s2;
  logic        repair_in_s3;
  logic [17:0] wait_min_wide;

  assign wait_min_wide = 18'(scrub_wait_min);
  assign repair_queued = u_dut.u_scrub.repair_valid_q &&
      (u_dut.u_scrub.repair_row_q == track_row_i) && (repair_wait_q <= scrub_wait_cnt) &&
      (scrub_wait_cnt <= wait_min_wide + 18'd2);
  assign repair_in_s1 = u_dut.valid_s1_q && u_dut.scrub_s1_q && u_dut.merge_s1_q &&
      (u_dut.row_s1_q == track_row_i) && (repair_wait_q <= wait_min_wide + 18'd3);
  assign repair_in_s2 = u_dut.valid_s2_q && u_dut.scrub_s2_q && u_dut.merge_s2_q &&
      (u_dut.row_s2_q == track_row_i) && (repair_wait_q <= wait_min_wide + 18'd4);
  assign repair_in_s3 = u_dut.write_s3_q && u_dut.scrub_s3_q &&
      (u_dut.row_s1_q == track_row_i) && (repair_wait_q <= wait_min_wide + 18'd5);

  always_comb begin : proc_assert_repair
    if (!init_q && rst_ni && (ProofGroup != 1) && repair_due_q && (err_mask != '0)) begin
      assert (repair_wait_q < wait_min_wide + 18'd7);
      assert (repair_queued || repair_in_s1 || repair_in_s2 || repair_in_s3);
    end
  end

  // Covers: reads of the followed row checked after a repair, a partial-write merge and an
  // AMO of it.
  logic repaired_q;
  logic merged_q;
  logic amo_done_q;
  logic track_merge_s3;

  assign track_merge_s3 = u_formal_props.write_s3_q && (u_formal_props.req_s3_q.row == track_row_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_cover_flags
    if (!rst_ni) begin
      repaired_q <= 1'b0;
      merged_q   <= 1'b0;
      amo_done_q <= 1'b0;
    end else begin
      repaired_q <= repaired_q || repair_track;
      merged_q   <= merged_q || (track_merge_s3 && (u_formal_props.req_s3_q.amo == TcdmAmoNone));
      amo_done_q <= amo_done_q || (track_merge_s3 && (u_formal_props.req_s3_q.amo == TcdmAmoAdd));
    end
  end

  always_comb begin : proc_cover
    if (!init_q) begin
      cover (repair_track);
      cover (repaired_q && u_formal_props.rsp_data_check);
      cover (merged_q && u_formal_props.rsp_data_check);
      cover (amo_done_q && u_formal_props.rsp_data_check);
    end
  end

endmodule
