// nj_tcdm_arbiter_formal: proof harness of nj_tcdm_arbiter for SymbiYosys.
//
// Requests and next-state old flags are free inputs (any requester may request, withdraw
// and age in any cycle); reset is asserted in the first cycle and may be asserted again at
// any time. The properties are those of nj_tcdm_arbiter_formal_props (dv/assert/tcdm),
// which simulation binds to every arbiter; here it follows one requester, a free constant:
// grant one-hot or zero, only to a requester, present with any request, index matching; an
// aged request that stays requested is granted after at most NumReq - 1 grants to others.
module nj_tcdm_arbiter_formal #(
    parameter int unsigned NumReq = 41,
    localparam int unsigned IdxWidth = (NumReq > 1) ? $clog2(NumReq) : 1
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NumReq-1:0] req_i,
    input logic [NumReq-1:0] old_next_i
);

  logic [  NumReq-1:0] gnt;
  logic [IdxWidth-1:0] gnt_idx;
  logic                gnt_valid;

  nj_tcdm_arbiter #(
      .NumReq(NumReq)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .old_next_i (old_next_i),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  // The tracked requester: a free constant (a register that only keeps its initial value).
  logic [IdxWidth-1:0] track_q;

  always_ff @(posedge clk_i) begin : proc_track
    track_q <= track_q;
  end

  nj_tcdm_arbiter_formal_props #(
      .NumReq  (NumReq),
      .TrackAll(1'b0)
  ) u_formal_props (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .old_next_i (old_next_i),
      .gnt_i      (gnt),
      .gnt_idx_i  (gnt_idx),
      .gnt_valid_i(gnt_valid),
      .prio_mask_i(u_dut.prio_mask_q),
      .track_idx_i(track_q)
  );

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
    assume (track_q < IdxWidth'(NumReq));
  end

endmodule
