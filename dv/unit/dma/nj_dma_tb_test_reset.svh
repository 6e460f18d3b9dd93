// Test reset: both resets asserted while transfers of both directions are running (AXI
// bursts and TCDM requests outstanding), three times. Before each reset no staging register
// is at its reset value: a transfer launched from every present set has completed with
// interrupts enabled (IRQ_STATUS, LAST_ID and hart_irq_o set; some fail, for
// IRQ_STATUS.err), and random values other than the reset values are written into every
// writable word of all nine sets (the descriptor words and IRQ_ENABLE; writes of the
// read-only words too, which are ignored) and read back: a present set holds them within
// its field widths, an absent set reads 0. The sets the running transfers were launched from
// are written again once their launch reads have returned. After the reset every register
// is at its reset value (check_reset_state), idle_o is high, nothing is outstanding, and a
// new batch runs normally. The destinations of the interrupted transfers are left unknown.

localparam logic [31:0] ResetErrDst = ExtDst + 32'h0200_0000;  // SLVERR on B

logic [31:0] reset_set_want[9][14];  // expected value of each staging word, by offset / 4
int unsigned reset_sets_running;  // sets being written again under traffic

// Random values into the descriptor words and IRQ_ENABLE of set s through port, none of them
// the register's reset value within its field (REPS never 0 or 1, IRQ_ENABLE never 0); the
// read-only words are written too and must not change.
task automatic reset_fill_set(int unsigned port, int unsigned s);
  for (int unsigned off = 0; off <= RLastId; off += 4) begin
    logic [31:0] v;
    logic [31:0] m;
    if (off == RIrqClr) continue;
    m = stage_field_mask(12'(off));
    do v = $urandom; while ((v & m) == 32'h0 || (v & m) == stage_reset_value(12'(off)));
    // Hart 0's completion interrupt enabled: its level is high when the reset comes.
    if (off == RIrqEn && s == 0) v[0] = 1'b1;
    reg_wr(port, set_reg(s, 12'(off)), v);
    if (off > RIrqEn) continue;
    reset_set_want[s][off/4] = set_present(s) ? (v & m) : 32'h0;
    if (off == RIrqEn && set_present(s)) set_irq_en[s] = v[1:0];
  end
endtask

// Every register of set s but LAUNCH, read through port, against the values written, the
// expected interrupt events and the last launch result; absent sets read 0.
task automatic reset_check_set(int unsigned port, int unsigned s, string what);
  for (int unsigned off = 0; off <= RLastId; off += 4) begin
    logic [31:0] v;
    logic [31:0] want;
    if (off == RLaunch) continue;
    if (!set_present(s) || off == RIrqClr) want = 32'h0;
    else if (off == RIrqSt) want = 32'(set_irq_want[s]);
    else want = reset_set_want[s][off/4];
    reg_rd(port, set_reg(s, 12'(off)), v);
    if (v !== want) begin
      fail($sformatf(
           "%s: set %0d %s 0x%08h, expected 0x%08h", what, s, stage_reg_name(12'(off)), v, want));
    end
  end
endtask

// One transfer from every present set, each set's IRQ_ENABLE random and not zero; the
// transfers of a third of the sets fail (B error, cause 7). Leaves IRQ_STATUS.done set in
// every present set, LAST_ID at each launch's result and the hart interrupt levels high
// where enabled.
task automatic reset_irq_batch(int unsigned r);
  xs.delete();
  acc.delete();
  for (int unsigned s = 0; s <= HostSet; s++) begin
    logic [31:0] en;
    logic [31:0] dst;
    if (!set_present(s)) continue;
    en = $urandom_range(3, 1);
    reg_wr(rand_port(), set_reg(s, RIrqEn), en);
    set_irq_en[s] = en[1:0];
    dst = ((s + r) % 3 == 0) ? ResetErrDst : ExtDst + 32'h0100_0000;
    dst += 32'h1000 * (r * 9 + s) + $urandom_range(B - 1);
    xs.push_back(mk(s, desc(dst, TcdmSrc + 64 * s + $urandom_range(63), $urandom_range(300, 1))));
  end
  run_batch(1'b1, $sformatf("interrupts before reset %0d", r));
  foreach (xs[i]) reset_set_want[xs[i].port][RLastId/4] = xs[i].ret;
endtask

task automatic test_reset();
  add_range(ResetErrDst, ResetErrDst + 32'h00ff_ffff, 2'b10);
  for (int unsigned r = 0; r < 3; r++) begin
    int unsigned len = TcdmBytes / 16;
    reset_irq_batch(r);
    for (int unsigned s = 0; s <= HostSet; s++) reset_fill_set(rand_port(), s);
    for (int unsigned s = 0; s <= HostSet; s++) begin
      reset_check_set(rand_port(), s, $sformatf("before reset %0d", r));
    end
    repeat (5) @(posedge clk);
    check_irqs();
    xs.delete();
    acc.delete();
    xs.push_back(mk(HostSet, desc(TcdmDst + r, ExtSrc + 32'h1000 * r + 1, len)));
    xs.push_back(mk(0, desc(ExtDst + 32'h10000 * r + 3, TcdmSrc + 7, len)));
    xs.push_back(mk(NumHarts - 1, desc(TcdmDst + len + 128, ExtSrc + 32'h8000 + 5, len, 2, 0, 64)));
    launch_all(1'b1);
    foreach (xs[i]) xs[i].abort_ok = 1'b1;
    account();
    foreach (xs[i]) reset_set_want[xs[i].port][RLastId/4] = xs[i].ret;
    // The launches staged their own sets: write those again (allowed once the launch read has
    // returned), each through its own port while the transfers run.
    reset_sets_running = xs.size();
    foreach (xs[i]) begin
      automatic int unsigned p = xs[i].port;
      fork
        begin
          reset_fill_set(p, p);
          reset_check_set(p, p, $sformatf("under traffic before reset %0d", r));
          reset_sets_running--;
        end
      join_none
    end
    wait (reset_sets_running == 0);
    repeat ($urandom_range(100, 10)) @(posedge clk);
    if (idle || done_pulses >= want_done) fail($sformatf("reset %0d: no transfer running", r));
    if (!hart_irq[0]) fail($sformatf("reset %0d: hart_irq_o[0] low before the reset", r));
    $display("reset %0d: %0d of %0d transfers complete, %0d AXI bursts outstanding", r,
             done_pulses, want_done, agent.busy());
    reset_dut(5 + $urandom_range(10));
    repeat (5) @(posedge clk);
    if (agent.busy() != 0) fail("AXI bursts outstanding after reset");
    check_reset_state();
    xs.delete();
    xs.push_back(mk(rand_port(), desc(TcdmDst + 3 * len, ExtSrc + 32'h9000, 500, 2, 600, 520)));
    xs.push_back(mk(rand_port(), desc(ExtDst + 32'h40000 + 32'h1000 * r, TcdmSrc + 33, 700)));
    run_batch(1'b1, $sformatf("after reset %0d", r));
  end
endtask
