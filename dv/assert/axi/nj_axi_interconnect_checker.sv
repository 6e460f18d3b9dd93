// nj_axi_interconnect_checker: assertions bound into nj_axi_interconnect.
//
// AXI4 protocol on every manager port (manager IDs within bits [4:0]) and every
// subordinate port including the internal error subordinate; outstanding counters never
// overflow (no grant at MaxTxn) or underflow (no completion at zero); a subordinate's
// response ID names a manager; AW and AR grants one-hot; a manager's W beat is taken by
// at most one subordinate, the one its writes are outstanding at; at most one
// subordinate presents a B or an R for a manager at a time (ordering rule).
module nj_axi_interconnect_checker #(
    parameter int unsigned NumMgr      = 3,
    parameter int unsigned NumSubInt   = 5,
    parameter int unsigned MaxTxn      = 16,
    parameter int unsigned TxnCntWidth = 5,
    parameter int unsigned SubIdxWidth = 3,
    parameter int unsigned MgrIdxWidth = 2,
    parameter int unsigned IdLowWidth  = 5
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input nj_pkg::nj_axi_req_t [   NumMgr-1:0]                  mgr_req_i,
    input nj_pkg::nj_axi_rsp_t [   NumMgr-1:0]                  mgr_rsp_i,
    input nj_pkg::nj_axi_req_t [NumSubInt-1:0]                  sub_req_i,
    input nj_pkg::nj_axi_rsp_t [NumSubInt-1:0]                  sub_rsp_i,
    input logic                [   NumMgr-1:0][TxnCntWidth-1:0] wr_cnt_i,
    input logic                [   NumMgr-1:0][TxnCntWidth-1:0] rd_cnt_i,
    input logic                [   NumMgr-1:0][SubIdxWidth-1:0] wr_sub_i,
    input logic                [   NumMgr-1:0]                  mgr_aw_fire_i,
    input logic                [   NumMgr-1:0]                  mgr_ar_fire_i,
    input logic                [   NumMgr-1:0]                  mgr_b_fire_i,
    input logic                [   NumMgr-1:0]                  mgr_r_last_fire_i,
    input logic                [NumSubInt-1:0][     NumMgr-1:0] aw_gnt_i,
    input logic                [NumSubInt-1:0][     NumMgr-1:0] ar_gnt_i,
    input logic                [NumSubInt-1:0]                  sub_w_fire_i,
    input logic                [NumSubInt-1:0][MgrIdxWidth-1:0] wroute_mgr_i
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
  else $error("nj_axi_interconnect_checker: rst_ni high at two clock edges and never asserted");

  localparam int unsigned MgrFieldWidth = AxiIdWidth - IdLowWidth;

  for (genvar m = 0; m < NumMgr; m++) begin : gen_mgr
    nj_axi_protocol_checker #(
        .CheckIdLow(1'b1),
        .IdLowWidth(IdLowWidth)
    ) u_port (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (mgr_req_i[m]),
        .rsp_i (mgr_rsp_i[m])
    );

    a_wr_cnt_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (wr_cnt_i[m] == TxnCntWidth'(MaxTxn)) |-> !mgr_aw_fire_i[m])
    else $error("interconnect: write counter overflow");
    a_rd_cnt_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (rd_cnt_i[m] == TxnCntWidth'(MaxTxn)) |-> !mgr_ar_fire_i[m])
    else $error("interconnect: read counter overflow");
    a_wr_cnt_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        mgr_b_fire_i[m] |-> (wr_cnt_i[m] != '0))
    else $error("interconnect: B for a manager without outstanding writes");
    a_rd_cnt_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      mgr_r_last_fire_i[m] |-> (rd_cnt_i[m] != '0))
    else $error("interconnect: R for a manager without outstanding reads");

    logic [NumSubInt-1:0] w_take;
    logic [NumSubInt-1:0] b_from;
    logic [NumSubInt-1:0] r_from;
    for (genvar s = 0; s < NumSubInt; s++) begin : gen_sub
      assign w_take[s] = sub_w_fire_i[s] && (wroute_mgr_i[s] == MgrIdxWidth'(m));
      assign b_from[s] = sub_rsp_i[s].b_valid &&
                         (sub_rsp_i[s].b.id[AxiIdWidth-1:IdLowWidth] == MgrFieldWidth'(m));
      assign r_from[s] = sub_rsp_i[s].r_valid &&
                         (sub_rsp_i[s].r.id[AxiIdWidth-1:IdLowWidth] == MgrFieldWidth'(m));
      a_w_to_outstanding :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        w_take[s] |-> (wr_sub_i[m] == SubIdxWidth'(s)))
      else $error("interconnect: W routed away from the subordinate of its AW");
    end
    a_w_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(w_take))
    else $error("interconnect: one W beat taken by two subordinates");
    a_b_one_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(b_from))
    else $error("interconnect: two subordinates hold B for one manager");
    a_r_one_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(r_from))
    else $error("interconnect: two subordinates hold R for one manager");
  end

  for (genvar s = 0; s < NumSubInt; s++) begin : gen_sub
    nj_axi_protocol_checker #(
        .CheckIdLow(1'b0),
        .IdLowWidth(IdLowWidth)
    ) u_port (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .req_i (sub_req_i[s]),
        .rsp_i (sub_rsp_i[s])
    );

    a_aw_gnt_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(aw_gnt_i[s]))
    else $error("interconnect: AW grant not one-hot");
    a_ar_gnt_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) $onehot0(ar_gnt_i[s]))
    else $error("interconnect: AR grant not one-hot");
    a_b_id_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      sub_rsp_i[s].b_valid |-> (32'(sub_rsp_i[s].b.id[AxiIdWidth-1:IdLowWidth]) < NumMgr))
    else $error("interconnect: B ID names no manager");
    a_r_id_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      sub_rsp_i[s].r_valid |-> (32'(sub_rsp_i[s].r.id[AxiIdWidth-1:IdLowWidth]) < NumMgr))
    else $error("interconnect: R ID names no manager");
  end

endmodule
