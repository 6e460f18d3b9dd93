// nj_stream_formal_props: proved properties of a stream unit's read and index credits
// (nj_stream with its data side nj_stream_rdata; bound from nj_stream_formal_bind.sv in
// simulation, instantiated by the proof harness in dv/formal).
//
// Interface rules of the FP subsystem and the TCDM (assumptions in the proof, assertions in
// simulation): rd_pop_i only while rd_valid_o; wr_reserve_i only while wr_ready_o;
// wr_push_i only into a reserved slot (one held or reserved in the same cycle); no write
// reservation while the running job has read elements left (a program writes a stream
// register only while its job writes: wr_ready_o is registered, so a reservation in the
// cycle a read request is loaded would put both directions into the FIFO); grants on the
// own and the partner's port only for presented requests. Read credits (RdDepth + 1: the
// FIFO's read entries and the response input register): the count in use equals the data
// reads in the request queue and the grant record (dropped or not), plus the input
// register holding read data, plus the FIFO entries of a read job; it never exceeds
// RdDepth + 1 and never goes below zero; the reads in flight that are not dropped plus the
// held read data never exceed the read credits (the credits in use never exceed the free
// entries); every read response finds room: it never lands in an input register that must
// keep its data, and the FIFO never takes a push while full. Index credits: within IdxWords
// and never below zero. Under FORMAL the rules are assumptions and the properties immediate
// assertions; otherwise all are concurrent assertions.
module nj_stream_formal_props #(
    parameter int unsigned RdDepth = 4,
    parameter int unsigned StoreDepth = 8,
    parameter int unsigned IdxWords = 4,
    localparam int unsigned RdCredits = RdDepth + 1,
    localparam int unsigned CntWidth = $clog2(StoreDepth + 1),
    localparam int unsigned RdCrWidth = $clog2(RdCredits + 1),
    localparam int unsigned IdxCrWidth = $clog2(IdxWords + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  flush_i,
    // FP subsystem side
    input logic                  rd_valid_o,
    input logic                  rd_pop_i,
    input logic                  wr_ready_o,
    input logic                  wr_reserve_i,
    input logic                  wr_push_i,
    input logic [  CntWidth-1:0] wr_resv_i,
    // TCDM ports
    input logic                  tcdm_req_valid_o,
    input logic                  tcdm_gnt_i,
    input logic                  lend_req_valid_o,
    input logic                  lend_gnt_i,
    // job
    input logic                  data_valid_i,
    input logic                  job_write_i,
    // request queue slots and grant record (valid, data read, dropped)
    input logic [           1:0] req_valid_i,
    input logic [           1:0] req_read_i,
    input logic [           1:0] req_drop_i,
    input logic [           1:0] stage_valid_i,
    input logic [           1:0] stage_read_i,
    input logic [           1:0] stage_drop_i,
    // data side: input register, FIFO, read credits
    input logic                  inreg_data_i,
    input logic                  inreg_keep_i,
    input logic                  rsp_take_i,
    input logic                  rsp_take_read_i,
    input logic [  CntWidth-1:0] fifo_count_i,
    input logic                  fifo_push_i,
    input logic                  fifo_pop_i,
    input logic                  mode_wr_i,
    input logic                  rd_take_i,
    input logic                  rd_give_i,
    input logic [ RdCrWidth-1:0] rd_give_many_i,
    input logic [ RdCrWidth-1:0] rd_used_i,
    // index credits
    input logic                  idx_take_i,
    input logic                  idx_give_i,
    input logic [IdxCrWidth-1:0] idx_give_many_i,
    input logic [IdxCrWidth-1:0] idx_used_i
);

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
  else $error("nj_stream_formal_props: rst_ni high at two clock edges and never asserted");
`endif

  typedef logic [RdCrWidth+1:0] rd_sum_t;
  typedef logic [IdxCrWidth+1:0] idx_sum_t;

  rd_sum_t rd_claimed;
  rd_sum_t rd_live;
  rd_sum_t rd_held;
  logic    pop_legal;
  logic    reserve_legal;
  logic    push_legal;
  logic    dir_legal;
  logic    gnt_legal;
  logic    lend_gnt_legal;

  // Credits claimed by data reads, as the counter is to hold them.
  assign rd_claimed = rd_sum_t'(req_valid_i[0] && req_read_i[0]) +
                      rd_sum_t'(req_valid_i[1] && req_read_i[1]) +
                      rd_sum_t'(stage_valid_i[0] && stage_read_i[0]) +
                      rd_sum_t'(stage_valid_i[1] && stage_read_i[1]) +
                      rd_sum_t'(inreg_data_i) + (mode_wr_i ? '0 : rd_sum_t'(fifo_count_i));
  // Reads whose data will arrive, and read data held.
  assign rd_live = rd_sum_t'(req_valid_i[0] && req_read_i[0] && !req_drop_i[0]) +
                   rd_sum_t'(req_valid_i[1] && req_read_i[1] && !req_drop_i[1]) +
                   rd_sum_t'(stage_valid_i[0] && stage_read_i[0] && !stage_drop_i[0]) +
                   rd_sum_t'(stage_valid_i[1] && stage_read_i[1] && !stage_drop_i[1]);
  assign rd_held = rd_sum_t'(inreg_data_i) + (mode_wr_i ? '0 : rd_sum_t'(fifo_count_i));

  assign pop_legal = !rd_pop_i || rd_valid_o;
  assign reserve_legal = !wr_reserve_i || wr_ready_o;
  assign push_legal = !wr_push_i || (wr_resv_i != '0) || wr_reserve_i;
  assign dir_legal = !wr_reserve_i || !data_valid_i || job_write_i;
  assign gnt_legal = !tcdm_gnt_i || tcdm_req_valid_o;
  assign lend_gnt_legal = !lend_gnt_i || lend_req_valid_o;

`ifdef FORMAL
  always_comb begin : proc_assume
    if (rst_ni) begin
      assume (pop_legal);
      assume (reserve_legal);
      assume (push_legal);
      assume (dir_legal);
      assume (gnt_legal);
      assume (lend_gnt_legal);
    end
  end

  always_comb begin : proc_assert
    if (rst_ni) begin
      assert (rd_sum_t'(rd_used_i) == rd_claimed);
      assert (rd_used_i <= RdCrWidth'(RdCredits));
      assert (rd_sum_t'(rd_used_i) + rd_sum_t'(rd_take_i) >=
              rd_sum_t'(rd_give_i) + rd_sum_t'(rd_give_many_i));
      assert (rd_live + rd_held <= rd_sum_t'(RdCredits));
      if (mode_wr_i) assert (rd_live == '0);
      if (rsp_take_i) assert (!inreg_keep_i);
      if (fifo_push_i) assert ((fifo_count_i < CntWidth'(StoreDepth)) || fifo_pop_i);
      assert (idx_used_i <= IdxCrWidth'(IdxWords));
      assert (idx_sum_t'(idx_used_i) + idx_sum_t'(idx_take_i) >=
              idx_sum_t'(idx_give_i) + idx_sum_t'(idx_give_many_i));
    end
  end

  always_comb begin : proc_cover
    if (rst_ni) begin
      cover (rd_used_i == RdCrWidth'(RdCredits));
      cover (idx_used_i == IdxCrWidth'(IdxWords));
    end
  end
`else
  a_pop_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) pop_legal)
  else $error("stream: rd_pop_i without rd_valid_o");

  a_reserve_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) reserve_legal)
  else $error("stream: wr_reserve_i without wr_ready_o");

  a_push_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) push_legal)
  else $error("stream: wr_push_i without a reserved slot");

  a_dir_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) dir_legal)
  else $error("stream: write slot reserved while a read job has elements left");

  a_gnt_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      gnt_legal && lend_gnt_legal)
  else $error("stream: grant without a request");

  a_rd_credit_claimed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      rd_sum_t'(rd_used_i) == rd_claimed)
  else $error("stream: %0d read credits in use, %0d claimed", rd_used_i, rd_claimed);

  a_rd_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      rd_used_i <= RdCrWidth'(RdCredits))
  else $error("stream: %0d read credits in use", rd_used_i);

  a_rd_credit_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    rd_sum_t'(rd_used_i) + rd_sum_t'(rd_take_i) >=
    rd_sum_t'(rd_give_i) + rd_sum_t'(rd_give_many_i))
  else $error("stream: read credits returned below zero");

  a_credits_free_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      rd_live + rd_held <= rd_sum_t'(RdCredits))
  else $error("stream: %0d reads in flight with %0d held", rd_live, rd_held);

  a_write_mode_no_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      mode_wr_i |-> rd_live == '0)
  else $error("stream: reads in flight in write mode");

  a_rsp_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      rsp_take_i |-> !inreg_keep_i)
  else $error("stream: response into an input register that keeps read data");

  a_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    fifo_push_i |-> (fifo_count_i < CntWidth'(StoreDepth)) || fifo_pop_i)
  else $error("stream: push into a full FIFO");

  a_idx_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      idx_used_i <= IdxCrWidth'(IdxWords))
  else $error("stream: %0d index credits in use", idx_used_i);

  a_idx_credit_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    idx_sum_t'(idx_used_i) + idx_sum_t'(idx_take_i) >=
    idx_sum_t'(idx_give_i) + idx_sum_t'(idx_give_many_i))
  else $error("stream: index credits returned below zero");
`endif

endmodule
