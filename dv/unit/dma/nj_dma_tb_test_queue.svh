// Test queue: every hart port and the host launch six transfers each at once, so the queue
// fills and launches wait (the bench checks that at most DmaQueueDepth transfers are in
// flight); first with launch_stop_i high, which must hold every launch (no launch read
// returns, nothing runs) until it falls. Per-set interrupt enables are set on half of the
// sets: IRQ_STATUS, the hart_irq_o levels and IRQ_CLEAR are checked afterwards.

task automatic test_queue();
  logic [31:0] tbump = 0;
  logic [31:0] ebump = 0;
  longint unsigned ar0;
  xs.delete();
  acc.delete();
  for (int unsigned s = 0; s < NumHarts; s += 2) begin
    set_irq_en[s] = 2'b11;
    reg_wr(HostSet, set_reg(s, RIrqEn), 32'h3);
  end
  for (int unsigned p = 0; p <= HostSet; p++) begin
    if (p >= NumHarts && p != HostSet) continue;
    for (int unsigned k = 0; k < 6; k++) begin
      desc_t d;
      int unsigned len;
      len = $urandom_range(6 * B, 1);
      if ((p + k) % 2) begin
        d = desc(TcdmDst + tbump + $urandom_range(B - 1), ExtSrc + 32'h1000 * (p * 8 + k), len);
        tbump += len + 2 * B;
      end else begin
        d = desc(ExtDst + ebump + $urandom_range(B - 1), TcdmSrc + $urandom_range(TcdmBytes / 4), len);
        ebump += len + 2 * B;
      end
      xs.push_back(mk(p, d));
    end
  end
  // In-flight bound (checked in tb_dma while watch_inflight is set).
  launches_returned = 0;
  watch_inflight = 1'b1;
  launch_stop = 1'b1;
  ar0 = agent.ar_count + agent.aw_count;
  queue_launching = 1'b1;
  fork
    begin
      launch_all(1'b1);
      queue_launching = 1'b0;
    end
  join_none
  repeat (300) @(posedge clk);
  foreach (xs[i]) if (xs[i].ret !== '0) fail("a launch returned while launch_stop_i was high");
  if (!idle || evt_busy || agent.ar_count + agent.aw_count != ar0) begin
    fail("a transfer started while launch_stop_i was high");
  end
  @(negedge clk);
  launch_stop = 1'b0;
  wait (!queue_launching);
  watch_inflight = 1'b0;
  account();
  wait_done();
  repeat (20) @(posedge clk);
  check_status();
  check_irqs();
  compare_memories("queue");
  check_events("queue");
  // IRQ_CLEAR: the levels fall.
  for (int unsigned s = 0; s < 9; s++) begin
    if (s >= NumHarts && s != HostSet) continue;
    reg_wr(HostSet, set_reg(s, RIrqClr), 32'h3);
    set_irq_want[s] = 2'b00;
  end
  repeat (5) @(posedge clk);
  check_irqs();
  if (hart_irq != '0) fail("hart_irq_o high after IRQ_CLEAR");
endtask
