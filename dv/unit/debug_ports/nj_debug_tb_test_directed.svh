// Directed test of tb_debug_ports: every register and field of the debug chapter, each
// abstract command check, cmderr 1 (busy) with a hart that holds its acknowledge, ndmreset
// (with a command in flight), dmactive = 0. Expected constants are the specification's
// values; every read is also checked against the reference model by the DMI driver.
// Figures: the first back-to-back access that sees busy, for hart acknowledge delays 1 to 8.

task automatic test_directed();
  bit [31:0] v;
  bit [31:0] acs;
  bit [1:0] ops[];
  bit [6:0] addrs[];
  bit [31:0] datas[];
  int unsigned first_busy;
  // Power-on values, dmactive = 0.
  expect_rd(ADmstatus, 32'h000c_0c83, "dmstatus after power-on");
  expect_rd(ADmcontrol, 32'h0, "dmcontrol after power-on");
  expect_rd(AAbstractcs, 32'h0000_0002, "abstractcs after power-on");
  expect_rd(AHartinfo, 32'h0010_0000, "hartinfo");
  expect_rd(AHaltsum0, 32'h0, "haltsum0 after power-on");
  wr(AData0, 32'h1234_5678);
  expect_rd(AData0, 32'h0, "data0 written while dmactive is 0");
  // Only dmactive is taken from a write while dmactive is 0.
  wr(ADmcontrol, 32'h8001_0003);
  expect_rd(ADmcontrol, 32'h0000_0001, "dmcontrol after the activating write");
  // hartreset, ackunavail, hasel, keepalive and resethaltreq bits: no effect, read 0.
  wr(ADmcontrol, 32'h2c00_003d);
  expect_rd(ADmcontrol, 32'h0000_0001, "dmcontrol WARL 0 fields");
  expect_rd(ADmstatus, 32'h000c_0c83, "dmstatus after the WARL 0 fields");
  // hartsel: 4 writable bits of hartsello, hartselhi 0; nonexistent harts.
  wr(ADmcontrol, 32'h03ff_ffc1);
  expect_rd(ADmcontrol, 32'h000f_0001, "dmcontrol hartsel width");
  expect_rd(ADmstatus, 32'h0000_c083, "dmstatus of hart 15 (nonexistent)");
  for (int unsigned h = 0; h < 16; h++) begin
    wr(ADmcontrol, dmc(h, h >= N));
    expect_rd(ADmstatus, h < N ? 32'h000c_0c83 : 32'h0000_c083, $sformatf("dmstatus of hart %0d", h
              ));
  end
  // Have-reset acknowledge, per hart.
  wr(ADmcontrol, dmc(0, 0, 0, 1));
  expect_rd(ADmstatus, 32'h0000_0c83, "dmstatus of hart 0 after ackhavereset");
  wr(ADmcontrol, dmc(1));
  expect_rd(ADmstatus, 32'h000c_0c83, "dmstatus of hart 1 (have-reset kept)");
  wr(ADmcontrol, dmc(1, 0, 0, 1));
  // Halt both harts, haltsum0.
  halt_hart(0);
  expect_rd(ADmstatus, 32'h0000_0383, "dmstatus of halted hart 0");
  expect_rd(AHaltsum0, 32'h1, "haltsum0 with hart 0 halted");
  wr(ADmcontrol, dmc(1));
  expect_rd(ADmstatus, 32'h0000_0c83, "dmstatus of running hart 1");
  halt_hart(1);
  expect_rd(AHaltsum0, 32'h3, "haltsum0 with both harts halted");
  // resumereq together with haltreq 1: no resume.
  wr(ADmcontrol, dmc(1, 1, 1));
  repeat (20) @(posedge clk);
  expect_rd(ADmstatus, 32'h0000_0383, "hart 1 after resumereq with haltreq");
  // Access Register on hart 1 (halted); data registers.
  wr(AData1, 32'h5555_aaaa);
  expect_cmd(aar(16'h1005, 0), 0, "read x5");
  expect_rd(AData0, 32'h2000_0005, "x5 of hart 1");
  expect_rd(AData1, 32'h5555_aaaa, "data1 after a 32-bit read");
  wr(AData0, 32'h0000_dead);
  expect_cmd(aar(16'h1000, 1), 0, "write x0");
  expect_cmd(aar(16'h1000, 0), 0, "read x0");
  expect_rd(AData0, 32'h0, "x0 reads 0");
  wr(AData0, 32'hcafe_f00d);
  expect_cmd(aar(16'h1007, 1), 0, "write x7");
  wr(AData0, 32'h0);
  expect_cmd(aar(16'h1007, 0), 0, "read x7");
  expect_rd(AData0, 32'hcafe_f00d, "x7 read back");
  wr(AData0, 32'h4049_0fdb);
  expect_cmd(aar(16'h1023, 1), 0, "write f3");
  wr(AData0, 32'h0);
  expect_cmd(aar(16'h1023, 0), 0, "read f3");
  expect_rd(AData0, 32'h4049_0fdb, "f3 read back");
  expect_cmd(aar(16'h0f14, 0), 0, "read mhartid");
  expect_rd(AData0, 32'h1, "mhartid of hart 1");
  expect_cmd(aar(16'h07b0, 0), 0, "read dcsr");
  expect_rd(AData0, 32'h4000_04c3, "dcsr after a halt request (cause 3)");
  wr(AData0, 32'h0bad_cafe);
  expect_cmd(aar(16'h07b2, 1), 0, "write dscratch0");
  expect_cmd(aar(16'h07b2, 0), 0, "read dscratch0");
  expect_rd(AData0, 32'h0bad_cafe, "dscratch0 read back");
  // Checks 1 to 7 of the debug chapter.
  expect_cmd(32'h0100_0000, 2, "quick access");
  expect_cmd(32'h0220_0000, 2, "access memory");
  expect_cmd(aar(16'h1005, 0) | 32'h0080_0000, 2, "bit 23");
  expect_cmd(aar(16'h1005, 0) | 32'h0008_0000, 2, "aarpostincrement");
  expect_cmd(aar(16'h1005, 0) | 32'h0004_0000, 2, "postexec (no program buffer)");
  expect_cmd(aar(16'h1005, 0, 3'd2, 0) | 32'h0004_0000, 2, "postexec without transfer");
  expect_cmd(aar(16'h1005, 0, 3'd2, 0), 0, "transfer 0");
  expect_cmd(aar(16'h1040, 0), 3, "regno 0x1040");
  expect_cmd(aar(16'hc000, 0, 3'd4), 3, "regno 0xc000 (before the size check)");
  expect_cmd(aar(16'h1005, 0, 3'd3), 2, "64-bit GPR");
  expect_cmd(aar(16'h0300, 0, 3'd3), 2, "64-bit CSR");
  expect_cmd(aar(16'h1021, 0, 3'd3), Flen == 64 ? 0 : 2, "64-bit FPR");
  expect_cmd(aar(16'h1005, 0, 3'd4), 2, "128-bit GPR");
  expect_cmd(aar(16'h1005, 0, 3'd1), 2, "16-bit GPR");
  expect_cmd(aar(16'h07b3, 0), 3, "dscratch1 (refused by the hart)");
  expect_cmd(aar(16'h0f14, 1), 3, "write of mhartid (read only)");
  // A command is ignored while cmderr is set; cmderr is W1C per bit.
  wr(AData0, 32'h0);
  wr(ACommand, 32'h0100_0000);
  expect_cmd(aar(16'h1005, 0), 2, "read x5 with cmderr 2 set");
  expect_rd(AData0, 32'h0, "data0 after an ignored command");
  wr(ACommand, 32'h0100_0000);
  wr(AAbstractcs, 32'h100);
  expect_rd(AAbstractcs, 32'h0000_0202, "cmderr 2 after clearing bit 0");
  wr(AAbstractcs, 32'h200);
  expect_rd(AAbstractcs, 32'h0000_0002, "cmderr cleared");
  // cmderr 4: a running hart, a nonexistent hart; transfer 0 passes before check 4.
  wr(ADmcontrol, dmc(0));
  resume_hart(0);
  expect_cmd(aar(16'h1001, 0), 4, "read x1 of running hart 0");
  expect_cmd(aar(16'h1001, 0, 3'd2, 0), 0, "transfer 0 on a running hart");
  wr(ADmcontrol, dmc(9));
  expect_cmd(aar(16'h1001, 0), 4, "read x1 of nonexistent hart 9");
  // Registers the debug chapter leaves unimplemented read 0 and ignore writes; no-ops.
  wr(7'h20, 32'h0010_0073);
  expect_rd(7'h20, 32'h0, "progbuf0");
  wr(7'h18, 32'hffff_ffff);
  expect_rd(7'h18, 32'h0, "abstractauto");
  expect_rd(7'h38, 32'h0, "sbcs");
  wr(7'h38, 32'hffff_ffff);
  expect_rd(7'h38, 32'h0, "sbcs after a write");
  expect_rd(7'h39, 32'h0, "sbaddress0");
  expect_rd(7'h3c, 32'h0, "sbdata0");
  expect_rd(7'h13, 32'h0, "haltsum1");
  expect_rd(7'h1d, 32'h0, "nextdm");
  expect_rd(7'h30, 32'h0, "authdata");
  expect_rd(ACommand, 32'h0, "command reads 0");
  wr(ADmstatus, 32'hffff_ffff);
  dmi(2'd0, ADmstatus, 32'hffff_ffff, v);
  dmi(2'd3, AData0, 32'hffff_ffff, v);
  expect_rd(AData0, 32'h0, "data0 after no-op and reserved op");
  // cmderr 1: accesses while busy, with hart 1 holding its acknowledge.
  wr(ADmcontrol, dmc(1));
  wr(AData0, 32'h11);
  hold_ack[1] = 1'b1;
  wr(ACommand, aar(16'h1006, 0));
  expect_rd(AAbstractcs, 32'h0000_1002, "abstractcs while busy");
  wr(AData0, 32'h99);
  expect_rd(AAbstractcs, 32'h0000_1102, "cmderr 1 after a data0 write while busy");
  expect_rd(AData0, 32'h11, "data0 kept while busy");
  wr(AAbstractcs, 32'h700);
  wr(ACommand, aar(16'h1007, 0));
  wr(ADmcontrol, dmc(0, 1));
  expect_rd(ADmcontrol, 32'h0001_0001, "hartsel kept while busy");
  ops = '{2'd2, 2'd1, 2'd1, 2'd2};
  addrs = '{AData1, AData0, AAbstractcs, ACommand};
  datas = '{32'h77, 32'h0, 32'h0, aar(16'h1008, 0)};
  dmi_seq(ops, addrs, datas);
  repeat (20) @(posedge clk);
  hold_ack[1] = 1'b0;
  wait_idle(acs);
  if (acs != 32'h0000_0102) fail($sformatf("abstractcs 0x%08x after the held command", acs));
  expect_rd(AData0, 32'h2000_0006, "x6 read by the held command");
  expect_rd(AData1, 32'h5555_aaaa, "data1 kept while busy");
  expect_cmd(aar(16'h1005, 0), 1, "command with cmderr 1 set");
  expect_rd(AData0, 32'h2000_0006, "data0 after the ignored command");
  // ndmreset with a command in flight: cmderr 4; have-reset; halt on leaving reset.
  hold_ack[1] = 1'b1;
  wr(ACommand, aar(16'h1006, 0));
  wr(ADmcontrol, dmc(1, 1, 0, 0, 1));
  wait_idle(acs);
  if (acs != 32'h0000_0402) fail($sformatf("abstractcs 0x%08x after ndmreset", acs));
  hold_ack[1] = 1'b0;
  wr(AAbstractcs, 32'h700);
  wr(ADmcontrol, dmc(1, 1, 0, 0, 1));
  expect_rd(ADmcontrol, 32'h0001_0003, "dmcontrol with ndmreset");
  rd(ADmstatus, v);
  if ((v & 32'h010c_0f00) != 32'h010c_0c00) fail($sformatf("dmstatus 0x%08x in ndmreset", v));
  wr(ADmcontrol, dmc(1, 1, 0, 1, 0));
  poll_status(32'h0100_0300, 32'h0000_0300, "halt of hart 1 on leaving reset");
  expect_rd(ADmstatus, 32'h000c_0383, "dmstatus of hart 1 halted after ndmreset");
  wr(ADmcontrol, dmc(1, 1, 0, 1, 0));
  expect_rd(ADmstatus, 32'h0000_0383, "dmstatus after ackhavereset");
  expect_cmd(aar(16'h07b0, 0), 0, "read dcsr after reset");
  expect_rd(AData0, 32'h4000_04c3, "dcsr of a hart halted out of reset");
  // dmactive = 0 clears the module but not the hart's state.
  wr(AData0, 32'h5a5a_5a5a);
  expect_cmd(32'h0100_0000, 2, "quick access before dmactive 0");
  wr(AData0, 32'h5a5a_5a5a);
  wr(ACommand, 32'h0100_0000);
  wr(ADmcontrol, 32'h0);
  expect_rd(ADmcontrol, 32'h0, "dmcontrol after dmactive 0");
  expect_rd(AAbstractcs, 32'h0000_0002, "abstractcs after dmactive 0");
  expect_rd(AData0, 32'h0, "data0 after dmactive 0");
  expect_rd(AHaltsum0, 32'h2, "hart 1 still halted after dmactive 0");
  wr(ADmcontrol, 32'h1);
  wr(ADmcontrol, dmc(1));
  expect_rd(ADmstatus, 32'h0000_0383, "hart 1 after dmactive 0 (resume ack cleared)");
  resume_hart(1);
  // Back-to-back command and abstractcs reads: which hart acknowledge delay lets a
  // debugger's next access see busy.
  halt_hart(1);
  first_busy = 0;
  for (int unsigned d = 1; d <= 6; d++) begin
    ack_dly_min = d;
    ack_dly_max = d;
    busy_seen = 0;
    for (int r = 0; r < 6; r++) begin
      ops = '{2'd2, 2'd1, 2'd1};
      addrs = '{ACommand, AAbstractcs, AAbstractcs};
      datas = '{aar(16'h1005, 0), 32'h0, 32'h0};
      dmi_seq(ops, addrs, datas);
      wait_idle(acs);
    end
    $display($sformatf({"PERF debug_ports b2b: hart acknowledge %0d cycles after cmd_valid:",
                        " busy seen by %0d of 12 back-to-back reads"}, d, busy_seen));
    if (busy_seen != 0 && first_busy == 0) first_busy = d;
  end
  ack_dly_min = 1;
  ack_dly_max = 1;
  $display("PERF debug_ports b2b: first acknowledge delay at which busy was seen: %0d", first_busy);
  resume_hart(1);
endtask
