// nj_axi_sub_face_drain: AXI4 subordinate face of a CDC bridge toward the SoC, drained on reset.
//
// Between the SoC's manager (soc_*) and the SoC side of the host slave's bridge (bridge_*),
// on the power-on reset rst_ni. Tables, oldest first: ID and length of each AR without its
// last R, ID of each AW without its B, length of each AW with its W burst incomplete; W
// beats enter a one-beat register and go on only while an accepted AW owes beats.
// drain_i low (normal): channels pass, one mux after the bridge's flops or the SoC's inputs;
// AR (AW) is held off, valid and ready, while MaxRdOpen ARs (MaxWrOpen AWs) are open.
// drain_i high (a register of the reset tree: the bridge about to reset, in reset or just
// out of it): no valid or ready on the bridge side; AW and AR wait; owed W beats are taken
// and dropped; each accepted AW with its W burst complete gets one B and each accepted AR
// its remaining beats of ARLEN + 1, in acceptance order: a B or R beat presented and not
// taken at the change keeps its payload until its handshake, any other is SLVERR (R data 0,
// RLAST on the last beat). open_o (registers): an AR or AW accepted and not answered; the
// reset sequence keeps drain mode while it is high. busy_o = drain_i && open_o.
// Ordering: the cluster answers the face's reads, and its writes, in acceptance order; IDs
// are the SoC's IdWidth bits (the bits above zero).
// Latency: W one cycle (the register, full rate; a beat after its AW handshake at the
// earliest); none on the other channels. No path from a soc_* input to a soc_* output.
// Handshakes: AXI4 valid/ready on both faces.
module nj_axi_sub_face_drain #(
    parameter  int unsigned IdWidth     = nj_pkg::AxiSlvIdWidth,
    parameter  int unsigned MaxRdOpen   = 16,
    parameter  int unsigned MaxWrOpen   = 16,
    localparam int unsigned AxiLenWidth = 8,
    localparam int unsigned RdCntWidth  = $clog2(MaxRdOpen + 1),
    localparam int unsigned WrCntWidth  = $clog2(MaxWrOpen + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // mode: high = drain (a register in this clock domain)
    input  logic                drain_i,
    // SoC side: the SoC's manager
    input  nj_pkg::nj_axi_req_t soc_req_i,
    output nj_pkg::nj_axi_rsp_t soc_rsp_o,
    // bridge side: the SoC face of the host slave's CDC bridge
    output nj_pkg::nj_axi_req_t bridge_req_o,
    input  nj_pkg::nj_axi_rsp_t bridge_rsp_i,
    // drain state
    output logic                open_o,
    output logic                busy_o
);

  import nj_pkg::*;

  if ((IdWidth < 1) || (IdWidth > AxiIdWidth)) begin : gen_id_check
    $error("nj_axi_sub_face_drain: IdWidth must be 1 to AxiIdWidth");
  end
  if ((MaxRdOpen < 1) || (MaxWrOpen < 1)) begin : gen_open_check
    $error("nj_axi_sub_face_drain: MaxRdOpen and MaxWrOpen must be at least 1");
  end

  typedef logic [IdWidth-1:0] id_t;
  typedef logic [AxiLenWidth-1:0] axi_len_t;

  // An accepted AR: its ID and length.
  typedef struct packed {
    id_t      id;
    axi_len_t len;
  } rd_entry_t;

  localparam logic [RdCntWidth-1:0] RdFull = RdCntWidth'(MaxRdOpen);
  localparam logic [WrCntWidth-1:0] WrFull = WrCntWidth'(MaxWrOpen);

  logic                  drain_mode;
  // Tables (registered fill levels) and their heads.
  logic [RdCntWidth-1:0] rd_cnt;
  logic [WrCntWidth-1:0] b_cnt;
  logic [WrCntWidth-1:0] w_cnt;
  rd_entry_t             rd_head;
  rd_entry_t             rd_push;
  id_t                   b_head_id;
  axi_len_t              w_head_len;
  logic                  rd_room;
  logic                  wr_room;
  logic                  w_owed;
  logic                  b_due;
  logic                  r_due;
  // Beats sent of the R burst and forwarded or dropped of the W burst in progress.
  axi_len_t              r_beat_q;
  axi_len_t              w_beat_q;
  logic                  r_burst_last;
  logic                  w_burst_last;
  // W register: a beat taken from the SoC, not yet forwarded to the bridge or dropped.
  logic                  w_reg_valid_q;
  nj_axi_w_t             w_reg_q;
  logic                  w_reg_pop;
  // SoC-side handshakes.
  logic                  aw_fire;
  logic                  w_fire;
  logic                  b_fire;
  logic                  ar_fire;
  logic                  r_fire;
  // Copies of the B and the R beat presented and not taken in the last normal cycle.
  logic                  b_held_valid_q;
  nj_axi_b_t             b_held_q;
  logic                  r_held_valid_q;
  nj_axi_r_t             r_held_q;
  nj_axi_b_t             b_drain;
  nj_axi_r_t             r_drain;

  // drain_i is a register of the reset tree (not a reset net), in this clock domain; it
  // rises before the bridge's reset asserts and falls no earlier than its release.
  assign drain_mode = drain_i;

  // The gates and the due conditions are registers or compares of registers only.
  assign rd_room = (rd_cnt != RdFull);
  assign wr_room = (b_cnt != WrFull);
  assign w_owed = (w_cnt != '0);
  // W bursts complete in AW order: the oldest AW without its B has its W burst complete
  // when fewer AWs owe W beats than wait for a B.
  assign b_due = (b_cnt > w_cnt);
  assign r_due = (rd_cnt != '0);
  assign r_burst_last = (r_beat_q == rd_head.len);
  assign w_burst_last = (w_beat_q == w_head_len);

  // The registered beat leaves while an accepted AW owes beats: to the bridge in normal
  // mode, dropped in drain mode. A beat whose AW is not yet accepted waits, in either mode.
  assign w_reg_pop = w_reg_valid_q && w_owed && (drain_mode || bridge_rsp_i.w_ready);

  // ---------------------------------------------------------------------------------------
  // Answers of drain mode: the copy of a presented B or R beat, else SLVERR.
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_drain_answers
    b_drain      = '0;
    b_drain.id   = AxiIdWidth'(b_head_id);
    b_drain.resp = AxiRespSlverr;
    if (b_held_valid_q) begin
      b_drain = b_held_q;
    end
    r_drain      = '0;
    r_drain.id   = AxiIdWidth'(rd_head.id);
    r_drain.resp = AxiRespSlverr;
    r_drain.last = r_burst_last;
    if (r_held_valid_q) begin
      r_drain = r_held_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_channels
    bridge_req_o          = soc_req_i;
    bridge_req_o.aw_valid = soc_req_i.aw_valid && !drain_mode && wr_room;
    bridge_req_o.w_valid  = w_reg_valid_q && w_owed && !drain_mode;
    bridge_req_o.w        = w_reg_q;
    bridge_req_o.ar_valid = soc_req_i.ar_valid && !drain_mode && rd_room;
    bridge_req_o.b_ready  = soc_req_i.b_ready && !drain_mode;
    bridge_req_o.r_ready  = soc_req_i.r_ready && !drain_mode;

    soc_rsp_o.aw_ready = bridge_rsp_i.aw_ready && !drain_mode && wr_room;
    soc_rsp_o.w_ready  = !w_reg_valid_q || w_reg_pop;
    soc_rsp_o.ar_ready = bridge_rsp_i.ar_ready && !drain_mode && rd_room;
    soc_rsp_o.b_valid  = drain_mode ? b_due : bridge_rsp_i.b_valid;
    soc_rsp_o.b        = drain_mode ? b_drain : bridge_rsp_i.b;
    soc_rsp_o.r_valid  = drain_mode ? r_due : bridge_rsp_i.r_valid;
    soc_rsp_o.r        = drain_mode ? r_drain : bridge_rsp_i.r;
  end

  assign aw_fire = soc_req_i.aw_valid && soc_rsp_o.aw_ready;
  assign w_fire  = soc_req_i.w_valid && soc_rsp_o.w_ready;
  assign b_fire  = soc_rsp_o.b_valid && soc_req_i.b_ready;
  assign ar_fire = soc_req_i.ar_valid && soc_rsp_o.ar_ready;
  assign r_fire  = soc_rsp_o.r_valid && soc_req_i.r_ready;

  assign open_o = r_due || (b_cnt != '0);
  assign busy_o = drain_mode && open_o;

  // ---------------------------------------------------------------------------------------
  // Tables (power-on reset). Room is reserved by the gates: a push finds its FIFO not full;
  // a pop finds its head, pushed in an earlier cycle.
  // ---------------------------------------------------------------------------------------
  assign rd_push = '{id: id_t'(soc_req_i.ar.id), len: soc_req_i.ar.len};

  nj_fifo #(
      .data_t(rd_entry_t),
      .Depth (MaxRdOpen)
  ) u_rd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(ar_fire),
      .push_ready_o(),
      .push_data_i (rd_push),
      .pop_valid_o (),
      .pop_ready_i (r_fire && r_burst_last),
      .pop_data_o  (rd_head),
      .count_o     (rd_cnt)
  );

  nj_fifo #(
      .data_t(id_t),
      .Depth (MaxWrOpen)
  ) u_b_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(aw_fire),
      .push_ready_o(),
      .push_data_i (id_t'(soc_req_i.aw.id)),
      .pop_valid_o (),
      .pop_ready_i (b_fire),
      .pop_data_o  (b_head_id),
      .count_o     (b_cnt)
  );

  nj_fifo #(
      .data_t(axi_len_t),
      .Depth (MaxWrOpen)
  ) u_w_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(aw_fire),
      .push_ready_o(),
      .push_data_i (soc_req_i.aw.len),
      .pop_valid_o (),
      .pop_ready_i (w_reg_pop && w_burst_last),
      .pop_data_o  (w_head_len),
      .count_o     (w_cnt)
  );

  // ---------------------------------------------------------------------------------------
  // W register, beat counts and held answers (power-on reset)
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_w_reg_valid
    if (!rst_ni) begin
      w_reg_valid_q <= 1'b0;
    end else if (w_fire || w_reg_pop) begin
      w_reg_valid_q <= w_fire;
    end
  end

  always_ff @(posedge clk_i) begin : proc_w_reg
    if (w_fire) begin
      w_reg_q <= soc_req_i.w;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_beat_regs
    if (!rst_ni) begin
      r_beat_q <= '0;
      w_beat_q <= '0;
    end else begin
      if (r_fire) begin
        r_beat_q <= r_burst_last ? '0 : (r_beat_q + axi_len_t'(1));
      end
      if (w_reg_pop) begin
        w_beat_q <= w_burst_last ? '0 : (w_beat_q + axi_len_t'(1));
      end
    end
  end

  // In normal mode the held valids copy the presented-not-taken state of the cycle; in
  // drain mode they stay until the handshake.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_held_valid_regs
    if (!rst_ni) begin
      b_held_valid_q <= 1'b0;
      r_held_valid_q <= 1'b0;
    end else if (!drain_mode) begin
      b_held_valid_q <= bridge_rsp_i.b_valid && !soc_req_i.b_ready;
      r_held_valid_q <= bridge_rsp_i.r_valid && !soc_req_i.r_ready;
    end else begin
      if (b_fire) begin
        b_held_valid_q <= 1'b0;
      end
      if (r_fire) begin
        r_held_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_held_regs
    if (!drain_mode && bridge_rsp_i.b_valid) begin
      b_held_q <= bridge_rsp_i.b;
    end
    if (!drain_mode && bridge_rsp_i.r_valid) begin
      r_held_q <= bridge_rsp_i.r;
    end
  end

endmodule
