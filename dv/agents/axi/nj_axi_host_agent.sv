// nj_axi_host_agent: AXI4 manager on the cluster's host slave (s_axi_*, 64 bits, 4-bit ID),
// driven by the host program through the host mailbox.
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
// A held write (mailbox kind NJ_HOST_WRITE_AW_ONLY, the ID random or given) presents the AW
// of an INCR burst of 64-bit beats and none of its W beats: the request completes with OKAY
// once AW has been accepted and the agent serves the mailbox on (no other write may start:
// a write requested while one is held fails the test). NJ_HOST_WRITE_W_OWED then sends the
// beats the held write owes and waits for its one B; a write still held when the host
// program returns fails the test.
//
// ndmreset under a host access (the DMI writes dmcontrol.ndmreset = 1 and, gap SoC cycles
// after its completion, 0, issued by the agent): NJ_HOST_READ_BURST_NDM reads an INCR burst
// with RREADY always 1 and starts the pulse once a given number of R beats has been taken;
// NJ_HOST_READ_HOLD_NDM reads one word with RREADY low, starts the pulse a given number of
// SoC cycles after RVALID rises and raises RREADY once the write of 0 has completed. Both
// return every beat's data and response and the cycles of the pulse in the host's block
// (NJ_NDM_* words of nj_host_env.h); the test waits for ndmresetpending itself.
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
// NJ_HOST_RANDOM returns a number from the run's seeded generator (a test's own choices).
//
// Timing convention as the memory agent: handshakes are evaluated at the falling edge and
// take effect at the next rising edge.
class nj_axi_host_agent;
  virtual nj_axi_if #(.DW(64), .IW(4)) vif;
  virtual nj_tb_ctl_if ctl;
  nj_irq_monitor irq;
  int unsigned wvalid_gap = 10;
  int unsigned resets = 0;
  int unsigned bursts_written = 0;
  nj_axi_cov cov;
  nj_qch_agent qch;  // Q-channel requests of the host program (set by the test bench)
  nj_dmi_agent dmi;  // DMI accesses of the host program (set by the test bench)
  nj_axi_mem_agent #(.DW(64), .IW(8)) narrow;  // narrow master's memory (set by nj_env)
  longint unsigned watch_cycles[3] = '{0, 0, 0};  // AR, posted write done, last R beat
  nj_axi_mem_probe soc_mem[2];  // the SoC memory models (set by the environment)
  int unsigned max_delay = 3;
  int unsigned valid_gap_pct = 0;
  int unsigned gap_turn[3] = '{0, 0, 0};
  int unsigned timeout = 200000;
  int unsigned rready_bp = 10;
  int unsigned bp_b = 0;
  int unsigned bp_r = 0;
  string bp_require = "";
  int unsigned errors = 0;
  int unsigned accesses = 0;
  nj_host_port_check port;
  // SoC cycles an ndmreset access waits for a beat or a B before it times out.
  int unsigned ndm_wait = 20000;
  // ndmreset sequences seen (the sequence's drain mode rising: from then on the cluster's
  // answers to what it had accepted may be SLVERR) and accesses presented before one began
  // and answered after.
  int unsigned ndm_resets = 0;
  int unsigned ndm_spanned = 0;
  // The last access found no answer (completed with code 4).
  bit timed_out = 0;
  // The held write (NJ_HOST_WRITE_AW_ONLY): AW accepted, W beats owed.
  bit held_w = 0;
  bit [31:0] held_addr;
  int unsigned held_beats;
  bit [3:0] held_id;
  int unsigned held_ndm;
  bit done = 0;
  longint host_rc = 0;

  // DMI register and bits of the ndmreset pulse (debug chapter).
  localparam bit [6:0] DmiDmcontrol = 7'h10;
  localparam bit [6:0] DmiDmstatus = 7'h11;
  localparam int unsigned DmsNdmresetpending = 24;
  localparam bit [31:0] DmcDmactive = 32'h1;
  localparam bit [31:0] DmcNdmreset = 32'h2;
  // Words of the host's block of the ndmreset reads (NJ_NDM_* of nj_host_env.h).
  localparam int NdmId = 0;
  localparam int NdmTrigger = 1;
  localparam int NdmGap = 2;
  localparam int NdmBeats = 3;
  localparam int NdmSlverr = 4;
  localparam int NdmRlastBad = 5;
  localparam int NdmTSet = 6;
  localparam int NdmTClear = 7;
  localparam int NdmTLast = 8;
  localparam int NdmRvalidWait = 9;
  localparam int NdmWithdrawn = 10;
  localparam int NdmTRvalid = 11;
  localparam int NdmPendingBefore = 12;
  localparam int NdmData = 16;
  localparam int NdmResp = 272;
  localparam int NdmMaxBeats = 256;

  function new(
  virtual nj_axi_if #(
      .DW(64),
      .IW(4)
  ) vif,
  nj_irq_monitor irq,
               virtual nj_tb_ctl_if ctl);
    int unsigned v;
    this.vif = vif;
    this.ctl = ctl;
    this.irq = irq;
    cov = new("axi_s");
    port = new(vif);
    if ($value$plusargs("host_delay=%d", v)) max_delay = v;
    if ($value$plusargs("host_timeout=%d", v)) timeout = v;
    if ($value$plusargs("host_valid_gap=%d", v)) valid_gap_pct = (v > 100) ? 100 : v;
    if ($value$plusargs("host_bp=%d", v)) begin
      bp_b = v;
      bp_r = v;
    end
    if ($value$plusargs("host_bp_b=%d", v)) bp_b = v;
    if ($value$plusargs("host_bp_r=%d", v)) bp_r = v;
    void'($value$plusargs("host_bp_require=%s", bp_require));
    // A ready that is never high would hang the port.
    if (bp_b > 90) bp_b = 90;
    if (bp_r > 90) bp_r = 90;
  endfunction

  // Ready of a response channel for the next cycle: low with probability pct percent; at 0
  // high without drawing a random number.
  function bit resp_ready(int unsigned pct);
    if (pct == 0) return 1'b1;
    return ($urandom_range(99) >= pct);
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 10) $display("HOST AGENT ERROR: %s", msg);
  endfunction

  task automatic idle();
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready <= 1'b1;
    vif.rready <= 1'b1;
    vif.awid <= '0;
    vif.awaddr <= '0;
    vif.awlen <= '0;
    vif.awsize <= 3'd3;
    vif.awburst <= 2'b01;
    vif.awlock <= 1'b0;
    vif.awcache <= '0;
    vif.awprot <= '0;
    vif.awqos <= '0;
    vif.wdata <= '0;
    vif.wstrb <= '0;
    vif.wlast <= 1'b0;
    vif.arid <= '0;
    vif.araddr <= '0;
    vif.arlen <= '0;
    vif.arsize <= 3'd3;
    vif.arburst <= 2'b01;
    vif.arlock <= 1'b0;
    vif.arcache <= '0;
    vif.arprot <= '0;
    vif.arqos <= '0;
  endtask

  // Counts the ndmreset sequences: the drain mode of the reset sequence rising while the
  // reset pins are released.
  task automatic count_ndmresets();
    forever begin
      @(posedge ctl.soc_drain);
      if (ctl.rst_req !== 1'b1 && vif.rst_n === 1'b1) ndm_resets++;
    end
  endtask

  // An access presented at ndm_start (ndm_resets then) is answered now.
  function void note_answer(int unsigned ndm_start);
    if (ndm_resets != ndm_start) ndm_spanned++;
  endfunction

  // A missing answer: an error, the request removed from the port checker's tables.
  function void answer_timeout(string what, bit write, bit [3:0] id);
    error(what);
    timed_out = 1;
    if (write) port.abandon_write(id);
    else port.abandon_read(id);
  endfunction

  // AXI size code of an access of 1, 2, 4 or 8 bytes.
  function bit [2:0] size_code(int unsigned size);
    return (size >= 8) ? 3'd3 : (size >= 4) ? 3'd2 : (size >= 2) ? 3'd1 : 3'd0;
  endfunction

  task automatic random_delay();
    repeat ($urandom_range(max_delay)) @(posedge vif.clk);
  endtask

  // Valid-gap mode: cycles channel's valid (0 AW, 1 W, 2 AR) is held low, 0 for none.
  function int unsigned valid_gap(int unsigned channel);
    int unsigned cls;
    int unsigned cycles;
    if (valid_gap_pct == 0 || $urandom_range(99) >= valid_gap_pct) return 0;
    cls = gap_turn[channel];
    gap_turn[channel] = (cls == 2) ? 0 : cls + 1;
    cycles = (cls == 0) ? 1 : (cls == 1) ? $urandom_range(7, 2) : $urandom_range(15, 8);
    cov.valid_gap(channel, cycles);
    return cycles;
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

  task automatic write(bit [31:0] addr, int unsigned size, bit [63:0] data, output bit [1:0] resp);
    bit [7:0] strb;
    bit [63:0] wd;
    bit [3:0] id;
    int unsigned aw_waited = 0;
    int unsigned w_waited = 0;
    int unsigned b_waited = 0;
    int unsigned n = 0;
    int unsigned aw_gap;
    int unsigned w_gap;
    int unsigned ndm_start;
    resp = 2'b00;
    if (held_w) error($sformatf("write 0x%08h while a write's W beats are held", addr));
    random_delay();
    strb = 8'((16'(1) << size) - 1) << addr[2:0];
    wd = data << (8 * addr[2:0]);
    aw_gap = valid_gap(0);
    w_gap = valid_gap(1);
    id = 4'($urandom);
    @(posedge vif.clk);
    ndm_start = ndm_resets;
    vif.awid <= id;
    vif.awaddr <= addr;
    vif.awlen <= 8'd0;
    vif.awsize <= size_code(size);
    vif.awburst <= 2'b01;
    vif.awvalid <= (aw_gap == 0);
    vif.wdata <= wd;
    vif.wstrb <= strb;
    vif.wlast <= 1'b1;
    vif.wvalid <= (w_gap == 0);
    fork
      begin
        if (aw_gap > 0) begin
          repeat (aw_gap) @(posedge vif.clk);
          vif.awvalid <= 1'b1;
        end
        do begin
          @(negedge vif.clk);
          if (!vif.awready) aw_waited++;
        end while (!vif.awready && aw_waited < timeout);
        @(posedge vif.clk);
        vif.awvalid <= 1'b0;
      end
      begin
        if (w_gap > 0) begin
          repeat (w_gap) @(posedge vif.clk);
          vif.wvalid <= 1'b1;
        end
        do begin
          @(negedge vif.clk);
          if (!vif.wready) w_waited++;
        end while (!vif.wready && w_waited < timeout);
        // The write reaches the design at this edge: the model sees it now.
        if (vif.wready) nj_tb_pkg::nj_sb_host_write(int'(addr), int'(size), longint'(data));
        @(posedge vif.clk);
        vif.wvalid <= 1'b0;
      end
    join
    if (aw_waited >= timeout || w_waited >= timeout) begin
      answer_timeout($sformatf("write 0x%08h: AW or W ready timeout", addr), 1'b1, id);
      idle();
      return;
    end
    cov.burst(1, 0, size_code(size), 1);
    cov.stall(0, aw_waited);
    cov.stall(1, w_waited);
    // B, with bready withheld at random (bp_b); b_waited counts the cycles B valid waited.
    vif.bready <= resp_ready(bp_b);
    do begin
      @(negedge vif.clk);
      n++;
      if (vif.bvalid && vif.bready) break;
      if (vif.bvalid) b_waited++;
      @(posedge vif.clk);
      vif.bready <= resp_ready(bp_b);
    end while (n < timeout);
    if (n >= timeout) begin
      answer_timeout($sformatf("B timeout for write 0x%08h", addr), 1'b1, id);
      idle();
      return;
    end
    if (vif.bid != id) error($sformatf("write 0x%08h: BID %0d for AWID %0d", addr, vif.bid, id));
    resp = vif.bresp;
    note_answer(ndm_start);
    cov.resp(1, resp);
    cov.stall(4, b_waited);
    @(posedge vif.clk);
    vif.bready <= 1'b1;
  endtask

  task automatic read(bit [31:0] addr, int unsigned size, output bit [63:0] data,
                      output bit [1:0] resp);
    bit [3:0] id;
    int unsigned waited = 0;
    int unsigned r_waited = 0;
    int unsigned n = 0;
    int unsigned ar_gap;
    int unsigned ndm_start;
    data = '0;
    resp = 2'b00;
    random_delay();
    ar_gap = valid_gap(2);
    id = 4'($urandom);
    @(posedge vif.clk);
    ndm_start = ndm_resets;
    vif.arid <= id;
    vif.araddr <= addr;
    vif.arlen <= 8'd0;
    vif.arsize <= size_code(size);
    vif.arburst <= 2'b01;
    vif.arvalid <= (ar_gap == 0);
    if (ar_gap > 0) begin
      repeat (ar_gap) @(posedge vif.clk);
      vif.arvalid <= 1'b1;
    end
    do begin
      @(negedge vif.clk);
      if (!vif.arready) waited++;
    end while (!vif.arready && waited < timeout);
    @(posedge vif.clk);
    vif.arvalid <= 1'b0;
    if (waited >= timeout) begin
      answer_timeout($sformatf("read 0x%08h: AR ready timeout", addr), 1'b0, id);
      idle();
      return;
    end
    cov.burst(0, 0, size_code(size), 1);
    cov.stall(2, waited);
    // R, with rready withheld at random (bp_r); r_waited counts the cycles R valid waited.
    vif.rready <= resp_ready(bp_r);
    do begin
      @(negedge vif.clk);
      n++;
      if (vif.rvalid && vif.rready) break;
      if (vif.rvalid) r_waited++;
      @(posedge vif.clk);
      vif.rready <= resp_ready(bp_r);
    end while (n < timeout);
    if (n >= timeout) begin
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
    cov.stall(3, r_waited);
    // Reads of the DMA window have side effects (LAUNCH): the model sees them in host order.
    if (resp == 2'b00 && addr[19:12] == 8'h81) nj_tb_pkg::nj_sb_host_read(int'(addr), int'(size));
    @(posedge vif.clk);
    vif.rready <= 1'b1;
  endtask

  // W gap after a burst beat: the valid-gap mode's, or outside it 1 cycle with probability
  // wvalid_gap percent.
  function int unsigned burst_w_gap();
    if (valid_gap_pct > 0) return valid_gap(1);
    if ($urandom_range(99) >= wvalid_gap) return 0;
    cov.valid_gap(1, 1);
    return 1;
  endfunction

  // INCR write of beats 64-bit words (at most 256, not crossing 4 KiB) from the pending
  // burst request's buffer; random gaps in W valid. ID id when id_given, else random.
  task automatic burst_write(bit [31:0] addr, int unsigned beats, bit id_given, bit [3:0] id,
                             output bit [1:0] resp);
    int unsigned n = 0;
    int unsigned sent = 0;
    int unsigned aw_gap;
    int unsigned aw_waited = 0;
    int unsigned b_waited = 0;
    int unsigned w_hold;
    int unsigned ndm_start;
    resp = 2'b00;
    if (held_w) error($sformatf("burst write 0x%08h while a write's W beats are held", addr));
    random_delay();
    aw_gap = valid_gap(0);
    w_hold = valid_gap(1);
    if (!id_given) id = 4'($urandom);
    @(posedge vif.clk);
    ndm_start = ndm_resets;
    vif.awid <= id;
    vif.awaddr <= addr;
    vif.awlen <= 8'(beats - 1);
    vif.awsize <= 3'd3;
    vif.awburst <= 2'b01;
    vif.awvalid <= (aw_gap == 0);
    vif.wdata <= nj_tb_pkg::nj_host_burst_word(0);
    vif.wstrb <= 8'hff;
    vif.wlast <= (beats == 1);
    vif.wvalid <= (w_hold == 0);
    fork
      begin
        if (aw_gap > 0) begin
          repeat (aw_gap) @(posedge vif.clk);
          vif.awvalid <= 1'b1;
        end
        do begin
          @(negedge vif.clk);
          n++;
          if (!vif.awready) aw_waited++;
        end while (!vif.awready && n < timeout);
        @(posedge vif.clk);
        vif.awvalid <= 1'b0;
        if (n >= timeout) error($sformatf("burst write 0x%08h: AW timeout", addr));
        cov.stall(0, aw_waited);
      end
      begin
        int unsigned w = 0;
        int unsigned w_waited = 0;
        while (sent < beats && w < timeout) begin
          @(negedge vif.clk);
          if (vif.wvalid && vif.wready) begin
            cov.stall(1, w_waited);
            w_waited = 0;
            // The beat reaches the design at this edge: the model sees it now.
            nj_tb_pkg::nj_sb_host_write(int'(addr + 8 * sent), 8,
                                        longint'(nj_tb_pkg::nj_host_burst_word(int'(sent))));
            sent++;
            w = 0;
            w_hold = (sent == beats) ? 0 : burst_w_gap();
            @(posedge vif.clk);
            if (sent == beats || w_hold > 0) begin
              vif.wvalid <= 1'b0;
            end else begin
              vif.wdata <= nj_tb_pkg::nj_host_burst_word(int'(sent));
              vif.wlast <= (sent == beats - 1);
            end
          end else begin
            w++;
            if (vif.wvalid) w_waited++;
            // A gap of w_hold cycles: valid low since the last edge, raised at the
            // w_hold-th edge.
            if (!vif.wvalid && w_hold > 0) w_hold--;
            @(posedge vif.clk);
            if (!vif.wvalid && w_hold == 0) begin
              vif.wdata <= nj_tb_pkg::nj_host_burst_word(int'(sent));
              vif.wlast <= (sent == beats - 1);
              vif.wvalid <= 1'b1;
            end
          end
        end
        vif.wvalid <= 1'b0;
        vif.wlast <= 1'b0;
        if (sent < beats)
          error($sformatf("burst write 0x%08h: %0d of %0d beats", addr, sent, beats));
      end
    join
    cov.burst(1, beats - 1, 3, 1);
    n = 0;
    vif.bready <= resp_ready(bp_b);
    do begin
      @(negedge vif.clk);
      n++;
      if (vif.bvalid && vif.bready) break;
      if (vif.bvalid) b_waited++;
      @(posedge vif.clk);
      vif.bready <= resp_ready(bp_b);
    end while (n < timeout);
    if (n >= timeout) begin
      answer_timeout($sformatf("B timeout for burst write 0x%08h", addr), 1'b1, id);
      idle();
      return;
    end
    if (vif.bid != id) begin
      error($sformatf("burst write 0x%08h: BID %0d for AWID %0d", addr, vif.bid, id));
    end
    resp = vif.bresp;
    note_answer(ndm_start);
    cov.resp(1, resp);
    cov.stall(4, b_waited);
    bursts_written++;
    @(posedge vif.clk);
    vif.bready <= 1'b1;
  endtask

  // The AW of an INCR write of beats 64-bit words with its W beats held (W valid stays low):
  // returns once AW has been accepted. ID id when id_given, else random.
  task automatic write_aw_only(bit [31:0] addr, int unsigned beats, bit id_given, bit [3:0] id,
                               output bit [1:0] resp);
    int unsigned n = 0;
    if (held_w) error($sformatf("held write 0x%08h while one is held", addr));
    resp = 2'b00;
    if (!id_given) id = 4'($urandom);
    random_delay();
    @(posedge vif.clk);
    held_ndm = ndm_resets;
    vif.awid <= id;
    vif.awaddr <= addr;
    vif.awlen <= 8'(beats - 1);
    vif.awsize <= 3'd3;
    vif.awburst <= 2'b01;
    vif.awvalid <= 1'b1;
    vif.wvalid <= 1'b0;
    do begin
      @(negedge vif.clk);
      n++;
    end while (!vif.awready && n < timeout);
    @(posedge vif.clk);
    vif.awvalid <= 1'b0;
    if (n >= timeout) begin
      error($sformatf("held write 0x%08h: AW timeout", addr));
      timed_out = 1;
      return;
    end
    cov.stall(0, n - 1);
    held_w = 1;
    held_addr = addr;
    held_beats = beats;
    held_id = id;
    $display("HOST AGENT: write 0x%08h of %0d beats (ID %0d): AW accepted, W beats held", addr,
             beats, id);
  endtask

  // The W beats the held write owes, back to back from the pending request's buffer (beats
  // must be the held write's), each reported to the model at its W handshake; then its B
  // (bready 1). cycles: SoC cycles from the last W handshake to the B.
  task automatic write_w_owed(int unsigned beats, output bit [1:0] resp,
                              output longint unsigned cycles);
    int unsigned sent = 0;
    int unsigned n = 0;
    resp = 2'b00;
    cycles = 0;
    if (!held_w) begin
      error("W beats owed requested without a held write");
      timed_out = 1;
      return;
    end
    if (beats != held_beats) begin
      error($sformatf("W beats owed: %0d requested, the held write owes %0d", beats, held_beats));
    end
    held_w = 0;
    @(posedge vif.clk);
    vif.bready <= 1'b1;
    vif.wdata <= nj_tb_pkg::nj_host_burst_word(0);
    vif.wstrb <= 8'hff;
    vif.wlast <= (held_beats == 1);
    vif.wvalid <= 1'b1;
    while (sent < held_beats && n < ndm_wait) begin
      @(negedge vif.clk);
      n++;
      if (vif.wready) begin
        // The beat reaches the design at this edge: the model sees it now.
        nj_tb_pkg::nj_sb_host_write(int'(held_addr + 8 * sent), 8,
                                    longint'(nj_tb_pkg::nj_host_burst_word(int'(sent))));
        sent++;
        n = 0;
      end
      @(posedge vif.clk);
      if (sent == held_beats) begin
        vif.wvalid <= 1'b0;
        vif.wlast <= 1'b0;
      end else begin
        vif.wdata <= nj_tb_pkg::nj_host_burst_word(int'(sent));
        vif.wlast <= (sent == held_beats - 1);
      end
    end
    if (sent < held_beats) begin
      answer_timeout($sformatf(
                     "held write 0x%08h: %0d of %0d owed W beats taken", held_addr, sent, held_beats
                     ), 1'b1, held_id);
      idle();
      return;
    end
    cov.burst(1, held_beats - 1, 3, 1);
    n = 0;
    do begin
      @(negedge vif.clk);
      n++;
    end while (!vif.bvalid && n < ndm_wait);
    if (!vif.bvalid) begin
      answer_timeout($sformatf(
                     "held write 0x%08h (ID %0d): no B %0d SoC cycles %s",
                     held_addr,
                     held_id,
                     ndm_wait,
                     "after its last W beat"
                     ), 1'b1, held_id);
      return;
    end
    cycles = n;
    resp = vif.bresp;
    if (vif.bid != held_id) begin
      error($sformatf("held write 0x%08h: BID %0d for AWID %0d", held_addr, vif.bid, held_id));
    end
    note_answer(held_ndm);
    cov.resp(1, resp);
    $display("HOST AGENT: held write 0x%08h (ID %0d): %s %0d SoC cycles after its last W beat",
             held_addr, held_id, (resp == 2'b00) ? "B OKAY" : "B SLVERR", cycles);
    @(posedge vif.clk);
  endtask

  // dmcontrol.ndmreset = 1, then, gap SoC cycles after that write completed, 0; the cluster
  // cycles at which each write completed.
  task automatic ndmreset_pulse(int unsigned gap, output longint unsigned t_set,
                                output longint unsigned t_clear);
    bit [31:0] rd;
    bit [1:0] rs;
    t_set = 0;
    t_clear = 0;
    if (dmi == null) begin
      error("ndmreset pulse without a DMI agent");
      return;
    end
    dmi.access(DmiDmcontrol, 2'd2, DmcDmactive | DmcNdmreset, rd, rs);
    t_set = ctl.cycles;
    if (rs != 0) error($sformatf("DMI write of ndmreset = 1: response %0d", rs));
    repeat (gap) @(posedge vif.clk);
    dmi.access(DmiDmcontrol, 2'd2, DmcDmactive, rd, rs);
    t_clear = ctl.cycles;
    if (rs != 0) error($sformatf("DMI write of ndmreset = 0: response %0d", rs));
  endtask

  // INCR read of beats 64-bit words with RREADY always 1 (ID, trigger and gap from the
  // host's block); the ndmreset pulse starts once trigger R beats have been taken. Every
  // beat's data and response go to the block; a pause of ndm_wait SoC cycles without a beat
  // ends the read (an error).
  task automatic read_burst_ndm(bit [31:0] addr, int unsigned beats);
    bit [3:0] id;
    int unsigned trigger;
    int unsigned gap;
    int unsigned got = 0;
    int unsigned slverr = 0;
    int unsigned rlast_bad = 0;
    int unsigned n = 0;
    int unsigned ndm_start;
    bit finished = 0;
    longint unsigned t_set = 0;
    longint unsigned t_clear = 0;
    longint unsigned t_last = 0;
    if (beats < 1 || beats > NdmMaxBeats) begin
      error($sformatf("ndmreset burst read of %0d beats", beats));
      return;
    end
    id = 4'(nj_tb_pkg::nj_host_blk_word(NdmId));
    trigger = int'(nj_tb_pkg::nj_host_blk_word(NdmTrigger));
    gap = int'(nj_tb_pkg::nj_host_blk_word(NdmGap));
    @(posedge vif.clk);
    ndm_start = ndm_resets;
    vif.rready <= 1'b1;
    vif.arid <= id;
    vif.araddr <= addr;
    vif.arlen <= 8'(beats - 1);
    vif.arsize <= 3'd3;
    vif.arburst <= 2'b01;
    vif.arvalid <= 1'b1;
    do begin
      @(negedge vif.clk);
      n++;
    end while (!vif.arready && n < timeout);
    @(posedge vif.clk);
    vif.arvalid <= 1'b0;
    if (n >= timeout) begin
      answer_timeout($sformatf("ndmreset burst read 0x%08h: AR timeout", addr), 1'b0, id);
      return;
    end
    cov.burst(0, beats - 1, 3, 1);
    n = 0;
    fork
      begin
        while (got < beats && n < ndm_wait) begin
          @(negedge vif.clk);
          n++;
          if (vif.rvalid) begin
            nj_tb_pkg::nj_host_blk_store(NdmData + int'(got), longint'(vif.rdata));
            nj_tb_pkg::nj_host_blk_store(NdmResp + int'(got), longint'(vif.rresp));
            if (vif.rresp == 2'b10) slverr++;
            if (vif.rlast !== (got == beats - 1)) rlast_bad++;
            cov.resp(0, vif.rresp);
            got++;
            n = 0;
            t_last = ctl.cycles;
          end
        end
        finished = 1;
      end
      begin
        while (got < trigger && !finished) @(posedge vif.clk);
        if (!finished) ndmreset_pulse(gap, t_set, t_clear);
      end
    join
    if (got < beats) begin
      answer_timeout($sformatf(
                     "ndmreset burst read 0x%08h: %0d of %0d beats, %s %0d SoC cycles",
                     addr,
                     got,
                     beats,
                     "then none for",
                     ndm_wait
                     ), 1'b0, id);
    end else begin
      note_answer(ndm_start);
    end
    nj_tb_pkg::nj_host_blk_store(NdmBeats, longint'(got));
    nj_tb_pkg::nj_host_blk_store(NdmSlverr, longint'(slverr));
    nj_tb_pkg::nj_host_blk_store(NdmRlastBad, longint'(rlast_bad));
    nj_tb_pkg::nj_host_blk_store(NdmTSet, longint'(t_set));
    nj_tb_pkg::nj_host_blk_store(NdmTClear, longint'(t_clear));
    nj_tb_pkg::nj_host_blk_store(NdmTLast, longint'(t_last));
    $display("HOST AGENT: ndmreset burst read 0x%08h (ID %0d): %0d of %0d beats, %0d SLVERR, %s%0d",
             addr, id, got, beats, slverr, "pulse after beat ", trigger);
  endtask

  // Read of one 64-bit word with RREADY low (ID, trigger and gap from the host's block):
  // trigger SoC cycles after RVALID rises the ndmreset pulse starts; after its write of 0
  // has completed, dmstatus is read, then RREADY rises. The beat's data and response go to
  // the block with the SoC cycles RVALID was presented, the withdrawals the port checker
  // saw meanwhile and ndmresetpending as read before RREADY rose.
  task automatic read_hold_ndm(bit [31:0] addr);
    bit [3:0] id;
    int unsigned trigger;
    int unsigned gap;
    int unsigned n = 0;
    int unsigned ndm_start;
    int unsigned withdrawn;
    longint unsigned rise;
    longint unsigned t_set = 0;
    longint unsigned t_clear = 0;
    longint unsigned t_rvalid = 0;
    id = 4'(nj_tb_pkg::nj_host_blk_word(NdmId));
    trigger = int'(nj_tb_pkg::nj_host_blk_word(NdmTrigger));
    gap = int'(nj_tb_pkg::nj_host_blk_word(NdmGap));
    nj_tb_pkg::nj_host_blk_store(NdmBeats, 0);
    @(posedge vif.clk);
    ndm_start = ndm_resets;
    withdrawn = port.r_withdrawn;
    vif.rready <= 1'b0;
    vif.arid <= id;
    vif.araddr <= addr;
    vif.arlen <= 8'd0;
    vif.arsize <= 3'd3;
    vif.arburst <= 2'b01;
    vif.arvalid <= 1'b1;
    do begin
      @(negedge vif.clk);
      n++;
    end while (!vif.arready && n < timeout);
    @(posedge vif.clk);
    vif.arvalid <= 1'b0;
    if (n >= timeout) begin
      answer_timeout($sformatf("held-ready read 0x%08h: AR timeout", addr), 1'b0, id);
      idle();
      return;
    end
    cov.burst(0, 0, 3, 1);
    n = 0;
    do begin
      @(negedge vif.clk);
      n++;
    end while (!vif.rvalid && n < ndm_wait);
    if (!vif.rvalid) begin
      answer_timeout($sformatf("held-ready read 0x%08h: no RVALID", addr), 1'b0, id);
      idle();
      return;
    end
    rise = port.cycle;
    t_rvalid = ctl.cycles;
    repeat (trigger) @(posedge vif.clk);
    ndmreset_pulse(gap, t_set, t_clear);
    if (dmi != null) begin
      bit [31:0] status;
      bit [1:0] rs;
      dmi.access(DmiDmstatus, 2'd1, 32'h0, status, rs);
      nj_tb_pkg::nj_host_blk_store(NdmPendingBefore, longint'(status[DmsNdmresetpending]));
    end
    @(posedge vif.clk);
    vif.rready <= 1'b1;
    n = 0;
    do begin
      @(negedge vif.clk);
      n++;
    end while (!vif.rvalid && n < ndm_wait);
    nj_tb_pkg::nj_host_blk_store(NdmTSet, longint'(t_set));
    nj_tb_pkg::nj_host_blk_store(NdmTClear, longint'(t_clear));
    nj_tb_pkg::nj_host_blk_store(NdmTRvalid, longint'(t_rvalid));
    nj_tb_pkg::nj_host_blk_store(NdmWithdrawn, longint'(port.r_withdrawn - withdrawn));
    // Up to the handshake, or up to the first withdrawal.
    nj_tb_pkg::nj_host_blk_store(NdmRvalidWait,
                                 longint'((port.r_withdrawn != withdrawn) ?
                                                         (port.r_withdrawn_cycle - rise) :
                                                         (port.cycle - rise)));
    if (!vif.rvalid) begin
      answer_timeout(
          $sformatf(
          "held-ready read 0x%08h: no R beat %0d SoC cycles after RREADY rose", addr, ndm_wait),
          1'b0, id);
      return;
    end
    nj_tb_pkg::nj_host_blk_store(NdmBeats, 1);
    nj_tb_pkg::nj_host_blk_store(NdmData, longint'(vif.rdata));
    nj_tb_pkg::nj_host_blk_store(NdmResp, longint'(vif.rresp));
    nj_tb_pkg::nj_host_blk_store(NdmSlverr, longint'(vif.rresp == 2'b10));
    nj_tb_pkg::nj_host_blk_store(NdmRlastBad, longint'(vif.rlast !== 1'b1));
    nj_tb_pkg::nj_host_blk_store(NdmTLast, longint'(ctl.cycles));
    note_answer(ndm_start);
    cov.resp(0, vif.rresp);
    $display("HOST AGENT: held-ready read 0x%08h (ID %0d): RRESP %0d, RVALID %0d SoC cycles, %s%0d",
             addr, id, vif.rresp, port.cycle - rise, "withdrawals ", port.r_withdrawn - withdrawn);
    @(posedge vif.clk);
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
    int unsigned ar_waited = 0;
    int unsigned r_waited = 0;
    resp = 2'b00;
    @(posedge vif.clk);
    vif.arid <= 4'($urandom);
    vif.araddr <= addr;
    vif.arlen <= 8'(beats - 1);
    vif.arsize <= 3'd3;
    vif.arburst <= 2'b01;
    vif.arvalid <= 1'b1;
    do begin
      @(negedge vif.clk);
      n++;
      if (!vif.arready) ar_waited++;
    end while (!vif.arready && n < timeout);
    @(posedge vif.clk);
    vif.arvalid <= 1'b0;
    cov.burst(0, beats - 1, 3, 1);
    cov.stall(2, ar_waited);
    n = 0;
    while (got < beats && n < timeout) begin
      @(negedge vif.clk);
      n++;
      if (vif.rvalid && !vif.rready) r_waited++;
      if (vif.rvalid && vif.rready) begin
        cov.stall(3, r_waited);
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
        nj_tb_pkg::HostWriteAwOnly: write_aw_only(addr, size, wdata[8], wdata[3:0], resp);
        nj_tb_pkg::HostWriteWOwed: write_w_owed(size, resp, rdata);
        nj_tb_pkg::HostReadBurstNdm: read_burst_ndm(addr, size);
        nj_tb_pkg::HostReadHoldNdm: read_hold_ndm(addr);
        nj_tb_pkg::HostRandom: rdata = 64'($urandom);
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
          if (held_w) error("a write's W beats are still held at the end of the host program");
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
