// nj_stream: stream unit (one TCDM master, and index fetches on its partner's port).
//
// Configuration registers (nj_stream_cfg), a running job in the address generator and one
// shadow job behind it, the indirect element pipeline (nj_stream_idx), the own port's
// requester (nj_stream_own_req: source choice, address check, two-entry request queue whose
// head register is presented, two-stage grant record, TCDM latency 2), the lend requester
// for index fetches on the partner's port (nj_stream_lend, with its own queue), the data
// side (nj_stream_rdata: response input register, FIFO, read credits, write slots) and the
// index credits. Own port sources in priority order: an index fetch routed to it, the next
// data element. Affine read job: grant t, response t + 2 into
// the input register, pop t + 3, the credit used by the request presented t + 4. Indirect
// job: the generator walks index addresses; index words and data have their own credits.
// scfg_ready_o is a register (low while the shadow job is full); read data are valid one
// cycle after acceptance. Errors: a bad address is never accessed; a read error is flagged
// in its entry and raised only when popped; flush_i discards jobs, data and index words and
// drops outstanding responses.
module nj_stream #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [2:0]           hart_idx_i,
    // configuration port
    input  logic                 scfg_valid_i,
    input  nj_pkg::nj_scfg_req_t scfg_req_i,
    output logic                 scfg_ready_o,
    output nj_pkg::nj_scfg_rsp_t scfg_rsp_o,
    // TCDM master on the own port
    output logic                 tcdm_req_valid_o,
    output nj_pkg::nj_tcdm_req_t tcdm_req_o,
    input  logic                 tcdm_gnt_i,
    input  nj_pkg::nj_tcdm_rsp_t tcdm_rsp_i,
    // index fetches on the partner's port
    output logic                 lend_req_valid_o,
    output nj_pkg::nj_tcdm_req_t lend_req_o,
    input  logic                 lend_gnt_i,
    input  nj_pkg::nj_tcdm_rsp_t lend_rsp_i,
    input  logic                 lend_ok_i,
    output logic                 port_busy_o,
    // read elements to the FP subsystem
    output logic                 rd_valid_o,
    output logic [63:0]          rd_data_o,
    output logic                 rd_err_o,
    input  logic                 rd_pop_i,
    // write elements from the FP subsystem
    output logic                 wr_ready_o,
    input  logic                 wr_reserve_i,
    input  logic                 wr_push_i,
    input  logic [63:0]          wr_data_i,
    // control and status
    input  logic                 flush_i,
    output logic                 drained_o,
    output logic                 active_o,
    output logic                 wr_err_o
);

  import nj_pkg::*;

  localparam int unsigned Dims = Cfg.StreamDims;
  localparam int unsigned RdDepth = Cfg.StreamFifoDepth;
  localparam int unsigned WrDepth = Cfg.StreamWrFifoDepth;
  localparam int unsigned IdxWords = RdDepth;
  // An index credit is in use from the fetch's load into a request queue to the word's
  // first unpack: six cycles with the word a cycle in the index word buffer, so IdxWords
  // credits carry 2 * IdxWords 32-bit indices (two per word) per six cycles. Where that is
  // below the read data rate (RdDepth + 1 credits per four-cycle round trip, at most one
  // element per cycle: sensor_node), the buffer passes a word that arrives while it is
  // empty straight to the unpack stage (five cycles), and an own-port fetch needs one
  // waiting descriptor fewer to reach the unpack stage in time.
  localparam int unsigned IdxRoundTrip = 6;
  localparam int unsigned RdPer4Cycles = (RdDepth + 1 < 4) ? RdDepth + 1 : 4;
  localparam bit IdxWordBypass = (2 * IdxWords * 4 < IdxRoundTrip * RdPer4Cycles);
  localparam int unsigned IdxUrgentCount = IdxWordBypass ? 4 : 5;
  localparam int unsigned DimWidth = (Dims > 1) ? $clog2(Dims) : 1;
  localparam int unsigned IdxCrWidth = $clog2(IdxWords + 1);
  // Element queue of nj_stream_idx (its fill decides an own-port index fetch's priority).
  localparam int unsigned IdxQueue = (2 * RdDepth > 6) ? 2 * RdDepth : 6;
  localparam int unsigned IdxQueueCntWidth = $clog2(IdxQueue + 1);

  if (Dims < 1 || Dims > 4) begin : gen_dims_check
    $error("nj_stream: StreamDims must be 1 to 4");
  end
  if (RdDepth < 2 || RdDepth > 8 || !nj_cfg_pkg::is_pow2(RdDepth)) begin : gen_depth_check
    $error("nj_stream: StreamFifoDepth must be 2, 4 or 8");
  end
  if (WrDepth < 2 || WrDepth > 8 || !nj_cfg_pkg::is_pow2(WrDepth)) begin : gen_wr_depth_check
    $error("nj_stream: StreamWrFifoDepth must be 2, 4 or 8");
  end
  if (Cfg.TcdmBytes >= 32'h10_0000) begin : gen_tcdm_check
    $error("nj_stream: TcdmBytes must fit the 1 MiB window");
  end

  typedef nj_stream_stage_t stage_t;
  typedef nj_stream_job_t job_t;

  // Configuration and status.
  logic                  launch;
  logic                  error_clear;
  logic                  error_q;
  logic                  done_q;
  logic                  flushed_q;
  logic                  busy_q;
  logic                  ready_q;
  logic                  port_busy_q;
  // Jobs.
  logic                  shadow_valid_q;
  logic                  shadow_valid_d;
  job_t                  shadow_q;
  job_t                  launch_job;
  job_t                  agen_job;
  logic                  job_write_q;
  logic [7:0]            job_rep_q;
  logic                  job_err_q;
  logic                  job_indirect_q;
  logic                  job_cfg_err_q;
  logic [1:0]            job_idx_size_q;
  logic [2:0]            job_idx_shift_q;
  logic [31:0]           job_data_base_q;
  logic                  agen_load;
  logic                  agen_valid;
  logic                  agen_valid_d;
  logic [31:0]           agen_addr;
  logic                  agen_last;
  logic                  agen_step;
  logic                  agen_stop;
  logic                  agen_free;
  // Indirect element pipeline.
  logic                  walk_step;
  logic                  walk_stop;
  logic                  fetch_valid;
  logic [15:0]           fetch_word;
  logic                  fetch_take;
  logic                  word_valid;
  logic [63:0]           word_data;
  logic                  word_err;
  logic                  word_pop;
  logic [IdxCrWidth-1:0] word_count;
  logic                  elem_valid;
  logic [31:0]           elem_addr;
  logic                  elem_bad;
  logic                  elem_cfg_err;
  logic                  idx_empty;
  logic                  idx_busy_next;
  // Own-port requests, grant record, lend requester.
  logic                  req_head_valid;
  logic                  req_discard_read;
  logic                  req_discard_idx;
  logic                  req_load_data;
  stage_t [1:0]          stage_q;
  stage_t                stage1_d;
  logic                  req_busy_d;
  logic                  req_write_d;
  logic                  req_idx_d;
  logic                  lend_free;
  logic                  lend_discard;
  logic                  lend_load;
  logic                  lend_lost;
  logic                  lend_pending;
  logic                  lend_pending_d;
  logic                  lend_word_valid;
  logic [63:0]           lend_word_data;
  logic                  lend_word_err;
  // Element source and address check.
  logic                  data_valid;
  logic [31:0]           data_addr;
  logic                  addr_bad;
  // Data side.
  logic                  rsp_write_expect;
  logic                  rsp_write_valid_q;
  logic                  rsp_write_err_bit_q;
  logic                  rsp_write_err;
  logic                  scatter_err;
  logic                  own_word_valid;
  logic [63:0]           own_word_data;
  logic                  own_word_err;
  logic                  rd_credit_ok;
  logic                  rd_credit_free;
  logic [IdxQueueCntWidth-1:0] idx_queue_count;
  logic                  wr_data_ok;
  logic [63:0]           wr_head;
  logic                  mode_wr_d;
  logic                  pop_err;
  logic                  rd_waited;
  logic                  data_held_d;
  logic                  scfg_rsp_valid_d;
  // Index credits and status.
  logic [IdxCrWidth-1:0] idx_credit_give_many;
  logic                  idx_credit_ok;
  logic [IdxCrWidth-1:0] idx_credit_used;
  logic [IdxCrWidth-1:0] idx_credit_used_next;
  logic                  drained_q;
  logic                  wr_err_q;
  logic                  busy;
  logic                  busy_d;
  logic                  idx_inflight_d;
  logic                  own_word_valid_d;
  logic                  busy_next;
  logic                  active_q;
  logic                  active_d;

  // -------------------------------------------------------------------------------------
  // Configuration registers and register port.
  // -------------------------------------------------------------------------------------
  nj_stream_cfg #(
      .Cfg(Cfg)
  ) u_cfg (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .scfg_valid_i (scfg_valid_i),
      .scfg_req_i   (scfg_req_i),
      .ready_i      (ready_q),
      .scfg_rsp_o   (scfg_rsp_o),
      .rsp_valid_next_o(scfg_rsp_valid_d),
      .busy_i       (busy_q || rsp_write_err),
      .shadow_i     (shadow_valid_q),
      .done_i       (done_q && !rsp_write_err),
      .error_i      (error_q),
      .launch_o     (launch),
      .launch_job_o (launch_job),
      .error_clear_o(error_clear)
  );

  assign scfg_ready_o = ready_q;

  // -------------------------------------------------------------------------------------
  // Jobs: running (address generator, element pipeline) and shadow.
  // -------------------------------------------------------------------------------------
  // An affine job frees the generator when its last element enters the request queue;
  // an indirect job when its walk has ended and its element pipeline is empty, so the next
  // job's parameters never meet the previous job's elements.
  assign agen_step = job_indirect_q ? walk_step : (req_load_data && !job_indirect_q);
  assign agen_stop = flush_i || walk_stop ||
                     (req_load_data && addr_bad && !job_write_q && !job_indirect_q);
  assign agen_free = job_indirect_q ? (flush_i || (!agen_valid && idx_empty)) :
                     (!agen_valid || agen_stop || (agen_step && agen_last));
  assign agen_load = (shadow_valid_q && agen_free && !flush_i) || (launch && agen_free);
  assign agen_job = (shadow_valid_q && !flush_i) ? shadow_q : launch_job;
  assign agen_valid_d = agen_load || (agen_valid && !agen_stop && !(agen_step && agen_last));

  // The shadow empties into a free generator; a launch that finds the generator busy fills
  // it (a launch never finds the shadow full: scfg_ready_o is low then).
  always_comb begin : proc_shadow_next
    shadow_valid_d = shadow_valid_q;
    if (flush_i || agen_free) begin
      shadow_valid_d = 1'b0;
    end
    if (launch && !agen_free) begin
      shadow_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_job_ctrl
    if (!rst_ni) begin
      shadow_valid_q <= 1'b0;
      job_write_q <= 1'b0;
      job_rep_q <= '0;
      job_err_q <= 1'b0;
      job_indirect_q <= 1'b0;
      job_cfg_err_q <= 1'b0;
      job_idx_size_q <= '0;
      job_idx_shift_q <= '0;
    end else begin
      if (agen_load) begin
        job_write_q <= agen_job.write;
        job_rep_q <= agen_job.rep;
        job_err_q <= 1'b0;
        job_indirect_q <= agen_job.indirect;
        job_cfg_err_q <= agen_job.cfg_err;
        job_idx_size_q <= agen_job.idx_size;
        job_idx_shift_q <= agen_job.idx_shift;
      end else if (req_load_data && addr_bad && !job_indirect_q) begin
        job_err_q <= 1'b1;
      end
      shadow_valid_q <= shadow_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin : proc_job_data
    if (launch && !agen_free) begin
      shadow_q <= launch_job;
    end
    if (agen_load) begin
      job_data_base_q <= agen_job.data_base;
    end
  end

  nj_stream_agen #(
      .Dims(Dims)
  ) u_agen (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  (agen_load),
      .base_i  (agen_job.base),
      .dims_i  (DimWidth'(agen_job.dims)),
      .bound_i (agen_job.bound[Dims-1:0]),
      .stride_i(agen_job.stride[Dims-1:0]),
      .step_i  (agen_step),
      .stop_i  (agen_stop && !agen_load),
      .valid_o (agen_valid),
      .addr_o  (agen_addr),
      .last_o  (agen_last)
  );

  nj_stream_idx #(
      .Cfg       (Cfg),
      .WordBypass(IdxWordBypass)
  ) u_idx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .job_load_i     (agen_load),
      .job_write_i    (job_write_q),
      .job_cfg_err_i  (job_cfg_err_q),
      .idx_size_i     (job_idx_size_q),
      .idx_shift_i    (job_idx_shift_q),
      .data_base_i    (job_data_base_q),
      .walk_valid_i   (agen_valid && job_indirect_q),
      .walk_addr_i    (agen_addr),
      .walk_step_o    (walk_step),
      .walk_stop_o    (walk_stop),
      .idx_credit_ok_i(idx_credit_ok),
      .fetch_valid_o  (fetch_valid),
      .fetch_word_o   (fetch_word),
      .fetch_take_i   (fetch_take),
      .word_valid_i   (word_valid),
      .word_data_i    (word_data),
      .word_err_i     (word_err),
      .word_pop_o     (word_pop),
      .word_count_o   (word_count),
      .queue_count_o  (idx_queue_count),
      .elem_valid_o   (elem_valid),
      .elem_addr_o    (elem_addr),
      .elem_bad_o     (elem_bad),
      .elem_cfg_err_o (elem_cfg_err),
      .elem_take_i    (req_load_data && job_indirect_q),
      .empty_o        (idx_empty),
      .busy_next_o    (idx_busy_next)
  );

  // -------------------------------------------------------------------------------------
  // Own-port requests: source choice, address check, request word, request queue, grant
  // record.
  // -------------------------------------------------------------------------------------
  assign data_valid = job_indirect_q ? elem_valid : agen_valid;
  assign data_addr = job_indirect_q ? elem_addr : agen_addr;

  nj_stream_own_req #(
      .Cfg           (Cfg),
      .IdxUrgentCount(IdxUrgentCount)
  ) u_own_req (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .hart_idx_i       (hart_idx_i),
      .job_write_i      (job_write_q),
      .job_indirect_i   (job_indirect_q),
      .job_err_i        (job_err_q),
      .job_rep_i        (job_rep_q),
      .data_valid_i     (data_valid),
      .data_addr_i      (data_addr),
      .elem_bad_i       (elem_bad),
      .addr_bad_o       (addr_bad),
      .load_data_o      (req_load_data),
      .fetch_valid_i    (fetch_valid),
      .fetch_word_i     (fetch_word),
      .idx_queue_count_i(idx_queue_count),
      .fetch_take_o     (fetch_take),
      .lend_ok_i        (lend_ok_i),
      .lend_free_i      (lend_free),
      .lend_pending_i   (lend_pending),
      .lend_load_o      (lend_load),
      .rd_credit_ok_i   (rd_credit_ok),
      .rd_credit_free_i (rd_credit_free),
      .rd_valid_i       (rd_valid_o),
      .rd_waited_i      (rd_waited),
      .wr_data_ok_i     (wr_data_ok),
      .wr_head_i        (wr_head),
      .own_word_valid_i (own_word_valid),
      .tcdm_req_valid_o (tcdm_req_valid_o),
      .tcdm_req_o       (tcdm_req_o),
      .tcdm_gnt_i       (tcdm_gnt_i),
      .stage_o          (stage_q),
      .stage1_next_o    (stage1_d),
      .head_valid_o     (req_head_valid),
      .discard_read_o   (req_discard_read),
      .discard_idx_o    (req_discard_idx),
      .busy_next_o      (req_busy_d),
      .write_next_o     (req_write_d),
      .idx_next_o       (req_idx_d)
  );

  nj_stream_lend u_lend (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .hart_idx_i      (hart_idx_i),
      .load_i          (lend_load),
      .word_addr_i     (fetch_word),
      .free_o          (lend_free),
      .lend_req_valid_o(lend_req_valid_o),
      .lend_req_o      (lend_req_o),
      .lend_gnt_i      (lend_gnt_i),
      .lend_rsp_i      (lend_rsp_i),
      .word_valid_o    (lend_word_valid),
      .word_data_o     (lend_word_data),
      .word_err_o      (lend_word_err),
      .lost_o          (lend_lost),
      .pending_o       (lend_pending),
      .pending_next_o  (lend_pending_d),
      .discard_o       (lend_discard)
  );

  // -------------------------------------------------------------------------------------
  // Data side: response input register, FIFO, read credits, write reservations.
  // -------------------------------------------------------------------------------------
  nj_stream_rdata #(
      .Cfg(Cfg)
  ) u_rdata (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .rsp_stage_i   (stage_q[1]),
      .tcdm_rsp_i    (tcdm_rsp_i),
      .idx_valid_o   (own_word_valid),
      .idx_data_o    (own_word_data),
      .idx_err_o     (own_word_err),
      .rd_take_i     (req_load_data && !job_write_q),
      .rd_discard_i  (req_discard_read),
      .rd_credit_ok_o(rd_credit_ok),
      .rd_credit_free_o(rd_credit_free),
      .wr_take_i     (req_load_data && job_write_q),
      .wr_data_ok_o  (wr_data_ok),
      .wr_head_o     (wr_head),
      .rd_valid_o    (rd_valid_o),
      .rd_data_o     (rd_data_o),
      .rd_err_o      (rd_err_o),
      .rd_pop_i      (rd_pop_i),
      .wr_ready_o    (wr_ready_o),
      .wr_reserve_i  (wr_reserve_i),
      .wr_push_i     (wr_push_i),
      .wr_data_i     (wr_data_i),
      .mode_wr_next_o(mode_wr_d),
      .rd_waited_o   (rd_waited),
      .pop_err_o     (pop_err),
      .held_next_o   (data_held_d)
  );

  // A write's response error bit is taken into a register straight from the port (its load
  // enable is a function of the grant record only) and reported in the next cycle: WR_ERR,
  // ERROR. While it is held, drained_o, BUSY and DONE read as before the response, so the
  // stream fence and a status poll never see the job finished without its error.
  assign rsp_write_expect = stage_q[1].valid && !stage_q[1].meta.read &&
                            !stage_q[1].meta.idx && !stage_q[1].meta.drop &&
                            !stage_q[1].meta.bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_rsp_write_ctrl
    if (!rst_ni) begin
      rsp_write_valid_q <= 1'b0;
    end else begin
      rsp_write_valid_q <= rsp_write_expect;
    end
  end

  always_ff @(posedge clk_i) begin : proc_rsp_write_data
    if (rsp_write_expect) begin
      rsp_write_err_bit_q <= tcdm_rsp_i.err;
    end
  end

  assign rsp_write_err = rsp_write_valid_q && rsp_write_err_bit_q;

  // Index words into the element pipeline (one per cycle: the fetch port rule).
  assign word_valid = own_word_valid || lend_word_valid;
  assign word_data = lend_word_valid ? lend_word_data : own_word_data;
  assign word_err = lend_word_valid ? lend_word_err : own_word_err;

  // -------------------------------------------------------------------------------------
  // Index credits. Invariant (u_idx_credit): idx_credit_used equals the index fetches in
  // both request queues, both grant records and both response input registers, plus the
  // words in the index word buffer; at most IdxWords. Taken by a fetch loaded into either
  // request queue, given back when a word leaves the buffer (its first element is
  // unpacked), when a dropped index response arrives, and by a flush for the words it
  // discards. No same-cycle return: the give depends on the element pipeline's progress,
  // which depends on the request queue's load in the same cycle.
  // -------------------------------------------------------------------------------------
  always_comb begin : proc_idx_credit_give
    idx_credit_give_many = IdxCrWidth'(stage_q[1].valid && stage_q[1].meta.idx &&
                                       (stage_q[1].meta.drop || flush_i)) +
                           IdxCrWidth'(lend_lost) + IdxCrWidth'(lend_discard) +
                           IdxCrWidth'(req_discard_idx);
    if (flush_i) begin
      idx_credit_give_many = idx_credit_give_many + IdxCrWidth'(word_valid) + word_count;
    end
  end

  nj_stream_credit_cnt #(
      .Max       (IdxWords),
      .GiveBypass(1'b0)
  ) u_idx_credit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .take_i     (fetch_take),
      .give_i     (word_pop),
      .give_many_i(idx_credit_give_many),
      .avail_o    (idx_credit_ok),
      .used_o     (idx_credit_used),
      .used_next_o(idx_credit_used_next)
  );

  // -------------------------------------------------------------------------------------
  // Status.
  // -------------------------------------------------------------------------------------
  // A scatter element that failed its check is consumed without a write and reported like a
  // write error; a configuration error only sets ERROR.
  assign scatter_err = req_load_data && job_indirect_q && job_write_q && addr_bad &&
                       !elem_cfg_err;

  assign busy = agen_valid || req_head_valid || stage_q[0].valid || stage_q[1].valid ||
                lend_pending || !idx_empty || own_word_valid;
  assign idx_inflight_d = req_idx_d ||
                          (stage1_d.valid && stage1_d.meta.idx) ||
                          (stage_q[1].valid && stage_q[1].meta.idx && !stage_q[1].meta.drop &&
                           !flush_i) || lend_pending_d;
  assign busy_d = agen_valid_d || req_busy_d || stage1_d.valid ||
                  idx_busy_next || idx_inflight_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state_regs
    if (!rst_ni) begin
      drained_q <= 1'b1;
      wr_err_q <= 1'b0;
      error_q <= 1'b0;
      done_q <= 1'b0;
      flushed_q <= 1'b0;
      busy_q <= 1'b0;
      port_busy_q <= 1'b0;
      ready_q <= 1'b1;
    end else begin
      // Elements of a write job that failed the address check access nothing and do not
      // hold the drained state; index fetches in flight do (stream fence).
      drained_q <= !mode_wr_d && !req_write_d &&
                   !(stage1_d.valid && !stage1_d.meta.read && !stage1_d.meta.idx &&
                     !stage1_d.meta.bad) && !idx_inflight_d;
      wr_err_q <= rsp_write_err || scatter_err;
      if (error_clear) begin
        error_q <= 1'b0;
      end
      // A gather's error element sets ERROR only when popped.
      if ((req_load_data && addr_bad && !(job_indirect_q && !job_write_q && !elem_cfg_err)) ||
          rsp_write_err || pop_err) begin
        error_q <= 1'b1;
      end
      busy_q <= busy_d;
      port_busy_q <= busy_d || shadow_valid_d;
      if (launch) begin
        done_q <= 1'b0;
        flushed_q <= 1'b0;
      end else begin
        if (flush_i) flushed_q <= 1'b1;
        if (busy && !busy_d && !shadow_valid_q && !flushed_q && !flush_i) done_q <= 1'b1;
      end
      ready_q <= !shadow_valid_d;
    end
  end

  // active_o is a register: loaded with what busy || shadow_valid_q || data_held ||
  // scfg_rsp_o.valid || rsp_write_err || wr_err_q || !ready_q is after this cycle (the
  // bound checker compares the two). !ready_q follows shadow_valid_q.
  assign own_word_valid_d = stage_q[1].valid && stage_q[1].meta.idx && !stage_q[1].meta.drop &&
                            !flush_i;
  assign busy_next = agen_valid_d || req_busy_d || stage1_d.valid || lend_pending_d ||
                     idx_busy_next || own_word_valid_d;
  assign active_d = busy_next || shadow_valid_d || data_held_d || scfg_rsp_valid_d ||
                    (rsp_write_expect && tcdm_rsp_i.err) || rsp_write_err || scatter_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_active_reg
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= active_d;
    end
  end

  assign drained_o = drained_q && !rsp_write_err;
  assign wr_err_o = wr_err_q;
  assign port_busy_o = port_busy_q;
  assign active_o = active_q;

endmodule
