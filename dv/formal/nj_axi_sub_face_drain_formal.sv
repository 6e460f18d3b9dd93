// nj_axi_sub_face_drain_formal: proof harness of nj_axi_sub_face_drain for SymbiYosys.
//
// Environment: rst_ni low in the first cycle, free later; drain_i high while rst_ni is low,
// else free, falling only after a cycle with open_o low. SoC manager (every mode): AW, AR
// and W held until ready (payload stable), IDs within IdWidth; WLAST free (the unit counts
// beats by AWLEN). Bridge side in normal mode: an in-order AXI4 subordinate (B, R held
// with a stable payload; a B only with the oldest open AW's ID after its W burst left the
// W register, an R only with the oldest open AR's ID and RLAST on its beat len + 1; R data
// above DataBits 0); free in drain mode (state lost), clean when drain_i falls. Proved:
// SoC-side B and R held, each with the oldest open transaction's ID (B after its W burst,
// RLAST exactly on beat len + 1), none without one; WREADY exactly "W register empty or its
// beat leaving" (leaving while an AW owes beats: dropped in drain mode, on the bridge's
// WREADY in normal mode), so one beat at most ahead of its AW; at most MaxRdOpen/MaxWrOpen
// open; drain mode: no bridge-side valid or ready, AW/AR ready 0, BVALID/RVALID exactly
// while due or open, every answer not kept from normal mode SLVERR (R data 0); normal mode:
// AW, AR, B, R pass but for the gates, bridge W valid exactly "registered beat owed" with
// the registered SoC beat as payload, bridge-side valids and W held; the unit's counts,
// tables and W register equal the harness's; open_o, busy_o exact, open_o once low stays
// low in drain mode; with RREADY, BREADY high and the owed W beats not yet taken presented,
// open_o low LiveBound cycles into a drain. Lemmas for k-induction: FIFO pointers, held
// answers, the work left. nj_axi_sub_face_drain_checker holds the concurrent forms.
module nj_axi_sub_face_drain_formal #(
    parameter int unsigned IdWidth   = 2,
    parameter int unsigned MaxRdOpen = 3,
    parameter int unsigned MaxWrOpen = 3,
    parameter int unsigned DataBits  = 2
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                drain_i,
    // SoC side: the SoC's manager
    input nj_pkg::nj_axi_req_t soc_req_i,
    // bridge side: the SoC face of the bridge
    input nj_pkg::nj_axi_rsp_t bridge_rsp_i
);

  import nj_pkg::*;

  localparam int unsigned MaxOpen = (MaxRdOpen > MaxWrOpen) ? MaxRdOpen : MaxWrOpen;
  localparam int unsigned CntWidth = $clog2(MaxOpen + 2);
  // Bounded response: every drain cycle with a fair manager takes one R beat while an AR
  // is open; while an AW is open it drops the registered owed beat, takes an owed beat into
  // the empty register, or gives a B. The register adds one cycle per drain (the first
  // owed beat's), not one per beat: a leaving beat makes room for the next in its cycle.
  localparam int unsigned MaxBeats = 256;
  localparam int unsigned RdWork = MaxRdOpen * MaxBeats;
  localparam int unsigned WrWork = MaxWrOpen * (MaxBeats + 1) + 1;
  localparam int unsigned LiveBound = (RdWork > WrWork) ? RdWork : WrWork;
  localparam int unsigned WorkWidth = $clog2(LiveBound + 2) + 1;

  typedef logic [CntWidth-1:0] cnt_t;
  typedef logic [IdWidth-1:0] id_t;
  typedef logic [7:0] len_t;
  typedef logic [WorkWidth-1:0] work_t;

  localparam cnt_t MaxRdCnt = cnt_t'(MaxRdOpen);
  localparam cnt_t MaxWrCnt = cnt_t'(MaxWrOpen);

  nj_axi_rsp_t soc_rsp;
  nj_axi_req_t bridge_req;
  logic        open;
  logic        busy;

  nj_axi_sub_face_drain #(
      .IdWidth  (IdWidth),
      .MaxRdOpen(MaxRdOpen),
      .MaxWrOpen(MaxWrOpen)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .drain_i     (drain_i),
      .soc_req_i   (soc_req_i),
      .soc_rsp_o   (soc_rsp),
      .bridge_req_o(bridge_req),
      .bridge_rsp_i(bridge_rsp_i),
      .open_o      (open),
      .busy_o      (busy)
  );

  logic drain;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign drain   = drain_i;
  assign aw_fire = soc_req_i.aw_valid && soc_rsp.aw_ready;
  assign w_fire  = soc_req_i.w_valid && soc_rsp.w_ready;
  assign b_fire  = soc_rsp.b_valid && soc_req_i.b_ready;
  assign ar_fire = soc_req_i.ar_valid && soc_rsp.ar_ready;
  assign r_fire  = soc_rsp.r_valid && soc_req_i.r_ready;

  // ---------------------------------------------------------------------------------------
  // The harness's model of the SoC side, oldest first at index 0: accepted ARs without
  // their last R (ID, length) and the beats sent of the oldest; accepted AWs without their
  // B (ID); lengths of accepted AWs owing W beats and the beats of the oldest that left the
  // W register; the W register (a beat taken at the SoC side, until it leaves).
  // ---------------------------------------------------------------------------------------
  id_t  ar_id_q [MaxRdOpen];
  id_t  ar_id_d [MaxRdOpen];
  len_t ar_len_q[MaxRdOpen];
  len_t ar_len_d[MaxRdOpen];
  cnt_t ar_cnt_q;
  len_t r_beat_q;
  id_t  aw_id_q [MaxWrOpen];
  id_t  aw_id_d [MaxWrOpen];
  cnt_t aw_cnt_q;
  len_t wl_len_q[MaxWrOpen];
  len_t wl_len_d[MaxWrOpen];
  cnt_t wl_cnt_q;
  len_t w_beat_q;
  logic r_last_beat;
  logic w_last_beat;
  logic ar_pop;
  logic aw_pop;
  logic wl_pop;
  logic b_head_done;
  cnt_t ar_idx;
  cnt_t aw_idx;
  cnt_t wl_idx;
  // W register.
  logic      w_reg_valid_q;
  nj_axi_w_t w_reg_q;
  logic      w_owed;
  logic      w_leave;

  assign r_last_beat = (r_beat_q == ar_len_q[0]);
  assign w_last_beat = (w_beat_q == wl_len_q[0]);
  assign ar_pop      = r_fire && r_last_beat && (ar_cnt_q != '0);
  assign aw_pop      = b_fire && (aw_cnt_q != '0);
  assign w_owed      = (wl_cnt_q != '0);
  // The registered beat leaves while an accepted AW owes beats: dropped in drain mode, in
  // normal mode forwarded when the bridge's WREADY is high.
  assign w_leave     = w_reg_valid_q && w_owed && (drain || bridge_rsp_i.w_ready);
  assign wl_pop      = w_leave && w_last_beat;
  // W bursts complete in AW order: the oldest AW without its B has its W burst complete
  // when fewer AWs owe W beats than wait for a B.
  assign b_head_done = (aw_cnt_q > wl_cnt_q);
  assign ar_idx      = ar_cnt_q - cnt_t'(ar_pop);
  assign aw_idx      = aw_cnt_q - cnt_t'(aw_pop);
  assign wl_idx      = wl_cnt_q - cnt_t'(wl_pop);

  always_comb begin : proc_model_d
    ar_id_d  = ar_id_q;
    ar_len_d = ar_len_q;
    aw_id_d  = aw_id_q;
    wl_len_d = wl_len_q;
    if (ar_pop) begin
      for (int unsigned i = 0; i + 1 < MaxRdOpen; i++) begin
        ar_id_d[i]  = ar_id_q[i+1];
        ar_len_d[i] = ar_len_q[i+1];
      end
    end
    if (aw_pop) begin
      for (int unsigned i = 0; i + 1 < MaxWrOpen; i++) aw_id_d[i] = aw_id_q[i+1];
    end
    if (wl_pop) begin
      for (int unsigned i = 0; i + 1 < MaxWrOpen; i++) wl_len_d[i] = wl_len_q[i+1];
    end
    for (int unsigned i = 0; i < MaxRdOpen; i++) begin
      if (ar_fire && (ar_idx == cnt_t'(i))) begin
        ar_id_d[i]  = id_t'(soc_req_i.ar.id);
        ar_len_d[i] = soc_req_i.ar.len;
      end
    end
    for (int unsigned i = 0; i < MaxWrOpen; i++) begin
      if (aw_fire && (aw_idx == cnt_t'(i))) aw_id_d[i] = id_t'(soc_req_i.aw.id);
      if (aw_fire && (wl_idx == cnt_t'(i))) wl_len_d[i] = soc_req_i.aw.len;
    end
  end

  always_ff @(posedge clk_i) begin : proc_model_data
    if (w_fire) w_reg_q <= soc_req_i.w;
    ar_id_q  <= ar_id_d;
    ar_len_q <= ar_len_d;
    aw_id_q  <= aw_id_d;
    wl_len_q <= wl_len_d;
  end

  // The B and R beat presented and not taken in the last normal cycle, kept in drain mode
  // until their handshake.
  logic kept_b_q;
  logic kept_r_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_model_ctrl
    if (!rst_ni) begin
      ar_cnt_q <= '0;
      r_beat_q <= '0;
      aw_cnt_q <= '0;
      wl_cnt_q <= '0;
      w_beat_q <= '0;
      w_reg_valid_q <= 1'b0;
      kept_b_q <= 1'b0;
      kept_r_q <= 1'b0;
    end else begin
      ar_cnt_q <= ar_idx + cnt_t'(ar_fire);
      aw_cnt_q <= aw_idx + cnt_t'(aw_fire);
      wl_cnt_q <= wl_idx + cnt_t'(aw_fire);
      if (r_fire) r_beat_q <= r_last_beat ? '0 : (r_beat_q + 8'd1);
      if (w_leave) w_beat_q <= w_last_beat ? '0 : (w_beat_q + 8'd1);
      if (w_fire || w_leave) w_reg_valid_q <= w_fire;
      if (!drain) begin
        kept_b_q <= soc_rsp.b_valid && !soc_req_i.b_ready;
        kept_r_q <= soc_rsp.r_valid && !soc_req_i.r_ready;
      end else begin
        if (b_fire) kept_b_q <= 1'b0;
        if (r_fire) kept_r_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Waiting valids at the last edge (the bridge side's only while normal) and the mode.
  // ---------------------------------------------------------------------------------------
  logic soc_aw_wait_q;
  logic soc_w_wait_q;
  logic soc_ar_wait_q;
  logic soc_b_wait_q;
  logic soc_r_wait_q;
  logic br_aw_wait_q;
  logic br_w_wait_q;
  logic br_ar_wait_q;
  logic br_b_wait_q;
  logic br_r_wait_q;
  logic drain_q;  // drain_i at the last edge (1 after a power-on reset)
  logic open_q;  // open_o at the last edge

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_wait
    if (!rst_ni) begin
      soc_aw_wait_q <= 1'b0;
      soc_w_wait_q  <= 1'b0;
      soc_ar_wait_q <= 1'b0;
      soc_b_wait_q  <= 1'b0;
      soc_r_wait_q  <= 1'b0;
      br_aw_wait_q  <= 1'b0;
      br_w_wait_q   <= 1'b0;
      br_ar_wait_q  <= 1'b0;
      br_b_wait_q   <= 1'b0;
      br_r_wait_q   <= 1'b0;
      drain_q       <= 1'b1;
      open_q        <= 1'b0;
    end else begin
      soc_aw_wait_q <= soc_req_i.aw_valid && !soc_rsp.aw_ready;
      soc_w_wait_q  <= soc_req_i.w_valid && !soc_rsp.w_ready;
      soc_ar_wait_q <= soc_req_i.ar_valid && !soc_rsp.ar_ready;
      soc_b_wait_q  <= soc_rsp.b_valid && !soc_req_i.b_ready;
      soc_r_wait_q  <= soc_rsp.r_valid && !soc_req_i.r_ready;
      br_aw_wait_q  <= !drain && bridge_req.aw_valid && !bridge_rsp_i.aw_ready;
      br_w_wait_q   <= !drain && bridge_req.w_valid && !bridge_rsp_i.w_ready;
      br_ar_wait_q  <= !drain && bridge_req.ar_valid && !bridge_rsp_i.ar_ready;
      br_b_wait_q   <= !drain && bridge_rsp_i.b_valid && !bridge_req.b_ready;
      br_r_wait_q   <= !drain && bridge_rsp_i.r_valid && !bridge_req.r_ready;
      drain_q       <= drain;
      open_q        <= open;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Bounded response: drain cycles so far (saturating) and whether each of them had RREADY
  // and BREADY high and a W beat presented while owed beats are not yet taken. The work
  // left: R beats of the open ARs; the AWs without their B, the owed beats not yet left
  // the register and one while beats are owed and the register is empty.
  // ---------------------------------------------------------------------------------------
  work_t live_cnt_q;
  logic  live_fair_q;
  logic  live_fair;
  work_t rd_work;
  work_t wr_work;
  work_t w_owed_beats;
  logic  w_untaken;

  assign w_untaken = (w_owed_beats > work_t'(w_reg_valid_q && w_owed));
  assign live_fair = soc_req_i.r_ready && soc_req_i.b_ready && (!w_untaken || soc_req_i.w_valid);

  always_comb begin : proc_work
    rd_work = '0;
    for (int unsigned i = 0; i < MaxRdOpen; i++) begin
      if (cnt_t'(i) < ar_cnt_q) rd_work = rd_work + work_t'(ar_len_q[i]) + work_t'(1);
    end
    rd_work = rd_work - work_t'(r_beat_q);
    w_owed_beats = '0;
    for (int unsigned i = 0; i < MaxWrOpen; i++) begin
      if (cnt_t'(i) < wl_cnt_q) w_owed_beats = w_owed_beats + work_t'(wl_len_q[i]) + work_t'(1);
    end
    w_owed_beats = w_owed_beats - work_t'(w_beat_q);
    wr_work = work_t'(aw_cnt_q) + w_owed_beats + work_t'(w_owed && !w_reg_valid_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_live
    if (!rst_ni) begin
      live_cnt_q  <= '0;
      live_fair_q <= 1'b1;
    end else if (!drain) begin
      live_cnt_q  <= '0;
      live_fair_q <= 1'b1;
    end else begin
      if (live_cnt_q != work_t'(LiveBound)) live_cnt_q <= live_cnt_q + work_t'(1);
      live_fair_q <= live_fair_q && live_fair;
    end
  end

  // Reachability flags of the current drain: entered with a kept R, a kept B, owed W beats,
  // a partial read burst; a drain with all four done.
  logic cov_entry_q;
  logic cov_drained_q;
  // The beat that waited in the W register for its AW when the drain began is still there.
  logic cov_w_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_cov
    if (!rst_ni) begin
      cov_entry_q   <= 1'b0;
      cov_drained_q <= 1'b0;
      cov_w_wait_q  <= 1'b0;
    end else begin
      if (drain && !drain_q && w_reg_valid_q && !w_owed) begin
        cov_w_wait_q <= 1'b1;
      end else if (w_leave) begin
        cov_w_wait_q <= 1'b0;
      end
      if (!drain) begin
        cov_entry_q <= 1'b0;
      end else if (!drain_q && kept_r_q && kept_b_q && (wl_cnt_q != '0) && (r_beat_q != '0)) begin
        cov_entry_q <= 1'b1;
      end
      if (drain && cov_entry_q && open_q && !open) cov_drained_q <= 1'b1;
    end
  end

`ifdef FORMAL
  // Payloads at the last edge.
  logic [AxiIdWidth-1:0] soc_aw_id_q;
  len_t                  soc_aw_len_q;
  nj_axi_w_t             soc_w_q;
  nj_axi_w_t             br_w_q;
  logic [AxiIdWidth-1:0] soc_ar_id_q;
  len_t                  soc_ar_len_q;
  nj_axi_b_t             soc_b_q;
  nj_axi_r_t             soc_r_q;
  nj_axi_b_t             br_b_q;
  nj_axi_r_t             br_r_q;

  always_ff @(posedge clk_i) begin : proc_prev
    soc_aw_id_q  <= soc_req_i.aw.id;
    soc_aw_len_q <= soc_req_i.aw.len;
    soc_w_q      <= soc_req_i.w;
    br_w_q       <= bridge_req.w;
    soc_ar_id_q  <= soc_req_i.ar.id;
    soc_ar_len_q <= soc_req_i.ar.len;
    soc_b_q      <= soc_rsp.b;
    soc_r_q      <= soc_rsp.r;
    br_b_q       <= bridge_rsp_i.b;
    br_r_q       <= bridge_rsp_i.r;
  end

  // The unit's tables against the harness's queues (lemmas below).
  localparam int unsigned RdPtrWidth = (MaxRdOpen > 1) ? $clog2(MaxRdOpen) : 1;
  localparam int unsigned WrPtrWidth = (MaxWrOpen > 1) ? $clog2(MaxWrOpen) : 1;

  logic [RdPtrWidth-1:0] rd_wr_ptr;
  logic [WrPtrWidth-1:0] b_wr_ptr;
  logic [WrPtrWidth-1:0] w_wr_ptr;
  logic                  rd_tbl_ok;
  logic                  b_tbl_ok;
  logic                  w_tbl_ok;

  always_comb begin : proc_tables
    int unsigned idx;
    idx = int'(u_dut.u_rd_fifo.rd_ptr_q) + int'(ar_cnt_q);
    if (idx >= MaxRdOpen) idx = idx - MaxRdOpen;
    rd_wr_ptr = RdPtrWidth'(idx);
    idx = int'(u_dut.u_b_fifo.rd_ptr_q) + int'(aw_cnt_q);
    if (idx >= MaxWrOpen) idx = idx - MaxWrOpen;
    b_wr_ptr = WrPtrWidth'(idx);
    idx = int'(u_dut.u_w_fifo.rd_ptr_q) + int'(wl_cnt_q);
    if (idx >= MaxWrOpen) idx = idx - MaxWrOpen;
    w_wr_ptr  = WrPtrWidth'(idx);
    rd_tbl_ok = 1'b1;
    for (int unsigned i = 0; i < MaxRdOpen; i++) begin
      idx = int'(u_dut.u_rd_fifo.rd_ptr_q) + i;
      if (idx >= MaxRdOpen) idx = idx - MaxRdOpen;
      if ((cnt_t'(i) < ar_cnt_q) &&
          ((u_dut.u_rd_fifo.mem_q[idx].id != ar_id_q[i]) ||
           (u_dut.u_rd_fifo.mem_q[idx].len != ar_len_q[i]))) begin
        rd_tbl_ok = 1'b0;
      end
    end
    b_tbl_ok = 1'b1;
    w_tbl_ok = 1'b1;
    for (int unsigned i = 0; i < MaxWrOpen; i++) begin
      idx = int'(u_dut.u_b_fifo.rd_ptr_q) + i;
      if (idx >= MaxWrOpen) idx = idx - MaxWrOpen;
      if ((cnt_t'(i) < aw_cnt_q) && (u_dut.u_b_fifo.mem_q[idx] != aw_id_q[i])) b_tbl_ok = 1'b0;
      idx = int'(u_dut.u_w_fifo.rd_ptr_q) + i;
      if (idx >= MaxWrOpen) idx = idx - MaxWrOpen;
      if ((cnt_t'(i) < wl_cnt_q) && (u_dut.u_w_fifo.mem_q[idx] != wl_len_q[i])) w_tbl_ok = 1'b0;
    end
  end

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
    if (!rst_ni) assume (drain_i);
    if (rst_ni) begin
      // The reset tree: drain mode ends only after a cycle with open_o low.
      if (drain_q && !drain_i) assume (!open_q);
      // SoC manager, every mode.
      if (soc_aw_wait_q) begin
        assume (soc_req_i.aw_valid && (soc_req_i.aw.id == soc_aw_id_q) &&
                (soc_req_i.aw.len == soc_aw_len_q));
      end
      if (soc_ar_wait_q) begin
        assume (soc_req_i.ar_valid && (soc_req_i.ar.id == soc_ar_id_q) &&
                (soc_req_i.ar.len == soc_ar_len_q));
      end
      if (soc_w_wait_q) assume (soc_req_i.w_valid && (soc_req_i.w == soc_w_q));
      if (soc_req_i.aw_valid) assume ((soc_req_i.aw.id >> IdWidth) == '0);
      if (soc_req_i.ar_valid) assume ((soc_req_i.ar.id >> IdWidth) == '0);
      // Bridge side, normal mode: an in-order AXI4 subordinate.
      if (!drain_i) begin
        if (br_b_wait_q) assume (bridge_rsp_i.b_valid && (bridge_rsp_i.b == br_b_q));
        if (br_r_wait_q) assume (bridge_rsp_i.r_valid && (bridge_rsp_i.r == br_r_q));
        if (bridge_rsp_i.b_valid) begin
          assume (b_head_done && (bridge_rsp_i.b.id == AxiIdWidth'(aw_id_q[0])));
        end
        if (bridge_rsp_i.r_valid) begin
          assume ((ar_cnt_q != '0) && (bridge_rsp_i.r.id == AxiIdWidth'(ar_id_q[0])) &&
                  (bridge_rsp_i.r.last == r_last_beat));
        end
        assume ((bridge_rsp_i.r.data >> DataBits) == '0);
      end
    end
  end

  always_comb begin : proc_assert
    if (rst_ni && !init_q) begin
      // SoC side: B and R held until ready with a stable payload, in both modes and across
      // the changes of mode.
      if (soc_b_wait_q) assert (soc_rsp.b_valid && (soc_rsp.b == soc_b_q));
      if (soc_r_wait_q) assert (soc_rsp.r_valid && (soc_rsp.r == soc_r_q));
      // Answers only for accepted transactions, in acceptance order: a B for the oldest
      // AW without its B once its W burst is complete, R beats for the oldest open AR with
      // RLAST exactly on beat len + 1.
      if (soc_rsp.b_valid) begin
        assert (b_head_done && (soc_rsp.b.id == AxiIdWidth'(aw_id_q[0])));
      end
      if (soc_rsp.r_valid) begin
        assert ((ar_cnt_q != '0) && (soc_rsp.r.id == AxiIdWidth'(ar_id_q[0])) &&
                (soc_rsp.r.last == r_last_beat));
      end
      // W: taken while the register is empty or its beat leaves, so a beat taken while
      // the register holds one is owed (at most one beat ahead of its AW); the gates.
      assert (soc_rsp.w_ready == (!w_reg_valid_q || w_leave));
      if (w_fire && w_reg_valid_q) assert (w_owed);
      if (soc_rsp.aw_ready) assert (aw_cnt_q < MaxWrCnt);
      if (soc_rsp.ar_ready) assert (ar_cnt_q < MaxRdCnt);
      assert ((ar_cnt_q <= MaxRdCnt) && (aw_cnt_q <= MaxWrCnt) && (wl_cnt_q <= aw_cnt_q));
      // The model's beat counts within the oldest burst.
      assert ((ar_cnt_q != '0) ? (r_beat_q <= ar_len_q[0]) : (r_beat_q == '0));
      assert ((wl_cnt_q != '0) ? (w_beat_q <= wl_len_q[0]) : (w_beat_q == '0));
      // The unit's counts and table heads are the harness's.
      assert (cnt_t'(u_dut.rd_cnt) == ar_cnt_q);
      assert (cnt_t'(u_dut.b_cnt) == aw_cnt_q);
      assert (cnt_t'(u_dut.w_cnt) == wl_cnt_q);
      assert ((u_dut.r_beat_q == r_beat_q) && (u_dut.w_beat_q == w_beat_q));
      assert (u_dut.w_reg_valid_q == w_reg_valid_q);
      if (w_reg_valid_q) assert (u_dut.w_reg_q == w_reg_q);
      if (ar_cnt_q != '0) begin
        assert ((u_dut.rd_head.id == ar_id_q[0]) && (u_dut.rd_head.len == ar_len_q[0]));
      end
      if (aw_cnt_q != '0) assert (u_dut.b_head_id == aw_id_q[0]);
      if (wl_cnt_q != '0) assert (u_dut.w_head_len == wl_len_q[0]);
      // State outputs.
      assert (open == ((ar_cnt_q != '0) || (aw_cnt_q != '0)));
      assert (busy == (drain && open));
      if (drain && drain_q && !open_q) assert (!open);
      if (drain) begin
        // Drain mode: the bridge side sees no handshake; nothing new is accepted; an owed
        // registered beat is dropped (and the next taken), one not owed is kept; due B and
        // open R answered; an answer not kept from normal mode is SLVERR (R data 0), a kept
        // one is held from normal mode (the hold above).
        assert (!bridge_req.aw_valid && !bridge_req.w_valid && !bridge_req.ar_valid &&
                !bridge_req.b_ready && !bridge_req.r_ready);
        assert (!soc_rsp.aw_ready && !soc_rsp.ar_ready);
        if (w_reg_valid_q) assert (soc_rsp.w_ready == w_owed);
        assert (soc_rsp.b_valid == b_head_done);
        assert (soc_rsp.r_valid == (ar_cnt_q != '0));
        if (soc_rsp.b_valid && !kept_b_q) assert (soc_rsp.b.resp == AxiRespSlverr);
        if (soc_rsp.r_valid && !kept_r_q) begin
          assert ((soc_rsp.r.resp == AxiRespSlverr) && (soc_rsp.r.data == '0));
        end
        if (kept_b_q) assert (soc_b_wait_q);
        if (kept_r_q) assert (soc_r_wait_q);
      end else begin
        // Normal mode: AW, AR, B and R pass but for the gates; W from the register while
        // owed, its payload the beat the SoC sent; bridge-side valids and W held.
        assert ((bridge_req.aw == soc_req_i.aw) && (bridge_req.ar == soc_req_i.ar));
        assert ((bridge_req.b_ready == soc_req_i.b_ready) &&
                (bridge_req.r_ready == soc_req_i.r_ready));
        assert ((soc_rsp.b_valid == bridge_rsp_i.b_valid) && (soc_rsp.b == bridge_rsp_i.b));
        assert ((soc_rsp.r_valid == bridge_rsp_i.r_valid) && (soc_rsp.r == bridge_rsp_i.r));
        assert (bridge_req.aw_valid == (soc_req_i.aw_valid && (aw_cnt_q < MaxWrCnt)));
        assert (soc_rsp.aw_ready == (bridge_rsp_i.aw_ready && (aw_cnt_q < MaxWrCnt)));
        assert (bridge_req.ar_valid == (soc_req_i.ar_valid && (ar_cnt_q < MaxRdCnt)));
        assert (soc_rsp.ar_ready == (bridge_rsp_i.ar_ready && (ar_cnt_q < MaxRdCnt)));
        assert (bridge_req.w_valid == (w_reg_valid_q && w_owed));
        if (bridge_req.w_valid) assert (bridge_req.w == w_reg_q);
        if (!drain_q) begin
          if (br_aw_wait_q) assert (bridge_req.aw_valid);
          if (br_w_wait_q) assert (bridge_req.w_valid && (bridge_req.w == br_w_q));
          if (br_ar_wait_q) assert (bridge_req.ar_valid);
        end
      end
      // Lemmas of the induction: each unit table holds the harness's queue from its read
      // pointer on, its write pointer count entries further; the unit's held answers are
      // the kept ones and hold what the SoC side saw at the last edge.
      assert ((int'(u_dut.u_rd_fifo.rd_ptr_q) < MaxRdOpen) &&
              (int'(u_dut.u_b_fifo.rd_ptr_q) < MaxWrOpen) &&
              (int'(u_dut.u_w_fifo.rd_ptr_q) < MaxWrOpen));
      assert (u_dut.u_rd_fifo.wr_ptr_q == rd_wr_ptr);
      assert (u_dut.u_b_fifo.wr_ptr_q == b_wr_ptr);
      assert (u_dut.u_w_fifo.wr_ptr_q == w_wr_ptr);
      assert (rd_tbl_ok && b_tbl_ok && w_tbl_ok);
      assert ((u_dut.r_held_valid_q == kept_r_q) && (u_dut.b_held_valid_q == kept_b_q));
      if (kept_r_q) assert (u_dut.r_held_q == soc_r_q);
      if (kept_b_q) assert (u_dut.b_held_q == soc_b_q);
      // Bounded response: the work left within its bound, and with a fair manager taken
      // down by at least one each drain cycle; open_o low LiveBound cycles into the drain.
      assert ((rd_work <= work_t'(RdWork)) && (wr_work <= work_t'(WrWork)) &&
              (live_cnt_q <= work_t'(LiveBound)));
      if (drain && live_fair_q && (ar_cnt_q != '0)) begin
        assert (live_cnt_q + rd_work <= work_t'(RdWork));
      end
      if (drain && live_fair_q && (aw_cnt_q != '0)) begin
        assert (live_cnt_q + wr_work <= work_t'(WrWork));
      end
      if (drain && live_fair_q && (live_cnt_q == work_t'(LiveBound))) assert (!open);
    end
  end

  always_comb begin : proc_cover
    if (rst_ni && !init_q) begin
      // Drain entered with a kept R, a kept B, owed W beats, a partial read burst.
      cover (drain && !drain_q && kept_r_q);
      cover (drain && !drain_q && kept_b_q);
      cover (drain && !drain_q && (wl_cnt_q != '0) && (w_beat_q != '0));
      cover (drain && !drain_q && (ar_cnt_q != '0) && (r_beat_q != '0));
      // A W beat taken ahead of its AW in normal mode; drain entered with such a beat
      // waiting in the register; that beat forwarded to the bridge after the release.
      cover (!drain && w_fire && !w_owed && !aw_fire);
      cover (drain && !drain_q && w_reg_valid_q && !w_owed);
      cover (cov_w_wait_q && !drain && bridge_req.w_valid && bridge_rsp_i.w_ready);
      // A drain entered with all four, answered whole: open_o falls.
      cover (cov_entry_q && drain && open_q && !open);
      // After it, normal mode again and a read answered by the bridge.
      cover (cov_drained_q && !drain && soc_rsp.r_valid && soc_rsp.r.last);
    end
  end
`endif

endmodule
