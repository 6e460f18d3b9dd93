// tb_fetch: self-checking bench of the fetch path (one nj_l0 per hart and the shared
// nj_l1_icache), written from the instruction-fetch chapter of the documentation.
//
// Each hart's fetch process walks its code (straight lines with random jumps; harts 0 to 3
// share one region, the others have their own, so lines are fetched by several cores at
// once and the L1 evicts), holds its PC until the L0 hits and checks the instruction
// against the memory model: word(addr) is a hash of the address and a code version. An AXI
// memory model serves the refills with random latency, random R gaps, interleaved bursts
// and SLVERR/DECERR regions (those lines must come back with err). Phases: latency
// measurement with one hart and fixed memory latency; random traffic with parity errors
// injected into the L1 SRAMs; fence.i of one hart under traffic; a code update followed by
// a flush of every hart (new code must be seen); reset under traffic. Plusargs: +seed=N,
// +cycles=N.
`timescale 1ns / 1ps

`ifndef NJ_CFG_SEL
`define NJ_CFG_SEL 0
`endif

module tb_fetch;
  import nj_pkg::*;

  localparam nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::cfg_select(`NJ_CFG_SEL);
  localparam int unsigned N = Cfg.NumHarts;
  localparam int unsigned Ways = Cfg.L1Ways;
  localparam int unsigned Sets = Cfg.L1Bytes / (32 * Cfg.L1Ways);
  localparam logic [31:0] CodeBase = 32'h1000_0000;
  localparam logic [31:0] RegionBytes = 32'h800;
  localparam logic [31:0] SlverrBase = 32'h2000_0000;
  localparam logic [31:0] DecerrBase = 32'h2000_1000;
  localparam logic [31:0] ErrBytes = 32'h100;
  localparam int unsigned FixedLatency = 6;

  // ---------------------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #1 clk = !clk;

  nj_fetch_req_t [N-1:0] fetch_req;
  nj_fetch_rsp_t [N-1:0] fetch_rsp;
  logic          [N-1:0] flush;
  logic          [N-1:0] flush_done;
  logic          [N-1:0] l1_req_valid;
  nj_l1_req_t    [N-1:0] l1_req;
  logic          [N-1:0] l1_req_ready;
  nj_l1_rsp_t    [N-1:0] l1_rsp;
  logic          [N-1:0] l1_flush_req;
  logic          [N-1:0] l1_flush_ack;
  logic          [N-1:0] l0_miss;
  logic                  l1_miss;
  nj_axi_req_t           axi_req;
  nj_axi_rsp_t           axi_rsp;

  for (genvar h = 0; h < N; h++) begin : gen_l0
    nj_l0 #(
        .Cfg(Cfg)
    ) u_l0 (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .fetch_req_i   (fetch_req[h]),
        .fetch_rsp_o   (fetch_rsp[h]),
        .flush_i       (flush[h]),
        .flush_done_o  (flush_done[h]),
        .l1_req_valid_o(l1_req_valid[h]),
        .l1_req_o      (l1_req[h]),
        .l1_req_ready_i(l1_req_ready[h]),
        .l1_rsp_i      (l1_rsp[h]),
        .l1_flush_req_o(l1_flush_req[h]),
        .l1_flush_ack_i(l1_flush_ack[h]),
        .l0_miss_o     (l0_miss[h])
    );
  end

  nj_l1_icache #(
      .Cfg(Cfg)
  ) u_l1 (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .l0_req_valid_i(l1_req_valid),
      .l0_req_i      (l1_req),
      .l0_req_ready_o(l1_req_ready),
      .l0_rsp_o      (l1_rsp),
      .l0_flush_req_i(l1_flush_req),
      .l0_flush_ack_o(l1_flush_ack),
      .axi_req_o     (axi_req),
      .axi_rsp_i     (axi_rsp),
      .l1_miss_o     (l1_miss)
  );

  // ---------------------------------------------------------------------------------------
  // Memory model
  // ---------------------------------------------------------------------------------------
  int unsigned version;
  int unsigned errors;
  longint unsigned cycle;

  function automatic logic [31:0] word_at(logic [31:0] a, int unsigned v);
    logic [31:0] x;
    x = {a[31:2], 2'b00} ^ (32'(v) * 32'h9e37_79b9);
    x = x ^ (x >> 15);
    x = x * 32'h2c1b_3c6d;
    x = x ^ (x >> 12);
    return x;
  endfunction

  function automatic logic is_err_addr(logic [31:0] a);
    return ((a >= SlverrBase) && (a < SlverrBase + ErrBytes)) ||
           ((a >= DecerrBase) && (a < DecerrBase + ErrBytes));
  endfunction

  task automatic fail(string msg);
    $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
  endtask

  // ---------------------------------------------------------------------------------------
  // AXI memory (cluster clock): random AR ready, per-burst latency, interleaved R beats
  // ---------------------------------------------------------------------------------------
  typedef struct {
    logic [7:0]      id;
    logic [31:0]     addr;
    int unsigned     beat;
    longint unsigned ready_at;
    int unsigned     err_beat;  // beat that carries the error (error regions only)
  } burst_t;

  burst_t      bursts[$];
  logic        fixed_latency_mode;
  int unsigned bp_pct;
  int unsigned axi_bursts;

  always @(posedge clk or negedge rst_n) begin : proc_axi_mem
    if (!rst_n) begin
      axi_rsp <= '0;
      bursts.delete();
    end else begin
      // AR handshake and checks of the refill burst's form.
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        automatic burst_t b;
        if ((axi_req.ar.len != 8'd3) || (axi_req.ar.size != 3'd3) ||
            (axi_req.ar.burst != AxiBurstIncr) || (axi_req.ar.addr[4:0] != 5'd0)) begin
          fail($sformatf(
               "refill AR form: addr %h len %0d size %0d burst %0d",
               axi_req.ar.addr,
               axi_req.ar.len,
               axi_req.ar.size,
               axi_req.ar.burst
               ));
        end
        foreach (bursts[i]) begin
          if (bursts[i].id == axi_req.ar.id) fail("second burst outstanding with one ID");
        end
        b.id = axi_req.ar.id;
        b.addr = axi_req.ar.addr;
        b.beat = 0;
        // A beat presented at the edge ending cycle ready_at is valid in the next cycle:
        // FixedLatency cycles after the AR handshake.
        b.ready_at = cycle + (fixed_latency_mode ? FixedLatency - 1 : $urandom_range(20));
        b.err_beat = $urandom_range(3);
        bursts.push_back(b);
        axi_bursts++;
      end
      if (axi_req.aw_valid || axi_req.w_valid) fail("the L1 issued a write");
      // R beat handshake.
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        int idx;
        idx = -1;
        foreach (bursts[i]) if ((idx < 0) && (bursts[i].id == axi_rsp.r.id)) idx = i;
        bursts[idx].beat++;
        if (bursts[idx].beat == 4) bursts.delete(idx);
      end
      if (axi_rsp.r_valid && !axi_req.r_ready) begin
        // Hold the beat (the L1 keeps r_ready high; this branch only keeps AXI rules).
      end else begin
        int pick;
        pick = -1;
        // Pick a burst whose data is due; random among them so bursts interleave.
        foreach (bursts[i]) begin
          // In the measurement phase bursts are served in order, without interleaving.
          if ((bursts[i].ready_at <= cycle) &&
              ((pick < 0) || (!fixed_latency_mode && ($urandom_range(
                  1
              ) == 0)))) begin
            pick = i;
          end
        end
        if ((pick >= 0) && (fixed_latency_mode || ($urandom_range(99) >= bp_pct))) begin
          automatic logic [31:0] a = bursts[pick].addr + 32'(bursts[pick].beat * 8);
          automatic logic err_region = is_err_addr(bursts[pick].addr);
          axi_rsp.r_valid <= 1'b1;
          axi_rsp.r.id <= bursts[pick].id;
          axi_rsp.r.data <= {word_at(a + 4, version), word_at(a, version)};
          axi_rsp.r.last <= (bursts[pick].beat == 3);
          axi_rsp.r.resp <= AxiRespOkay;
          if (err_region && (bursts[pick].beat == bursts[pick].err_beat)) begin
            axi_rsp.r.resp <= (bursts[pick].addr >= DecerrBase) ? AxiRespDecerr : AxiRespSlverr;
          end
        end else begin
          axi_rsp.r_valid <= 1'b0;
        end
      end
      axi_rsp.ar_ready <= fixed_latency_mode || ($urandom_range(99) >= bp_pct);
      axi_rsp.aw_ready <= 1'b0;
      axi_rsp.w_ready <= 1'b0;
      axi_rsp.b_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Per-hart fetch processes
  // ---------------------------------------------------------------------------------------
  logic        [N-1:0] hart_run;  // fetch enabled
  logic                manual_mode;  // fetch ports driven by the measurement tasks
  logic [31:0] pc[N];
  int unsigned fetched[N];
  int unsigned err_fetched[N];
  int unsigned stall[N];  // cycles the current PC has waited
  int unsigned jump_pct;

  function automatic logic [31:0] region_base(int unsigned h);
    return (h < 4) ? CodeBase : CodeBase + 32'(h - 3) * RegionBytes;
  endfunction

  function automatic logic [31:0] random_target(int unsigned h);
    int unsigned r = $urandom_range(99);
    if (r < 3) return SlverrBase + 32'($urandom_range(ErrBytes / 4 - 1)) * 4;
    if (r < 5) return DecerrBase + 32'($urandom_range(ErrBytes / 4 - 1)) * 4;
    return region_base(h) + 32'($urandom_range(RegionBytes / 4 - 1)) * 4;
  endfunction

  for (genvar h = 0; h < N; h++) begin : gen_hart
    // Sample at the rising edge: the L0 answers combinationally from the PC register.
    always @(posedge clk) begin : proc_check
      if (rst_n && fetch_req[h].valid) begin
        if (fetch_rsp[h].valid) begin
          automatic logic exp_err = is_err_addr(fetch_req[h].addr);
          if (fetch_rsp[h].err != exp_err) begin
            fail($sformatf(
                 "hart %0d pc %h: err %b expected %b",
                 h,
                 fetch_req[h].addr,
                 fetch_rsp[h].err,
                 exp_err
                 ));
          end else if (!exp_err && (fetch_rsp[h].instr != word_at(
                  fetch_req[h].addr, version
              ))) begin
            fail($sformatf(
                 "hart %0d pc %h: instr %h expected %h",
                 h,
                 fetch_req[h].addr,
                 fetch_rsp[h].instr,
                 word_at(
                     fetch_req[h].addr, version
                 )
                 ));
          end
          fetched[h]++;
          if (exp_err) err_fetched[h]++;
          stall[h] = 0;
        end else begin
          stall[h]++;
          if (stall[h] > 2000) begin
            fail($sformatf("hart %0d pc %h: no hit for 2000 cycles", h, fetch_req[h].addr));
            stall[h] = 0;
          end
        end
      end
    end

    // Drive at the falling edge: next PC after a hit, otherwise hold.
    always @(negedge clk) begin : proc_drive
      if (!rst_n) begin
        fetch_req[h].valid = 1'b0;
      end else if (manual_mode) begin
        // The measurement phase drives the fetch ports itself.
      end else if (fetch_req[h].valid && !stall_cleared(h)) begin
        // Still waiting: hold the PC.
      end else if (hart_run[h] && !flush[h]) begin
        if (fetch_req[h].valid) begin
          if ($urandom_range(99) < jump_pct) pc[h] = random_target(h);
          else if (is_err_addr(pc[h])) pc[h] = random_target(h);
          else pc[h] = pc[h] + 4;
          if ((pc[h] >= region_base(h) + RegionBytes) && !is_err_addr(pc[h])) begin
            pc[h] = region_base(h);
          end
        end
        fetch_req[h].addr = pc[h];
        fetch_req[h].valid = ($urandom_range(99) >= 5);
      end else begin
        fetch_req[h].valid = 1'b0;
      end
    end
  end

  // A hit at the last rising edge leaves stall at zero.
  function automatic logic stall_cleared(int unsigned h);
    return stall[h] == 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Parity error injection into the L1 SRAMs (one bit, each (way, set) at most once)
  // ---------------------------------------------------------------------------------------
  logic        inj_req;
  int unsigned inj_way;
  logic        inj_meta;
  int unsigned inj_set;
  int unsigned inj_bit;
  logic        inj_used[Ways][Sets];
  int unsigned injections;

  for (genvar w = 0; w < Ways; w++) begin : gen_inject
    always @(posedge clk) begin : proc_inject
      if (inj_req && (inj_way == w)) begin
        if (inj_meta) begin
          u_l1.gen_way[w].u_meta_sram.inject_flip($clog2(Sets)'(inj_set), (LineAddrWidth - $clog2(
                                                  Sets) + 9)'(1) << inj_bit);
        end else begin
          u_l1.gen_way[w].u_data_sram.inject_flip($clog2(Sets)'(inj_set), LineBits'(1) << inj_bit);
        end
      end
    end
  end

  task automatic inject_random();
    int unsigned w = $urandom_range(Ways - 1);
    int unsigned s = $urandom_range(Sets - 1);
    if (inj_used[w][s]) return;
    inj_used[w][s] = 1'b1;
    @(negedge clk);
    inj_way = w;
    inj_set = s;
    inj_meta = ($urandom_range(3) == 0);
    inj_bit = inj_meta ? $urandom_range(LineAddrWidth - $clog2(Sets) - 1) : $urandom_range(255);
    inj_req = 1'b1;
    @(negedge clk);
    inj_req = 1'b0;
    injections++;
  endtask

  // ---------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------
  task automatic wait_axi_idle();
    int unsigned guard = 0;
    while (((bursts.size() != 0) || axi_req.ar_valid) && (guard < 5000)) begin
      @(posedge clk);
      guard++;
    end
    repeat (10) @(posedge clk);
  endtask

  task automatic flush_harts(logic [N-1:0] mask);
    logic [N-1:0] done;
    int unsigned guard;
    @(negedge clk);
    flush = flush | mask;
    done = '0;
    guard = 0;
    while (((done & mask) != mask) && (guard < 5000)) begin
      @(posedge clk);
      done |= flush_done & mask;
      guard++;
    end
    if (guard >= 5000) fail($sformatf("flush of harts %b did not complete", mask));
    @(negedge clk);
    flush = flush & ~mask;
  endtask

  // Cycles from presenting a PC until its hit, for one hart alone.
  task automatic measure_fetch(int unsigned h, logic [31:0] addr, output int unsigned stalls);
    @(negedge clk);
    pc[h] = addr;
    fetch_req[h].addr = addr;
    fetch_req[h].valid = 1'b1;
    stalls = 0;
    @(posedge clk);
    while (!fetch_rsp[h].valid && (stalls < 1000)) begin
      stalls++;
      @(posedge clk);
    end
    if (stalls >= 1000) fail($sformatf("hart %0d: no hit at %h during measurement", h, addr));
    @(negedge clk);
    fetch_req[h].valid = 1'b0;
    repeat (30) @(posedge clk);
  endtask

  task automatic phase_measure();
    int unsigned s_miss;
    int unsigned s_next;
    int unsigned s_l1hit;
    logic [31:0] line = CodeBase + 32'h400;
    fixed_latency_mode = 1'b1;
    hart_run = '0;
    manual_mode = 1'b1;
    measure_fetch(0, line, s_miss);
    // The next line was prefetched by the L0 during the miss.
    measure_fetch(0, line + 32, s_next);
    // Hart 1's L0 misses on a line the L1 holds.
    measure_fetch(1, line, s_l1hit);
    $display("PERF l0_miss_l1_miss_stall = %0d cycles (memory latency %0d)", s_miss, FixedLatency);
    $display("PERF l0_miss_l1_hit_stall = %0d cycles", s_l1hit);
    $display("PERF next_line_after_miss_stall = %0d cycles", s_next);
    $display("PERF l1_hit_latency = %0d cycles (request handshake to response)", l1_hit_latency);
    $display("PERF l1_miss_latency = %0d cycles (request handshake to response)", l1_miss_latency);
    // The documented values (fetch chapter, latency table).
    if (s_l1hit != 3)
      fail($sformatf("L0 miss with L1 hit stalled %0d cycles, documented 3", s_l1hit));
    if (s_miss != 8 + FixedLatency) begin
      fail($sformatf(
           "L0 miss with L1 miss stalled %0d cycles, documented %0d", s_miss, 8 + FixedLatency));
    end
    fixed_latency_mode = 1'b0;
    manual_mode = 1'b0;
  endtask

  // A loop of Cfg.L0Lines lines on hart 0 alone, fetched as the core does: at the loop's end
  // the fall-through word past the backward branch is presented for one cycle before the
  // redirect. After the first two iterations every fetch must hit in the L0 (neither the
  // next-line prefetch nor that fall-through fetch may replace a line of the loop). Counts
  // demand misses and stall cycles of the later iterations.
  task automatic phase_loop(int unsigned lines, output int unsigned misses,
                            output int unsigned stalls);
    localparam int unsigned Iterations = 6;
    int unsigned LoopWords = lines * 8;
    logic [31:0] base = CodeBase + 32'h200 + 32'(lines) * 32'h400;
    int unsigned waited;
    hart_run = '0;
    manual_mode = 1'b1;
    misses = 0;
    stalls = 0;
    for (int unsigned it = 0; it < Iterations; it++) begin
      for (int unsigned w = 0; w < LoopWords; w++) begin
        @(negedge clk);
        pc[0] = base + 32'(4 * w);
        fetch_req[0].addr = pc[0];
        fetch_req[0].valid = 1'b1;
        waited = 0;
        @(posedge clk);
        while (!fetch_rsp[0].valid && (waited < 1000)) begin
          if (it >= 2) stalls++;
          if ((it >= 2) && l0_miss[0]) misses++;
          waited++;
          @(posedge clk);
        end
        if ((it >= 2) && l0_miss[0]) misses++;
        if (waited >= 1000) fail($sformatf("loop phase: no hit at %h", pc[0]));
      end
      // The fall-through fetch, discarded by the redirect one cycle later.
      @(negedge clk);
      fetch_req[0].addr = base + 32'(4 * LoopWords);
      @(posedge clk);
    end
    @(negedge clk);
    fetch_req[0].valid = 1'b0;
    repeat (30) @(posedge clk);
    manual_mode = 1'b0;
  endtask

  // L1 latency monitor on port 0 and 1: handshake to response, first ones after measure.
  int unsigned l1_hit_latency;
  int unsigned l1_miss_latency;
  longint unsigned port_hs_cycle[N][nj_line_addr_t];
  int unsigned port_axi_before[N][nj_line_addr_t];

  always @(posedge clk) begin : proc_l1_latency
    for (int h = 0; h < 2 && h < N; h++) begin
      if (l1_req_valid[h] && l1_req_ready[h]) begin
        port_hs_cycle[h][l1_req[h].addr] = cycle;
        port_axi_before[h][l1_req[h].addr] = axi_bursts;
      end
      if (l1_rsp[h].valid && fixed_latency_mode && port_hs_cycle[h].exists(l1_rsp[h].addr)) begin
        if (axi_bursts == port_axi_before[h][l1_rsp[h].addr]) begin
          if (l1_hit_latency == 0) begin
            l1_hit_latency = 32'(cycle - port_hs_cycle[h][l1_rsp[h].addr]);
          end
        end else if (l1_miss_latency == 0) begin
          l1_miss_latency = 32'(cycle - port_hs_cycle[h][l1_rsp[h].addr]);
        end
      end
    end
  end

  always @(posedge clk) begin : proc_cycle
    cycle++;
  end

  task automatic run_traffic(int unsigned ncycles, logic with_injection);
    hart_run = '1;
    for (int unsigned c = 0; c < ncycles; c++) begin
      @(negedge clk);
      if (with_injection && ($urandom_range(999) < 5)) inject_random();
    end
  endtask

  task automatic stop_harts();
    hart_run = '0;
    repeat (2500) begin
      @(posedge clk);
      if (fetch_req == '0) break;
    end
    wait_axi_idle();
  endtask

  initial begin : proc_timeout
    #(5ms);
    $display("TEST FAILED: timeout at cycle %0d", cycle);
    $fatal(1);
  end

  initial begin : proc_main
    int unsigned seed;
    int unsigned ncycles;
    int unsigned total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", ncycles)) ncycles = 20000;
    void'($urandom(seed));
    $display("tb_fetch: %0d harts, L1 %0d B %0d-way, seed %0d", N, Cfg.L1Bytes, Ways, seed);
    errors = 0;
    cycle = 0;
    version = 1;
    bp_pct = 30;
    jump_pct = 8;
    injections = 0;
    axi_bursts = 0;
    l1_hit_latency = 0;
    l1_miss_latency = 0;
    fixed_latency_mode = 1'b0;
    inj_req = 1'b0;
    flush = '0;
    hart_run = '0;
    manual_mode = 1'b0;
    foreach (inj_used[w, s]) inj_used[w][s] = 1'b0;
    for (int h = 0; h < N; h++) begin
      fetch_req[h] = '0;
      pc[h] = region_base(h);
      fetched[h] = 0;
      err_fetched[h] = 0;
      stall[h] = 0;
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    phase_measure();
    begin : blk_loops
      int unsigned misses;
      int unsigned stalls;
      // A loop that fits: no miss and no stall after warm-up.
      phase_loop(Cfg.L0Lines, misses, stalls);
      $display("PERF l0_loop_%0d_lines_misses_after_first_iterations = %0d (stall cycles %0d)",
               Cfg.L0Lines, misses, stalls);
      if ((misses != 0) || (stalls != 0)) begin
        fail($sformatf(
             "loop of %0d lines: %0d L0 misses, %0d stall cycles after warm-up",
             Cfg.L0Lines,
             misses,
             stalls
             ));
      end
      // A longer loop is served by the prefetch: at most one demand miss per iteration (the
      // loop head after the backward jump).
      phase_loop(Cfg.L0Lines + 2, misses, stalls);
      $display("PERF l0_loop_%0d_lines_misses_after_first_iterations = %0d (stall cycles %0d)",
               Cfg.L0Lines + 2, misses, stalls);
      if (misses > 4) begin
        fail($sformatf(
             "loop of %0d lines: %0d L0 misses in 4 iterations after warm-up",
             Cfg.L0Lines + 2,
             misses
             ));
      end
    end

    run_traffic(ncycles, 1'b1);
    $display("tb_fetch: random traffic done, %0d parity errors injected", injections);

    // fence.i of one hart while the others keep fetching.
    hart_run = '1;
    for (int i = 0; i < 5; i++) begin
      repeat (200) @(negedge clk);
      flush_harts(N'(1) << (i % N));
    end
    $display("tb_fetch: fence.i under traffic done");

    // Code update: every hart stops, memory changes, every hart flushes, new code runs.
    stop_harts();
    version++;
    flush_harts('1);
    run_traffic(ncycles / 2, 1'b0);
    $display("tb_fetch: code update and flush done");

    // Reset under traffic.
    repeat (100) @(negedge clk);
    rst_n = 1'b0;
    hart_run = '0;
    repeat (3) @(negedge clk);
    for (int h = 0; h < N; h++) stall[h] = 0;
    rst_n = 1'b1;
    run_traffic(ncycles / 4, 1'b0);
    stop_harts();

    total = 0;
    for (int h = 0; h < N; h++) begin
      total += fetched[h];
      if (fetched[h] < 100)
        fail($sformatf("hart %0d fetched only %0d instructions", h, fetched[h]));
      if (err_fetched[h] == 0) $display("note: hart %0d never fetched from an error line", h);
    end
    $display("tb_fetch: %0d instructions checked, %0d refill bursts", total, axi_bursts);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
