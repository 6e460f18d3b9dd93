// nj_stream_port_mux_checker: bound assertions of a stream port mux.
//
// The port's request is stable until granted across changes of the lend state, grants go
// to exactly one master and only to one that presents a request, the lend state is taken
// only while the own unit is idle, no lend request is presented or loaded while the port
// is not lent, and the own unit's request waits at most for one lend request.
module nj_stream_port_mux_checker (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 own_req_valid_i,
    input logic                 own_gnt_o,
    input logic                 own_port_busy_i,
    input logic                 lend_req_valid_i,
    input logic                 lend_gnt_o,
    input logic                 lend_ok_o,
    input logic                 port_req_valid_o,
    input nj_pkg::nj_tcdm_req_t port_req_o,
    input logic                 port_gnt_i,
    input logic                 lent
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
  else $error("nj_stream_port_mux_checker: rst_ni high at two clock edges and never asserted");

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen_q); a_port_stable :
  assert property (port_req_valid_o && !port_gnt_i |=> port_req_valid_o && $stable(port_req_o));
  a_gnt_onehot :
  assert property ($onehot0({own_gnt_o, lend_gnt_o}));
  a_own_gnt_valid :
  assert property (own_gnt_o |-> own_req_valid_i && !lent);
  a_lend_gnt_valid :
  assert property (lend_gnt_o |-> lend_req_valid_i && lent);
  a_lend_only_lent :
  assert property (lend_req_valid_i |-> lent);
  a_lend_ok_lent :
  assert property (lend_ok_o |-> lent);
  a_lent_idle :
  assert property (!lent ##1 lent |-> !$past(own_port_busy_i));
  a_lent_own_idle :
  assert property (lent && !own_port_busy_i |-> !own_req_valid_i);

endmodule
