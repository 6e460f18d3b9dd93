// tb_l1_ports: self-checking bench of nj_l1_icache through its ports only, written from
// the instruction-fetch chapter (L1 instruction cache, what a unit bench can rely on).
//
// The bench plays every L0 port (at most Cfg.L0Lines requests outstanding per port, one per
// line, request held until ready, no request while a flush is asked) and the AXI memory of
// the refill port (random AR ready, per-burst latency, interleaved R beats with gaps,
// SLVERR/DECERR on one beat of the lines of two error regions). Expected data from the
// memory image, word(addr) a hash of the address and a code version. Checked: every
// response answers an outstanding request of its port with the image's line or err; a
// clean response only for a line refilled since the last flush or reset; AR form, IDs and
// stability, no refill of a line already in flight, every AR for a requested line or its
// successor in the page; flush acks; idle_o against the activity seen at the ports.
// Phases: directed latencies, prefetch, merge, refill errors, flush and reset
// invalidation; random traffic; fence.i of one port under traffic; code update with a flush
// of every port; reset under traffic. Reads no internals, so it also runs on the partition's
// netlist (make pnr-smoke PART=nj_l1_icache). Plusargs: +seed=N, +cycles=N, +bp=percent.
`timescale 1ns / 1ps

`ifndef NJ_CFG_SEL
`define NJ_CFG_SEL 1
`endif

module tb_l1_ports;
  import nj_pkg::*;

  localparam nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::cfg_select(`NJ_CFG_SEL);
  localparam int unsigned N = Cfg.NumHarts;
  localparam int unsigned Entries = Cfg.L1MissEntries;
  localparam int unsigned MaxPending = Cfg.L0Lines;
  localparam int unsigned PageBits = 12 - $clog2(LineBytes);  // line-address bits of a page
  localparam int unsigned FixedLatency = 6;
  localparam int unsigned QuietSamples = 8;  // quiet samples after which idle_o must be high
  localparam int unsigned RspTimeout = 2000;
  // Line-address regions: the shared one crosses a 4 KiB page boundary.
  localparam logic [31:0] SharedBase = 32'h1000_0d00;
  localparam int unsigned SharedLines = 48;
  localparam logic [31:0] PrivBase = 32'h1100_0000;  // port p: + p * 4 KiB
  localparam int unsigned PrivLines = 16;
  localparam logic [31:0] SlverrBase = 32'h2000_0000;
  localparam logic [31:0] DecerrBase = 32'h2000_1000;
  localparam int unsigned ErrLines = 8;
  localparam logic [31:0] DirectBase = 32'h3000_0000;  // lines of the directed phases

  // ---------------------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #1 clk = !clk;

  logic          [N-1:0] req_valid;
  nj_l1_req_t    [N-1:0] req;
  logic          [N-1:0] req_ready;
  nj_l1_rsp_t    [N-1:0] rsp;
  logic          [N-1:0] flush_req;
  logic          [N-1:0] flush_ack;
  nj_axi_req_t           axi_req;
  nj_axi_rsp_t           axi_rsp;
  logic                  l1_miss;
  logic                  idle;

  nj_l1_icache #(
      .Cfg(Cfg)
  ) u_l1 (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .l0_req_valid_i(req_valid),
      .l0_req_i      (req),
      .l0_req_ready_o(req_ready),
      .l0_rsp_o      (rsp),
      .l0_flush_req_i(flush_req),
      .l0_flush_ack_o(flush_ack),
      .axi_req_o     (axi_req),
      .axi_rsp_i     (axi_rsp),
      .l1_miss_o     (l1_miss),
      .idle_o        (idle)
  );

  // ---------------------------------------------------------------------------------------
  // Memory image and error regions
  // ---------------------------------------------------------------------------------------
  int unsigned version;
  int unsigned errors;
  longint unsigned cycle;

  function automatic nj_line_addr_t line_of(logic [31:0] a);
    return a[31:5];
  endfunction

  function automatic logic [31:0] word_at(logic [31:0] a, int unsigned v);
    logic [31:0] x;
    x = {a[31:2], 2'b00} ^ (32'(v) * 32'h9e37_79b9);
    x = x ^ (x >> 15);
    x = x * 32'h2c1b_3c6d;
    x = x ^ (x >> 12);
    return x;
  endfunction

  function automatic logic [LineBits-1:0] line_at(nj_line_addr_t l, int unsigned v);
    logic [LineBits-1:0] d;
    for (int unsigned j = 0; j < LineBytes / 4; j++) begin
      d[32*j+:32] = word_at({l, 3'(j), 2'b00}, v);
    end
    return d;
  endfunction

  function automatic logic is_err_line(nj_line_addr_t l);
    return ((l >= line_of(SlverrBase)) && (l < line_of(SlverrBase) + ErrLines)) ||
        ((l >= line_of(DecerrBase)) && (l < line_of(DecerrBase) + ErrLines));
  endfunction

  task automatic fail(string msg);
    $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
  endtask

  // ---------------------------------------------------------------------------------------
  // Bench state, written only by the sampling block (rising edge) unless stated
  // ---------------------------------------------------------------------------------------
  longint unsigned pend            [N] [nj_line_addr_t];  // accepted, response due: cycle
  logic            acc             [N];  // request accepted at the last rising edge
  longint unsigned last_hs_cycle   [N];
  longint unsigned last_rsp_cycle  [N];
  logic            requested       [nj_line_addr_t];  // accepted from a port since reset
  logic            present         [nj_line_addr_t];  // refilled since the last clear
  int unsigned     ar_count        [nj_line_addr_t];  // AR handshakes per line
  logic            ack_seen        [N];
  longint unsigned ack_cycle       [N];
  int unsigned     quiet_run;  // consecutive samples without activity at the ports
  logic            busy_prev;
  longint unsigned last_busy_cycle;
  longint unsigned idle_rise_cycle;
  // Figures
  int unsigned     n_req;
  int unsigned     n_rsp;
  int unsigned     n_rsp_err;
  int unsigned     n_req_reset;  // accepted, then cut off by a reset
  int unsigned     n_merged_rsp;  // responses in the same cycle on more than one port
  int unsigned     n_ar;
  int unsigned     n_ar_pf;  // AR for a line no port was waiting for
  int unsigned     n_err_bursts;
  int unsigned     n_flush;
  int unsigned     n_miss_events;
  int unsigned     n_idle_cycles;

  // ---------------------------------------------------------------------------------------
  // AXI memory model (called from the sampling block, so its state is ordered with it)
  // ---------------------------------------------------------------------------------------
  typedef struct {
    logic [7:0]      id;
    nj_line_addr_t   line;
    int unsigned     beat;
    longint unsigned ready_at;
    int unsigned     err_beat;
    logic            err;
  } burst_t;

  burst_t      bursts[$];
  logic        fixed_latency_mode;
  int unsigned bp_pct;
  logic        ar_wait_q;  // AR valid and not accepted at the last edge
  nj_axi_ax_t  ar_held_q;

  task automatic axi_step();
    // AR: held and stable until ready, the documented form.
    if (ar_wait_q && (!axi_req.ar_valid || (axi_req.ar != ar_held_q))) begin
      fail("AR withdrawn or changed before ready");
    end
    ar_wait_q = axi_req.ar_valid && !axi_rsp.ar_ready;
    ar_held_q = axi_req.ar;
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      automatic burst_t b;
      automatic nj_line_addr_t l = line_of(axi_req.ar.addr);
      automatic logic waited = 1'b0;
      automatic logic asked;
      automatic logic pf_of_asked;
      if ((axi_req.ar.len != 8'd3) || (axi_req.ar.size != 3'd3) ||
          (axi_req.ar.burst != AxiBurstIncr) || (axi_req.ar.addr[4:0] != 5'd0) ||
          (axi_req.ar.cache != 4'b0010) || (axi_req.ar.prot != 3'b101) ||
          axi_req.ar.lock || (axi_req.ar.qos != 4'd0) || (axi_req.ar.id >= Entries)) begin
        fail($sformatf(
             "AR form: addr %h id %0d len %0d size %0d burst %0d cache %h prot %h",
             axi_req.ar.addr,
             axi_req.ar.id,
             axi_req.ar.len,
             axi_req.ar.size,
             axi_req.ar.burst,
             axi_req.ar.cache,
             axi_req.ar.prot
             ));
      end
      foreach (bursts[i]) begin
        if (bursts[i].id == axi_req.ar.id) fail("second burst outstanding with one ID");
        if (bursts[i].line == l) fail($sformatf("line %h refilled twice at once", l));
      end
      // A refill is for a line a port asked for, or the next-line prefetch of one.
      asked = requested.exists(l);
      pf_of_asked = requested.exists(l - 1'b1) && (l[PageBits-1:0] != '0);
      if (!asked && !pf_of_asked) begin
        fail($sformatf("AR for line %h, neither requested nor the successor of one", l));
      end
      for (int unsigned p = 0; p < N; p++) if (pend[p].exists(l)) waited = 1'b1;
      if (!waited) n_ar_pf++;
      b.id = axi_req.ar.id;
      b.line = l;
      b.beat = 0;
      b.ready_at = cycle + (fixed_latency_mode ? FixedLatency - 1 : $urandom_range(20));
      b.err_beat = $urandom_range(3);
      b.err = 1'b0;
      bursts.push_back(b);
      n_ar++;
      if (ar_count.exists(l)) ar_count[l]++;
      else ar_count[l] = 1;
    end
    if (axi_req.aw_valid || axi_req.w_valid) fail("the L1 issued a write");
    if (!axi_req.r_ready || !axi_req.b_ready) fail("r_ready or b_ready low");
    // R beat handshake (r_ready is always high).
    if (axi_rsp.r_valid) begin
      automatic int idx = -1;
      foreach (bursts[i]) if ((idx < 0) && (bursts[i].id == axi_rsp.r.id)) idx = i;
      if (axi_rsp.r.resp != AxiRespOkay) bursts[idx].err = 1'b1;
      bursts[idx].beat++;
      if (bursts[idx].beat == 4) begin
        if (bursts[idx].err) n_err_bursts++;
        else present[bursts[idx].line] = 1'b1;
        bursts.delete(idx);
      end
    end
    // Next R beat: random among the bursts whose data are due, so bursts interleave.
    begin
      automatic int pick = -1;
      foreach (bursts[i]) begin
        automatic logic coin = !fixed_latency_mode && ($urandom_range(1) == 0);
        if ((bursts[i].ready_at <= cycle) && ((pick < 0) || coin)) begin
          pick = i;
        end
      end
      if ((pick >= 0) && (fixed_latency_mode || ($urandom_range(99) >= bp_pct))) begin
        automatic logic [31:0] a = {bursts[pick].line, 5'd0} + 32'(bursts[pick].beat * 8);
        axi_rsp.r_valid <= 1'b1;
        axi_rsp.r.id <= bursts[pick].id;
        axi_rsp.r.data <= {word_at(a + 4, version), word_at(a, version)};
        axi_rsp.r.last <= (bursts[pick].beat == 3);
        axi_rsp.r.resp <= AxiRespOkay;
        if (is_err_line(bursts[pick].line) && (bursts[pick].beat == bursts[pick].err_beat)) begin
          axi_rsp.r.resp <= (bursts[pick].line >= line_of(DecerrBase)) ? AxiRespDecerr :
              AxiRespSlverr;
        end
      end else begin
        axi_rsp.r_valid <= 1'b0;
      end
    end
    axi_rsp.ar_ready <= fixed_latency_mode || ($urandom_range(99) >= bp_pct);
    axi_rsp.aw_ready <= 1'b0;
    axi_rsp.w_ready  <= 1'b0;
    axi_rsp.b_valid  <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------
  // Sampling block: responses, flush acks, request handshakes, AXI, idle_o
  // ---------------------------------------------------------------------------------------
  task automatic check_rsp(int unsigned p);
    nj_line_addr_t l = rsp[p].addr;
    if (!pend[p].exists(l)) begin
      fail($sformatf("port %0d: response for line %h, not requested", p, l));
      return;
    end
    if (rsp[p].err != is_err_line(l)) begin
      fail($sformatf("port %0d line %h: err %b expected %b", p, l, rsp[p].err, is_err_line(l)));
    end else if (!rsp[p].err) begin
      if (rsp[p].data != line_at(l, version)) begin
        fail($sformatf(
             "port %0d line %h: data %h expected %h", p, l, rsp[p].data, line_at(l, version)));
      end
      if (!present.exists(l)) begin
        fail($sformatf("port %0d line %h: clean response, not refilled since the clear", p, l));
      end
    end
    if (rsp[p].err) n_rsp_err++;
    n_rsp++;
    pend[p].delete(l);
    last_rsp_cycle[p] = cycle;
  endtask

  always @(posedge clk or negedge rst_n) begin : proc_sample
    if (!rst_n) begin
      // Bench and memory forget everything; the cache comes out of reset empty.
      axi_rsp <= '0;
      bursts.delete();
      requested.delete();
      present.delete();
      ar_wait_q = 1'b0;
      quiet_run = 0;
      busy_prev = 1'b1;
      for (int unsigned p = 0; p < N; p++) begin
        n_req_reset += pend[p].size();
        pend[p].delete();
        acc[p] = 1'b0;
      end
    end else begin
      automatic logic busy = 1'b0;
      automatic int unsigned nrsp = 0;
      // idle_o: low after any cycle with activity at the ports; while high nothing may
      // start; high after QuietSamples quiet cycles.
      if (idle) begin
        n_idle_cycles++;
        if (busy_prev) fail("idle_o high after a cycle with activity at the ports");
        if (|{axi_req.ar_valid, flush_ack}) fail("idle_o high with an AR or a flush ack");
        for (int unsigned p = 0; p < N; p++) begin
          if (rsp[p].valid) fail($sformatf("idle_o high with a response on port %0d", p));
        end
        if (idle_rise_cycle == 0) idle_rise_cycle = cycle;
      end else begin
        idle_rise_cycle = 0;
        if (quiet_run >= QuietSamples) begin
          fail($sformatf("idle_o low after %0d quiet cycles", quiet_run));
        end
      end
      if (l1_miss) n_miss_events++;
      // Flush acks: registered pulses, only to ports that ask; each one follows a clear of
      // every valid bit in the cycle before, and no lookup runs between the two.
      for (int unsigned p = 0; p < N; p++) begin
        if (flush_ack[p]) begin
          if (!flush_req[p]) fail($sformatf("flush ack to port %0d, which did not ask", p));
          if (ack_seen[p] && (ack_cycle[p] + 1 == cycle)) begin
            fail($sformatf("flush ack of port %0d longer than one cycle", p));
          end
          ack_seen[p]  = 1'b1;
          ack_cycle[p] = cycle;
          present.delete();
          n_flush++;
        end
      end
      // Responses.
      for (int unsigned p = 0; p < N; p++) begin
        if (rsp[p].valid) begin
          check_rsp(p);
          nrsp++;
        end
      end
      if (nrsp > 1) n_merged_rsp++;
      // Request handshakes.
      for (int unsigned p = 0; p < N; p++) begin
        acc[p] = 1'b0;
        if (req_ready[p] && !req_valid[p]) fail($sformatf("port %0d: ready without valid", p));
        if (req_valid[p] && req_ready[p]) begin
          if (pend[p].exists(req[p].addr)) fail("bench: second request for one line");
          pend[p][req[p].addr] = cycle;
          requested[req[p].addr] = 1'b1;
          acc[p] = 1'b1;
          last_hs_cycle[p] = cycle;
          n_req++;
        end
        foreach (pend[p][l]) begin
          if (pend[p][l] + RspTimeout == cycle) begin
            fail($sformatf("port %0d line %h: no response for %0d cycles", p, l, RspTimeout));
          end
        end
        if (req_valid[p] || flush_req[p] || flush_ack[p] || rsp[p].valid ||
            (pend[p].size() != 0)) begin
          busy = 1'b1;
        end
      end
      axi_step();
      if (axi_req.ar_valid || axi_rsp.r_valid || (bursts.size() != 0)) busy = 1'b1;
      busy_prev = busy;
      if (busy) begin
        quiet_run = 0;
        last_busy_cycle = cycle;
      end else begin
        quiet_run++;
      end
    end
    cycle++;
  end

  // ---------------------------------------------------------------------------------------
  // Port drivers (falling edge): random traffic, or the directed tasks (manual_mode)
  // ---------------------------------------------------------------------------------------
  logic          [N-1:0] port_run;
  logic          [N-1:0] port_hold;  // no new request (a flush is being prepared)
  logic                  manual_mode;
  nj_line_addr_t         next_seq    [N];
  int unsigned           req_pct;

  function automatic nj_line_addr_t random_line(int unsigned p);
    int unsigned r = $urandom_range(99);
    if (r < 3) return line_of(SlverrBase) + 27'($urandom_range(ErrLines - 1));
    if (r < 6) return line_of(DecerrBase) + 27'($urandom_range(ErrLines - 1));
    if (r < 60) return line_of(SharedBase) + 27'($urandom_range(SharedLines - 1));
    return line_of(PrivBase + 32'(p) * 32'h1000) + 27'($urandom_range(PrivLines - 1));
  endfunction

  always @(negedge clk) begin : proc_drive
    for (int unsigned p = 0; p < N; p++) begin
      if (!rst_n) begin
        req_valid[p] = 1'b0;
      end else if (manual_mode) begin
        // The directed tasks drive the ports.
      end else if (req_valid[p] && !acc[p]) begin
        // Held until ready.
      end else begin
        req_valid[p] = 1'b0;
        if (port_run[p] && !port_hold[p] && !flush_req[p] && (pend[p].size() < MaxPending) &&
            ($urandom_range(
                99
            ) < req_pct)) begin
          // Straight-line code (the next line) or a jump.
          automatic nj_line_addr_t l = ($urandom_range(99) < 55) ? next_seq[p] : random_line(p);
          next_seq[p] = l + 1'b1;
          if (!pend[p].exists(l)) begin
            req[p].addr  = l;
            req_valid[p] = 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Directed tasks (they wait on falling edges, where the sampled state is settled)
  // ---------------------------------------------------------------------------------------
  task automatic wait_quiet();
    int unsigned guard = 0;
    while (!idle && (guard < 5000)) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 5000) fail("idle_o did not rise");
    repeat (2) @(negedge clk);
  endtask

  // One lookup on port p, then wait until idle_o is high: latency from the handshake to
  // the response, refills started meanwhile (the line's and any prefetch).
  task automatic lookup(int unsigned p, nj_line_addr_t l, output int unsigned lat,
                        output int unsigned ars);
    int unsigned ar0 = n_ar;
    int unsigned guard = 0;
    @(negedge clk);
    req[p].addr  = l;
    req_valid[p] = 1'b1;
    do begin
      @(negedge clk);
      guard++;
    end while (!acc[p] && (guard < 1000));
    req_valid[p] = 1'b0;
    while (pend[p].exists(
        l
    ) && (guard < 1000)) begin
      @(negedge clk);
      guard++;
    end
    if (guard >= 1000) fail($sformatf("directed lookup of %h on port %0d timed out", l, p));
    lat = 32'(last_rsp_cycle[p] - last_hs_cycle[p]);
    wait_quiet();
    ars = n_ar - ar0;
  endtask

  function automatic logic pending(int unsigned p, nj_line_addr_t l);
    return pend[p].exists(l);
  endfunction

  function automatic int unsigned refills(nj_line_addr_t l);
    return ar_count.exists(l) ? ar_count[l] : 0;
  endfunction

  task automatic expect_eq(string what, int unsigned got, int unsigned exp);
    if (got != exp) fail($sformatf("%s: %0d, expected %0d", what, got, exp));
  endtask

  // Flush of the ports in mask as an L0 does it: no new request, wait for its responses,
  // raise the request, lower it in the cycle after the ack. Returns the cycles from the
  // request to the last ack.
  task automatic flush_ports(logic [N-1:0] mask, output int unsigned lat);
    logic [N-1:0] done;
    int unsigned guard = 0;
    longint unsigned t0;
    port_hold = port_hold | mask;
    for (int unsigned p = 0; p < N; p++) begin
      while (mask[p] && (req_valid[p] || (pend[p].size() != 0)) && (guard < 5000)) begin
        @(negedge clk);
        guard++;
      end
    end
    @(negedge clk);
    for (int unsigned p = 0; p < N; p++) if (mask[p]) ack_seen[p] = 1'b0;
    flush_req = flush_req | mask;
    t0 = cycle;
    done = '0;
    while ((done != mask) && (guard < 5000)) begin
      @(negedge clk);
      guard++;
      for (int unsigned p = 0; p < N; p++) begin
        if (mask[p] && !done[p] && ack_seen[p]) begin
          done[p] = 1'b1;
          flush_req[p] = 1'b0;
        end
      end
    end
    if (guard >= 5000) fail($sformatf("flush of ports %b did not complete", mask));
    lat = 0;
    for (int unsigned p = 0; p < N; p++) begin
      if (mask[p] && (32'(ack_cycle[p] - t0) > lat)) lat = 32'(ack_cycle[p] - t0);
    end
    port_hold = port_hold & ~mask;
  endtask

  task automatic phase_directed();
    nj_line_addr_t a = line_of(DirectBase);
    nj_line_addr_t page_last = line_of(DirectBase + 32'h2000) - 1'b1;
    nj_line_addr_t b = line_of(DirectBase + 32'h3000);
    nj_line_addr_t e = line_of(SlverrBase) + 27'd2;
    int unsigned lat;
    int unsigned ars;
    int unsigned ar0;
    int unsigned lat1;
    int unsigned idle_gap;
    fixed_latency_mode = 1'b1;
    manual_mode = 1'b1;
    wait_quiet();

    // Cold miss on port 0: one AR for the line, then the prefetch of the next line.
    lookup(0, a, lat, ars);
    $display("PERF l1_miss_latency = %0d cycles (handshake to response, d = %0d)", lat,
             FixedLatency);
    expect_eq("L1 miss latency (7 + d)", lat, 7 + FixedLatency);
    expect_eq("refills after a miss (the line and the next line)", ars, 2);
    expect_eq("refills of the missing line", ar_count[a], 1);
    expect_eq("prefetch refills of the next line", refills(a + 1'b1), 1);
    // Hit on port 1, then on port 0: no AR; idle_o rises two cycles after the response.
    lookup(1, a, lat, ars);
    $display("PERF l1_hit_latency = %0d cycles (handshake to response)", lat);
    expect_eq("L1 hit latency", lat, 2);
    expect_eq("refills after a hit", ars, 0);
    idle_gap = 32'(idle_rise_cycle - last_rsp_cycle[1]);
    $display("PERF idle_o_after_last_response = %0d cycles", idle_gap);
    expect_eq("idle_o rise after the response of a hit", idle_gap, 2);
    lookup(0, a, lat, ars);
    expect_eq("refills after a second hit", ars, 0);
    // First L0 hit on the prefetched line: a hit, and it prefetches the line after it.
    lookup(0, a + 1'b1, lat, ars);
    expect_eq("L1 hit latency on a prefetched line", lat, 2);
    expect_eq("refills after the first hit on a prefetched line", ars, 1);
    expect_eq("prefetch refills of line + 2", refills(a + 27'd2), 1);
    lookup(1, a + 1'b1, lat, ars);
    expect_eq("refills after a second hit on a prefetched line", ars, 0);
    // The last line of a page: no prefetch across the boundary.
    lookup(0, page_last, lat, ars);
    expect_eq("refills after a miss on a page's last line (no prefetch)", ars, 1);

    // Both ports miss on one line in the same cycle: one refill, both answered together.
    @(negedge clk);
    req[0].addr = b;
    req[1].addr = b;
    req_valid[1:0] = 2'b11;
    begin
      int unsigned guard = 0;
      logic [1:0] taken = '0;
      int unsigned merge_ar0 = n_ar;
      logic waiting = 1'b1;
      while (waiting && (guard < 1000)) begin
        @(negedge clk);
        guard++;
        for (int unsigned p = 0; p < 2; p++) begin
          if (acc[p]) begin
            taken[p] = 1'b1;
            req_valid[p] = 1'b0;
          end
        end
        waiting = (taken != 2'b11) || pending(0, b) || pending(1, b);
      end
      if (guard >= 1000) fail("merge: lookups not answered");
      expect_eq("merge: responses in the same cycle", (last_rsp_cycle[0] == last_rsp_cycle[1]), 1);
      wait_quiet();
      expect_eq("merge: refills of the line", ar_count[b], 1);
      $display(
          "PERF merge_two_ports = %0d refill, responses %0d and %0d cycles after the handshakes",
          ar_count[b], last_rsp_cycle[0] - last_hs_cycle[0], last_rsp_cycle[1] - last_hs_cycle[1]);
      expect_eq("merge: refills (the line and the next line)", n_ar - merge_ar0, 2);
    end

    // Refill error: err to the port, the line not allocated (a second lookup refills again).
    lookup(0, e, lat, ars);
    lookup(1, e, lat, ars);
    expect_eq("refills of an error line looked up twice", ar_count[e], 2);

    // Flush of port 0: every line misses afterwards.
    flush_ports(2'b01, lat1);
    $display("PERF flush_request_to_ack = %0d cycles (idle cache)", lat1);
    expect_eq("flush request to ack (idle cache)", lat1, 3);
    ar0 = refills(a);
    lookup(1, a, lat, ars);
    expect_eq("refills of a line looked up after a flush", refills(a) - ar0, 1);
    expect_eq("L1 miss latency after a flush", lat, 7 + FixedLatency);
    fixed_latency_mode = 1'b0;
    manual_mode = 1'b0;
  endtask

  // Reset with the cache filled: afterwards the lines refill again.
  task automatic reset_and_check(nj_line_addr_t l);
    int unsigned ar0;
    int unsigned lat;
    int unsigned ars;
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    if (idle) fail("idle_o high in reset");
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    if (l != '0) begin
      manual_mode = 1'b1;
      wait_quiet();
      ar0 = refills(l);
      lookup(0, l, lat, ars);
      expect_eq("refills of a line looked up after reset", refills(l) - ar0, 1);
      manual_mode = 1'b0;
    end
  endtask

  // Random traffic; now and then every port pauses (a core asleep), so idle_o rises and
  // falls under traffic.
  task automatic run_traffic(int unsigned ncycles);
    port_run = '1;
    for (int unsigned c = 0; c < ncycles; c++) begin
      @(negedge clk);
      if ($urandom_range(999) < 2) begin
        port_run = '0;
        repeat ($urandom_range(40, 10)) @(negedge clk);
        port_run = '1;
      end
    end
  endtask

  task automatic stop_traffic();
    port_run = '0;
    wait_quiet();
  endtask

  initial begin : proc_timeout
    #(10ms);
    $display("TEST FAILED: timeout at cycle %0d", cycle);
    $fatal(1);
  end

  initial begin : proc_main
    int unsigned seed;
    int unsigned ncycles;
    int unsigned lat;
    int unsigned lat1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", ncycles)) ncycles = 20000;
    if (!$value$plusargs("bp=%d", bp_pct)) bp_pct = 30;
    void'($urandom(seed));
    $display("tb_l1_ports: %0d ports, L1 %0d B %0d-way, %0d miss entries, seed %0d, bp %0d %%", N,
             Cfg.L1Bytes, Cfg.L1Ways, Entries, seed, bp_pct);
    errors = 0;
    cycle = 0;
    version = 1;
    req_pct = 70;
    fixed_latency_mode = 1'b0;
    manual_mode = 1'b0;
    port_run = '0;
    port_hold = '0;
    flush_req = '0;
    req_valid = '0;
    req = '0;
    idle_rise_cycle = 0;
    last_busy_cycle = 0;
    n_req = 0;
    n_rsp = 0;
    n_rsp_err = 0;
    n_req_reset = 0;
    n_merged_rsp = 0;
    n_ar = 0;
    n_ar_pf = 0;
    n_err_bursts = 0;
    n_flush = 0;
    n_miss_events = 0;
    n_idle_cycles = 0;
    for (int unsigned p = 0; p < N; p++) begin
      next_seq[p] = line_of(PrivBase + 32'(p) * 32'h1000);
      ack_seen[p] = 1'b0;
      ack_cycle[p] = 0;
      last_hs_cycle[p] = 0;
      last_rsp_cycle[p] = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (idle) fail("idle_o high in reset");
    rst_n = 1'b1;

    phase_directed();
    $display("tb_l1_ports: directed phase done (%0d errors)", errors);

    run_traffic(ncycles);
    $display("tb_l1_ports: random traffic done, %0d requests", n_req);

    // fence.i of one port while the other keeps fetching.
    for (int i = 0; i < 6; i++) begin
      repeat (150) @(negedge clk);
      flush_ports(N'(1) << (i % N), lat);
    end
    // Overlapping flushes: port 1 asks while port 0's flush drains.
    for (int i = 0; i < 3; i++) begin
      repeat (150) @(negedge clk);
      fork
        flush_ports(2'b01, lat);
        begin
          repeat (1 + i) @(negedge clk);
          flush_ports(2'b10, lat1);
        end
      join
    end
    stop_traffic();
    $display("tb_l1_ports: fence.i under traffic done");

    // Code update: the memory changes while everything is quiet, every port flushes.
    version++;
    flush_ports('1, lat);
    run_traffic(ncycles / 2);
    $display("tb_l1_ports: code update and flush done");

    // Reset under traffic, then a line cached before the reset must refill.
    repeat (100) @(negedge clk);
    port_run = '0;
    reset_and_check(line_of(SharedBase) + 27'd5);
    run_traffic(ncycles / 4);
    stop_traffic();
    // A second reset right under traffic (ports stay active through it).
    port_run = '1;
    repeat (37) @(negedge clk);
    reset_and_check('0);
    run_traffic(ncycles / 4);
    stop_traffic();

    for (int unsigned p = 0; p < N; p++) begin
      if (pend[p].size() != 0)
        fail($sformatf("port %0d: %0d responses missing", p, pend[p].size()));
    end
    if (n_req != n_rsp + n_req_reset) begin
      fail($sformatf("%0d requests, %0d responses, %0d cut off by reset", n_req, n_rsp, n_req_reset
           ));
    end
    if (n_rsp_err == 0) fail("no error response seen");
    if (n_merged_rsp == 0) fail("no response to two ports in one cycle");
    $display("tb_l1_ports: %0d requests (%0d cut off by reset), %0d responses checked (%0d err)",
             n_req, n_req_reset, n_rsp, n_rsp_err);
    $display("tb_l1_ports: %0d cycles with responses to both ports", n_merged_rsp);
    $display("tb_l1_ports: %0d refills (%0d prefetch, %0d with an error response), %0d flush acks",
             n_ar, n_ar_pf, n_err_bursts, n_flush);
    $display("tb_l1_ports: %0d l1_miss_o pulses, idle_o high %0d of %0d cycles", n_miss_events,
             n_idle_cycles, cycle);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("tb_l1_ports: end at cycle %0d", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
