// nj_stream_own_req: requests of a stream unit on its own TCDM port.
//
// Chooses the source of the next request (an index fetch routed to this port, else the next
// data element of the generator or the element pipeline), checks the element's address,
// builds the request word and loads it into a two-entry request queue
// (nj_stream_req_queue: its head register is presented, the grant only pops it); a
// two-stage grant record follows every grant to its response (TCDM latency 2). A source
// loads the queue while it is not full by its registered occupancy, in the cycle its credit
// (read credit, write data, index credit) is available. An index fetch goes to the
// partner's port (lend_load_o) when the port mux allows it and none is outstanding here, so
// index words return in fetch order. An element that fails the address check (addr_bad_o)
// is queued marked bad and leaves the head at once without being presented. A flush keeps
// the presented head (its response is dropped) and discards the entry behind it
// (discard_*_o: its credit returns). busy_next_o, write_next_o, idx_next_o: the queue and
// grant stage 0 after this cycle (stream fence, BUSY), independent of the grant;
// stage1_next_o: grant stage 1 after this cycle.
module nj_stream_own_req #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    // Element queue fill of nj_stream_idx below which an own-port index fetch goes ahead of
    // a data element: the fetch's cycles from its load here to its word at the unpack stage
    // (5; 4 where the index word buffer falls through).
    parameter int unsigned IdxUrgentCount = 5,
    localparam int unsigned IdxQueue = (2 * Cfg.StreamFifoDepth > 6) ?
        2 * Cfg.StreamFifoDepth : 6,
    localparam int unsigned IdxQueueCntWidth = $clog2(IdxQueue + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic [2:0]                     hart_idx_i,
    // running job
    input  logic                           job_write_i,
    input  logic                           job_indirect_i,
    input  logic                           job_err_i,
    input  logic [7:0]                     job_rep_i,
    // next data element (generator or element pipeline)
    input  logic                           data_valid_i,
    input  logic [31:0]                    data_addr_i,
    input  logic                           elem_bad_i,
    output logic                           addr_bad_o,
    output logic                           load_data_o,
    // index fetch of the element pipeline
    input  logic                           fetch_valid_i,
    input  logic [15:0]                    fetch_word_i,
    input  logic [IdxQueueCntWidth-1:0]    idx_queue_count_i,
    output logic                           fetch_take_o,
    // partner's port (lend requester)
    input  logic                           lend_ok_i,
    input  logic                           lend_free_i,
    input  logic                           lend_pending_i,
    output logic                           lend_load_o,
    // data side
    input  logic                           rd_credit_ok_i,
    input  logic                           rd_credit_free_i,
    input  logic                           rd_valid_i,
    input  logic                           rd_waited_i,
    input  logic                           wr_data_ok_i,
    input  logic [63:0]                    wr_head_i,
    input  logic                           own_word_valid_i,
    // TCDM master on the own port
    output logic                           tcdm_req_valid_o,
    output nj_pkg::nj_tcdm_req_t           tcdm_req_o,
    input  logic                           tcdm_gnt_i,
    // grant record and state
    output nj_pkg::nj_stream_stage_t [1:0] stage_o,
    output nj_pkg::nj_stream_stage_t       stage1_next_o,
    output logic                           head_valid_o,
    output logic                           discard_read_o,
    output logic                           discard_idx_o,
    output logic                           busy_next_o,
    output logic                           write_next_o,
    output logic                           idx_next_o
);

  import nj_pkg::*;

  localparam logic Flen64 = (Cfg.Flen == 64);
  localparam logic [11:0] WindowTag = Cfg.ClusterBase[31:20];
  localparam logic [19:0] TcdmLimit = 20'(Cfg.TcdmBytes);

  if (IdxUrgentCount < 1 || IdxUrgentCount > IdxQueue) begin : gen_urgent_check
    $error("nj_stream_own_req: IdxUrgentCount must be 1 to the element queue's depth");
  end

  typedef struct packed {
    nj_tcdm_req_t    req;
    nj_stream_meta_t meta;
  } req_entry_t;

  logic                  head_valid;
  logic                  head_show;
  req_entry_t            head;
  logic                  head_drop;
  nj_stream_meta_t       head_meta;
  logic                  discard;
  req_entry_t            discard_entry;
  logic [1:0]            slot_valid;
  req_entry_t [1:0]      slot;
  logic                  full;
  logic                  gnt;
  logic                  load_idx;
  logic                  load;
  logic                  idx_pending;
  logic                  own_idx_pending;
  logic                  route_lend;
  logic                  data_ok;
  logic                  data_ready_early;
  logic                  idx_urgent;
  nj_tcdm_req_t          req_new;
  nj_stream_meta_t       meta_new;
  nj_stream_stage_t [1:0] stage_q;
  nj_stream_stage_t [1:0] stage_d;
  logic                  unused_discard_fields;

  // An element is accessed only inside the implemented TCDM and aligned to Flen/8 bytes.
  always_comb begin : proc_addr_check
    addr_bad_o = (data_addr_i[31:20] != WindowTag) || (data_addr_i[19:0] >= TcdmLimit);
    if (Flen64) begin
      addr_bad_o = addr_bad_o || (data_addr_i[2:0] != 3'b000);
    end else begin
      addr_bad_o = addr_bad_o || (data_addr_i[1:0] != 2'b00);
    end
    if (job_indirect_i) begin
      addr_bad_o = addr_bad_o || elem_bad_i;
    end else begin
      addr_bad_o = addr_bad_o || (job_write_i && job_err_i);
    end
  end

  // -------------------------------------------------------------------------------------
  // Source choice. Index fetches switch port only when none is outstanding on the other
  // one, so index words return in fetch order.
  // -------------------------------------------------------------------------------------
  assign idx_pending = (slot_valid[0] && slot[0].meta.idx) ||
                       (slot_valid[1] && slot[1].meta.idx);
  assign own_idx_pending = idx_pending ||
                           (stage_q[0].valid && stage_q[0].meta.idx) ||
                           (stage_q[1].valid && stage_q[1].meta.idx) || own_word_valid_i;
  assign route_lend = lend_ok_i && !own_idx_pending;

  assign data_ok = job_write_i ? wr_data_ok_i : rd_credit_ok_i;
  assign lend_load_o = fetch_valid_i && route_lend && lend_free_i;
  // An index fetch on the own port goes ahead of the next data element when fewer
  // descriptors wait in the element queue than the fetch takes cycles to bring its word to
  // the unpack stage (the element pipeline would run dry), or when the element is not
  // expected to load in this cycle (no element; no read credit free and no head element
  // whose pop would return one, or the head element left unpopped in the last cycle; no
  // write data). Otherwise it waits for the data side's next idle cycle instead of
  // displacing an element. The choice uses registers only, so the FP subsystem's pop does
  // not reach the walk through it.
  assign data_ready_early = data_valid_i &&
                            (job_write_i ? wr_data_ok_i :
                             (rd_credit_free_i || (rd_valid_i && !rd_waited_i)));
  assign idx_urgent = (idx_queue_count_i < IdxQueueCntWidth'(IdxUrgentCount));
  assign load_idx = fetch_valid_i && !route_lend && !lend_pending_i && !full &&
                      (idx_urgent || !data_ready_early);
  assign load_data_o = data_valid_i && !full && !flush_i && data_ok && !load_idx;
  assign load = load_idx || load_data_o;
  assign fetch_take_o = lend_load_o || load_idx;

  // -------------------------------------------------------------------------------------
  // Request word and queue.
  // -------------------------------------------------------------------------------------
  always_comb begin : proc_req_new
    req_new.addr = load_idx ? fetch_word_i : data_addr_i[18:3];
    req_new.we = job_write_i && !load_idx;
    req_new.be = 8'hff;
    req_new.wdata = wr_head_i;
    if (!Flen64) begin
      req_new.wdata = {2{wr_head_i[31:0]}};
      if (job_write_i && !load_idx) begin
        req_new.be = data_addr_i[2] ? 8'hf0 : 8'h0f;
      end
    end
    req_new.amo = TcdmAmoNone;
    req_new.hart = hart_idx_i;
    meta_new.read = !job_write_i && !load_idx;
    meta_new.idx = load_idx;
    meta_new.half = data_addr_i[2];
    meta_new.rep = job_rep_i;
    meta_new.bad = addr_bad_o && !load_idx;
    meta_new.drop = 1'b0;
  end

  // The grant only pops the queue's head (a checked entry that is not presented leaves at
  // once).
  assign gnt = head_valid && (tcdm_gnt_i || head.meta.bad);

  nj_stream_req_queue #(
      .data_t(req_entry_t)
  ) u_req_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .push_i        (load),
      .push_data_i   ('{req: req_new, meta: meta_new}),
      .push_show_i   (!meta_new.bad),
      .full_o        (full),
      .head_valid_o  (head_valid),
      .head_show_o   (head_show),
      .head_o        (head),
      .head_drop_o   (head_drop),
      .pop_i         (gnt),
      .discard_o     (discard),
      .discard_data_o(discard_entry),
      .slot_valid_o  (slot_valid),
      .slot_data_o   (slot)
  );

  assign unused_discard_fields = ^{discard_entry.req, discard_entry.meta.half,
                                   discard_entry.meta.rep, discard_entry.meta.bad,
                                   discard_entry.meta.drop};
  assign discard_read_o = discard && discard_entry.meta.read;
  assign discard_idx_o = discard && discard_entry.meta.idx;

  always_comb begin : proc_head_meta
    head_meta = head.meta;
    head_meta.drop = head_drop;
  end

  // head_show = head_valid && !head.meta.bad, from a register of its own (the request leaves
  // a flop with no gate after it; bound checker).
  assign tcdm_req_valid_o = head_show;
  assign tcdm_req_o = head.req;

  // The queue and grant stage 0 together after this cycle (BUSY, stream fence): the grant
  // only moves the head from one to the other, so these do not depend on it. A flush keeps
  // only the head; no load in a flush cycle.
  always_comb begin : proc_state_next
    busy_next_o = head_valid || load;
    write_next_o = head_valid && head.req.we && !head.meta.bad;
    idx_next_o = head_valid && head.meta.idx;
    if (!flush_i) begin
      for (int unsigned i = 0; i < 2; i++) begin
        write_next_o = write_next_o || (slot_valid[i] && slot[i].req.we && !slot[i].meta.bad);
      end
      idx_next_o = idx_pending || load_idx;
      write_next_o = write_next_o || (load && req_new.we && !meta_new.bad);
    end
  end

  // -------------------------------------------------------------------------------------
  // Grant record: stage 0 the cycle after the grant, stage 1 the response cycle.
  // -------------------------------------------------------------------------------------
  always_comb begin : proc_stage_next
    stage_d[0].valid = gnt;
    stage_d[0].meta = head_meta;
    stage_d[1] = stage_q[0];
    if (flush_i) begin
      stage_d[0].meta.drop = 1'b1;
      stage_d[1].meta.drop = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_stage_regs
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= stage_d;
    end
  end

  assign stage_o = stage_q;
  assign stage1_next_o = stage_d[1];
  assign head_valid_o = head_valid;

endmodule
