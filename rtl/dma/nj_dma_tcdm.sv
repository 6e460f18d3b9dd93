// nj_dma_tcdm: the TCDM side of the DMA engine, Lanes independent 64-bit lanes.
//
// Lane l serves 64-bit word l of every beat. Reads: the read sequencer turns each row of a
// TCDM-to-AXI transfer into its source beats and pushes one read request per lane and beat
// (a word without bytes of the row is marked skip); a source beat leaves when every lane
// has its word, and an uncorrectable word with bytes of the row reports cause 9. Writes: a
// destination beat of an AXI-to-TCDM transfer is pushed into every lane's write FIFO when
// all have room (byte enables from the beat's strobes); an end token goes into every lane
// and the transfer's TCDM side is done (xfer_done_o) when all lanes have returned it. A
// bank conflict on one lane stalls only that lane until its buffered words are used up.
// Every output leaves a register: src_valid_o, dst_ready_o and xfer_done_o are loaded with
// the next value of the AND over the lanes; src_data_o and err_o.tag are the lanes'
// response head registers. err_o.valid is src_ready_i AND registers (its SDC budget says so).
// Latency: a row's first read requests one cycle after the row is taken; see nj_dma_lane.
// Handshakes: rows, source beats and destination beats valid/ready; TCDM req/gnt per lane.
module nj_dma_tcdm #(
    parameter int unsigned Lanes = 8
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // rows of TCDM-to-AXI transfers (source side)
    input  logic                                          row_valid_i,
    output logic                                          row_ready_o,
    input  nj_dma_pkg::nj_dma_row_t                       row_i,
    // source beats to the realignment
    output logic                                          src_valid_o,
    input  logic                                          src_ready_i,
    output logic                   [        64*Lanes-1:0] src_data_o,
    // destination beats of AXI-to-TCDM transfers
    input  logic                                          dst_valid_i,
    output logic                                          dst_ready_o,
    input  logic                                          dst_end_i,
    input  nj_dma_pkg::nj_dma_seq_t                       dst_seq_i,
    input  logic                   [                31:0] dst_addr_i,
    input  logic                   [        64*Lanes-1:0] dst_data_i,
    input  logic                   [         8*Lanes-1:0] dst_strb_i,
    // killed transfers, completion of a transfer's TCDM side, failure report
    input  logic                   [nj_dma_pkg::NumTags-1:0] kill_i,
    output logic                                          xfer_done_o,
    output nj_dma_pkg::nj_dma_err_t                       err_o,
    // TCDM master ports
    output logic                   [           Lanes-1:0] tcdm_req_valid_o,
    output nj_pkg::nj_tcdm_req_t   [           Lanes-1:0] tcdm_req_o,
    input  logic                   [           Lanes-1:0] tcdm_gnt_i,
    input  nj_pkg::nj_tcdm_rsp_t   [           Lanes-1:0] tcdm_rsp_i
);

  import nj_pkg::*;
  import nj_dma_pkg::*;

  localparam int unsigned Bytes = 8 * Lanes;
  localparam int unsigned OffWidth = $clog2(Bytes);
  localparam int unsigned LaneWidth = (Lanes > 1) ? $clog2(Lanes) : 1;
  localparam int unsigned EndCntWidth = 4;

  if ((Lanes < 1) || ((Lanes & (Lanes - 1)) != 0)) begin : gen_lanes_check
    $error("nj_dma_tcdm: Lanes must be a power of two");
  end

  // ---------------------------------------------------------------------------------------
  // Read sequencer
  // ---------------------------------------------------------------------------------------
  logic seq_busy_q;
  nj_dma_tag_t seq_tag_q;
  nj_tcdm_addr_t seq_word_q;  // word address of lane 0 of the current beat
  logic [31:0] seq_left_q;  // beats after the current one
  logic seq_first_q;
  logic [LaneWidth-1:0] first_lane_q;
  logic [LaneWidth-1:0] last_lane_q;
  logic [Lanes-1:0] lane_rd_ready;
  logic all_rd_ready;
  logic seq_push;
  logic [Lanes-1:0] beat_needed;
  logic seq_take;

  assign all_rd_ready = &lane_rd_ready;
  assign seq_push = seq_busy_q && all_rd_ready;
  assign seq_take = !seq_busy_q && row_valid_i;
  assign row_ready_o = !seq_busy_q;

  always_comb begin : proc_needed
    for (int unsigned l = 0; l < Lanes; l++) begin
      beat_needed[l] = (!seq_first_q || (LaneWidth'(l) >= first_lane_q)) &&
                       ((seq_left_q != '0) || (LaneWidth'(l) <= last_lane_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_seq_ctrl
    if (!rst_ni) begin
      seq_busy_q <= 1'b0;
    end else if (seq_take && !row_i.end_xfer) begin
      seq_busy_q <= 1'b1;
    end else if (seq_push && (seq_left_q == '0)) begin
      seq_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin : proc_seq_regs
    logic [OffWidth-1:0] a;
    logic [OffWidth-1:0] e;
    logic [32:0] span;
    if (seq_take) begin
      a = row_i.src[OffWidth-1:0];
      e = a + row_i.len[OffWidth-1:0] - 1'b1;
      span = 33'(row_i.len) + 33'(a) - 33'd1;
      seq_tag_q <= row_i.seq[TagWidth-1:0];
      seq_word_q <= {row_i.src[18:OffWidth], {(OffWidth - 3) {1'b0}}};
      seq_left_q <= 32'(span >> OffWidth);
      seq_first_q <= 1'b1;
      first_lane_q <= LaneWidth'(a >> 3);
      last_lane_q <= LaneWidth'(e >> 3);
    end else if (seq_push) begin
      seq_word_q <= seq_word_q + TcdmAddrWidth'(Lanes);
      seq_left_q <= seq_left_q - 1'b1;
      seq_first_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Write distribution
  // ---------------------------------------------------------------------------------------
  logic [Lanes-1:0] lane_wr_ready;
  logic [Lanes-1:0] lane_wr_ready_next;
  logic all_wr_ready;
  logic dst_ready_q;
  nj_tcdm_addr_t dst_word;

  // The ready is a register loaded with the AND of the lanes' next write readies.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_dst_ready
    if (!rst_ni) begin
      dst_ready_q <= 1'b1;
    end else begin
      dst_ready_q <= &lane_wr_ready_next;
    end
  end

  assign all_wr_ready = dst_ready_q;
  assign dst_ready_o = dst_ready_q;
  assign dst_word = {dst_addr_i[18:OffWidth], {(OffWidth - 3) {1'b0}}};

  // ---------------------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------------------
  logic [Lanes-1:0] lane_rsp_valid;
  logic [Lanes-1:0] lane_rsp_valid_next;
  logic [Lanes-1:0] lane_rsp_err;
  nj_dma_tag_t [Lanes-1:0] lane_rsp_tag;
  logic [Lanes-1:0] lane_wr_end;
  logic [Lanes-1:0] lane_wr_end_next;
  logic src_valid_q;
  logic src_fire;

  for (genvar l = 0; l < Lanes; l++) begin : gen_lane
    nj_dma_lane u_lane (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .rd_valid_i      (seq_push),
        .rd_ready_o      (lane_rd_ready[l]),
        .rd_addr_i       (seq_word_q + TcdmAddrWidth'(l)),
        .rd_skip_i       (!beat_needed[l]),
        .rd_tag_i        (seq_tag_q),
        .rsp_valid_o     (lane_rsp_valid[l]),
        .rsp_valid_next_o(lane_rsp_valid_next[l]),
        .rsp_ready_i     (src_fire),
        .rsp_data_o      (src_data_o[64*l+:64]),
        .rsp_err_o       (lane_rsp_err[l]),
        .rsp_tag_o       (lane_rsp_tag[l]),
        .wr_valid_i      (dst_valid_i && all_wr_ready),
        .wr_ready_o      (lane_wr_ready[l]),
        .wr_ready_next_o (lane_wr_ready_next[l]),
        .wr_addr_i       (dst_word + TcdmAddrWidth'(l)),
        .wr_data_i       (dst_data_i[64*l+:64]),
        .wr_be_i         (dst_strb_i[8*l+:8]),
        .wr_end_i        (dst_end_i),
        .wr_tag_i        (dst_seq_i[TagWidth-1:0]),
        .wr_end_o        (lane_wr_end[l]),
        .wr_end_next_o   (lane_wr_end_next[l]),
        .kill_i          (kill_i),
        .tcdm_req_valid_o(tcdm_req_valid_o[l]),
        .tcdm_req_o      (tcdm_req_o[l]),
        .tcdm_gnt_i      (tcdm_gnt_i[l]),
        .tcdm_rsp_i      (tcdm_rsp_i[l])
    );
  end

  // A source beat leaves when every lane has its word: a register loaded with the AND of
  // the lanes' next response valids.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_src_valid
    if (!rst_ni) begin
      src_valid_q <= 1'b0;
    end else begin
      src_valid_q <= &lane_rsp_valid_next;
    end
  end

  assign src_valid_o = src_valid_q;
  assign src_fire = src_valid_q && src_ready_i;

  always_comb begin : proc_err
    err_o.valid = src_fire && (lane_rsp_err != '0);
    err_o.tag   = lane_rsp_tag[0];
    err_o.cause = CauseTcdmEcc;
  end

  // End tokens returned per lane; the transfer's TCDM side is done when all lanes have one.
  // xfer_done_o is a register loaded with the next cycle's AND over the lanes, from the
  // counters' next values and the lanes' next end tokens.
  logic [Lanes-1:0][EndCntWidth-1:0] end_cnt_q;
  logic [Lanes-1:0][EndCntWidth-1:0] end_cnt_d;
  logic [Lanes-1:0] end_avail_next;
  logic xfer_done_q;

  always_comb begin : proc_end_cnt_next
    for (int unsigned l = 0; l < Lanes; l++) begin
      end_cnt_d[l] = end_cnt_q[l];
      if (lane_wr_end[l] && !xfer_done_q) begin
        end_cnt_d[l] = end_cnt_q[l] + 1'b1;
      end else if (!lane_wr_end[l] && xfer_done_q) begin
        end_cnt_d[l] = end_cnt_q[l] - 1'b1;
      end
      end_avail_next[l] = (end_cnt_d[l] != '0) || lane_wr_end_next[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_end_cnt
    if (!rst_ni) begin
      end_cnt_q   <= '0;
      xfer_done_q <= 1'b0;
    end else begin
      end_cnt_q   <= end_cnt_d;
      xfer_done_q <= &end_avail_next;
    end
  end

  assign xfer_done_o = xfer_done_q;

  // Rows carry both sides; the sequencer uses the source side only. The lanes' own valids
  // and readies are read by the bound checker only (the outputs use their next values).
  logic unused_row;
  assign unused_row = ^{row_i.dst, row_i.to_tcdm, row_i.src[31:19], row_i.seq[SeqWidth-1:TagWidth],
                        dst_addr_i[31:19], dst_addr_i[OffWidth-1:0],
                        dst_seq_i[SeqWidth-1:TagWidth], lane_rsp_tag[Lanes-1:1],
                        lane_wr_ready, lane_rsp_valid};

endmodule
