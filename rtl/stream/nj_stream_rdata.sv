// nj_stream_rdata: data side of a stream unit: response input register, data FIFO, read
// credits, write reservations.
//
// Index words from the own port enter their own register straight from the port
// (idx_data_q; index credits are separate) and leave to the element pipeline in the next
// cycle (idx_valid_o). Read data that find room go straight into the FIFO, whose head is a
// register (rd_data_o, rd_err_o are its flops; pop in t + 3 for a grant in t); the input
// register rsp_q takes a response only behind a full FIFO or behind read data it holds, so
// StreamFifoDepth + 1 read credits (u_rd_credit) give one cycle of slack beyond the
// four-cycle round trip. The FIFO holds max(StreamFifoDepth, StreamWrFifoDepth) entries,
// used by one direction at a time: write slots are reserved at issue (wr_reserve_i), filled
// at write-back (wr_push_i) and leave with wr_take_i. rd_valid_o and wr_ready_o are
// registers computed from the next state. flush_i empties everything and returns the
// credits of what it discards. held_next_o: after this cycle, the FIFO, rsp_q, the index
// word register or a write slot holds something.
module nj_stream_rdata #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    // own port response (grant record, response cycle)
    input  nj_pkg::nj_stream_stage_t rsp_stage_i,
    input  nj_pkg::nj_tcdm_rsp_t     tcdm_rsp_i,
    // index words from the own port
    output logic                     idx_valid_o,
    output logic [63:0]              idx_data_o,
    output logic                     idx_err_o,
    // request side
    input  logic                     rd_take_i,
    input  logic                     rd_discard_i,
    output logic                     rd_credit_ok_o,
    output logic                     rd_credit_free_o,
    input  logic                     wr_take_i,
    output logic                     wr_data_ok_o,
    output logic [63:0]              wr_head_o,
    // FP subsystem
    output logic                     rd_valid_o,
    output logic [63:0]              rd_data_o,
    output logic                     rd_err_o,
    input  logic                     rd_pop_i,
    output logic                     wr_ready_o,
    input  logic                     wr_reserve_i,
    input  logic                     wr_push_i,
    input  logic [63:0]              wr_data_i,
    // state
    output logic                     mode_wr_next_o,
    output logic                     rd_waited_o,
    output logic                     pop_err_o,
    output logic                     held_next_o
);

  localparam int unsigned RdDepth = Cfg.StreamFifoDepth;
  localparam int unsigned WrDepth = Cfg.StreamWrFifoDepth;
  localparam int unsigned StoreDepth = (RdDepth > WrDepth) ? RdDepth : WrDepth;
  localparam int unsigned RdCredits = RdDepth + 1;
  localparam int unsigned CntWidth = $clog2(StoreDepth + 1);
  localparam int unsigned RdCrWidth = $clog2(RdCredits + 1);
  localparam logic Flen64 = (Cfg.Flen == 64);

  typedef struct packed {
    logic        half;
    logic [7:0]  rep;
    logic [63:0] data;
    logic        err;
  } rsp_reg_t;

  logic                 rsp_take;
  logic                 idx_take;
  logic                 idx_valid_q;
  logic [63:0]          idx_data_q;
  logic                 idx_err_q;
  logic                 rsp_valid_q;
  rsp_reg_t             rsp_q;
  logic                 rsp_valid_d;
  logic                 inreg_data;
  logic [63:0]          inreg_sel;
  logic [63:0]          rsp_sel;
  logic                 rsp_err;
  logic                 rsp_direct;
  logic                 head_err;
  logic [7:0]           head_rep;
  logic                 inreg_push;
  logic                 inreg_keep;
  logic                 fifo_room;
  logic                 fifo_push;
  logic                 fifo_pop;
  logic [63:0]          fifo_head_data;
  logic                 fifo_head_err;
  logic [7:0]           fifo_head_rep;
  logic [CntWidth-1:0]  fifo_count;
  logic [CntWidth-1:0]  fifo_count_d;
  logic [7:0]           rep_cnt_q;
  logic                 rd_last_rep;
  logic                 rd_pop_last;
  logic                 mode_wr_q;
  logic                 mode_wr_d;
  logic [CntWidth-1:0]  wr_resv_q;
  logic [CntWidth-1:0]  wr_resv_d;
  logic                 rd_valid_q;
  logic                 rd_waited_q;
  logic                 wr_ready_q;
  logic                 rd_credit_give;
  logic [RdCrWidth-1:0] rd_credit_give_many;
  logic                 rd_credit_avail;
  logic [RdCrWidth-1:0] rd_credit_used;
  logic [RdCrWidth-1:0] rd_credit_used_next;

  // -------------------------------------------------------------------------------------
  // Response input register.
  // -------------------------------------------------------------------------------------
  // Read data and index words have separate input registers: index words have their own
  // credits, so an index word can arrive while the data input register is held (FIFO full),
  // and must not overwrite it.
  assign rsp_take = rsp_stage_i.valid && rsp_stage_i.meta.read && !rsp_stage_i.meta.drop &&
                    !flush_i;
  assign idx_take = rsp_stage_i.valid && rsp_stage_i.meta.idx && !rsp_stage_i.meta.drop &&
                    !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_rsp_ctrl
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : proc_rsp_data
    if (rsp_take) begin
      rsp_q.half <= rsp_stage_i.meta.half;
      rsp_q.rep <= rsp_stage_i.meta.rep;
      rsp_q.data <= tcdm_rsp_i.rdata;
      rsp_q.err <= rsp_err;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_idx_ctrl
    if (!rst_ni) begin
      idx_valid_q <= 1'b0;
    end else begin
      idx_valid_q <= idx_take;
    end
  end

  always_ff @(posedge clk_i) begin : proc_idx_data
    if (idx_take) begin
      idx_data_q <= tcdm_rsp_i.rdata;
      idx_err_q <= tcdm_rsp_i.err || rsp_stage_i.meta.bad;
    end
  end

  assign idx_valid_o = idx_valid_q;
  assign idx_data_o = idx_data_q;
  assign idx_err_o = idx_err_q;

  // -------------------------------------------------------------------------------------
  // Data FIFO. A response enters the FIFO straight from the port when the FIFO has room
  // and rsp_q holds no older read data; otherwise rsp_q takes it and it enters the FIFO
  // when there is room (pop or push in one cycle; with StoreDepth = StreamFifoDepth a full
  // FIFO keeps rsp_q for a cycle: all read credits are then in use, so no response can
  // arrive behind it).
  // -------------------------------------------------------------------------------------
  assign inreg_data = rsp_valid_q;
  assign inreg_sel = (!Flen64 && rsp_q.half) ? {32'h0, rsp_q.data[63:32]} :
                     (!Flen64) ? {32'h0, rsp_q.data[31:0]} : rsp_q.data;
  assign rsp_sel = (!Flen64 && rsp_stage_i.meta.half) ? {32'h0, tcdm_rsp_i.rdata[63:32]} :
                   (!Flen64) ? {32'h0, tcdm_rsp_i.rdata[31:0]} : tcdm_rsp_i.rdata;
  assign rsp_err = tcdm_rsp_i.err || rsp_stage_i.meta.bad;
  assign head_err = fifo_head_err;
  assign head_rep = fifo_head_rep;
  assign rd_last_rep = (rep_cnt_q == head_rep);
  assign rd_pop_last = rd_pop_i && rd_last_rep;
  assign fifo_room = (fifo_count != CntWidth'(StoreDepth)) || fifo_pop;
  assign inreg_push = inreg_data && !flush_i && fifo_room;
  assign inreg_keep = inreg_data && !flush_i && !fifo_room;
  assign rsp_direct = rsp_take && !inreg_data && fifo_room;
  assign rsp_valid_d = (rsp_take && !rsp_direct) || inreg_keep;
  assign fifo_push = inreg_push || rsp_direct || (wr_push_i && !flush_i);
  assign fifo_pop = (rd_pop_last && !mode_wr_q) || wr_take_i;

  nj_stream_fifo #(
      .Depth(StoreDepth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_i      (fifo_push),
      .push_data_i (rsp_direct ? rsp_sel : inreg_push ? inreg_sel : wr_data_i),
      .push_err_i  (rsp_direct ? rsp_err : (inreg_push && rsp_q.err)),
      .push_rep_i  (rsp_direct ? rsp_stage_i.meta.rep : inreg_push ? rsp_q.rep : 8'h0),
      .pop_i       (fifo_pop),
      .head_data_o (fifo_head_data),
      .head_err_o  (fifo_head_err),
      .head_rep_o  (fifo_head_rep),
      .count_o     (fifo_count),
      .count_next_o(fifo_count_d)
  );

  // -------------------------------------------------------------------------------------
  // Read data credits. Invariant (u_rd_credit): rd_credit_used equals the data reads in the
  // unit's request queue and grant record (dropped or not), plus rsp_q holding read data,
  // plus the FIFO entries (head register included) of a read job (mode_wr_q = 0); it never exceeds RdCredits, so
  // every data response finds room in rsp_q and the FIFO (no response without a credit).
  // A credit is taken by rd_take_i, given back by the last pop of an entry (in the same
  // cycle: GiveBypass), by a data response that is dropped, and by a flush for the queued
  // read it discards (rd_discard_i), rsp_q and the FIFO entries.
  // -------------------------------------------------------------------------------------
  assign rd_credit_give = rd_pop_last && !flush_i;
  always_comb begin : proc_credit_give_many
    rd_credit_give_many = RdCrWidth'(rsp_stage_i.valid && rsp_stage_i.meta.read &&
                                     (rsp_stage_i.meta.drop || flush_i));
    if (flush_i) begin
      rd_credit_give_many = rd_credit_give_many + RdCrWidth'(inreg_data) +
                            RdCrWidth'(rd_discard_i) + (mode_wr_q ? '0 : RdCrWidth'(fifo_count));
    end
  end

  nj_stream_credit_cnt #(
      .Max       (RdCredits),
      .GiveBypass(1'b1)
  ) u_rd_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .take_i     (rd_take_i),
      .give_i     (rd_credit_give),
      .give_many_i(rd_credit_give_many),
      .avail_o    (rd_credit_avail),
      .used_o     (rd_credit_used),
      .used_next_o(rd_credit_used_next)
  );

  // A read job requests only while the FIFO holds no write data and no slot is reserved.
  assign rd_credit_ok_o = !mode_wr_q && rd_credit_avail;
  // A credit free before this cycle's returns (registers only; the own port's choice
  // between an index fetch and a data element).
  assign rd_credit_free_o = !mode_wr_q && (rd_credit_used < RdCrWidth'(RdCredits));
  assign wr_data_ok_o = mode_wr_q && (fifo_count != '0);
  assign wr_head_o = fifo_head_data;

  // -------------------------------------------------------------------------------------
  // Write reservations and the FIFO direction.
  // -------------------------------------------------------------------------------------
  always_comb begin : proc_wr_next
    wr_resv_d = wr_resv_q + CntWidth'(wr_reserve_i) - CntWidth'(wr_push_i);
    if (flush_i) wr_resv_d = '0;
    mode_wr_d = (wr_resv_d != '0) || ((mode_wr_q || wr_push_i) && (fifo_count_d != '0));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state_regs
    if (!rst_ni) begin
      rep_cnt_q <= '0;
      wr_resv_q <= '0;
      mode_wr_q <= 1'b0;
      rd_valid_q <= 1'b0;
      rd_waited_q <= 1'b0;
      wr_ready_q <= 1'b1;
    end else begin
      if (flush_i || rd_pop_last) begin
        rep_cnt_q <= '0;
      end else if (rd_pop_i) begin
        rep_cnt_q <= rep_cnt_q + 8'd1;
      end
      wr_resv_q <= wr_resv_d;
      mode_wr_q <= mode_wr_d;
      rd_valid_q <= ((fifo_count_d != '0) || rsp_take || inreg_keep) &&
                    !mode_wr_d;
      // The head element was offered and not taken (the FP subsystem waits, as between
      // the loops of a kernel): a hint for the own port's choice between an index fetch
      // and a data element (nj_stream_own_req).
      rd_waited_q <= rd_valid_q && !rd_pop_i && !flush_i;
      // Write slots only while no read credit is in use (one direction at a time).
      wr_ready_q <= (rd_credit_used_next == '0) &&
                    ((CntWidth + 1)'(fifo_count_d) + (CntWidth + 1)'(wr_resv_d) <
                     (CntWidth + 1)'(WrDepth));
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_data_o = fifo_head_data;
  assign rd_err_o = head_err;
  assign wr_ready_o = wr_ready_q;
  assign mode_wr_next_o = mode_wr_d;
  assign rd_waited_o = rd_waited_q;
  assign pop_err_o = rd_pop_i && head_err;
  assign held_next_o = (fifo_count_d != '0) || rsp_valid_d || idx_take || (wr_resv_d != '0);

endmodule
