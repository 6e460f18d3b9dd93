// nj_axi_host_ndm_ops: the host agent's held write and its reads timed against an ndmreset
// of the cluster, on the agent's port, counters and channel tasks (nj_axi_host_base); the
// agent (nj_axi_host_agent) serves these mailbox requests through it.
//
// A held write (mailbox kind NJ_HOST_WRITE_AW_ONLY, the ID random or given) presents the AW
// of an INCR burst of 64-bit beats and none of its W beats: the request completes with OKAY
// once AW has been accepted and the agent serves the mailbox on (no other write may start:
// a write requested while one is held fails the test). NJ_HOST_WRITE_W_OWED then sends the
// beats the held write owes and waits for its one B; a write still held when the host
// program returns fails the test.
//
// ndmreset under a host access (the DMI writes dmcontrol.ndmreset = 1 and, gap SoC cycles
// after its completion, 0, issued from here): NJ_HOST_READ_BURST_NDM reads an INCR burst
// with RREADY always 1 and starts the pulse once a given number of R beats has been taken;
// NJ_HOST_READ_HOLD_NDM reads one word with RREADY low, starts the pulse a given number of
// SoC cycles after RVALID rises and raises RREADY once the write of 0 has completed. Both
// return every beat's data and response and the cycles of the pulse in the host's block
// (NJ_NDM_* words of nj_host_env.h); the test waits for ndmresetpending itself. Answers
// after the AW or AR handshake are awaited ndm_wait SoC cycles, without backpressure.
//
// A write run (NJ_HOST_WRITE_RUN_NDM) fills the path behind the host slave: INCR writes at
// consecutive addresses, IDs in turn, AWs back to back, a write's W beats once its AW is
// presented, with its W beats (HoldW) or BREADY (HoldB) held. Once the other channel (AW, or
// W) has had no handshake for a given number of SoC cycles, the pulse (its gap in cluster
// cycles); the held channel is released after the write of 0, every B is taken (bp_b) and
// matched to the oldest open write of its ID, and dmstatus is polled until ndmresetpending
// is 0. The block returns each write's BRESP, the handshakes before the pulse and the host
// bridge's SoC face at the rise of drain mode (the bench's probe, ctl.host_bridge_waiting).
// Each W beat reaches the model at its handshake, also one the drain then drops.
class nj_axi_host_ndm_ops;
  nj_axi_host_base host;
  virtual nj_axi_if #(.DW(64), .IW(4)) vif;
  // SoC cycles an ndmreset access waits for a beat or a B before it times out.
  int unsigned ndm_wait = 20000;
  // The held write (NJ_HOST_WRITE_AW_ONLY): AW accepted, W beats owed.
  bit held_w = 0;
  bit [31:0] held_addr;
  int unsigned held_beats;
  bit [3:0] held_id;
  int unsigned held_ndm;
  // The write run (NJ_HOST_WRITE_RUN_NDM) in progress: its shape, the AWs presented, the
  // AW, W (beats) and B handshakes, the write of ndmreset = 0 done, a channel timed out.
  bit [31:0] run_addr;
  int unsigned run_writes;
  int unsigned run_beats;
  int unsigned run_hold;
  bit [3:0] run_id0;
  int unsigned run_aw_shown;
  int unsigned run_aw_taken;
  int unsigned run_w_taken;
  int unsigned run_b_taken;
  int unsigned run_slverr;
  bit run_released;
  bit run_abort;
  bit run_answered[];
  int unsigned run_ndm[];  // ndm_resets when write k's AW was presented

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
  localparam int NdmWrites = 528;
  localparam int NdmWriteBeats = 529;
  localparam int NdmHold = 530;
  localparam int NdmAwBefore = 531;
  localparam int NdmWBefore = 532;
  localparam int NdmFace = 533;
  localparam int NdmTRelease = 534;
  localparam int NdmBTaken = 535;
  // The write run's held channel (NJ_NDM_HOLD_*), the block's drain-rose bit, the polls.
  localparam int unsigned HoldW = 0;
  localparam int unsigned HoldB = 1;
  localparam longint unsigned FaceRose = 'h100;
  localparam int unsigned ReleasePolls = 2000;

  function new(nj_axi_host_base host);
    this.host = host;
    vif = host.vif;
  endfunction

  // The AW of an INCR write of beats 64-bit words with its W beats held (W valid stays low):
  // returns once AW has been accepted. ID id when id_given, else random.
  task automatic write_aw_only(bit [31:0] addr, int unsigned beats, bit id_given, bit [3:0] id,
                               output bit [1:0] resp);
    int unsigned cycles;
    int unsigned waited;
    if (held_w) host.error($sformatf("held write 0x%08h while one is held", addr));
    resp = 2'b00;
    if (!id_given) id = 4'($urandom);
    host.random_delay();
    @(posedge vif.clk);
    held_ndm = host.ndm_resets;
    host.present_aw(id, addr, beats, 3'd3, 1'b1);
    vif.wvalid <= 1'b0;
    host.await_handshake(nj_axi_host_base::ChAw, 0, cycles, waited);
    host.drop_valid(nj_axi_host_base::ChAw);
    if (cycles >= host.timeout) begin
      host.error($sformatf("held write 0x%08h: AW timeout", addr));
      host.timed_out = 1;
      return;
    end
    host.cov.stall(nj_axi_host_base::ChAw, waited);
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
    string msg;
    resp = 2'b00;
    cycles = 0;
    if (!held_w) begin
      host.error("W beats owed requested without a held write");
      host.timed_out = 1;
      return;
    end
    if (beats != held_beats) begin
      msg = $sformatf("W beats owed: %0d requested, the held write owes %0d", beats, held_beats);
      host.error(msg);
    end
    held_w = 0;
    @(posedge vif.clk);
    vif.bready <= 1'b1;
    host.present_burst_beat(0, held_beats, 1'b1);
    while (sent < held_beats && n < ndm_wait) begin
      @(negedge vif.clk);
      n++;
      if (vif.wready) begin
        host.report_burst_beat(held_addr, sent);
        sent++;
        n = 0;
      end
      @(posedge vif.clk);
      if (sent == held_beats) begin
        vif.wvalid <= 1'b0;
        vif.wlast <= 1'b0;
      end else begin
        host.present_burst_beat(sent, held_beats, 1'b1);
      end
    end
    if (sent < held_beats) begin
      host.answer_timeout(
          $sformatf("held write 0x%08h: %0d of %0d owed W beats taken", held_addr, sent, held_beats
          ), 1'b1, held_id);
      host.idle();
      return;
    end
    host.cov.burst(1, held_beats - 1, 3, 1);
    host.await_answer_valid(nj_axi_host_base::ChB, ndm_wait, n);
    if (!vif.bvalid) begin
      host.answer_timeout($sformatf(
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
      host.error($sformatf("held write 0x%08h: BID %0d for AWID %0d", held_addr, vif.bid, held_id));
    end
    host.note_answer(held_ndm);
    host.cov.resp(1, resp);
    $display("HOST AGENT: held write 0x%08h (ID %0d): %s %0d SoC cycles after its last W beat",
             held_addr, held_id, (resp == 2'b00) ? "B OKAY" : "B SLVERR", cycles);
    @(posedge vif.clk);
  endtask

  // dmcontrol.ndmreset = 1, then, gap SoC cycles (cluster cycles with gap_cluster) after
  // that write completed, 0; the cluster cycles at which each write completed.
  task automatic ndmreset_pulse(int unsigned gap, output longint unsigned t_set,
                                output longint unsigned t_clear, input bit gap_cluster = 1'b0);
    bit [31:0] rd;
    bit [1:0] rs;
    t_set = 0;
    t_clear = 0;
    if (host.dmi == null) begin
      host.error("ndmreset pulse without a DMI agent");
      return;
    end
    host.dmi.access(DmiDmcontrol, 2'd2, DmcDmactive | DmcNdmreset, rd, rs);
    t_set = host.ctl.cycles;
    if (rs != 0) host.error($sformatf("DMI write of ndmreset = 1: response %0d", rs));
    if (gap_cluster) repeat (gap) @(posedge host.ctl.clk);
    else repeat (gap) @(posedge vif.clk);
    host.dmi.access(DmiDmcontrol, 2'd2, DmcDmactive, rd, rs);
    t_clear = host.ctl.cycles;
    if (rs != 0) host.error($sformatf("DMI write of ndmreset = 0: response %0d", rs));
  endtask

  // From a rising edge: the AR of a read of beats 64-bit words, RREADY at rready from the
  // same edge, until the AR handshake; accepted clear after an AR time-out (its error).
  task automatic ndm_read_ar(string what, bit [3:0] id, bit [31:0] addr, int unsigned beats,
                             bit rready, output bit accepted);
    int unsigned cycles;
    int unsigned waited;
    vif.rready <= rready;
    host.present_ar(id, addr, beats, 3'd3, 1'b1);
    host.await_handshake(nj_axi_host_base::ChAr, 0, cycles, waited);
    host.drop_valid(nj_axi_host_base::ChAr);
    accepted = (cycles < host.timeout);
    if (!accepted) host.answer_timeout($sformatf("%s 0x%08h: AR timeout", what, addr), 1'b0, id);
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
    bit accepted;
    bit finished = 0;
    longint unsigned t_set = 0;
    longint unsigned t_clear = 0;
    longint unsigned t_last = 0;
    if (beats < 1 || beats > NdmMaxBeats) begin
      host.error($sformatf("ndmreset burst read of %0d beats", beats));
      return;
    end
    id = 4'(nj_tb_pkg::nj_host_blk_word(NdmId));
    trigger = int'(nj_tb_pkg::nj_host_blk_word(NdmTrigger));
    gap = int'(nj_tb_pkg::nj_host_blk_word(NdmGap));
    @(posedge vif.clk);
    ndm_start = host.ndm_resets;
    ndm_read_ar("ndmreset burst read", id, addr, beats, 1'b1, accepted);
    if (!accepted) return;
    host.cov.burst(0, beats - 1, 3, 1);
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
            host.cov.resp(0, vif.rresp);
            got++;
            n = 0;
            t_last = host.ctl.cycles;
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
      host.answer_timeout($sformatf(
                          "ndmreset burst read 0x%08h: %0d of %0d beats, %s %0d SoC cycles",
                          addr,
                          got,
                          beats,
                          "then none for",
                          ndm_wait
                          ), 1'b0, id);
    end else begin
      host.note_answer(ndm_start);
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
    int unsigned n;
    int unsigned ndm_start;
    int unsigned withdrawn;
    bit accepted;
    longint unsigned rise;
    longint unsigned t_set = 0;
    longint unsigned t_clear = 0;
    longint unsigned t_rvalid = 0;
    id = 4'(nj_tb_pkg::nj_host_blk_word(NdmId));
    trigger = int'(nj_tb_pkg::nj_host_blk_word(NdmTrigger));
    gap = int'(nj_tb_pkg::nj_host_blk_word(NdmGap));
    nj_tb_pkg::nj_host_blk_store(NdmBeats, 0);
    @(posedge vif.clk);
    ndm_start = host.ndm_resets;
    withdrawn = host.port.r_withdrawn;
    ndm_read_ar("held-ready read", id, addr, 1, 1'b0, accepted);
    if (!accepted) begin
      host.idle();
      return;
    end
    host.cov.burst(0, 0, 3, 1);
    host.await_answer_valid(nj_axi_host_base::ChR, ndm_wait, n);
    if (!vif.rvalid) begin
      host.answer_timeout($sformatf("held-ready read 0x%08h: no RVALID", addr), 1'b0, id);
      host.idle();
      return;
    end
    rise = host.port.cycle;
    t_rvalid = host.ctl.cycles;
    repeat (trigger) @(posedge vif.clk);
    ndmreset_pulse(gap, t_set, t_clear);
    if (host.dmi != null) begin
      bit [31:0] status;
      bit [1:0] rs;
      host.dmi.access(DmiDmstatus, 2'd1, 32'h0, status, rs);
      nj_tb_pkg::nj_host_blk_store(NdmPendingBefore, longint'(status[DmsNdmresetpending]));
    end
    @(posedge vif.clk);
    vif.rready <= 1'b1;
    host.await_answer_valid(nj_axi_host_base::ChR, ndm_wait, n);
    nj_tb_pkg::nj_host_blk_store(NdmTSet, longint'(t_set));
    nj_tb_pkg::nj_host_blk_store(NdmTClear, longint'(t_clear));
    nj_tb_pkg::nj_host_blk_store(NdmTRvalid, longint'(t_rvalid));
    nj_tb_pkg::nj_host_blk_store(NdmWithdrawn, longint'(host.port.r_withdrawn - withdrawn));
    // Up to the handshake, or up to the first withdrawal.
    nj_tb_pkg::nj_host_blk_store(NdmRvalidWait,
                                 longint'((host.port.r_withdrawn != withdrawn) ?
                                                         (host.port.r_withdrawn_cycle - rise) :
                                                         (host.port.cycle - rise)));
    if (!vif.rvalid) begin
      host.answer_timeout(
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
    nj_tb_pkg::nj_host_blk_store(NdmTLast, longint'(host.ctl.cycles));
    host.note_answer(ndm_start);
    host.cov.resp(0, vif.rresp);
    $display("HOST AGENT: held-ready read 0x%08h (ID %0d): RRESP %0d, RVALID %0d SoC cycles, %s%0d",
             addr, id, vif.rresp, host.port.cycle - rise, "withdrawals ",
             host.port.r_withdrawn - withdrawn);
    @(posedge vif.clk);
  endtask

  // A write run's ID of write k: IDs in turn from the first.
  function bit [3:0] run_id(int unsigned k);
    return run_id0 + 4'(k);
  endfunction

  // The oldest write of the run with AWID id accepted and not yet answered, -1 for none.
  function int run_oldest(bit [3:0] id);
    for (int unsigned k = 0; k < run_aw_taken; k++) begin
      if (!run_answered[k] && run_id(k) == id) return int'(k);
    end
    return -1;
  endfunction

  // The run's AWs in order, back to back, each held until its handshake.
  task automatic run_aw();
    int unsigned n;
    for (int unsigned k = 0; k < run_writes && !run_abort; k++) begin
      run_ndm[k] = host.ndm_resets;
      host.present_aw(run_id(k), run_addr + 8 * run_beats * k, run_beats, 3'd3, 1'b1);
      run_aw_shown = k + 1;
      n = 0;
      do begin
        @(negedge vif.clk);
        n++;
      end while (!vif.awready && n < ndm_wait && !run_abort);
      if (!vif.awready) begin
        if (!run_abort) host.error($sformatf("write run: AW %0d not accepted", k));
        run_abort = 1;
        break;
      end
      run_aw_taken++;
      host.cov.burst(1, run_beats - 1, 3, 1);
      @(posedge vif.clk);
    end
    vif.awvalid <= 1'b0;
  endtask

  // The run's W beats in order, back to back, a write's beats once its AW is presented; with
  // W held, only after the write of ndmreset = 0. Each beat reaches the model at its
  // handshake.
  task automatic run_w();
    int unsigned n;
    longint d;
    while (run_hold == HoldW && !run_released && !run_abort) @(posedge vif.clk);
    for (int unsigned i = 0; i < run_writes * run_beats && !run_abort; i++) begin
      if (run_aw_shown <= i / run_beats) begin
        vif.wvalid <= 1'b0;
        while (run_aw_shown <= i / run_beats && !run_abort) @(posedge vif.clk);
      end
      d = longint'(nj_tb_pkg::nj_host_blk_word(NdmData + int'(i)));
      vif.wdata <= d;
      vif.wstrb <= 8'hff;
      vif.wlast <= (i % run_beats == run_beats - 1);
      vif.wvalid <= 1'b1;
      n = 0;
      do begin
        @(negedge vif.clk);
        n++;
      end while (!vif.wready && n < ndm_wait && !run_abort);
      if (!vif.wready) begin
        if (!run_abort) host.error($sformatf("write run: W beat %0d not accepted", i));
        run_abort = 1;
        break;
      end
      nj_tb_pkg::nj_sb_host_write(int'(run_addr + 8 * i), 8, d);
      run_w_taken++;
      @(posedge vif.clk);
    end
    vif.wvalid <= 1'b0;
    vif.wlast <= 1'b0;
  endtask

  // Every B of the run, BREADY low while held and at random (bp_b) otherwise; each B is
  // matched to the oldest open write of its ID and its response stored in the block.
  task automatic run_b();
    int unsigned n = 0;
    int k;
    vif.bready <= (run_hold == HoldB) ? 1'b0 : host.resp_ready(host.bp_b);
    while (run_b_taken < run_writes && !run_abort) begin
      @(negedge vif.clk);
      n = run_released ? n + 1 : 0;
      if (vif.bvalid && vif.bready) begin
        k = run_oldest(vif.bid);
        if (k < 0) begin
          host.error($sformatf("write run: B with BID %0d without an open write", vif.bid));
        end else begin
          run_answered[k] = 1'b1;
          nj_tb_pkg::nj_host_blk_store(NdmResp + k, longint'(vif.bresp));
          if (vif.bresp == 2'b10) run_slverr++;
          host.note_answer(run_ndm[k]);
          host.cov.resp(1, vif.bresp);
        end
        run_b_taken++;
        n = 0;
      end else if (n >= ndm_wait) begin
        host.error($sformatf("write run: %0d of %0d B, then none", run_b_taken, run_writes));
        run_abort = 1;
      end
      @(posedge vif.clk);
      vif.bready <= (run_hold == HoldB && !run_released) ? 1'b0 : host.resp_ready(host.bp_b);
    end
    vif.bready <= 1'b1;
  endtask

  // Once the held channel's other side (AW with W held, W with BREADY held) has had no
  // handshake for trigger SoC cycles: the ndmreset pulse (gap cluster cycles), then the
  // release of the held channel, the host bridge's probe at the rise of drain mode and the
  // dmstatus polls (every 5 SoC cycles) until ndmresetpending is 0.
  task automatic run_pulse(int unsigned trigger, int unsigned gap);
    int unsigned quiet = 0;
    int unsigned last;
    int unsigned now;
    int unsigned rises;
    int unsigned n = 0;
    bit [31:0] status;
    bit [1:0] rs;
    longint unsigned face;
    longint unsigned t_set;
    longint unsigned t_clear;
    last = (run_hold == HoldW) ? run_aw_taken : run_w_taken;
    while (quiet < trigger && !run_abort) begin
      @(posedge vif.clk);
      now = (run_hold == HoldW) ? run_aw_taken : run_w_taken;
      quiet = (now == last) ? quiet + 1 : 0;
      last = now;
    end
    nj_tb_pkg::nj_host_blk_store(NdmAwBefore, longint'(run_aw_taken));
    nj_tb_pkg::nj_host_blk_store(NdmWBefore, longint'(run_w_taken));
    rises = host.ctl.drain_rises;
    ndmreset_pulse(gap, t_set, t_clear, 1'b1);
    run_released = 1;
    nj_tb_pkg::nj_host_blk_store(NdmTSet, longint'(t_set));
    nj_tb_pkg::nj_host_blk_store(NdmTClear, longint'(t_clear));
    while (host.ctl.drain_rises == rises && n < ndm_wait) begin
      @(posedge vif.clk);
      n++;
    end
    face = longint'(host.ctl.host_bridge_waiting);
    if (host.ctl.drain_rises != rises) face |= FaceRose;
    nj_tb_pkg::nj_host_blk_store(NdmFace, face);
    if (host.dmi == null) return;
    for (int unsigned p = 0; p < ReleasePolls; p++) begin
      host.dmi.access(DmiDmstatus, 2'd1, 32'h0, status, rs);
      if (rs == 0 && !status[DmsNdmresetpending]) begin
        nj_tb_pkg::nj_host_blk_store(NdmTRelease, longint'(host.ctl.cycles));
        break;
      end
      repeat (5) @(posedge vif.clk);
    end
  endtask

  // A run of INCR writes with its W beats or BREADY held until the path behind the host
  // slave is full, cut by an ndmreset (mailbox kind NJ_HOST_WRITE_RUN_NDM; the writes, the
  // held channel, the trigger, the gap and the data from the host's block). AW, W and B run
  // as three threads; the pulse as a fourth. Every write's BRESP goes to the block.
  task automatic write_run_ndm(bit [31:0] addr);
    int unsigned trigger;
    int unsigned gap;
    bit [31:0] first;
    bit [31:0] last;
    if (held_w) host.error($sformatf("write run 0x%08h while a write's W beats are held", addr));
    run_addr = addr;
    run_writes = int'(nj_tb_pkg::nj_host_blk_word(NdmWrites));
    run_beats = int'(nj_tb_pkg::nj_host_blk_word(NdmWriteBeats));
    run_hold = int'(nj_tb_pkg::nj_host_blk_word(NdmHold));
    run_id0 = 4'(nj_tb_pkg::nj_host_blk_word(NdmId));
    trigger = int'(nj_tb_pkg::nj_host_blk_word(NdmTrigger));
    gap = int'(nj_tb_pkg::nj_host_blk_word(NdmGap));
    if (run_writes < 1 || run_beats < 1 || run_writes * run_beats > NdmMaxBeats ||
        run_hold > HoldB) begin
      host.error($sformatf("write run: %0d writes of %0d beats", run_writes, run_beats));
      host.timed_out = 1;
      return;
    end
    for (int unsigned k = 0; k < run_writes; k++) begin
      first = addr + 8 * run_beats * k;
      last = first + 8 * run_beats - 1;
      if (first[31:12] != last[31:12]) host.error($sformatf("write run: %0d crosses 4 KiB", k));
      nj_tb_pkg::nj_host_blk_store(NdmResp + int'(k), 64'd4);
    end
    run_aw_shown = 0;
    run_aw_taken = 0;
    run_w_taken = 0;
    run_b_taken = 0;
    run_slverr = 0;
    run_released = 0;
    run_abort = 0;
    run_answered = new[run_writes];
    run_ndm = new[run_writes];
    nj_tb_pkg::nj_host_blk_store(NdmTRelease, 0);
    @(posedge vif.clk);
    fork
      run_aw();
      run_w();
      run_b();
      run_pulse(trigger, gap);
    join
    nj_tb_pkg::nj_host_blk_store(NdmBTaken, longint'(run_b_taken));
    nj_tb_pkg::nj_host_blk_store(NdmSlverr, longint'(run_slverr));
    if (run_b_taken < run_writes) begin
      host.timed_out = 1;
      for (int unsigned k = 0; k < run_writes; k++) begin
        if (!run_answered[k]) host.port.abandon_write(run_id(k));
      end
    end
    $display("HOST AGENT: write run 0x%08h: %0d writes of %0d beats (hold %0d), %0d B, %0d SLVERR",
             addr, run_writes, run_beats, run_hold, run_b_taken, run_slverr);
    @(posedge vif.clk);
    host.idle();
  endtask
endclass
