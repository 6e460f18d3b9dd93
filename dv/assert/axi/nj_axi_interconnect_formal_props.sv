// nj_axi_interconnect_formal_props: proved properties of nj_axi_interconnect (bound from
// nj_axi_formal_bind; the proof harness is dv/formal/nj_axi_interconnect_formal.sv).
//
// Group 1: B and R at every manager port, AW, W and AR at every subordinate port, B and R
// of the error subordinate held until ready with a stable payload. Group 2: an AW or AR at
// subordinate port s decodes to s by the chapter's address map; its manager field names a
// manager. Groups 3 and 4 (writes, reads): a manager's counter equals its transactions at
// the subordinates, all at the recorded subordinate (ordering rule); AxiIcMaxTxn,
// AxiIcMgrPortMaxTxn and AxiIcSubPortMaxTxn hold; a B (last R) only for an outstanding
// request, from one subordinate at a time. Group 5: each B and R beat reaches the manager
// its ID names, in order, intact (tracked beat); responses in flight within the buffers;
// R bursts contiguous (R data tag). Groups 6 to 8 (W tags): no W without a granted AW and
// routing FIFO lemmas (6); AWs and W bursts at a port in grant order, each burst from its
// AW's manager (7); a W beat taken only by the subordinate of its manager's writes, AWs
// against FIFO entries (8). Neighbour rules: assumptions under FORMAL, else assertions.
module nj_axi_interconnect_formal_props #(
    parameter int unsigned ProofGroup = 1,
    parameter logic [31:0] ClusterBase = 32'h1000_0000,
    parameter int unsigned NumMgr = 3,
    parameter int unsigned NumSubInt = 5,
    parameter int unsigned TxnCntWidth = 5,
    parameter int unsigned SubIdxWidth = 3,
    parameter int unsigned MgrIdxWidth = 2
) (
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input logic                                                    track_i,
    // ports (subordinate index NumSubInt-1 is the internal error subordinate)
    input nj_pkg::nj_axi_req_t [   NumMgr-1:0]                     mgr_req_i,
    input nj_pkg::nj_axi_rsp_t [   NumMgr-1:0]                     mgr_rsp_i,
    input nj_pkg::nj_axi_req_t [NumSubInt-1:0]                     sub_req_i,
    input nj_pkg::nj_axi_rsp_t [NumSubInt-1:0]                     sub_rsp_i,
    // ordering state
    input logic                [   NumMgr-1:0][  TxnCntWidth-1:0] wr_cnt_i,
    input logic                [   NumMgr-1:0][  TxnCntWidth-1:0] rd_cnt_i,
    input logic                [   NumMgr-1:0][  SubIdxWidth-1:0] wr_sub_i,
    input logic                [   NumMgr-1:0][  SubIdxWidth-1:0] rd_sub_i,
    // AW and AR grants (subordinate accepts, one-hot grant over the managers)
    input logic                [NumSubInt-1:0]                     aw_accept_i,
    input logic                [NumSubInt-1:0][       NumMgr-1:0] aw_gnt_i,
    input logic                [NumSubInt-1:0]                     ar_accept_i,
    input logic                [NumSubInt-1:0][       NumMgr-1:0] ar_gnt_i,
    input nj_pkg::nj_axi_ax_t  [   NumMgr-1:0]                     mgr_aw_i,
    // responses taken into a manager's output slice and the subordinate they came from
    input logic                [   NumMgr-1:0]                     b_take_i,
    input logic                [   NumMgr-1:0][  SubIdxWidth-1:0] b_take_sub_i,
    input logic                [   NumMgr-1:0]                     r_take_i,
    input logic                [   NumMgr-1:0][  SubIdxWidth-1:0] r_take_sub_i,
    // register slices: valid of the output and skid registers ([0] older), manager field
    input logic                [   NumMgr-1:0][              1:0] aw_in_v_i,
    input logic                [   NumMgr-1:0][              1:0] ar_in_v_i,
    input logic                [NumSubInt-1:0][              1:0] aw_out_v_i,
    input logic                [NumSubInt-1:0][1:0][        2:0] aw_out_m_i,
    input nj_pkg::nj_axi_ax_t  [NumSubInt-1:0]                     aw_skid_i,
    input logic                [NumSubInt-1:0][              1:0] ar_out_v_i,
    input logic                [NumSubInt-1:0][1:0][        2:0] ar_out_m_i,
    input nj_pkg::nj_axi_ax_t  [NumSubInt-1:0]                     ar_skid_i,
    input logic                [NumSubInt-1:0][              1:0] b_in_v_i,
    input logic                [NumSubInt-1:0][1:0][        2:0] b_in_m_i,
    input logic                [NumSubInt-1:0][              1:0] r_in_v_i,
    input logic                [NumSubInt-1:0][1:0][        2:0] r_in_m_i,
    input logic                [NumSubInt-1:0][              1:0] r_in_l_i,
    input logic                [   NumMgr-1:0][              1:0] b_out_v_i,
    input logic                [   NumMgr-1:0][              1:0] r_out_v_i,
    input logic                [   NumMgr-1:0][              1:0] r_out_l_i,
    // response slice entries ([0] older) and the R burst lock of each manager
    input nj_pkg::nj_axi_b_t   [NumSubInt-1:0][              1:0] b_in_d_i,
    input nj_pkg::nj_axi_r_t   [NumSubInt-1:0][              1:0] r_in_d_i,
    input nj_pkg::nj_axi_b_t   [   NumMgr-1:0][              1:0] b_out_d_i,
    input nj_pkg::nj_axi_r_t   [   NumMgr-1:0][              1:0] r_out_d_i,
    input logic                [   NumMgr-1:0]                     r_lock_i,
    input logic                [   NumMgr-1:0][  SubIdxWidth-1:0] r_lock_sub_i,
    // W routing: per subordinate W transfer into its output slice and the manager at the
    // routing FIFO's head, the FIFO's state, the W output slices ([0] older) with their
    // last bits and manager tags (W data [1:0]), the managers' W input slices
    input logic                [NumSubInt-1:0]                     w_fire_i,
    input logic                [   NumMgr-1:0]                     w_last_i,
    input logic                [NumSubInt-1:0][  MgrIdxWidth-1:0] w_route_mgr_i,
    input logic                [NumSubInt-1:0][              3:0] route_cnt_i,
    input logic                [NumSubInt-1:0][              2:0] route_rd_i,
    input logic                [NumSubInt-1:0][              2:0] route_wr_i,
    input logic                [NumSubInt-1:0][7:0][MgrIdxWidth-1:0] route_mem_i,
    input logic                [NumSubInt-1:0][              1:0] w_out_v_i,
    input logic                [NumSubInt-1:0][              1:0] w_out_l_i,
    input logic                [NumSubInt-1:0][1:0][        1:0] w_out_m_i,
    input logic                [   NumMgr-1:0][              1:0] w_in_v_i,
    input logic                [   NumMgr-1:0][1:0][        1:0] w_in_m_i,
    // error subordinate state: write held, B pending, read active, manager fields
    input logic                                                    es_wr_busy_i,
    input logic                                                    es_b_valid_i,
    input logic                [              2:0]                 es_wr_m_i,
    input logic                                                    es_rd_busy_i,
    input logic                [              2:0]                 es_rd_m_i
);

  import nj_pkg::*;

`ifdef FORMAL
  logic rst_seen_q;
  assign rst_seen_q = 1'b1;
`else
  // Reset seen: the properties hold once the checker has seen its reset asserted (see
  // nj_axi_interconnect_checker); a reset never seen while the clock runs fails.
  logic rst_seen_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  a_rst_seen :
  assert property (@(posedge clk_i) disable iff (1'b0)
      rst_ni && !rst_seen_q |=> !rst_ni || rst_seen_q)
  else $error("nj_axi_interconnect_formal_props: rst_ni high at two clock edges, never low");
`endif

  localparam int unsigned NumSub = NumSubInt - 1;
  localparam int unsigned SubErr = NumSubInt - 1;
  localparam int unsigned IdLow = 5;
  localparam int unsigned CntW = 6;
  localparam int unsigned SumW = 8;
  localparam int unsigned MaxTxn = AxiIcMaxTxn;
  localparam int unsigned MgrPortMax = AxiIcMgrPortMaxTxn;
  localparam int unsigned SubPortMax = AxiIcSubPortMaxTxn;
  // Responses of one manager inside the return path: two per subordinate input slice and
  // two in the manager's output slice.
  localparam int unsigned RspCap = 2 * NumSubInt + 2;
  localparam int unsigned WRouteDepth = 8;
  localparam int unsigned TagW = 5;

  typedef logic [CntW-1:0] cnt_t;
  typedef logic [SumW-1:0] sum_t;
  typedef logic [SubIdxWidth-1:0] sub_t;

  // Subordinate of an address by the chapter's address map.
  function automatic sub_t map_sub(logic [31:0] addr, logic is_host);
    logic [19:0] offset;
    offset = addr[19:0];
    if (addr[31:20] != ClusterBase[31:20]) return is_host ? sub_t'(SubErr) : sub_t'(3);
    if (offset <= 20'h7_ffff) return sub_t'(0);
    if ((offset >= 20'h8_0000) && (offset <= 20'h8_0fff)) return sub_t'(1);
    if ((offset >= 20'h8_1000) && (offset <= 20'h8_1fff)) return sub_t'(2);
    return sub_t'(SubErr);
  endfunction

  function automatic logic [2:0] mfield(logic [AxiIdWidth-1:0] id);
    return id[AxiIdWidth-1:IdLow];
  endfunction

  function automatic sum_t slots(logic [1:0] v, logic [1:0][2:0] f, int unsigned m);
    return sum_t'(v[0] && (f[0] == 3'(m))) + sum_t'(v[1] && (f[1] == 3'(m)));
  endfunction

  function automatic sum_t occ(logic [1:0] v);
    return sum_t'(v[0]) + sum_t'(v[1]);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Handshake events
  // ---------------------------------------------------------------------------------------
  logic [NumMgr-1:0] m_aw_hs, m_ar_hs, m_w_hs, m_b_hs, m_r_hs, m_rl_hs;
  logic [NumSubInt-1:0] s_aw_hs, s_ar_hs, s_w_hs, s_wl_hs, s_b_hs, s_r_hs, s_rl_hs;
  logic [NumSubInt-1:0][NumMgr-1:0] aw_grant, ar_grant;

  for (genvar m = 0; m < NumMgr; m++) begin : gen_m_hs
    assign m_aw_hs[m] = mgr_req_i[m].aw_valid && mgr_rsp_i[m].aw_ready;
    assign m_ar_hs[m] = mgr_req_i[m].ar_valid && mgr_rsp_i[m].ar_ready;
    assign m_w_hs[m]  = mgr_req_i[m].w_valid && mgr_rsp_i[m].w_ready;
    assign m_b_hs[m]  = mgr_rsp_i[m].b_valid && mgr_req_i[m].b_ready;
    assign m_r_hs[m]  = mgr_rsp_i[m].r_valid && mgr_req_i[m].r_ready;
    assign m_rl_hs[m] = m_r_hs[m] && mgr_rsp_i[m].r.last;
  end
  for (genvar s = 0; s < NumSubInt; s++) begin : gen_s_hs
    assign s_aw_hs[s] = sub_req_i[s].aw_valid && sub_rsp_i[s].aw_ready;
    assign s_ar_hs[s] = sub_req_i[s].ar_valid && sub_rsp_i[s].ar_ready;
    assign s_w_hs[s]  = sub_req_i[s].w_valid && sub_rsp_i[s].w_ready;
    assign s_wl_hs[s] = s_w_hs[s] && sub_req_i[s].w.last;
    assign s_b_hs[s]  = sub_rsp_i[s].b_valid && sub_req_i[s].b_ready;
    assign s_r_hs[s]  = sub_rsp_i[s].r_valid && sub_req_i[s].r_ready;
    assign s_rl_hs[s] = s_r_hs[s] && sub_rsp_i[s].r.last;
    for (genvar m = 0; m < NumMgr; m++) begin : gen_gnt
      assign aw_grant[s][m] = aw_accept_i[s] && aw_gnt_i[s][m];
      assign ar_grant[s][m] = ar_accept_i[s] && ar_gnt_i[s][m];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Group 1: output payload held until ready (previous cycle valid and not ready)
  // ---------------------------------------------------------------------------------------
  logic [NumMgr-1:0] m_b_hold_q, m_r_hold_q;
  nj_axi_b_t [NumMgr-1:0] m_b_q;
  nj_axi_r_t [NumMgr-1:0] m_r_q;
  logic [NumSubInt-1:0] s_aw_hold_q, s_w_hold_q, s_ar_hold_q;
  nj_axi_ax_t [NumSubInt-1:0] s_aw_q, s_ar_q;
  nj_axi_w_t [NumSubInt-1:0] s_w_q;
  logic [NumSubInt-1:0] s_b_hold_q, s_r_hold_q;
  nj_axi_b_t [NumSubInt-1:0] s_b_q;
  nj_axi_r_t [NumSubInt-1:0] s_r_q;
  logic [NumMgr-1:0] m_aw_hold_q, m_w_hold_q, m_ar_hold_q;
  nj_axi_ax_t [NumMgr-1:0] m_aw_q, m_ar_q;
  nj_axi_w_t [NumMgr-1:0] m_w_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_hold
    if (!rst_ni) begin
      m_b_hold_q  <= '0;
      m_r_hold_q  <= '0;
      m_aw_hold_q <= '0;
      m_w_hold_q  <= '0;
      m_ar_hold_q <= '0;
      s_aw_hold_q <= '0;
      s_w_hold_q  <= '0;
      s_ar_hold_q <= '0;
      s_b_hold_q  <= '0;
      s_r_hold_q  <= '0;
    end else begin
      for (int unsigned m = 0; m < NumMgr; m++) begin
        m_b_hold_q[m]  <= mgr_rsp_i[m].b_valid && !mgr_req_i[m].b_ready;
        m_r_hold_q[m]  <= mgr_rsp_i[m].r_valid && !mgr_req_i[m].r_ready;
        m_aw_hold_q[m] <= mgr_req_i[m].aw_valid && !mgr_rsp_i[m].aw_ready;
        m_w_hold_q[m]  <= mgr_req_i[m].w_valid && !mgr_rsp_i[m].w_ready;
        m_ar_hold_q[m] <= mgr_req_i[m].ar_valid && !mgr_rsp_i[m].ar_ready;
      end
      for (int unsigned s = 0; s < NumSubInt; s++) begin
        s_aw_hold_q[s] <= sub_req_i[s].aw_valid && !sub_rsp_i[s].aw_ready;
        s_w_hold_q[s]  <= sub_req_i[s].w_valid && !sub_rsp_i[s].w_ready;
        s_ar_hold_q[s] <= sub_req_i[s].ar_valid && !sub_rsp_i[s].ar_ready;
        s_b_hold_q[s]  <= sub_rsp_i[s].b_valid && !sub_req_i[s].b_ready;
        s_r_hold_q[s]  <= sub_rsp_i[s].r_valid && !sub_req_i[s].r_ready;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_hold_data
    for (int unsigned m = 0; m < NumMgr; m++) begin
      m_b_q[m]  <= mgr_rsp_i[m].b;
      m_r_q[m]  <= mgr_rsp_i[m].r;
      m_aw_q[m] <= mgr_req_i[m].aw;
      m_w_q[m]  <= mgr_req_i[m].w;
      m_ar_q[m] <= mgr_req_i[m].ar;
    end
    for (int unsigned s = 0; s < NumSubInt; s++) begin
      s_aw_q[s] <= sub_req_i[s].aw;
      s_w_q[s]  <= sub_req_i[s].w;
      s_ar_q[s] <= sub_req_i[s].ar;
      s_b_q[s]  <= sub_rsp_i[s].b;
      s_r_q[s]  <= sub_rsp_i[s].r;
    end
  end

  // Outputs (proved) and inputs (assumed) stable.
  logic [NumMgr-1:0] m_b_ok, m_r_ok, m_aw_in_ok, m_w_in_ok, m_ar_in_ok;
  logic [NumSubInt-1:0] s_aw_ok, s_w_ok, s_ar_ok, s_b_ok, s_r_ok;

  for (genvar m = 0; m < NumMgr; m++) begin : gen_m_stable
    assign m_b_ok[m] = !m_b_hold_q[m] || (mgr_rsp_i[m].b_valid && (mgr_rsp_i[m].b == m_b_q[m]));
    assign m_r_ok[m] = !m_r_hold_q[m] || (mgr_rsp_i[m].r_valid && (mgr_rsp_i[m].r == m_r_q[m]));
    assign m_aw_in_ok[m] = !m_aw_hold_q[m] ||
        (mgr_req_i[m].aw_valid && (mgr_req_i[m].aw == m_aw_q[m]));
    assign m_w_in_ok[m] = !m_w_hold_q[m] || (mgr_req_i[m].w_valid && (mgr_req_i[m].w == m_w_q[m]));
    assign m_ar_in_ok[m] = !m_ar_hold_q[m] ||
        (mgr_req_i[m].ar_valid && (mgr_req_i[m].ar == m_ar_q[m]));
  end
  for (genvar s = 0; s < NumSubInt; s++) begin : gen_s_stable
    assign s_aw_ok[s] = !s_aw_hold_q[s] ||
        (sub_req_i[s].aw_valid && (sub_req_i[s].aw == s_aw_q[s]));
    assign s_w_ok[s] = !s_w_hold_q[s] || (sub_req_i[s].w_valid && (sub_req_i[s].w == s_w_q[s]));
    assign s_ar_ok[s] = !s_ar_hold_q[s] ||
        (sub_req_i[s].ar_valid && (sub_req_i[s].ar == s_ar_q[s]));
    assign s_b_ok[s] = !s_b_hold_q[s] || (sub_rsp_i[s].b_valid && (sub_rsp_i[s].b == s_b_q[s]));
    assign s_r_ok[s] = !s_r_hold_q[s] || (sub_rsp_i[s].r_valid && (sub_rsp_i[s].r == s_r_q[s]));
  end

  // ---------------------------------------------------------------------------------------
  // Group 2: routing by address
  // ---------------------------------------------------------------------------------------
  logic [NumSubInt-1:0] aw_route_ok, ar_route_ok, aw_skid_ok, ar_skid_ok;

  for (genvar s = 0; s < NumSubInt; s++) begin : gen_route
    assign aw_route_ok[s] = !sub_req_i[s].aw_valid ||
        ((32'(mfield(sub_req_i[s].aw.id)) < NumMgr) &&
         (map_sub(sub_req_i[s].aw.addr, mfield(sub_req_i[s].aw.id) == 3'd0) == sub_t'(s)));
    assign ar_route_ok[s] = !sub_req_i[s].ar_valid ||
        ((32'(mfield(sub_req_i[s].ar.id)) < NumMgr) &&
         (map_sub(sub_req_i[s].ar.addr, mfield(sub_req_i[s].ar.id) == 3'd0) == sub_t'(s)));
    // Lemmas: the younger entry of each output slice is routed as well.
    assign aw_skid_ok[s] = !aw_out_v_i[s][1] ||
        ((32'(mfield(aw_skid_i[s].id)) < NumMgr) &&
         (map_sub(aw_skid_i[s].addr, mfield(aw_skid_i[s].id) == 3'd0) == sub_t'(s)));
    assign ar_skid_ok[s] = !ar_out_v_i[s][1] ||
        ((32'(mfield(ar_skid_i[s].id)) < NumMgr) &&
         (map_sub(ar_skid_i[s].addr, mfield(ar_skid_i[s].id) == 3'd0) == sub_t'(s)));
  end

  // ---------------------------------------------------------------------------------------
  // Groups 3 and 4: outstanding transactions per manager and subordinate
  // ---------------------------------------------------------------------------------------
  // At subordinate port s for manager m: AWs taken minus Bs given (ARs minus last R beats).
  cnt_t [NumSubInt-1:0][NumMgr-1:0] sw_out_q, sr_out_q;
  // At manager port m: AWs taken minus Bs given (ARs minus last R beats).
  cnt_t [NumMgr-1:0] mw_out_q, mr_out_q;
  // Responses of manager m inside the return path: given by subordinates, not yet taken by
  // the manager (B, R beats).
  cnt_t [NumMgr-1:0] b_fly_q, r_fly_q;

  cnt_t [NumMgr-1:0] b_fly_d, r_fly_d;

  always_comb begin : proc_fly_next
    for (int unsigned m = 0; m < NumMgr; m++) begin
      b_fly_d[m] = b_fly_q[m] - cnt_t'(m_b_hs[m]);
      r_fly_d[m] = r_fly_q[m] - cnt_t'(m_r_hs[m]);
      for (int unsigned s = 0; s < NumSubInt; s++) begin
        b_fly_d[m] = b_fly_d[m] + cnt_t'(s_b_hs[s] && (mfield(sub_rsp_i[s].b.id) == 3'(m)));
        r_fly_d[m] = r_fly_d[m] + cnt_t'(s_r_hs[s] && (mfield(sub_rsp_i[s].r.id) == 3'(m)));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_out_counts
    if (!rst_ni) begin
      sw_out_q <= '0;
      sr_out_q <= '0;
      mw_out_q <= '0;
      mr_out_q <= '0;
      b_fly_q  <= '0;
      r_fly_q  <= '0;
    end else begin
      b_fly_q <= b_fly_d;
      r_fly_q <= r_fly_d;
      for (int unsigned m = 0; m < NumMgr; m++) begin
        mw_out_q[m] <= mw_out_q[m] + cnt_t'(m_aw_hs[m]) - cnt_t'(m_b_hs[m]);
        mr_out_q[m] <= mr_out_q[m] + cnt_t'(m_ar_hs[m]) - cnt_t'(m_rl_hs[m]);
        for (int unsigned s = 0; s < NumSubInt; s++) begin
          sw_out_q[s][m] <= sw_out_q[s][m] +
              cnt_t'(s_aw_hs[s] && (mfield(sub_req_i[s].aw.id) == 3'(m))) -
              cnt_t'(s_b_hs[s] && (mfield(sub_rsp_i[s].b.id) == 3'(m)));
          sr_out_q[s][m] <= sr_out_q[s][m] +
              cnt_t'(s_ar_hs[s] && (mfield(sub_req_i[s].ar.id) == 3'(m))) -
              cnt_t'(s_rl_hs[s] && (mfield(sub_rsp_i[s].r.id) == 3'(m)));
        end
      end
    end
  end

  // Transactions of manager m at subordinate s: in the AW (AR) output slice, at the
  // subordinate, in the B input slice (last R beats in the R input slice).
  sum_t [NumSubInt-1:0][NumMgr-1:0] w_at, r_at;
  sum_t [NumMgr-1:0] w_sum, r_sum;
  sum_t [NumSubInt-1:0] sw_port, sr_port;

  always_comb begin : proc_at
    for (int unsigned m = 0; m < NumMgr; m++) begin
      w_sum[m] = '0;
      r_sum[m] = '0;
      for (int unsigned s = 0; s < NumSubInt; s++) begin
        w_at[s][m] = slots(aw_out_v_i[s], aw_out_m_i[s], m) + sum_t'(sw_out_q[s][m]) +
            slots(b_in_v_i[s], b_in_m_i[s], m);
        r_at[s][m] = slots(ar_out_v_i[s], ar_out_m_i[s], m) + sum_t'(sr_out_q[s][m]) +
            slots(r_in_v_i[s] & r_in_l_i[s], r_in_m_i[s], m);
        w_sum[m] = w_sum[m] + w_at[s][m];
        r_sum[m] = r_sum[m] + r_at[s][m];
      end
    end
    for (int unsigned s = 0; s < NumSubInt; s++) begin
      sw_port[s] = '0;
      sr_port[s] = '0;
      for (int unsigned m = 0; m < NumMgr; m++) begin
        sw_port[s] = sw_port[s] + sum_t'(sw_out_q[s][m]);
        sr_port[s] = sr_port[s] + sum_t'(sr_out_q[s][m]);
      end
    end
  end

  logic [NumMgr-1:0] w_cnt_ok, r_cnt_ok, w_one_sub, r_one_sub, w_limits, r_limits;
  logic [NumMgr-1:0] w_port_ok, r_port_ok, b_one_src, r_one_src, b_known, r_known;
  logic [NumMgr-1:0] w_port_lemma, r_port_lemma;
  logic [NumSubInt-1:0] s_b_rule, s_r_rule, w_slot_lemma, r_slot_lemma;
  logic [NumSubInt-1:0] sw_limit, sr_limit;
  logic es_w_lemma, es_r_lemma;

  for (genvar m = 0; m < NumMgr; m++) begin : gen_m_order
    logic [NumSubInt-1:0] w_other, r_other, b_from, r_from;
    for (genvar s = 0; s < NumSubInt; s++) begin : gen_s
      assign w_other[s] = (wr_sub_i[m] != sub_t'(s)) && (w_at[s][m] != '0);
      assign r_other[s] = (rd_sub_i[m] != sub_t'(s)) && (r_at[s][m] != '0);
      assign b_from[s] = sub_rsp_i[s].b_valid && (mfield(sub_rsp_i[s].b.id) == 3'(m));
      assign r_from[s] = sub_rsp_i[s].r_valid && (mfield(sub_rsp_i[s].r.id) == 3'(m));
    end
    // The counter is the number of transactions at the subordinates.
    assign w_cnt_ok[m] = (sum_t'(wr_cnt_i[m]) == w_sum[m]);
    assign r_cnt_ok[m] = (sum_t'(rd_cnt_i[m]) == r_sum[m]);
    // The ordering rule: all of them at the recorded subordinate.
    assign w_one_sub[m] = (w_other == '0);
    assign r_one_sub[m] = (r_other == '0);
    assign w_limits[m] = (32'(wr_cnt_i[m]) <= MaxTxn) && (32'(mw_out_q[m]) <= MgrPortMax);
    assign r_limits[m] = (32'(rd_cnt_i[m]) <= MaxTxn) && (32'(mr_out_q[m]) <= MgrPortMax);
    // No B (last R) at a manager port without an outstanding request.
    assign w_port_ok[m] = !mgr_rsp_i[m].b_valid || (mw_out_q[m] != '0);
    assign r_port_ok[m] = !(mgr_rsp_i[m].r_valid && mgr_rsp_i[m].r.last) || (mr_out_q[m] != '0);
    assign b_one_src[m] = ((b_from & (b_from - 1'b1)) == '0);
    assign r_one_src[m] = ((r_from & (r_from - 1'b1)) == '0);
    // Lemma: a manager port's outstanding count is its input slice, its counter and the
    // responses in its output slice.
    assign w_port_lemma[m] = (sum_t'(mw_out_q[m]) ==
        occ(aw_in_v_i[m]) + sum_t'(wr_cnt_i[m]) + occ(b_out_v_i[m]));
    assign r_port_lemma[m] = (sum_t'(mr_out_q[m]) ==
        occ(ar_in_v_i[m]) + sum_t'(rd_cnt_i[m]) + occ(r_out_v_i[m] & r_out_l_i[m]));
  end

  for (genvar s = 0; s < NumSubInt; s++) begin : gen_s_order
    // A subordinate answers only transactions it holds for the manager its ID names.
    assign s_b_rule[s] = !sub_rsp_i[s].b_valid || ((32'(mfield(sub_rsp_i[s].b.id)) < NumMgr) &&
        (sw_out_q[s][mfield(sub_rsp_i[s].b.id)] != '0));
    assign s_r_rule[s] = !sub_rsp_i[s].r_valid || ((32'(mfield(sub_rsp_i[s].r.id)) < NumMgr) &&
        (sr_out_q[s][mfield(sub_rsp_i[s].r.id)] != '0));
    assign sw_limit[s] = (32'(sw_port[s]) <= SubPortMax);
    assign sr_limit[s] = (32'(sr_port[s]) <= SubPortMax);
    // Lemmas: slice entries name managers; a skid entry only behind an output entry.
    assign w_slot_lemma[s] = (!aw_out_v_i[s][0] || (32'(aw_out_m_i[s][0]) < NumMgr)) &&
        (!aw_out_v_i[s][1] || (32'(aw_out_m_i[s][1]) < NumMgr)) &&
        (!b_in_v_i[s][0] || (32'(b_in_m_i[s][0]) < NumMgr)) &&
        (!b_in_v_i[s][1] || (32'(b_in_m_i[s][1]) < NumMgr)) &&
        (!aw_out_v_i[s][1] || aw_out_v_i[s][0]) && (!b_in_v_i[s][1] || b_in_v_i[s][0]);
    assign r_slot_lemma[s] = (!ar_out_v_i[s][0] || (32'(ar_out_m_i[s][0]) < NumMgr)) &&
        (!ar_out_v_i[s][1] || (32'(ar_out_m_i[s][1]) < NumMgr)) &&
        (!r_in_v_i[s][0] || (32'(r_in_m_i[s][0]) < NumMgr)) &&
        (!r_in_v_i[s][1] || (32'(r_in_m_i[s][1]) < NumMgr)) &&
        (!ar_out_v_i[s][1] || ar_out_v_i[s][0]) && (!r_in_v_i[s][1] || r_in_v_i[s][0]);
  end

  // Lemma: the error subordinate holds at most one write and one read, of the manager its
  // stored ID names; its B only while the write is held.
  always_comb begin : proc_es_lemma
    es_w_lemma = (!es_b_valid_i || es_wr_busy_i) && (!es_wr_busy_i || (32'(es_wr_m_i) < NumMgr));
    es_r_lemma = !es_rd_busy_i || (32'(es_rd_m_i) < NumMgr);
    for (int unsigned m = 0; m < NumMgr; m++) begin
      es_w_lemma &= (sw_out_q[SubErr][m] == cnt_t'(es_wr_busy_i && (es_wr_m_i == 3'(m))));
      es_r_lemma &= (sr_out_q[SubErr][m] == cnt_t'(es_rd_busy_i && (es_rd_m_i == 3'(m))));
    end
  end

  logic [NumMgr-1:0] b_fly_ok, r_fly_ok;
  for (genvar m = 0; m < NumMgr; m++) begin : gen_fly
    // Responses in flight never exceed the buffers (a lost response would stay counted)
    // and the manager sees none that no subordinate gave (none created).
    assign b_fly_ok[m] = (32'(b_fly_q[m]) <= RspCap) &&
        (!mgr_rsp_i[m].b_valid || (b_fly_q[m] != '0));
    assign r_fly_ok[m] = (32'(r_fly_q[m]) <= RspCap) &&
        (!mgr_rsp_i[m].r_valid || (r_fly_q[m] != '0));
  end

  // ---------------------------------------------------------------------------------------
  // Group 5: one tracked B and one tracked R beat from a subordinate port to its manager
  // ---------------------------------------------------------------------------------------
  // Phase 1: in the subordinate's input slice, behind tb_ahead entries; phase 2: in the
  // manager's output slice, behind tb_ahead entries.
  logic tb_q, tb_out_q, tr_q, tr_out_q;
  sub_t tb_sub_q, tr_sub_q;
  logic [2:0] tb_mgr_q, tr_mgr_q;
  logic [1:0] tb_ahead_q, tr_ahead_q;
  logic [IdLow-1:0] tb_id_q, tr_id_q;
  nj_axi_resp_e tb_resp_q, tr_resp_q;
  logic [          3:0] tr_data_q;
  logic                 tr_last_q;
  logic [NumSubInt-1:0] b_pop, r_pop;

  always_comb begin : proc_pop
    b_pop = '0;
    r_pop = '0;
    for (int unsigned m = 0; m < NumMgr; m++) begin
      for (int unsigned s = 0; s < NumSubInt; s++) begin
        b_pop[s] |= b_take_i[m] && (b_take_sub_i[m] == sub_t'(s));
        r_pop[s] |= r_take_i[m] && (r_take_sub_i[m] == sub_t'(s));
      end
    end
  end

  // The tracked beat's subordinate and manager, for the free choice of a beat to track.
  logic b_pick, r_pick;
  sub_t b_pick_sub, r_pick_sub;

  always_comb begin : proc_pick
    b_pick = 1'b0;
    r_pick = 1'b0;
    b_pick_sub = '0;
    r_pick_sub = '0;
    for (int unsigned s = 0; s < NumSubInt; s++) begin
      if (!b_pick && s_b_hs[s] && (32'(mfield(sub_rsp_i[s].b.id)) < NumMgr) && track_i) begin
        b_pick = 1'b1;
        b_pick_sub = sub_t'(s);
      end
      if (!r_pick && s_r_hs[s] && (32'(mfield(sub_rsp_i[s].r.id)) < NumMgr) && track_i) begin
        r_pick = 1'b1;
        r_pick_sub = sub_t'(s);
      end
    end
  end

  logic tb_head, tr_head;
  logic tb_pop, tr_pop;
  assign tb_head = tb_q && (tb_ahead_q == '0);
  assign tr_head = tr_q && (tr_ahead_q == '0);
  assign tb_pop = tb_q && !tb_out_q && b_pop[tb_sub_q];
  assign tr_pop = tr_q && !tr_out_q && r_pop[tr_sub_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_track_rsp
    if (!rst_ni) begin
      tb_q       <= 1'b0;
      tb_out_q   <= 1'b0;
      tb_ahead_q <= '0;
      tr_q       <= 1'b0;
      tr_out_q   <= 1'b0;
      tr_ahead_q <= '0;
    end else begin
      if (!tb_q) begin
        tb_q       <= b_pick;
        tb_out_q   <= 1'b0;
        tb_ahead_q <= 2'(occ(b_in_v_i[b_pick_sub]) - sum_t'(b_pop[b_pick_sub]));
      end else if (!tb_out_q) begin
        if (tb_pop && tb_head) begin
          tb_out_q   <= 1'b1;
          tb_ahead_q <= 2'(occ(b_out_v_i[tb_mgr_q]) - sum_t'(m_b_hs[tb_mgr_q]));
        end else if (tb_pop) begin
          tb_ahead_q <= tb_ahead_q - 2'd1;
        end
      end else if (m_b_hs[tb_mgr_q]) begin
        tb_q       <= !tb_head;
        tb_ahead_q <= tb_ahead_q - 2'(!tb_head);
      end
      if (!tr_q) begin
        tr_q       <= r_pick;
        tr_out_q   <= 1'b0;
        tr_ahead_q <= 2'(occ(r_in_v_i[r_pick_sub]) - sum_t'(r_pop[r_pick_sub]));
      end else if (!tr_out_q) begin
        if (tr_pop && tr_head) begin
          tr_out_q   <= 1'b1;
          tr_ahead_q <= 2'(occ(r_out_v_i[tr_mgr_q]) - sum_t'(m_r_hs[tr_mgr_q]));
        end else if (tr_pop) begin
          tr_ahead_q <= tr_ahead_q - 2'd1;
        end
      end else if (m_r_hs[tr_mgr_q]) begin
        tr_q       <= !tr_head;
        tr_ahead_q <= tr_ahead_q - 2'(!tr_head);
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_track_rsp_data
    if (!tb_q) begin
      tb_sub_q  <= b_pick_sub;
      tb_mgr_q  <= mfield(sub_rsp_i[b_pick_sub].b.id);
      tb_id_q   <= sub_rsp_i[b_pick_sub].b.id[IdLow-1:0];
      tb_resp_q <= sub_rsp_i[b_pick_sub].b.resp;
    end
    if (!tr_q) begin
      tr_sub_q  <= r_pick_sub;
      tr_mgr_q  <= mfield(sub_rsp_i[r_pick_sub].r.id);
      tr_id_q   <= sub_rsp_i[r_pick_sub].r.id[IdLow-1:0];
      tr_resp_q <= sub_rsp_i[r_pick_sub].r.resp;
      tr_data_q <= sub_rsp_i[r_pick_sub].r.data[3:0];
      tr_last_q <= sub_rsp_i[r_pick_sub].r.last;
    end
  end

  logic tb_to_mgr, tr_to_mgr, tb_at_mgr, tr_at_mgr;
  // Leaving its input slice, the tracked beat goes to the manager its ID names.
  assign tb_to_mgr = !(tb_pop && tb_head) ||
      (b_take_i[tb_mgr_q] && (b_take_sub_i[tb_mgr_q] == tb_sub_q));
  assign tr_to_mgr = !(tr_pop && tr_head) ||
      (r_take_i[tr_mgr_q] && (r_take_sub_i[tr_mgr_q] == tr_sub_q));
  // At the head of the manager's output slice it is the beat the manager sees.
  assign tb_at_mgr = !(tb_out_q && tb_head && mgr_rsp_i[tb_mgr_q].b_valid) ||
      ((mgr_rsp_i[tb_mgr_q].b.id == {3'd0, tb_id_q}) && (mgr_rsp_i[tb_mgr_q].b.resp == tb_resp_q));
  assign tr_at_mgr = !(tr_out_q && tr_head && mgr_rsp_i[tr_mgr_q].r_valid) ||
      ((mgr_rsp_i[tr_mgr_q].r.id == {3'd0, tr_id_q}) &&
       (mgr_rsp_i[tr_mgr_q].r.resp == tr_resp_q) &&
       (mgr_rsp_i[tr_mgr_q].r.data[3:0] == tr_data_q) &&
       (mgr_rsp_i[tr_mgr_q].r.last == tr_last_q));

  // R bursts at a manager are contiguous: after a beat without last the next beat comes
  // from the same subordinate. The harness marks each subordinate's R data (bits [3:1]).
  logic [NumMgr-1:0] r_burst_q;
  logic [NumMgr-1:0][2:0] r_src_q;
  logic [NumMgr-1:0] r_contig;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_burst
    if (!rst_ni) begin
      r_burst_q <= '0;
    end else begin
      for (int unsigned m = 0; m < NumMgr; m++) begin
        if (m_r_hs[m]) r_burst_q[m] <= !mgr_rsp_i[m].r.last;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_burst_src
    for (int unsigned m = 0; m < NumMgr; m++) begin
      if (m_r_hs[m]) r_src_q[m] <= mgr_rsp_i[m].r.data[3:1];
    end
  end

  for (genvar m = 0; m < NumMgr; m++) begin : gen_contig
    assign r_contig[m] = !(r_burst_q[m] && mgr_rsp_i[m].r_valid) ||
        (mgr_rsp_i[m].r.data[3:1] == r_src_q[m]);
  end

  // Lemmas of group 5. Responses in flight are the entries of the manager in the input
  // slices and the entries of its output slice; the tracked beat is the entry at its place,
  // unchanged; the R data tag of every input slice entry is its subordinate's; the manager's
  // burst lock is open exactly when the last beat it took was not the last of its burst,
  // and every output slice entry behind an open burst carries that burst's tag.
  function automatic logic [2:0] rtag(int unsigned s);
    return (s == SubErr) ? 3'd0 : 3'(s + 1);
  endfunction

  logic [NumMgr-1:0] fly_lemma, contig_lemma;
  logic tb_lemma, tr_lemma, tag_lemma, out_lemma;

  always_comb begin : proc_rsp_lemmas
    tag_lemma = 1'b1;
    out_lemma = 1'b1;
    for (int unsigned s = 0; s < NumSubInt; s++) begin
      for (int unsigned i = 0; i < 2; i++) begin
        if (r_in_v_i[s][i]) tag_lemma &= (r_in_d_i[s][i].data[3:1] == rtag(s));
      end
      out_lemma &= (!b_in_v_i[s][1] || b_in_v_i[s][0]) && (!r_in_v_i[s][1] || r_in_v_i[s][0]);
    end
    for (int unsigned m = 0; m < NumMgr; m++) begin
      sum_t bn, rn;
      logic open;
      logic [2:0] src;
      bn = occ(b_out_v_i[m]);
      rn = occ(r_out_v_i[m]);
      for (int unsigned s = 0; s < NumSubInt; s++) begin
        bn = bn + slots(b_in_v_i[s], b_in_m_i[s], m);
        rn = rn + slots(r_in_v_i[s], r_in_m_i[s], m);
      end
      fly_lemma[m] = (sum_t'(b_fly_q[m]) == bn) && (sum_t'(r_fly_q[m]) == rn) &&
          (!b_out_v_i[m][1] || b_out_v_i[m][0]) && (!r_out_v_i[m][1] || r_out_v_i[m][0]);
      open = r_burst_q[m];
      src = r_src_q[m];
      contig_lemma[m] = 1'b1;
      for (int unsigned i = 0; i < 2; i++) begin
        if (r_out_v_i[m][i]) begin
          if (open) contig_lemma[m] &= (r_out_d_i[m][i].data[3:1] == src);
          open = !r_out_d_i[m][i].last;
          src = r_out_d_i[m][i].data[3:1];
        end
      end
      contig_lemma[m] &= (r_lock_i[m] == open);
      contig_lemma[m] &= !open || ((32'(r_lock_sub_i[m]) < NumSubInt) &&
          (src == ((r_lock_sub_i[m] == sub_t'(SubErr)) ? 3'd0 : 3'(r_lock_sub_i[m] + 1'b1))));
    end
    tb_lemma = 1'b1;
    if (tb_q) begin
      tb_lemma = (32'(tb_mgr_q) < NumMgr) && (32'(tb_sub_q) < NumSubInt);
      if (!tb_out_q) begin
        tb_lemma &= b_in_v_i[tb_sub_q][tb_ahead_q[0]] && !tb_ahead_q[1] &&
            (b_in_d_i[tb_sub_q][tb_ahead_q[0]].id == {tb_mgr_q, tb_id_q}) &&
            (b_in_d_i[tb_sub_q][tb_ahead_q[0]].resp == tb_resp_q);
      end else begin
        tb_lemma &= b_out_v_i[tb_mgr_q][tb_ahead_q[0]] && !tb_ahead_q[1] &&
            (b_out_d_i[tb_mgr_q][tb_ahead_q[0]].id == {3'd0, tb_id_q}) &&
            (b_out_d_i[tb_mgr_q][tb_ahead_q[0]].resp == tb_resp_q);
      end
    end
    tr_lemma = 1'b1;
    if (tr_q) begin
      tr_lemma = (32'(tr_mgr_q) < NumMgr) && (32'(tr_sub_q) < NumSubInt);
      if (!tr_out_q) begin
        tr_lemma &= r_in_v_i[tr_sub_q][tr_ahead_q[0]] && !tr_ahead_q[1] &&
            (r_in_d_i[tr_sub_q][tr_ahead_q[0]].id == {tr_mgr_q, tr_id_q}) &&
            (r_in_d_i[tr_sub_q][tr_ahead_q[0]].resp == tr_resp_q) &&
            (r_in_d_i[tr_sub_q][tr_ahead_q[0]].data[3:0] == tr_data_q) &&
            (r_in_d_i[tr_sub_q][tr_ahead_q[0]].last == tr_last_q);
      end else begin
        tr_lemma &= r_out_v_i[tr_mgr_q][tr_ahead_q[0]] && !tr_ahead_q[1] &&
            (r_out_d_i[tr_mgr_q][tr_ahead_q[0]].id == {3'd0, tr_id_q}) &&
            (r_out_d_i[tr_mgr_q][tr_ahead_q[0]].resp == tr_resp_q) &&
            (r_out_d_i[tr_mgr_q][tr_ahead_q[0]].data[3:0] == tr_data_q) &&
            (r_out_d_i[tr_mgr_q][tr_ahead_q[0]].last == tr_last_q);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Group 6: W bursts at a subordinate follow its AWs (harness tags: W data [1:0] the
  // manager; AW {cache[0], qos} the manager's AW number)
  // ---------------------------------------------------------------------------------------
  // AWs granted to s whose last W beat has not passed its port.
  logic [NumSubInt-1:0][TagW-1:0] wq_q;
  // W bursts of manager m completed at s and not yet answered (the B rule of this group).
  cnt_t [NumSubInt-1:0][NumMgr-1:0] wdone_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_wq
    if (!rst_ni) begin
      wq_q    <= '0;
      wdone_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSubInt; s++) begin
        wq_q[s] <= wq_q[s] + TagW'(aw_accept_i[s]) - TagW'(s_wl_hs[s]);
        for (int unsigned m = 0; m < NumMgr; m++) begin
          wdone_q[s][m] <= wdone_q[s][m] +
              cnt_t'(s_wl_hs[s] && (sub_req_i[s].w.data[1:0] == 2'(m))) -
              cnt_t'(s_b_hs[s] && (mfield(sub_rsp_i[s].b.id) == 3'(m)));
        end
      end
    end
  end

  // Routing FIFO slots holding an entry, set by a push at the write pointer and cleared by
  // a pop (the subordinate takes a W beat with last) at the read pointer.
  logic [NumSubInt-1:0][WRouteDepth-1:0] route_v_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_route_v
    if (!rst_ni) begin
      route_v_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSubInt; s++) begin
        if (w_fire_i[s] && w_last_i[w_route_mgr_i[s]]) route_v_q[s][route_rd_i[s]] <= 1'b0;
        if (aw_accept_i[s]) route_v_q[s][route_wr_i[s]] <= 1'b1;
      end
    end
  end

  // Tracked AW from its grant: its AW at the port (behind ta_ahead in the output slice)
  // and its W burst at the port (behind tw_ahead bursts).
  logic ta_q, tw_q;
  sub_t tw_sub_q;
  logic [2:0] tw_mgr_q;
  logic [TagW-1:0] tw_tag_q, tw_ahead_q;
  logic [1:0] ta_ahead_q;
  logic w_pick;
  sub_t w_pick_sub;
  logic [2:0] w_pick_mgr;

  always_comb begin : proc_w_pick
    w_pick = 1'b0;
    w_pick_sub = '0;
    w_pick_mgr = '0;
    for (int unsigned s = 0; s < NumSubInt; s++) begin
      for (int unsigned m = 0; m < NumMgr; m++) begin
        if (!w_pick && aw_grant[s][m] && track_i) begin
          w_pick = 1'b1;
          w_pick_sub = sub_t'(s);
          w_pick_mgr = 3'(m);
        end
      end
    end
  end

  logic ta_head, tw_head;
  assign ta_head = ta_q && (ta_ahead_q == '0);
  assign tw_head = tw_q && (tw_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_track_w
    if (!rst_ni) begin
      ta_q       <= 1'b0;
      ta_ahead_q <= '0;
      tw_q       <= 1'b0;
      tw_ahead_q <= '0;
    end else begin
      if (!tw_q && !ta_q) begin
        ta_q       <= w_pick;
        ta_ahead_q <= 2'(occ(aw_out_v_i[w_pick_sub]) - sum_t'(s_aw_hs[w_pick_sub]));
        tw_q       <= w_pick;
        tw_ahead_q <= wq_q[w_pick_sub] - TagW'(s_wl_hs[w_pick_sub]);
      end else begin
        if (ta_q && s_aw_hs[tw_sub_q]) begin
          ta_q       <= !ta_head;
          ta_ahead_q <= ta_ahead_q - 2'(!ta_head);
        end
        if (tw_q && s_wl_hs[tw_sub_q]) begin
          tw_q       <= !tw_head;
          tw_ahead_q <= tw_ahead_q - TagW'(!tw_head);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_track_w_data
    if (!tw_q && !ta_q) begin
      tw_sub_q <= w_pick_sub;
      tw_mgr_q <= w_pick_mgr;
      tw_tag_q <= {mgr_aw_i[w_pick_mgr[MgrIdxWidth-1:0]].cache[0],
                   mgr_aw_i[w_pick_mgr[MgrIdxWidth-1:0]].qos};
    end
  end

  logic ta_ok, tw_ok;
  logic [NumSubInt-1:0] w_known;
  assign ta_ok = !(ta_head && sub_req_i[tw_sub_q].aw_valid) ||
      ((mfield(sub_req_i[tw_sub_q].aw.id) == tw_mgr_q) &&
       ({sub_req_i[tw_sub_q].aw.cache[0], sub_req_i[tw_sub_q].aw.qos} == tw_tag_q));
  assign tw_ok = !(tw_head && sub_req_i[tw_sub_q].w_valid) ||
      (sub_req_i[tw_sub_q].w.data[1:0] == tw_mgr_q[1:0]);
  for (genvar s = 0; s < NumSubInt; s++) begin : gen_w_known
    // No W beat without a granted AW; the AWs owing W stay within the routing FIFO and
    // the W output slice.
    assign w_known[s] = (!sub_req_i[s].w_valid || (wq_q[s] != '0)) &&
        (32'(wq_q[s]) <= WRouteDepth + 2);
  end

  // A manager's W beat is taken by one subordinate, the one its writes are outstanding at.
  logic [NumMgr-1:0] w_take_ok;
  for (genvar m = 0; m < NumMgr; m++) begin : gen_w_take
    logic [NumSubInt-1:0] take;
    for (genvar s = 0; s < NumSubInt; s++) begin : gen_s
      assign take[s] = w_fire_i[s] && (w_route_mgr_i[s] == MgrIdxWidth'(m));
    end
    always_comb begin : proc_take
      w_take_ok[m] = ((take & (take - 1'b1)) == '0);
      for (int unsigned s = 0; s < NumSubInt; s++) begin
        if (take[s]) w_take_ok[m] &= (wr_sub_i[m] == sub_t'(s)) && (wr_cnt_i[m] != '0);
      end
    end
  end

  // The B rule of group 6: a subordinate answers a write after its W burst.
  logic [NumSubInt-1:0] s_b_after_w;
  for (genvar s = 0; s < NumSubInt; s++) begin : gen_b_after_w
    assign s_b_after_w[s] = !sub_rsp_i[s].b_valid || (wdone_q[s][mfield(sub_rsp_i[s].b.id)] != '0);
  end

  // Lemmas of group 6. Per subordinate and manager, the AWs taken and not answered are the
  // routing FIFO entries, the last W beats in the W output slice and the completed bursts;
  // the routing FIFO's pointers follow its count; the AWs owing W are the FIFO entries and
  // the last beats in the output slice; W entries carry their manager's tag; the tracked
  // AW is the output slice entry at its place and its burst is the output slice burst or
  // FIFO entry at its place. The error subordinate's completed burst is its pending B.
  logic [NumSubInt-1:0] wroute_lemma, wcount_lemma;
  logic [NumMgr-1:0] win_lemma;
  logic tw_lemma;

  always_comb begin : proc_w_lemmas
    for (int unsigned s = 0; s < NumSubInt; s++) begin
      sum_t lasts;
      lasts = '0;
      wcount_lemma[s] = 1'b1;
      wroute_lemma[s] = (32'(route_cnt_i[s]) <= WRouteDepth) &&
          (route_wr_i[s] == 3'(route_rd_i[s] + route_cnt_i[s])) &&
          (!w_out_v_i[s][1] || w_out_v_i[s][0]);
      for (int unsigned i = 0; i < 2; i++) begin
        if (w_out_v_i[s][i]) begin
          lasts = lasts + sum_t'(w_out_l_i[s][i]);
          wroute_lemma[s] &= (32'(w_out_m_i[s][i]) < NumMgr);
        end
      end
      // FIFO slot j holds an entry when it is within count of the read pointer.
      for (int unsigned j = 0; j < WRouteDepth; j++) begin
        wroute_lemma[s] &= (route_v_q[s][j] == ({1'b0, 3'(3'(j) - route_rd_i[s])} <
                                                  route_cnt_i[s]));
        if (route_v_q[s][j]) wroute_lemma[s] &= (32'(route_mem_i[s][j]) < NumMgr);
      end
      wroute_lemma[s] &= (sum_t'(wq_q[s]) == sum_t'(route_cnt_i[s]) + lasts);
      // A burst whose last beat is not yet in the output slice still has its FIFO entry.
      if (w_out_v_i[s][1] ? !w_out_l_i[s][1] : (w_out_v_i[s][0] && !w_out_l_i[s][0])) begin
        wroute_lemma[s] &= (route_cnt_i[s] != '0);
      end
      for (int unsigned m = 0; m < NumMgr; m++) begin
        sum_t routes, wl;
        routes = '0;
        wl = '0;
        for (int unsigned j = 0; j < WRouteDepth; j++) begin
          if (route_v_q[s][j] && (route_mem_i[s][j] == MgrIdxWidth'(m))) begin
            routes = routes + 1'b1;
          end
        end
        for (int unsigned i = 0; i < 2; i++) begin
          if (w_out_v_i[s][i] && w_out_l_i[s][i] && (w_out_m_i[s][i] == 2'(m))) wl = wl + 1'b1;
        end
        wcount_lemma[s] &= (slots(
            aw_out_v_i[s], aw_out_m_i[s], m
        ) + sum_t'(sw_out_q[s][m]) == routes + wl + sum_t'(wdone_q[s][m]));
      end
    end
    // Beats of one burst in a W output slice share their manager; beats after the slice's
    // last last belong to the routing FIFO's head.
    for (int unsigned s = 0; s < NumSubInt; s++) begin
      if (w_out_v_i[s][1] && !w_out_l_i[s][0]) begin
        wroute_lemma[s] &= (w_out_m_i[s][1] == w_out_m_i[s][0]);
      end
      if (w_out_v_i[s][1] ? !w_out_l_i[s][1] : (w_out_v_i[s][0] && !w_out_l_i[s][0])) begin
        wroute_lemma[s] &= (w_out_m_i[s][w_out_v_i[s][1]] == 2'(route_mem_i[s][route_rd_i[s]]));
      end
    end
    for (int unsigned m = 0; m < NumMgr; m++) begin
      win_lemma[m] = (!w_in_v_i[m][1] || w_in_v_i[m][0]) &&
          (!w_in_v_i[m][0] || (w_in_m_i[m][0] == 2'(m))) &&
          (!w_in_v_i[m][1] || (w_in_m_i[m][1] == 2'(m)));
    end
    tw_lemma = 1'b1;
    if (ta_q || tw_q) tw_lemma &= (32'(tw_mgr_q) < NumMgr) && (32'(tw_sub_q) < NumSubInt);
    if (ta_q) begin
      tw_lemma &= !ta_ahead_q[1] && aw_out_v_i[tw_sub_q][ta_ahead_q[0]] &&
          (aw_out_m_i[tw_sub_q][ta_ahead_q[0]] == tw_mgr_q) &&
          (ta_ahead_q[0] ? ({aw_skid_i[tw_sub_q].cache[0], aw_skid_i[tw_sub_q].qos} == tw_tag_q) :
                           ({sub_req_i[tw_sub_q].aw.cache[0], sub_req_i[tw_sub_q].aw.qos} ==
                            tw_tag_q));
    end
    if (tw_q) begin
      sum_t burst;
      sum_t lasts;
      logic [2:0] pos;
      tw_lemma &= (tw_ahead_q < wq_q[tw_sub_q]);
      // Output slice entries: burst index from the lasts ahead of each.
      burst = '0;
      lasts = '0;
      for (int unsigned i = 0; i < 2; i++) begin
        if (w_out_v_i[tw_sub_q][i]) begin
          if (burst == sum_t'(tw_ahead_q)) tw_lemma &= (w_out_m_i[tw_sub_q][i] == tw_mgr_q[1:0]);
          burst = burst + sum_t'(w_out_l_i[tw_sub_q][i]);
          lasts = lasts + sum_t'(w_out_l_i[tw_sub_q][i]);
        end
      end
      if (sum_t'(tw_ahead_q) >= lasts) begin
        pos = 3'(route_rd_i[tw_sub_q] + 3'(sum_t'(tw_ahead_q) - lasts));
        tw_lemma &= (route_mem_i[tw_sub_q][pos] == tw_mgr_q[MgrIdxWidth-1:0]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin : proc_formal
    if (rst_ni) begin
      // Neighbour rules: managers and subordinates hold valid with a stable payload.
      for (int unsigned m = 0; m < NumMgr; m++) begin
        assume (m_aw_in_ok[m]);
        assume (m_w_in_ok[m]);
        assume (m_ar_in_ok[m]);
      end
      for (int unsigned s = 0; s < NumSub; s++) begin
        assume (s_b_ok[s]);
        assume (s_r_ok[s]);
      end
      if (ProofGroup == 1) begin
        for (int unsigned m = 0; m < NumMgr; m++) begin
          assert (m_b_ok[m]);
          assert (m_r_ok[m]);
        end
        for (int unsigned s = 0; s < NumSubInt; s++) begin
          assert (s_aw_ok[s]);
          assert (s_w_ok[s]);
          assert (s_ar_ok[s]);
        end
        assert (s_b_ok[SubErr]);
        assert (s_r_ok[SubErr]);
        assert (!es_b_valid_i || es_wr_busy_i);
      end
      if (ProofGroup == 2) begin
        for (int unsigned s = 0; s < NumSubInt; s++) begin
          assert (aw_route_ok[s]);
          assert (ar_route_ok[s]);
          assert (aw_skid_ok[s]);
          assert (ar_skid_ok[s]);
        end
      end
      if (ProofGroup == 3) begin
        for (int unsigned s = 0; s < NumSub; s++) assume (s_b_rule[s]);
        for (int unsigned m = 0; m < NumMgr; m++) begin
          assert (w_cnt_ok[m]);
          assert (w_one_sub[m]);
          assert (w_limits[m]);
          assert (w_port_ok[m]);
          assert (b_one_src[m]);
          assert (w_port_lemma[m]);
        end
        for (int unsigned s = 0; s < NumSubInt; s++) begin
          assert (sw_limit[s]);
          assert (w_slot_lemma[s]);
        end
        assert (s_b_rule[SubErr]);
        assert (es_w_lemma);
      end
      if (ProofGroup == 4) begin
        for (int unsigned s = 0; s < NumSub; s++) assume (s_r_rule[s]);
        for (int unsigned m = 0; m < NumMgr; m++) begin
          assert (r_cnt_ok[m]);
          assert (r_one_sub[m]);
          assert (r_limits[m]);
          assert (r_port_ok[m]);
          assert (r_one_src[m]);
          assert (r_port_lemma[m]);
        end
        for (int unsigned s = 0; s < NumSubInt; s++) begin
          assert (sr_limit[s]);
          assert (r_slot_lemma[s]);
        end
        assert (s_r_rule[SubErr]);
        assert (es_r_lemma);
      end
      if (ProofGroup == 5) begin
        // The error subordinate's R data is 0 (proved by axi_ic_err_sub).
        assume (sub_rsp_i[SubErr].r.data[3:1] == 3'd0);
        for (int unsigned m = 0; m < NumMgr; m++) begin
          assert (b_fly_ok[m]);
          assert (r_fly_ok[m]);
          assert (r_contig[m]);
          assert (fly_lemma[m]);
          assert (contig_lemma[m]);
        end
        assert (tb_lemma);
        assert (tr_lemma);
        assert (tag_lemma);
        assert (out_lemma);
        assert (tb_to_mgr);
        assert (tr_to_mgr);
        assert (tb_at_mgr);
        assert (tr_at_mgr);
      end
      if (ProofGroup >= 6) begin
        // The error subordinate is cut out of these proofs: its B and R follow the rules
        // of the other subordinates (proved by axi_ic_err_sub).
        assume (s_b_ok[SubErr]);
        assume (s_r_ok[SubErr]);
        for (int unsigned s = 0; s < NumSubInt; s++) begin
          assume (s_b_rule[s]);
          assume (s_b_after_w[s]);
        end
      end
      if ((ProofGroup == 6) || (ProofGroup == 8)) begin
        // Group 3, proved on its own.
        for (int unsigned m = 0; m < NumMgr; m++) begin
          assume (w_cnt_ok[m] && w_one_sub[m] && w_limits[m] && w_port_lemma[m]);
        end
        for (int unsigned s = 0; s < NumSubInt; s++) assume (w_slot_lemma[s]);
      end
      if (ProofGroup == 6) begin
        for (int unsigned m = 0; m < NumMgr; m++) assert (win_lemma[m]);
        for (int unsigned s = 0; s < NumSubInt; s++) begin
          assert (w_known[s]);
          assert (wroute_lemma[s]);
        end
      end
      if (ProofGroup == 8) begin
        // Group 6, proved on its own.
        for (int unsigned m = 0; m < NumMgr; m++) assume (win_lemma[m]);
        for (int unsigned s = 0; s < NumSubInt; s++) assume (w_known[s] && wroute_lemma[s]);
        for (int unsigned m = 0; m < NumMgr; m++) assert (w_take_ok[m]);
        for (int unsigned s = 0; s < NumSubInt; s++) assert (wcount_lemma[s]);
      end
      if (ProofGroup == 7) begin
        // Groups 3 and 6, proved on their own.
        for (int unsigned m = 0; m < NumMgr; m++) begin
          assume (w_cnt_ok[m] && w_one_sub[m] && w_limits[m] && w_port_lemma[m]);
          assume (win_lemma[m]);
        end
        for (int unsigned s = 0; s < NumSubInt; s++) begin
          assume (w_slot_lemma[s] && w_known[s] && wroute_lemma[s]);
        end
        assert (ta_ok);
        assert (tw_ok);
        assert (tw_lemma);
      end
    end
  end
`else
  for (genvar m = 0; m < NumMgr; m++) begin : gen_sva_m
    a_b_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) m_b_ok[m])
    else $error("interconnect: manager %0d B dropped or changed before ready", m);
    a_r_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) m_r_ok[m])
    else $error("interconnect: manager %0d R dropped or changed before ready", m);
    a_w_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) w_cnt_ok[m])
    else
      $error(
          "interconnect: manager %0d write counter %0d, %0d at subordinates",
          m,
          wr_cnt_i[m],
          w_sum[m]
      );
    a_r_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) r_cnt_ok[m])
    else
      $error(
          "interconnect: manager %0d read counter %0d, %0d at subordinates",
          m,
          rd_cnt_i[m],
          r_sum[m]
      );
    a_w_one_sub :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) w_one_sub[m])
    else $error("interconnect: manager %0d writes outstanding at two subordinates", m);
    a_r_one_sub :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) r_one_sub[m])
    else $error("interconnect: manager %0d reads outstanding at two subordinates", m);
    a_w_limits :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) w_limits[m])
    else $error("interconnect: manager %0d writes beyond the outstanding limits", m);
    a_r_limits :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) r_limits[m])
    else $error("interconnect: manager %0d reads beyond the outstanding limits", m);
    a_w_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) w_port_ok[m])
    else $error("interconnect: B at manager %0d without an outstanding write", m);
    a_r_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) r_port_ok[m])
    else $error("interconnect: last R at manager %0d without an outstanding read", m);
    a_b_one_src :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) b_one_src[m])
    else $error("interconnect: two subordinates present B for manager %0d", m);
    a_r_one_src :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) r_one_src[m])
    else $error("interconnect: two subordinates present R for manager %0d", m);
    a_w_port_lemma :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) w_port_lemma[m])
    else $error("interconnect: manager %0d write count against its slices", m);
    a_r_port_lemma :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) r_port_lemma[m])
    else $error("interconnect: manager %0d read count against its slices", m);
    a_w_take :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) w_take_ok[m])
    else $error("interconnect: manager %0d W beat taken away from its outstanding writes", m);
    a_b_fly :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) b_fly_ok[m])
    else $error("interconnect: manager %0d B in flight %0d", m, b_fly_q[m]);
    a_r_fly :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) r_fly_ok[m])
    else $error("interconnect: manager %0d R in flight %0d", m, r_fly_q[m]);
  end
  for (genvar s = 0; s < NumSubInt; s++) begin : gen_sva_s
    a_aw_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) s_aw_ok[s])
    else $error("interconnect: subordinate %0d AW dropped or changed before ready", s);
    a_w_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) s_w_ok[s])
    else $error("interconnect: subordinate %0d W dropped or changed before ready", s);
    a_ar_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) s_ar_ok[s])
    else $error("interconnect: subordinate %0d AR dropped or changed before ready", s);
    a_b_in_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) s_b_ok[s])
    else $error("interconnect: subordinate %0d B dropped or changed before ready", s);
    a_r_in_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) s_r_ok[s])
    else $error("interconnect: subordinate %0d R dropped or changed before ready", s);
    a_aw_route :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        aw_route_ok[s] && aw_skid_ok[s])
    else $error("interconnect: AW at subordinate %0d not routed by its address", s);
    a_ar_route :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        ar_route_ok[s] && ar_skid_ok[s])
    else $error("interconnect: AR at subordinate %0d not routed by its address", s);
    a_s_b_rule :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) s_b_rule[s])
    else $error("interconnect: subordinate %0d B without an outstanding AW of its manager", s);
    a_s_r_rule :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) s_r_rule[s])
    else $error("interconnect: subordinate %0d R without an outstanding AR of its manager", s);
    a_s_limits :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        sw_limit[s] && sr_limit[s])
    else $error("interconnect: subordinate %0d beyond AxiIcSubPortMaxTxn", s);
    a_slot_lemma :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
        w_slot_lemma[s] && r_slot_lemma[s])
    else $error("interconnect: slice entry of subordinate %0d names no manager", s);
  end
  a_es_lemma :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) es_w_lemma && es_r_lemma)
  else $error("interconnect: error subordinate state against its port counts");
  a_b_to_mgr :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) tb_to_mgr && tb_at_mgr)
  else
    $error(
        "interconnect: tracked B (subordinate %0d) not returned to manager %0d intact",
        tb_sub_q,
        tb_mgr_q
    );
  a_r_to_mgr :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) tr_to_mgr && tr_at_mgr)
  else
    $error(
        "interconnect: tracked R (subordinate %0d) not returned to manager %0d intact",
        tr_sub_q,
        tr_mgr_q
    );
`endif

endmodule
