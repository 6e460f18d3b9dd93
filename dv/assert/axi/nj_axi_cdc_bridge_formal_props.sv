// nj_axi_cdc_bridge_formal_props: proved handshake and reset properties of the faces of
// nj_axi_cdc_bridge (bound from nj_axi_formal_bind in simulation, instantiated by the
// proof harness in dv/formal beside one nj_cdc_fifo_formal_props per channel).
//
// On the manager face (destination clock) AW, W and AR, on the subordinate face (source
// clock) B and R: a valid that was high without ready at a clock edge of its face is still
// high with the same payload until the next edge (AXI4 handshake process: valid held until
// ready, payload stable), and every valid the bridge drives is low while its face's reset
// is asserted. Per channel a register on the face's clock holds "presented, not taken" and
// the payload of that edge. Under FORMAL the properties are immediate assertions, checked
// in every step of the two-clock model, so the payload (read from the FIFO storage, which
// the other clock writes) must also hold between edges; otherwise concurrent assertions
// on the clock of the face. Channels selects the channels checked (bits AW, W, AR, B, R
// from 0; all by default, as bound in simulation), so that a proof can take a few.
module nj_axi_cdc_bridge_formal_props #(
    parameter logic [4:0] Channels = 5'b11111
) (
    // source domain: subordinate face
    input logic                src_clk_i,
    input logic                src_rst_ni,
    input nj_pkg::nj_axi_req_t src_req_i,
    input nj_pkg::nj_axi_rsp_t src_rsp_i,
    // destination domain: manager face
    input logic                dst_clk_i,
    input logic                dst_rst_ni,
    input nj_pkg::nj_axi_req_t dst_req_i,
    input nj_pkg::nj_axi_rsp_t dst_rsp_i
);

  import nj_pkg::*;

  // Reset seen, as in nj_cdc_fifo_formal_props: the properties hold once the checker has
  // seen its reset asserted; a reset never seen asserted while its clock runs fails.
`ifdef FORMAL
  logic src_rst_seen_q;
  logic dst_rst_seen_q;
  assign src_rst_seen_q = 1'b1;
  assign dst_rst_seen_q = 1'b1;
`else
  logic src_rst_seen_q;
  logic dst_rst_seen_q;
  initial src_rst_seen_q = 1'b0;
  initial dst_rst_seen_q = 1'b0;
  always @(posedge src_clk_i or negedge src_rst_ni) begin : proc_src_rst_seen
    if (!src_rst_ni) src_rst_seen_q <= 1'b1;
  end
  always @(posedge dst_clk_i or negedge dst_rst_ni) begin : proc_dst_rst_seen
    if (!dst_rst_ni) dst_rst_seen_q <= 1'b1;
  end
  a_src_rst_seen :
  assert property (@(posedge src_clk_i) disable iff (1'b0)
      src_rst_ni && !src_rst_seen_q |=> !src_rst_ni || src_rst_seen_q)
  else $error("nj_axi_cdc_bridge_formal_props: src_rst_ni high at two edges, never asserted");
  a_dst_rst_seen :
  assert property (@(posedge dst_clk_i) disable iff (1'b0)
      dst_rst_ni && !dst_rst_seen_q |=> !dst_rst_ni || dst_rst_seen_q)
  else $error("nj_axi_cdc_bridge_formal_props: dst_rst_ni high at two edges, never asserted");
`endif

  localparam int unsigned ChAw = 0;
  localparam int unsigned ChW = 1;
  localparam int unsigned ChAr = 2;
  localparam int unsigned ChB = 3;
  localparam int unsigned ChR = 4;

  logic both_rst_n;

  assign both_rst_n = src_rst_ni && dst_rst_ni;

  // ---------------------------------------------------------------------------------------
  // Presented and not taken at the last edge of the face, with that edge's payload
  // ---------------------------------------------------------------------------------------
  logic       aw_wait_q;
  logic       w_wait_q;
  logic       ar_wait_q;
  logic       b_wait_q;
  logic       r_wait_q;
  logic       aw_wait;
  logic       w_wait;
  logic       ar_wait;
  logic       b_wait;
  logic       r_wait;
  nj_axi_ax_t aw_q;
  nj_axi_w_t  w_q;
  nj_axi_ax_t ar_q;
  nj_axi_b_t  b_q;
  nj_axi_r_t  r_q;

  assign aw_wait = Channels[ChAw] && dst_req_i.aw_valid && !dst_rsp_i.aw_ready;
  assign w_wait = Channels[ChW] && dst_req_i.w_valid && !dst_rsp_i.w_ready;
  assign ar_wait = Channels[ChAr] && dst_req_i.ar_valid && !dst_rsp_i.ar_ready;
  assign b_wait = Channels[ChB] && src_rsp_i.b_valid && !src_req_i.b_ready;
  assign r_wait = Channels[ChR] && src_rsp_i.r_valid && !src_req_i.r_ready;

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin : proc_dst_wait
    if (!dst_rst_ni) begin
      aw_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
      ar_wait_q <= 1'b0;
    end else begin
      aw_wait_q <= aw_wait;
      w_wait_q  <= w_wait;
      ar_wait_q <= ar_wait;
    end
  end

  always_ff @(posedge dst_clk_i) begin : proc_dst_payload
    if (aw_wait) aw_q <= dst_req_i.aw;
    if (w_wait) w_q <= dst_req_i.w;
    if (ar_wait) ar_q <= dst_req_i.ar;
  end

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin : proc_src_wait
    if (!src_rst_ni) begin
      b_wait_q <= 1'b0;
      r_wait_q <= 1'b0;
    end else begin
      b_wait_q <= b_wait;
      r_wait_q <= r_wait;
    end
  end

  always_ff @(posedge src_clk_i) begin : proc_src_payload
    if (b_wait) b_q <= src_rsp_i.b;
    if (r_wait) r_q <= src_rsp_i.r;
  end

`ifdef FORMAL
  always_comb begin : proc_assert
    if (both_rst_n) begin
      if (aw_wait_q) assert (dst_req_i.aw_valid && (dst_req_i.aw == aw_q));
      if (w_wait_q) assert (dst_req_i.w_valid && (dst_req_i.w == w_q));
      if (ar_wait_q) assert (dst_req_i.ar_valid && (dst_req_i.ar == ar_q));
      if (b_wait_q) assert (src_rsp_i.b_valid && (src_rsp_i.b == b_q));
      if (r_wait_q) assert (src_rsp_i.r_valid && (src_rsp_i.r == r_q));
    end
    if (!dst_rst_ni) begin
      if (Channels[ChAw]) assert (!dst_req_i.aw_valid);
      if (Channels[ChW]) assert (!dst_req_i.w_valid);
      if (Channels[ChAr]) assert (!dst_req_i.ar_valid);
    end
    if (!src_rst_ni) begin
      if (Channels[ChB]) assert (!src_rsp_i.b_valid);
      if (Channels[ChR]) assert (!src_rsp_i.r_valid);
    end
  end

  always_comb begin : proc_cover
    if (both_rst_n) begin
      cover (aw_wait_q || w_wait_q || ar_wait_q);
      cover (b_wait_q || r_wait_q);
    end
  end
`else
  a_aw_held :
  assert property (@(posedge dst_clk_i)
      disable iff (!both_rst_n || !src_rst_seen_q || !dst_rst_seen_q)
    aw_wait |=> dst_req_i.aw_valid && (dst_req_i.aw == aw_q))
  else $error("cdc bridge: AW dropped or changed before ready on the manager face");

  a_w_held :
  assert property (@(posedge dst_clk_i)
      disable iff (!both_rst_n || !src_rst_seen_q || !dst_rst_seen_q)
    w_wait |=> dst_req_i.w_valid && (dst_req_i.w == w_q))
  else $error("cdc bridge: W dropped or changed before ready on the manager face");

  a_ar_held :
  assert property (@(posedge dst_clk_i)
      disable iff (!both_rst_n || !src_rst_seen_q || !dst_rst_seen_q)
    ar_wait |=> dst_req_i.ar_valid && (dst_req_i.ar == ar_q))
  else $error("cdc bridge: AR dropped or changed before ready on the manager face");

  a_b_held :
  assert property (@(posedge src_clk_i)
      disable iff (!both_rst_n || !src_rst_seen_q || !dst_rst_seen_q)
    b_wait |=> src_rsp_i.b_valid && (src_rsp_i.b == b_q))
  else $error("cdc bridge: B dropped or changed before ready on the subordinate face");

  a_r_held :
  assert property (@(posedge src_clk_i)
      disable iff (!both_rst_n || !src_rst_seen_q || !dst_rst_seen_q)
    r_wait |=> src_rsp_i.r_valid && (src_rsp_i.r == r_q))
  else $error("cdc bridge: R dropped or changed before ready on the subordinate face");

  a_dst_reset_idle :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_seen_q)
    !dst_rst_ni |-> !dst_req_i.aw_valid && !dst_req_i.w_valid && !dst_req_i.ar_valid)
  else $error("cdc bridge: AW, W or AR valid during the manager face's reset");

  a_src_reset_idle :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_seen_q)
    !src_rst_ni |-> !src_rsp_i.b_valid && !src_rsp_i.r_valid)
  else $error("cdc bridge: B or R valid during the subordinate face's reset");
`endif

endmodule
