// nj_face_drain_tb_sub: AXI subordinate model on the s_ side of nj_axi_face_drain (the SoC).
// AW, W and AR ready are random and registered; with knobs_i.aw_wait_w AWREADY waits until
// the AW's own W burst is valid or complete (AXI allows a subordinate to wait for WVALID),
// with knobs_i.w_wait_aw WREADY waits for the burst's AW handshake. Bursts are delimited by
// WLAST here (the bench's checker counts beats against the AW length). Every accepted AW
// gets one B once its AW and W burst are both complete, every accepted AR len + 1 R beats
// (length from the AR payload), in order, after a random latency (mostly short, a share of
// 150 to 700 cycles), with random gaps and error responses; valid and payload are held
// until the handshake. The SoC is not reset by the system reset: rst_ni is the power-on
// reset, which drops everything. Handshakes are evaluated at the rising edge.
`timescale 1ns / 1ps
module nj_face_drain_tb_sub #(
    parameter int unsigned AxWidth = 48,
    parameter int unsigned DataWidth = 64,
    parameter int unsigned BWidth = 26,
    parameter int unsigned RWidth = 98
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  nj_face_drain_tb_pkg::sub_knobs_t knobs_i,
    output logic                             idle_o,
    // AW
    input  logic                             aw_valid_i,
    output logic                             aw_ready_o,
    input  logic [AxWidth-1:0]               aw_i,
    input  logic [7:0]                       aw_len_i,
    // W
    input  logic                             w_valid_i,
    output logic                             w_ready_o,
    input  logic [DataWidth-1:0]             w_data_i,
    input  logic [DataWidth/8-1:0]           w_strb_i,
    input  logic                             w_last_i,
    // B
    output logic                             b_valid_o,
    input  logic                             b_ready_i,
    output logic [BWidth-1:0]                b_o,
    // AR
    input  logic                             ar_valid_i,
    output logic                             ar_ready_o,
    input  logic [AxWidth-1:0]               ar_i,
    // R
    output logic                             r_valid_o,
    input  logic                             r_ready_i,
    output logic [RWidth-1:0]                r_o,
    output logic                             r_last_o
);
  import nj_face_drain_tb_pkg::*;

  typedef struct {
    tag_t            tag;
    int unsigned     len;
    longint unsigned due;
  } rsp_t;

  nj_tb_rand_pkg::nj_tb_rand rng;
  initial rng = new($sformatf("%m"));

  tag_t            aw_wait[$];  // AW accepted, its W burst not complete
  rsp_t            b_q[$];
  rsp_t            r_q[$];
  int unsigned     aw_acc;      // AWs accepted since the reset
  int unsigned     w_done;      // W bursts received since the reset
  int unsigned     w_credit;    // bursts received before their AW
  int unsigned     r_beat;
  longint unsigned cycle;

  function automatic int unsigned latency();
    int unsigned p;
    p = rng.urange(99);
    if (p < int'(knobs_i.long_pct)) return rng.urange(700, 150);
    if (p < 30) return rng.urange(60, 8);
    return rng.urange(6);
  endfunction

  function automatic logic [RespBits-1:0] resp();
    return rng.chance(knobs_i.err_pct) ? RespBits'(rng.urange(3, 2)) : '0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin : proc_sub
    if (!rst_ni) begin
      aw_wait.delete();
      b_q.delete();
      r_q.delete();
      aw_acc = 0;
      w_done = 0;
      w_credit = 0;
      r_beat = 0;
      cycle = 0;
      idle_o <= 1'b1;
      aw_ready_o <= 1'b0;
      w_ready_o <= 1'b0;
      ar_ready_o <= 1'b0;
      b_valid_o <= 1'b0;
      b_o <= '0;
      r_valid_o <= 1'b0;
      r_o <= '0;
      r_last_o <= 1'b0;
    end else begin
      automatic logic aw_hs = aw_valid_i && aw_ready_o;
      automatic logic w_hs = w_valid_i && w_ready_o;
      automatic logic b_hs = b_valid_o && b_ready_i;
      automatic logic ar_hs = ar_valid_i && ar_ready_o;
      automatic logic r_hs = r_valid_o && r_ready_i;
      automatic logic aw_allow;
      automatic logic w_allow;
      cycle++;

      if (aw_hs) begin
        aw_wait.push_back(aw_i[TagBits-1:0]);
        aw_acc++;
      end
      if (w_hs && w_last_i) begin
        w_done++;
        w_credit++;
      end
      while ((aw_wait.size() != 0) && (w_credit != 0)) begin
        b_q.push_back('{aw_wait.pop_front(), 0, cycle + longint'(latency())});
        w_credit--;
      end
      if (ar_hs) begin
        r_q.push_back('{ar_i[TagBits-1:0], int'(ar_i[ArLenLsb+:LenBits]),
                      cycle + longint'(latency())});
      end
      if (b_hs) void'(b_q.pop_front());
      if (r_hs) begin
        if (r_beat == r_q[0].len) begin
          void'(r_q.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end

      // Readies for the next cycle.
      aw_allow = !knobs_i.aw_wait_w || (w_done > aw_acc) || ((w_done == aw_acc) && w_valid_i);
      w_allow = !knobs_i.w_wait_aw || (w_done < aw_acc);
      aw_ready_o <= aw_allow && rng.chance(knobs_i.aw_pct);
      w_ready_o <= w_allow && rng.chance(knobs_i.w_pct);
      ar_ready_o <= rng.chance(knobs_i.ar_pct);

      // B and R: a presented answer stays until its handshake.
      if (!(b_valid_o && !b_ready_i)) begin
        if ((b_q.size() != 0) && (b_q[0].due <= cycle) && !rng.chance(knobs_i.gap_pct)) begin
          automatic logic [BWidth-1:0] b = BWidth'(rand_bits(rng));
          b[TagBits-1:0] = b_q[0].tag;
          b[BRespLsb+:RespBits] = resp();
          b_valid_o <= 1'b1;
          b_o <= b;
        end else begin
          b_valid_o <= 1'b0;
        end
      end
      if (!(r_valid_o && !r_ready_i)) begin
        if ((r_q.size() != 0) && (r_q[0].due <= cycle) && !rng.chance(knobs_i.gap_pct)) begin
          automatic logic [RWidth-1:0] r = RWidth'(rand_bits(rng));
          r[TagBits-1:0] = r_q[0].tag;
          r[RBeatLsb+:RBeatBits] = RBeatBits'(r_beat);
          r[RRespLsb+:RespBits] = resp();
          r_valid_o <= 1'b1;
          r_o <= r;
          r_last_o <= (r_beat == r_q[0].len);
        end else begin
          r_valid_o <= 1'b0;
        end
      end
      idle_o <= (aw_wait.size() == 0) && (b_q.size() == 0) && (r_q.size() == 0) &&
          (w_credit == 0) && !(b_valid_o && !b_hs) && !(r_valid_o && !r_hs);
    end
  end

endmodule
