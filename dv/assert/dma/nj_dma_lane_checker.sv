// nj_dma_lane_checker: one TCDM lane of the DMA engine.
//
// The TCDM request is held stable until granted; a response arrives exactly TcdmLatency
// cycles after each grant and never without one (aligned with the lane's tag pipeline,
// which also carries the entries that make no request); the read credit counter stays in
// 0..RspDepth and equals RspDepth minus the reads held in the request register, the tag
// pipeline and the response FIFO, so the response FIFO always has room for a response.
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
    input logic [1:0]             pick_i
);

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tcdm_req_valid_i && !tcdm_gnt_i |=> tcdm_req_valid_i && $stable(
      tcdm_req_i
  ))
  else $error("dma lane: TCDM request changed before grant");

  a_rsp_after_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tcdm_req_valid_i && tcdm_gnt_i |-> ##2 tcdm_rsp_i.valid)
  else $error("dma lane: no TCDM response two cycles after a grant");

  a_rsp_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tcdm_rsp_i.valid == (tag_valid_s2_i && tag_access_s2_i))
  else $error("dma lane: TCDM response not aligned with an issued access");

  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_i <= CreditWidth'(RspDepth))
  else $error("dma lane: read credit counter out of range");

  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick_i))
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

  a_credit_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(credit_i) + reads_q == RspDepth)
  else $error("dma lane: credits and reads in flight do not add up to the FIFO depth");

endmodule
