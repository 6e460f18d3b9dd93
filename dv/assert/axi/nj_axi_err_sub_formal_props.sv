// nj_axi_err_sub_formal_props: proved properties of nj_axi_err_sub, the interconnect's
// decode-error subordinate (bound from nj_axi_formal_bind; the proof harness is
// dv/formal/nj_axi_err_sub_formal.sv).
//
// B and R valid held until ready with a stable payload; every B and R beat DECERR; W taken
// only while an AW is held and its B is not pending; one B per AW, only after the W beat
// with last, with the AW's ID; len + 1 R beats per AR with its ID, data 0, last exactly on
// the final beat, and no R without an accepted AR. Manager rules (assumed under FORMAL,
// asserted in simulation): AW, W and AR held until ready with a stable payload, and the W
// burst of each AW ends with last on beat len + 1. Lemmas relate the subordinate's state
// to the shadow state of its port.
module nj_axi_err_sub_formal_props (
    input logic                clk_i,
    input logic                rst_ni,
    input nj_pkg::nj_axi_req_t axi_req_i,
    input nj_pkg::nj_axi_rsp_t axi_rsp_i,
    // internal state, for the lemmas that make the proof inductive
    input logic                wr_busy_i,
    input logic                b_valid_i,
    input logic                rd_busy_i,
    input logic          [7:0] rd_left_i,
    input logic                rd_last_i
);

  import nj_pkg::*;

`ifdef FORMAL
  logic rst_seen_q;
  assign rst_seen_q = 1'b1;
`else
  // Reset seen: the properties hold once the checker has seen its reset asserted (see
  // nj_axi_err_sub_checker); a reset never seen while the clock runs fails.
  logic rst_seen_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  a_rst_seen :
  assert property (@(posedge clk_i) disable iff (1'b0)
      rst_ni && !rst_seen_q |=> !rst_ni || rst_seen_q)
  else $error("nj_axi_err_sub_formal_props: rst_ni high at two clock edges, never low");
`endif

  typedef logic [AxiIdWidth-1:0] id_t;

  logic aw_hs, w_hs, b_hs, ar_hs, r_hs;
  assign aw_hs = axi_req_i.aw_valid && axi_rsp_i.aw_ready;
  assign w_hs  = axi_req_i.w_valid && axi_rsp_i.w_ready;
  assign b_hs  = axi_rsp_i.b_valid && axi_req_i.b_ready;
  assign ar_hs = axi_req_i.ar_valid && axi_rsp_i.ar_ready;
  assign r_hs  = axi_rsp_i.r_valid && axi_req_i.r_ready;

  // Shadow state: writes accepted and not answered, W bursts completed and not answered,
  // reads accepted and not completed, with the IDs, lengths and beat counts.
  logic [1:0] aw_out_q, w_done_q, ar_out_q;
  id_t aw_id_q, ar_id_q;
  logic [7:0] aw_len_q, ar_len_q, w_cnt_q, r_cnt_q;
  // Hold state of every channel (valid and not ready at the last edge).
  logic aw_hold_q, w_hold_q, ar_hold_q, b_hold_q, r_hold_q;
  nj_axi_ax_t aw_q, ar_q;
  nj_axi_w_t w_q;
  nj_axi_b_t b_q;
  nj_axi_r_t r_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_shadow
    if (!rst_ni) begin
      aw_out_q  <= '0;
      w_done_q  <= '0;
      ar_out_q  <= '0;
      w_cnt_q   <= '0;
      r_cnt_q   <= '0;
      aw_hold_q <= 1'b0;
      w_hold_q  <= 1'b0;
      ar_hold_q <= 1'b0;
      b_hold_q  <= 1'b0;
      r_hold_q  <= 1'b0;
    end else begin
      aw_out_q  <= aw_out_q + 2'(aw_hs) - 2'(b_hs);
      w_done_q  <= w_done_q + 2'(w_hs && axi_req_i.w.last) - 2'(b_hs);
      ar_out_q  <= ar_out_q + 2'(ar_hs) - 2'(r_hs && axi_rsp_i.r.last);
      if (w_hs) w_cnt_q <= axi_req_i.w.last ? 8'd0 : w_cnt_q + 8'd1;
      if (r_hs) r_cnt_q <= axi_rsp_i.r.last ? 8'd0 : r_cnt_q + 8'd1;
      aw_hold_q <= axi_req_i.aw_valid && !axi_rsp_i.aw_ready;
      w_hold_q  <= axi_req_i.w_valid && !axi_rsp_i.w_ready;
      ar_hold_q <= axi_req_i.ar_valid && !axi_rsp_i.ar_ready;
      b_hold_q  <= axi_rsp_i.b_valid && !axi_req_i.b_ready;
      r_hold_q  <= axi_rsp_i.r_valid && !axi_req_i.r_ready;
    end
  end

  always_ff @(posedge clk_i) begin : proc_shadow_data
    if (aw_hs) begin
      aw_id_q  <= axi_req_i.aw.id;
      aw_len_q <= axi_req_i.aw.len;
    end
    if (ar_hs) begin
      ar_id_q  <= axi_req_i.ar.id;
      ar_len_q <= axi_req_i.ar.len;
    end
    aw_q <= axi_req_i.aw;
    w_q  <= axi_req_i.w;
    ar_q <= axi_req_i.ar;
    b_q  <= axi_rsp_i.b;
    r_q  <= axi_rsp_i.r;
  end

  logic mgr_ok, w_len_ok, b_stable, r_stable, w_take_ok, b_ok, r_ok, counts_ok;

  assign mgr_ok = (!aw_hold_q || (axi_req_i.aw_valid && (axi_req_i.aw == aw_q))) &&
      (!w_hold_q || (axi_req_i.w_valid && (axi_req_i.w == w_q))) &&
      (!ar_hold_q || (axi_req_i.ar_valid && (axi_req_i.ar == ar_q)));
  // The W burst of the held AW has len + 1 beats.
  assign w_len_ok = !w_hs || (axi_req_i.w.last == (w_cnt_q == aw_len_q));
  assign b_stable = !b_hold_q || (axi_rsp_i.b_valid && (axi_rsp_i.b == b_q));
  assign r_stable = !r_hold_q || (axi_rsp_i.r_valid && (axi_rsp_i.r == r_q));
  assign w_take_ok = !axi_rsp_i.w_ready || ((aw_out_q == 2'd1) && (w_done_q == 2'd0));
  assign b_ok = !axi_rsp_i.b_valid || ((aw_out_q == 2'd1) && (w_done_q == 2'd1) &&
      (axi_rsp_i.b.id == aw_id_q) && (axi_rsp_i.b.resp == AxiRespDecerr));
  assign r_ok = !axi_rsp_i.r_valid || ((ar_out_q == 2'd1) && (axi_rsp_i.r.id == ar_id_q) &&
      (axi_rsp_i.r.resp == AxiRespDecerr) && (axi_rsp_i.r.data == '0) &&
      (axi_rsp_i.r.last == (r_cnt_q == ar_len_q)) && (r_cnt_q <= ar_len_q));
  assign counts_ok = (aw_out_q <= 2'd1) && (w_done_q <= aw_out_q) && (ar_out_q <= 2'd1) &&
      ((ar_out_q == 2'd1) || (r_cnt_q == 8'd0)) && ((w_cnt_q == 8'd0) || (aw_out_q == 2'd1)) &&
      ((w_cnt_q == 8'd0) || (w_done_q == 2'd0));

  // Lemmas: the subordinate's state is the shadow state (beats left after the current one).
  logic lemma_ok;
  assign lemma_ok = (wr_busy_i == (aw_out_q == 2'd1)) && (b_valid_i == (w_done_q == 2'd1)) &&
      (rd_busy_i == (ar_out_q == 2'd1)) &&
      (!rd_busy_i || ((rd_left_i == ar_len_q - r_cnt_q) && (rd_last_i == (rd_left_i == 8'd0)) &&
                    (r_cnt_q <= ar_len_q)));

`ifdef FORMAL
  always_comb begin : proc_formal
    if (rst_ni) begin
      assume (mgr_ok);
      assume (w_len_ok);
      assert (b_stable);
      assert (r_stable);
      assert (w_take_ok);
      assert (b_ok);
      assert (r_ok);
      assert (counts_ok);
      assert (lemma_ok);
      cover (r_hs && axi_rsp_i.r.last && (ar_len_q == 8'd3));
      cover (b_hs && (aw_len_q == 8'd2));
    end
  end
`else
  a_mgr_rules :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) mgr_ok && w_len_ok)
  else $error("axi_err_sub: manager request unstable or W burst not len + 1 beats");
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) b_stable)
  else $error("axi_err_sub: B dropped or changed before ready");
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) r_stable)
  else $error("axi_err_sub: R dropped or changed before ready");
  a_w_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) w_take_ok)
  else $error("axi_err_sub: W ready without a held AW or with its B pending");
  a_b :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) b_ok)
  else $error("axi_err_sub: B not one DECERR per AW after its W burst, with its ID");
  a_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) r_ok)
  else $error("axi_err_sub: R not len + 1 DECERR beats with the AR's ID");
  a_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) counts_ok)
  else $error("axi_err_sub: more than one write or read held");
  a_lemma :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) lemma_ok)
  else $error("axi_err_sub: state differs from the shadow of its port");
`endif

endmodule
