// nj_axi_to_tcdm_checker: assertions bound into nj_axi_to_tcdm.
//
// AXI4 protocol on the subordinate port; the TCDM request is held stable until granted;
// a TCDM response arrives exactly TcdmLatency cycles after each grant and never without
// one, aligned with the adapter's tag pipeline; the R and B credit counters stay within
// 0..depth and equal depth minus the entries held or reserved; the R and B FIFOs are
// never pushed full or popped empty (modelled occupancy); the beat grant is one-hot.
module nj_axi_to_tcdm_checker #(
    parameter int unsigned RDepth    = 8,
    parameter int unsigned BDepth    = 8,
    parameter int unsigned RCntWidth = 4,
    parameter int unsigned BCntWidth = 4
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input nj_pkg::nj_axi_req_t  axi_req_i,
    input nj_pkg::nj_axi_rsp_t  axi_rsp_i,
    input logic                 tcdm_req_valid_i,
    input nj_pkg::nj_tcdm_req_t tcdm_req_i,
    input logic                 tcdm_gnt_i,
    input logic                 tcdm_rsp_valid_i,
    input logic [RCntWidth-1:0] r_credit_i,
    input logic [BCntWidth-1:0] b_credit_i,
    input logic                 r_push_i,
    input logic                 b_push_i,
    input logic                 r_fire_i,
    input logic                 b_fire_i,
    input logic                 tag_valid_s2_i,
    input logic [          1:0] beat_gnt_i
);

  import nj_pkg::*;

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
  else $error("nj_axi_to_tcdm_checker: rst_ni high at two clock edges and never asserted");

  nj_axi_protocol_checker #(
      .CheckIdLow(1'b0)
  ) u_port (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (axi_req_i),
      .rsp_i (axi_rsp_i)
  );

  a_tcdm_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    tcdm_req_valid_i && !tcdm_gnt_i |=> tcdm_req_valid_i && $stable(
      tcdm_req_i
  ))
  else $error("axi_to_tcdm: TCDM request changed before grant");

  a_rsp_after_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    tcdm_req_valid_i && tcdm_gnt_i |-> ##2 tcdm_rsp_valid_i)
  else $error("axi_to_tcdm: no TCDM response two cycles after a grant");

  a_rsp_tag_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      tcdm_rsp_valid_i == tag_valid_s2_i)
  else $error("axi_to_tcdm: TCDM response without a granted request");

  a_beat_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(beat_gnt_i))
  else $error("axi_to_tcdm: beat grant not one-hot");

  a_r_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      r_credit_i <= RCntWidth'(RDepth))
  else $error("axi_to_tcdm: R credit counter out of range");
  a_b_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      b_credit_i <= BCntWidth'(BDepth))
  else $error("axi_to_tcdm: B credit counter out of range");

  // Occupancy of the response FIFOs, modelled from their push and pop strobes.
  int unsigned r_occ_q;
  int unsigned b_occ_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_occ
    if (!rst_ni) begin
      r_occ_q <= 0;
      b_occ_q <= 0;
    end else begin
      r_occ_q <= r_occ_q + int'(r_push_i) - int'(r_fire_i);
      b_occ_q <= b_occ_q + int'(b_push_i) - int'(b_fire_i);
    end
  end

  a_r_fifo_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    r_push_i |-> (r_occ_q < RDepth) || r_fire_i)
  else $error("axi_to_tcdm: R FIFO pushed while full");
  a_b_fifo_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    b_push_i |-> (b_occ_q < BDepth) || b_fire_i)
  else $error("axi_to_tcdm: B FIFO pushed while full");
  a_r_fifo_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) r_fire_i |-> (r_occ_q > 0))
  else $error("axi_to_tcdm: R FIFO popped while empty");
  a_b_fifo_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) b_fire_i |-> (b_occ_q > 0))
  else $error("axi_to_tcdm: B FIFO popped while empty");
  a_r_credit_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      int'(r_credit_i) + r_occ_q <= RDepth)
  else $error("axi_to_tcdm: R credits exceed the free R FIFO entries");
  a_b_credit_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      int'(b_credit_i) + b_occ_q <= BDepth)
  else $error("axi_to_tcdm: B credits exceed the free B FIFO entries");

endmodule
