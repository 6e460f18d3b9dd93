// nj_stream_lend: index fetches of a stream unit on its partner unit's TCDM port.
//
// A two-entry request queue (nj_stream_req_queue: loaded with load_i while free_o, which is
// a function of registers only; req and payload leave its head, the grant only pops it), a
// two-stage record of grants (TCDM latency 2) and a response input register: the response
// goes straight from the port into a register (only its load enable, from the grant
// record), and leaves as an index word in the next cycle (word_valid_o). flush_i marks the
// presented request and the recorded grants: a presented request stays until granted (TCDM
// rule) and the marked responses are dropped on arrival (lost_o: their index credits
// return); the queued fetch behind the head is discarded (discard_o: its credit returns).
// pending_o: a fetch is queued, granted or in the response register; pending_next_o is its
// value after this cycle (stream fence, BUSY).
module nj_stream_lend (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 flush_i,
    input  logic [2:0]           hart_idx_i,
    // fetch from the element pipeline
    input  logic                 load_i,
    input  logic [15:0]          word_addr_i,
    output logic                 free_o,
    // TCDM master on the partner's port
    output logic                 lend_req_valid_o,
    output nj_pkg::nj_tcdm_req_t lend_req_o,
    input  logic                 lend_gnt_i,
    input  nj_pkg::nj_tcdm_rsp_t lend_rsp_i,
    // index words and state
    output logic                 word_valid_o,
    output logic [63:0]          word_data_o,
    output logic                 word_err_o,
    output logic                 lost_o,
    output logic                 pending_o,
    output logic                 pending_next_o,
    output logic                 discard_o
);

  typedef struct packed {
    logic valid;
    logic drop;
  } stage_t;

  logic         req_valid;
  logic         req_show;
  logic         req_full;
  logic [15:0]  addr;
  logic         drop;
  logic [15:0]  unused_discard_addr;
  logic [1:0]   unused_slot_valid;
  logic [1:0][15:0] unused_slot_addr;
  logic         unused_slots;
  logic         gnt;
  stage_t [1:0] stage_q;
  stage_t [1:0] stage_d;
  logic         rsp_take;
  logic         rsp_valid_q;
  logic [63:0]  rsp_data_q;
  logic         rsp_err_q;

  assign gnt = req_valid && lend_gnt_i;
  assign free_o = !req_full;

  nj_stream_req_queue #(
      .data_t(logic [15:0])
  ) u_req_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .push_i           (load_i),
      .push_data_i      (word_addr_i),
      .push_show_i      (1'b1),
      .full_o           (req_full),
      .head_valid_o     (req_valid),
      .head_show_o      (req_show),
      .head_o           (addr),
      .head_drop_o      (drop),
      .pop_i            (gnt),
      .discard_o        (discard_o),
      .discard_data_o   (unused_discard_addr),
      .slot_valid_o     (unused_slot_valid),
      .slot_data_o      (unused_slot_addr)
  );

  // Index fetches carry no payload but the address: only the head's state is used here.
  assign unused_slots = ^{unused_discard_addr, unused_slot_valid, unused_slot_addr};

  always_comb begin : proc_req
    lend_req_o = '0;
    lend_req_o.addr = addr;
    lend_req_o.be = 8'hff;
    lend_req_o.amo = nj_pkg::TcdmAmoNone;
    lend_req_o.hart = hart_idx_i;
  end

  // Every queued fetch is presented: req_show equals req_valid, a register of its own.
  assign lend_req_valid_o = req_show;

  // Grant record: stage 0 the cycle after the grant, stage 1 the response cycle.
  always_comb begin : proc_stage_next
    stage_d[0].valid = gnt;
    stage_d[0].drop = drop || flush_i;
    stage_d[1].valid = stage_q[0].valid;
    stage_d[1].drop = stage_q[0].drop || flush_i;
  end

  assign rsp_take = stage_q[1].valid && !stage_q[1].drop && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_stage_regs
    if (!rst_ni) begin
      stage_q <= '0;
      rsp_valid_q <= 1'b0;
    end else begin
      stage_q <= stage_d;
      rsp_valid_q <= rsp_take;
    end
  end

  always_ff @(posedge clk_i) begin : proc_rsp_data
    if (rsp_take) begin
      rsp_data_q <= lend_rsp_i.rdata;
      rsp_err_q <= lend_rsp_i.err;
    end
  end

  assign word_valid_o = rsp_valid_q;
  assign word_data_o = rsp_data_q;
  assign word_err_o = rsp_err_q;
  assign lost_o = stage_q[1].valid && (stage_q[1].drop || flush_i);
  assign pending_o = req_valid || stage_q[0].valid || stage_q[1].valid || rsp_valid_q;
  // A queued fetch stays in the queue or moves to the grant record: the queue and stage 0
  // together after this cycle, without the grant (which only moves a fetch between them).
  assign pending_next_o = req_valid || load_i || stage_d[1].valid || rsp_take;

endmodule
