// nj_rr_arbiter_formal: proof harness of nj_rr_arbiter for SymbiYosys (immediate
// assertions only).
//
// Requests and advance_i are free; reset is asserted in the first cycle and may be asserted
// again at any time. Proved: the grant is one-hot or zero, grants only a requester, is
// present whenever a request is (with gnt_valid_o and gnt_idx_o naming the same
// requester), stays on the same requester while advance_i is low and the requests do not
// change, and a requester that keeps requesting is granted within NumReq advances: a
// counter per requester counts the taken grants that pass over it and must stay below
// NumReq. Without FORMAL the same properties are concurrent assertions for simulation.
module nj_rr_arbiter_formal #(
    parameter int unsigned NumReq = 4,
    localparam int unsigned IdxWidth = (NumReq > 1) ? $clog2(NumReq) : 1,
    localparam int unsigned PassWidth = $clog2(NumReq + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [NumReq-1:0] req_i,
    input logic              advance_i
);

  logic [  NumReq-1:0] gnt;
  logic [IdxWidth-1:0] gnt_idx;
  logic                gnt_valid;

  nj_rr_arbiter #(
      .NumReq(NumReq)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .advance_i  (advance_i),
      .gnt_o      (gnt),
      .gnt_idx_o  (gnt_idx),
      .gnt_valid_o(gnt_valid)
  );

  logic                 prev_valid_q;
  logic [   NumReq-1:0] prev_req_q;
  logic [   NumReq-1:0] prev_gnt_q;
  logic                 prev_advance_q;
  logic [PassWidth-1:0] passed_q       [NumReq];

  // The previous cycle's requests, grant and advance.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_prev
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_req_q <= '0;
      prev_gnt_q <= '0;
      prev_advance_q <= 1'b0;
    end else begin
      prev_valid_q <= 1'b1;
      prev_req_q <= req_i;
      prev_gnt_q <= gnt;
      prev_advance_q <= advance_i;
    end
  end

  // Taken grants that pass over a waiting requester.
  for (genvar i = 0; i < NumReq; i++) begin : gen_passed
    always_ff @(posedge clk_i or negedge rst_ni) begin : proc_passed
      if (!rst_ni) begin
        passed_q[i] <= '0;
      end else if (!req_i[i] || (gnt[i] && advance_i)) begin
        passed_q[i] <= '0;
      end else if (advance_i && gnt_valid && (passed_q[i] != PassWidth'(NumReq))) begin
        passed_q[i] <= passed_q[i] + 1'b1;
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
  end

  always_comb begin : proc_assert
    if (rst_ni && !init_q) begin
      assert ((gnt & (gnt - 1'b1)) == '0);
      assert ((gnt & ~req_i) == '0);
      assert (gnt_valid == (req_i != '0));
      assert ((req_i == '0) || (gnt == (NumReq'(1) << gnt_idx)));
      if (prev_valid_q && !prev_advance_q && (req_i == prev_req_q) && (prev_gnt_q != '0)) begin
        assert (gnt == prev_gnt_q);
      end
      for (int unsigned i = 0; i < NumReq; i++) begin
        assert (passed_q[i] < PassWidth'(NumReq));
      end
    end
  end

  // Reachability: a requester served after waiting NumReq-1 taken grants.
  always_comb begin : proc_cover
    if (rst_ni && !init_q) begin
      cover ((passed_q[0] == PassWidth'(NumReq - 1)) && gnt[0] && advance_i);
    end
  end
`else
  // The same properties as concurrent assertions, for simulation (tb_common drives this
  // harness with random inputs).
  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt & (gnt - 1'b1)) == '0);

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt & ~req_i) == '0);

  a_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_valid == (req_i != '0));

  a_idx :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_i != '0) |-> gnt == (NumReq'(1) << gnt_idx));

  a_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prev_valid_q && !prev_advance_q && (req_i == prev_req_q) && (prev_gnt_q != '0) |->
    gnt == prev_gnt_q);

  for (genvar i = 0; i < NumReq; i++) begin : gen_fair_sva
    a_fair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) passed_q[i] < PassWidth'(NumReq));
  end
`endif

endmodule
