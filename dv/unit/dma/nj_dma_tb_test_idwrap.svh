// Test idwrap: more than 2^16 launches (tiny transfers, staged once per port, launched by
// repeated reads of LAUNCH from every hart port), in chunks of 4096: IDs stay contiguous
// through the wrap from 0xFFFF to 0, NEXT_ID, DONE_ID and XFER_STATUS follow.
task automatic test_idwrap();
  int unsigned total;
  int unsigned chunk = 4096;
  if (!$value$plusargs("launches=%d", total)) total = 65536 + 100;
  for (int unsigned h = 0; h < NumHarts; h++) begin
    desc_t d;
    d = desc(ExtDst + 32'h100 * h + h, TcdmSrc + 32'h40 * h + 1, 1 + h % 4);
    stage(h, h, d);
  end
  for (int unsigned done = 0; done < total; done += chunk) begin
    int unsigned n;
    xs.delete();
    acc.delete();
    n = (total - done < chunk) ? total - done : chunk;
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned h = i % NumHarts;
      xs.push_back(mk(h, desc(ExtDst + 32'h100 * h + h, TcdmSrc + 32'h40 * h + 1, 1 + h % 4)));
    end
    ports_running = NumHarts;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      automatic int unsigned hh = h;
      fork
        begin
          foreach (xs[i]) if (xs[i].port == hh) reg_rd(hh, set_reg(hh, RLaunch), xs[i].ret);
          ports_running--;
        end
      join_none
    end
    wait (ports_running == 0);
    account();
    wait_done();
    check_status();
    $display("BENCH: idwrap %0d launches, NEXT_ID %0d", done + n, next_seq);
  end
  compare_memories("idwrap");
  check_events("idwrap");
endtask
