// nj_fpss_seq: FP sequencer with the repetition buffer (FREP).
//
// Feeds the issue stage (S0) one instruction per cycle from the input queue head
// (pass-through, no loop registered) or from the ring buffer of Cfg.RepBufEntries entries
// shared by the loop being replayed and the next one being captured (two-entry loop table).
// frep is consumed here; its body is captured at the ring's write pointer and replayed with
// register staggering (frep.o: whole body, frep.i: each instruction). The first pass of a
// body goes to S0 straight from the queue while it is captured. Latency: queue head to S0
// register one cycle. Handshakes: q_pop_o removes the queue head (the top returns a credit);
// s0_valid_o is taken when s0_ready_i is high. abort_i (pulse) clears the loop table and
// starts discard mode: the entries queued at the abort and the rest of the body being
// offloaded are removed (two counts, below), and those with an integer result go to S0
// flagged discarded so S0 can release the core's scoreboard entry.
module nj_fpss_seq #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned QCntWidth = $clog2(Cfg.OffloadDepth + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // input queue head
    input  logic                      q_valid_i,
    input  nj_pkg::nj_offload_req_t   q_data_i,
    input  logic [QCntWidth-1:0]      q_count_i,
    input  logic                      q_push_i,
    output logic                      q_pop_o,
    // abort request (pulse)
    input  logic                      abort_i,
    // to the issue stage
    input  logic                      s0_ready_i,
    output logic                      s0_valid_o,
    output logic [31:0]               s0_instr_o,
    output logic [31:0]               s0_op_a_o,
    output logic                      s0_int_result_o,
    output logic                      s0_discard_o,
    // status
    output logic                      idle_o
);

  import nj_fpss_pkg::*;

  localparam int unsigned Entries = Cfg.RepBufEntries;
  localparam int unsigned IdxWidth = nj_cfg_pkg::clog2_min1(Entries);
  localparam int unsigned UsedWidth = IdxWidth + 1;
  localparam int unsigned DiscWidth = 6;  // up to 32 body entries, OffloadDepth queue entries

  if (!nj_cfg_pkg::is_pow2(
          Cfg.RepBufEntries
      ) || Cfg.RepBufEntries < 2 || Cfg.RepBufEntries > 32) begin : gen_entries_check
    $error("nj_fpss_seq: RepBufEntries must be a power of two from 2 to 32");
  end
  if (Cfg.OffloadDepth > 31) begin : gen_depth_check
    $error("nj_fpss_seq: OffloadDepth must be below 32");
  end

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [UsedWidth-1:0] used_t;

  // One registered loop.
  typedef struct packed {
    logic        valid;
    idx_t        start;     // ring index of body entry 0
    idx_t        last;      // blen: body length minus one
    logic [31:0] iter_max;  // iteration count minus one
    logic        inner;     // frep.i
    logic [3:0]  smsk;
    logic [2:0]  scnt;
    used_t       captured;  // body entries written into the ring so far
  } loop_t;

  typedef struct packed {
    logic [31:0] instr;
    logic [31:0] op_a;
  } ring_entry_t;

  ring_entry_t            ring_q   [Entries];
  loop_t                  loop_q   [2];
  loop_t                  loop_d   [2];
  idx_t                   wptr_q;
  idx_t                   wptr_d;
  used_t                  used_q;
  used_t                  used_d;
  idx_t                   body_idx_q;
  idx_t                   body_idx_d;
  logic [31:0]            iter_q;
  logic [31:0]            iter_d;
  logic [2:0]             stg_q;
  logic [2:0]             stg_d;
  logic [DiscWidth-1:0]   disc_queue_q;  // queue part: entries queued at the abort
  logic [DiscWidth-1:0]   disc_queue_d;
  logic [DiscWidth-1:0]   disc_body_q;   // body part: body words still to be removed
  logic [DiscWidth-1:0]   disc_body_d;

  // Queue head classification.
  logic                   head_is_frep;
  idx_t                   head_blen;
  used_t                  head_len;
  // Capture.
  logic                   cap_sel;       // record being captured: 0 or 1
  logic                   cap_active;
  used_t                  cap_remaining;
  logic                   cap_write;
  logic                   head_is_csr;
  logic                   cap_cut;
  used_t                  cut_captured;
  idx_t                   cut_last;
  logic                   cut_inner;
  logic                   cut_empty;
  // frep allocation.
  logic                   alloc_ok;
  logic                   alloc_fire;
  // Replay of the head loop.
  idx_t                   rd_idx;
  logic                   rd_from_ring;
  logic                   rd_from_queue;
  logic                   replay_fire;
  logic                   body_last;
  logic                   iter_last;
  logic                   loop_done;
  logic [2:0]             stg_next;
  // Pass-through and discard.
  logic                   pass_fire;
  logic                   disc_mode;
  logic                   disc_pop;
  logic                   disc_to_s0;
  logic                   disc_req_cut;
  logic [QCntWidth:0]     q_count_next;
  logic [DiscWidth-1:0]   abort_body;

  assign head_is_frep = (q_data_i.instr[6:0] == OpcCustom1) && (q_data_i.instr[14:13] == 2'b01);
  assign head_blen = idx_t'(q_data_i.instr[24:20]);
  assign head_len = used_t'(head_blen) + used_t'(1);
  assign disc_mode = (disc_queue_q != '0) || (disc_body_q != '0);

  // The record being captured is the newest one whose body is incomplete.
  always_comb begin : proc_capture_select
    cap_sel = 1'b0;
    cap_active = 1'b0;
    if (loop_q[1].valid && (loop_q[1].captured != used_t'(loop_q[1].last) + used_t'(1))) begin
      cap_sel = 1'b1;
      cap_active = 1'b1;
    end else if (loop_q[0].valid &&
                 (loop_q[0].captured != used_t'(loop_q[0].last) + used_t'(1))) begin
      cap_active = 1'b1;
    end
    cap_remaining = cap_sel ? used_t'(loop_q[1].last) + used_t'(1) - loop_q[1].captured
                            : used_t'(loop_q[0].last) + used_t'(1) - loop_q[0].captured;
    if (!cap_active) cap_remaining = '0;
  end

  // Body entries are written whenever they arrive; S0 back-pressure does not stop capture.
  // A CSR access in place of a body instruction (the core's abort request after an illegal
  // body instruction) ends the capture: the body is cut to the entries captured so far and
  // runs its current pass only; the CSR then waits at the queue head behind the loops.
  assign head_is_csr = (q_data_i.instr[6:0] == OpcSystem);
  assign cap_write = !abort_i && !disc_mode && cap_active && q_valid_i && !head_is_csr;
  assign cap_cut = !abort_i && !disc_mode && cap_active && q_valid_i && head_is_csr;
  assign cut_captured = loop_q[cap_sel].captured;
  assign cut_last = loop_q[cap_sel].last;
  assign cut_inner = loop_q[cap_sel].inner;
  assign cut_empty = (cut_captured == '0) ||
                     (!cap_sel && (used_t'(body_idx_q) == cut_captured));

  // A new loop needs a free record and room for its whole body.
  assign alloc_ok = !loop_q[1].valid &&
                    ({1'b0, used_q} + {1'b0, head_len} <= (UsedWidth + 1)'(Entries));
  assign alloc_fire = !abort_i && !disc_mode && !cap_active && q_valid_i && head_is_frep &&
                      alloc_ok;

  // Replay of the head loop: entry rd_idx is in the ring when captured earlier, or it is the
  // queue head being captured in this cycle (first pass).
  assign rd_idx = loop_q[0].start + body_idx_q;
  assign rd_from_ring = loop_q[0].valid && (used_t'(body_idx_q) < loop_q[0].captured);
  assign rd_from_queue = loop_q[0].valid && cap_write && !cap_sel &&
                         (used_t'(body_idx_q) == loop_q[0].captured);
  assign replay_fire = !abort_i && !disc_mode && !cap_cut && s0_ready_i &&
                       (rd_from_ring || rd_from_queue);

  assign body_last = (body_idx_q == loop_q[0].last);
  assign iter_last = (iter_q == loop_q[0].iter_max);
  assign stg_next = (stg_q == loop_q[0].scnt) ? 3'd0 : stg_q + 3'd1;
  assign loop_done = replay_fire && body_last && iter_last;

  // Pass-through of plain instructions while no loop is registered.
  assign pass_fire = !abort_i && !disc_mode && !loop_q[0].valid && q_valid_i && !head_is_frep &&
                     s0_ready_i;

  // Discard mode: entries with an integer result go to S0 (which answers with discard).
  assign disc_to_s0 = q_valid_i && !head_is_frep && q_data_i.int_result;
  assign disc_pop = !abort_i && disc_mode && q_valid_i && (!disc_to_s0 || s0_ready_i);

  assign q_pop_o = cap_write || alloc_fire || pass_fire || disc_pop;

  // Replay position of the head loop.
  always_comb begin : proc_replay_next
    body_idx_d = body_idx_q;
    iter_d = iter_q;
    stg_d = stg_q;
    if (replay_fire) begin
      if (!loop_q[0].inner) begin
        if (body_last) begin
          body_idx_d = '0;
          iter_d = iter_q + 32'd1;
          stg_d = stg_next;
        end else begin
          body_idx_d = body_idx_q + idx_t'(1);
        end
      end else begin
        if (iter_last) begin
          iter_d = '0;
          stg_d = '0;
          body_idx_d = body_idx_q + idx_t'(1);
        end else begin
          iter_d = iter_q + 32'd1;
          stg_d = stg_next;
        end
      end
    end
    if (loop_done || abort_i || (cap_cut && cut_empty && !cap_sel)) begin
      body_idx_d = '0;
      iter_d = '0;
      stg_d = '0;
    end
  end

  // Loop table: the head record leaves when its last instruction goes to S0; a new record
  // goes to the first free slot after that shift.
  always_comb begin : proc_loop_next
    loop_t new_loop;
    loop_d[0] = loop_q[0];
    loop_d[1] = loop_q[1];
    if (cap_write) begin
      loop_d[cap_sel].captured = loop_q[cap_sel].captured + used_t'(1);
    end
    if (loop_done) begin
      loop_d[0] = loop_d[1];
      loop_d[1] = '0;
    end
    if (cap_cut) begin
      if (cut_empty) begin
        // Nothing left to issue from the cut body: the record leaves.
        loop_d[cap_sel] = '0;
      end else begin
        loop_d[cap_sel].last = idx_t'(cut_captured - used_t'(1));
        if (!cut_inner) begin
          loop_d[cap_sel].iter_max = cap_sel ? 32'd0 : iter_q;
        end
      end
    end
    new_loop = '0;
    new_loop.valid = 1'b1;
    new_loop.start = wptr_q;
    new_loop.last = head_blen;
    new_loop.iter_max = q_data_i.op_a;
    new_loop.inner = q_data_i.instr[12];
    new_loop.smsk = q_data_i.instr[28:25];
    new_loop.scnt = q_data_i.instr[31:29];
    if (alloc_fire) begin
      if (!loop_d[0].valid) begin
        loop_d[0] = new_loop;
      end else begin
        loop_d[1] = new_loop;
      end
    end
    if (abort_i) begin
      loop_d[0] = '0;
      loop_d[1] = '0;
    end
  end

  // Ring occupancy and write pointer.
  always_comb begin : proc_ring_next
    used_d = used_q;
    wptr_d = wptr_q;
    if (cap_write) begin
      wptr_d = wptr_q + idx_t'(1);
    end
    if (alloc_fire) begin
      used_d = used_d + head_len;
    end
    if (loop_done) begin
      used_d = used_d - (used_t'(loop_q[0].last) + used_t'(1));
    end
    if (cap_cut) begin
      used_d = used_d - used_t'(cut_last) - used_t'(1) + (cut_empty ? used_t'(0) : cut_captured);
    end
    if (abort_i) begin
      used_d = '0;
      wptr_d = '0;
    end
  end

  // Discard counts. Queue part: the entries queued at the abort (after this cycle's push)
  // not yet removed. Body part: body words counted and not yet removed, the rest of the
  // body being captured at the abort (a discard in progress keeps a larger one) or the
  // whole body of an frep removed in discard mode. Each removal decrements both (floor 0).
  // While the body part exceeds the queue part, the entries from the head to the body
  // part's end are words of that body: the core sends nothing else until the body ends or
  // it traps inside it, and then its abort request comes in place of the next word. So a
  // CSR access at the head is that request: it is removed with the body it cuts and ends
  // the body part, and no word the core will not send is awaited. Both counts are
  // registers: disc_mode adds only their OR to the paths into s0_valid_o.
  assign q_count_next = (QCntWidth + 1)'(q_count_i) + (QCntWidth + 1)'(q_push_i);
  assign abort_body = (disc_body_q > DiscWidth'(cap_remaining)) ? disc_body_q
                                                                 : DiscWidth'(cap_remaining);
  assign disc_req_cut = head_is_csr && (disc_body_q > disc_queue_q);

  always_comb begin : proc_disc_next
    disc_queue_d = disc_queue_q;
    disc_body_d = disc_body_q;
    if (disc_pop) begin
      if (disc_queue_q != '0) disc_queue_d = disc_queue_q - DiscWidth'(1);
      if (disc_body_q != '0) disc_body_d = disc_body_q - DiscWidth'(1);
      if (head_is_frep && (DiscWidth'(head_len) > disc_body_d)) begin
        disc_body_d = DiscWidth'(head_len);
      end
      if (disc_req_cut) disc_body_d = '0;
    end
    if (abort_i) begin
      disc_queue_d = DiscWidth'(q_count_next);
      disc_body_d = abort_body;
    end
  end

  // Output to S0. The instruction word is selected by registers only (an entry not yet in
  // the ring can only come from the queue head), never by abort_i or s0_ready_i, so the
  // decode path into S0's register does not wait for the issue decision; s0_valid_o alone
  // carries those.
  always_comb begin : proc_s0_out
    ring_entry_t src;
    logic [3:0]  smsk;
    src = ring_q[rd_idx];
    smsk = loop_q[0].smsk;
    if (!rd_from_ring) begin
      src.instr = q_data_i.instr;
      src.op_a = q_data_i.op_a;
    end
    if (!loop_q[0].valid || disc_mode) begin
      smsk = 4'b0000;
    end
    s0_instr_o = stagger(src.instr, smsk, stg_q);
    s0_op_a_o = src.op_a;
    s0_int_result_o = (loop_q[0].valid && !disc_mode) ? 1'b0 : q_data_i.int_result;
    s0_discard_o = disc_mode;
    s0_valid_o = replay_fire || pass_fire || (disc_pop && disc_to_s0);
  end

  assign idle_o = !loop_q[0].valid && !disc_mode;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      loop_q[0] <= '0;
      loop_q[1] <= '0;
      wptr_q <= '0;
      used_q <= '0;
      body_idx_q <= '0;
      iter_q <= '0;
      stg_q <= '0;
      disc_queue_q <= '0;
      disc_body_q <= '0;
    end else begin
      loop_q[0] <= loop_d[0];
      loop_q[1] <= loop_d[1];
      wptr_q <= wptr_d;
      used_q <= used_d;
      body_idx_q <= body_idx_d;
      iter_q <= iter_d;
      stg_q <= stg_d;
      disc_queue_q <= disc_queue_d;
      disc_body_q <= disc_body_d;
    end
  end

  always_ff @(posedge clk_i) begin : proc_ring_regs
    if (cap_write) begin
      ring_q[wptr_q] <= '{instr: q_data_i.instr, op_a: q_data_i.op_a};
    end
  end

endmodule
