// nj_dma_lane_formal_props: proved properties of a DMA TCDM lane's read credits
// (nj_dma_lane; bound from nj_dma_formal_bind in simulation and from the proof harness in
// dv/formal).
//
// A credit is taken when a read leaves the read request FIFO for the request register and
// returned when its response leaves the response FIFO. A shadow count of reads in flight
// (taken minus returned) gives the credits in use. Properties: credit_i plus the credits in
// use equals RspDepth, so the credit count stays within [0, RspDepth]; a read is taken only
// with a credit; every read response finds room in the response FIFO (no response without
// a credit: a push into a full response FIFO would be lost, as the lane does not look at
// its ready). Under FORMAL the properties are immediate assertions; otherwise concurrent
// assertions.
module nj_dma_lane_formal_props #(
    parameter int unsigned RspDepth = 4,
    localparam int unsigned CreditWidth = $clog2(RspDepth + 1)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [CreditWidth-1:0] credit_i,
    input logic                   rd_take_i,
    input logic                   rsp_pop_i,
    input logic                   rsp_push_i,
    input logic                   rsp_push_ready_i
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
  else $error("nj_dma_lane_formal_props: rst_ni high at two clock edges and never asserted");
`endif

  logic [CreditWidth:0] in_use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_in_use
    if (!rst_ni) begin
      in_use_q <= '0;
    end else begin
      in_use_q <= in_use_q + (CreditWidth + 1)'(rd_take_i) - (CreditWidth + 1)'(rsp_pop_i);
    end
  end

`ifdef FORMAL
  always_comb begin : proc_assert
    if (rst_ni) begin
      assert ((CreditWidth + 1)'(credit_i) + in_use_q == (CreditWidth + 1)'(RspDepth));
      assert (credit_i <= CreditWidth'(RspDepth));
      if (rd_take_i) assert (credit_i != '0);
      if (rsp_push_i) assert (rsp_push_ready_i);
    end
  end

  always_comb begin : proc_cover
    if (rst_ni) begin
      cover (credit_i == '0);
    end
  end
`else
  a_credit_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    (CreditWidth + 1)'(credit_i) + in_use_q == (CreditWidth + 1)'(RspDepth))
  else $error("dma lane: %0d credits with %0d reads in flight", credit_i, in_use_q);

  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      credit_i <= CreditWidth'(RspDepth))
  else $error("dma lane: %0d credits", credit_i);

  a_take_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      rd_take_i |-> credit_i != '0)
  else $error("dma lane: read requested without a credit");

  a_rsp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      rsp_push_i |-> rsp_push_ready_i)
  else $error("dma lane: read response into a full response FIFO");
`endif

endmodule
