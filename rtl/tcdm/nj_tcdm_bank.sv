// nj_tcdm_bank: one TCDM bank: 512 x 72 SRAM, SECDED, read-modify-write, AMO, LR/SC, scrub.
//
// Pipeline for a request accepted in cycle g (req_valid_i from the crossbar's grant):
//   g   s0  the bank input register loads the request (or, with no grant, scrub work)
//   g+1 s1  SRAM access (a full write encodes and writes, every other kind reads);
//           reservation check and update; busy_o if the request merges
//   g+2 s2  SRAM read data corrected to rsp_o (to the crossbar's response mux); a merging
//           request loads the corrected word into the merge register; busy_o if merging
//   g+3 s3  merging requests: merge or AMO result, encode and write (unless the read was
//           uncorrectable or the SC failed)
// Partial writes, SC, AMOs and scrub repairs merge; busy_o in g+1 and g+2 keeps the input
// register and the SRAM free for s3. A read that corrects and is not written back queues
// its row in nj_tcdm_bank_scrub; a repair rereads, corrects and writes the row as a merge
// with no byte enabled, so no master write can fall between its read and its write. Writes
// of masters XOR inj_mask_i into the code word while inj_en_i. Reservations: one per hart;
// an LR sets its hart's, res_clear_o broadcasts LR and SC harts, a master write clears the
// row's. init_i writes zero to init_row_i; mbist_en_i gives the SRAM to the MBIST inputs.
// ECC events (not of repairs) leave registers one cycle after s2; sweep_wrap_o (the last
// row's sweep read issued) one cycle after the issue.
module nj_tcdm_bank #(
    parameter int unsigned NumBanks = 32,
    parameter int unsigned Words = 512,
    parameter int unsigned NumHarts = 8,
    localparam int unsigned RowWidth = $clog2(Words)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Request from the crossbar (s0) and hold
    input  logic                               req_valid_i,
    input  nj_pkg::nj_tcdm_req_t               req_i,
    input  nj_pkg::nj_tcdm_src_e               req_src_i,    // master class of the request
    output logic                               busy_o,
    // Response in s2, to the crossbar's response mux
    output nj_pkg::nj_tcdm_rsp_t               rsp_o,
    // Reservation clear: harts with an LR or SC in s1 here; OR over all banks back in
    output logic                [NumHarts-1:0] res_clear_o,
    input  logic                [NumHarts-1:0] res_clear_i,
    // Memory initialization (all banks in step) and MBIST, from registers in nj_tcdm
    input  logic                               init_i,
    input  logic                [RowWidth-1:0] init_row_i,
    input  logic                               mbist_en_i,
    input  logic                               mbist_req_i,   // this bank, this cycle
    input  logic                               mbist_we_i,
    input  logic                [RowWidth-1:0] mbist_row_i,
    input  logic                [        71:0] mbist_wdata_i,
    output logic                [        71:0] mbist_rdata_o,  // raw SRAM output
    // Scrubber
    input  logic                               scrub_enable_i,
    input  logic                               scrub_step_i,
    input  logic                [        15:0] scrub_wait_i,
    output logic                               sweep_wrap_o,
    output logic                               repair_o,      // a repair wrote this cycle
    // Error injection into the next master write
    input  logic                               inj_en_i,
    input  logic                [        71:0] inj_mask_i,
    output logic                               inj_used_o,
    // ECC events, registered
    output logic                               ecc_corr_o,
    output logic                               ecc_uncorr_o,
    output logic                [RowWidth-1:0] ecc_addr_o,
    output logic                [         7:0] ecc_syndrome_o,
    output nj_pkg::nj_tcdm_src_e               ecc_src_o
);

  import nj_pkg::*;

  localparam int unsigned BankBits = $clog2(NumBanks);
  localparam int unsigned CodeBits = 72;
  localparam int unsigned DataBits = TcdmDataWidth;
  localparam logic [TcdmBeWidth-1:0] BeFull = '1;

  if ((NumBanks < 2) || ((NumBanks & (NumBanks - 1)) != 0)) begin : gen_banks_check
    $error("nj_tcdm_bank: NumBanks must be a power of two, at least 2");
  end
  if ((Words < 2) || ((Words & (Words - 1)) != 0) ||
      (BankBits + RowWidth > TcdmAddrWidth)) begin : gen_words_check
    $error("nj_tcdm_bank: Words must be a power of two that fits the word address");
  end
  if ((NumHarts < 1) || (NumHarts > (1 << HartIdxWidth))) begin : gen_harts_check
    $error("nj_tcdm_bank: NumHarts out of range");
  end

  // ---------------------------------------------------------------------------------------
  // s0: request kind, into the bank input register
  // ---------------------------------------------------------------------------------------
  logic req_is_plain;
  logic req_full_write;
  logic req_merge;

  assign req_is_plain = (req_i.amo == TcdmAmoNone);
  assign req_full_write = req_is_plain && req_i.we && (req_i.be == BeFull);
  // Partial write, SC and every AMO read, merge and write back.
  assign req_merge = (req_is_plain && req_i.we && (req_i.be != BeFull)) ||
      (!req_is_plain && (req_i.amo != TcdmAmoLr));

  logic                           valid_s1_q;
  logic                           full_write_s1_q;
  logic                           merge_s1_q;
  logic                           scrub_s1_q;
  logic [RowWidth-1:0]            row_s1_q;
  logic [TcdmBeWidth-1:0]         be_s1_q;
  logic [DataBits-1:0]            wdata_s1_q;
  nj_tcdm_amo_e                   amo_s1_q;
  logic [HartIdxWidth-1:0]        hart_s1_q;
  nj_tcdm_src_e                   src_s1_q;

  logic                           merge_busy;
  logic                           scrub_claim;
  logic                           scrub_issue;
  logic                           scrub_issue_repair;
  logic [RowWidth-1:0]            scrub_issue_row;
  logic                           repair_push;
  logic [RowWidth-1:0]            repair_push_row;
  logic                           scrub_sweep_wrap;
  logic                           sweep_wrap_q;

  nj_tcdm_bank_scrub #(
      .Words(Words)
  ) u_scrub (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (scrub_enable_i),
      .step_i        (scrub_step_i),
      .wait_i        (scrub_wait_i),
      .hold_i        (init_i || mbist_en_i),
      .repair_push_i (repair_push),
      .repair_row_i  (repair_push_row),
      .idle_i        (!req_valid_i && !merge_busy),
      .claim_o       (scrub_claim),
      .issue_o       (scrub_issue),
      .issue_repair_o(scrub_issue_repair),
      .issue_row_o   (scrub_issue_row),
      .sweep_wrap_o  (scrub_sweep_wrap)
  );

  // The wrap is known only late in the cycle (a sweep read issues when the crossbar grants
  // nothing): registered here so that nj_tcdm_ctrl's sweep tracking is not a path from the
  // crossbar's arbitration through the bank.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_sweep_wrap
    if (!rst_ni) begin
      sweep_wrap_q <= 1'b0;
    end else begin
      sweep_wrap_q <= scrub_sweep_wrap;
    end
  end

  assign sweep_wrap_o = sweep_wrap_q;

  // The input register holds from a grant to the next grant; during a merge the crossbar
  // grants nothing and the scrubber issues nothing for two cycles, so s3 reads the merging
  // request's fields here. Scrub work: a sweep read is a plain read, a repair a merge with
  // no byte enabled (the merge keeps the corrected old word).
  always_ff @(posedge clk_i) begin : proc_req_s1
    if (req_valid_i) begin
      full_write_s1_q <= req_full_write;
      merge_s1_q      <= req_merge;
      scrub_s1_q      <= 1'b0;
      row_s1_q        <= req_i.addr[BankBits+:RowWidth];
      be_s1_q         <= req_i.be;
      wdata_s1_q      <= req_i.wdata;
      amo_s1_q        <= req_i.amo;
      hart_s1_q       <= req_i.hart;
      src_s1_q        <= req_src_i;
    end else if (scrub_issue) begin
      full_write_s1_q <= 1'b0;
      merge_s1_q      <= scrub_issue_repair;
      scrub_s1_q      <= 1'b1;
      row_s1_q        <= scrub_issue_row;
      be_s1_q         <= '0;
      amo_s1_q        <= TcdmAmoNone;
      src_s1_q        <= TcdmSrcScrub;
    end
  end

  // ---------------------------------------------------------------------------------------
  // s1: SRAM access and reservations
  // ---------------------------------------------------------------------------------------
  logic                  write_s3_q;
  logic                  scrub_s3_q;
  logic [DataBits-1:0]   merged_s3;
  logic [DataBits-1:0]   encode_data;
  logic [CodeBits-1:0]   encode_code;
  logic [CodeBits-1:0]   write_code;
  logic [CodeBits-1:0]   sram_rdata;
  logic                  sram_req;
  logic                  sram_we;
  logic [RowWidth-1:0]   sram_addr;
  logic [CodeBits-1:0]   sram_wdata;
  logic                  pipe_req;
  logic                  pipe_we;
  logic                  master_write;

  // Only one of an s1 access and an s3 write is present in a cycle (bank hold).
  assign pipe_req = valid_s1_q || write_s3_q;
  assign pipe_we = (valid_s1_q && full_write_s1_q) || write_s3_q;
  assign encode_data = write_s3_q ? merged_s3 : wdata_s1_q;
  assign master_write = (valid_s1_q && full_write_s1_q) || (write_s3_q && !scrub_s3_q);
  assign inj_used_o = inj_en_i && master_write && !init_i && !mbist_en_i;
  assign write_code = encode_code ^ (inj_used_o ? inj_mask_i : '0);

  nj_ecc_secded_enc u_encode (
      .data_i(encode_data),
      .code_o(encode_code)
  );

  // MBIST owns the SRAM while enabled; initialization writes zero (a valid code word);
  // neither meets pipeline traffic, as the crossbar and the scrubber are held meanwhile.
  always_comb begin : proc_sram_mux
    if (mbist_en_i) begin
      sram_req   = mbist_req_i;
      sram_we    = mbist_we_i;
      sram_addr  = mbist_row_i;
      sram_wdata = mbist_wdata_i;
    end else if (init_i) begin
      sram_req   = 1'b1;
      sram_we    = 1'b1;
      sram_addr  = init_row_i;
      sram_wdata = '0;
    end else begin
      sram_req   = pipe_req;
      sram_we    = pipe_we;
      sram_addr  = row_s1_q;
      sram_wdata = write_code;
    end
  end

  nj_tech_sram_sp #(
      .Words(Words),
      .Width(CodeBits)
  ) u_sram (
      .clk_i  (clk_i),
      .req_i  (sram_req),
      .we_i   (sram_we),
      .addr_i (sram_addr),
      .wdata_i(sram_wdata),
      .rdata_o(sram_rdata)
  );

  assign mbist_rdata_o = sram_rdata;

  logic [NumHarts-1:0]               res_valid_q;
  logic [NumHarts-1:0]               res_valid_d;
  logic [NumHarts-1:0][RowWidth-1:0] res_row_q;
  logic [NumHarts-1:0]               res_hart_s1;
  logic [NumHarts-1:0]               res_row_hit_s1;
  logic                              lr_s1;
  logic                              sc_s1;
  logic                              sc_hit_s1;
  logic                              writes_word_s1;

  assign lr_s1 = valid_s1_q && (amo_s1_q == TcdmAmoLr);
  assign sc_s1 = valid_s1_q && (amo_s1_q == TcdmAmoSc);

  for (genvar h = 0; h < NumHarts; h++) begin : gen_res_match
    assign res_hart_s1[h] = (hart_s1_q == HartIdxWidth'(h));
    assign res_row_hit_s1[h] = res_valid_q[h] && (res_row_q[h] == row_s1_q);
  end

  assign sc_hit_s1 = |(res_hart_s1 & res_row_hit_s1);
  // An SC that fails writes nothing; every other master write kind may write the word. A
  // scrub repair rewrites the same value and keeps reservations.
  assign writes_word_s1 = valid_s1_q && !scrub_s1_q && (full_write_s1_q ||
      (merge_s1_q && !sc_s1) || (sc_s1 && sc_hit_s1));
  assign res_clear_o = (lr_s1 || sc_s1) ? res_hart_s1 : '0;

  // LR sets its hart's reservation here; the broadcast clear and writes to the row clear.
  always_comb begin : proc_res_valid_d
    for (int unsigned h = 0; h < NumHarts; h++) begin
      res_valid_d[h] = res_valid_q[h];
      if (lr_s1 && res_hart_s1[h]) begin
        res_valid_d[h] = 1'b1;
      end else if (res_clear_i[h] || (writes_word_s1 && res_row_hit_s1[h])) begin
        res_valid_d[h] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_res_valid_q
    if (!rst_ni) begin
      res_valid_q <= '0;
    end else begin
      res_valid_q <= res_valid_d;
    end
  end

  for (genvar h = 0; h < NumHarts; h++) begin : gen_res_row
    always_ff @(posedge clk_i) begin : proc_res_row_q
      if (lr_s1 && res_hart_s1[h]) begin
        res_row_q[h] <= row_s1_q;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // s1 to s2 registers
  // ---------------------------------------------------------------------------------------
  logic                valid_s2_q;
  logic                read_s2_q;
  logic                merge_s2_q;
  logic                scrub_s2_q;
  logic                sc_s2_q;
  logic                sc_hit_s2_q;
  logic [RowWidth-1:0] row_s2_q;
  nj_tcdm_src_e        src_s2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_valid_q
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
    end else begin
      valid_s1_q <= req_valid_i || scrub_issue;
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin : proc_req_s2
    if (valid_s1_q) begin
      read_s2_q   <= !full_write_s1_q;
      merge_s2_q  <= merge_s1_q;
      scrub_s2_q  <= scrub_s1_q;
      sc_s2_q     <= sc_s1;
      sc_hit_s2_q <= sc_hit_s1;
      row_s2_q    <= row_s1_q;
      src_s2_q    <= src_s1_q;
    end
  end

  assign merge_busy = (valid_s1_q && merge_s1_q) || (valid_s2_q && merge_s2_q);
  assign busy_o = merge_busy || scrub_claim;

  // ---------------------------------------------------------------------------------------
  // s2: correction and response
  // ---------------------------------------------------------------------------------------
  logic [DataBits-1:0] dec_data;
  logic [         7:0] dec_syndrome;
  logic                dec_single_err;
  logic                dec_double_err;
  logic                read_checked_s2;
  logic                uncorr_s2;

  nj_ecc_secded_dec u_decode (
      .code_i      (sram_rdata),
      .data_o      (dec_data),
      .syndrome_o  (dec_syndrome),
      .single_err_o(dec_single_err),
      .double_err_o(dec_double_err)
  );

  assign read_checked_s2 = valid_s2_q && read_s2_q;
  assign uncorr_s2 = read_checked_s2 && dec_double_err;

  // Scrub work has no response; the crossbar's own pipeline forms the valid of a port.
  assign rsp_o.valid = valid_s2_q && !scrub_s2_q;
  assign rsp_o.rdata = dec_data;
  assign rsp_o.err = uncorr_s2;
  assign rsp_o.sc_fail = sc_s2_q && (!sc_hit_s2_q || dec_double_err);

  // ---------------------------------------------------------------------------------------
  // s3: merge and write back
  // ---------------------------------------------------------------------------------------
  logic                merge_s2;
  logic                repair_s2;
  logic                write_s3_d;
  logic [DataBits-1:0] old_s3_q;

  // A repair writes only when the row still holds a correctable error: a master write
  // after the queuing read left nothing to repair.
  assign merge_s2 = valid_s2_q && merge_s2_q;
  assign repair_s2 = merge_s2 && scrub_s2_q;
  assign write_s3_d = merge_s2 && !dec_double_err && !(sc_s2_q && !sc_hit_s2_q) &&
      !(repair_s2 && !dec_single_err);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_write_s3_q
    if (!rst_ni) begin
      write_s3_q <= 1'b0;
      scrub_s3_q <= 1'b0;
    end else begin
      write_s3_q <= write_s3_d;
      scrub_s3_q <= repair_s2;
    end
  end

  // A corrected read whose word is not written back by the same access queues its row:
  // reads, LR, sweep reads and failed SCs (not the repair's own reread).
  assign repair_push = read_checked_s2 && dec_single_err && !write_s3_d && !repair_s2;
  assign repair_push_row = row_s2_q;
  assign repair_o = write_s3_q && scrub_s3_q;

  always_ff @(posedge clk_i) begin : proc_old_s3_q
    if (merge_s2) begin
      old_s3_q <= dec_data;
    end
  end

  nj_tcdm_amo_alu u_amo_alu (
      .old_i  (old_s3_q),
      .wdata_i(wdata_s1_q),
      .be_i   (be_s1_q),
      .amo_i  (amo_s1_q),
      .word_o (merged_s3)
  );

  // ---------------------------------------------------------------------------------------
  // ECC event registers
  // ---------------------------------------------------------------------------------------
  logic               ecc_corr_q;
  logic               ecc_uncorr_q;
  logic [RowWidth-1:0] ecc_addr_q;
  logic [        7:0] ecc_syndrome_q;
  nj_tcdm_src_e       ecc_src_q;
  logic               ecc_checked_s2;
  logic               ecc_event_s2;

  // A repair rereads a row whose error was already reported.
  assign ecc_checked_s2 = read_checked_s2 && !repair_s2;
  assign ecc_event_s2 = ecc_checked_s2 && (dec_single_err || dec_double_err);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ecc_pulse_q
    if (!rst_ni) begin
      ecc_corr_q   <= 1'b0;
      ecc_uncorr_q <= 1'b0;
    end else begin
      ecc_corr_q   <= ecc_checked_s2 && dec_single_err;
      ecc_uncorr_q <= ecc_checked_s2 && dec_double_err;
    end
  end

  always_ff @(posedge clk_i) begin : proc_ecc_log_q
    if (ecc_event_s2) begin
      ecc_addr_q     <= row_s2_q;
      ecc_syndrome_q <= dec_syndrome;
      ecc_src_q      <= src_s2_q;
    end
  end

  assign ecc_corr_o = ecc_corr_q;
  assign ecc_uncorr_o = ecc_uncorr_q;
  assign ecc_addr_o = ecc_addr_q;
  assign ecc_syndrome_o = ecc_syndrome_q;
  assign ecc_src_o = ecc_src_q;

  // Address bits that select the bank or lie above the bank's rows are the crossbar's.
  logic unused_addr_bits;
  if (BankBits + RowWidth < TcdmAddrWidth) begin : gen_unused_high
    assign unused_addr_bits = ^{req_i.addr[BankBits-1:0],
                                req_i.addr[TcdmAddrWidth-1:BankBits+RowWidth]};
  end else begin : gen_unused_low
    assign unused_addr_bits = ^req_i.addr[BankBits-1:0];
  end

endmodule
