// nj_axi_face_drain_checker: concurrent assertions for nj_axi_face_drain, attached by bind.
//
// At the SoC side: AW and AR keep valid and payload until their handshake, in either mode
// and across the change into drain mode; so does W (a beat pending at that change keeps
// its data and strobes, the owed beats after it have WSTRB 0). The face
// answers only what it accepted (no B or last R at an open count of 0), the open counts
// stay within MaxOpen and the W length FIFO within MaxWrOpen (no push while full). The
// manager's WLAST matches its AW length. In drain mode the manager side sees no valid or
// ready, B and R are accepted, WSTRB is 0, and busy_o once low stays low.
module nj_axi_face_drain_checker #(
    parameter int unsigned AxWidth      = 1,
    parameter int unsigned DataWidth    = 64,
    parameter int unsigned MaxOpen      = 16,
    parameter int unsigned MaxWrOpen    = 4,
    parameter int unsigned OpenCntWidth = 5,
    parameter int unsigned WrCntWidth   = 3
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    sys_rst_ni,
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
    input logic [             7:0] s_aw_len_i,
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
    // internal state
    input logic [OpenCntWidth-1:0] ar_open_i,
    input logic [OpenCntWidth-1:0] b_open_i,
    input logic [  WrCntWidth-1:0] wr_cnt_i,
    input logic                    wr_push_i,
    input logic                    cur_last_i,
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

  logic normal;
  logic r_last_fire;
  logic b_fire;
  assign normal = sys_rst_ni;
  assign r_last_fire = s_r_valid_i && s_r_ready_i && s_r_last_i;
  assign b_fire = s_b_valid_i && s_b_ready_i;

  // Drain mode still presents the W beat that was pending at its entry (until accepted).
  logic w_kept_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_w_kept
    if (!rst_ni) begin
      w_kept_q <= 1'b0;
    end else if (normal) begin
      w_kept_q <= s_w_valid_i && !s_w_ready_i;
    end else if (s_w_valid_i && s_w_ready_i) begin
      w_kept_q <= 1'b0;
    end
  end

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

  a_no_stray_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      r_last_fire |-> (ar_open_i != '0))
  else $error("nj_axi_face_drain: last R with no AR open at the face");

  a_no_stray_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      b_fire |-> (b_open_i != '0))
  else $error("nj_axi_face_drain: B with no AW open at the face");

  a_open_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (int'(ar_open_i) <= MaxOpen) && (int'(b_open_i) <= MaxOpen))
  else $error("nj_axi_face_drain: more than MaxOpen transactions open at the face");

  a_wr_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (int'(wr_cnt_i) <= MaxWrOpen) && !(wr_push_i && (int'(wr_cnt_i) == MaxWrOpen)))
  else $error("nj_axi_face_drain: W length FIFO overflow");

  a_w_last_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      normal && m_w_valid_i && s_w_valid_i |-> (m_w_last_i == cur_last_i))
  else $error("nj_axi_face_drain: manager WLAST disagrees with its AW length");

  a_drain_quiet_mgr :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !normal |-> !m_aw_ready_i && !m_w_ready_i && !m_ar_ready_i && !m_b_valid_i &&
      !m_r_valid_i)
  else $error("nj_axi_face_drain: manager side active in drain mode");

  a_drain_accepts :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !normal |-> s_b_ready_i && s_r_ready_i && (!s_w_valid_i || w_kept_q ||
      (s_w_strb_i == '0)))
  else $error("nj_axi_face_drain: drain mode refuses an answer or writes data");

  a_busy_stays_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !normal && !busy_i ##1 !normal |-> !busy_i)
  else $error("nj_axi_face_drain: busy rose again in drain mode");

  a_busy_mode :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) busy_i |-> !normal)
  else $error("nj_axi_face_drain: busy outside drain mode");

endmodule
