// nj_l1_icache_checker: assertions for nj_l1_icache, attached by bind from nj_fetch_bind.
//
// Concurrent assertions: L0 request handshakes (valid held and stable until ready, ready
// only with valid), one-hot arbiter grant, s1 hit way, merge match and responding entry;
// AR stability and burst shape; R beats only for entries waiting for them; no lookup
// granted in a refill write cycle; hit and refill responses never in the same cycle; a
// miss always finds its entry; flush ack only to requesting ports after the drain.
// A scoreboard checks one response per accepted request: per port, at most one request
// per line outstanding, and every response answers an outstanding request of that port.
module nj_l1_icache_checker
  import nj_pkg::*;
#(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned NumPorts = Cfg.NumHarts,
    localparam int unsigned Ways = Cfg.L1Ways,
    localparam int unsigned Entries = Cfg.L1MissEntries
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic       [NumPorts-1:0] l0_req_valid_i,
    input nj_l1_req_t [NumPorts-1:0] l0_req_i,
    input logic       [NumPorts-1:0] l0_req_ready_o,
    input nj_l1_rsp_t [NumPorts-1:0] l0_rsp_o,
    input logic       [NumPorts-1:0] l0_flush_req_i,
    input logic       [NumPorts-1:0] l0_flush_ack_o,
    input nj_axi_req_t               axi_req_o,
    input nj_axi_rsp_t               axi_rsp_i,
    input logic       [NumPorts:0]   arb_gnt,
    input logic                      arb_gnt_valid,
    input logic       [    Ways-1:0] way_hit,
    input logic                      wr_valid,
    input logic                      rsp_hit_load,
    input logic                      mshr_rsp_valid,
    input logic                      mshr_busy,
    input logic                      s1_valid,
    input logic                      s1_miss,
    input logic       [ Entries-1:0] merge_match,
    input logic       [ Entries-1:0] free_first,
    input logic       [ Entries-1:0] is_respond,
    input logic       [ Entries-1:0] beat_take,
    input logic       [         1:0] flush_state
);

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
  else $error("nj_l1_icache_checker: rst_ni high at two clock edges and never asserted");

  localparam logic [1:0] FlushClear = 2'd2;

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen_q);

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    a_req_hold :
    assert property (l0_req_valid_i[p] && !l0_req_ready_o[p] |=> l0_req_valid_i[p]);
    a_req_stable :
    assert property (l0_req_valid_i[p] && !l0_req_ready_o[p] |=> $stable(l0_req_i[p]));
    a_ready_needs_valid :
    assert property (l0_req_ready_o[p] |-> l0_req_valid_i[p]);
    a_ack_needs_req :
    assert property (l0_flush_ack_o[p] |-> l0_flush_req_i[p]);
    a_ack_pulse :
    assert property (l0_flush_ack_o[p] |=> !l0_flush_ack_o[p]);
  end

  a_gnt_onehot :
  assert property ($onehot0(arb_gnt));
  a_gnt_valid :
  assert property (arb_gnt_valid == (|arb_gnt));
  a_way_hit_onehot :
  assert property (s1_valid |-> $onehot0(way_hit));
  a_merge_onehot :
  assert property ($onehot0(merge_match));
  a_respond_onehot :
  assert property ($onehot0(is_respond));
  a_miss_has_entry :
  assert property (s1_miss |-> (|merge_match) || (|free_first));
  a_no_lookup_in_write :
  assert property (wr_valid |-> !arb_gnt_valid);
  a_respond_s1_empty :
  assert property (mshr_rsp_valid |-> !s1_valid);
  a_one_rsp_source :
  assert property (!(rsp_hit_load && mshr_rsp_valid));
  a_clear_after_drain :
  assert property ((flush_state == FlushClear) |-> !mshr_busy && !s1_valid);
  a_ar_hold :
  assert property (axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid);
  a_ar_stable :
  assert property (axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> $stable(axi_req_o.ar));
  a_ar_shape :
  assert property (axi_req_o.ar_valid |-> (axi_req_o.ar.len == 8'd3) &&
                   (axi_req_o.ar.size == 3'd3) && (axi_req_o.ar.burst == AxiBurstIncr) &&
                   (axi_req_o.ar.addr[4:0] == 5'd0) && (32'(axi_req_o.ar.id) < Entries));
  a_r_for_entry :
  assert property (axi_rsp_i.r_valid |-> (|beat_take));
  a_beat_onehot :
  assert property ($onehot0(beat_take));
  a_no_writes :
  assert property (!axi_req_o.aw_valid && !axi_req_o.w_valid && axi_req_o.r_ready);

`ifndef SYNTHESIS
  // One response per accepted request, per port and line.
  bit outstanding[NumPorts][nj_line_addr_t];
  int unsigned bursts;

  // Sampled at the clock like the concurrent assertions; cleared while in reset, checked once
  // the reset has been seen.
  always @(posedge clk_i) begin : proc_scoreboard
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        outstanding[p].delete();
      end
      bursts = 0;
    end else if (rst_seen_q) begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (l0_rsp_o[p].valid) begin
          a_rsp_outstanding :
          assert (outstanding[p].exists(l0_rsp_o[p].addr))
          else $error("L1 response to port %0d for line %h without a request", p, l0_rsp_o[p].addr);
          outstanding[p].delete(l0_rsp_o[p].addr);
        end
        if (l0_req_valid_i[p] && l0_req_ready_o[p]) begin
          a_req_once :
          assert (!outstanding[p].exists(l0_req_i[p].addr))
          else $error("port %0d requests line %h twice", p, l0_req_i[p].addr);
          outstanding[p][l0_req_i[p].addr] = 1'b1;
        end
      end
      if (axi_req_o.ar_valid && axi_rsp_i.ar_ready) begin
        bursts = bursts + 1;
      end
      if (axi_rsp_i.r_valid && axi_req_o.r_ready && axi_rsp_i.r.last) begin
        bursts = bursts - 1;
      end
      a_bursts_bound :
      assert (bursts <= Entries)
      else $error("more refill bursts outstanding than miss entries");
    end
  end
`endif

endmodule
