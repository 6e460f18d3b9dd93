// nj_l0_checker: concurrent assertions for nj_l0, attached by bind from nj_fetch_bind.
//
// Checks the L1 request handshake (valid held, payload stable until ready), the one-hot
// selects (hit entry, response match, allocation victim, queued request), that no line is
// held by two entries, that every L1 response answers a Requested entry, that a hit is only
// answered to a valid fetch, that an answer without a Valid entry is the forward of the
// arriving response, and the flush handshake with the core and the L1.
module nj_l0_checker
  import nj_pkg::*;
#(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned Lines = Cfg.L0Lines
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input nj_fetch_req_t                        fetch_req_i,
    input nj_fetch_rsp_t                        fetch_rsp_o,
    input logic                                 flush_i,
    input logic                                 flush_done_o,
    input logic                                 l1_req_valid_o,
    input nj_l1_req_t                           l1_req_o,
    input logic                                 l1_req_ready_i,
    input nj_l1_rsp_t                           l1_rsp_i,
    input logic                                 l1_flush_req_o,
    input logic                                 l1_flush_ack_i,
    input logic          [Lines-1:0]            cur_match,
    input logic          [Lines-1:0]            rsp_match,
    input logic          [Lines-1:0]            alloc_sel,
    input logic          [Lines-1:0]            queued_sel,
    input logic          [Lines-1:0]            lru_victim,
    input logic          [Lines-1:0][1:0]       entry_state,
    input nj_line_addr_t [Lines-1:0]            entry_line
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
  else $error("nj_l0_checker: rst_ni high at two clock edges and never asserted");

  localparam logic [1:0] StateInvalid = 2'd0;
  localparam logic [1:0] StateValid = 2'd3;

  // A fetch answered without a Valid entry of its line is the forward of the L1 response
  // arriving in this cycle for that line, with the response's word and error bit.
  logic       cur_valid;
  logic [2:0] fetch_word;

  assign fetch_word = fetch_req_i.addr[4:2];

  always_comb begin : proc_cur_valid
    cur_valid = 1'b0;
    for (int unsigned e = 0; e < Lines; e++) begin
      cur_valid = cur_valid || (cur_match[e] && (entry_state[e] == StateValid));
    end
  end

  // Two entries that are not Invalid never hold the same line.
  logic line_twice;

  always_comb begin : proc_line_twice
    line_twice = 1'b0;
    for (int unsigned a = 0; a < Lines; a++) begin
      for (int unsigned b = a + 1; b < Lines; b++) begin
        if ((entry_state[a] != StateInvalid) && (entry_state[b] != StateInvalid) &&
            (entry_line[a] == entry_line[b])) begin
          line_twice = 1'b1;
        end
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen_q); a_req_hold :
  assert property (l1_req_valid_o && !l1_req_ready_i |=> l1_req_valid_o);
  a_req_stable :
  assert property (l1_req_valid_o && !l1_req_ready_i |=> $stable(l1_req_o));
  a_rsp_has_entry :
  assert property (l1_rsp_i.valid |-> (|rsp_match));
  a_rsp_match_onehot :
  assert property ($onehot0(rsp_match));
  a_cur_match_onehot :
  assert property ($onehot0(cur_match));
  a_alloc_onehot :
  assert property ($onehot0(alloc_sel));
  a_queued_onehot :
  assert property ($onehot0(queued_sel));
  a_victim_onehot :
  assert property ($onehot0(lru_victim));
  a_line_once :
  assert property (!line_twice);
  a_hit_needs_fetch :
  assert property (fetch_rsp_o.valid |-> fetch_req_i.valid);
  a_forward_is_response :
  assert property (fetch_rsp_o.valid && !cur_valid |-> l1_rsp_i.valid &&
                   (l1_rsp_i.addr == fetch_req_i.addr[XLen-1:5]) &&
                   (fetch_rsp_o.instr == l1_rsp_i.data[32*fetch_word+:32]) &&
                   (fetch_rsp_o.err == l1_rsp_i.err));
  a_flush_held :
  assert property (flush_i && !flush_done_o |=> flush_i);
  a_flush_done_pulse :
  assert property (flush_done_o |=> !flush_done_o);
  a_flush_done_needs_flush :
  assert property (flush_done_o |-> flush_i);
  a_l1_flush_held :
  assert property (l1_flush_req_o && !l1_flush_ack_i |=> l1_flush_req_o);
  a_l1_flush_drops :
  assert property (l1_flush_ack_i |=> !l1_flush_req_o);
  a_l1_ack_needs_req :
  assert property (l1_flush_ack_i |-> l1_flush_req_o);
  a_no_req_in_l1_flush :
  assert property (l1_flush_req_o |-> !l1_req_valid_o);

endmodule
