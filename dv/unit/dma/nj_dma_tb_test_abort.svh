// Test abort: a long transfer behind a slow memory is aborted while running (done or
// cause 10 accepted, AXI stays legal), one queued behind it while queued (cause 10
// required: it never starts), the next ones complete; ABORT of a completed ID and of an ID
// never launched changes nothing. Both directions.
task automatic test_abort();
  agent.cfg.latency = 20;
  agent.cfg.latency_max = 60;
  for (int unsigned dir = 0; dir < 2; dir++) begin
    int unsigned len = TcdmBytes / 8;
    xs.delete();
    acc.delete();
    if (dir == 0) begin
      xs.push_back(mk(HostSet, desc(TcdmDst, ExtSrc + 32'h20_0000 + 1, len)));
      xs.push_back(mk(1 % NumHarts, desc(TcdmDst + len + 64, ExtSrc + 32'h30_0000, len / 2)));
    end else begin
      xs.push_back(mk(HostSet, desc(ExtDst + 32'h20_0000 + 1, TcdmSrc, len)));
      xs.push_back(mk(1 % NumHarts, desc(ExtDst + 32'h30_0000, TcdmSrc + 5, len / 2)));
    end
    xs.push_back(mk(0, desc(TcdmDst + 2 * len, ExtSrc + 32'h40_0000 + 9, 333)));
    launch_all(1'b0);
    reg_wr(HostSet, RAbort, xs[1].ret);
    reg_wr(0, RAbort, xs[0].ret);
    xs[0].abort_ok = 1'b1;
    xs[1].abort_ok = 1'b1;
    xs[1].must_abort = 1'b1;
    account();
    // The running transfer may have failed with 10 or completed: count its error pulse.
    wait_done();
    repeat (20) @(posedge clk);
    begin
      logic [31:0] v;
      reg_rd(HostSet, RXfer + 12'(4 * (acc[0].ret[15:0] % 16)), v);
      if (v[17:16] == 2'd3) begin
        want_err++;
        set_irq_want[acc[0].port] |= 2'b10;
      end
    end
    check_status();
    check_irqs();
    compare_memories("abort");
    check_events("abort");
    // Abort of a completed ID and of one never launched.
    reg_wr(HostSet, RAbort, acc[2].ret);
    reg_wr(HostSet, RAbort, 32'(16'(next_seq + 5)));
    repeat (50) @(posedge clk);
    check_status();
    check_events("abort of completed IDs");
  end
  agent.cfg.latency = 4;
  agent.cfg.latency_max = 4;
endtask
