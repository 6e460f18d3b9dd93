// nj_face_drain_tb_chk: checker and reference model of nj_axi_face_drain, from its
// specification; it watches both sides at every rising edge (values before the edge).
// Normal mode (sys_rst_ni high): every handshake at the manager side coincides with one at
// the SoC side and the payloads pass unchanged (scoreboards per channel); an AW passes
// ungated below MaxWrOpen accepted AWs with W owed, and that count never exceeds MaxWrOpen;
// a W beat passes exactly while its burst's AW has been presented at the face in an earlier
// cycle.
// Drain mode: no valid or ready on the manager side, R and B ready at the SoC side; only
// the AW / AR presented and not accepted at the switch stays presented, unchanged, until
// accepted; owed W beats carry WSTRB 0 and WDATA 0. Both modes: valid held and payload
// stable until the handshake at the face (across the switch too), WLAST exactly on beat
// len, no W beat before the cycle after its AWVALID, busy_o equal to drain mode and (an AR open,
// a B open, an AW / AR held, or W beats owed). Counts go to nj_face_drain_tb_pkg::stats.
`timescale 1ns / 1ps
module nj_face_drain_tb_chk #(
    parameter int unsigned AxWidth = 48,
    parameter int unsigned DataWidth = 64,
    parameter int unsigned BWidth = 26,
    parameter int unsigned RWidth = 98,
    parameter int unsigned MaxWrOpen = 4,
    parameter int unsigned HangCycles = 5000
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   sys_rst_ni,
    // manager side
    input logic                   m_aw_valid_i,
    input logic                   m_aw_ready_i,
    input logic [AxWidth-1:0]     m_aw_i,
    input logic [7:0]             m_aw_len_i,
    input logic                   m_w_valid_i,
    input logic                   m_w_ready_i,
    input logic [DataWidth-1:0]   m_w_data_i,
    input logic [DataWidth/8-1:0] m_w_strb_i,
    input logic                   m_w_last_i,
    input logic                   m_b_valid_i,
    input logic                   m_b_ready_i,
    input logic [BWidth-1:0]      m_b_i,
    input logic                   m_ar_valid_i,
    input logic                   m_ar_ready_i,
    input logic [AxWidth-1:0]     m_ar_i,
    input logic                   m_r_valid_i,
    input logic                   m_r_ready_i,
    input logic [RWidth-1:0]      m_r_i,
    input logic                   m_r_last_i,
    // SoC side
    input logic                   s_aw_valid_i,
    input logic                   s_aw_ready_i,
    input logic [AxWidth-1:0]     s_aw_i,
    input logic [7:0]             s_aw_len_i,
    input logic                   s_w_valid_i,
    input logic                   s_w_ready_i,
    input logic [DataWidth-1:0]   s_w_data_i,
    input logic [DataWidth/8-1:0] s_w_strb_i,
    input logic                   s_w_last_i,
    input logic                   s_b_valid_i,
    input logic                   s_b_ready_i,
    input logic [BWidth-1:0]      s_b_i,
    input logic                   s_ar_valid_i,
    input logic                   s_ar_ready_i,
    input logic [AxWidth-1:0]     s_ar_i,
    input logic                   s_r_valid_i,
    input logic                   s_r_ready_i,
    input logic [RWidth-1:0]      s_r_i,
    input logic                   s_r_last_i,
    input logic                   busy_i,
    // a manager-side valid is waiting (hang detection)
    input logic                   mgr_waiting_i,
    // end of the run: everything must have completed
    input logic                   end_i
);
  import nj_face_drain_tb_pkg::*;

  localparam int unsigned AwBits = AxWidth + 8;
  localparam int unsigned WBits = DataWidth + DataWidth / 8 + 1;
  localparam int unsigned RBits = RWidth + 1;

  // A presented AW whose W burst is incomplete.
  typedef struct {
    int unsigned len;
    logic        accepted;
  } wburst_t;

  logic [AwBits-1:0] sb_aw[$];  // manager to SoC
  logic [AxWidth-1:0] sb_ar[$];
  logic [WBits-1:0] sb_w[$];
  logic [BWidth-1:0] sb_b[$];  // SoC to manager
  logic [RBits-1:0] sb_r[$];
  wburst_t wq[$];

  logic end_done;
  logic started;  // an edge seen since the power-on reset
  logic prev_drain;
  logic in_drain;  // a drain begun in normal mode is in progress
  logic aw_pend;  // presented and not accepted at the last edge
  logic [AwBits-1:0] aw_pend_val;
  logic [AwBits-1:0] aw_pend_mgr;  // the manager's AW at that edge
  logic w_pend;
  logic w_pend_normal;  // the pending W beat was first presented in normal mode
  logic [WBits-1:0] w_pend_val;
  logic ar_pend;
  logic [AxWidth-1:0] ar_pend_val;
  logic [AxWidth-1:0] ar_pend_mgr;
  logic m_b_pend;
  logic [BWidth-1:0] m_b_pend_val;
  logic m_r_pend;
  logic [RBits-1:0] m_r_pend_val;
  int unsigned wbeat;
  int unsigned ar_open;
  int unsigned b_open;
  int unsigned idle_cycles;
  // The drain in progress.
  longint unsigned d_cycles;
  longint unsigned d_busy;
  longint unsigned d_abs_r;
  longint unsigned d_abs_b;
  longint unsigned d_owed;
  int unsigned d_open_ar;
  int unsigned d_open_b;
  int unsigned d_bursts;
  logic d_held_aw;
  logic d_held_ar;

  function automatic int unsigned acc_incomplete();
    int unsigned n;
    n = 0;
    foreach (wq[i]) if (wq[i].accepted) n++;
    return n;
  endfunction

  function automatic string mode(logic drain);
    return drain ? "drain mode" : "normal mode";
  endfunction

  task automatic clear();
    sb_aw.delete();
    sb_ar.delete();
    sb_w.delete();
    sb_b.delete();
    sb_r.delete();
    wq.delete();
    started = 1'b0;
    prev_drain = 1'b0;
    in_drain = 1'b0;
    aw_pend = 1'b0;
    w_pend = 1'b0;
    w_pend_normal = 1'b0;
    ar_pend = 1'b0;
    m_b_pend = 1'b0;
    m_r_pend = 1'b0;
    wbeat = 0;
    ar_open = 0;
    b_open = 0;
    idle_cycles = 0;
    end_done = 1'b0;
  endtask

  always @(posedge clk_i or negedge rst_ni) begin : proc_chk
    if (!rst_ni) begin
      clear();
    end else begin
      automatic logic drain = !sys_rst_ni;
      automatic logic m_aw_hs = m_aw_valid_i && m_aw_ready_i;
      automatic logic m_w_hs = m_w_valid_i && m_w_ready_i;
      automatic logic m_b_hs = m_b_valid_i && m_b_ready_i;
      automatic logic m_ar_hs = m_ar_valid_i && m_ar_ready_i;
      automatic logic m_r_hs = m_r_valid_i && m_r_ready_i;
      automatic logic s_aw_hs = s_aw_valid_i && s_aw_ready_i;
      automatic logic s_w_hs = s_w_valid_i && s_w_ready_i;
      automatic logic s_b_hs = s_b_valid_i && s_b_ready_i;
      automatic logic s_ar_hs = s_ar_valid_i && s_ar_ready_i;
      automatic logic s_r_hs = s_r_valid_i && s_r_ready_i;
      // W bursts known before this cycle's first AW presentation (a W beat follows its
      // AWVALID by at least one cycle).
      automatic int unsigned w_known = wq.size();
      automatic logic [AwBits-1:0] s_aw_val = {s_aw_i, s_aw_len_i};
      automatic logic [AwBits-1:0] m_aw_val = {m_aw_i, m_aw_len_i};
      automatic logic [WBits-1:0] s_w_val = {s_w_data_i, s_w_strb_i, s_w_last_i};
      automatic logic [WBits-1:0] m_w_val = {m_w_data_i, m_w_strb_i, m_w_last_i};
      automatic logic [RBits-1:0] s_r_val = {s_r_i, s_r_last_i};
      automatic logic [RBits-1:0] m_r_val = {m_r_i, m_r_last_i};
      automatic logic exp_busy;
      automatic int unsigned acc;
      automatic string md = mode(drain);

      // ---- Switch into drain mode (the cycle before this edge was the first in drain).
      if (started && drain && !prev_drain) begin
        in_drain = 1'b1;
        stats.drains++;
        d_cycles = 0;
        d_busy = 0;
        d_abs_r = 0;
        d_abs_b = 0;
        d_owed = 0;
        d_open_ar = ar_open;
        d_open_b = b_open;
        d_bursts = wq.size();
        d_held_aw = aw_pend;
        d_held_ar = ar_pend;
        stats.open_ar_switch += ar_open;
        stats.open_b_switch += b_open;
        if ((wq.size() != 0) && (wbeat != 0)) stats.partial_bursts++;
        if (w_pend) stats.w_pend_switch++;
        // The AW / AR presented at the face stays presented: it is expected at the SoC side.
        if (aw_pend) begin
          stats.held_aw++;
          sb_aw.push_back(aw_pend_mgr);
        end
        if (ar_pend) begin
          stats.held_ar++;
          sb_ar.push_back(ar_pend_mgr);
        end
      end

      // ---- busy_o during the cycle before this edge (state after the previous edge).
      exp_busy = drain && ((ar_open != 0) || (b_open != 0) || aw_pend || ar_pend ||
                           (wq.size() != 0));
      if (busy_i !== exp_busy) begin
        err($sformatf(
            {
              "%m: busy_o %b in %s, expected %b (ARs open %0d, Bs open %0d, AW held %b, AR held ",
              "%b, W bursts owed %0d)"
            },
            busy_i,
            md,
            exp_busy,
            ar_open,
            b_open,
            aw_pend,
            ar_pend,
            wq.size()
            ));
      end
      if (drain && in_drain) begin
        d_cycles++;
        if (busy_i) d_busy++;
      end
      if (busy_i) stats.busy_cycles++;

      // ---- Release: the drain has ended; nothing may be open.
      if (started && !drain && prev_drain && in_drain) begin
        in_drain = 1'b0;
        if (d_busy != 0) stats.drains_busy++;
        if (d_cycles > stats.max_drain) stats.max_drain = d_cycles;
        $write("drain %0d: %0d cycles (busy %0d), at the switch ARs open %0d Bs open %0d ",
               stats.drains, d_cycles, d_busy, d_open_ar, d_open_b);
        $write("W bursts owed %0d AW held %b AR held %b; ", d_bursts, d_held_aw, d_held_ar);
        $display("absorbed R beats %0d Bs %0d; owed W beats sent %0d", d_abs_r, d_abs_b, d_owed);
        if ((ar_open != 0) || (b_open != 0) || aw_pend || ar_pend || (wq.size() != 0) ||
            (sb_aw.size() != 0) || (sb_ar.size() != 0)) begin
          err($sformatf(
              {
                "%m: system reset released with ARs open %0d, Bs open %0d, AW held %b, AR held ",
                "%b, W bursts owed %0d, AWs expected %0d, ARs expected %0d"
              },
              ar_open,
              b_open,
              aw_pend,
              ar_pend,
              wq.size(),
              sb_aw.size(),
              sb_ar.size()
              ));
        end
        stats.txn_after_last = 0;
      end

      // ---- Valid held and payload stable until the handshake at the face.
      if (aw_pend) begin
        if (!s_aw_valid_i) begin
          err($sformatf("%m: s_aw_valid_o withdrawn before AWREADY (%s)", md));
        end else if (s_aw_val != aw_pend_val) begin
          err($sformatf(
              "%m: AW payload/len changed while AWVALID and not AWREADY (%s): %h, was %h",
              md,
              s_aw_val,
              aw_pend_val
              ));
        end
      end
      if (w_pend) begin
        if (!s_w_valid_i) begin
          err($sformatf("%m: s_w_valid_o withdrawn before WREADY (%s)", md));
        end else if (s_w_val != w_pend_val) begin
          err($sformatf(
              {
                "%m: W data/strb/last changed while WVALID and not WREADY (%s%s), beat %0d of ",
                "len %0d, its AW %s: strb %h last %b, was strb %h last %b; data %s"
              },
              md,
              (drain && w_pend_normal) ? ", beat presented in normal mode" : "",
              wbeat,
              (wq.size() != 0) ? wq[0].len : 0,
              ((wq.size() != 0) && wq[0].accepted) ? "accepted" : "not accepted",
              s_w_strb_i,
              s_w_last_i,
              w_pend_val[DataWidth/8:1],
              w_pend_val[0],
              (s_w_data_i == w_pend_val[WBits-1-:DataWidth]) ? "same" : "changed"
              ));
        end
      end
      if (ar_pend) begin
        if (!s_ar_valid_i) begin
          err($sformatf("%m: s_ar_valid_o withdrawn before ARREADY (%s)", md));
        end else if (s_ar_i != ar_pend_val) begin
          err($sformatf("%m: AR payload changed while ARVALID and not ARREADY (%s)", md));
        end
      end
      if (!drain && !prev_drain) begin
        if (m_b_pend && (!m_b_valid_i || (m_b_i != m_b_pend_val))) begin
          err($sformatf("%m: m_b_valid_o withdrawn or m_b_o changed before BREADY"));
        end
        if (m_r_pend && (!m_r_valid_i || (m_r_val != m_r_pend_val))) begin
          err($sformatf("%m: m_r_valid_o withdrawn or m_r_o/m_r_last_o changed before RREADY"));
        end
      end

      // ---- Mode rules.
      if (drain) begin
        if (m_aw_ready_i || m_w_ready_i || m_ar_ready_i || m_b_valid_i || m_r_valid_i) begin
          err($sformatf(
              {
                "%m: drain mode with manager side AWREADY %b WREADY %b ARREADY %b BVALID %b ",
                "RVALID %b"
              },
              m_aw_ready_i,
              m_w_ready_i,
              m_ar_ready_i,
              m_b_valid_i,
              m_r_valid_i
              ));
        end
        if (!s_r_ready_i || !s_b_ready_i) begin
          err($sformatf(
              "%m: drain mode with s_r_ready_o %b s_b_ready_o %b", s_r_ready_i, s_b_ready_i));
        end
        if (s_aw_valid_i && !aw_pend) begin
          err($sformatf("%m: AW presented in drain mode that was not presented before it"));
        end
        if (s_ar_valid_i && !ar_pend) begin
          err($sformatf("%m: AR presented in drain mode that was not presented before it"));
        end
      end else begin
        acc = acc_incomplete();
        if (s_aw_valid_i && (!m_aw_valid_i || (s_aw_val != m_aw_val))) begin
          err($sformatf(
              "%m: s_aw differs from m_aw in normal mode (valid %b/%b)", s_aw_valid_i, m_aw_valid_i
              ));
        end
        if (m_aw_valid_i && (acc < MaxWrOpen) && !s_aw_valid_i) begin
          err($sformatf("%m: AW gated with %0d accepted AWs owing W (MaxWrOpen %0d)", acc, MaxWrOpen
              ));
        end
        if (m_aw_valid_i && !s_aw_valid_i && (acc >= MaxWrOpen)) stats.gate_closed++;
        if (s_ar_valid_i != m_ar_valid_i || (s_ar_valid_i && (s_ar_i != m_ar_i))) begin
          err($sformatf(
              "%m: s_ar differs from m_ar in normal mode (valid %b/%b)", s_ar_valid_i, m_ar_valid_i
              ));
        end
        if (m_aw_hs != s_aw_hs) begin
          err($sformatf(
              "%m: AW handshake at the manager side %b, at the SoC side %b", m_aw_hs, s_aw_hs));
        end
        if (m_w_hs != s_w_hs) begin
          err($sformatf("%m: W handshake at the manager side %b, at the SoC side %b", m_w_hs, s_w_hs
              ));
        end
        if (m_ar_hs != s_ar_hs) begin
          err($sformatf(
              "%m: AR handshake at the manager side %b, at the SoC side %b", m_ar_hs, s_ar_hs));
        end
        if (m_b_hs != s_b_hs) begin
          err($sformatf("%m: B handshake at the manager side %b, at the SoC side %b", m_b_hs, s_b_hs
              ));
        end
        if (m_r_hs != s_r_hs) begin
          err($sformatf("%m: R handshake at the manager side %b, at the SoC side %b", m_r_hs, s_r_hs
              ));
        end
        if (s_b_valid_i != m_b_valid_i || (s_b_valid_i && (s_b_i != m_b_i))) begin
          err($sformatf(
              "%m: m_b differs from s_b in normal mode (valid %b/%b)", m_b_valid_i, s_b_valid_i));
        end
        if (s_r_valid_i != m_r_valid_i || (s_r_valid_i && (s_r_val != m_r_val))) begin
          err($sformatf(
              "%m: m_r differs from s_r in normal mode (valid %b/%b)", m_r_valid_i, s_r_valid_i));
        end
      end

      // ---- AW first presented at the face: its W burst becomes known (and owed).
      if (s_aw_valid_i && !aw_pend && !drain) wq.push_back('{int'(s_aw_len_i), 1'b0});

      // ---- W at the face: only for an AW presented in an earlier cycle; WLAST on beat len.
      if (!drain) begin
        if (m_w_valid_i && (w_known != 0) && !s_w_valid_i) begin
          err($sformatf("%m: W beat held back although its AW was presented"));
        end
        if (m_w_valid_i && (w_known == 0)) stats.w_held_back++;
        if (s_w_valid_i && (!m_w_valid_i || (s_w_val != m_w_val))) begin
          err($sformatf(
              "%m: s_w differs from m_w in normal mode (valid %b/%b)", s_w_valid_i, m_w_valid_i));
        end
      end
      if (s_w_valid_i && (w_known == 0)) begin
        err($sformatf("%m: W beat at the face before a cycle after its AWVALID (%s)", md));
      end
      if (drain && s_w_valid_i && !(w_pend && w_pend_normal) &&
          ((s_w_data_i != '0) || (s_w_strb_i != '0))) begin
        err($sformatf(
            "%m: owed W beat with WSTRB %h, WDATA %s",
            s_w_strb_i,
            (s_w_data_i == '0) ? "0" : "not 0"
            ));
      end
      if (!drain && m_w_hs) sb_w.push_back(m_w_val);
      if (s_w_hs && (wq.size() != 0)) begin
        automatic logic exp_last = (wbeat == wq[0].len);
        if (s_w_last_i != exp_last) begin
          err($sformatf(
              "%m: WLAST %b on beat %0d of a burst of len %0d (%s)",
              s_w_last_i,
              wbeat,
              wq[0].len,
              md
              ));
        end
        if (!wq[0].accepted) stats.w_ahead_aw_hs++;
        if (drain) begin
          stats.owed_beats++;
          d_owed++;
        end else begin
          stats.w_beats++;
          if (sb_w.size() == 0) begin
            err($sformatf("%m: W beat at the SoC side with none from the manager"));
          end else begin
            automatic logic [WBits-1:0] e = sb_w.pop_front();
            if (e != s_w_val) begin
              err($sformatf("%m: W beat at the SoC side differs from the manager's"));
            end
          end
        end
        if (exp_last) begin
          void'(wq.pop_front());
          wbeat = 0;
          if (drain) stats.owed_bursts++;
        end else begin
          wbeat++;
        end
      end

      // ---- AW and AR handshakes at the face.
      if (!drain && m_aw_hs) sb_aw.push_back(m_aw_val);
      if (s_aw_hs) begin
        // The presented AW is the newest; if its burst is still owed it is the last entry.
        if ((wq.size() != 0) && !wq[$].accepted) wq[$].accepted = 1'b1;
        b_open++;
        if (!drain) stats.aw++;
        if (sb_aw.size() == 0) begin
          err($sformatf("%m: AW accepted at the SoC side with none from the manager (%s)", md));
        end else begin
          automatic logic [AwBits-1:0] e = sb_aw.pop_front();
          if (e != s_aw_val) begin
            err($sformatf(
                "%m: AW at the SoC side %h differs from the manager's %h (%s)", s_aw_val, e, md));
          end
        end
      end
      acc = acc_incomplete();
      if (acc > MaxWrOpen) begin
        err($sformatf("%m: %0d accepted AWs owe W beats (MaxWrOpen %0d)", acc, MaxWrOpen));
      end
      if (!drain && m_ar_hs) sb_ar.push_back(m_ar_i);
      if (s_ar_hs) begin
        ar_open++;
        if (!drain) stats.ar++;
        if (sb_ar.size() == 0) begin
          err($sformatf("%m: AR accepted at the SoC side with none from the manager (%s)", md));
        end else begin
          automatic logic [AxWidth-1:0] e = sb_ar.pop_front();
          if (e != s_ar_i) begin
            err($sformatf("%m: AR at the SoC side differs from the manager's (%s)", md));
          end
        end
      end

      // ---- B and R: counted down at the face, passed in normal mode, absorbed in drain mode.
      if (s_b_hs) begin
        if (b_open == 0) err($sformatf("%m: bench: B at the face with no AW open"));
        else b_open--;
        if (drain) begin
          stats.abs_b++;
          d_abs_b++;
        end else begin
          sb_b.push_back(s_b_i);
        end
      end
      if (!drain && m_b_hs) begin
        stats.b++;
        if (sb_b.size() == 0) begin
          err($sformatf("%m: B at the manager side with none from the SoC"));
        end else begin
          automatic logic [BWidth-1:0] e = sb_b.pop_front();
          if (e != m_b_i) err($sformatf("%m: B at the manager side differs from the SoC's"));
        end
      end
      if (s_r_hs) begin
        if (s_r_last_i) begin
          if (ar_open == 0) err($sformatf("%m: bench: last R at the face with no AR open"));
          else ar_open--;
        end
        if (drain) begin
          stats.abs_r++;
          d_abs_r++;
        end else begin
          sb_r.push_back(s_r_val);
        end
      end
      if (!drain && m_r_hs) begin
        stats.r_beats++;
        if (sb_r.size() == 0) begin
          err($sformatf("%m: R at the manager side with none from the SoC"));
        end else begin
          automatic logic [RBits-1:0] e = sb_r.pop_front();
          if (e != m_r_val) err($sformatf("%m: R at the manager side differs from the SoC's"));
        end
      end
      if (!drain && (m_aw_hs || m_w_hs || m_ar_hs || m_b_hs || m_r_hs)) stats.txn_after_last++;

      // ---- Hang: open or waiting traffic and no handshake for HangCycles cycles.
      if (s_aw_hs || s_w_hs || s_b_hs || s_ar_hs || s_r_hs || m_aw_hs || m_w_hs || m_ar_hs ||
          m_b_hs || m_r_hs || !((ar_open != 0) || (b_open != 0) || (wq.size() != 0) ||
                                aw_pend || ar_pend || mgr_waiting_i)) begin
        idle_cycles = 0;
      end else begin
        idle_cycles++;
        if (idle_cycles == HangCycles) begin
          err($sformatf(
              {
                "%m: hang: no handshake for %0d cycles in %s (ARs open %0d, Bs open %0d, W ",
                "bursts owed %0d, AW held %b, AR held %b)"
              },
              HangCycles,
              md,
              ar_open,
              b_open,
              wq.size(),
              aw_pend,
              ar_pend
              ));
        end
      end

      // ---- State for the next edge.
      aw_pend = s_aw_valid_i && !s_aw_ready_i;
      aw_pend_val = s_aw_val;
      if (!drain) aw_pend_mgr = m_aw_val;
      w_pend_normal = (w_pend && w_pend_normal) || (!w_pend && !drain);
      w_pend = s_w_valid_i && !s_w_ready_i;
      w_pend_val = s_w_val;
      ar_pend = s_ar_valid_i && !s_ar_ready_i;
      ar_pend_val = s_ar_i;
      if (!drain) ar_pend_mgr = m_ar_i;
      m_b_pend = !drain && m_b_valid_i && !m_b_ready_i;
      m_b_pend_val = m_b_i;
      m_r_pend = !drain && m_r_valid_i && !m_r_ready_i;
      m_r_pend_val = m_r_val;
      prev_drain = drain;
      started = 1'b1;
      if (end_i && !end_done) begin
        end_done = 1'b1;
        final_check();
      end
    end
  end

  // Scoreboards empty and nothing open at the end of a run.
  function automatic void final_check();
    if ((sb_aw.size() != 0) || (sb_ar.size() != 0) || (sb_w.size() != 0) ||
        (sb_b.size() != 0) || (sb_r.size() != 0) || (wq.size() != 0) || (ar_open != 0) ||
        (b_open != 0) || aw_pend || ar_pend || w_pend) begin
      err($sformatf(
          {
            "%m: at the end: scoreboards AW %0d AR %0d W %0d B %0d R %0d, W bursts owed %0d, ARs ",
            "open %0d, Bs open %0d, pending AW %b AR %b W %b"
          },
          sb_aw.size(),
          sb_ar.size(),
          sb_w.size(),
          sb_b.size(),
          sb_r.size(),
          wq.size(),
          ar_open,
          b_open,
          aw_pend,
          ar_pend,
          w_pend
          ));
    end
  endfunction

endmodule
