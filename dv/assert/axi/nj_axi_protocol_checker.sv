// nj_axi_protocol_checker: AXI4 protocol assertions on one port (one clock domain).
//
// Instantiated by the unit's checkers on every AXI port. Checks: each channel's valid is
// held until ready with a stable payload; AW and AR have a legal size (at most 3 on the
// 64-bit bus), burst type and WRAP length and do not cross 4 KiB; the W beat count of each
// write burst equals its AW len + 1 (last on the final beat only); every B has an
// outstanding AW of its ID and a completed W burst; every R has an outstanding AR of its
// ID and last exactly on beat len + 1 (bursts of one ID answered in order); optionally the
// manager ID bits above IdLowWidth are zero on AW and AR.
// Drain inputs (default 0): req_drain_i (rsp_drain_i) is high in a cycle in which a drain
// in front of this port holds the AW, W and AR valids (the B and R valids) low. A valid
// presented without ready may then fall in that cycle; a payload change while the valid
// stays high, and every other rule, still fail.
module nj_axi_protocol_checker #(
    parameter bit          CheckIdLow = 1'b0,
    parameter int unsigned IdLowWidth = 5
) (
    input logic                clk_i,
    input logic                rst_ni,
    input nj_pkg::nj_axi_req_t req_i,
    input nj_pkg::nj_axi_rsp_t rsp_i,
    // a drain holds the AW, W and AR valids low (req), the B and R valids low (rsp)
    input logic                req_drain_i = 1'b0,
    input logic                rsp_drain_i = 1'b0
);

  import nj_pkg::*;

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
  else $error("nj_axi_protocol_checker: rst_ni high at two clock edges and never asserted");

  localparam int unsigned NumIds = 1 << AxiIdWidth;

  // ---------------------------------------------------------------------------------------
  // Handshake stability: a valid without ready stays high with its payload, unless a drain
  // withdraws it (falls in a drained cycle)
  // ---------------------------------------------------------------------------------------
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    req_i.aw_valid && !rsp_i.aw_ready |=>
      (req_i.aw_valid && $stable(
      req_i.aw
  )) || (!req_i.aw_valid && req_drain_i))
  else $error("AXI: AW dropped or changed before ready");
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    req_i.w_valid && !rsp_i.w_ready |=>
      (req_i.w_valid && $stable(
      req_i.w
  )) || (!req_i.w_valid && req_drain_i))
  else $error("AXI: W dropped or changed before ready");
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    req_i.ar_valid && !rsp_i.ar_ready |=>
      (req_i.ar_valid && $stable(
      req_i.ar
  )) || (!req_i.ar_valid && req_drain_i))
  else $error("AXI: AR dropped or changed before ready");
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    rsp_i.b_valid && !req_i.b_ready |=>
      (rsp_i.b_valid && $stable(
      rsp_i.b
  )) || (!rsp_i.b_valid && rsp_drain_i))
  else $error("AXI: B dropped or changed before ready");
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
    rsp_i.r_valid && !req_i.r_ready |=>
      (rsp_i.r_valid && $stable(
      rsp_i.r
  )) || (!rsp_i.r_valid && rsp_drain_i))
  else $error("AXI: R dropped or changed before ready");

  // ---------------------------------------------------------------------------------------
  // Legal bursts
  // ---------------------------------------------------------------------------------------
  function automatic bit ax_legal(logic [11:0] addr, logic [7:0] len, logic [2:0] size,
                                  nj_axi_burst_e burst);
    logic [12:0] aligned;
    logic [12:0] bytes;
    bit ok;
    ok = (size <= 3'd3) && (burst != 2'b11);
    if (burst == AxiBurstWrap) begin
      ok &= (len == 8'd1) || (len == 8'd3) || (len == 8'd7) || (len == 8'd15);
    end
    if (burst == AxiBurstIncr) begin
      aligned = {1'b0, addr} & ~((13'd1 << size) - 13'd1);
      bytes = (13'(len) + 13'd1) << size;
      ok &= (aligned + bytes) <= 13'h1000;
    end
    return ok;
  endfunction

  a_aw_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      req_i.aw_valid |-> ax_legal(
      req_i.aw.addr[11:0], req_i.aw.len, req_i.aw.size, req_i.aw.burst
  ))
  else $error("AXI: illegal AW burst");
  a_ar_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      req_i.ar_valid |-> ax_legal(
      req_i.ar.addr[11:0], req_i.ar.len, req_i.ar.size, req_i.ar.burst
  ))
  else $error("AXI: illegal AR burst");

  if (CheckIdLow) begin : gen_id_low
    a_aw_id_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      req_i.aw_valid |-> (req_i.aw.id >> IdLowWidth) == '0)
    else $error("AXI: manager AW ID uses bits above the manager field");
    a_ar_id_low :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      req_i.ar_valid |-> (req_i.ar.id >> IdLowWidth) == '0)
    else $error("AXI: manager AR ID uses bits above the manager field");
  end

  // ---------------------------------------------------------------------------------------
  // Burst tracking: W beats against AW, B and R against outstanding requests
  // ---------------------------------------------------------------------------------------
  logic        aw_fire;
  logic        w_fire;
  logic        b_fire;
  logic        ar_fire;
  logic        r_fire;
  int unsigned aw_len_q         [$];
  int unsigned w_burst_q        [$];
  int unsigned w_beats_q;
  int unsigned aw_cnt_q         [NumIds];
  int unsigned ar_len_q         [NumIds][$];
  int unsigned r_beats_q        [NumIds];
  int unsigned w_bursts_done_q;
  int unsigned b_done_q;
  logic        w_len_err_q;
  logic        b_unknown_err_q;
  logic        b_early_err_q;
  logic        r_unknown_err_q;
  logic        r_last_err_q;

  assign aw_fire = req_i.aw_valid && rsp_i.aw_ready;
  assign w_fire = req_i.w_valid && rsp_i.w_ready;
  assign b_fire = rsp_i.b_valid && req_i.b_ready;
  assign ar_fire = req_i.ar_valid && rsp_i.ar_ready;
  assign r_fire = rsp_i.r_valid && req_i.r_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_track
    if (!rst_ni) begin
      aw_len_q.delete();
      w_burst_q.delete();
      for (int unsigned i = 0; i < NumIds; i++) begin
        aw_cnt_q[i] <= 0;
        ar_len_q[i].delete();
        r_beats_q[i] <= 0;
      end
      w_beats_q       <= 0;
      w_bursts_done_q <= 0;
      b_done_q        <= 0;
      w_len_err_q     <= 1'b0;
      b_unknown_err_q <= 1'b0;
      b_early_err_q   <= 1'b0;
      r_unknown_err_q <= 1'b0;
      r_last_err_q    <= 1'b0;
    end else begin
      int unsigned wb;
      int unsigned wdone;
      w_len_err_q     <= 1'b0;
      b_unknown_err_q <= 1'b0;
      b_early_err_q   <= 1'b0;
      r_unknown_err_q <= 1'b0;
      r_last_err_q    <= 1'b0;
      wdone = w_bursts_done_q;
      if (aw_fire) begin
        aw_len_q.push_back(int'(req_i.aw.len));
        aw_cnt_q[req_i.aw.id] <= aw_cnt_q[req_i.aw.id] + 1;
      end
      if (w_fire) begin
        wb = w_beats_q + 1;
        if (req_i.w.last) begin
          w_burst_q.push_back(wb);
          w_beats_q <= 0;
          wdone = wdone + 1;
        end else begin
          w_beats_q <= wb;
          if (wb > 256) w_len_err_q <= 1'b1;
        end
      end
      w_bursts_done_q <= wdone;
      // Pair completed W bursts with AWs in order.
      if ((aw_len_q.size() > 0) && (w_burst_q.size() > 0)) begin
        if (w_burst_q[0] != aw_len_q[0] + 1) w_len_err_q <= 1'b1;
        void'(aw_len_q.pop_front());
        void'(w_burst_q.pop_front());
      end
      if (b_fire) begin
        if (aw_cnt_q[rsp_i.b.id] == 0) begin
          b_unknown_err_q <= 1'b1;
        end else if (!(aw_fire && (req_i.aw.id == rsp_i.b.id))) begin
          aw_cnt_q[rsp_i.b.id] <= aw_cnt_q[rsp_i.b.id] - 1;
        end else begin
          aw_cnt_q[rsp_i.b.id] <= aw_cnt_q[rsp_i.b.id];
        end
        if (b_done_q >= w_bursts_done_q) b_early_err_q <= 1'b1;
        b_done_q <= b_done_q + 1;
      end
      if (ar_fire) begin
        ar_len_q[req_i.ar.id].push_back(int'(req_i.ar.len));
      end
      if (r_fire) begin
        if (ar_len_q[rsp_i.r.id].size() == 0) begin
          r_unknown_err_q <= 1'b1;
        end else begin
          if (rsp_i.r.last != (r_beats_q[rsp_i.r.id] == ar_len_q[rsp_i.r.id][0])) begin
            r_last_err_q <= 1'b1;
          end
          if (rsp_i.r.last) begin
            void'(ar_len_q[rsp_i.r.id].pop_front());
            r_beats_q[rsp_i.r.id] <= 0;
          end else begin
            r_beats_q[rsp_i.r.id] <= r_beats_q[rsp_i.r.id] + 1;
          end
        end
      end
    end
  end

  a_w_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) !w_len_err_q)
  else $error("AXI: W beat count differs from AW len + 1");
  a_b_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) !b_unknown_err_q)
  else $error("AXI: B with an ID that has no outstanding AW");
  a_b_after_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) !b_early_err_q)
  else $error("AXI: B before the last W beat of its burst");
  a_r_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) !r_unknown_err_q)
  else $error("AXI: R with an ID that has no outstanding AR");
  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) !r_last_err_q)
  else $error("AXI: R last not on beat len + 1");

endmodule
