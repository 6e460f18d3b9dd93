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

  a_ready_matches_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q == expected)
  else $error("nj_ctrl: ready register %b differs from the port state %b", ready_q, expected);

endmodule
