// nj_l0: per-core L0 instruction line buffer, Cfg.L0Lines fully associative 32-byte lines.
//
// Hit: the same cycle, combinationally from the core's registered fetch PC (fetch_rsp_o).
// Miss: at most one entry is allocated per cycle, for the missing line (demand) or for the
// next line in the same 4 KiB page (tagged next-line prefetch, while the core waits for a
// line or on the first hit of a prefetched line). Entries are reserved when allocated, so
// every L1 response (never back-pressured) has a home; a line is requested at most once.
// L1 requests leave the request register (valid/ready, stable until accepted); an
// allocation is sent in the next cycle when the register is free. A response writes its
// entry, is forwarded to the core in its arrival cycle when the core waits for that line
// (from the L1's response register) and hits from the next cycle on. Error lines return
// err with the instruction. Loops: a hit on a lower line than the previous hit records the
// running loop (that line to the previous one) if it has at most Cfg.L0Lines lines; a hit
// outside it ends it. Its lines are never replaced by a prefetch, and by a demand miss only
// when no other line can go and the miss is held for a second cycle: the core's one-cycle
// fetch past the loop's backward branch never evicts the loop, so a loop of Cfg.L0Lines
// lines runs from the L0 after its first iteration (a real loop exit pays one cycle).
// flush_i (level, fence.i): drain outstanding responses, invalidate, raise
// l1_flush_req_o until the l1_flush_ack_i pulse, then pulse flush_done_o. l0_miss_o
// pulses once per demand allocation.
module nj_l0
  import nj_pkg::*;
#(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    // core fetch stage
    input  nj_fetch_req_t fetch_req_i,
    output nj_fetch_rsp_t fetch_rsp_o,
    input  logic          flush_i,
    output logic          flush_done_o,
    // L1 line requests and responses
    output logic          l1_req_valid_o,
    output nj_l1_req_t    l1_req_o,
    input  logic          l1_req_ready_i,
    input  nj_l1_rsp_t    l1_rsp_i,
    output logic          l1_flush_req_o,
    input  logic          l1_flush_ack_i,
    // performance event
    output logic          l0_miss_o
);

  localparam int unsigned Lines = Cfg.L0Lines;
  localparam int unsigned WordsPerLine = LineBytes / 4;
  localparam int unsigned WordSelWidth = $clog2(WordsPerLine);
  localparam int unsigned WordLsb = 2;
  localparam int unsigned LineLsb = $clog2(LineBytes);
  localparam int unsigned PageLineBits = 12 - LineLsb;  // line index inside a 4 KiB page

  if ((Cfg.L0Lines < 2) || (Cfg.L0Lines > 8)) begin : gen_lines_check
    $error("nj_l0: Cfg.L0Lines must be 2 to 8");
  end

  typedef enum logic [1:0] {
    EntryInvalid   = 2'd0,
    EntryQueued    = 2'd1,
    EntryRequested = 2'd2,
    EntryValid     = 2'd3
  } entry_state_e;

  typedef enum logic [2:0] {
    FlushIdle    = 3'd0,
    FlushDrain   = 3'd1,
    FlushL1      = 3'd2,
    FlushDone    = 3'd3,
    FlushRelease = 3'd4
  } flush_state_e;

  // Entry storage: state, tag and flags are control state; line data has an enable only.
  entry_state_e  [       Lines-1:0] entry_state_q;
  entry_state_e  [       Lines-1:0] entry_state_d;
  nj_line_addr_t [       Lines-1:0] entry_line_q;
  logic          [    LineBits-1:0] entry_data_q   [Lines];
  logic          [       Lines-1:0] entry_err_q;
  logic          [       Lines-1:0] entry_pf_q;
  logic          [       Lines-1:0] entry_pf_d;

  flush_state_e                     flush_state_q;
  flush_state_e                     flush_state_d;
  logic                             flush_req_q;
  logic                             flush_done_q;

  logic                             req_valid_q;
  nj_line_addr_t                    req_line_q;
  logic                             l0_miss_q;

  // Running loop: the line range of the last backward jump, the last hit line, and the
  // line of last cycle's demand miss.
  logic                             loop_valid_q;
  logic                             loop_valid_d;
  nj_line_addr_t                    loop_first_q;
  nj_line_addr_t                    loop_last_q;
  nj_line_addr_t                    prev_line_q;
  logic                             prev_valid_q;
  logic                             prev_multi_q;
  nj_line_addr_t                    before_line_q;
  logic                             before_valid_q;
  logic                             miss_valid_q;
  nj_line_addr_t                    miss_line_q;

  // ---------------------------------------------------------------------------------------
  // Lookup of the current PC line and its successor
  // ---------------------------------------------------------------------------------------
  nj_line_addr_t                    fetch_line;
  nj_line_addr_t                    next_line;
  logic          [WordSelWidth-1:0] fetch_word;
  logic                             next_same_page;
  logic                             lookup_en;
  logic          [       Lines-1:0] cur_match;
  logic          [       Lines-1:0] cur_hit;
  logic          [       Lines-1:0] cur_wait;
  logic          [       Lines-1:0] next_match;
  logic                             cur_present;
  logic                             hit;
  logic                             hit_pf;

  assign fetch_line = fetch_req_i.addr[XLen-1:LineLsb];
  assign fetch_word = fetch_req_i.addr[WordLsb+:WordSelWidth];
  assign next_line = fetch_line + 1'b1;
  // The successor is in the same page unless the line is the last of its page.
  assign next_same_page = (fetch_line[PageLineBits-1:0] != '1);

  // Lookups and allocation are enabled only outside a flush.
  assign lookup_en = fetch_req_i.valid && !flush_i &&
                     ((flush_state_q == FlushIdle) || (flush_state_q == FlushRelease));

  always_comb begin : proc_match
    for (int unsigned e = 0; e < Lines; e++) begin
      cur_match[e]  = (entry_state_q[e] != EntryInvalid) && (entry_line_q[e] == fetch_line);
      cur_hit[e]    = cur_match[e] && (entry_state_q[e] == EntryValid);
      cur_wait[e]   = cur_match[e] && (entry_state_q[e] != EntryValid);
      next_match[e] = (entry_state_q[e] != EntryInvalid) && (entry_line_q[e] == next_line);
    end
  end

  assign cur_present = |cur_match;
  assign hit = lookup_en && (|cur_hit);
  assign hit_pf = hit && (|(cur_hit & entry_pf_q));

  // ---------------------------------------------------------------------------------------
  // Same-cycle answer to the core: a Valid entry, or the L1 response arriving for the entry
  // the core waits for (forwarded from the L1's response register in its arrival cycle; the
  // response match is the entry compare the write of the line uses, so the forward adds
  // only the word select of the response line). A forward is not a hit for the loop,
  // recency and prefetch bookkeeping: the line is hit from the next cycle on, as before.
  // ---------------------------------------------------------------------------------------
  logic [Lines-1:0] rsp_match;
  logic             fwd;

  assign fwd = lookup_en && (|(cur_wait & rsp_match));

  always_comb begin : proc_fetch_rsp
    fetch_rsp_o = '0;
    fetch_rsp_o.valid = hit || fwd;
    if (fwd) begin
      fetch_rsp_o.instr = l1_rsp_i.data[32*fetch_word+:32];
      fetch_rsp_o.err   = l1_rsp_i.err;
    end
    for (int unsigned e = 0; e < Lines; e++) begin
      if (cur_hit[e]) begin
        fetch_rsp_o.instr = fetch_rsp_o.instr | entry_data_q[e][32*fetch_word+:32];
        fetch_rsp_o.err   = fetch_rsp_o.err | entry_err_q[e];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Running loop
  // ---------------------------------------------------------------------------------------
  logic             demand_want;
  logic             jump_back;
  logic             loop_fits;
  logic             new_line;
  nj_line_addr_t    loop_last;
  logic             loop_leave;
  logic             miss_held;
  logic [Lines-1:0] entry_in_loop;

  // A backward jump across lines starts (or replaces) the loop; a hit outside it ends it.
  assign jump_back = hit && prev_valid_q && (fetch_line < prev_line_q);
  assign loop_leave = hit && loop_valid_q &&
                      ((fetch_line < loop_first_q) || (fetch_line > loop_last_q));
  // The same line missed in the previous cycle too: the core waits for it.
  assign miss_held = miss_valid_q && (miss_line_q == fetch_line);

  // The loop ends at the last hit line, unless that line was hit in one cycle only after its
  // predecessor: then it is the fall-through fetch past the backward branch, and the loop
  // ends at the line before it. Only a loop that fits in the L0 is kept: a longer one is
  // served by the prefetch.
  assign new_line = hit && (!prev_valid_q || (fetch_line != prev_line_q));
  assign loop_last = (!prev_multi_q && before_valid_q && (before_line_q + 1'b1 == prev_line_q)) ?
      before_line_q : prev_line_q;
  assign loop_fits = (loop_last - fetch_line) < nj_line_addr_t'(Lines);

  always_comb begin : proc_loop_valid_next
    loop_valid_d = loop_valid_q;
    if (loop_leave) begin
      loop_valid_d = 1'b0;
    end
    if (jump_back) begin
      loop_valid_d = loop_fits;
    end
    if (flush_i) begin
      loop_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_loop_ctrl_reg
    if (!rst_ni) begin
      loop_valid_q   <= 1'b0;
      prev_valid_q   <= 1'b0;
      prev_multi_q   <= 1'b0;
      before_valid_q <= 1'b0;
      miss_valid_q   <= 1'b0;
    end else begin
      loop_valid_q <= loop_valid_d;
      miss_valid_q <= demand_want;
      if (flush_i) begin
        prev_valid_q   <= 1'b0;
        before_valid_q <= 1'b0;
      end else if (new_line) begin
        prev_valid_q   <= 1'b1;
        prev_multi_q   <= 1'b0;
        before_valid_q <= prev_valid_q;
      end else if (hit) begin
        prev_multi_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_loop_line_reg
    if (new_line) begin
      prev_line_q   <= fetch_line;
      before_line_q <= prev_line_q;
    end
    if (demand_want) begin
      miss_line_q <= fetch_line;
    end
    if (jump_back) begin
      loop_first_q <= fetch_line;
      loop_last_q  <= loop_last;
    end
  end

  always_comb begin : proc_entry_in_loop
    for (int unsigned e = 0; e < Lines; e++) begin
      entry_in_loop[e] = loop_valid_q && (entry_line_q[e] >= loop_first_q) &&
                         (entry_line_q[e] <= loop_last_q);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Allocation: demand first, else prefetch of the next line
  // ---------------------------------------------------------------------------------------
  logic                pf_want;
  logic                alloc_want;
  nj_line_addr_t       alloc_line;
  logic    [Lines-1:0] entry_free;
  logic    [Lines-1:0] free_first;
  logic    [Lines-1:0] replace_cand;
  logic    [Lines-1:0] outside_cand;
  logic    [Lines-1:0] lru_cand;
  logic    [Lines-1:0] lru_victim;
  logic    [Lines-1:0] alloc_sel;
  logic                alloc_valid;

  assign demand_want = lookup_en && !cur_present;
  assign pf_want = lookup_en && cur_present && ((|cur_wait) || hit_pf) && !(|next_match) &&
                   next_same_page;
  assign alloc_want = demand_want || pf_want;
  assign alloc_line = demand_want ? fetch_line : next_line;

  always_comb begin : proc_victim_cand
    logic seen;
    seen = 1'b0;
    for (int unsigned e = 0; e < Lines; e++) begin
      entry_free[e] = (entry_state_q[e] == EntryInvalid);
      free_first[e] = entry_free[e] && !seen;
      seen          = seen || entry_free[e];
      // The line hit in this cycle is never replaced by its own prefetch.
      replace_cand[e] = (entry_state_q[e] == EntryValid) && !cur_hit[e];
      outside_cand[e] = replace_cand[e] && !entry_in_loop[e];
    end
    // A prefetch replaces only lines outside the running loop; a demand miss prefers them
    // and takes a loop line only when the miss is held.
    if (|outside_cand) begin
      lru_cand = outside_cand;
    end else if (demand_want && (miss_held || !loop_valid_q)) begin
      lru_cand = replace_cand;
    end else begin
      lru_cand = '0;
    end
  end

  nj_l0_lru #(
      .Entries(Lines)
  ) u_lru (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .use_a_i (hit ? cur_hit : '0),
      .use_b_i (alloc_valid ? alloc_sel : '0),
      .cand_i  (lru_cand),
      .victim_o(lru_victim)
  );

  assign alloc_sel = (|entry_free) ? free_first : lru_victim;
  assign alloc_valid = alloc_want && (|alloc_sel);

  // ---------------------------------------------------------------------------------------
  // Request register: queued demand lines, then queued prefetches, then this allocation
  // ---------------------------------------------------------------------------------------
  logic                req_free;
  logic                queue_en;
  logic    [Lines-1:0] queued_demand;
  logic    [Lines-1:0] queued_pf;
  logic    [Lines-1:0] queued_sel;
  logic                load_queued;
  logic                load_alloc;
  nj_line_addr_t       queued_line;

  assign req_free = !req_valid_q || l1_req_ready_i;
  assign queue_en = (flush_state_q == FlushIdle) || (flush_state_q == FlushRelease);

  always_comb begin : proc_queued_sel
    logic seen_demand;
    logic seen_pf;
    logic [Lines-1:0] first_demand;
    logic [Lines-1:0] first_pf;
    seen_demand = 1'b0;
    seen_pf     = 1'b0;
    for (int unsigned e = 0; e < Lines; e++) begin
      queued_demand[e] = (entry_state_q[e] == EntryQueued) && !entry_pf_q[e];
      queued_pf[e]     = (entry_state_q[e] == EntryQueued) && entry_pf_q[e];
      first_demand[e]  = queued_demand[e] && !seen_demand;
      first_pf[e]      = queued_pf[e] && !seen_pf;
      seen_demand      = seen_demand || queued_demand[e];
      seen_pf          = seen_pf || queued_pf[e];
    end
    queued_sel = seen_demand ? first_demand : first_pf;
  end

  always_comb begin : proc_queued_line
    queued_line = '0;
    for (int unsigned e = 0; e < Lines; e++) begin
      if (queued_sel[e]) begin
        queued_line = queued_line | entry_line_q[e];
      end
    end
  end

  assign load_queued = queue_en && req_free && (|queued_sel);
  assign load_alloc = req_free && !(|queued_sel) && alloc_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_req_valid_reg
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (req_free) begin
      req_valid_q <= load_queued || load_alloc;
    end
  end

  always_ff @(posedge clk_i) begin : proc_req_line_reg
    if (load_queued) begin
      req_line_q <= queued_line;
    end else if (load_alloc) begin
      req_line_q <= alloc_line;
    end
  end

  assign l1_req_valid_o = req_valid_q;
  assign l1_req_o.addr  = req_line_q;

  // ---------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------
  logic drain_done;

  always_comb begin : proc_rsp_match
    for (int unsigned e = 0; e < Lines; e++) begin
      rsp_match[e] = l1_rsp_i.valid && (entry_state_q[e] == EntryRequested) &&
                     (entry_line_q[e] == l1_rsp_i.addr);
    end
  end

  // Drain ends when nothing is queued, requested or waiting in the request register.
  always_comb begin : proc_drain_done
    drain_done = !req_valid_q;
    for (int unsigned e = 0; e < Lines; e++) begin
      if ((entry_state_q[e] == EntryQueued) || (entry_state_q[e] == EntryRequested)) begin
        drain_done = 1'b0;
      end
    end
  end

  // Allocation takes Invalid or Valid entries, the request register takes Queued ones and
  // responses take Requested ones, so the three never act on the same entry.
  always_comb begin : proc_entry_state_next
    for (int unsigned e = 0; e < Lines; e++) begin
      entry_state_d[e] = entry_state_q[e];
      if (alloc_valid && alloc_sel[e]) begin
        entry_state_d[e] = load_alloc ? EntryRequested : EntryQueued;
      end
      if (load_queued && queued_sel[e]) begin
        entry_state_d[e] = EntryRequested;
      end
      if (rsp_match[e]) begin
        entry_state_d[e] = EntryValid;
      end
      // A queued request is dropped by a flush (it never left); requested ones drain.
      if ((flush_state_q == FlushDrain) && (entry_state_q[e] == EntryQueued)) begin
        entry_state_d[e] = EntryInvalid;
      end
      if ((flush_state_q == FlushDrain) && drain_done) begin
        entry_state_d[e] = EntryInvalid;
      end
    end
  end

  // pf marks a prefetched line until its first hit has started the next prefetch (or the
  // next line is present, or lies in another page).
  always_comb begin : proc_entry_pf_next
    for (int unsigned e = 0; e < Lines; e++) begin
      entry_pf_d[e] = entry_pf_q[e];
      if (hit && cur_hit[e] && ((|next_match) || !next_same_page || (pf_want && alloc_valid))) begin
        entry_pf_d[e] = 1'b0;
      end
      if (alloc_valid && alloc_sel[e]) begin
        entry_pf_d[e] = !demand_want;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_entry_ctrl_reg
    if (!rst_ni) begin
      entry_state_q <= {Lines{EntryInvalid}};
      entry_pf_q    <= '0;
    end else begin
      entry_state_q <= entry_state_d;
      entry_pf_q    <= entry_pf_d;
    end
  end

  // Tags are only compared while the entry is not Invalid, so they need no reset.
  always_ff @(posedge clk_i) begin : proc_entry_line_reg
    for (int unsigned e = 0; e < Lines; e++) begin
      if (alloc_valid && alloc_sel[e]) begin
        entry_line_q[e] <= alloc_line;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_entry_data_reg
    for (int unsigned e = 0; e < Lines; e++) begin
      if (rsp_match[e]) begin
        entry_data_q[e] <= l1_rsp_i.data;
        entry_err_q[e]  <= l1_rsp_i.err;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Flush sequence
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_flush_next
    flush_state_d = flush_state_q;
    unique case (flush_state_q)
      FlushIdle: begin
        if (flush_i) begin
          flush_state_d = FlushDrain;
        end
      end
      FlushDrain: begin
        if (drain_done) begin
          flush_state_d = FlushL1;
        end
      end
      FlushL1: begin
        if (l1_flush_ack_i) begin
          flush_state_d = FlushDone;
        end
      end
      FlushDone: begin
        flush_state_d = FlushRelease;
      end
      FlushRelease: begin
        if (!flush_i) begin
          flush_state_d = FlushIdle;
        end
      end
      default: begin
        flush_state_d = FlushIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_flush_reg
    if (!rst_ni) begin
      flush_state_q <= FlushIdle;
      flush_req_q   <= 1'b0;
      flush_done_q  <= 1'b0;
      l0_miss_q     <= 1'b0;
    end else begin
      flush_state_q <= flush_state_d;
      flush_req_q   <= (flush_state_d == FlushL1);
      flush_done_q  <= (flush_state_d == FlushDone);
      l0_miss_q     <= demand_want && alloc_valid;
    end
  end

  assign l1_flush_req_o = flush_req_q;
  assign flush_done_o   = flush_done_q;
  assign l0_miss_o      = l0_miss_q;

endmodule
