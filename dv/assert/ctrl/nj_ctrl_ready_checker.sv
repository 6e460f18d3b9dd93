// nj_ctrl_ready_checker: a ready output register of the control block's ports equals the
// expression of the port's state that the port's own logic uses in its place.
//
// The AXI port's ready flops (aw, w, ar) drive only the ports and are the complements of the
// holding registers' occupancy flags; a hart port's ready flop equals its idle state. The
// checker compares each ready flop with that expression in every cycle after reset.
module nj_ctrl_ready_checker #(
    parameter int unsigned Width = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [Width-1:0] ready_q,   // the ready output registers
    input logic [Width-1:0] expected   // the state expression the port's logic uses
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
  else $error("nj_ctrl_ready_checker: rst_ni high at two clock edges and never asserted");

  a_ready_matches_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) ready_q == expected)
  else $error("nj_ctrl: ready register %b differs from the port state %b", ready_q, expected);

endmodule
