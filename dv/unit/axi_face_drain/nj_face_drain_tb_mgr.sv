// nj_face_drain_tb_mgr: AXI manager model on the m_ side of nj_axi_face_drain (the bridge's
// SoC face). Creates writes and reads (len 0 to 15, random payload with the tag in it) while
// enable_i, at most MaxOpen per direction open; presents AW, W and AR with random gaps,
// valid and payload held until the handshake. W bursts follow the AW order; with
// knobs_i.w_lead a burst may be presented before its AW (AXI allows it), otherwise from
// the cycle its AW is presented; knobs_i.aw_ahead lets AWs run that far ahead of the W
// bursts. B and R ready are random. Checks every B and R presented or accepted here: tag of
// the current reset epoch (no answer of a dropped transaction), in order, beat index and
// RLAST by the read's length. rst_ni is the bridge side's system reset: everything open is
// dropped. Handshakes are evaluated at the rising edge with the values before it.
`timescale 1ns / 1ps
module nj_face_drain_tb_mgr #(
    parameter int unsigned AxWidth = 48,
    parameter int unsigned DataWidth = 64,
    parameter int unsigned BWidth = 26,
    parameter int unsigned RWidth = 98,
    parameter int unsigned MaxOpen = 8
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // traffic control
    input  logic                                 enable_i,
    input  logic [nj_face_drain_tb_pkg::EpochBits-1:0] epoch_i,
    input  nj_face_drain_tb_pkg::mgr_knobs_t     knobs_i,
    output logic                                 idle_o,
    // AW
    output logic                                 aw_valid_o,
    input  logic                                 aw_ready_i,
    output logic [AxWidth-1:0]                   aw_o,
    output logic [7:0]                           aw_len_o,
    // W
    output logic                                 w_valid_o,
    input  logic                                 w_ready_i,
    output logic [DataWidth-1:0]                 w_data_o,
    output logic [DataWidth/8-1:0]               w_strb_o,
    output logic                                 w_last_o,
    // B
    input  logic                                 b_valid_i,
    output logic                                 b_ready_o,
    input  logic [BWidth-1:0]                    b_i,
    // AR
    output logic                                 ar_valid_o,
    input  logic                                 ar_ready_i,
    output logic [AxWidth-1:0]                   ar_o,
    // R
    input  logic                                 r_valid_i,
    output logic                                 r_ready_o,
    input  logic [RWidth-1:0]                    r_i,
    input  logic                                 r_last_i
);
  import nj_face_drain_tb_pkg::*;

  typedef struct {
    tag_t               tag;
    int unsigned        len;
    logic [AxWidth-1:0] ax;
    int unsigned        num;  // creation index of a write since the reset
  } txn_t;

  nj_tb_rand_pkg::nj_tb_rand rng;
  initial rng = new($sformatf("%m"));

  txn_t               aw_todo[$];  // AW not accepted yet (the front is presented)
  txn_t               w_todo[$];   // W burst incomplete (the front is in progress)
  txn_t               b_wait[$];   // AW accepted, B not received
  txn_t               ar_todo[$];
  txn_t               r_wait[$];
  int unsigned        w_beat;
  int unsigned        r_beat;
  int unsigned        wr_created;
  int unsigned        aw_shown;    // writes whose AW has been presented
  logic [SeqBits-1:0] wr_seq;
  logic [SeqBits-1:0] rd_seq;

  function automatic txn_t new_txn(logic is_read, int unsigned num);
    txn_t t;
    t.tag.epoch = epoch_i;
    t.tag.seq = is_read ? rd_seq : wr_seq;
    t.len = rng.chance(30) ? 0 : rng.urange(15, 1);
    t.ax = AxWidth'(rand_bits(rng));
    t.ax[TagBits-1:0] = t.tag;
    if (is_read) t.ax[ArLenLsb+:LenBits] = LenBits'(t.len);
    t.num = num;
    return t;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin : proc_mgr
    if (!rst_ni) begin
      aw_todo.delete();
      w_todo.delete();
      b_wait.delete();
      ar_todo.delete();
      r_wait.delete();
      w_beat = 0;
      r_beat = 0;
      wr_created = 0;
      aw_shown = 0;
      wr_seq = '0;
      rd_seq = '0;
      idle_o <= 1'b1;
      aw_valid_o <= 1'b0;
      aw_o <= '0;
      aw_len_o <= '0;
      w_valid_o <= 1'b0;
      w_data_o <= '0;
      w_strb_o <= '0;
      w_last_o <= 1'b0;
      b_ready_o <= 1'b0;
      ar_valid_o <= 1'b0;
      ar_o <= '0;
      r_ready_o <= 1'b0;
    end else begin
      automatic logic aw_hs = aw_valid_o && aw_ready_i;
      automatic logic w_hs = w_valid_o && w_ready_i;
      automatic logic b_hs = b_valid_i && b_ready_o;
      automatic logic ar_hs = ar_valid_o && ar_ready_i;
      automatic logic r_hs = r_valid_i && r_ready_o;
      automatic tag_t b_tag = b_i[TagBits-1:0];
      automatic tag_t r_tag = r_i[TagBits-1:0];

      if (w_valid_o && (w_todo.size() != 0) && (w_todo[0].num >= aw_shown)) begin
        stats.mgr_w_first++;
      end
      // Answers presented here: only to transactions of the present epoch.
      if (b_valid_i && (b_tag.epoch != epoch_i)) begin
        err($sformatf(
            "%m: B of a dropped write (epoch %0d seq %0d) at the manager, epoch %0d",
            b_tag.epoch,
            b_tag.seq,
            epoch_i
            ));
      end
      if (r_valid_i && (r_tag.epoch != epoch_i)) begin
        err($sformatf(
            "%m: R of a dropped read (epoch %0d seq %0d) at the manager, epoch %0d",
            r_tag.epoch,
            r_tag.seq,
            epoch_i
            ));
      end

      // Handshakes.
      if (aw_hs) b_wait.push_back(aw_todo.pop_front());
      if (w_hs) begin
        if (w_beat == w_todo[0].len) begin
          void'(w_todo.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (ar_hs) r_wait.push_back(ar_todo.pop_front());
      if (b_hs) begin
        if (b_wait.size() == 0) begin
          err($sformatf("%m: B with no write open at the manager"));
        end else begin
          if (b_tag != b_wait[0].tag) begin
            err($sformatf("%m: B tag %h, expected %h", b_tag, b_wait[0].tag));
          end
          void'(b_wait.pop_front());
          stats.m_wr_done++;
        end
      end
      if (r_hs) begin
        if (r_wait.size() == 0) begin
          err($sformatf("%m: R with no read open at the manager"));
        end else begin
          automatic logic exp_last = (r_beat == r_wait[0].len);
          if (r_tag != r_wait[0].tag) begin
            err($sformatf("%m: R tag %h, expected %h", r_tag, r_wait[0].tag));
          end
          if (int'(r_i[RBeatLsb+:RBeatBits]) != r_beat) begin
            err($sformatf("%m: R beat %0d, expected %0d", r_i[RBeatLsb+:RBeatBits], r_beat));
          end
          if (r_last_i != exp_last) begin
            err($sformatf("%m: RLAST %b on beat %0d of len %0d", r_last_i, r_beat, r_wait[0].len));
          end
          if (exp_last) begin
            void'(r_wait.pop_front());
            r_beat = 0;
            stats.m_rd_done++;
          end else begin
            r_beat++;
          end
        end
      end

      // New transactions.
      if (enable_i) begin
        if (((aw_todo.size() + b_wait.size()) < MaxOpen) &&
            (w_todo.size() <= int'(knobs_i.aw_ahead)) && rng.chance(
                knobs_i.aw_pct
            )) begin
          automatic txn_t t = new_txn(1'b0, wr_created);
          aw_todo.push_back(t);
          w_todo.push_back(t);
          wr_created++;
          wr_seq++;
        end
        if (((ar_todo.size() + r_wait.size()) < MaxOpen) && rng.chance(knobs_i.ar_pct)) begin
          ar_todo.push_back(new_txn(1'b1, 0));
          rd_seq++;
        end
      end

      // AW: held until the handshake.
      if (!(aw_valid_o && !aw_hs)) begin
        if ((aw_todo.size() != 0) && rng.chance(knobs_i.aw_pct)) begin
          aw_valid_o <= 1'b1;
          aw_o <= aw_todo[0].ax;
          aw_len_o <= 8'(aw_todo[0].len);
          aw_shown = aw_todo[0].num + 1;
        end else begin
          aw_valid_o <= 1'b0;
        end
      end
      // W: the front burst, once its AW is presented unless W may lead.
      if (!(w_valid_o && !w_hs)) begin
        if ((w_todo.size() != 0) && (knobs_i.w_lead || (w_todo[0].num < aw_shown)) && rng.chance(
                knobs_i.w_pct
            )) begin
          automatic logic [RandBits-1:0] strb = rand_bits(rng);
          w_valid_o <= 1'b1;
          w_data_o <= DataWidth'(rand_bits(rng));
          w_strb_o <= rng.chance(50) ? '1 : (DataWidth / 8)'(strb);
          w_last_o <= (w_beat == w_todo[0].len);
        end else begin
          w_valid_o <= 1'b0;
        end
      end
      // AR: held until the handshake.
      if (!(ar_valid_o && !ar_hs)) begin
        if ((ar_todo.size() != 0) && rng.chance(knobs_i.ar_pct)) begin
          ar_valid_o <= 1'b1;
          ar_o <= ar_todo[0].ax;
        end else begin
          ar_valid_o <= 1'b0;
        end
      end
      b_ready_o <= rng.chance(knobs_i.b_ready_pct);
      r_ready_o <= rng.chance(knobs_i.r_ready_pct);
      idle_o <= (aw_todo.size() == 0) && (w_todo.size() == 0) && (b_wait.size() == 0) &&
          (ar_todo.size() == 0) && (r_wait.size() == 0);
    end
  end

endmodule
