// nj_axi_sub_face_drain_checker: concurrent assertions for nj_axi_sub_face_drain, by bind.
//
// SoC side (power-on reset rst_ni, all modes and mode changes): nj_axi_protocol_checker, ID
// bits above IdWidth zero. The checker's own model from the SoC-side handshakes: accepted
// ARs (ID, length) without their last R and the beat count of the oldest; accepted AWs (ID)
// without their B; lengths of accepted AWs owing W beats and the beats of the oldest that
// left the W register; the W register (a beat taken at the SoC side until it leaves: while
// an AW owes beats, in drain mode at once, in normal mode on the bridge's WREADY).
// W, all modes: SoC-side WREADY exactly "register empty or its beat leaving", so at most one
// beat is taken ahead of its AW; the bridge's W valid exactly "register full and owed" in
// normal mode, its payload the registered SoC beat. Drain mode: no bridge-side valid or
// ready, AW and AR ready 0, BVALID exactly while the oldest AW has its W burst complete,
// RVALID exactly while an AR is open; an answer is the kept copy of the B or R beat
// presented and not taken in the last normal cycle, else SLVERR with the oldest
// transaction's ID (R data 0, RLAST on beat ARLEN + 1). Normal mode: AW, AR, B and R pass
// unchanged but for the gates; the bridge's B has the oldest open AW's ID after its W burst
// left the register, its R the oldest open AR's ID with RLAST on beat ARLEN + 1. Never more
// than MaxRdOpen (MaxWrOpen) open; the unit's counts and W register valid equal the model's;
// open_o exactly "an AR or AW open"; busy_o = drain_i && open_o; in drain mode open_o once
// low stays low.
module nj_axi_sub_face_drain_checker #(
    parameter int unsigned IdWidth    = 4,
    parameter int unsigned MaxRdOpen  = 16,
    parameter int unsigned MaxWrOpen  = 16,
    parameter int unsigned RdCntWidth = 5,
    parameter int unsigned WrCntWidth = 5
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  drain_i,
    // SoC side
    input nj_pkg::nj_axi_req_t   soc_req_i,
    input nj_pkg::nj_axi_rsp_t   soc_rsp_i,
    // bridge side
    input nj_pkg::nj_axi_req_t   bridge_req_i,
    input nj_pkg::nj_axi_rsp_t   bridge_rsp_i,
    // outputs and internal state of the unit
    input logic                  open_i,
    input logic                  busy_i,
    input logic [RdCntWidth-1:0] rd_cnt_i,
    input logic [WrCntWidth-1:0] b_cnt_i,
    input logic [WrCntWidth-1:0] w_cnt_i,
    input logic [           7:0] r_beat_i,
    input logic [           7:0] w_beat_i,
    input logic                  w_reg_valid_i
);

  import nj_pkg::*;

  // Reset seen: the properties hold once the checker has seen its reset asserted. A reset
  // net that starts low has no falling edge, so the flops it resets (and this checker's
  // own state) keep random initial values up to the first clock edge. A reset never seen
  // asserted while its clock runs fails the rst_seen assertion (never disabled).
  logic rst_seen_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  a_rst_seen :
  assert property (@(posedge clk_i) disable iff (1'b0)
      rst_ni && !rst_seen_q |=> !rst_ni || rst_seen_q)
  else $error("nj_axi_sub_face_drain_checker: rst_ni high at two clock edges, never asserted");

  // The SoC side obeys AXI4 in both modes and across the changes of mode.
  nj_axi_protocol_checker #(
      .CheckIdLow(1'b1),
      .IdLowWidth(IdWidth)
  ) u_soc_protocol (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (soc_req_i),
      .rsp_i (soc_rsp_i)
  );

  typedef logic [AxiIdWidth-1:0] axi_id_t;
  typedef logic [7:0] axi_len_t;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;
  assign aw_fire = soc_req_i.aw_valid && soc_rsp_i.aw_ready;
  assign w_fire  = soc_req_i.w_valid && soc_rsp_i.w_ready;
  assign b_fire  = soc_rsp_i.b_valid && soc_req_i.b_ready;
  assign ar_fire = soc_req_i.ar_valid && soc_rsp_i.ar_ready;
  assign r_fire  = soc_rsp_i.r_valid && soc_req_i.r_ready;

  // ---------------------------------------------------------------------------------------
  // The checker's model, oldest first at index 0 (one spare entry shows an overflow).
  // ---------------------------------------------------------------------------------------
  axi_id_t     ar_id_q   [MaxRdOpen+1];
  axi_len_t    ar_len_q  [MaxRdOpen+1];
  int unsigned ar_cnt_q;
  axi_len_t    r_beat_q;
  axi_id_t     aw_id_q   [MaxWrOpen+1];
  int unsigned aw_cnt_q;
  axi_len_t    wl_len_q  [MaxWrOpen+1];
  int unsigned wl_cnt_q;
  axi_len_t    w_beat_q;
  // The W register: a beat taken at the SoC side and not yet forwarded or dropped.
  logic        w_reg_valid_q;
  nj_axi_w_t   w_reg_q;
  // The B and R beat presented and not taken in the last normal cycle, kept in drain mode
  // until their handshake.
  logic        kept_b_valid_q;
  nj_axi_b_t   kept_b_q;
  logic        kept_r_valid_q;
  nj_axi_r_t   kept_r_q;

  logic        r_last_beat;
  logic        ar_pop;
  logic        aw_pop;
  logic        wl_pop;
  logic        b_head_done;
  logic        w_owed;
  logic        w_leave;
  assign w_owed      = (wl_cnt_q != 0);
  // The registered beat leaves while an accepted AW owes beats: dropped in drain mode, in
  // normal mode forwarded when the bridge's WREADY is high.
  assign w_leave     = w_reg_valid_q && w_owed && (drain_i || bridge_rsp_i.w_ready);
  assign r_last_beat = (r_beat_q == ar_len_q[0]);
  assign ar_pop      = r_fire && r_last_beat && (ar_cnt_q != 0);
  assign aw_pop      = b_fire && (aw_cnt_q != 0);
  assign wl_pop      = w_leave && (w_beat_q == wl_len_q[0]);
  // W bursts complete in AW order: the oldest AW without its B has its W burst complete
  // when fewer AWs owe W beats than wait for a B.
  assign b_head_done = (aw_cnt_q > wl_cnt_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_model
    if (!rst_ni) begin
      ar_cnt_q       <= 0;
      r_beat_q       <= '0;
      aw_cnt_q       <= 0;
      wl_cnt_q       <= 0;
      w_beat_q       <= '0;
      w_reg_valid_q  <= 1'b0;
      kept_b_valid_q <= 1'b0;
      kept_r_valid_q <= 1'b0;
    end else begin
      int unsigned ar_idx;
      int unsigned aw_idx;
      int unsigned wl_idx;
      ar_idx = ar_cnt_q - int'(ar_pop);
      aw_idx = aw_cnt_q - int'(aw_pop);
      wl_idx = wl_cnt_q - int'(wl_pop);
      if (ar_pop) begin
        for (int unsigned i = 0; i < MaxRdOpen; i++) begin
          ar_id_q[i]  <= ar_id_q[i+1];
          ar_len_q[i] <= ar_len_q[i+1];
        end
      end
      if (ar_fire && (ar_idx <= MaxRdOpen)) begin
        ar_id_q[ar_idx]  <= soc_req_i.ar.id;
        ar_len_q[ar_idx] <= soc_req_i.ar.len;
      end
      if (aw_pop) begin
        for (int unsigned i = 0; i < MaxWrOpen; i++) aw_id_q[i] <= aw_id_q[i+1];
      end
      if (aw_fire && (aw_idx <= MaxWrOpen)) aw_id_q[aw_idx] <= soc_req_i.aw.id;
      if (wl_pop) begin
        for (int unsigned i = 0; i < MaxWrOpen; i++) wl_len_q[i] <= wl_len_q[i+1];
      end
      if (aw_fire && (wl_idx <= MaxWrOpen)) wl_len_q[wl_idx] <= soc_req_i.aw.len;
      ar_cnt_q <= ar_idx + int'(ar_fire);
      aw_cnt_q <= aw_idx + int'(aw_fire);
      wl_cnt_q <= wl_idx + int'(aw_fire);
      if (r_fire) r_beat_q <= r_last_beat ? '0 : (r_beat_q + 8'd1);
      if (w_leave) w_beat_q <= (w_beat_q == wl_len_q[0]) ? '0 : (w_beat_q + 8'd1);
      if (w_fire || w_leave) w_reg_valid_q <= w_fire;
      if (!drain_i) begin
        kept_b_valid_q <= soc_rsp_i.b_valid && !soc_req_i.b_ready;
        kept_r_valid_q <= soc_rsp_i.r_valid && !soc_req_i.r_ready;
      end else begin
        if (b_fire) kept_b_valid_q <= 1'b0;
        if (r_fire) kept_r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_w_reg
    if (w_fire) w_reg_q <= soc_req_i.w;
  end

  always_ff @(posedge clk_i) begin : proc_kept
    if (!drain_i) begin
      kept_b_q <= soc_rsp_i.b;
      kept_r_q <= soc_rsp_i.r;
    end
  end

  // The answers the drain makes for the oldest transactions.
  nj_axi_b_t slverr_b;
  nj_axi_r_t slverr_r;
  always_comb begin : proc_slverr
    slverr_b      = '0;
    slverr_b.id   = aw_id_q[0];
    slverr_b.resp = AxiRespSlverr;
    slverr_r      = '0;
    slverr_r.id   = ar_id_q[0];
    slverr_r.resp = AxiRespSlverr;
    slverr_r.last = r_last_beat;
  end

  // ---------------------------------------------------------------------------------------
  // Drain mode
  // ---------------------------------------------------------------------------------------
  a_drain_bridge_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      drain_i |-> !bridge_req_i.aw_valid && !bridge_req_i.w_valid && !bridge_req_i.ar_valid &&
      !bridge_req_i.b_ready && !bridge_req_i.r_ready)
  else $error("nj_axi_sub_face_drain: bridge-side valid or ready in drain mode");

  a_drain_no_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      drain_i |-> !soc_rsp_i.aw_ready && !soc_rsp_i.ar_ready)
  else $error("nj_axi_sub_face_drain: AW or AR accepted in drain mode");

  // Owed beats go through the register and are dropped, one per cycle; a beat whose AW is
  // not accepted stays in the register across drain mode.
  a_drain_w_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      drain_i && w_reg_valid_q |-> soc_rsp_i.w_ready == w_owed)
  else $error("nj_axi_sub_face_drain: drain mode W register neither drops owed nor keeps unowed");

  a_drain_b_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      drain_i |-> soc_rsp_i.b_valid == b_head_done)
  else $error("nj_axi_sub_face_drain: drain-mode BVALID not exactly for a completed write");

  a_drain_r_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      drain_i |-> soc_rsp_i.r_valid == (ar_cnt_q != 0))
  else $error("nj_axi_sub_face_drain: drain-mode RVALID not exactly while an AR is open");

  a_drain_b_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      drain_i && soc_rsp_i.b_valid |->
      (kept_b_valid_q ? (soc_rsp_i.b == kept_b_q) : (soc_rsp_i.b == slverr_b)))
  else $error("nj_axi_sub_face_drain: drain-mode B neither the kept copy nor SLVERR of its AW");

  a_drain_r_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      drain_i && soc_rsp_i.r_valid |->
      (kept_r_valid_q ? (soc_rsp_i.r == kept_r_q) : (soc_rsp_i.r == slverr_r)))
  else $error("nj_axi_sub_face_drain: drain-mode R neither the kept copy nor SLVERR of its AR");

  a_drain_open_stays_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      drain_i && !open_i ##1 drain_i |-> !open_i)
  else $error("nj_axi_sub_face_drain: open_o rose again in drain mode");

  // ---------------------------------------------------------------------------------------
  // Normal mode
  // ---------------------------------------------------------------------------------------
  a_pass_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !drain_i |-> (bridge_req_i.aw == soc_req_i.aw) && (bridge_req_i.ar == soc_req_i.ar) &&
      (bridge_req_i.b_ready == soc_req_i.b_ready) && (bridge_req_i.r_ready == soc_req_i.r_ready))
  else $error("nj_axi_sub_face_drain: normal-mode request not passed to the bridge");

  a_pass_gates :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !drain_i |->
      (bridge_req_i.aw_valid == (soc_req_i.aw_valid && (aw_cnt_q < MaxWrOpen))) &&
      (soc_rsp_i.aw_ready == (bridge_rsp_i.aw_ready && (aw_cnt_q < MaxWrOpen))) &&
      (bridge_req_i.ar_valid == (soc_req_i.ar_valid && (ar_cnt_q < MaxRdOpen))) &&
      (soc_rsp_i.ar_ready == (bridge_rsp_i.ar_ready && (ar_cnt_q < MaxRdOpen))))
  else $error("nj_axi_sub_face_drain: normal-mode AW or AR gate wrong");

  a_pass_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !drain_i |-> (bridge_req_i.w_valid == (w_reg_valid_q && w_owed)))
  else $error("nj_axi_sub_face_drain: bridge W valid not exactly a registered beat owed");

  a_pass_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !drain_i |-> (soc_rsp_i.b_valid == bridge_rsp_i.b_valid) &&
      (soc_rsp_i.b == bridge_rsp_i.b) && (soc_rsp_i.r_valid == bridge_rsp_i.r_valid) &&
      (soc_rsp_i.r == bridge_rsp_i.r))
  else $error("nj_axi_sub_face_drain: normal-mode B or R not passed to the SoC");

  // The cluster behind the bridge answers in acceptance order per direction.
  a_bridge_b_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !drain_i && bridge_rsp_i.b_valid |-> b_head_done && (bridge_rsp_i.b.id == aw_id_q[0]))
  else $error("nj_axi_sub_face_drain: bridge B not for the oldest open AW after its W burst");

  a_bridge_r_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !drain_i && bridge_rsp_i.r_valid |-> (ar_cnt_q != 0) &&
      (bridge_rsp_i.r.id == ar_id_q[0]) && (bridge_rsp_i.r.last == r_last_beat))
  else $error("nj_axi_sub_face_drain: bridge R not the next beat of the oldest open AR");

  a_bridge_w_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      bridge_req_i.w_valid |-> w_owed && w_reg_valid_q)
  else $error("nj_axi_sub_face_drain: W beat at the bridge with no accepted AW owing beats");

  a_bridge_w_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      bridge_req_i.w_valid |-> (bridge_req_i.w == w_reg_q))
  else $error("nj_axi_sub_face_drain: bridge W beat not the registered SoC-side beat");

  // ---------------------------------------------------------------------------------------
  // W register, all modes
  // ---------------------------------------------------------------------------------------
  a_w_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      soc_rsp_i.w_ready == (!w_reg_valid_q || w_leave))
  else $error("nj_axi_sub_face_drain: WREADY is not exactly register empty or leaving");

  a_w_one_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      w_fire && w_reg_valid_q |-> w_owed)
  else $error("nj_axi_sub_face_drain: a second W beat taken ahead of its AW");

  // ---------------------------------------------------------------------------------------
  // Gates, counts and state outputs
  // ---------------------------------------------------------------------------------------
  a_gate_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (ar_cnt_q <= MaxRdOpen) && (aw_cnt_q <= MaxWrOpen) && (wl_cnt_q <= aw_cnt_q) &&
      !(ar_fire && (ar_cnt_q >= MaxRdOpen)) && !(aw_fire && (aw_cnt_q >= MaxWrOpen)))
  else $error("nj_axi_sub_face_drain: more than MaxRdOpen ARs or MaxWrOpen AWs open");

  a_unit_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (int'(rd_cnt_i) == ar_cnt_q) && (int'(b_cnt_i) == aw_cnt_q) &&
      (int'(w_cnt_i) == wl_cnt_q) && (r_beat_i == r_beat_q) && (w_beat_i == w_beat_q) &&
      (w_reg_valid_i == w_reg_valid_q))
  else $error("nj_axi_sub_face_drain: the unit's counts differ from the SoC-side handshakes");

  a_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      open_i == ((ar_cnt_q != 0) || (aw_cnt_q != 0)))
  else $error("nj_axi_sub_face_drain: open_o is not exactly an AR or AW open");

  a_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      busy_i == (drain_i && open_i))
  else $error("nj_axi_sub_face_drain: busy_o is not drain mode with something open");

endmodule
