// tb_tcdm_aging: arbitration and starvation-bound bench of nj_tcdm_xbar, written from the
// TCDM chapter ("Arbitration" and "Starvation bound").
//
// A reference model of the chapter's rules (per-port age counter saturating at
// AgeThreshold, old class, round robin above the last winner, mask moved on a grant only,
// out-of-range requests granted at once, nothing granted under hold or to a busy bank)
// predicts every grant of every cycle, and the bench checks:
//   * each cycle's grants equal the model's (one-hot per bank, old class first);
//   * aged requests: while an old request waits at a bank, every grant of that bank goes
//     to an old request, and at most P - 1 other grants precede its own;
//   * every request is granted within AgeThreshold + 2 + 3 * (P - 1) cycles of its first
//     cycle, not counting cycles under hold (the chapter's bound; a bank busy with a
//     merge takes two cycles after a partial-write or AMO grant).
// Phases: a directed one (a request at port 0 left below the round-robin pointer while
// fresh requests keep arriving above it), a saturation of one bank by every port, random
// traffic at three request rates with partial writes, out-of-range requests and hold
// bursts, and a reset under traffic. Plusargs: +seed=N, +cycles=N (per random rate).
`timescale 1ns / 1ps

`ifndef NJ_CFG_SEL
`define NJ_CFG_SEL 0
`endif

// The bench's own code is not measured (the coverage target is the RTL).
// verilator coverage_off
module tb_tcdm_aging;
  import nj_pkg::*;

  localparam nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::cfg_select(`NJ_CFG_SEL);
  localparam int unsigned P = nj_cfg_pkg::tcdm_ports(Cfg);
  localparam int unsigned B = Cfg.TcdmBanks;
  localparam int unsigned W = Cfg.TcdmBytes / 8;
  localparam int unsigned BankBits = $clog2(B);
  localparam int unsigned PortIdxWidth = $clog2(P);
  localparam int unsigned AgeThreshold = 8;
  localparam int unsigned StarveBound = AgeThreshold + 2 + 3 * (P - 1);
  localparam int unsigned BusyCycles = 2;

  logic clk;
  logic rst_n;
  logic hold;
  initial clk = 1'b0;
  always #1 clk = !clk;

  logic         [P-1:0]                 req_valid;
  nj_tcdm_req_t [P-1:0]                 req;
  logic         [P-1:0]                 gnt;
  nj_tcdm_rsp_t [P-1:0]                 rsp;
  logic         [B-1:0]                 bank_req_valid;
  nj_tcdm_req_t [B-1:0]                 bank_req;
  logic         [B-1:0][PortIdxWidth-1:0] bank_port;
  logic         [B-1:0]                 bank_busy;
  nj_tcdm_rsp_t [B-1:0]                 bank_rsp;

  // Bank responses: valid two cycles after each grant (s0 to s2), as the banks answer.
  logic [B-1:0] bank_valid_s1_q;
  logic [B-1:0] bank_valid_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_valid_s1_q <= '0;
      bank_valid_s2_q <= '0;
    end else begin
      bank_valid_s1_q <= bank_req_valid;
      bank_valid_s2_q <= bank_valid_s1_q;
    end
  end

  for (genvar b = 0; b < B; b++) begin : gen_bank_rsp
    always_comb begin
      bank_rsp[b] = '0;
      bank_rsp[b].valid = bank_valid_s2_q[b];
    end
  end

  nj_tcdm_xbar #(
      .NumPorts    (P),
      .NumBanks    (B),
      .NumWords    (W),
      .AgeThreshold(AgeThreshold)
  ) u_xbar (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .hold_i          (hold),
      .port_req_valid_i(req_valid),
      .port_req_i      (req),
      .port_gnt_o      (gnt),
      .port_rsp_o      (rsp),
      .bank_req_valid_o(bank_req_valid),
      .bank_req_o      (bank_req),
      .bank_port_o     (bank_port),
      .bank_busy_i     (bank_busy),
      .bank_rsp_i      (bank_rsp)
  );

  // ---------------------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------------------
  int          age          [P];  // cycles the current request has waited
  int          wait_nohold  [P];  // the same without cycles under hold
  int          grants_while_old[P];  // grants of its bank since the request became old
  int          last_win     [B];  // last winner per bank, -1 after reset
  int          busy_left    [B];
  int          errors;
  int          worst_wait;
  int          aged_grants;
  int          aging_wins;
  string       first_error;
  bit          trace;  // +trace: one line per cycle
  logic        aging_win_evt;
  logic        all_ports_evt;

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    if (errors <= 10) $display("ERROR %0t: %s", $time, msg);
  endfunction

  function automatic int bank_of(int p);
    return int'(req[p].addr[BankBits-1:0]);
  endfunction

  function automatic bit in_range(int p);
    return int'(req[p].addr) < W;
  endfunction

  function automatic bit is_old(int p);
    return age[p] >= AgeThreshold;
  endfunction

  // Position of port p in bank b's round-robin order (0: first after the last winner).
  function automatic int rr_pos(int p, int b);
    return (p > last_win[b]) ? p - last_win[b] : p + P;
  endfunction

  // Grants the chapter's rules give for the requests now on the ports.
  function automatic logic [P-1:0] model_grants();
    logic [P-1:0] g;
    g = '0;
    if (hold) return g;
    for (int p = 0; p < P; p++) begin
      if (req_valid[p] && !in_range(p)) g[p] = 1'b1;
    end
    for (int b = 0; b < B; b++) begin
      bit any_old;
      int win;
      if (busy_left[b] != 0) continue;
      any_old = 0;
      for (int p = 0; p < P; p++) begin
        if (req_valid[p] && in_range(p) && bank_of(p) == b && is_old(p)) any_old = 1;
      end
      win = -1;
      // The lowest competitor above the last winner, else the lowest competitor.
      for (int p = last_win[b] + 1; p < P && win < 0; p++) begin
        if (req_valid[p] && in_range(p) && bank_of(p) == b && (!any_old || is_old(p))) begin
          win = p;
        end
      end
      for (int p = 0; p < P && win < 0; p++) begin
        if (req_valid[p] && in_range(p) && bank_of(p) == b && (!any_old || is_old(p))) begin
          win = p;
        end
      end
      if (win >= 0) g[win] = 1'b1;
    end
    return g;
  endfunction

  // Applies one cycle's grants to the model (the registers' update at the clock edge).
  function automatic void model_step(logic [P-1:0] g);
    aging_win_evt = 1'b0;
    for (int b = 0; b < B; b++) begin
      if (busy_left[b] != 0) busy_left[b]--;
    end
    for (int p = 0; p < P; p++) begin
      if (!req_valid[p]) continue;
      if (g[p] && in_range(p)) begin
        int b;
        b = bank_of(p);
        // Aged-request checks for every other old request waiting at this bank.
        for (int q = 0; q < P; q++) begin
          if (q != p && req_valid[q] && in_range(q) && bank_of(q) == b && is_old(q)) begin
            if (!is_old(p)) begin
              fail($sformatf("aging: bank %0d granted young port %0d while port %0d is old", b, p, q
                   ));
            end
            grants_while_old[q]++;
            if (grants_while_old[q] > P - 1) begin
              fail($sformatf(
                   "aging: port %0d old at bank %0d saw %0d other grants", q, b, grants_while_old[q]
                   ));
            end
          end else if (q != p && req_valid[q] && in_range(
                  q
              ) && bank_of(
                  q
              ) == b && is_old(
                  p
              ) && busy_left[b] == 0 && rr_pos(
                  q, b
              ) < rr_pos(
                  p, b
              )) begin
            // Round robin alone would have granted the young request q.
            aging_win_evt = 1'b1;
          end
        end
        if (is_old(p)) aged_grants++;
        last_win[b] = p;
        if ((req[p].we && req[p].be != '1) || req[p].amo != TcdmAmoNone) begin
          busy_left[b] = BusyCycles;
        end
      end
      if (g[p]) begin
        if (wait_nohold[p] > worst_wait) worst_wait = wait_nohold[p];
        if (wait_nohold[p] > StarveBound) begin
          fail($sformatf(
               "starvation: port %0d waited %0d cycles (bound %0d)", p, wait_nohold[p], StarveBound
               ));
        end
      end
    end
    if (aging_win_evt) aging_wins++;
  endfunction

  tcdm_aging_win :
  cover property (@(posedge clk) disable iff (!rst_n) aging_win_evt);
  tcdm_conflict_all_ports :
  cover property (@(posedge clk) disable iff (!rst_n) all_ports_evt);

  // ---------------------------------------------------------------------------------------
  // Stimulus: a request stays on its port, unchanged, until granted
  // ---------------------------------------------------------------------------------------
  // Per port: request pending, and the request to start next (set by the phases).
  logic         [P-1:0] start_next;
  logic         [P-1:0] granted_q;  // granted in this cycle: withdrawn after the clock edge
  logic                 hold_next;  // hold for the next cycle (inputs change at negedges)
  nj_tcdm_req_t [P-1:0] start_req;

  // A port can take a new request in the next cycle (idle, or granted in this one).
  function automatic bit port_free(int p);
    return !req_valid[p] || granted_q[p];
  endfunction

  function automatic nj_tcdm_req_t make_req(int bank, bit partial, bit oor);
    nj_tcdm_req_t r;
    r = '0;
    r.addr = TcdmAddrWidth'(($urandom_range(0, W / B - 1) << BankBits) | bank);
    if (oor) r.addr = TcdmAddrWidth'(W + $urandom_range(0, 255));
    r.we = partial || ($urandom_range(0, 3) == 0);
    r.be = partial ? nj_tcdm_be_t'($urandom_range(1, 254)) : '1;
    r.wdata = {$urandom, $urandom};
    r.amo = TcdmAmoNone;
    r.hart = '0;
    return r;
  endfunction

  // One cycle: apply the inputs, check the grants before the clock edge, update the model.
  task automatic cycle();
    logic [P-1:0] exp_gnt;
    @(negedge clk);
    // Requests granted at the last clock edge leave their ports now.
    req_valid = req_valid & ~granted_q;
    granted_q = '0;
    hold = hold_next;
    for (int p = 0; p < P; p++) begin
      if (!req_valid[p] && start_next[p]) begin
        req_valid[p] = 1'b1;
        req[p] = start_req[p];
        age[p] = 0;
        wait_nohold[p] = 0;
        grants_while_old[p] = 0;
      end
    end
    start_next = '0;
    all_ports_evt = 1'b1;
    for (int p = 0; p < P; p++) begin
      if (!req_valid[p] || !in_range(p) || bank_of(p) != bank_of(0)) all_ports_evt = 1'b0;
    end
    for (int b = 0; b < B; b++) bank_busy[b] = (busy_left[b] != 0);
    #0.5;
    exp_gnt = model_grants();
    if (trace) begin
      $display("%0t req %h gnt %h model %h hold %0b busy %h", $realtime, req_valid, gnt, exp_gnt,
               hold, bank_busy);
    end
    if (gnt !== exp_gnt) begin
      fail($sformatf("grants %h, model %h (requests %h, hold %0b)", gnt, exp_gnt, req_valid, hold));
    end
    model_step(exp_gnt);
    granted_q = exp_gnt;
    for (int p = 0; p < P; p++) begin
      if (!req_valid[p]) continue;
      if (exp_gnt[p]) begin
        age[p] = 0;
      end else begin
        if (age[p] < AgeThreshold) age[p]++;
        if (!hold) wait_nohold[p]++;
      end
    end
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    req_valid = '0;
    granted_q = '0;
    hold = 1'b0;
    hold_next = 1'b0;
    for (int p = 0; p < P; p++) age[p] = 0;
    for (int b = 0; b < B; b++) begin
      last_win[b] = -1;
      busy_left[b] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Port 0 is left below the pointer of bank 0 while ports above it raise fresh requests,
  // one per cycle: the chapter makes port 0 old after AgeThreshold cycles and then first.
  task automatic phase_directed();
    start_req[1] = make_req(0, 0, 0);
    start_next[1] = 1'b1;
    cycle();
    start_req[0] = make_req(0, 0, 0);
    start_next[0] = 1'b1;
    for (int p = 2; p < P; p++) begin
      start_req[p] = make_req(0, 0, 0);
      start_next[p] = 1'b1;
      cycle();
    end
    repeat (2 * P) cycle();
  endtask

  // Every port requests bank 0 back to back.
  task automatic phase_saturate(int cycles);
    for (int c = 0; c < cycles; c++) begin
      for (int p = 0; p < P; p++) begin
        if (port_free(p)) begin
          start_req[p] = make_req(0, ($urandom_range(0, 9) == 0), 0);
          start_next[p] = 1'b1;
        end
      end
      cycle();
    end
  endtask

  task automatic phase_random(int cycles, int rate_pct, int banks);
    for (int c = 0; c < cycles; c++) begin
      if (!hold && $urandom_range(0, 199) == 0) hold_next = 1'b1;
      else if (hold && $urandom_range(0, 3) == 0) hold_next = 1'b0;
      for (int p = 0; p < P; p++) begin
        if (port_free(p) && $urandom_range(0, 99) < rate_pct) begin
          start_req[p] = make_req($urandom_range(0, banks - 1), ($urandom_range(0, 4) == 0),
                                  ($urandom_range(0, 49) == 0));
          start_next[p] = 1'b1;
        end
      end
      cycle();
    end
    hold_next = 1'b0;
    repeat (StarveBound + 2) cycle();
  endtask

  initial begin
    int seed;
    int cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 3000;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    errors = 0;
    worst_wait = 0;
    aged_grants = 0;
    aging_wins = 0;
    aging_win_evt = 1'b0;
    all_ports_evt = 1'b0;
    start_next = '0;
    granted_q = '0;
    hold_next = 1'b0;
    start_req = '0;
    req = '0;
    rst_n = 1'b1;
    #0.2;
    rst_n = 1'b0;
    req_valid = '0;
    hold = 1'b0;
    bank_busy = '0;
    for (int b = 0; b < B; b++) begin
      last_win[b] = -1;
      busy_left[b] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    phase_directed();
    $display("PERF tcdm_aging_directed_worst_wait_cycles %0d", worst_wait);
    phase_saturate(6 * P);
    phase_random(cycles, 30, 2);
    phase_random(cycles, 70, 4);
    do_reset();
    phase_random(cycles, 100, B);
    $display("PERF tcdm_aging_worst_wait_cycles %0d (bound %0d)", worst_wait, StarveBound);
    $display("tcdm_aging: %0d grants to old requests, %0d aging wins over round robin",
             aged_grants, aging_wins);
    if (aged_grants == 0 || aging_wins == 0) fail("no old request was granted over a young one");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s (%0d errors)", first_error, errors);
    $finish;
  end

  initial begin
    #50ms;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
