// nj_dma_lane_checker: one TCDM lane of the DMA engine.
//
// The TCDM request is held stable until granted; a response arrives exactly TcdmLatency
// cycles after each grant and never without one (aligned with the lane's tag pipeline,
// which also carries the entries that make no request); the read credit counter stays in
// 0..RspDepth and equals RspDepth minus the reads held in the request register, the tag
// pipeline and the response FIFO, so the response FIFO always has room for a response.
// The registered outputs equal the expressions they replace: the request valid is the
// request register's valid and access bit, the end token stage 2's end token, each *_next_o
// the output's value one cycle later; the response head and its FIFO behave as one FIFO
// without fall-through (a reference queue of the responses, in order, visible one cycle
// after their push), and the FIFO behind the head holds entries only while the head does.
module nj_dma_lane_checker #(
    parameter int unsigned RspDepth    = 4,
    parameter int unsigned CreditWidth = 3
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   tcdm_req_valid_i,
    input nj_pkg::nj_tcdm_req_t   tcdm_req_i,
    input logic                   tcdm_gnt_i,
    input nj_pkg::nj_tcdm_rsp_t   tcdm_rsp_i,
    input logic                   tag_valid_s2_i,
    input logic                   tag_access_s2_i,
    input logic [CreditWidth-1:0] credit_i,
    input logic                   rd_pop_i,
    input logic                   rsp_pop_i,
    input logic [1:0]             pick_i,
    // registered outputs and the expressions they replace
    input logic                   slice_valid_i,
    input logic                   slice_access_i,
    input logic                   tag_write_s2_i,
    input logic                   tag_end_s2_i,
    input logic                   wr_end_i,
    input logic                   wr_end_next_i,
    input logic                   wr_ready_i,
    input logic                   wr_ready_next_i,
    input logic                   rsp_valid_i,
    input logic                   rsp_valid_next_i,
    input nj_dma_pkg::nj_dma_tag_t rsp_tag_i,
    input nj_pkg::nj_tcdm_data_t  rsp_data_i,
    input logic                   rsp_err_i,
    input logic                   rsp_push_i,
    input nj_dma_pkg::nj_dma_tag_t rsp_push_tag_i,
    input nj_pkg::nj_tcdm_data_t  rsp_push_data_i,
    input logic                   rsp_push_err_i,
    input logic                   rsp_fifo_valid_i
);

  // Reset seen: the properties hold once the checker has seen its reset asserted. A reset
  // net that starts low has no falling edge, so the flops it resets (and this checker's
  // own state) keep random initial values up to the first clock edge, where a reset net
  // driven by a synchronizer flop may still show its random initial high value. A reset
  // never seen asserted while its clock runs fails the rst_seen assertion (never disabled).
  logic rst_seen_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  a_rst_seen :
  assert property (@(posedge clk_i) disable iff (1'b0)
      rst_ni && !rst_seen_q |=> !rst_ni || rst_seen_q)
  else $error("nj_dma_lane_checker: rst_ni high at two clock edges and never asserted");

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    tcdm_req_valid_i && !tcdm_gnt_i |=> tcdm_req_valid_i && $stable(
      tcdm_req_i
  ))
  else $error("dma lane: TCDM request changed before grant");

  a_rsp_after_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    tcdm_req_valid_i && tcdm_gnt_i |-> ##2 tcdm_rsp_i.valid)
  else $error("dma lane: no TCDM response two cycles after a grant");

  a_rsp_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    tcdm_rsp_i.valid == (tag_valid_s2_i && tag_access_s2_i))
  else $error("dma lane: TCDM response not aligned with an issued access");

  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      credit_i <= CreditWidth'(RspDepth))
  else $error("dma lane: read credit counter out of range");

  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(pick_i))
  else $error("dma lane: read/write choice not one-hot");

  // Reads held between the credit take and the response FIFO pop, modelled.
  int unsigned reads_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_reads
    if (!rst_ni) begin
      reads_q <= 0;
    end else begin
      reads_q <= reads_q + int'(rd_pop_i) - int'(rsp_pop_i);
    end
  end

  a_req_valid_reg :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    tcdm_req_valid_i == (slice_valid_i && slice_access_i))
  else $error("dma lane: request valid register differs from the request register's access");

  a_wr_end_reg :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    wr_end_i == (tag_valid_s2_i && tag_write_s2_i && tag_end_s2_i))
  else $error("dma lane: end token register differs from stage 2's end token");

  a_wr_end_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) 1'b1 |=> wr_end_i == $past(
      wr_end_next_i
  ))
  else $error("dma lane: wr_end_next_o was not the next wr_end_o");

  a_wr_ready_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      1'b1 |=> wr_ready_i == $past(
      wr_ready_next_i
  ))
  else $error("dma lane: wr_ready_next_o was not the next wr_ready_o");

  a_rsp_valid_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      1'b1 |=> rsp_valid_i == $past(
      rsp_valid_next_i
  ))
  else $error("dma lane: rsp_valid_next_o was not the next rsp_valid_o");

  a_rsp_fifo_behind_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      rsp_fifo_valid_i |-> rsp_valid_i)
  else $error("dma lane: responses behind an empty response head");

  // Reference FIFO of the read responses: pushed in stage 2, visible from the next cycle.
  typedef struct packed {
    nj_pkg::nj_tcdm_data_t data;
    logic err;
    nj_dma_pkg::nj_dma_tag_t tag;
  } ref_rsp_t;

  ref_rsp_t ref_q[$];
  ref_rsp_t ref_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ref
    if (!rst_ni) begin
      ref_q.delete();
    end else begin
      if (rsp_valid_i && rsp_pop_i && (ref_q.size() != 0)) begin
        void'(ref_q.pop_front());
      end
      if (rsp_push_i) begin
        ref_q.push_back('{data: rsp_push_data_i, err: rsp_push_err_i, tag: rsp_push_tag_i});
      end
    end
  end

  assign ref_head = (ref_q.size() != 0) ? ref_q[0] : '0;

  a_rsp_valid_ref :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      rsp_valid_i == (ref_q.size() != 0))
  else $error("dma lane: response valid with %0d responses held", ref_q.size());

  a_rsp_head_ref :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    rsp_valid_i |-> (rsp_data_i == ref_head.data) && (rsp_err_i == ref_head.err) &&
    (rsp_tag_i == ref_head.tag))
  else $error("dma lane: response head is not the oldest response held");

  a_credit_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      int'(credit_i) + reads_q == RspDepth)
  else $error("dma lane: credits and reads in flight do not add up to the FIFO depth");

endmodule
