// nj_axi_interconnect_formal: proof harness of the narrow AXI4 interconnect (three managers,
// four subordinate ports and the internal error subordinate, as the module is built).
//
// Every manager request and subordinate response is a free input; the properties are those
// of nj_axi_interconnect_formal_props (dv/assert/axi), group ProofGroup, with the tracked
// elements chosen by track_i. Tags (the interconnect moves these fields without looking at
// them): in group 5 each subordinate's R data bits [3:1] carry its index plus one (the
// error subordinate's data is 0); from group 6 on, W data bits [1:0] carry the manager
// index and AW {cache[0], qos} the manager's AW number, counted at its port. Groups 5 to 7
// cut the error subordinate out in their scripts (its outputs free). Reset is asserted in
// the first cycle and may be asserted again at any time.
module nj_axi_interconnect_formal #(
    parameter int unsigned ProofGroup = 1
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input nj_pkg::nj_axi_req_t [nj_pkg::AxiIcNumMgr-1:0] mgr_req_i,
    input nj_pkg::nj_axi_rsp_t [               3:0] sub_rsp_i,
    input logic                           track_i
);

  import nj_pkg::*;

  localparam int unsigned NumMgr = AxiIcNumMgr;
  localparam int unsigned NumSub = 4;
  localparam int unsigned NumSubInt = NumSub + 1;
  localparam nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgSensorNode;
  localparam int unsigned TagW = 5;

  nj_axi_req_t [   NumMgr-1:0] mgr_req;
  nj_axi_rsp_t [   NumMgr-1:0] mgr_rsp;
  nj_axi_req_t [   NumSub-1:0] sub_req;
  nj_axi_rsp_t [   NumSub-1:0] sub_rsp;

  // Tag counter at each manager port: AWs taken.
  logic [NumMgr-1:0][TagW-1:0] aw_num_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_tags
    if (!rst_ni) begin
      aw_num_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NumMgr; m++) begin
        if (mgr_req[m].aw_valid && mgr_rsp[m].aw_ready) aw_num_q[m] <= aw_num_q[m] + 1'b1;
      end
    end
  end

  always_comb begin : proc_inputs
    mgr_req = mgr_req_i;
    sub_rsp = sub_rsp_i;
    if (ProofGroup == 5) begin
      for (int unsigned s = 0; s < NumSub; s++) sub_rsp[s].r.data[3:1] = 3'(s + 1);
    end
    if (ProofGroup >= 6) begin
      for (int unsigned m = 0; m < NumMgr; m++) begin
        mgr_req[m].w.data[1:0] = 2'(m);
        mgr_req[m].aw.qos      = aw_num_q[m][3:0];
        mgr_req[m].aw.cache[0] = aw_num_q[m][4];
      end
    end
  end

  nj_axi_interconnect #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .mgr_req_i(mgr_req),
      .mgr_rsp_o(mgr_rsp),
      .sub_req_o(sub_req),
      .sub_rsp_i(sub_rsp)
  );

  // ---------------------------------------------------------------------------------------
  // Internal state seen by the properties
  // ---------------------------------------------------------------------------------------
  logic               [   NumMgr-1:0][1:0]      aw_in_v;
  logic               [   NumMgr-1:0][1:0]      ar_in_v;
  logic               [NumSubInt-1:0][1:0]      aw_out_v;
  logic               [NumSubInt-1:0][1:0][2:0] aw_out_m;
  nj_axi_ax_t         [NumSubInt-1:0]           aw_skid;
  logic               [NumSubInt-1:0][1:0]      ar_out_v;
  logic               [NumSubInt-1:0][1:0][2:0] ar_out_m;
  nj_axi_ax_t         [NumSubInt-1:0]           ar_skid;
  logic               [NumSubInt-1:0][1:0]      b_in_v;
  logic               [NumSubInt-1:0][1:0][2:0] b_in_m;
  logic               [NumSubInt-1:0][1:0]      r_in_v;
  logic               [NumSubInt-1:0][1:0][2:0] r_in_m;
  logic               [NumSubInt-1:0][1:0]      r_in_l;
  logic               [   NumMgr-1:0][1:0]      b_out_v;
  logic               [   NumMgr-1:0][1:0]      r_out_v;
  logic               [   NumMgr-1:0][1:0]      r_out_l;
  logic               [   NumMgr-1:0][2:0]      b_take_sub;
  nj_axi_b_t          [NumSubInt-1:0][1:0]      b_in_d;
  nj_axi_r_t          [NumSubInt-1:0][1:0]      r_in_d;
  nj_axi_b_t          [   NumMgr-1:0][1:0]      b_out_d;
  nj_axi_r_t          [   NumMgr-1:0][1:0]      r_out_d;
  logic               [   NumMgr-1:0]           r_lock;
  logic               [NumSubInt-1:0][3:0]      route_cnt;
  logic               [NumSubInt-1:0][2:0]      route_rd;
  logic               [NumSubInt-1:0][2:0]      route_wr;
  logic               [NumSubInt-1:0][7:0][1:0] route_mem;
  logic               [NumSubInt-1:0][1:0]      w_out_v;
  logic               [NumSubInt-1:0][1:0]      w_out_l;
  logic               [NumSubInt-1:0][1:0][1:0] w_out_m;
  logic               [   NumMgr-1:0][1:0]      w_in_v;
  logic [NumMgr-1:0] w_last;
  logic               [   NumMgr-1:0][1:0][1:0] w_in_m;
  logic               [   NumMgr-1:0][2:0]      r_lock_sub;
  logic               [   NumMgr-1:0][2:0]      r_take_sub;

  for (genvar m = 0; m < NumMgr; m++) begin : gen_mgr_state
    assign aw_in_v[m] = {u_dut.gen_mgr[m].u_aw_in.skid_valid_q,
                         u_dut.gen_mgr[m].u_aw_in.out_valid_q};
    assign ar_in_v[m] = {u_dut.gen_mgr[m].u_ar_in.skid_valid_q,
                         u_dut.gen_mgr[m].u_ar_in.out_valid_q};
    assign b_out_v[m] = {u_dut.u_rsp_mux.gen_mgr[m].u_b_out.skid_valid_q,
                         u_dut.u_rsp_mux.gen_mgr[m].u_b_out.out_valid_q};
    assign r_out_v[m] = {u_dut.u_rsp_mux.gen_mgr[m].u_r_out.skid_valid_q,
                         u_dut.u_rsp_mux.gen_mgr[m].u_r_out.out_valid_q};
    assign r_out_l[m] = {u_dut.u_rsp_mux.gen_mgr[m].u_r_out.skid_data_q.last,
                         u_dut.u_rsp_mux.gen_mgr[m].u_r_out.out_data_q.last};
    assign b_take_sub[m] = u_dut.u_rsp_mux.gen_mgr[m].b_gnt_idx;
    assign r_take_sub[m] = u_dut.u_rsp_mux.gen_mgr[m].r_gnt_idx;
    assign w_last[m] = u_dut.mgr_w[m].last;
    assign w_in_v[m] = {u_dut.gen_mgr[m].u_w_in.skid_valid_q,
                        u_dut.gen_mgr[m].u_w_in.out_valid_q};
    assign w_in_m[m] = {u_dut.gen_mgr[m].u_w_in.skid_data_q.data[1:0],
                        u_dut.gen_mgr[m].u_w_in.out_data_q.data[1:0]};
    assign b_out_d[m] = {u_dut.u_rsp_mux.gen_mgr[m].u_b_out.skid_data_q,
                         u_dut.u_rsp_mux.gen_mgr[m].u_b_out.out_data_q};
    assign r_out_d[m] = {u_dut.u_rsp_mux.gen_mgr[m].u_r_out.skid_data_q,
                         u_dut.u_rsp_mux.gen_mgr[m].u_r_out.out_data_q};
    assign r_lock[m] = u_dut.u_rsp_mux.gen_mgr[m].r_lock_q;
    assign r_lock_sub[m] = u_dut.u_rsp_mux.gen_mgr[m].r_lock_idx_q;
  end

  for (genvar s = 0; s < NumSubInt; s++) begin : gen_sub_state
    assign aw_out_v[s] = {u_dut.gen_sub[s].u_aw_out.skid_valid_q,
                          u_dut.gen_sub[s].u_aw_out.out_valid_q};
    assign aw_out_m[s] = {u_dut.gen_sub[s].u_aw_out.skid_data_q.id[7:5],
                          u_dut.gen_sub[s].u_aw_out.out_data_q.id[7:5]};
    assign aw_skid[s] = u_dut.gen_sub[s].u_aw_out.skid_data_q;
    assign ar_out_v[s] = {u_dut.gen_sub[s].u_ar_out.skid_valid_q,
                          u_dut.gen_sub[s].u_ar_out.out_valid_q};
    assign ar_out_m[s] = {u_dut.gen_sub[s].u_ar_out.skid_data_q.id[7:5],
                          u_dut.gen_sub[s].u_ar_out.out_data_q.id[7:5]};
    assign ar_skid[s] = u_dut.gen_sub[s].u_ar_out.skid_data_q;
    assign b_in_v[s] = {u_dut.u_rsp_mux.gen_sub[s].u_b_in.skid_valid_q,
                        u_dut.u_rsp_mux.gen_sub[s].u_b_in.out_valid_q};
    assign b_in_m[s] = {u_dut.u_rsp_mux.gen_sub[s].u_b_in.skid_data_q.id[7:5],
                        u_dut.u_rsp_mux.gen_sub[s].u_b_in.out_data_q.id[7:5]};
    assign r_in_v[s] = {u_dut.u_rsp_mux.gen_sub[s].u_r_in.skid_valid_q,
                        u_dut.u_rsp_mux.gen_sub[s].u_r_in.out_valid_q};
    assign r_in_m[s] = {u_dut.u_rsp_mux.gen_sub[s].u_r_in.skid_data_q.id[7:5],
                        u_dut.u_rsp_mux.gen_sub[s].u_r_in.out_data_q.id[7:5]};
    assign r_in_l[s] = {u_dut.u_rsp_mux.gen_sub[s].u_r_in.skid_data_q.last,
                        u_dut.u_rsp_mux.gen_sub[s].u_r_in.out_data_q.last};
    assign route_cnt[s] = u_dut.gen_sub[s].u_wroute.count_q;
    assign route_rd[s] = u_dut.gen_sub[s].u_wroute.rd_ptr_q;
    assign route_wr[s] = u_dut.gen_sub[s].u_wroute.wr_ptr_q;
    for (genvar i = 0; i < 8; i++) begin : gen_route_mem
      assign route_mem[s][i] = u_dut.gen_sub[s].u_wroute.mem_q[i];
    end
    assign w_out_v[s] = {u_dut.gen_sub[s].u_w_out.skid_valid_q,
                         u_dut.gen_sub[s].u_w_out.out_valid_q};
    assign w_out_l[s] = {u_dut.gen_sub[s].u_w_out.skid_data_q.last,
                         u_dut.gen_sub[s].u_w_out.out_data_q.last};
    assign w_out_m[s] = {u_dut.gen_sub[s].u_w_out.skid_data_q.data[1:0],
                         u_dut.gen_sub[s].u_w_out.out_data_q.data[1:0]};
    assign b_in_d[s] = {u_dut.u_rsp_mux.gen_sub[s].u_b_in.skid_data_q,
                        u_dut.u_rsp_mux.gen_sub[s].u_b_in.out_data_q};
    assign r_in_d[s] = {u_dut.u_rsp_mux.gen_sub[s].u_r_in.skid_data_q,
                        u_dut.u_rsp_mux.gen_sub[s].u_r_in.out_data_q};
  end

  nj_axi_interconnect_formal_props #(
      .ProofGroup (ProofGroup),
      .ClusterBase(Cfg.ClusterBase),
      .NumMgr     (NumMgr),
      .NumSubInt  (NumSubInt),
      .TxnCntWidth($clog2(AxiIcMaxTxn + 1)),
      .SubIdxWidth($clog2(NumSubInt)),
      .MgrIdxWidth($clog2(NumMgr))
  ) u_formal_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .track_i     (track_i),
      .mgr_req_i   (mgr_req),
      .mgr_rsp_i   (mgr_rsp),
      .sub_req_i   (u_dut.int_sub_req),
      .sub_rsp_i   (u_dut.int_sub_rsp),
      .wr_cnt_i    (u_dut.wr_cnt_q),
      .rd_cnt_i    (u_dut.rd_cnt_q),
      .wr_sub_i    (u_dut.wr_sub_q),
      .rd_sub_i    (u_dut.rd_sub_q),
      .aw_accept_i (u_dut.aw_accept),
      .aw_gnt_i    (u_dut.aw_gnt),
      .ar_accept_i (u_dut.ar_accept),
      .ar_gnt_i    (u_dut.ar_gnt),
      .mgr_aw_i    (u_dut.mgr_aw),
      .b_take_i    (u_dut.u_rsp_mux.b_accept),
      .b_take_sub_i(b_take_sub),
      .r_take_i    (u_dut.u_rsp_mux.r_accept),
      .r_take_sub_i(r_take_sub),
      .aw_in_v_i   (aw_in_v),
      .ar_in_v_i   (ar_in_v),
      .aw_out_v_i  (aw_out_v),
      .aw_out_m_i  (aw_out_m),
      .aw_skid_i   (aw_skid),
      .ar_out_v_i  (ar_out_v),
      .ar_out_m_i  (ar_out_m),
      .ar_skid_i   (ar_skid),
      .b_in_v_i    (b_in_v),
      .b_in_m_i    (b_in_m),
      .r_in_v_i    (r_in_v),
      .r_in_m_i    (r_in_m),
      .r_in_l_i    (r_in_l),
      .b_out_v_i   (b_out_v),
      .r_out_v_i   (r_out_v),
      .r_out_l_i   (r_out_l),
      .b_in_d_i    (b_in_d),
      .r_in_d_i    (r_in_d),
      .b_out_d_i   (b_out_d),
      .r_out_d_i   (r_out_d),
      .r_lock_i    (r_lock),
      .r_lock_sub_i(r_lock_sub),
      .w_fire_i     (u_dut.sub_w_fire),
      .w_last_i     (w_last),
      .w_route_mgr_i(u_dut.wroute_mgr),
      .route_cnt_i  (route_cnt),
      .route_rd_i   (route_rd),
      .route_wr_i   (route_wr),
      .route_mem_i  (route_mem),
      .w_out_v_i    (w_out_v),
      .w_out_l_i    (w_out_l),
      .w_out_m_i    (w_out_m),
      .w_in_v_i     (w_in_v),
      .w_in_m_i     (w_in_m),
      .es_wr_busy_i(u_dut.u_err_sub.wr_busy_q),
      .es_b_valid_i(u_dut.u_err_sub.b_valid_q),
      .es_wr_m_i   (u_dut.u_err_sub.wr_id_q[7:5]),
      .es_rd_busy_i(u_dut.u_err_sub.rd_busy_q),
      .es_rd_m_i   (u_dut.u_err_sub.rd_id_q[7:5])
  );

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
  end

endmodule
