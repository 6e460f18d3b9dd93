// Test baddesc: every refusal cause from the host and from a hart, including the priority
// between causes: the launch read returns 0x8000_0000 | cause << 24, LAST_ID holds it,
// NEXT_ID does not move, nothing is accessed on AXI or TCDM and no event fires; a good
// transfer afterwards runs. REPS fields are 16 bits: 0x1_0000 reads as 0 and is refused.
// At sensor_node the sets of harts 2 to 7 read 0 after writes and refuse launches.
task automatic test_baddesc();
  desc_t bad[$];
  logic [31:0] tb = Base + TcdmBytes;
  // cause 1
  bad.push_back(desc(TcdmDst, ExtSrc, 0));
  bad.push_back(desc(TcdmDst, ExtSrc, 8, 0));
  bad.push_back(desc(TcdmDst, ExtSrc, 8, 1, 0, 0, 0));
  bad.push_back(desc(ExtDst, ExtSrc, 0));  // zero length wins over neither side in TCDM
  bad.push_back(desc(TcdmDst, ExtSrc, 8, 32'h1_0000));  // REPS1 field is 16 bits
  // cause 2
  bad.push_back(desc(tb, ExtSrc, 8));
  bad.push_back(desc(Base + 32'h8_0000, ExtSrc, 8));
  bad.push_back(desc(ExtDst, Base + 32'h8_1000, 8));
  bad.push_back(desc(ExtDst, Base + 32'hf_fff0, 4));
  // cause 3
  bad.push_back(desc(TcdmDst, TcdmSrc, 8));
  bad.push_back(desc(ExtDst, ExtSrc, 8));
  bad.push_back(desc(Base + 32'h8_0000, TcdmSrc, 8));  // both in the window: 3 before 2
  bad.push_back(desc(ExtDst, ExtSrc, 8, 1, 0, 0, 1, 0, 0));
  // cause 4
  bad.push_back(desc(tb - 4, ExtSrc, 8));
  bad.push_back(desc(TcdmDst, ExtSrc, 8, 2, 0, 32'(-(TcdmBytes)), 1, 0, 0));
  bad.push_back(desc(Base + 16, ExtSrc, 8, 1, 0, 0, 2, 0, 32'(TcdmBytes)));
  bad.push_back(desc(TcdmDst, 32'hffff_fff0, 32'h20));
  bad.push_back(desc(TcdmDst, Base - 8, 16));
  bad.push_back(desc(TcdmDst, Base - 32'h1000, 16, 2, 32'h2000, 16));
  bad.push_back(desc(TcdmDst, 32'h100, 16, 2, 32'(-32'h200), 16));
  bad.push_back(desc(32'hffff_ff00, TcdmSrc, 8, 1, 0, 0, 3, 0, 32'h80));
  bad.push_back(desc(ExtDst, TcdmSrc, 8, 2, 32'(TcdmBytes), 0));
  for (int unsigned port = 0; port <= HostSet; port += HostSet) begin
    foreach (bad[i]) begin
      logic [31:0] v;
      longint unsigned axi0 = agent.ar_count + agent.aw_count;
      longint unsigned tcdm0 = 0;
      longint unsigned tcdm1 = 0;
      xs.delete();
      acc.delete();
      for (int l = 0; l < Lanes; l++) tcdm0 += u_tcdm.grants[l];
      xs.push_back(mk(port, bad[i]));
      launch_all(1'b0);
      account();
      if (acc.size() != 0) fail($sformatf("bad descriptor %0d accepted", i));
      reg_rd(port, set_reg(port, RLastId), v);
      if (v !== xs[0].ret) fail($sformatf("LAST_ID 0x%08h, launch returned 0x%08h", v, xs[0].ret));
      reg_rd(port, RNextId, v);
      if (v[15:0] != next_seq) fail($sformatf("NEXT_ID moved to %0d on a refusal", v[15:0]));
      repeat (30) @(posedge clk);
      for (int l = 0; l < Lanes; l++) tcdm1 += u_tcdm.grants[l];
      if (agent.ar_count + agent.aw_count != axi0 || tcdm1 != tcdm0 || !idle) begin
        fail($sformatf("bad descriptor %0d accessed memory", i));
      end
      check_events("baddesc");
    end
  end
  // Sets of harts the configuration lacks hold no storage (DMA chapter, register map):
  // after writes from a hart and from the host every register reads 0, and a launch from
  // such a set is refused as zero length without a sequence number or any access.
  for (int unsigned s = NumHarts; s < HostSet; s++) begin
    logic [31:0] v;
    longint unsigned axi0 = agent.ar_count + agent.aw_count;
    for (int unsigned off = 0; off < RLaunch; off += 4) begin
      reg_wr(0, set_reg(s, 12'(off)), 32'hffff_ffff);
      reg_wr(HostSet, set_reg(s, 12'(off)), 32'h1234_5678);
    end
    for (int unsigned off = 0; off <= RLastId; off += 4) begin
      if (off == RLaunch) continue;
      reg_rd(HostSet, set_reg(s, 12'(off)), v);
      if (v != 0) fail($sformatf("absent set %0d offset 0x%02h reads 0x%08h", s, off, v));
    end
    reg_rd(0, set_reg(s, RLaunch), v);
    if (v != 32'h8100_0000) fail($sformatf("launch from absent set %0d returned 0x%08h", s, v));
    reg_rd(HostSet, set_reg(s, RLastId), v);
    if (v != 0) fail($sformatf("absent set %0d LAST_ID 0x%08h after a launch", s, v));
    reg_rd(HostSet, RNextId, v);
    if (v[15:0] != next_seq) fail($sformatf("NEXT_ID moved to %0d on an absent set", v[15:0]));
    repeat (30) @(posedge clk);
    if (agent.ar_count + agent.aw_count != axi0 || !idle) begin
      fail($sformatf("launch from absent set %0d accessed memory", s));
    end
    check_events("absent set");
  end
  begin
    xs.delete();
    xs.push_back(mk(0, desc(TcdmDst + 3, ExtSrc + 5, 100)));
    xs.push_back(mk(HostSet, desc(ExtDst + 3, TcdmSrc + 5, 100)));
    run_batch(1'b0, "after bad descriptors");
  end
endtask
