// nj_sub_drain_tb_chk: reference model and checker of nj_axi_sub_face_drain, from its
// specification; it watches both faces at every rising edge (values before the edge). Its
// tables, from the SoC-side handshakes: every accepted AR (ID, ARLEN, R beats taken) until
// its last R, every accepted AW (ID, AWLEN, W beats forwarded or dropped) until its B; and
// the one-beat W register (a beat taken at the SoC side, its payload, until it leaves).
// W, both modes: the registered beat leaves while an AW accepted in an earlier cycle owes
// beats (to the bridge in normal mode when WREADY there, dropped in drain mode), else waits;
// the SoC side's WREADY is exactly "register empty or leaving" (one beat may be taken ahead
// of its AW, never a second one); the bridge's W beat is the registered one, unchanged.
// Normal mode (drain_i low): AR (AW) held off, valid and ready, while MaxRdOpen ARs
// (MaxWrOpen AWs) are open, else passed unchanged; B and R pass unchanged; every AW, AR, B
// and R handshake at one face is one at the other.
// Drain mode: no valid or ready at the bridge side, AW and AR ready 0; each B for the oldest
// open AW once its W burst is complete, each R beat for the oldest open AR with RLAST on beat
// ARLEN; SLVERR (R data 0) except a B or R beat presented in the last normal cycle, which
// keeps its payload until taken.
// Both modes: B and R valid held and payload stable until the handshake, their IDs the
// oldest open transaction's (the bits above IdWidth zero), no B before the last W beat, the
// open counts within the limits, open_o and busy_o as specified, no drain over DrainBound
// cycles, no normal-mode stall of HangCycles. Counts to stats (while perf_on, throughput).
`timescale 1ns / 1ps
module nj_sub_drain_tb_chk #(
    parameter int unsigned IdWidth = 4,
    parameter int unsigned MaxRdOpen = 16,
    parameter int unsigned MaxWrOpen = 16,
    parameter int unsigned DrainBound = 30000,
    parameter int unsigned HangCycles = 20000
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                drain_i,
    // SoC side
    input nj_pkg::nj_axi_req_t soc_req_i,
    input nj_pkg::nj_axi_rsp_t soc_rsp_i,
    // bridge side
    input nj_pkg::nj_axi_req_t bridge_req_i,
    input nj_pkg::nj_axi_rsp_t bridge_rsp_i,
    // drain state
    input logic                open_i,
    input logic                busy_i,
    // end of the run: everything must be answered
    input logic                end_i
);
  import nj_pkg::*;
  import nj_sub_drain_tb_pkg::*;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    int unsigned           len;
    longint unsigned       word;   // word address of beat 0
    int unsigned           beats;  // W beats forwarded or dropped (writes), R beats taken
  } entry_t;

  entry_t          rd_q[$];
  entry_t          wr_q[$];
  int unsigned     w_done;         // writes at the front of wr_q with their W burst complete
  logic            prev_drain;
  logic            b_wait;         // B presented and not taken in the previous cycle
  logic            r_wait;
  logic            b_held;         // that B (R beat) was first presented in normal mode
  logic            r_held;
  nj_axi_b_t       prev_b;
  nj_axi_r_t       prev_r;
  longint unsigned drain_len;
  // The model of the W register: valid, payload, and kept from a drain into normal mode.
  logic            wreg_valid;
  nj_axi_w_t       wreg;
  logic            wreg_carried;
  longint unsigned stall;
  logic            ended;

  function automatic logic owed();
    return w_done < wr_q.size();
  endfunction

  // The registered beat leaves in this cycle.
  function automatic logic wreg_pop();
    return wreg_valid && owed() && (drain_i || bridge_rsp_i.w_ready);
  endfunction

  // W, both modes: the register's beat to the bridge (normal) and the SoC side's WREADY.
  function automatic void check_w();
    logic  exp_ready;
    logic  exp_valid;
    string state;
    exp_ready = !wreg_valid || wreg_pop();
    exp_valid = wreg_valid && owed() && !drain_i;
    if (!wreg_valid) state = "empty";
    else if (wreg_pop()) state = "full and leaving";
    else state = "full and staying";
    if (soc_rsp_i.w_ready != exp_ready) begin
      err($sformatf(
          "%m: %s mode: SoC WREADY %b, register %s, W beats owed %b",
          drain_i ? "drain" : "normal",
          soc_rsp_i.w_ready,
          state,
          owed()
          ));
    end
    if (!drain_i && (bridge_req_i.w_valid != exp_valid)) begin
      err($sformatf(
          "%m: bridge WVALID %b, register %s, W beats owed %b", bridge_req_i.w_valid, state, owed()
          ));
    end
    if (!drain_i && bridge_req_i.w_valid && exp_valid && (bridge_req_i.w != wreg)) begin
      err($sformatf("%m: W %h at the bridge, %h taken from the SoC", bridge_req_i.w, wreg));
    end
  endfunction

  // Normal mode: the gates and the pass-through of every channel.
  function automatic void check_normal();
    logic ar_gate;
    logic aw_gate;
    ar_gate = (rd_q.size() >= MaxRdOpen);
    aw_gate = (wr_q.size() >= MaxWrOpen);
    if (ar_gate) begin
      if (bridge_req_i.ar_valid || soc_rsp_i.ar_ready) begin
        err($sformatf(
            "%m: AR not held off with %0d ARs open (valid %b, ready %b)",
            rd_q.size(),
            bridge_req_i.ar_valid,
            soc_rsp_i.ar_ready
            ));
      end
      if (soc_req_i.ar_valid) stats.ar_gate++;
    end else begin
      if (bridge_req_i.ar_valid != soc_req_i.ar_valid) err($sformatf("%m: ARVALID not passed"));
      if (soc_req_i.ar_valid && (soc_rsp_i.ar_ready != bridge_rsp_i.ar_ready)) begin
        err($sformatf("%m: ARREADY not passed"));
      end
      if (bridge_req_i.ar_valid && (bridge_req_i.ar != soc_req_i.ar)) begin
        err($sformatf(
            "%m: AR payload %h at the bridge, %h at the SoC", bridge_req_i.ar, soc_req_i.ar));
      end
    end
    if (aw_gate) begin
      if (bridge_req_i.aw_valid || soc_rsp_i.aw_ready) begin
        err($sformatf(
            "%m: AW not held off with %0d AWs open (valid %b, ready %b)",
            wr_q.size(),
            bridge_req_i.aw_valid,
            soc_rsp_i.aw_ready
            ));
      end
      if (soc_req_i.aw_valid) stats.aw_gate++;
    end else begin
      if (bridge_req_i.aw_valid != soc_req_i.aw_valid) err($sformatf("%m: AWVALID not passed"));
      if (soc_req_i.aw_valid && (soc_rsp_i.aw_ready != bridge_rsp_i.aw_ready)) begin
        err($sformatf("%m: AWREADY not passed"));
      end
      if (bridge_req_i.aw_valid && (bridge_req_i.aw != soc_req_i.aw)) begin
        err($sformatf(
            "%m: AW payload %h at the bridge, %h at the SoC", bridge_req_i.aw, soc_req_i.aw));
      end
    end
    if (wreg_valid && !owed()) stats.w_wait++;
    if (soc_rsp_i.b_valid != bridge_rsp_i.b_valid) begin
      err($sformatf(
          "%m: BVALID %b at the SoC, %b at the bridge", soc_rsp_i.b_valid, bridge_rsp_i.b_valid));
    end
    if (bridge_rsp_i.b_valid && (bridge_req_i.b_ready != soc_req_i.b_ready)) begin
      err($sformatf("%m: BREADY not passed"));
    end
    if (soc_rsp_i.b_valid && (soc_rsp_i.b != bridge_rsp_i.b)) begin
      err($sformatf("%m: B %h at the SoC, %h from the bridge", soc_rsp_i.b, bridge_rsp_i.b));
    end
    if (soc_rsp_i.r_valid != bridge_rsp_i.r_valid) begin
      err($sformatf(
          "%m: RVALID %b at the SoC, %b at the bridge", soc_rsp_i.r_valid, bridge_rsp_i.r_valid));
    end
    if (bridge_rsp_i.r_valid && (bridge_req_i.r_ready != soc_req_i.r_ready)) begin
      err($sformatf("%m: RREADY not passed"));
    end
    if (soc_rsp_i.r_valid && (soc_rsp_i.r != bridge_rsp_i.r)) begin
      err($sformatf("%m: R %h at the SoC, %h from the bridge", soc_rsp_i.r, bridge_rsp_i.r));
    end
  endfunction

  // Drain mode: the bridge side idle, the unit's own answers.
  function automatic void check_drain();
    if (bridge_req_i.aw_valid || bridge_req_i.w_valid || bridge_req_i.ar_valid ||
        bridge_req_i.b_ready || bridge_req_i.r_ready) begin
      err($sformatf(
          "%m: drain mode: bridge side valid/ready AW %b W %b AR %b B %b R %b",
          bridge_req_i.aw_valid,
          bridge_req_i.w_valid,
          bridge_req_i.ar_valid,
          bridge_req_i.b_ready,
          bridge_req_i.r_ready
          ));
    end
    if (soc_rsp_i.aw_ready || soc_rsp_i.ar_ready) begin
      err($sformatf("%m: drain mode: AWREADY %b ARREADY %b", soc_rsp_i.aw_ready, soc_rsp_i.ar_ready
          ));
    end
    if (soc_rsp_i.b_valid && !b_held && (soc_rsp_i.b.resp != AxiRespSlverr)) begin
      err($sformatf("%m: drain mode: B response %0d, expected SLVERR", soc_rsp_i.b.resp));
    end
    if (soc_rsp_i.r_valid && !r_held &&
        ((soc_rsp_i.r.resp != AxiRespSlverr) || (soc_rsp_i.r.data != '0))) begin
      err($sformatf(
          "%m: drain mode: R response %0d data %h, expected SLVERR and 0",
          soc_rsp_i.r.resp,
          soc_rsp_i.r.data
          ));
    end
  endfunction

  // Both modes: answers held until taken, for the oldest open transaction.
  function automatic void check_answers();
    if (b_wait && (!soc_rsp_i.b_valid || (soc_rsp_i.b != prev_b))) begin
      err($sformatf(
          "%m: B withdrawn or changed before its handshake (was %h, now %b %h)",
          prev_b,
          soc_rsp_i.b_valid,
          soc_rsp_i.b
          ));
    end
    if (r_wait && (!soc_rsp_i.r_valid || (soc_rsp_i.r != prev_r))) begin
      err($sformatf(
          "%m: R withdrawn or changed before its handshake (was %h, now %b %h)",
          prev_r,
          soc_rsp_i.r_valid,
          soc_rsp_i.r
          ));
    end
    if (soc_rsp_i.b_valid) begin
      if (wr_q.size() == 0) begin
        err($sformatf("%m: B (ID %h) with no AW open", soc_rsp_i.b.id));
      end else begin
        if (soc_rsp_i.b.id != wr_q[0].id) begin
          err($sformatf("%m: B ID %h, oldest open AW ID %h", soc_rsp_i.b.id, wr_q[0].id));
        end
        if (w_done == 0) begin
          err($sformatf("%m: B (ID %h) before the last W beat of its write", soc_rsp_i.b.id));
        end
      end
    end
    if (soc_rsp_i.r_valid) begin
      if (rd_q.size() == 0) begin
        err($sformatf("%m: R (ID %h) with no AR open", soc_rsp_i.r.id));
      end else begin
        if (soc_rsp_i.r.id != rd_q[0].id) begin
          err($sformatf("%m: R ID %h, oldest open AR ID %h", soc_rsp_i.r.id, rd_q[0].id));
        end
        if (soc_rsp_i.r.last != (rd_q[0].beats == rd_q[0].len)) begin
          err($sformatf(
              "%m: RLAST %b on beat %0d of ARLEN %0d", soc_rsp_i.r.last, rd_q[0].beats, rd_q[0].len
              ));
        end
      end
    end
  endfunction

  // Counts at the first cycle of a drain.
  function automatic void drain_entry();
    stats.drains++;
    if (rd_q.size() != 0) stats.drains_rd_open++;
    if (wr_q.size() != 0) stats.drains_wr_open++;
    if (owed()) stats.drains_w_owed++;
    if (owed() && (wr_q[w_done].beats != 0)) stats.drains_w_part++;
    if (wreg_valid && !owed()) stats.drains_w_reg_wait++;
    if ((rd_q.size() != 0) && (rd_q[0].beats != 0)) stats.drains_r_part++;
    if (b_held) stats.drains_b_held++;
    if (r_held) stats.drains_r_held++;
    if ((rd_q.size() == 0) && (wr_q.size() == 0)) stats.drains_idle++;
    if ((rd_q.size() == MaxRdOpen) || (wr_q.size() == MaxWrOpen)) stats.drains_limit++;
  endfunction

  function automatic void reset_state();
    rd_q.delete();
    wr_q.delete();
    w_done = 0;
    prev_drain = 1'b0;
    b_wait = 1'b0;
    r_wait = 1'b0;
    b_held = 1'b0;
    r_held = 1'b0;
    prev_b = '0;
    prev_r = '0;
    drain_len = 0;
    wreg_valid = 1'b0;
    wreg = '0;
    wreg_carried = 1'b0;
    stall = 0;
    ended = 1'b0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin : proc_chk
    if (!rst_ni) begin
      reset_state();
    end else begin
      automatic logic soc_aw_hs = soc_req_i.aw_valid && soc_rsp_i.aw_ready;
      automatic logic soc_w_hs = soc_req_i.w_valid && soc_rsp_i.w_ready;
      automatic logic soc_b_hs = soc_rsp_i.b_valid && soc_req_i.b_ready;
      automatic logic soc_ar_hs = soc_req_i.ar_valid && soc_rsp_i.ar_ready;
      automatic logic soc_r_hs = soc_rsp_i.r_valid && soc_req_i.r_ready;
      automatic logic br_aw_hs = bridge_req_i.aw_valid && bridge_rsp_i.aw_ready;
      automatic logic br_w_hs = bridge_req_i.w_valid && bridge_rsp_i.w_ready;
      automatic logic br_b_hs = bridge_rsp_i.b_valid && bridge_req_i.b_ready;
      automatic logic br_ar_hs = bridge_req_i.ar_valid && bridge_rsp_i.ar_ready;
      automatic logic br_r_hs = bridge_rsp_i.r_valid && bridge_req_i.r_ready;
      automatic logic exp_open = (rd_q.size() != 0) || (wr_q.size() != 0);

      // open_o and busy_o from the tables as they stand after the earlier cycles.
      if (open_i != exp_open) begin
        err($sformatf(
            "%m: open_o %b with %0d ARs and %0d AWs open", open_i, rd_q.size(), wr_q.size()));
      end
      if (busy_i != (drain_i && exp_open)) begin
        err($sformatf("%m: busy_o %b, drain_i %b, open %b", busy_i, drain_i, exp_open));
      end

      // Mode changes and the drain bound.
      if (drain_i && !prev_drain) begin
        drain_entry();
        drain_len = 0;
      end
      if (drain_i) begin
        drain_len++;
        if (drain_len > stats.max_drain) stats.max_drain = drain_len;
        if (drain_len == DrainBound) begin
          err($sformatf(
              "%m: drain mode for %0d cycles, %0d ARs and %0d AWs open",
              drain_len,
              rd_q.size(),
              wr_q.size()
              ));
        end
      end

      if (drain_i) check_drain();
      else check_normal();
      check_w();
      check_answers();
      if (!drain_i && ((soc_aw_hs != br_aw_hs) || (soc_ar_hs != br_ar_hs) ||
                       (soc_b_hs != br_b_hs) || (soc_r_hs != br_r_hs))) begin
        err($sformatf(
            "%m: handshakes SoC AW%b AR%b B%b R%b, bridge AW%b AR%b B%b R%b",
            soc_aw_hs,
            soc_ar_hs,
            soc_b_hs,
            soc_r_hs,
            br_aw_hs,
            br_ar_hs,
            br_b_hs,
            br_r_hs
            ));
      end
      if (perf_on) begin
        stats.perf_cycles++;
        if (soc_aw_hs) stats.perf_aw++;
        if (soc_w_hs) stats.perf_w++;
        if (br_w_hs) stats.perf_bridge_w++;
        if (soc_b_hs) stats.perf_b++;
      end

      // Counts.
      if (drain_i) begin
        if (soc_b_hs) stats.drain_b++;
        if (soc_b_hs && !b_held) stats.drain_b_err++;
        if (soc_r_hs) stats.drain_r++;
        if (soc_r_hs && !r_held) stats.drain_r_err++;
        if (wreg_pop()) stats.drain_w++;
      end else begin
        if (soc_aw_hs) stats.aw++;
        if (br_w_hs) stats.w_beats++;
        if (soc_ar_hs) stats.ar++;
        if (soc_b_hs) stats.b++;
        if (soc_r_hs) stats.r_beats++;
        if (soc_b_hs && (soc_rsp_i.b.resp != AxiRespOkay)) stats.b_err_pass++;
        if (soc_r_hs && (soc_rsp_i.r.resp != AxiRespOkay)) stats.r_err_pass++;
      end

      // A beat in the register as a drain ends is carried over into normal mode.
      if (!drain_i && prev_drain && wreg_valid) begin
        wreg_carried = 1'b1;
        stats.w_reg_after_drain++;
      end
      // Table updates: the registered beat leaves against the AWs accepted before this
      // cycle, a beat taken at the SoC side enters the register; then B, R, AW, AR.
      if (wreg_pop()) begin
        if (!drain_i && wreg_carried) begin
          stats.w_carried++;
          carried_words[wr_q[w_done].word+longint'(wr_q[w_done].beats)] = 1'b1;
        end
        wreg_valid = 1'b0;
        wreg_carried = 1'b0;
        wr_q[w_done].beats++;
        if (wr_q[w_done].beats == wr_q[w_done].len + 1) w_done++;
      end
      if (soc_w_hs) begin
        if (wreg_valid) err($sformatf("%m: W beat taken with the register full and staying"));
        // Ahead of its AW: no accepted AW owes a beat that has not yet been taken.
        if (!owed() && drain_i) stats.w_ahead_drain++;
        else if (!owed() && soc_aw_hs) stats.w_with_aw++;
        else if (!owed()) stats.w_ahead++;
        wreg_valid = 1'b1;
        wreg = soc_req_i.w;
        wreg_carried = 1'b0;
      end
      if (soc_b_hs && (wr_q.size() != 0) && (w_done != 0)) begin
        void'(wr_q.pop_front());
        w_done--;
      end
      if (soc_r_hs && (rd_q.size() != 0)) begin
        if (rd_q[0].beats == rd_q[0].len) void'(rd_q.pop_front());
        else rd_q[0].beats++;
      end
      if (soc_aw_hs) begin
        if (soc_req_i.aw.id >= (1 << IdWidth)) err($sformatf("%m: bench AW ID too wide"));
        wr_q.push_back('{id: soc_req_i.aw.id, len: soc_req_i.aw.len, beats: 0,
                       word: longint'(soc_req_i.aw.addr / BeatBytes)});
        if (wr_q.size() > MaxWrOpen) err($sformatf("%m: %0d AWs open", wr_q.size()));
      end
      if (soc_ar_hs) begin
        rd_q.push_back('{id: soc_req_i.ar.id, len: soc_req_i.ar.len, beats: 0,
                       word: longint'(soc_req_i.ar.addr / BeatBytes)});
        if (rd_q.size() > MaxRdOpen) err($sformatf("%m: %0d ARs open", rd_q.size()));
      end

      // Stall watch in normal mode: something open or presented, no handshake.
      if (!drain_i && (exp_open || soc_req_i.aw_valid || soc_req_i.ar_valid ||
                       soc_req_i.w_valid) &&
          !(soc_aw_hs || soc_w_hs || soc_ar_hs || soc_b_hs || soc_r_hs)) begin
        stall++;
        if (stall == HangCycles) err($sformatf("%m: no handshake for %0d cycles", stall));
      end else begin
        stall = 0;
      end

      // What the next cycle checks against.
      b_wait = soc_rsp_i.b_valid && !soc_b_hs;
      r_wait = soc_rsp_i.r_valid && !soc_r_hs;
      b_held = b_wait && (!drain_i || b_held);
      r_held = r_wait && (!drain_i || r_held);
      prev_b = soc_rsp_i.b;
      prev_r = soc_rsp_i.r;
      prev_drain = drain_i;

      if (end_i && !ended) begin
        ended = 1'b1;
        if ((rd_q.size() != 0) || (wr_q.size() != 0)) begin
          err($sformatf(
              "%m: end of the run with %0d ARs and %0d AWs unanswered", rd_q.size(), wr_q.size()));
        end
      end
    end
  end

endmodule
