// nj_core_debug_checker: concurrent assertions on the core's Debug Mode unit: the hart side
// of the abstract command handshake (acknowledge only for a command, held until the
// command falls), accesses only while halted, entry and resume exclusive. Attached by
// bind (nj_debug_bind.sv); no effect on the design.
module nj_core_debug_checker (
    input logic clk_i,
    input logic rst_ni,
    input logic cmd_valid_i,
    input logic cmd_ack_i,
    input logic halted_i,
    input logic enter_i,
    input logic resume_i,
    input logic fp_req_valid_i,
    input logic gpr_we_i,
    input logic csr_we_i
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
  else $error("nj_core_debug_checker: rst_ni high at two clock edges and never asserted");

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni || !rst_seen_q); a_ack_after_cmd :
  assert property ($rose(cmd_ack_i) |-> $past(cmd_valid_i))
  else $error("nj_core_debug: acknowledge without a command");

  a_ack_hold :
  assert property (cmd_ack_i && cmd_valid_i |=> cmd_ack_i)
  else $error("nj_core_debug: acknowledge dropped while the command is valid");

  a_access_halted :
  assert property ((fp_req_valid_i || gpr_we_i || csr_we_i) |-> halted_i)
  else $error("nj_core_debug: register access while running");

  a_enter_running :
  assert property (enter_i |-> !halted_i && !resume_i)
  else $error("nj_core_debug: Debug Mode entry while halted");

  a_resume_halted :
  assert property (resume_i |-> halted_i)
  else $error("nj_core_debug: resume while running");

endmodule
