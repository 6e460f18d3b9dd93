// nj_axi_host_agent: AXI4 manager on the cluster's host slave (s_axi_*, 64 bits, 4-bit ID),
// driven by the host program through the host mailbox. The port, settings, counters and
// channel tasks it shares with its ndmreset-timed operations come from its base class
// (nj_axi_host_base); the held write and the reads timed against an ndmreset are served by
// those operations (nj_axi_host_ndm_ops, member ndm).
//
// Every SoC clock cycle the agent polls the mailbox (nj_host_poll). A read or write of 1, 2,
// 4 or 8 bytes becomes a single-beat INCR transaction with a random ID and a random delay before
// valid; a write is reported to the model (nj_sb_host_write) at its W handshake, in host
// order, so the model sees a wake before the design's hart can commit anything. Interrupt
// waits poll the interrupt monitor's lines; delays count SoC cycles. The completion
// (nj_host_complete) wakes the host thread. A burst write request (the driver's image load)
// becomes one INCR burst of 64-bit beats with random W valid gaps, each beat reported to the
// model at its W handshake. A reset request asserts both cluster resets through the
// test-bench control interface (the model resets with the design); an external-interrupt
// request drives irq_ext_i (and the model's lines). burst_read serves the final-memory
// scoreboard.
//
// Every transaction the cluster accepted is answered, across an ndmreset too (the SoC is
// not reset by it; AXI chapter, the host slave's SoC-face drain): an access in flight at an
// ndmreset completes with its B or R (OKAY, or SLVERR where the reset cut it), and a
// request presented meanwhile waits for its ready. A missing answer is a time-out: an agent
// error (the test fails), and the request completes with code 4. The port checker
// (nj_host_port_check, run beside the agent) fails the test on an answer without an
// outstanding request of its ID, a B before its last W beat, RLAST off the burst's last
// beat, and a presented RVALID or BVALID withdrawn before its handshake or changing its
// payload meanwhile. Accesses presented before an ndmreset's sequence began (its drain
// mode rising) and answered after are counted (ndm_spanned, mailbox NJ_HOST_NDM_SPAN). A
// write cut by the reset (SLVERR) may have written part of its data: the model saw every
// beat at its W handshake, so the test writes those words again with known data.
//
//
// Held write and ndmreset under host accesses (NJ_HOST_WRITE_AW_ONLY, NJ_HOST_WRITE_W_OWED,
// NJ_HOST_READ_BURST_NDM, NJ_HOST_READ_HOLD_NDM, NJ_HOST_WRITE_RUN_NDM): see
// nj_axi_host_ndm_ops.
//
// Valid-gap mode (+host_valid_gap=<pct>, default 0: off): once the agent has a transaction,
// each of its AW, W and AR valids, and each later W beat of a burst, is held low with
// probability pct percent for a gap whose length takes the classes 1, 2 to 7 and 8 to 15
// cycles in turn per channel, so AW may follow W and a few accesses give every class. Gaps
// are counted as axi_s.valid_gap.<aw|w|ar>.<1|2_7|8_up> (the 1-cycle W gaps of burst writes
// outside the mode too); in the mode the agent prints each count as a PERF line when the
// host program returns and fails the test if a class of a channel was never applied. A
// write still reaches the model at its W handshake, which may now come up to 15 cycles
// before its AW: the mode suits tests whose harts do not read the words the host is writing.
//
// Response backpressure (+host_bp=<pct> for B and R, +host_bp_b=<pct>, +host_bp_r=<pct>;
// default 0: off): while a single access waits for its B or R, or a burst write for its B,
// the agent drives bready or rready low in each cycle with probability pct percent (at most
// 90). At 0 the ready stays high and no random number is drawn, so a run without the
// setting keeps every random choice, and therefore every cycle count, it had before. The
// final-memory bursts withhold rready with probability rready_bp (10) percent in every
// test. Cycles a valid waited for ready are counted per handshake as
// axi_s.backpressure.<aw|w|ar|r|b>, for single accesses and bursts: ready withheld by the
// cluster's host slave on AW, W and AR, by the agent on R and B. The host slave's AW and AR
// readies are CDC FIFO flags (8 entries) and never fall with one access in flight; its W
// ready falls when a burst's beats fill the FIFO, e.g. while the banks initialize after a
// reset. With +host_bp_require=<channels> (comma-separated names) the agent prints the count
// of each named channel as a PERF line when the host program returns and fails the test if
// one is 0.
//
// A read-timed DMI write (NJ_HOST_DMI_POST_AR) arms the narrow master's memory agent for the
// next AR at an address and issues the write that many SoC cycles after that AR handshake, in
// the background; NJ_HOST_AR_WATCH then reads the cluster cycles of the AR handshake, of the
// write's completion and of the burst's last R beat (0 while not yet seen).
// Memory queries (NJ_HOST_MEM_QUERY, NJ_HOST_MEM_WAIT) are answered from the SoC memory
// models' probes (soc_mem: 0 the narrow master's, 1 the DMA port's; set by the environment).
// NJ_HOST_RANDOM returns a number from the run's seeded generator (a test's own choices),
// NJ_HOST_ARG the text of +host_arg (a test's own run option).
//
// Timing convention as the memory agent: handshakes are evaluated at the falling edge and
// take effect at the next rising edge.
class nj_axi_host_agent extends nj_axi_host_base;
  nj_irq_monitor irq;
  int unsigned wvalid_gap = 10;
  int unsigned resets = 0;
  int unsigned bursts_written = 0;
  nj_qch_agent qch;  // Q-channel requests of the host program (set by the test bench)
  nj_axi_mem_agent #(.DW(64), .IW(8)) narrow;  // narrow master's memory (set by nj_env)
  longint unsigned watch_cycles[3] = '{0, 0, 0};  // AR, posted write done, last R beat
  nj_axi_mem_probe soc_mem[2];  // the SoC memory models (set by the environment)
  int unsigned rready_bp = 10;
  string bp_require = "";
  int unsigned accesses = 0;
  nj_axi_host_ndm_ops ndm;
  bit done = 0;
  longint host_rc = 0;

  function new(
  virtual nj_axi_if #(
      .DW(64),
      .IW(4)
  ) vif,
  nj_irq_monitor irq,
               virtual nj_tb_ctl_if ctl);
    super.new(vif, ctl);
    this.irq = irq;
    void'($value$plusargs("host_bp_require=%s", bp_require));
    ndm = new(this);
  endfunction

  // Valid-gap mode: prints the gap counts and fails when a class of a channel is missing.
  function void valid_gap_report();
    string ch[3] = '{"aw", "w", "ar"};
    string cls[3] = '{"1", "2_7", "8_up"};
    int unsigned n;
    if (valid_gap_pct == 0) return;
    foreach (ch[c]) begin
      foreach (cls[k]) begin
        n = cov.count({"valid_gap.", ch[c], ".", cls[k]});
        $display("PERF host_valid_gap_%s_%s = %0d", ch[c], cls[k], n);
        if (n == 0) error($sformatf("valid-gap mode: no %s gap of class %s", ch[c], cls[k]));
      end
    end
  endfunction

  // +host_bp_require: prints the backpressure count of each named channel and fails when
  // one is 0 or the name is not a channel.
  function void backpressure_report();
    string names[$];
    int start = 0;
    int unsigned n;
    if (bp_require == "") return;
    for (int i = 0; i <= bp_require.len(); i++) begin
      if (i == bp_require.len() || bp_require[i] == ",") begin
        if (i > start) names.push_back(bp_require.substr(start, i - 1));
        start = i + 1;
      end
    end
    foreach (names[k]) begin
      if (names[k] != "aw" && names[k] != "w" && names[k] != "ar" && names[k] != "r" &&
          names[k] != "b") begin
        error({"+host_bp_require: no channel ", names[k]});
        continue;
      end
      n = cov.count({"backpressure.", names[k]});
      $display("PERF host_backpressure_%s = %0d", names[k], n);
      if (n == 0) error({"no backpressure on ", names[k], " (+host_bp_require)"});
    end
  endfunction

  // The B of a write (what names it in the messages) with bready withheld at random (bp_b),
  // the cycles B valid waited counted; answered clear after a B time-out (its error).
  task automatic take_b(string what, bit [31:0] addr, bit [3:0] id, int unsigned ndm_start,
                        output bit [1:0] resp, output bit answered);
    int unsigned b_waited;
    resp = 2'b00;
    await_response(ChB, bp_b, b_waited, answered);
    if (!answered) begin
      answer_timeout($sformatf("B timeout for %s 0x%08h", what, addr), 1'b1, id);
      idle();
      return;
    end
    if (vif.bid != id) begin
      error($sformatf("%s 0x%08h: BID %0d for AWID %0d", what, addr, vif.bid, id));
    end
    resp = vif.bresp;
    note_answer(ndm_start);
    cov.resp(1, resp);
    cov.stall(ChB, b_waited);
    @(posedge vif.clk);
    vif.bready <= 1'b1;
  endtask

  task automatic write(bit [31:0] addr, int unsigned size, bit [63:0] data, output bit [1:0] resp);
    bit [7:0] strb;
    bit [63:0] wd;
    bit [3:0] id;
    int unsigned aw_cycles;
    int unsigned aw_waited;
    int unsigned w_cycles;
    int unsigned w_waited;
    int unsigned aw_gap;
    int unsigned w_gap;
    int unsigned ndm_start;
    bit answered;
    resp = 2'b00;
    if (ndm.held_w) error($sformatf("write 0x%08h while a write's W beats are held", addr));
    random_delay();
    strb = 8'((16'(1) << size) - 1) << addr[2:0];
    wd = data << (8 * addr[2:0]);
    aw_gap = valid_gap(ChAw);
    w_gap = valid_gap(ChW);
    id = 4'($urandom);
    @(posedge vif.clk);
    ndm_start = ndm_resets;
    present_aw(id, addr, 1, size_code(size), aw_gap == 0);
    vif.wdata <= wd;
    vif.wstrb <= strb;
    vif.wlast <= 1'b1;
    vif.wvalid <= (w_gap == 0);
    fork
      begin
        await_handshake(ChAw, aw_gap, aw_cycles, aw_waited);
        drop_valid(ChAw);
      end
      begin
        await_handshake(ChW, w_gap, w_cycles, w_waited);
        // The write reaches the design at this edge: the model sees it now.
        if (vif.wready) nj_tb_pkg::nj_sb_host_write(int'(addr), int'(size), longint'(data));
        drop_valid(ChW);
      end
    join
    if (aw_waited >= timeout || w_waited >= timeout) begin
      answer_timeout($sformatf("write 0x%08h: AW or W ready timeout", addr), 1'b1, id);
      idle();
      return;
    end
    cov.burst(1, 0, size_code(size), 1);
    cov.stall(ChAw, aw_waited);
    cov.stall(ChW, w_waited);
    take_b("write", addr, id, ndm_start, resp, answered);
  endtask

  task automatic read(bit [31:0] addr, int unsigned size, output bit [63:0] data,
                      output bit [1:0] resp);
    bit [3:0] id;
    int unsigned cycles;
    int unsigned waited;
    int unsigned r_waited;
    int unsigned ar_gap;
    int unsigned ndm_start;
    bit answered;
    data = '0;
    resp = 2'b00;
    random_delay();
    ar_gap = valid_gap(ChAr);
    id = 4'($urandom);
    @(posedge vif.clk);
    ndm_start = ndm_resets;
    present_ar(id, addr, 1, size_code(size), ar_gap == 0);
    await_handshake(ChAr, ar_gap, cycles, waited);
    drop_valid(ChAr);
    if (waited >= timeout) begin
      answer_timeout($sformatf("read 0x%08h: AR ready timeout", addr), 1'b0, id);
      idle();
      return;
    end
    cov.burst(0, 0, size_code(size), 1);
    cov.stall(ChAr, waited);
    // R, with rready withheld at random (bp_r); r_waited counts the cycles R valid waited.
    await_response(ChR, bp_r, r_waited, answered);
    if (!answered) begin
      answer_timeout($sformatf("R timeout for read 0x%08h", addr), 1'b0, id);
      idle();
      return;
    end
    if (vif.rid != id) error($sformatf("read 0x%08h: RID %0d for ARID %0d", addr, vif.rid, id));
    data = vif.rdata >> (8 * addr[2:0]);
    if (size < 8) data = data & ((64'(1) << (8 * size)) - 1);
    resp = vif.rresp;
    note_answer(ndm_start);
    cov.resp(0, resp);
    cov.stall(ChR, r_waited);
    // Reads of the DMA window have side effects (LAUNCH): the model sees them in host order.
    if (resp == 2'b00 && addr[19:12] == 8'h81) nj_tb_pkg::nj_sb_host_read(int'(addr), int'(size));
    @(posedge vif.clk);
    vif.rready <= 1'b1;
  endtask

  // W gap after a burst beat: the valid-gap mode's, or outside it 1 cycle with probability
  // wvalid_gap percent.
  function int unsigned burst_w_gap();
    if (valid_gap_pct > 0) return valid_gap(ChW);
    if ($urandom_range(99) >= wvalid_gap) return 0;
    cov.valid_gap(ChW, 1);
    return 1;
  endfunction

  // INCR write of beats 64-bit words (at most 256, not crossing 4 KiB) from the pending
  // burst request's buffer; random gaps in W valid. ID id when id_given, else random.
  task automatic burst_write(bit [31:0] addr, int unsigned beats, bit id_given, bit [3:0] id,
                             output bit [1:0] resp);
    int unsigned sent = 0;
    int unsigned aw_gap;
    int unsigned w_hold;
    int unsigned ndm_start;
    bit answered;
    resp = 2'b00;
    if (ndm.held_w) error($sformatf("burst write 0x%08h while a write's W beats are held", addr));
    random_delay();
    aw_gap = valid_gap(ChAw);
    w_hold = valid_gap(ChW);
    if (!id_given) id = 4'($urandom);
    @(posedge vif.clk);
    ndm_start = ndm_resets;
    present_aw(id, addr, beats, 3'd3, aw_gap == 0);
    present_burst_beat(0, beats, w_hold == 0);
    fork
      begin
        int unsigned aw_cycles;
        int unsigned aw_waited;
        await_handshake(ChAw, aw_gap, aw_cycles, aw_waited);
        drop_valid(ChAw);
        if (aw_cycles >= timeout) error($sformatf("burst write 0x%08h: AW timeout", addr));
        cov.stall(ChAw, aw_waited);
      end
      begin
        int unsigned w = 0;
        int unsigned w_waited = 0;
        while (sent < beats && w < timeout) begin
          @(negedge vif.clk);
          if (vif.wvalid && vif.wready) begin
            cov.stall(ChW, w_waited);
            w_waited = 0;
            report_burst_beat(addr, sent);
            sent++;
            w = 0;
            w_hold = (sent == beats) ? 0 : burst_w_gap();
            @(posedge vif.clk);
            if (sent == beats || w_hold > 0) vif.wvalid <= 1'b0;
            else present_burst_beat(sent, beats, 1'b1);
          end else begin
            w++;
            if (vif.wvalid) w_waited++;
            // A gap of w_hold cycles: valid low since the last edge, raised at the
            // w_hold-th edge.
            if (!vif.wvalid && w_hold > 0) w_hold--;
            @(posedge vif.clk);
            if (!vif.wvalid && w_hold == 0) present_burst_beat(sent, beats, 1'b1);
          end
        end
        vif.wvalid <= 1'b0;
        vif.wlast <= 1'b0;
        if (sent < beats)
          error($sformatf("burst write 0x%08h: %0d of %0d beats", addr, sent, beats));
      end
    join
    cov.burst(1, beats - 1, 3, 1);
    take_b("burst write", addr, id, ndm_start, resp, answered);
    if (answered) bursts_written++;
  endtask

  // Both cluster resets asserted for cycles SoC cycles; the model resets with them.
  task automatic reset_cluster(int unsigned cycles);
    @(posedge vif.clk);
    ctl.rst_req <= 1'b1;
    nj_tb_pkg::nj_sb_reset();
    resets++;
    repeat (cycles) @(posedge vif.clk);
    ctl.rst_req <= 1'b0;
    idle();
    // Released in each domain at its next edge; let the synchronizers settle.
    repeat (8) @(posedge vif.clk);
  endtask

  // INCR read of beats 64-bit words (at most 256, not crossing 4 KiB).
  task automatic burst_read(bit [31:0] addr, int unsigned beats, ref bit [63:0] data[$],
                            output bit [1:0] resp);
    int unsigned n = 0;
    int unsigned got = 0;
    int unsigned ar_cycles;
    int unsigned ar_waited;
    int unsigned r_waited = 0;
    resp = 2'b00;
    @(posedge vif.clk);
    present_ar(4'($urandom), addr, beats, 3'd3, 1'b1);
    await_handshake(ChAr, 0, ar_cycles, ar_waited);
    drop_valid(ChAr);
    cov.burst(0, beats - 1, 3, 1);
    cov.stall(ChAr, ar_waited);
    while (got < beats && n < timeout) begin
      @(negedge vif.clk);
      n++;
      if (vif.rvalid && !vif.rready) r_waited++;
      if (vif.rvalid && vif.rready) begin
        cov.stall(ChR, r_waited);
        r_waited = 0;
        data.push_back(vif.rdata);
        if (vif.rresp != 2'b00) resp = vif.rresp;
        if (vif.rlast != (got == beats - 1)) error("rlast on the wrong beat");
        got++;
        n = 0;
      end
      @(posedge vif.clk);
      vif.rready <= ($urandom_range(99) >= rready_bp);
    end
    vif.rready <= 1'b1;
    if (got < beats) error($sformatf("burst read 0x%08h: %0d of %0d beats", addr, got, beats));
  endtask

  // The DMI write of data to reg_addr, delay SoC cycles after the narrow master's next AR
  // handshake at ar_addr; records the cluster cycles in watch_cycles.
  task automatic post_on_ar(bit [31:0] ar_addr, bit [6:0] reg_addr, bit [31:0] data,
                            int unsigned delay);
    watch_cycles = '{0, 0, 0};
    narrow.watch(ar_addr);
    fork
      begin
        while (!narrow.watch_ar_seen) @(posedge vif.clk);
        watch_cycles[0] = ctl.cycles;
        dmi.post_write(reg_addr, data, delay);
        while (dmi.posted_busy) @(posedge vif.clk);
        watch_cycles[1] = ctl.cycles;
      end
      begin
        while (!narrow.watch_r_seen) @(posedge vif.clk);
        watch_cycles[2] = ctl.cycles;
      end
    join_none
  endtask

  // Serves the host mailbox until the host program returns.
  task automatic run();
    int kind;
    int unsigned addr;
    int size;
    longint unsigned wdata;
    bit [63:0] rdata;
    bit [1:0] resp;
    int unsigned n;
    idle();
    fork
      port.run();
      count_ndmresets();
    join_none
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) continue;
      if (nj_tb_pkg::nj_host_poll(kind, addr, size, wdata) == 0) continue;
      rdata = '0;
      resp = 2'b00;
      timed_out = 0;
      accesses++;
      case (kind)
        nj_tb_pkg::HostRead: read(addr, size, rdata, resp);
        nj_tb_pkg::HostWrite: write(addr, size, wdata, resp);
        nj_tb_pkg::HostWaitIrq: begin
          // wdata: timeout in cluster cycles (all ones: none; the watchdog ends a hang).
          longint unsigned waited = 0;
          while ((irq.lines() & addr[2:0]) == 0) begin
            @(posedge irq.vif.clk);
            waited++;
            if (wdata != '1 && waited > wdata) break;
          end
          if ((irq.lines() & addr[2:0]) == 0) begin
            nj_tb_pkg::nj_host_complete(64'h0, 4);
            continue;
          end
        end
        nj_tb_pkg::HostDelay: repeat (addr) @(posedge vif.clk);
        nj_tb_pkg::HostQch: begin
          // addr: 0 request a quiesce, 1 end it, 2 to 7 the agent's other ops (nj_qch_agent;
          // 7: the clk_free cycle of the last QREQn fall); wdata: timeout in cluster cycles.
          longint cycles;
          int qresp;
          if (qch == null) begin
            error("Q-channel request without a Q-channel driver");
            qresp = 4;
            cycles = 0;
          end else if (addr == 0) begin
            qch.request(wdata, cycles, qresp);
          end else if (addr == 2) begin
            qch.request_auto_exit(wdata, cycles, qresp);
          end else if (addr == 3) begin
            cycles = longint'(qch.status());
            qresp = 0;
          end else if (addr == 4) begin
            cycles = longint'(qch.vif.qactive === 1'b1);
            qresp = 0;
          end else if (addr == 5) begin
            // size: SoC cycles before the background request starts
            qch.request_post(size, wdata);
            cycles = 0;
            qresp = 0;
          end else if (addr == 6) begin
            cycles = longint'(qch.post_result());
            qresp = 0;
          end else if (addr == 7) begin
            cycles = longint'(qch.qreqn_fall_cycle);
            qresp = 0;
          end else begin
            qch.release_stop(wdata, cycles, qresp);
          end
          nj_tb_pkg::nj_host_complete(64'(cycles), qresp);
          continue;
        end
        // size: beats (bits 8:0); bit 16 set: the ID in bits 15:12.
        nj_tb_pkg::HostWriteBurst: begin
          burst_write(addr, size & 'h1ff, size[16], 4'(size >> 12), resp);
        end
        // wdata bit 8 set: the ID in bits 3:0.
        nj_tb_pkg::HostWriteAwOnly: ndm.write_aw_only(addr, size, wdata[8], wdata[3:0], resp);
        nj_tb_pkg::HostWriteWOwed: ndm.write_w_owed(size, resp, rdata);
        nj_tb_pkg::HostReadBurstNdm: ndm.read_burst_ndm(addr, size);
        nj_tb_pkg::HostReadHoldNdm: ndm.read_hold_ndm(addr);
        nj_tb_pkg::HostWriteRunNdm: ndm.write_run_ndm(addr);
        nj_tb_pkg::HostRandom: rdata = 64'($urandom);
        nj_tb_pkg::HostArg: rdata = host_arg;
        nj_tb_pkg::HostNdmSpan: rdata = 64'(ndm_spanned);
        nj_tb_pkg::HostRtcEdges: rdata = 64'(ctl.rtc_edges);
        nj_tb_pkg::HostReset: reset_cluster(addr);
        nj_tb_pkg::HostExtIrq: begin
          ctl.irq_ext <= 8'(addr);
          nj_tb_pkg::nj_sb_ext_irq(int'(addr));
        end
        nj_tb_pkg::HostNow: rdata = 64'(ctl.cycles);
        nj_tb_pkg::HostMemQuery: begin
          // addr: byte address; size: memory (bit 0) and item (bits 7:1, nj_axi_mem_probe).
          if (soc_mem[size & 1] == null) begin
            error("memory query without a memory model");
            resp = 2'b11;
          end else begin
            rdata = soc_mem[size & 1].query(int'(unsigned'(size) >> 1), addr);
          end
        end
        nj_tb_pkg::HostMemWait: begin
          // Waits for an AR (size bit 1 clear) or AW (set) handshake at byte address addr in
          // memory size[0], at most wdata SoC cycles; read data: the handshake's cycle.
          int unsigned item;
          longint unsigned t0;
          longint unsigned waited = 0;
          item = (size & 2) ? nj_axi_mem_probe::QAwCycle : nj_axi_mem_probe::QArCycle;
          if (soc_mem[size & 1] == null) begin
            error("memory wait without a memory model");
            nj_tb_pkg::nj_host_complete(64'h0, 3);
            continue;
          end
          t0 = soc_mem[size & 1].query(nj_axi_mem_probe::QNow, 0);
          rdata = soc_mem[size & 1].query(item, addr);
          while ((rdata == nj_axi_mem_probe::NoCycle || rdata < t0) && waited < wdata) begin
            @(posedge vif.clk);
            waited++;
            rdata = soc_mem[size & 1].query(item, addr);
          end
          if (rdata == nj_axi_mem_probe::NoCycle || rdata < t0) begin
            nj_tb_pkg::nj_host_complete(64'h0, 4);
            continue;
          end
        end
        nj_tb_pkg::HostDmiRead, nj_tb_pkg::HostDmiWrite: begin
          // addr: DMI register address; wdata: write data. Read data: the DMI response.
          bit [31:0] drd;
          bit [1:0] dresp;
          if (dmi == null) begin
            error("DMI access without a DMI agent");
            dresp = 2'b11;
            drd = '0;
          end else begin
            dmi.access(7'(addr), (kind == nj_tb_pkg::HostDmiRead) ? 2'd1 : 2'd2, 32'(wdata), drd,
                       dresp);
          end
          nj_tb_pkg::nj_host_complete(64'(drd), int'(dresp));
          continue;
        end
        nj_tb_pkg::HostModelGpr: nj_tb_pkg::nj_sb_dbg_gpr(int'(addr >> 8), int'(addr[4:0]),
                                                          int'(wdata));
        nj_tb_pkg::HostModelFpr: nj_tb_pkg::nj_sb_dbg_fpr(int'(addr >> 8), int'(addr[4:0]),
                                                          longint'(wdata));
        nj_tb_pkg::HostModelPc: nj_tb_pkg::nj_sb_dbg_pc(int'(addr), int'(wdata));
        nj_tb_pkg::HostModelCsr: nj_tb_pkg::nj_sb_dbg_csr(int'(addr >> 12), int'(addr[11:0]),
                                                          int'(wdata));
        nj_tb_pkg::HostModelHalt: rdata = 64'(nj_tb_pkg::nj_sb_dbg_halt(int'(addr)));
        nj_tb_pkg::HostDmiSeq: begin
          // size accesses (2 or 3) back to back: addr byte i = register address (bits 6:0)
          // and write (bit 7) of access i; write data: wdata[31:0] for the first access,
          // wdata[63:32] for the others. Read data: the last response.
          bit [6:0] addrs[];
          bit [1:0] ops[];
          bit [31:0] wds[];
          bit [31:0] drd;
          bit [1:0] dresp;
          addrs = new[size];
          ops = new[size];
          wds = new[size];
          for (int i = 0; i < size; i++) begin
            addrs[i] = 7'(addr >> (8 * i));
            ops[i] = addr[8*i+7] ? 2'd2 : 2'd1;
            wds[i] = (i == 0) ? wdata[31:0] : wdata[63:32];
          end
          if (dmi == null) begin
            error("DMI access without a DMI agent");
            drd = '0;
            dresp = 2'b11;
          end else begin
            dmi.access_seq(addrs, ops, wds, drd, dresp);
          end
          nj_tb_pkg::nj_host_complete(64'(drd), int'(dresp));
          continue;
        end
        nj_tb_pkg::HostDmiPost: begin
          // A DMI write of wdata to register addr, issued after size SoC cycles in the
          // background; completes at once.
          if (dmi == null) error("DMI access without a DMI agent");
          else dmi.post_write(7'(addr), 32'(wdata), size);
        end
        nj_tb_pkg::HostDmiPostAr: begin
          // addr: the AR address; size: the delay; wdata[31:0] the data, [38:32] the register.
          if (dmi == null || narrow == null) error("read-timed DMI write without its agents");
          else post_on_ar(addr, 7'(wdata >> 32), 32'(wdata), size);
        end
        nj_tb_pkg::HostArWatch: rdata = (addr < 3) ? 64'(watch_cycles[addr]) : 64'h0;
        nj_tb_pkg::HostDone: begin
          if (ndm.held_w) error("a write's W beats are still held at the end of the host program");
          port.final_check();
          valid_gap_report();
          backpressure_report();
          host_rc = longint'(wdata);
          done = 1;
          nj_tb_pkg::nj_host_complete(64'h0, 0);
          return;
        end
        default: error($sformatf("unknown host request %0d", kind));
      endcase
      if (timed_out) begin
        nj_tb_pkg::nj_host_complete(rdata, 4);
        continue;
      end
      nj_tb_pkg::nj_host_complete(rdata, int'(resp));
    end
  endtask
endclass
