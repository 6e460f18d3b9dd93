// nj_axi_face_drain_checker: concurrent assertions for nj_axi_face_drain, attached by bind.
//
// At the SoC side, in both modes and across the changes of mode: AW, AR and W keep valid
// and payload until their handshake; a W beat only with or after the AWVALID of its burst's
// AW, and WLAST exactly on beat len + 1 (the checker's own queue of presented AW lengths
// and beat count); the face answers only what it accepted (the checker's own open counts:
// no B or last R at 0); the unit's counts equal them and stay within MaxOpen, the W length
// FIFO within MaxWrOpen. open_o is exactly "something open, held or owed"; busy_o is
// drain_i && open_o. The manager's WLAST matches its AW length. In drain mode the manager
// side sees no valid or ready, B and R are accepted, WSTRB is 0 but for a beat kept from
// normal mode, and busy_o once low stays low.
module nj_axi_face_drain_checker #(
    parameter int unsigned AxWidth      = 1,
    parameter int unsigned DataWidth    = 64,
    parameter int unsigned MaxOpen      = 16,
    parameter int unsigned MaxWrOpen    = 4,
    parameter int unsigned OpenCntWidth = 5,
    parameter int unsigned WrCntWidth   = 3,
    parameter int unsigned AxiLenWidth  = 8
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    drain_i,
    // manager side
    input logic                    m_aw_ready_i,
    input logic                    m_w_valid_i,
    input logic                    m_w_ready_i,
    input logic                    m_w_last_i,
    input logic                    m_b_valid_i,
    input logic                    m_ar_ready_i,
    input logic                    m_r_valid_i,
    // SoC side
    input logic                    s_aw_valid_i,
    input logic                    s_aw_ready_i,
    input logic [     AxWidth-1:0] s_aw_i,
    input logic [ AxiLenWidth-1:0] s_aw_len_i,
    input logic                    s_w_valid_i,
    input logic                    s_w_ready_i,
    input logic [   DataWidth-1:0] s_w_data_i,
    input logic [ DataWidth/8-1:0] s_w_strb_i,
    input logic                    s_w_last_i,
    input logic                    s_b_valid_i,
    input logic                    s_b_ready_i,
    input logic                    s_ar_valid_i,
    input logic                    s_ar_ready_i,
    input logic [     AxWidth-1:0] s_ar_i,
    input logic                    s_r_valid_i,
    input logic                    s_r_ready_i,
    input logic                    s_r_last_i,
    // internal state and outputs
    input logic [OpenCntWidth-1:0] ar_open_i,
    input logic [OpenCntWidth-1:0] b_open_i,
    input logic [  WrCntWidth-1:0] w_len_cnt_i,
    input logic                    w_len_push_i,
    input logic                    w_burst_last_i,
    input logic                    open_i,
    input logic                    busy_i
);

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
  else $error("nj_axi_face_drain_checker: rst_ni high at two clock edges and never asserted");

  localparam int unsigned QueueDepth = MaxWrOpen + 1;

  logic s_aw_fire;
  logic s_w_fire;
  logic r_last_fire;
  logic b_fire;
  assign s_aw_fire = s_aw_valid_i && s_aw_ready_i;
  assign s_w_fire = s_w_valid_i && s_w_ready_i;
  assign r_last_fire = s_r_valid_i && s_r_ready_i && s_r_last_i;
  assign b_fire = s_b_valid_i && s_b_ready_i;

  // Drain mode still presents the W beat that was pending at its entry (until accepted).
  logic w_kept_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_w_kept
    if (!rst_ni) begin
      w_kept_q <= 1'b0;
    end else if (!drain_i) begin
      w_kept_q <= s_w_valid_i && !s_w_ready_i;
    end else if (s_w_fire) begin
      w_kept_q <= 1'b0;
    end
  end

  // The checker's own view of the SoC side (power-on reset, like the SoC): open counts,
  // and the lengths of the AWs presented whose W burst is incomplete, in presentation order
  // (an AW enters in the cycle it is first presented), with the beat count of the head.
  int unsigned           chk_ar_open_q;
  int unsigned           chk_b_open_q;
  int unsigned           chk_acc_owed_q;
  logic                  aw_wait_q;
  logic                  ar_wait_q;
  logic [AxiLenWidth-1:0] q_len_q[QueueDepth];
  int unsigned           q_cnt_q;
  int unsigned           q_beat_q;
  logic                  pres_in_q;
  logic                  aw_first;
  int unsigned           q_cnt_all;
  int unsigned           head_len;
  logic                  burst_end;
  logic                  pres_in;
  logic                  pres_done;

  assign aw_first = s_aw_valid_i && !aw_wait_q;
  assign q_cnt_all = q_cnt_q + int'(aw_first);
  assign head_len = (q_cnt_q != 0) ? int'(q_len_q[0]) : int'(s_aw_len_i);
  assign burst_end = s_w_fire && (q_beat_q == head_len);
  // The presented AW is in the queue (its burst not complete) and is the burst ended now.
  assign pres_in = s_aw_valid_i && (aw_first || pres_in_q);
  assign pres_done = burst_end && pres_in && (q_cnt_all == 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_chk_model
    if (!rst_ni) begin
      chk_ar_open_q  <= 0;
      chk_b_open_q   <= 0;
      chk_acc_owed_q <= 0;
      aw_wait_q      <= 1'b0;
      ar_wait_q      <= 1'b0;
      q_cnt_q        <= 0;
      q_beat_q       <= 0;
      pres_in_q      <= 1'b0;
    end else begin
      chk_ar_open_q <= chk_ar_open_q + int'(s_ar_valid_i && s_ar_ready_i) - int'(r_last_fire);
      chk_b_open_q  <= chk_b_open_q + int'(s_aw_fire) - int'(b_fire);
      aw_wait_q     <= s_aw_valid_i && !s_aw_ready_i;
      ar_wait_q     <= s_ar_valid_i && !s_ar_ready_i;
      if (burst_end) begin
        for (int unsigned i = 0; i + 1 < QueueDepth; i++) q_len_q[i] <= q_len_q[i+1];
      end
      if (aw_first && !(burst_end && (q_cnt_q == 0))) begin
        q_len_q[q_cnt_q-int'(burst_end)] <= s_aw_len_i;
      end
      q_cnt_q   <= q_cnt_all - int'(burst_end);
      q_beat_q  <= burst_end ? 0 : (q_beat_q + int'(s_w_fire));
      pres_in_q <= s_aw_valid_i && !s_aw_ready_i && pres_in && !pres_done;
    end
  end

  // Accepted AWs whose burst is incomplete: the queue without the presented AW.
  int unsigned acc_owed;
  assign acc_owed = q_cnt_q - int'(pres_in_q);

  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      s_aw_valid_i && !s_aw_ready_i |=> s_aw_valid_i && $stable(
      s_aw_i
  ) && $stable(
      s_aw_len_i
  ))
  else $error("nj_axi_face_drain: AW withdrawn or changed before its handshake");

  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      s_ar_valid_i && !s_ar_ready_i |=> s_ar_valid_i && $stable(
      s_ar_i
  ))
  else $error("nj_axi_face_drain: AR withdrawn or changed before its handshake");

  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      s_w_valid_i && !s_w_ready_i |=> s_w_valid_i)
  else $error("nj_axi_face_drain: W withdrawn before its handshake");

  a_w_payload_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      s_w_valid_i && !s_w_ready_i |=> $stable(
      s_w_data_i
  ) && $stable(
      s_w_strb_i
  ) && $stable(
      s_w_last_i
  ))
  else $error("nj_axi_face_drain: W payload changed before its handshake");

  a_w_after_awvalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      s_w_valid_i |-> (q_cnt_all != 0))
  else $error("nj_axi_face_drain: W beat at the SoC side ahead of its AWVALID");

  a_w_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      s_w_valid_i |-> (s_w_last_i == (q_beat_q == head_len)))
  else $error("nj_axi_face_drain: SoC-side WLAST not on beat len + 1 of its AW");

  a_w_owed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (q_cnt_all <= QueueDepth) && (acc_owed <= MaxWrOpen))
  else $error("nj_axi_face_drain: more than MaxWrOpen accepted AWs owe W beats");

  a_no_stray_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      r_last_fire |-> (chk_ar_open_q != 0))
  else $error("nj_axi_face_drain: last R with no AR open at the face");

  a_no_stray_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      b_fire |-> (chk_b_open_q != 0))
  else $error("nj_axi_face_drain: B with no AW open at the face");

  a_unit_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (int'(ar_open_i) == chk_ar_open_q) && (int'(b_open_i) == chk_b_open_q) &&
      (int'(w_len_cnt_i) == acc_owed))
  else $error("nj_axi_face_drain: the unit's counts differ from the SoC side's handshakes");

  a_open_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (chk_ar_open_q <= MaxOpen) && (chk_b_open_q <= MaxOpen))
  else $error("nj_axi_face_drain: more than MaxOpen transactions open at the face");

  a_wr_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (int'(w_len_cnt_i) <= MaxWrOpen) && !(w_len_push_i && (int'(w_len_cnt_i) == MaxWrOpen)))
  else $error("nj_axi_face_drain: W length FIFO overflow");

  a_w_last_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !drain_i && m_w_valid_i && s_w_valid_i |-> (m_w_last_i == w_burst_last_i))
  else $error("nj_axi_face_drain: manager WLAST disagrees with its AW length");

  // Something open at the SoC, an AW or AR presented since an earlier cycle, or W owed.
  a_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      open_i == ((chk_ar_open_q != 0) || (chk_b_open_q != 0) || aw_wait_q ||
      ar_wait_q || (acc_owed != 0)))
  else $error("nj_axi_face_drain: open_o disagrees with the face's open, held or owed state");

  a_busy_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      drain_i && ((chk_ar_open_q != 0) || (chk_b_open_q != 0) || s_aw_valid_i ||
      s_ar_valid_i || s_w_valid_i || (q_cnt_q != 0)) |-> busy_i)
  else $error("nj_axi_face_drain: busy low in drain mode with something open or owed");

  a_busy_def :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      busy_i == (drain_i && open_i))
  else $error("nj_axi_face_drain: busy_o is not drain mode with something open");

  a_drain_quiet_mgr :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      drain_i |-> !m_aw_ready_i && !m_w_ready_i && !m_ar_ready_i && !m_b_valid_i &&
      !m_r_valid_i)
  else $error("nj_axi_face_drain: manager side active in drain mode");

  a_drain_accepts :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      drain_i |-> s_b_ready_i && s_r_ready_i && (!s_w_valid_i || w_kept_q ||
      (s_w_strb_i == '0)))
  else $error("nj_axi_face_drain: drain mode refuses an answer or writes data");

  a_busy_stays_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      drain_i && !busy_i ##1 drain_i |-> !busy_i)
  else $error("nj_axi_face_drain: busy rose again in drain mode");

endmodule
