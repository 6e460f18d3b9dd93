// Sticky cmderr test of tb_debug_ports: a busy error (cmderr 1) during a command that then
// ends in an error of its own. "RISC-V External Debug Support" 1.0, abstractcs.cmderr: the
// bits remain set until cleared by writing 1 to them, so cmderr stays 1 when the command is
// refused by the hart (would be 3) or ends by ndmreset (would be 4).

task automatic test_sticky();
  bit [31:0] acs;
  wr(ADmcontrol, 32'h1);
  halt_hart(1);
  // Refused by the hart after a busy error.
  hold_ack[1] = 1'b1;
  wr(ACommand, aar(16'h07b3, 0));
  wr(AData0, 32'h1);
  hold_ack[1] = 1'b0;
  wait_idle(acs);
  if (acs[10:8] != 3'd1) fail($sformatf("cmderr %0d after refusal with busy error", acs[10:8]));
  wr(AAbstractcs, 32'h700);
  // Ended by ndmreset after a busy error.
  hold_ack[1] = 1'b1;
  wr(ACommand, aar(16'h1005, 0));
  wr(AData0, 32'h1);
  wr(ADmcontrol, dmc(1, 1, 0, 0, 1));
  wait_idle(acs);
  if (acs[10:8] != 3'd1) fail($sformatf("cmderr %0d after ndmreset with busy error", acs[10:8]));
  hold_ack[1] = 1'b0;
  wr(ADmcontrol, dmc(1, 1, 0, 0, 0));
  poll_status(32'h0100_0300, 32'h0000_0300, "halt of hart 1 on leaving reset");
endtask
