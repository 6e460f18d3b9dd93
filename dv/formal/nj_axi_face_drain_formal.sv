// nj_axi_face_drain_formal: proof harness of nj_axi_face_drain for SymbiYosys.
//
// Resets: rst_ni (SoC power-on) asserted in the first cycle and free later; drain_i (high:
// drain mode) high while rst_ni is low, free otherwise, falls only after a cycle with
// busy_o low (the cluster's held release). Manager (m_, in reset in drain mode, free there):
// in normal mode AW, W and AR valid held until ready with a stable payload, a W beat's WLAST
// on beat len + 1 once its AW is presented (bursts in AW order), an AW or AR
// only while fewer than MaxOpen are open in its direction. Subordinate (s_, the SoC):
// readies free; B and R held until ready with a stable payload; a B only for an accepted AW
// whose last W beat has passed, an R only while an accepted AR awaits its last R. Proved:
// SoC-face AW, W and AR valid held with a stable payload in both modes and into drain mode;
// a W beat only for a presented AW, len + 1 beats per burst with WLAST on the last (queue
// of lengths, depth MaxWrOpen + 1), a W beat only once its AW was presented in an earlier
// cycle, at most MaxWrOpen accepted AWs owe W; normal mode passes every channel (AW gated
// only at MaxWrOpen, W only after its AW); drain mode: m_
// valids and readies 0, no new AW or AR, owed W beats presented with WSTRB and WDATA 0, B
// and R ready; no B or R reaches the manager for a transaction accepted before the current
// drain; busy_o exactly drain mode with something open or owed, open_o exactly a count,
// a held AW or AR or an accepted AW owing W; the unit's counts equal
// the harness's (no underflow). Without FORMAL the same properties are concurrent
// assertions (no bench instantiates the harness).
module nj_axi_face_drain_formal #(
    parameter int unsigned AxWidth   = 8,
    parameter int unsigned DataWidth = 8,
    parameter int unsigned BWidth    = 2,
    parameter int unsigned RWidth    = 4,
    parameter int unsigned MaxOpen   = 3,
    parameter int unsigned MaxWrOpen = 2
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   drain_i,
    // Manager face (the bridge's SoC face).
    input logic                   m_aw_valid_i,
    input logic [    AxWidth-1:0] m_aw_i,
    input logic [            7:0] m_aw_len_i,
    input logic                   m_w_valid_i,
    input logic [  DataWidth-1:0] m_w_data_i,
    input logic [DataWidth/8-1:0] m_w_strb_i,
    input logic                   m_w_last_i,
    input logic                   m_b_ready_i,
    input logic                   m_ar_valid_i,
    input logic [    AxWidth-1:0] m_ar_i,
    input logic                   m_r_ready_i,
    // SoC face.
    input logic                   s_aw_ready_i,
    input logic                   s_w_ready_i,
    input logic                   s_b_valid_i,
    input logic [     BWidth-1:0] s_b_i,
    input logic                   s_ar_ready_i,
    input logic                   s_r_valid_i,
    input logic [     RWidth-1:0] s_r_i,
    input logic                   s_r_last_i
);

  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned LenWidth = 8;
  // Burst queue: the accepted AWs that owe W beats plus the one presented and not accepted.
  localparam int unsigned QueueDepth = MaxWrOpen + 1;
  // One width for every count, wide enough to show an excess instead of wrapping.
  localparam int unsigned CntWidth = $clog2(MaxOpen + QueueDepth + 2);

  typedef logic [LenWidth-1:0] len_t;
  typedef logic [CntWidth-1:0] cnt_t;

  localparam cnt_t MaxOpenCnt = cnt_t'(MaxOpen);
  localparam cnt_t MaxWrOpenCnt = cnt_t'(MaxWrOpen);
  localparam cnt_t QueueDepthCnt = cnt_t'(QueueDepth);

  // Outputs of the unit.
  logic                 m_aw_ready;
  logic                 m_w_ready;
  logic                 m_b_valid;
  logic [   BWidth-1:0] m_b;
  logic                 m_ar_ready;
  logic                 m_r_valid;
  logic [   RWidth-1:0] m_r;
  logic                 m_r_last;
  logic                 s_aw_valid;
  logic [  AxWidth-1:0] s_aw;
  len_t                 s_aw_len;
  logic                 s_w_valid;
  logic [DataWidth-1:0] s_w_data;
  logic [StrbWidth-1:0] s_w_strb;
  logic                 s_w_last;
  logic                 s_b_ready;
  logic                 s_ar_valid;
  logic [  AxWidth-1:0] s_ar;
  logic                 s_r_ready;
  logic                 open;
  logic                 busy;

  nj_axi_face_drain #(
      .AxWidth  (AxWidth),
      .DataWidth(DataWidth),
      .BWidth   (BWidth),
      .RWidth   (RWidth),
      .MaxOpen  (MaxOpen),
      .MaxWrOpen(MaxWrOpen)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .drain_i     (drain_i),
      .m_aw_valid_i(m_aw_valid_i),
      .m_aw_ready_o(m_aw_ready),
      .m_aw_i      (m_aw_i),
      .m_aw_len_i  (m_aw_len_i),
      .m_w_valid_i (m_w_valid_i),
      .m_w_ready_o (m_w_ready),
      .m_w_data_i  (m_w_data_i),
      .m_w_strb_i  (m_w_strb_i),
      .m_w_last_i  (m_w_last_i),
      .m_b_valid_o (m_b_valid),
      .m_b_ready_i (m_b_ready_i),
      .m_b_o       (m_b),
      .m_ar_valid_i(m_ar_valid_i),
      .m_ar_ready_o(m_ar_ready),
      .m_ar_i      (m_ar_i),
      .m_r_valid_o (m_r_valid),
      .m_r_ready_i (m_r_ready_i),
      .m_r_o       (m_r),
      .m_r_last_o  (m_r_last),
      .s_aw_valid_o(s_aw_valid),
      .s_aw_ready_i(s_aw_ready_i),
      .s_aw_o      (s_aw),
      .s_aw_len_o  (s_aw_len),
      .s_w_valid_o (s_w_valid),
      .s_w_ready_i (s_w_ready_i),
      .s_w_data_o  (s_w_data),
      .s_w_strb_o  (s_w_strb),
      .s_w_last_o  (s_w_last),
      .s_b_valid_i (s_b_valid_i),
      .s_b_ready_o (s_b_ready),
      .s_b_i       (s_b_i),
      .s_ar_valid_o(s_ar_valid),
      .s_ar_ready_i(s_ar_ready_i),
      .s_ar_o      (s_ar),
      .s_r_valid_i (s_r_valid_i),
      .s_r_ready_o (s_r_ready),
      .s_r_i       (s_r_i),
      .s_r_last_i  (s_r_last_i),
      .open_o      (open),
      .busy_o      (busy)
  );

  // Modes and handshakes.
  logic drain;
  logic m_aw_fire;
  logic m_w_fire;
  logic m_ar_fire;
  logic s_aw_fire;
  logic s_w_fire;
  logic s_b_fire;
  logic s_ar_fire;
  logic s_r_fire;
  logic s_r_last_fire;

  assign drain         = drain_i;
  assign m_aw_fire     = m_aw_valid_i && m_aw_ready;
  assign m_w_fire      = m_w_valid_i && m_w_ready;
  assign m_ar_fire     = m_ar_valid_i && m_ar_ready;
  assign s_aw_fire     = s_aw_valid && s_aw_ready_i;
  assign s_w_fire      = s_w_valid && s_w_ready_i;
  assign s_b_fire      = s_b_valid_i && s_b_ready;
  assign s_ar_fire     = s_ar_valid && s_ar_ready_i;
  assign s_r_fire      = s_r_valid_i && s_r_ready;
  assign s_r_last_fire = s_r_fire && s_r_last_i;

  // Waiting valids at the last edge. The SoC face and the SoC are reset by rst_ni only; the
  // manager is also reset in drain mode, so its flags clear there.
  logic s_aw_wait_q;
  logic s_w_wait_q;
  logic s_ar_wait_q;
  logic s_b_wait_q;
  logic s_r_wait_q;
  logic m_aw_wait_q;
  logic m_w_wait_q;
  logic m_ar_wait_q;
  logic m_b_wait_q;
  logic m_r_wait_q;
  logic drain_q;  // drain_i at the last edge (1 after a power-on reset)
  logic busy_q;  // busy_o at the last edge

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_wait
    if (!rst_ni) begin
      s_aw_wait_q <= 1'b0;
      s_w_wait_q  <= 1'b0;
      s_ar_wait_q <= 1'b0;
      s_b_wait_q  <= 1'b0;
      s_r_wait_q  <= 1'b0;
      m_aw_wait_q <= 1'b0;
      m_w_wait_q  <= 1'b0;
      m_ar_wait_q <= 1'b0;
      m_b_wait_q  <= 1'b0;
      m_r_wait_q  <= 1'b0;
      drain_q     <= 1'b1;
      busy_q      <= 1'b0;
    end else begin
      s_aw_wait_q <= s_aw_valid && !s_aw_ready_i;
      s_w_wait_q  <= s_w_valid && !s_w_ready_i;
      s_ar_wait_q <= s_ar_valid && !s_ar_ready_i;
      s_b_wait_q  <= s_b_valid_i && !s_b_ready;
      s_r_wait_q  <= s_r_valid_i && !s_r_ready;
      m_aw_wait_q <= !drain_i && m_aw_valid_i && !m_aw_ready;
      m_w_wait_q  <= !drain_i && m_w_valid_i && !m_w_ready;
      m_ar_wait_q <= !drain_i && m_ar_valid_i && !m_ar_ready;
      m_b_wait_q  <= !drain_i && m_b_valid && !m_b_ready_i;
      m_r_wait_q  <= !drain_i && m_r_valid && !m_r_ready_i;
      drain_q     <= drain_i;
      busy_q      <= busy;
    end
  end

  // Open transactions at the SoC face: ARs without their last R, AWs without their B. In
  // drain mode every open one is old (accepted before or during the current drain); in
  // normal mode each answer is charged to an old one first, so an answer passed to the
  // manager while an old one is open is one the drain should have absorbed.
  cnt_t ar_open_q;
  cnt_t b_open_q;
  cnt_t ar_open_d;
  cnt_t b_open_d;
  cnt_t ar_old_q;
  cnt_t b_old_q;

  assign ar_open_d = ar_open_q + cnt_t'(s_ar_fire) - cnt_t'(s_r_last_fire);
  assign b_open_d  = b_open_q + cnt_t'(s_aw_fire) - cnt_t'(s_b_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_open
    if (!rst_ni) begin
      ar_open_q <= '0;
      b_open_q  <= '0;
      ar_old_q  <= '0;
      b_old_q   <= '0;
    end else begin
      ar_open_q <= ar_open_d;
      b_open_q  <= b_open_d;
      if (drain) begin
        ar_old_q <= ar_open_d;
        b_old_q  <= b_open_d;
      end else begin
        ar_old_q <= ar_old_q - cnt_t'(s_r_last_fire && (ar_old_q != '0));
        b_old_q  <= b_old_q - cnt_t'(s_b_fire && (b_old_q != '0));
      end
    end
  end

  // W bursts at the SoC face: lengths of the presented AWs whose burst is incomplete, in
  // presentation order (head at entry 0), an AW entering in the cycle it is first
  // presented; the beats of the head burst already passed; whether the AW presented and
  // not accepted at the last edge is in the queue (its burst incomplete).
  len_t face_len_q     [QueueDepth];
  len_t face_len_d     [QueueDepth];
  cnt_t face_cnt_q;
  len_t face_beat_q;
  logic face_pend_in_q;
  logic s_aw_first;
  cnt_t face_cnt_all;
  len_t face_head_len;
  logic face_burst_end;
  logic face_pres_in;
  logic face_pres_done;
  cnt_t face_acc_owed;
  cnt_t face_store_idx;

  assign s_aw_first     = s_aw_valid && !s_aw_wait_q;
  assign face_cnt_all   = face_cnt_q + cnt_t'(s_aw_first);
  assign face_head_len  = (face_cnt_q != '0) ? face_len_q[0] : s_aw_len;
  assign face_burst_end = s_w_fire && (face_beat_q == face_head_len);
  assign face_pres_in   = s_aw_valid && (s_aw_first || face_pend_in_q);
  assign face_pres_done = face_burst_end && face_pres_in && (face_cnt_all == cnt_t'(1));
  // Accepted AWs whose burst is incomplete.
  assign face_acc_owed  = face_cnt_q - cnt_t'(face_pend_in_q);
  assign face_store_idx = face_cnt_q - cnt_t'(face_burst_end);

  always_comb begin : proc_face_len_d
    face_len_d = face_len_q;
    if (face_burst_end) begin
      for (int unsigned i = 0; i + 1 < QueueDepth; i++) begin
        face_len_d[i] = face_len_q[i+1];
      end
    end
    if (s_aw_first && !(face_burst_end && (face_cnt_q == '0))) begin
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        if (face_store_idx == cnt_t'(i)) face_len_d[i] = s_aw_len;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_face_len
    face_len_q <= face_len_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_face_cnt
    if (!rst_ni) begin
      face_cnt_q     <= '0;
      face_beat_q    <= '0;
      face_pend_in_q <= 1'b0;
    end else begin
      face_cnt_q     <= face_cnt_all - cnt_t'(face_burst_end);
      face_beat_q    <= face_burst_end ? '0 : face_beat_q + len_t'(s_w_fire);
      face_pend_in_q <= s_aw_valid && !s_aw_ready_i && face_pres_in && !face_pres_done;
    end
  end

  // The manager's own bursts, the same way at the manager face, in normal mode only (the
  // manager restarts from reset after a drain): they define its WLAST.
  len_t mgr_len_q      [QueueDepth];
  len_t mgr_len_d      [QueueDepth];
  cnt_t mgr_cnt_q;
  len_t mgr_beat_q;
  logic m_aw_first;
  cnt_t mgr_cnt_all;
  len_t mgr_head_len;
  logic mgr_burst_end;
  cnt_t mgr_store_idx;

  assign m_aw_first    = !drain_i && m_aw_valid_i && !m_aw_wait_q;
  assign mgr_cnt_all   = mgr_cnt_q + cnt_t'(m_aw_first);
  assign mgr_head_len  = (mgr_cnt_q != '0) ? mgr_len_q[0] : m_aw_len_i;
  assign mgr_burst_end = !drain_i && m_w_fire && (mgr_beat_q == mgr_head_len);
  assign mgr_store_idx = mgr_cnt_q - cnt_t'(mgr_burst_end);

  always_comb begin : proc_mgr_len_d
    mgr_len_d = mgr_len_q;
    if (mgr_burst_end) begin
      for (int unsigned i = 0; i + 1 < QueueDepth; i++) begin
        mgr_len_d[i] = mgr_len_q[i+1];
      end
    end
    if (m_aw_first && !(mgr_burst_end && (mgr_cnt_q == '0))) begin
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        if (mgr_store_idx == cnt_t'(i)) mgr_len_d[i] = m_aw_len_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_mgr_len
    mgr_len_q <= mgr_len_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_mgr_cnt
    if (!rst_ni) begin
      mgr_cnt_q  <= '0;
      mgr_beat_q <= '0;
    end else if (drain_i) begin
      mgr_cnt_q  <= '0;
      mgr_beat_q <= '0;
    end else begin
      mgr_cnt_q  <= mgr_cnt_all - cnt_t'(mgr_burst_end);
      mgr_beat_q <= mgr_burst_end ? '0 : mgr_beat_q + len_t'(m_w_fire);
    end
  end

  // Reachability flags of the current drain: a last R and a B absorbed, an owed W burst
  // completed by a beat the unit made (not one presented at entry); a drain done.
  logic cov_r_q;
  logic cov_b_q;
  logic cov_w_q;
  logic cov_drained_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_cov
    if (!rst_ni) begin
      cov_r_q       <= 1'b0;
      cov_b_q       <= 1'b0;
      cov_w_q       <= 1'b0;
      cov_drained_q <= 1'b0;
    end else begin
      cov_r_q <= drain && (cov_r_q || s_r_last_fire);
      cov_b_q <= drain && (cov_b_q || s_b_fire);
      cov_w_q <= drain && (cov_w_q || (s_w_fire && s_w_last && !s_w_wait_q));
      if (drain && busy_q && !busy && cov_r_q && cov_b_q && cov_w_q) cov_drained_q <= 1'b1;
    end
  end

  // Something open or owed at the SoC face; the same from registers only (an AW or AR
  // waiting since the last edge, an accepted AW owing W).
  logic face_open;
  logic face_open_q;
  assign face_open = (ar_open_q != '0) || (b_open_q != '0) || s_aw_valid || s_ar_valid ||
      (face_cnt_q != '0);
  assign face_open_q = (ar_open_q != '0) || (b_open_q != '0) || s_aw_wait_q || s_ar_wait_q ||
      (face_acc_owed != '0);

`ifdef FORMAL
  // Payloads at the last edge.
  logic [  AxWidth-1:0] s_aw_q;
  len_t                 s_aw_len_q;
  logic [DataWidth-1:0] s_w_data_q;
  logic [StrbWidth-1:0] s_w_strb_q;
  logic                 s_w_last_q;
  logic [  AxWidth-1:0] s_ar_q;
  logic [   BWidth-1:0] s_b_q;
  logic [   RWidth-1:0] s_r_q;
  logic                 s_r_last_q;
  logic [  AxWidth-1:0] m_aw_q;
  len_t                 m_aw_len_q;
  logic [DataWidth-1:0] m_w_data_q;
  logic [StrbWidth-1:0] m_w_strb_q;
  logic                 m_w_last_q;
  logic [  AxWidth-1:0] m_ar_q;
  logic [   BWidth-1:0] m_b_q;
  logic [   RWidth-1:0] m_r_q;
  logic                 m_r_last_q;

  always_ff @(posedge clk_i) begin : proc_prev_data
    s_aw_q     <= s_aw;
    s_aw_len_q <= s_aw_len;
    s_w_data_q <= s_w_data;
    s_w_strb_q <= s_w_strb;
    s_w_last_q <= s_w_last;
    s_ar_q     <= s_ar;
    s_b_q      <= s_b_i;
    s_r_q      <= s_r_i;
    s_r_last_q <= s_r_last_i;
    m_aw_q     <= m_aw_i;
    m_aw_len_q <= m_aw_len_i;
    m_w_data_q <= m_w_data_i;
    m_w_strb_q <= m_w_strb_i;
    m_w_last_q <= m_w_last_i;
    m_ar_q     <= m_ar_i;
    m_b_q      <= m_b;
    m_r_q      <= m_r;
    m_r_last_q <= m_r_last;
  end

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
    if (!rst_ni) assume (drain_i);
    if (rst_ni) begin
      // The held release: the system reset ends only after a cycle with busy_o low.
      if (!drain_i && drain_q) assume (!busy_q);
      // Manager, normal mode.
      if (!drain_i) begin
        if (m_aw_wait_q) begin
          assume (m_aw_valid_i && (m_aw_i == m_aw_q) && (m_aw_len_i == m_aw_len_q));
        end
        if (m_w_wait_q) begin
          assume (m_w_valid_i && (m_w_data_i == m_w_data_q) && (m_w_strb_i == m_w_strb_q) &&
                  (m_w_last_i == m_w_last_q));
        end
        if (m_ar_wait_q) assume (m_ar_valid_i && (m_ar_i == m_ar_q));
        if (m_w_valid_i && (mgr_cnt_all != '0)) begin
          assume (m_w_last_i == (mgr_beat_q == mgr_head_len));
        end
        if (m_aw_valid_i) assume (b_open_q < MaxOpenCnt);
        if (m_ar_valid_i) assume (ar_open_q < MaxOpenCnt);
      end
      // Subordinate.
      if (s_b_wait_q) assume (s_b_valid_i && (s_b_i == s_b_q));
      if (s_r_wait_q) assume (s_r_valid_i && (s_r_i == s_r_q) && (s_r_last_i == s_r_last_q));
      if (s_b_valid_i) assume (b_open_q > face_acc_owed);
      if (s_r_valid_i) assume (ar_open_q != '0);
    end
  end

  always_comb begin : proc_assert
    if (rst_ni && !init_q) begin
      // SoC face: valid held until ready with a stable payload, in both modes.
      if (s_aw_wait_q) begin
        assert (s_aw_valid && (s_aw == s_aw_q) && (s_aw_len == s_aw_len_q));
      end
      if (s_w_wait_q) begin
        assert (s_w_valid && (s_w_data == s_w_data_q) && (s_w_strb == s_w_strb_q) &&
                (s_w_last == s_w_last_q));
      end
      if (s_ar_wait_q) assert (s_ar_valid && (s_ar == s_ar_q));
      // W bursts: only for a presented AW, WLAST exactly on beat len + 1, the queue bound.
      if (s_w_valid) assert (face_cnt_all != '0);
      if (s_w_valid) assert (face_cnt_q != '0);
      if (s_w_valid) assert (s_w_last == (face_beat_q == face_head_len));
      assert (face_cnt_all <= QueueDepthCnt);
      assert (face_acc_owed <= MaxWrOpenCnt);
      assert (!face_pend_in_q || s_aw_wait_q);
      // Open counts within MaxOpen; the old ones among them.
      assert (ar_open_q <= MaxOpenCnt);
      assert (b_open_q <= MaxOpenCnt);
      assert (b_open_q >= face_acc_owed);
      assert (ar_old_q <= ar_open_q);
      assert (b_old_q <= b_open_q);
      // The unit's counts (by hierarchical reference) are the true ones: no underflow.
      assert (cnt_t'(u_dut.ar_open_q) == ar_open_q);
      assert (cnt_t'(u_dut.b_open_q) == b_open_q);
      assert (cnt_t'(u_dut.w_len_cnt) == face_acc_owed);
      assert (u_dut.w_beat_q == face_beat_q);
      // No answer to an old transaction reaches the manager.
      if (m_r_valid) assert (ar_old_q == '0);
      if (m_b_valid) assert (b_old_q == '0);
      // busy_o: drain mode with something open or owed.
      assert (busy == (drain && face_open));
      assert (open == face_open_q);
      if (drain && !busy) begin
        assert ((ar_open_q == '0) && (b_open_q == '0) && (face_cnt_q == '0) && !s_aw_valid &&
                !s_ar_valid && !s_w_valid);
      end
      if (drain) begin
        // Drain mode: the manager face idle, answers absorbed, no new AW or AR, owed W
        // beats presented, each one the unit makes with WSTRB and WDATA 0.
        assert (!m_aw_ready && !m_w_ready && !m_ar_ready && !m_b_valid && !m_r_valid);
        assert (s_b_ready && s_r_ready);
        if (s_aw_valid) assert (s_aw_wait_q);
        if (s_ar_valid) assert (s_ar_wait_q);
        if (face_cnt_q != '0) assert (s_w_valid);
        if (s_w_valid && !s_w_wait_q) assert ((s_w_strb == '0) && (s_w_data == '0));
      end else begin
        // Normal mode: every channel passes; AW gated only at MaxWrOpen, W only after its
        // AW. The manager face holds B and R valid until ready with a stable payload.
        assert ((m_b_valid == s_b_valid_i) && (m_b == s_b_i) && (s_b_ready == m_b_ready_i));
        assert ((m_r_valid == s_r_valid_i) && (m_r == s_r_i) && (m_r_last == s_r_last_i) &&
                (s_r_ready == m_r_ready_i));
        assert ((s_ar_valid == m_ar_valid_i) && (s_ar == m_ar_i) && (m_ar_ready == s_ar_ready_i));
        assert (m_aw_fire == s_aw_fire);
        if (s_aw_valid) assert (m_aw_valid_i && (s_aw == m_aw_i) && (s_aw_len == m_aw_len_i));
        if (m_aw_valid_i && (face_acc_owed < MaxWrOpenCnt)) assert (s_aw_valid);
        assert (m_w_fire == s_w_fire);
        if (s_w_valid) begin
          assert (m_w_valid_i && (s_w_data == m_w_data_i) && (s_w_strb == m_w_strb_i) &&
                  (s_w_last == m_w_last_i));
        end
        if (m_w_valid_i && (face_cnt_q != '0)) assert (s_w_valid);
        if (m_b_wait_q) assert (m_b_valid && (m_b == m_b_q));
        if (m_r_wait_q) assert (m_r_valid && (m_r == m_r_q) && (m_r_last == m_r_last_q));
      end
    end
  end

  always_comb begin : proc_cover
    if (rst_ni && !init_q) begin
      // A drain that absorbed a last R and a B and completed an owed W burst, then busy_o
      // fell.
      cover (drain && busy_q && !busy && cov_r_q && cov_b_q && cov_w_q);
      // After such a drain, an answer to a new read reaches the manager.
      cover (!drain && cov_drained_q && m_r_valid && m_r_last);
      // The drain ends a burst of an accepted AW that had beats passed in normal mode.
      cover (drain && s_w_fire && s_w_last && !s_w_wait_q && (face_beat_q != '0) &&
             (face_acc_owed != '0));
      // A W beat waiting across entry into drain mode; a held AW and AR taken in drain mode.
      cover (drain && !drain_q && s_w_wait_q && !s_w_ready_i);
      cover (drain && s_aw_fire && (face_cnt_all != '0));
      cover (drain && s_ar_fire);
      // The AW gate closed with an AW waiting at the manager face.
      cover (!drain && m_aw_valid_i && !s_aw_valid && (face_acc_owed == MaxWrOpenCnt));
    end
  end
`else
  // Concurrent forms (the same properties; the environment rules are assertions).
  a_env_sys_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_i |=> drain_i || !busy_q);
  a_env_m_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !drain_i && m_aw_valid_i && !m_aw_ready ##1 !drain_i |->
      m_aw_valid_i && $stable(
      m_aw_i
  ) && $stable(
      m_aw_len_i
  ));
  a_env_m_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !drain_i && m_w_valid_i && !m_w_ready ##1 !drain_i |->
      m_w_valid_i && $stable(
      m_w_data_i
  ) && $stable(
      m_w_strb_i
  ) && $stable(
      m_w_last_i
  ));
  a_env_m_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !drain_i && m_ar_valid_i && !m_ar_ready ##1 !drain_i |-> m_ar_valid_i && $stable(
      m_ar_i
  ));
  a_env_m_w_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !drain_i && m_w_valid_i && (mgr_cnt_all != '0) |->
      m_w_last_i == (mgr_beat_q == mgr_head_len));
  a_env_m_max_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !drain_i |-> (!m_aw_valid_i || (b_open_q < MaxOpenCnt)) &&
      (!m_ar_valid_i || (ar_open_q < MaxOpenCnt)));
  a_env_s_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_b_valid_i && !s_b_ready |=> s_b_valid_i && $stable(
      s_b_i
  ));
  a_env_s_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_r_valid_i && !s_r_ready |=> s_r_valid_i && $stable(
      s_r_i
  ) && $stable(
      s_r_last_i
  ));
  a_env_s_answers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!s_b_valid_i || (b_open_q > face_acc_owed)) && (!s_r_valid_i || (ar_open_q != '0)));

  a_s_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_aw_valid && !s_aw_ready_i |=> s_aw_valid && $stable(
      s_aw
  ) && $stable(
      s_aw_len
  ));
  a_s_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_w_valid && !s_w_ready_i |=>
      s_w_valid && $stable(
      s_w_data
  ) && $stable(
      s_w_strb
  ) && $stable(
      s_w_last
  ));
  a_s_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_ar_valid && !s_ar_ready_i |=> s_ar_valid && $stable(
      s_ar
  ));
  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_w_valid |-> face_cnt_all != '0 && face_cnt_q != '0);
  a_w_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_w_valid |-> s_w_last == (face_beat_q == face_head_len));
  a_w_owed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      face_cnt_all <= QueueDepthCnt && face_acc_owed <= MaxWrOpenCnt &&
      (!face_pend_in_q || s_aw_wait_q));
  a_open_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_open_q <= MaxOpenCnt && b_open_q <= MaxOpenCnt && b_open_q >= face_acc_owed &&
      ar_old_q <= ar_open_q && b_old_q <= b_open_q);
  a_unit_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cnt_t'(u_dut.ar_open_q) == ar_open_q && cnt_t'(u_dut.b_open_q) == b_open_q &&
      cnt_t'(u_dut.w_len_cnt) == face_acc_owed && u_dut.w_beat_q == face_beat_q);
  a_no_old_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!m_r_valid || (ar_old_q == '0)) && (!m_b_valid || (b_old_q == '0)));
  a_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy == (drain && face_open));
  a_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open == face_open_q);
  a_busy_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain && !busy |-> ar_open_q == '0 && b_open_q == '0 && face_cnt_q == '0 &&
      !s_aw_valid && !s_ar_valid && !s_w_valid);
  a_drain_mgr_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain |-> !m_aw_ready && !m_w_ready && !m_ar_ready && !m_b_valid && !m_r_valid);
  a_drain_absorb :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain |-> s_b_ready && s_r_ready);
  a_drain_no_new_ax :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain |-> (!s_aw_valid || s_aw_wait_q) && (!s_ar_valid || s_ar_wait_q));
  a_drain_w_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain && (face_cnt_q != '0) |-> s_w_valid);
  a_drain_w_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain && s_w_valid && !s_w_wait_q |-> s_w_strb == '0 && s_w_data == '0);
  a_pass_b_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !drain |-> (m_b_valid == s_b_valid_i) && (m_b == s_b_i) && (s_b_ready == m_b_ready_i) &&
      (m_r_valid == s_r_valid_i) && (m_r == s_r_i) && (m_r_last == s_r_last_i) &&
      (s_r_ready == m_r_ready_i));
  a_pass_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !drain |-> (s_ar_valid == m_ar_valid_i) && (s_ar == m_ar_i) &&
      (m_ar_ready == s_ar_ready_i));
  a_pass_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !drain |-> (m_aw_fire == s_aw_fire) &&
      (!s_aw_valid || (m_aw_valid_i && (s_aw == m_aw_i) && (s_aw_len == m_aw_len_i))) &&
      (!m_aw_valid_i || (face_acc_owed == MaxWrOpenCnt) || s_aw_valid));
  a_pass_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !drain |-> (m_w_fire == s_w_fire) && (!s_w_valid || (m_w_valid_i &&
      (s_w_data == m_w_data_i) && (s_w_strb == m_w_strb_i) && (s_w_last == m_w_last_i))) &&
      (!m_w_valid_i || (face_cnt_q == '0) || s_w_valid));
  a_m_b_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !drain && m_b_valid && !m_b_ready_i ##1 !drain |-> m_b_valid && $stable(
      m_b
  ));
  a_m_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !drain && m_r_valid && !m_r_ready_i ##1 !drain |->
      m_r_valid && $stable(
      m_r
  ) && $stable(
      m_r_last
  ));

  c_drain_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      drain && busy_q && !busy && cov_r_q && cov_b_q && cov_w_q);
  c_after_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      !drain && cov_drained_q && m_r_valid && m_r_last);
`endif

endmodule
