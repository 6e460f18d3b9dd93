// nj_sub_drain_tb_sub: the SoC side of the host slave's CDC bridge and the cluster behind
// it, as a subordinate model with a memory on the bridge_ side of nj_axi_sub_face_drain.
// AW, W and AR ready are random and registered, at most knobs_i.max_out transactions per
// direction open. A write is stored at its last W beat when its B is OKAY; every accepted
// AW gets one B after its last W beat, every accepted AR ARLEN + 1 R beats with RLAST on
// the last, each direction in acceptance order, after a random latency, with gaps and some
// SLVERR / DECERR (a B, or any beats of a read; error beats carry random data). Valid and
// payload are held until the handshake. Checks at this port: a W beat only while an AW
// accepted in an earlier cycle owes beats, WLAST on its beat AWLEN, and, across two cycles
// in normal mode, AW, W and AR valid held with a stable payload. rst_ni is the bridge's
// reset (the reset tree asserts it during each drain, and the power-on reset): all state
// but the memory is lost. In drain mode with knobs_i.junk every response signal is random.
`timescale 1ns / 1ps
module nj_sub_drain_tb_sub (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            drain_i,
    input  nj_sub_drain_tb_pkg::sub_knobs_t knobs_i,
    output logic                            idle_o,
    // AXI4 subordinate port
    input  nj_pkg::nj_axi_req_t             req_i,
    output nj_pkg::nj_axi_rsp_t             rsp_o
);
  import nj_pkg::*;
  import nj_sub_drain_tb_pkg::*;

  typedef struct {
    nj_axi_ax_t      ax;
    nj_axi_resp_e    resp;
    longint unsigned taken;   // cycle of the AW handshake
  } wr_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    nj_axi_resp_e          resp;
    longint unsigned       due;
  } b_t;

  typedef struct {
    nj_axi_ax_t      ax;
    int unsigned     beat;
    logic            err;
    longint unsigned due;
  } rd_t;

  nj_tb_rand_pkg::nj_tb_rand rng;
  nj_tb_rand_pkg::nj_tb_rand junk_rng;
  initial begin
    rng = new($sformatf("%m"));
    junk_rng = new($sformatf("%m.junk"));
  end

  nj_axi_rsp_t     rsp_q;
  nj_axi_rsp_t     junk_q;
  wr_t             w_q[$];        // AW accepted, W burst incomplete
  b_t              b_q[$];
  rd_t             r_q[$];
  int unsigned     w_beat;
  longint unsigned cycle;
  logic            prev_normal;   // the previous cycle was in normal mode
  nj_axi_req_t     prev_req;
  logic            prev_aw_wait;  // AW (AR, W) presented and not taken in that cycle
  logic            prev_ar_wait;
  logic            prev_w_wait;
  logic [63:0]     wbuf_data[int unsigned];
  logic [7:0]      wbuf_strb[int unsigned];
  logic [63:0]     mem[longint unsigned];

  assign rsp_o = (drain_i && knobs_i.junk) ? junk_q : rsp_q;

  function automatic longint unsigned latency();
    if (rng.chance(knobs_i.long_pct)) return longint'(rng.urange(600, 100));
    return longint'(rng.urange(knobs_i.lat_max));
  endfunction

  function automatic nj_axi_resp_e err_resp();
    return rng.chance(50) ? AxiRespSlverr : AxiRespDecerr;
  endfunction

  function automatic logic [63:0] read_word(longint unsigned w);
    return mem.exists(w) ? mem[w] : fill_word(w);
  endfunction

  function automatic void check_port();
    if (req_i.w_valid) begin
      if ((w_q.size() == 0) || (w_q[0].taken >= cycle)) begin
        err($sformatf("%m: W beat at the bridge with no AW accepted earlier owing beats"));
      end else if (req_i.w.last != (w_beat == w_q[0].ax.len)) begin
        err($sformatf(
            "%m: WLAST %b on beat %0d of AWLEN %0d at the bridge",
            req_i.w.last,
            w_beat,
            w_q[0].ax.len
            ));
      end
    end
    if (prev_normal) begin
      if (prev_aw_wait && (!req_i.aw_valid || (req_i.aw != prev_req.aw))) begin
        err($sformatf("%m: bridge AW withdrawn or changed before its handshake"));
      end
      if (prev_ar_wait && (!req_i.ar_valid || (req_i.ar != prev_req.ar))) begin
        err($sformatf("%m: bridge AR withdrawn or changed before its handshake"));
      end
      if (prev_w_wait && (!req_i.w_valid || (req_i.w != prev_req.w))) begin
        err($sformatf("%m: bridge W withdrawn or changed before its handshake"));
      end
    end
  endfunction

  function automatic void take_w();
    automatic int unsigned base = w_q[0].ax.addr / BeatBytes;
    wbuf_data[w_beat] = req_i.w.data;
    wbuf_strb[w_beat] = req_i.w.strb;
    if (w_beat != w_q[0].ax.len) begin
      w_beat++;
      return;
    end
    if (w_q[0].resp == AxiRespOkay) begin
      for (int unsigned b = 0; b <= w_beat; b++) begin
        automatic longint unsigned w = longint'(base) + longint'(b);
        mem[w] = merge(read_word(w), wbuf_data[b], wbuf_strb[b]);
      end
    end
    b_q.push_back('{id: w_q[0].ax.id, resp: w_q[0].resp, due: cycle + latency()});
    void'(w_q.pop_front());
    wbuf_data.delete();
    wbuf_strb.delete();
    w_beat = 0;
  endfunction

  function automatic void next_b(logic b_hs);
    if (rsp_q.b_valid && !b_hs) return;
    if ((b_q.size() != 0) && (b_q[0].due <= cycle) && !rng.chance(knobs_i.gap_pct)) begin
      rsp_q.b_valid <= 1'b1;
      rsp_q.b.id <= b_q[0].id;
      rsp_q.b.resp <= b_q[0].resp;
    end else begin
      rsp_q.b_valid <= 1'b0;
      rsp_q.b <= '0;
    end
  endfunction

  function automatic void next_r(logic r_hs);
    if (rsp_q.r_valid && !r_hs) return;
    if ((r_q.size() != 0) && (r_q[0].due <= cycle) && !rng.chance(knobs_i.gap_pct)) begin
      automatic longint unsigned w = longint'(r_q[0].ax.addr / BeatBytes) +
          longint'(r_q[0].beat);
      automatic logic bad = r_q[0].err && rng.chance(40);
      rsp_q.r_valid <= 1'b1;
      rsp_q.r.id <= r_q[0].ax.id;
      rsp_q.r.resp <= bad ? err_resp() : AxiRespOkay;
      rsp_q.r.data <= bad ? rng.next64() : read_word(w);
      rsp_q.r.last <= (r_q[0].beat == r_q[0].ax.len);
    end else begin
      rsp_q.r_valid <= 1'b0;
      rsp_q.r <= '0;
    end
  endfunction

  always @(posedge clk_i) begin : proc_junk
    automatic logic [127:0] bits = {junk_rng.next64(), junk_rng.next64()};
    junk_q <= bits[$bits(nj_axi_rsp_t)-1:0];
  end

  always @(posedge clk_i or negedge rst_ni) begin : proc_sub
    if (!rst_ni) begin
      w_q.delete();
      b_q.delete();
      r_q.delete();
      wbuf_data.delete();
      wbuf_strb.delete();
      w_beat = 0;
      cycle = 0;
      prev_normal = 1'b0;
      prev_req = '0;
      prev_aw_wait = 1'b0;
      prev_ar_wait = 1'b0;
      prev_w_wait = 1'b0;
      rsp_q <= '0;
      idle_o <= 1'b1;
    end else begin
      automatic logic aw_hs = req_i.aw_valid && rsp_q.aw_ready;
      automatic logic w_hs = req_i.w_valid && rsp_q.w_ready;
      automatic logic b_hs = rsp_q.b_valid && req_i.b_ready;
      automatic logic ar_hs = req_i.ar_valid && rsp_q.ar_ready;
      automatic logic r_hs = rsp_q.r_valid && req_i.r_ready;

      if (!drain_i) check_port();
      if (w_hs && (w_q.size() != 0)) take_w();
      if (aw_hs) begin
        w_q.push_back('{ax: req_i.aw,
                      resp: rng.chance(knobs_i.err_pct) ? err_resp() : AxiRespOkay, taken: cycle
                      });
      end
      if (ar_hs) begin
        r_q.push_back('{ax: req_i.ar, beat: 0, err: rng.chance(knobs_i.err_pct),
                      due: cycle + latency()});
      end
      if (b_hs) void'(b_q.pop_front());
      if (r_hs) begin
        if (r_q[0].beat == r_q[0].ax.len) void'(r_q.pop_front());
        else r_q[0].beat++;
      end
      cycle++;
      prev_normal = !drain_i;
      prev_req = req_i;
      prev_aw_wait = req_i.aw_valid && !aw_hs;
      prev_ar_wait = req_i.ar_valid && !ar_hs;
      prev_w_wait = req_i.w_valid && !w_hs;

      rsp_q.aw_ready <= rng.chance(knobs_i.aw_pct) &&
          ((w_q.size() + b_q.size()) < int'(knobs_i.max_out));
      rsp_q.w_ready <= rng.chance(knobs_i.w_pct);
      rsp_q.ar_ready <= rng.chance(knobs_i.ar_pct) && (r_q.size() < int'(knobs_i.max_out));
      next_b(b_hs);
      next_r(r_hs);
      idle_o <= (w_q.size() == 0) && (b_q.size() == 0) && (r_q.size() == 0);
    end
  end

endmodule
