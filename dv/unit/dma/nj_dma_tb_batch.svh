// Batches: launch a list of descriptors (in order from their ports, or concurrently from
// every port), check every launch result against the reference, apply the accepted ones in
// ID order, wait for their completion and check status, interrupts, events and memories.
// A batch never reads bytes an earlier transfer of the same batch writes (the DMA chapter
// promises no order between the reads of a transfer and the writes of the one before it).

// Launches xs; fills ret. concurrent: one process per port, in list order within a port.
task automatic launch_all_b(bit concurrent);
  if (!concurrent) begin
    foreach (xs[i]) launch(xs[i].port, xs[i].d, xs[i].ret);
    return;
  end
  ports_running = 0;
  for (int unsigned p = 0; p <= HostSet; p++) begin
    automatic int unsigned pp = p;
    if (p >= NumHarts && p != HostSet) continue;
    ports_running++;
    fork
      begin
        foreach (xs[i]) begin
          if (xs[i].port == pp) launch(pp, xs[i].d, xs[i].ret);
        end
        ports_running--;
      end
    join_none
  end
  wait (ports_running == 0);
endtask

// Checks launch results, orders accepted transfers by ID and applies them to the reference.
// Returns the accepted transfers in ID order.
task automatic account_b();
  xfer_t by_id[int unsigned];
  int unsigned n = 0;
  foreach (xs[i]) begin
    int unsigned c;
    // REPS1 and REPS2 are 16-bit fields.
    xs[i].d.reps1 &= 32'hffff;
    xs[i].d.reps2 &= 32'hffff;
    c = rm.check(xs[i].d);
    if (c != 0) begin
      if (xs[i].ret !== (32'h8000_0000 | (c << 24))) begin
        fail($sformatf("launch %0d: returned 0x%08h, expected error ID of cause %0d", i,
                       xs[i].ret, c));
      end
    end else if (xs[i].ret[31:16] !== 16'h0) begin
      fail($sformatf("launch %0d: returned 0x%08h, expected a transfer ID", i, xs[i].ret));
    end else begin
      int unsigned k;
      k = int'(16'(xs[i].ret[15:0] - next_seq));
      if (by_id.exists(k)) fail($sformatf("transfer ID %0d returned twice", xs[i].ret[15:0]));
      by_id[k] = xs[i];
      n++;
    end
  end
  acc.delete();
  for (int unsigned k = 0; k < n; k++) begin
    xfer_t x;
    if (!by_id.exists(k)) begin
      fail($sformatf("transfer IDs not contiguous: ID %0d missing", 16'(next_seq + k)));
      continue;
    end
    x = by_id[k];
    x.want_cause = rm.fail_cause(x.d);
    rm.apply(x.d, x.want_cause != 0 || x.abort_ok);
    set_irq_want[x.port] |= (x.want_cause != 0 || x.must_abort) ? 2'b11 : 2'b01;
    want_done++;
    if (x.want_cause != 0 || x.must_abort) want_err++;
    acc.push_back(x);
  end
  next_seq = 16'(next_seq + n);
endtask

// Waits until every launched transfer has completed (done pulses), then for idle_o.
task automatic wait_done_b(int unsigned max_cycles = 2000000);
  longint unsigned t0 = cyc;
  while (done_pulses < want_done && cyc - t0 < max_cycles) @(posedge clk);
  if (done_pulses < want_done) begin
    fail($sformatf("%0d of %0d transfers completed", done_pulses, want_done));
  end
  t0 = cyc;
  while (!idle && cyc - t0 < 200) @(posedge clk);
  if (!idle) fail("idle_o low with every transfer completed");
endtask

// Status registers of the accepted transfers (the last 16 IDs are still held).
task automatic check_status_b();
  logic [31:0] v;
  int unsigned n = acc.size();
  for (int unsigned i = (n > 16 ? n - 16 : 0); i < n; i++) begin
    logic [15:0] id;
    int unsigned got_state;
    int unsigned got_cause;
    id = acc[i].ret[15:0];
    reg_rd(HostSet, RXfer + 12'(4 * (id % 16)), v);
    got_state = v[17:16];
    got_cause = v[27:24];
    if (v[15:0] != id) fail($sformatf("XFER_STATUS[%0d].seq %0d, expected %0d", id % 16, v[15:0], id));
    if (acc[i].abort_ok && !acc[i].must_abort) begin
      if (!(got_state == 2 || (got_state == 3 && got_cause == 10) ||
            (got_state == 3 && got_cause == acc[i].want_cause))) begin
        fail($sformatf("aborted ID %0d: state %0d cause %0d", id, got_state, got_cause));
      end
    end else if (acc[i].must_abort && acc[i].want_cause == 0) begin
      if (got_state != 3 || got_cause != 10) begin
        fail($sformatf("ID %0d aborted while queued: state %0d cause %0d, expected failed 10",
                       id, got_state, got_cause));
      end
    end else if (acc[i].want_cause != 0) begin
      if (got_state != 3 || got_cause != acc[i].want_cause) begin
        fail($sformatf("ID %0d: state %0d cause %0d, expected failed with cause %0d", id,
                       got_state, got_cause, acc[i].want_cause));
      end
    end else if (got_state != 2) begin
      fail($sformatf("ID %0d: state %0d cause %0d, expected done", id, got_state, got_cause));
    end
  end
  if (n > 0) begin
    reg_rd(HostSet, RDoneId, v);
    if (v[15:0] != acc[n-1].ret[15:0]) begin
      fail($sformatf("DONE_ID %0d, last transfer %0d", v[15:0], acc[n-1].ret[15:0]));
    end
  end
  reg_rd(HostSet, RStatus, v);
  if (v[9:0] != 0) fail($sformatf("STATUS 0x%0h with every transfer completed", v));
  reg_rd(HostSet, RNextId, v);
  if (v[15:0] != next_seq) fail($sformatf("NEXT_ID %0d, expected %0d", v[15:0], next_seq));
endtask

// Per-set interrupt state and the hart interrupt levels.
task automatic check_irqs_b();
  logic [31:0] v;
  for (int unsigned s = 0; s < 9; s++) begin
    if (s >= NumHarts && s != HostSet) continue;
    reg_rd(HostSet, set_reg(s, RIrqSt), v);
    if (v[1:0] != set_irq_want[s]) begin
      fail($sformatf("set %0d IRQ_STATUS %0b, expected %0b", s, v[1:0], set_irq_want[s]));
    end
    if (s < NumHarts && hart_irq[s] != |(set_irq_want[s] & set_irq_en[s])) begin
      fail($sformatf("hart_irq_o[%0d] %0b, IRQ_STATUS %0b IRQ_ENABLE %0b", s, hart_irq[s],
                     set_irq_want[s], set_irq_en[s]));
    end
  end
endtask

// Both memories against the reference.
function automatic void compare_memories(string what);
  int unsigned bad = 0;
  for (int unsigned i = 0; i < TcdmBytes; i++) begin
    if (rm.tcdm_known[i] && u_tcdm.mem[i] !== rm.tcdm[i]) begin
      if (bad++ < 5) begin
        fail($sformatf("%s: TCDM 0x%08h = 0x%02h, expected 0x%02h", what, Base + i,
                       u_tcdm.mem[i], rm.tcdm[i]));
      end
    end
  end
  foreach (rm.ext[a]) begin
    if (rm.ext_unknown.exists(a)) continue;
    if (!agent.mem.exists(a)) begin
      if (bad++ < 5) fail($sformatf("%s: memory 0x%08h never written", what, a));
    end else if (agent.mem[a] !== rm.ext[a]) begin
      if (bad++ < 5) begin
        fail($sformatf("%s: memory 0x%08h = 0x%02h, expected 0x%02h", what, a, agent.mem[a],
                       rm.ext[a]));
      end
    end
  end
  foreach (agent.mem[a]) begin
    if (!rm.ext.exists(a)) begin
      if (bad++ < 5) fail($sformatf("%s: memory 0x%08h written outside every transfer", what, a));
    end
  end
endfunction

// Event totals against the AXI beats and the transfer counts.
function automatic void check_events(string what);
  if (done_pulses != want_done) fail($sformatf("%s: %0d done pulses, %0d transfers", what,
                                               done_pulses, want_done));
  if (err_pulses != want_err) fail($sformatf("%s: %0d error pulses, %0d failures", what,
                                             err_pulses, want_err));
  if (rd_beat_evts != agent.r_beats) fail($sformatf("%s: %0d read beat events, %0d R beats",
                                                    what, rd_beat_evts, agent.r_beats));
  if (wr_beat_evts != agent.w_beats) fail($sformatf("%s: %0d write beat events, %0d W beats",
                                                    what, wr_beat_evts, agent.w_beats));
endfunction

task automatic run_batch_b(bit concurrent, string what);
  launch_all_b(concurrent);
  account_b();
  wait_done_b();
  repeat (20) @(posedge clk);
  check_status_b();
  check_irqs_b();
  compare_memories(what);
  check_events(what);
endtask

function automatic xfer_t mk(int unsigned port, desc_t d);
  xfer_t x;
  x.d = d;
  x.port = port;
  x.ret = '0;
  x.want_cause = 0;
  x.abort_ok = 1'b0;
  x.must_abort = 1'b0;
  return x;
endfunction

// A random port: a hart or the host.
function automatic int unsigned rand_port();
  int unsigned p;
  p = $urandom_range(NumHarts);
  return (p == NumHarts) ? HostSet : p;
endfunction

task automatic final_checks();
  repeat (50) @(posedge clk);
  if (!idle) fail("idle_o low at the end of the test");
  if (agent.busy() != 0) fail($sformatf("%0d AXI bursts outstanding at the end", agent.busy()));
  $display("BENCH: %0d transfers, %0d failed, %0d R beats, %0d W beats, %0d busy cycles",
           want_done, want_err, agent.r_beats, agent.w_beats, busy_cycles);
endtask

// Batch operations run in one server process (below, in tb_dma); the tests call these
// wrappers, which keeps the simulation model small.
task automatic batch_op(int unsigned code, bit flag, string what, int unsigned max_cycles);
  while (op_busy) @(negedge clk);
  op_busy = 1'b1;
  op_code = code;
  op_flag = flag;
  op_what = what;
  op_max = max_cycles;
  op_done = 1'b0;
  op_req = 1'b1;
  while (!op_done) @(negedge clk);
  op_req = 1'b0;
  op_busy = 1'b0;
endtask

task automatic launch_all(bit concurrent);
  batch_op(1, concurrent, "", 0);
endtask

task automatic account();
  batch_op(2, 1'b0, "", 0);
endtask

task automatic wait_done(int unsigned max_cycles = 2000000);
  batch_op(3, 1'b0, "", max_cycles);
endtask

task automatic check_status();
  batch_op(4, 1'b0, "", 0);
endtask

task automatic check_irqs();
  batch_op(5, 1'b0, "", 0);
endtask

task automatic run_batch(bit concurrent, string what);
  batch_op(6, concurrent, what, 0);
endtask
