// nj_axi_face_drain: AXI4 manager face of a CDC bridge toward the SoC, drained on reset.
//
// Sits between the SoC side of a bridge (m_*) and the SoC (s_*). drain_i low (normal): the
// channels pass combinationally (one mux level), except that AW is held off while MaxWrOpen
// accepted AWs still owe W beats, and a W beat passes only while an accepted AW owes beats
// or an AW has been presented since an earlier cycle (W one cycle after AWVALID at the
// earliest, never ahead of it). drain_i high (drain, a register of the reset tree; the
// bridge side about to reset, in reset or just out of it): m_* valids and readies are 0; an
// AW, AR or W beat presented and not accepted at the change stays presented from its held
// copy until accepted; the other W beats owed to every accepted or presented AW are sent
// with WSTRB and WDATA 0 and WLAST on the burst's last beat; B and R are accepted and
// counted down. open_o (from registers): a transaction open at the SoC (AR to last R, AW to
// B), an AW or AR held or W beats owed; busy_o = drain_i && open_o. The bookkeeping takes
// the power-on reset rst_ni, so it survives the system reset. Latency: none in normal mode;
// the held copies and the counters load from each cycle's handshakes.
// Handshakes: AXI4 valid/ready on both faces. MaxOpen: most transactions per direction
// open at the face (sizes the counters; the bound checker asserts it).
module nj_axi_face_drain #(
    parameter  int unsigned AxWidth      = 1,
    parameter  int unsigned DataWidth    = 64,
    parameter  int unsigned BWidth       = 1,
    parameter  int unsigned RWidth       = 1,
    parameter  int unsigned MaxOpen      = 16,
    parameter  int unsigned MaxWrOpen    = 4,
    localparam int unsigned AxiLenWidth  = 8,
    localparam int unsigned StrbWidth    = DataWidth / 8,
    localparam int unsigned OpenCntWidth = $clog2(MaxOpen + 1),
    localparam int unsigned WrCntWidth   = $clog2(MaxWrOpen + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // mode: high = drain (a register in this clock domain)
    input  logic                   drain_i,
    // manager side: SoC face of the bridge
    input  logic                   m_aw_valid_i,
    output logic                   m_aw_ready_o,
    input  logic [    AxWidth-1:0] m_aw_i,
    input  logic [AxiLenWidth-1:0] m_aw_len_i,
    input  logic                   m_w_valid_i,
    output logic                   m_w_ready_o,
    input  logic [  DataWidth-1:0] m_w_data_i,
    input  logic [  StrbWidth-1:0] m_w_strb_i,
    input  logic                   m_w_last_i,
    output logic                   m_b_valid_o,
    input  logic                   m_b_ready_i,
    output logic [     BWidth-1:0] m_b_o,
    input  logic                   m_ar_valid_i,
    output logic                   m_ar_ready_o,
    input  logic [    AxWidth-1:0] m_ar_i,
    output logic                   m_r_valid_o,
    input  logic                   m_r_ready_i,
    output logic [     RWidth-1:0] m_r_o,
    output logic                   m_r_last_o,
    // SoC side
    output logic                   s_aw_valid_o,
    input  logic                   s_aw_ready_i,
    output logic [    AxWidth-1:0] s_aw_o,
    output logic [AxiLenWidth-1:0] s_aw_len_o,
    output logic                   s_w_valid_o,
    input  logic                   s_w_ready_i,
    output logic [  DataWidth-1:0] s_w_data_o,
    output logic [  StrbWidth-1:0] s_w_strb_o,
    output logic                   s_w_last_o,
    input  logic                   s_b_valid_i,
    output logic                   s_b_ready_o,
    input  logic [     BWidth-1:0] s_b_i,
    output logic                   s_ar_valid_o,
    input  logic                   s_ar_ready_i,
    output logic [    AxWidth-1:0] s_ar_o,
    input  logic                   s_r_valid_i,
    output logic                   s_r_ready_o,
    input  logic [     RWidth-1:0] s_r_i,
    input  logic                   s_r_last_i,
    // drain state
    output logic                   open_o,
    output logic                   busy_o
);

  if ((AxWidth < 1) || (BWidth < 1) || (RWidth < 1)) begin : gen_width_check
    $error("nj_axi_face_drain: AxWidth, BWidth and RWidth must be at least 1");
  end
  if ((DataWidth < 8) || ((DataWidth % 8) != 0)) begin : gen_data_check
    $error("nj_axi_face_drain: DataWidth must be a multiple of 8");
  end
  if ((MaxOpen < 1) || (MaxWrOpen < 1)) begin : gen_open_check
    $error("nj_axi_face_drain: MaxOpen and MaxWrOpen must be at least 1");
  end

  typedef logic [AxiLenWidth-1:0] axi_len_t;
  typedef logic [OpenCntWidth-1:0] open_cnt_t;

  localparam logic [WrCntWidth-1:0] WrFull = WrCntWidth'(MaxWrOpen);

  logic                  drain_mode;
  logic                  aw_fire;
  logic                  w_fire;
  logic                  b_fire;
  logic                  ar_fire;
  logic                  r_last_fire;
  // Held copies of the AW and AR presented and not accepted in the last normal cycle; in
  // normal mode aw_held_valid_q also says that the presented AW was presented before.
  logic                  aw_held_valid_q;
  logic [   AxWidth-1:0] aw_held_q;
  axi_len_t              aw_len_held_q;
  logic                  ar_held_valid_q;
  logic [   AxWidth-1:0] ar_held_q;
  // Held copy of the W beat presented and not accepted in the last normal cycle.
  logic                  w_held_valid_q;
  logic [ DataWidth-1:0] w_held_data_q;
  logic [ StrbWidth-1:0] w_held_strb_q;
  // Open transactions at the face.
  open_cnt_t             ar_open_q;
  open_cnt_t             b_open_q;
  // W bookkeeping: lengths of accepted AWs whose W burst is incomplete (oldest first), the
  // beats sent of the burst in progress, and whether the held AW's burst is complete.
  logic [WrCntWidth-1:0] w_len_cnt;
  axi_len_t              w_head_len;
  logic                  w_acc_owed;
  logic                  w_len_push;
  logic                  w_len_pop;
  axi_len_t              w_beat_q;
  logic                  aw_held_w_done_q;
  logic                  aw_gate_open;
  logic                  w_allowed;
  axi_len_t              w_burst_len;
  logic                  w_burst_last;

  // drain_i is a register of the reset tree (not a reset net), in this clock domain; it
  // rises before the bridge side's reset asserts and falls no earlier than its release.
  assign drain_mode = drain_i;

  // ---------------------------------------------------------------------------------------
  // AW and AR: pass-through or the held copy
  // ---------------------------------------------------------------------------------------
  // The gate closes only on an AW handshake (w_len_cnt rises only then), so a presented AW
  // keeps its valid.
  assign aw_gate_open = (w_len_cnt != WrFull);

  assign s_aw_valid_o = drain_mode ? aw_held_valid_q : (m_aw_valid_i && aw_gate_open);
  assign s_aw_o = drain_mode ? aw_held_q : m_aw_i;
  assign s_aw_len_o = drain_mode ? aw_len_held_q : m_aw_len_i;
  assign m_aw_ready_o = !drain_mode && s_aw_ready_i && aw_gate_open;

  assign s_ar_valid_o = drain_mode ? ar_held_valid_q : m_ar_valid_i;
  assign s_ar_o = drain_mode ? ar_held_q : m_ar_i;
  assign m_ar_ready_o = !drain_mode && s_ar_ready_i;

  assign aw_fire = s_aw_valid_o && s_aw_ready_i;
  assign ar_fire = s_ar_valid_o && s_ar_ready_i;

  // ---------------------------------------------------------------------------------------
  // W: the burst in progress belongs to the oldest accepted AW with beats owed, else to the
  // held AW. The gate and the burst length are registers only: no path from m_aw_* or
  // s_aw_ready_i to s_w_valid_o, s_w_last_o or m_w_ready_o (a W beat goes one cycle after
  // its AWVALID at the earliest).
  // ---------------------------------------------------------------------------------------
  assign w_acc_owed = (w_len_cnt != '0);
  assign w_allowed = w_acc_owed || (aw_held_valid_q && !aw_held_w_done_q);
  assign w_burst_len = w_acc_owed ? w_head_len : aw_len_held_q;
  assign w_burst_last = (w_beat_q == w_burst_len);

  assign s_w_valid_o = drain_mode ? w_allowed : (m_w_valid_i && w_allowed);
  // AXI holds a beat's payload until its handshake: a beat pending at the change into drain
  // mode keeps its data and strobes; the owed beats after it write nothing.
  assign s_w_data_o = !drain_mode ? m_w_data_i : (w_held_valid_q ? w_held_data_q : '0);
  assign s_w_strb_o = !drain_mode ? m_w_strb_i : (w_held_valid_q ? w_held_strb_q : '0);
  assign s_w_last_o = drain_mode ? w_burst_last : m_w_last_i;
  assign m_w_ready_o = !drain_mode && s_w_ready_i && w_allowed;

  assign w_fire = s_w_valid_o && s_w_ready_i;

  // An accepted AW owes beats unless its burst completed before or with the handshake.
  assign w_len_push = aw_fire && !aw_held_w_done_q &&
      !(w_fire && w_burst_last && !w_acc_owed);
  assign w_len_pop = w_fire && w_burst_last && w_acc_owed;

  // Room is reserved by the AW gate: a push finds the FIFO not full.
  nj_fifo #(
      .data_t(axi_len_t),
      .Depth (MaxWrOpen)
  ) u_wr_len_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(w_len_push),
      .push_ready_o(),
      .push_data_i (s_aw_len_o),
      .pop_valid_o (),
      .pop_ready_i (w_len_pop),
      .pop_data_o  (w_head_len),
      .count_o     (w_len_cnt)
  );

  // ---------------------------------------------------------------------------------------
  // B and R: pass-through, or accepted and dropped
  // ---------------------------------------------------------------------------------------
  assign m_b_valid_o = !drain_mode && s_b_valid_i;
  assign m_b_o = s_b_i;
  assign s_b_ready_o = drain_mode || m_b_ready_i;

  assign m_r_valid_o = !drain_mode && s_r_valid_i;
  assign m_r_o = s_r_i;
  assign m_r_last_o = s_r_last_i;
  assign s_r_ready_o = drain_mode || m_r_ready_i;

  assign b_fire = s_b_valid_i && s_b_ready_o;
  assign r_last_fire = s_r_valid_i && s_r_ready_o && s_r_last_i;

  // A W beat held implies its AW accepted (w_acc_owed) or held: no term of its own.
  assign open_o = (ar_open_q != '0) || (b_open_q != '0) || aw_held_valid_q ||
      ar_held_valid_q || w_acc_owed;
  assign busy_o = drain_mode && open_o;

  // ---------------------------------------------------------------------------------------
  // Registers (power-on reset)
  // ---------------------------------------------------------------------------------------
  // In normal mode the held valids copy the presented-not-accepted state of the cycle; in
  // drain mode they stay until the handshake.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_held_valid_regs
    if (!rst_ni) begin
      aw_held_valid_q <= 1'b0;
      ar_held_valid_q <= 1'b0;
      w_held_valid_q  <= 1'b0;
    end else begin
      aw_held_valid_q <= s_aw_valid_o && !s_aw_ready_i;
      ar_held_valid_q <= s_ar_valid_o && !s_ar_ready_i;
      if (!drain_mode) begin
        w_held_valid_q <= s_w_valid_o && !s_w_ready_i;
      end else if (w_fire) begin
        w_held_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_held_regs
    if (!drain_mode && m_aw_valid_i) begin
      aw_held_q     <= m_aw_i;
      aw_len_held_q <= m_aw_len_i;
    end
    if (!drain_mode && m_ar_valid_i) begin
      ar_held_q <= m_ar_i;
    end
    if (!drain_mode && m_w_valid_i) begin
      w_held_data_q <= m_w_data_i;
      w_held_strb_q <= m_w_strb_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_open_regs
    if (!rst_ni) begin
      ar_open_q <= '0;
      b_open_q  <= '0;
    end else begin
      ar_open_q <= ar_open_q + open_cnt_t'(ar_fire) - open_cnt_t'(r_last_fire);
      b_open_q  <= b_open_q + open_cnt_t'(aw_fire) - open_cnt_t'(b_fire);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_w_regs
    if (!rst_ni) begin
      w_beat_q         <= '0;
      aw_held_w_done_q <= 1'b0;
    end else begin
      if (w_fire) begin
        w_beat_q <= w_burst_last ? '0 : (w_beat_q + axi_len_t'(1));
      end
      if (aw_fire) begin
        aw_held_w_done_q <= 1'b0;
      end else if (w_fire && w_burst_last && !w_acc_owed) begin
        aw_held_w_done_q <= 1'b1;
      end
    end
  end

endmodule
