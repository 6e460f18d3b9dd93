// nj_tcdm_bank_formal_props: proved properties of nj_tcdm_bank's control (instantiated by
// nj_tcdm_bank_checker in simulation and by the proof harness in dv/formal).
//
// A reference of the TCDM chapter's bank pipeline, built from the crossbar side only (the
// accepted requests and the reservation-clear broadcast), gives for each accepted request
// its s1, s2 and s3 stages, the expected old word of the rows it follows (TrackAll: every
// row; otherwise the row track_row_i), the chapter's merge result and its reservations.
// Properties: one response exactly two cycles after each accepted request and none
// otherwise; its rdata is the followed row's last written value (full writes at s1, merges
// at s3, initialization zero) for reads, LR, SC and AMOs; its sc_fail is the chapter's
// (no reservation, or uncorrectable); res_clear_o names the hart of an LR or SC in s1; a
// merge holds the bank in s1 and s2; every other busy cycle is a scrub access's issue or a
// scrub repair's hold; pending scrub work issues within max(SCRUB_WAIT, 1) + 2 cycles while
// SCRUB_WAIT is unchanged. With track_clean_i the followed row never reads uncorrectable.
// A row becomes unknown on an MBIST write or an uncorrectable read (no data check until a
// full write or the initialization). Under FORMAL immediate assertions (the crossbar's
// rules assumed); otherwise concurrent assertions.
module nj_tcdm_bank_formal_props #(
    parameter int unsigned NumBanks = 32,
    parameter int unsigned Words = 512,
    parameter int unsigned NumHarts = 8,
    parameter bit TrackAll = 1'b1,
    parameter int unsigned ProofGroup = 0,
    localparam int unsigned RowWidth = $clog2(Words)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    // Crossbar side of the bank
    input logic                               req_valid_i,
    input nj_pkg::nj_tcdm_req_t               req_i,
    input logic                               busy_i,
    input nj_pkg::nj_tcdm_rsp_t               rsp_i,
    // Reservation clear: the bank's output and the OR of all banks
    input logic                [NumHarts-1:0] bank_res_clear_i,
    input logic                [NumHarts-1:0] res_clear_i,
    // Initialization and MBIST inputs of the bank
    input logic                               init_i,
    input logic                [RowWidth-1:0] init_row_i,
    input logic                               mbist_en_i,
    input logic                               mbist_req_i,
    input logic                               mbist_we_i,
    input logic                [RowWidth-1:0] mbist_row_i,
    // Scrub sequencer: SCRUB_WAIT, work pending and not held, issue, a repair in s1 or s2
    input logic                [        15:0] scrub_wait_i,
    input logic                               scrub_work_i,
    input logic                               scrub_issue_i,
    input logic                               scrub_repair_hold_i,
    // Followed row (TrackAll = 0) and whether it is kept free of uncorrectable words
    input logic                [RowWidth-1:0] track_row_i,
    input logic                               track_clean_i
);

  import nj_pkg::*;

  localparam int unsigned BankBits = $clog2(NumBanks);
  localparam int unsigned DataBits = TcdmDataWidth;
  localparam int unsigned HalfBits = DataBits / 2;
  localparam int unsigned NumTracked = TrackAll ? Words : 1;
  localparam int unsigned TrackIdxWidth = TrackAll ? RowWidth : 1;
  localparam int unsigned WaitCntWidth = 18;
  localparam logic [TcdmBeWidth-1:0] BeFull = '1;
  localparam logic [TcdmBeWidth-1:0] BeLowHalf = 8'h0f;
  localparam logic [TcdmBeWidth-1:0] BeHighHalf = 8'hf0;

  // Reset seen: the properties hold once the checker has seen its reset asserted. A reset
  // net that starts low has no falling edge, so the flops it resets (and this checker's
  // own state) keep random initial values up to the first clock edge, where a reset net
  // driven by a synchronizer flop may still show its random initial high value. A reset
  // never seen asserted while its clock runs fails the rst_seen assertion (never disabled).
`ifdef FORMAL
  logic rst_seen_q;
  assign rst_seen_q = 1'b1;
`else
  logic rst_seen_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  a_rst_seen :
  assert property (@(posedge clk_i) disable iff (1'b0)
      rst_ni && !rst_seen_q |=> !rst_ni || rst_seen_q)
  else $error("nj_tcdm_bank_formal_props: rst_ni high at two clock edges and never asserted");
`endif

  // ---------------------------------------------------------------------------------------
  // Request kinds of the chapter's bank pipeline
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [RowWidth-1:0]     row;
    logic                    full_write;    // writes in s1
    logic                    merge;         // partial write, SC, AMO: writes in s3
    logic                    lr;
    logic                    sc;
    logic                    old_data;      // read, LR, SC, AMO: rdata is the old word
    logic                    may_write;     // full or partial write, AMO (SC: if reserved)
    logic [HartIdxWidth-1:0] hart;
    nj_tcdm_be_t             be;
    nj_tcdm_data_t           wdata;
    nj_tcdm_amo_e            amo;
  } ref_req_t;

  ref_req_t req_s0;
  logic     plain_s0;

  assign plain_s0 = (req_i.amo == TcdmAmoNone);

  always_comb begin : proc_req_s0
    req_s0.row        = req_i.addr[BankBits+:RowWidth];
    req_s0.full_write = plain_s0 && req_i.we && (req_i.be == BeFull);
    req_s0.merge      = (plain_s0 && req_i.we && (req_i.be != BeFull)) ||
                        (!plain_s0 && (req_i.amo != TcdmAmoLr));
    req_s0.lr         = (req_i.amo == TcdmAmoLr);
    req_s0.sc         = (req_i.amo == TcdmAmoSc);
    req_s0.old_data   = !(plain_s0 && req_i.we);
    req_s0.may_write  = (plain_s0 && req_i.we) ||
                        (!plain_s0 && (req_i.amo != TcdmAmoLr) && (req_i.amo != TcdmAmoSc));
    req_s0.hart       = req_i.hart;
    req_s0.be         = req_i.be;
    req_s0.wdata      = req_i.wdata;
    req_s0.amo        = req_i.amo;
  end

  function automatic logic row_followed(logic [RowWidth-1:0] row, logic [RowWidth-1:0] track);
    return TrackAll || (row == track);
  endfunction

  function automatic logic [TrackIdxWidth-1:0] row_idx(logic [RowWidth-1:0] row);
    return TrackAll ? TrackIdxWidth'(row) : '0;
  endfunction

  // New word of a merging request (TCDM chapter, "Merge in s3"): a partial write takes the
  // enabled bytes of wdata; SC and the AMOs act on the half selected by be[4].
  function automatic nj_tcdm_data_t merge_word(nj_tcdm_data_t old, ref_req_t r);
    nj_tcdm_data_t       word;
    logic [HalfBits-1:0] x;
    logic [HalfBits-1:0] y;
    logic [HalfBits-1:0] z;
    logic                high;
    high = r.be[4];
    x    = high ? old[DataBits-1:HalfBits] : old[HalfBits-1:0];
    y    = high ? r.wdata[DataBits-1:HalfBits] : r.wdata[HalfBits-1:0];
    case (r.amo)
      TcdmAmoAdd:  z = x + y;
      TcdmAmoXor:  z = x ^ y;
      TcdmAmoAnd:  z = x & y;
      TcdmAmoOr:   z = x | y;
      TcdmAmoMin:  z = ($signed(x) <= $signed(y)) ? x : y;
      TcdmAmoMax:  z = ($signed(x) >= $signed(y)) ? x : y;
      TcdmAmoMinu: z = (x <= y) ? x : y;
      TcdmAmoMaxu: z = (x >= y) ? x : y;
      default:     z = y;  // SC and Swap store the operand
    endcase
    if (r.amo == TcdmAmoNone) begin
      for (int unsigned k = 0; k < TcdmBeWidth; k++) begin
        word[8*k+:8] = r.be[k] ? r.wdata[8*k+:8] : old[8*k+:8];
      end
    end else if (high) begin
      word = {z, old[HalfBits-1:0]};
    end else begin
      word = {old[DataBits-1:HalfBits], z};
    end
    return word;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Reference pipeline: s1, s2 and s3 of the accepted requests
  // ---------------------------------------------------------------------------------------
  logic                  valid_s1_q;
  logic                  valid_s2_q;
  logic                  write_s3_q;
  ref_req_t              req_s1_q;
  ref_req_t              req_s2_q;
  ref_req_t              req_s3_q;
  logic                  hit_s1;
  logic                  hit_s2_q;
  nj_tcdm_data_t         old_s1;
  logic                  known_s1;
  nj_tcdm_data_t         old_s2_q;
  logic                  known_s2_q;
  nj_tcdm_data_t         old_s3_q;
  logic                  uncorr_s2;
  logic                  write_s3_d;

  // Shadow of the followed rows (not reset: the SRAM keeps its contents through a reset).
  nj_tcdm_data_t         shadow_q[NumTracked];
  logic                  known_q [NumTracked];

`ifndef FORMAL
  initial begin
    for (int unsigned t = 0; t < NumTracked; t++) known_q[t] = 1'b0;
  end
`endif

  // Reservations of the chapter: one per hart, a valid bit and a row.
  logic [NumHarts-1:0]               res_valid_q;
  logic [NumHarts-1:0][RowWidth-1:0] res_row_q;

  always_comb begin : proc_hit_s1
    hit_s1 = 1'b0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if ((req_s1_q.hart == HartIdxWidth'(h)) && res_valid_q[h] &&
          (res_row_q[h] == req_s1_q.row)) begin
        hit_s1 = 1'b1;
      end
    end
  end

  assign old_s1 = shadow_q[row_idx(req_s1_q.row)];
  assign known_s1 = row_followed(req_s1_q.row, track_row_i) && known_q[row_idx(req_s1_q.row)];

  // The read of s1 is uncorrectable: a followed row kept clean never is; otherwise the
  // response tells (its err is checked against the SECDED code by the bank checker).
  assign uncorr_s2 = !(track_clean_i && row_followed(req_s2_q.row, track_row_i)) && rsp_i.err;
  assign write_s3_d = valid_s2_q && req_s2_q.merge && !uncorr_s2 && !(req_s2_q.sc && !hit_s2_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ref_valid
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      write_s3_q <= 1'b0;
    end else begin
      valid_s1_q <= req_valid_i;
      valid_s2_q <= valid_s1_q;
      write_s3_q <= write_s3_d;
    end
  end

  always_ff @(posedge clk_i) begin : proc_ref_s1
    if (req_valid_i) begin
      req_s1_q <= req_s0;
    end
  end

  always_ff @(posedge clk_i) begin : proc_ref_s2
    if (valid_s1_q) begin
      req_s2_q   <= req_s1_q;
      hit_s2_q   <= hit_s1;
      old_s2_q   <= old_s1;
      known_s2_q <= known_s1;
    end
  end

  always_ff @(posedge clk_i) begin : proc_ref_s3
    if (write_s3_d) begin
      req_s3_q <= req_s2_q;
      old_s3_q <= old_s2_q;
    end
  end

  // Followed rows: initialization writes zero, a full write its data at s1, a merge its
  // result at s3; an MBIST write or an uncorrectable read makes the row unknown. One
  // indexed update per source (not one block per row), so that following every row in
  // simulation costs no more logic than following one.
  logic full_write_s1;
  logic merge_s3;
  logic lost_s2;

  assign full_write_s1 = valid_s1_q && req_s1_q.full_write &&
                         row_followed(req_s1_q.row, track_row_i);
  assign merge_s3      = write_s3_q && row_followed(req_s3_q.row, track_row_i) &&
                         !(full_write_s1 && (req_s1_q.row == req_s3_q.row));
  assign lost_s2       = valid_s2_q && req_s2_q.old_data && uncorr_s2 &&
                         row_followed(req_s2_q.row, track_row_i);

  always_ff @(posedge clk_i) begin : proc_shadow
    if (init_i) begin
      if (row_followed(init_row_i, track_row_i)) begin
        shadow_q[row_idx(init_row_i)] <= '0;
        known_q[row_idx(init_row_i)]  <= 1'b1;
      end
    end else if (mbist_en_i) begin
      if (mbist_req_i && mbist_we_i && row_followed(mbist_row_i, track_row_i)) begin
        known_q[row_idx(mbist_row_i)] <= 1'b0;
      end
    end else begin
      if (lost_s2) begin
        known_q[row_idx(req_s2_q.row)] <= 1'b0;
      end
      if (full_write_s1) begin
        shadow_q[row_idx(req_s1_q.row)] <= req_s1_q.wdata;
        known_q[row_idx(req_s1_q.row)]  <= 1'b1;
      end
      if (merge_s3) begin
        shadow_q[row_idx(req_s3_q.row)] <= merge_word(old_s3_q, req_s3_q);
      end
    end
  end

  // Reservation updates at the end of s1: an LR sets its hart's; the broadcast clears the
  // harts of every LR and SC; a request that may write the word clears the row's.
  logic may_write_s1;

  assign may_write_s1 = valid_s1_q && (req_s1_q.may_write || (req_s1_q.sc && hit_s1));

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_res_valid
    if (!rst_ni) begin
      res_valid_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        if (valid_s1_q && req_s1_q.lr && (req_s1_q.hart == HartIdxWidth'(h))) begin
          res_valid_q[h] <= 1'b1;
        end else if (res_clear_i[h] || (may_write_s1 && (res_row_q[h] == req_s1_q.row))) begin
          res_valid_q[h] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_res_row
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (valid_s1_q && req_s1_q.lr && (req_s1_q.hart == HartIdxWidth'(h))) begin
        res_row_q[h] <= req_s1_q.row;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Expected outputs
  // ---------------------------------------------------------------------------------------
  logic [NumHarts-1:0] res_clear_exp;
  logic                sc_fail_exp;
  logic                merge_hold;
  logic                rsp_data_check;
  logic                rsp_clean_check;

  always_comb begin : proc_res_clear_exp
    res_clear_exp = '0;
    if (valid_s1_q && (req_s1_q.lr || req_s1_q.sc)) begin
      for (int unsigned h = 0; h < NumHarts; h++) begin
        res_clear_exp[h] = (req_s1_q.hart == HartIdxWidth'(h));
      end
    end
  end

  assign sc_fail_exp = req_s2_q.sc && (!hit_s2_q || rsp_i.err);
  assign merge_hold = (valid_s1_q && req_s1_q.merge) || (valid_s2_q && req_s2_q.merge);
  assign rsp_data_check = valid_s2_q && req_s2_q.old_data && known_s2_q && !rsp_i.err;
  assign rsp_clean_check = valid_s2_q && !req_s2_q.full_write && track_clean_i &&
      row_followed(req_s2_q.row, track_row_i);

  // Cycles that pending scrub work has waited for its issue, at one SCRUB_WAIT.
  logic [WaitCntWidth-1:0] scrub_wait_cnt_q;
  logic [            15:0] scrub_wait_q;
  logic [WaitCntWidth-1:0] scrub_wait_bound;

  assign scrub_wait_bound = WaitCntWidth'((scrub_wait_i == '0) ? 16'd1 : scrub_wait_i) +
      WaitCntWidth'(2);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_scrub_wait_cnt
    if (!rst_ni) begin
      scrub_wait_cnt_q <= '0;
    end else if (!scrub_work_i || scrub_issue_i || (scrub_wait_i != scrub_wait_q)) begin
      scrub_wait_cnt_q <= '0;
    end else if (scrub_wait_cnt_q != '1) begin
      scrub_wait_cnt_q <= scrub_wait_cnt_q + WaitCntWidth'(1);
    end
  end

  always_ff @(posedge clk_i) begin : proc_scrub_wait_q
    scrub_wait_q <= scrub_wait_i;
  end

  logic scrub_wait_same;
  assign scrub_wait_same = (scrub_wait_i == scrub_wait_q);

  // A cycle held neither by a merge nor by a scrub access: the claim of work that was just
  // dropped (a disable drops a pending step), one cycle late.
  logic scrub_drop_block;
  logic scrub_drop_block_q;

  assign scrub_drop_block = busy_i && !merge_hold && !init_i && !mbist_en_i &&
      !scrub_issue_i && !scrub_repair_hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_scrub_drop_block
    if (!rst_ni) begin
      scrub_drop_block_q <= 1'b0;
    end else begin
      scrub_drop_block_q <= scrub_drop_block;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------------------
`ifdef FORMAL
  // The crossbar's rules: no request while held or during initialization and MBIST; LR, SC
  // and AMOs select a half; the broadcast includes this bank's.
  always_comb begin : proc_assume
    if (rst_ni) begin
      assume (!(req_valid_i && (busy_i || init_i || mbist_en_i)));
      if (req_valid_i && !plain_s0) begin
        assume ((req_i.be == BeLowHalf) || (req_i.be == BeHighHalf));
      end
      assume ((res_clear_i & bank_res_clear_i) == bank_res_clear_i);
    end
  end

  // ProofGroup 1: responses, reservations, holds and scrub bounds; 2: data; 0: both.
  always_comb begin : proc_assert
    if (rst_ni && (ProofGroup != 2)) begin
      assert (rsp_i.valid == valid_s2_q);
      if (valid_s2_q) begin
        assert (rsp_i.sc_fail == sc_fail_exp);
      end
      assert (bank_res_clear_i == res_clear_exp);
      if (merge_hold) begin
        assert (busy_i);
      end
      if (scrub_drop_block) begin
        assert (!scrub_work_i && !scrub_drop_block_q);
      end
      if (scrub_work_i && !scrub_issue_i && scrub_wait_same) begin
        assert (scrub_wait_cnt_q < scrub_wait_bound);
      end
    end
    if (rst_ni && (ProofGroup != 1)) begin
      if (rsp_data_check) begin
        assert (rsp_i.rdata == old_s2_q);
      end
      if (rsp_clean_check) begin
        assert (!rsp_i.err);
      end
    end
  end

  always_comb begin : proc_cover
    if (rst_ni) begin
      cover (rsp_data_check && req_s2_q.amo == TcdmAmoSc && !rsp_i.sc_fail);
      cover (rsp_data_check && scrub_repair_hold_i);
    end
  end
`else
  a_req_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      req_valid_i |-> !busy_i && !init_i && !mbist_en_i)
  else $error("bank props: request accepted while held");

  a_req_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      req_valid_i && !plain_s0 |-> (req_i.be == BeLowHalf) || (req_i.be == BeHighHalf))
  else $error("bank props: LR, SC or AMO with byte enables %h", req_i.be);

  a_res_clear_in :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (res_clear_i & bank_res_clear_i) == bank_res_clear_i)
  else $error("bank props: the broadcast clear misses this bank's harts");

  a_rsp_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) rsp_i.valid == valid_s2_q)
  else $error("bank props: response valid %b, expected %b", rsp_i.valid, valid_s2_q);

  a_rsp_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      rsp_data_check |-> rsp_i.rdata == old_s2_q)
  else
    $error("bank props: row %0d returned %h, last written %h", req_s2_q.row, rsp_i.rdata, old_s2_q);

  a_rsp_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      rsp_clean_check |-> !rsp_i.err)
  else $error("bank props: uncorrectable response on a clean row %0d", req_s2_q.row);

  a_rsp_sc_fail :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      valid_s2_q |-> rsp_i.sc_fail == sc_fail_exp)
  else $error("bank props: sc_fail %b, expected %b", rsp_i.sc_fail, sc_fail_exp);

  a_res_clear_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      bank_res_clear_i == res_clear_exp)
  else $error("bank props: reservation clear %b, expected %b", bank_res_clear_i, res_clear_exp);

  a_merge_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) merge_hold |-> busy_i)
  else $error("bank props: merge not holding the bank");

  a_scrub_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      scrub_drop_block |-> !scrub_work_i && !scrub_drop_block_q)
  else $error("bank props: bank held without a merge or a scrub access");

  a_scrub_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      scrub_work_i && !scrub_issue_i && scrub_wait_same |-> scrub_wait_cnt_q < scrub_wait_bound)
  else $error("bank props: scrub work pending for %0d cycles", scrub_wait_cnt_q);
`endif

endmodule
