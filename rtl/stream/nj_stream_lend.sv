// nj_stream_lend: index fetches of a stream unit on its partner unit's TCDM port.
//
// A request register (loaded with load_i when free_o; req and payload leave it, the grant
// only frees it), a two-stage record of grants (TCDM latency 2) and a response input
// register: the response goes straight from the port into a register (only its load enable,
// from the grant record), and leaves as an index word in the next cycle (word_valid_o).
// flush_i marks the presented request and the recorded grants: a presented request stays
// until granted (TCDM rule) and the marked responses are dropped on arrival (lost_o: their
// index credits return). pending_o: a fetch is presented, granted or in the response
// register; pending_next_o is its value after this cycle (stream fence, BUSY).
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
    output logic                 pending_next_o
);

  typedef struct packed {
    logic valid;
    logic drop;
  } stage_t;

  logic         req_valid_q;
  logic         req_valid_d;
  logic [15:0]  addr_q;
  logic         drop_q;
  logic         gnt;
  stage_t [1:0] stage_q;
  stage_t [1:0] stage_d;
  logic         rsp_take;
  logic         rsp_valid_q;
  logic [63:0]  rsp_data_q;
  logic         rsp_err_q;

  assign gnt = req_valid_q && lend_gnt_i;
  assign free_o = !req_valid_q || gnt;
  assign req_valid_d = load_i || (req_valid_q && !gnt);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_req_ctrl
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      drop_q <= 1'b0;
    end else begin
      req_valid_q <= req_valid_d;
      if (load_i) begin
        drop_q <= 1'b0;
      end else if (flush_i) begin
        drop_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_req_data
    if (load_i) begin
      addr_q <= word_addr_i;
    end
  end

  always_comb begin : proc_req
    lend_req_o = '0;
    lend_req_o.addr = addr_q;
    lend_req_o.be = 8'hff;
    lend_req_o.amo = nj_pkg::TcdmAmoNone;
    lend_req_o.hart = hart_idx_i;
  end

  assign lend_req_valid_o = req_valid_q;

  // Grant record: stage 0 the cycle after the grant, stage 1 the response cycle.
  always_comb begin : proc_stage_next
    stage_d[0].valid = gnt;
    stage_d[0].drop = drop_q || flush_i;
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
  assign pending_o = req_valid_q || stage_q[0].valid || stage_q[1].valid || rsp_valid_q;
  assign pending_next_o = req_valid_d || stage_d[0].valid || stage_d[1].valid || rsp_take;

endmodule
