// nj_sub_drain_tb_mgr: the SoC's AXI4 manager on the soc_ side of nj_axi_sub_face_drain.
// Creates INCR bursts of 1 to 256 64-bit beats with random IDs of IdWidth bits (the bits
// above zero) while enable_i, at most MaxRd reads and MaxWr writes open; presents AW, W and
// AR with random gaps, valid and payload held until the handshake; W bursts follow the AW
// order, and with knobs_i.w_lead a burst may be presented before its AW; with
// knobs_i.coupled every write is one beat, its AW and W presented together, the next write
// once both have had their handshake. B and R ready are random. Every burst owns a region
// of the address space while it is open (a write alone, reads shared), so each R beat has
// one expected value: the manager's own memory, updated from the write data on an OKAY B;
// words of a write answered otherwise, or dropped by a power-on reset, are unknown until
// rewritten with all strobes (words of a W beat carried over a drain are counted when read).
// Checks every B and R taken: one per open transaction, in order per direction, its ID,
// RLAST on beat ARLEN only, a B only after the last W beat, OKAY R data equal to the
// memory. rst_ni is the power-on reset.
`timescale 1ns / 1ps
module nj_sub_drain_tb_mgr #(
    parameter int unsigned IdWidth = 4,
    parameter int unsigned MaxRd = 20,
    parameter int unsigned MaxWr = 20
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // traffic control
    input  logic                            enable_i,
    input  nj_sub_drain_tb_pkg::mgr_knobs_t knobs_i,
    output logic                            idle_o,
    // AXI4 manager port
    output nj_pkg::nj_axi_req_t             req_o,
    input  nj_pkg::nj_axi_rsp_t             rsp_i
);
  import nj_pkg::*;
  import nj_sub_drain_tb_pkg::*;

  typedef struct {
    int unsigned     num;     // creation index of the direction since the reset
    nj_axi_ax_t      ax;
    int unsigned     region;
    longint unsigned seed;    // write data and strobes
    logic            full;    // all strobes set
  } txn_t;

  nj_tb_rand_pkg::nj_tb_rand rng;
  initial rng = new($sformatf("%m"));

  txn_t        aw_todo[$];   // AW not accepted (the front is presented)
  txn_t        w_todo[$];    // W burst incomplete (the front is in progress)
  txn_t        b_wait[$];    // AW accepted, B not taken
  txn_t        ar_todo[$];
  txn_t        r_wait[$];
  int unsigned w_beat;
  int unsigned r_beat;
  int unsigned wr_created;
  int unsigned rd_created;
  int unsigned aw_shown;     // writes whose AW has been presented
  int unsigned aw_taken;     // writes whose AW has been accepted
  logic        wr_busy[NumRegions];
  int unsigned rd_users[NumRegions];
  // The manager's memory: words written with an OKAY B; unknown words are not compared.
  logic [63:0] mem[longint unsigned];
  bit          unknown[longint unsigned];
  // Words whose value is a beat carried over a drain in the face's W register.
  bit          carried_live[longint unsigned];

  function automatic longint unsigned word_of(nj_axi_ax_t ax, int unsigned beat);
    return longint'(ax.addr / BeatBytes) + longint'(beat);
  endfunction

  function automatic logic [63:0] expect_word(longint unsigned w);
    return mem.exists(w) ? mem[w] : fill_word(w);
  endfunction

  function automatic int unsigned draw_len();
    if (rng.chance(knobs_i.long_pct)) return rng.chance(25) ? MaxBeats - 1 : rng.urange(254, 63);
    if (rng.chance(40)) return 0;
    return rng.chance(75) ? rng.urange(15, 1) : rng.urange(62, 16);
  endfunction

  // A region for a new burst: a write needs it unused, a read without a write; -1 if none
  // was found in a few draws.
  function automatic int pick_region(logic is_write);
    for (int i = 0; i < 4; i++) begin
      automatic int unsigned r = rng.urange(NumRegions - 1);
      if (!wr_busy[r] && (!is_write || (rd_users[r] == 0))) return int'(r);
    end
    return -1;
  endfunction

  function automatic txn_t new_txn(int unsigned region, int unsigned num);
    txn_t t;
    int unsigned len;
    int unsigned offs;
    len = draw_len();
    offs = rng.urange(MaxBeats - 1 - len);
    t.num = num;
    t.region = region;
    t.seed = rng.next64();
    t.full = rng.chance(60);
    t.ax = '0;
    t.ax.id = AxiIdWidth'(rng.urange((1 << IdWidth) - 1));
    t.ax.addr = AddrBase + AxiAddrWidth'(region * RegionBytes + offs * BeatBytes);
    t.ax.len = 8'(len);
    t.ax.size = 3'd3;
    t.ax.burst = AxiBurstIncr;
    t.ax.cache = 4'(rng.urange(15));
    t.ax.prot = 3'(rng.urange(7));
    t.ax.qos = 4'(rng.urange(15));
    return t;
  endfunction

  // A write's words after its B: OKAY stores the data, any other answer makes them unknown.
  function automatic void retire_write(txn_t t, logic okay);
    for (int unsigned b = 0; b <= t.ax.len; b++) begin
      automatic longint unsigned w = word_of(t.ax, b);
      automatic logic [7:0] strb = wr_strb(t.seed, b, t.full);
      if (okay && carried_words.exists(w)) carried_live[w] = 1'b1;
      else carried_live.delete(w);
      carried_words.delete(w);
      if (!okay) begin
        unknown[w] = 1'b1;
      end else if (strb == 8'hff) begin
        mem[w] = wr_data(t.seed, b);
        unknown.delete(w);
      end else if (!unknown.exists(w)) begin
        mem[w] = merge(expect_word(w), wr_data(t.seed, b), strb);
      end
    end
    wr_busy[t.region] = 1'b0;
  endfunction

  function automatic void check_b();
    txn_t t;
    if (b_wait.size() == 0) begin
      err($sformatf("%m: B (ID %h) with no write open", rsp_i.b.id));
      return;
    end
    t = b_wait.pop_front();
    if (rsp_i.b.id != t.ax.id) err($sformatf("%m: B ID %h, expected %h", rsp_i.b.id, t.ax.id));
    if ((w_todo.size() != 0) && (w_todo[0].num <= t.num)) begin
      err($sformatf("%m: B (ID %h) before the last W beat of its write", rsp_i.b.id));
    end
    if (t.ax.len == 8'(MaxBeats - 1)) stats.long_bursts++;
    retire_write(t, rsp_i.b.resp == AxiRespOkay);
    stats.wr_done++;
  endfunction

  function automatic void check_r();
    txn_t t;
    logic exp_last;
    longint unsigned w;
    if (r_wait.size() == 0) begin
      err($sformatf("%m: R (ID %h) with no read open", rsp_i.r.id));
      return;
    end
    t = r_wait[0];
    exp_last = (r_beat == t.ax.len);
    w = word_of(t.ax, r_beat);
    if (rsp_i.r.id != t.ax.id) err($sformatf("%m: R ID %h, expected %h", rsp_i.r.id, t.ax.id));
    if (rsp_i.r.last != exp_last) begin
      err($sformatf(
          "%m: RLAST %b on beat %0d of ARLEN %0d (ID %h)", rsp_i.r.last, r_beat, t.ax.len, t.ax.id
          ));
    end
    if ((rsp_i.r.resp == AxiRespOkay) && !unknown.exists(w)) begin
      if (rsp_i.r.data != expect_word(w)) begin
        err($sformatf(
            "%m: R data %h at %h (beat %0d, ID %h), expected %h",
            rsp_i.r.data,
            w * BeatBytes,
            r_beat,
            t.ax.id,
            expect_word(
                w
            )
            ));
      end
      stats.r_data_checked++;
      if (carried_live.exists(w)) begin
        stats.r_carried_checked++;
        carried_live.delete(w);
      end
    end
    if (exp_last) begin
      void'(r_wait.pop_front());
      r_beat = 0;
      rd_users[t.region]--;
      if (t.ax.len == 8'(MaxBeats - 1)) stats.long_bursts++;
      stats.rd_done++;
    end else begin
      r_beat++;
    end
  endfunction

  // The power-on reset drops everything open: written words become unknown.
  function automatic void drop_all();
    foreach (b_wait[i]) retire_write(b_wait[i], 1'b0);
    foreach (aw_todo[i]) retire_write(aw_todo[i], 1'b0);
    aw_todo.delete();
    w_todo.delete();
    b_wait.delete();
    ar_todo.delete();
    r_wait.delete();
    for (int r = 0; r < NumRegions; r++) begin
      wr_busy[r] = 1'b0;
      rd_users[r] = 0;
    end
    w_beat = 0;
    r_beat = 0;
    wr_created = 0;
    rd_created = 0;
    aw_shown = 0;
    aw_taken = 0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin : proc_mgr
    if (!rst_ni) begin
      drop_all();
      idle_o <= 1'b1;
      req_o <= '0;
    end else begin
      automatic logic aw_hs = req_o.aw_valid && rsp_i.aw_ready;
      automatic logic w_hs = req_o.w_valid && rsp_i.w_ready;
      automatic logic b_hs = rsp_i.b_valid && req_o.b_ready;
      automatic logic ar_hs = req_o.ar_valid && rsp_i.ar_ready;
      automatic logic r_hs = rsp_i.r_valid && req_o.r_ready;

      if (req_o.w_valid && (w_todo[0].num >= aw_taken)) stats.mgr_w_first++;
      // Answers first: a B in the cycle of its last W beat is early.
      if (b_hs) check_b();
      if (r_hs) check_r();
      if (aw_hs) begin
        b_wait.push_back(aw_todo.pop_front());
        aw_taken++;
      end
      if (w_hs) begin
        if (w_beat == w_todo[0].ax.len) begin
          void'(w_todo.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (ar_hs) r_wait.push_back(ar_todo.pop_front());

      // New transactions (coupled: single beats, two queued ahead).
      if (enable_i) begin
        automatic logic wr_room = (aw_todo.size() + b_wait.size()) < MaxWr;
        automatic logic wr_more = knobs_i.coupled && (aw_todo.size() < 2);
        if (wr_room && (wr_more || (!knobs_i.coupled && rng.chance(knobs_i.aw_pct)))) begin
          automatic int r = pick_region(1'b1);
          if (r >= 0) begin
            automatic txn_t t = new_txn(r, wr_created);
            if (knobs_i.coupled) t.ax.len = '0;
            wr_busy[r] = 1'b1;
            aw_todo.push_back(t);
            w_todo.push_back(t);
            wr_created++;
          end
        end
        if (((ar_todo.size() + r_wait.size()) < MaxRd) && rng.chance(knobs_i.ar_pct)) begin
          automatic int r = pick_region(1'b0);
          if (r >= 0) begin
            rd_users[r]++;
            ar_todo.push_back(new_txn(r, rd_created));
            rd_created++;
          end
        end
      end

      // AW and AR: held until the handshake.
      if (knobs_i.coupled) begin
        // AW with its W beat, once the previous AW and W have both had their handshake.
        automatic logic aw_pend = req_o.aw_valid && !aw_hs;
        automatic logic w_pend = req_o.w_valid && !w_hs;
        if (!aw_pend && !w_pend) begin
          if ((aw_todo.size() != 0) && (w_todo.size() != 0) && (w_beat == 0) &&
              (w_todo[0].num == aw_todo[0].num) && (aw_todo[0].ax.len == 0)) begin
            req_o.aw_valid <= 1'b1;
            req_o.aw <= aw_todo[0].ax;
            aw_shown = aw_todo[0].num + 1;
            req_o.w_valid <= 1'b1;
            req_o.w.data <= wr_data(w_todo[0].seed, 0);
            req_o.w.strb <= wr_strb(w_todo[0].seed, 0, w_todo[0].full);
            req_o.w.last <= 1'b1;
          end else begin
            req_o.aw_valid <= 1'b0;
            req_o.aw <= '0;
            req_o.w_valid <= 1'b0;
            req_o.w <= '0;
          end
        end else begin
          if (!aw_pend) begin
            req_o.aw_valid <= 1'b0;
            req_o.aw <= '0;
          end
          if (!w_pend) begin
            req_o.w_valid <= 1'b0;
            req_o.w <= '0;
          end
        end
      end else if (!(req_o.aw_valid && !aw_hs)) begin
        if ((aw_todo.size() != 0) && rng.chance(knobs_i.aw_pct)) begin
          req_o.aw_valid <= 1'b1;
          req_o.aw <= aw_todo[0].ax;
          aw_shown = aw_todo[0].num + 1;
        end else begin
          req_o.aw_valid <= 1'b0;
          req_o.aw <= '0;
        end
      end
      if (!(req_o.ar_valid && !ar_hs)) begin
        if ((ar_todo.size() != 0) && rng.chance(knobs_i.ar_pct)) begin
          req_o.ar_valid <= 1'b1;
          req_o.ar <= ar_todo[0].ax;
        end else begin
          req_o.ar_valid <= 1'b0;
          req_o.ar <= '0;
        end
      end
      // W: the front burst, once its AW is presented unless W may lead.
      if (!knobs_i.coupled && !(req_o.w_valid && !w_hs)) begin
        if ((w_todo.size() != 0) && (knobs_i.w_lead || (w_todo[0].num < aw_shown)) && rng.chance(
                knobs_i.w_pct
            )) begin
          req_o.w_valid <= 1'b1;
          req_o.w.data <= wr_data(w_todo[0].seed, w_beat);
          req_o.w.strb <= wr_strb(w_todo[0].seed, w_beat, w_todo[0].full);
          req_o.w.last <= (w_beat == w_todo[0].ax.len);
        end else begin
          req_o.w_valid <= 1'b0;
          req_o.w <= '0;
        end
      end
      req_o.b_ready <= rng.chance(knobs_i.b_ready_pct);
      req_o.r_ready <= rng.chance(knobs_i.r_ready_pct);
      idle_o <= (aw_todo.size() == 0) && (w_todo.size() == 0) && (b_wait.size() == 0) &&
          (ar_todo.size() == 0) && (r_wait.size() == 0);
    end
  end

endmodule
