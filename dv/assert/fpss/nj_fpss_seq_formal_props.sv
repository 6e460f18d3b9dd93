// nj_fpss_seq_formal_props: proved properties of the FP sequencer nj_fpss_seq (bound from
// nj_fpss_formal_bind in simulation and instantiated by the proof harness in dv/formal).
//
// nj_fpss_seq_ref (dv/formal/models) follows the popped offload stream and names the next
// S0 output. Interface rules (assumptions in the proof, assertions in simulation): the
// queue head is valid exactly while the count is above zero and stays stable until popped;
// no push into a full queue; the blen + 1 entries after an frep are body instructions (not
// frep, not a CSR access, no integer result) or end at the core's abort request (a CSR
// access without result); an frep has blen + 1 <= RepBufEntries and no integer result.
// Properties: every S0 output is the one the reference names (the data of the tracked body
// entry, picked by trk_arm_i in the proof and by a free-running LFSR in simulation), popped
// plain entries leave in their pop cycle, no pop of an empty queue, no pop or output in an
// abort cycle, s0_valid_o only with s0_ready_i, idle_o exactly without loop or discard,
// the loop table empty after an abort, the discard counts against the offload stream (with
// the queue part done, the body part is the body words the core still sends), progress and
// no bubble (verification chapter, formal proofs). Under FORMAL the rules are assumptions
// and the properties immediate assertions; otherwise all are concurrent assertions.
module nj_fpss_seq_formal_props #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain,
    localparam int unsigned Entries = Cfg.RepBufEntries,
    localparam int unsigned Depth = Cfg.OffloadDepth,
    localparam int unsigned QCntWidth = $clog2(Depth + 1),
    localparam int unsigned IdxWidth = $clog2(Entries),
    localparam int unsigned LenWidth = IdxWidth + 1
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    q_valid_i,
    input nj_pkg::nj_offload_req_t q_data_i,
    input logic [   QCntWidth-1:0] q_count_i,
    input logic                    q_push_i,
    input logic                    q_pop_o,
    input logic                    abort_i,
    input logic                    s0_ready_i,
    input logic                    s0_valid_o,
    input logic [            31:0] s0_instr_o,
    input logic [            31:0] s0_op_a_o,
    input logic                    s0_int_result_o,
    input logic                    s0_discard_o,
    input logic                    idle_o,
    input logic [             1:0] loop_valid_i,  // the sequencer's two loop records
    input logic                    trk_arm_i      // proof: pick the tracked body entry
);

  localparam logic [6:0] OpcSystem = 7'b1110011;
  localparam logic [6:0] OpcCustom1 = 7'b0101011;

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [LenWidth-1:0] len_t;

  // Reset seen (as in the other properties modules): the properties hold once the checker
  // has seen its reset asserted.
`ifdef FORMAL
  logic rst_seen_q;
  assign rst_seen_q = 1'b1;
`else
  logic rst_seen_q;
  initial rst_seen_q = 1'b0;
  always @(posedge clk_i or negedge rst_ni) begin : proc_rst_seen
    if (!rst_ni) rst_seen_q <= 1'b1;
  end
  a_rst_seen :
  assert property (@(posedge clk_i) disable iff (1'b0)
      rst_ni && !rst_seen_q |=> !rst_ni || rst_seen_q)
  else $error("nj_fpss_seq_formal_props: rst_ni high at two clock edges and never asserted");
`endif

  logic pop;
  logic trk_arm;

  assign pop = q_pop_o && q_valid_i;

  // Tracked entry: a free choice in the proof; in simulation a pseudo-random one.
`ifdef FORMAL
  assign trk_arm = trk_arm_i;
`else
  logic [15:0] lfsr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_lfsr
    if (!rst_ni) begin
      lfsr_q <= 16'hace1;
    end else begin
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
    end
  end

  assign trk_arm = lfsr_q[0] && lfsr_q[3];
`endif

  // ---------------------------------------------------------------------------------------
  // Reference.
  // ---------------------------------------------------------------------------------------
  logic                 exp_pop;
  logic                 exp_loop;
  logic                 exp_loop_trk;
  logic [         31:0] exp_instr;
  logic [         31:0] exp_op_a;
  logic                 exp_int_result;
  logic                 exp_discard;
  logic                 err_pop_abort;
  logic                 err_plain_early;
  logic                 err_table_full;
  logic [          1:0] r_valid;
  len_t                 r_len          [2];
  len_t                 r_ncap         [2];
  logic [         31:0] r_max          [2];
  logic [          1:0] r_inner;
  logic [          3:0] r_smsk         [2];
  logic [          2:0] r_scnt         [2];
  idx_t                 r_j;
  logic [         31:0] r_i;
  logic [          2:0] r_off;
  logic [          5:0] r_dq;
  logic [          5:0] r_db;
  logic                 r_disc;
  logic                 r_disc_cut;
  logic                 r_cap;
  logic                 r_cap_sel;
  logic                 r_cut;
  logic                 r_trk_valid;
  logic                 r_trk_loop;
  idx_t                 r_trk_j;
  logic [         31:0] r_trk_instr;
  logic [         31:0] r_trk_op_a;

  nj_fpss_seq_ref #(
      .Entries  (Entries),
      .QCntWidth(QCntWidth)
  ) u_ref (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .q_valid_i        (q_valid_i),
      .q_instr_i        (q_data_i.instr),
      .q_op_a_i         (q_data_i.op_a),
      .q_int_result_i   (q_data_i.int_result),
      .q_count_i        (q_count_i),
      .q_push_i         (q_push_i),
      .pop_i            (pop),
      .abort_i          (abort_i),
      .out_i            (s0_valid_o),
      .trk_arm_i        (trk_arm),
      .exp_pop_o        (exp_pop),
      .exp_loop_o       (exp_loop),
      .exp_loop_trk_o   (exp_loop_trk),
      .exp_instr_o      (exp_instr),
      .exp_op_a_o       (exp_op_a),
      .exp_int_result_o (exp_int_result),
      .exp_discard_o    (exp_discard),
      .err_pop_abort_o  (err_pop_abort),
      .err_plain_early_o(err_plain_early),
      .err_table_full_o (err_table_full),
      .loop_valid_o     (r_valid),
      .loop_len_o       (r_len),
      .loop_ncap_o      (r_ncap),
      .loop_max_o       (r_max),
      .loop_inner_o     (r_inner),
      .loop_smsk_o      (r_smsk),
      .loop_scnt_o      (r_scnt),
      .rep_j_o          (r_j),
      .rep_i_o          (r_i),
      .rep_off_o        (r_off),
      .disc_queue_o     (r_dq),
      .disc_body_o      (r_db),
      .disc_cut_o       (r_disc_cut),
      .cap_o            (r_cap),
      .cap_sel_o        (r_cap_sel),
      .cut_o            (r_cut),
      .trk_valid_o      (r_trk_valid),
      .trk_loop_o       (r_trk_loop),
      .trk_j_o          (r_trk_j),
      .trk_instr_o      (r_trk_instr),
      .trk_op_a_o       (r_trk_op_a)
  );

  // Discard mode: either count above zero.
  assign r_disc = (r_dq != '0) || (r_db != '0);

  // ---------------------------------------------------------------------------------------
  // Offload stream position (body entries still to come) and the previous cycle.
  // ---------------------------------------------------------------------------------------
  logic                    head_frep;
  logic                    head_sys;
  len_t                    body_rem_q;
  logic                    held_q;
  nj_pkg::nj_offload_req_t held_data_q;
  logic                    abort_prev_q;

  assign head_frep = (q_data_i.instr[6:0] == OpcCustom1) && (q_data_i.instr[14:13] == 2'b01);
  assign head_sys = (q_data_i.instr[6:0] == OpcSystem);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_stream
    if (!rst_ni) begin
      body_rem_q <= '0;
      held_q <= 1'b0;
      held_data_q <= '0;
      abort_prev_q <= 1'b0;
    end else begin
      held_q <= q_valid_i && !pop;
      held_data_q <= q_data_i;
      abort_prev_q <= abort_i;
      if (pop) begin
        if (body_rem_q != '0) begin
          body_rem_q <= head_sys ? len_t'(0) : body_rem_q - len_t'(1);
        end else if (head_frep) begin
          body_rem_q <= len_t'(q_data_i.instr[24:20]) + len_t'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Rules and properties as expressions.
  // ---------------------------------------------------------------------------------------
  logic [LenWidth:0] used_sum;
  logic              head_entry_ready;
  logic              work;
  logic              rule_queue;
  logic              rule_head_held;
  logic              rule_body;
  logic              rule_frep;
  logic              p_pop_data;
  logic              p_loop_flags;
  logic              p_trk_data;
  logic              p_pop_body;
  logic              p_pop_frep;
  logic              p_pop_disc;
  logic              p_disc_body;

  // Ring entries the registered loops hold.
  assign used_sum = (r_valid[0] ? {1'b0, r_len[0]} : '0) + (r_valid[1] ? {1'b0, r_len[1]} : '0);

  // Work the sequencer can do in this cycle with S0 ready: a discard, the head loop's next
  // entry (captured, or at the queue head in its first pass), a pass-through or an frep
  // with no loop.
  assign head_entry_ready = r_valid[0] && ((len_t'(r_j) < r_ncap[0]) ||
                                           (r_cap && !r_cap_sel && q_valid_i && !head_sys));
  assign work = !abort_i && s0_ready_i &&
                ((r_disc && q_valid_i) || head_entry_ready ||
                 (r_valid[0] && q_valid_i) || (!r_valid[0] && q_valid_i));

  assign rule_queue = (q_valid_i == (q_count_i != '0)) &&
                      (!q_push_i || (q_count_i < QCntWidth'(Depth)));
  assign rule_head_held = !held_q || (q_data_i == held_data_q);
  assign rule_body = !(q_valid_i && (body_rem_q != '0)) || !q_data_i.int_result &&
                     (head_sys || !head_frep);
  assign rule_frep = !(q_valid_i && (body_rem_q == '0) && head_frep) ||
                     ((q_data_i.instr[24:20] < 5'(Entries)) && !q_data_i.int_result);

  assign p_pop_data = !(s0_valid_o && exp_pop) ||
                      ((s0_instr_o == exp_instr) && (s0_op_a_o == exp_op_a) &&
                       (s0_int_result_o == exp_int_result) && (s0_discard_o == exp_discard));
  assign p_loop_flags = !(s0_valid_o && exp_loop) || (!s0_int_result_o && !s0_discard_o);
  assign p_trk_data = !(s0_valid_o && exp_loop_trk) ||
                      ((s0_instr_o == exp_instr) && (s0_op_a_o == exp_op_a));
  // Pops that wait for nothing: a body entry (S0 back-pressure does not stop capture), an
  // frep with a free record and ring room, a discarded entry without integer result.
  assign p_pop_body = !(!abort_i && !r_disc && r_cap && q_valid_i && !head_sys) || pop;
  assign p_pop_frep = !(!abort_i && !r_disc && !r_cap && !r_valid[1] && q_valid_i &&
                        head_frep && (used_sum + (LenWidth + 1)'(q_data_i.instr[24:20]) +
                                      1'b1 <= (LenWidth + 1)'(Entries))) || pop;
  assign p_pop_disc = !(!abort_i && r_disc && q_valid_i &&
                        (!q_data_i.int_result || head_frep || s0_ready_i)) || pop;
  // The discard counts against the offload stream: outside a capture, once the entries
  // queued at the abort are removed, the body part is exactly the body words still to come
  // (none are awaited that the core will not send, none are let through), or zero with the
  // core's abort request at the head, which a cut capture leaves there.
  assign p_disc_body = !((r_dq == '0) && !r_cap) || (6'(body_rem_q) == r_db) ||
                       ((r_db == '0) && q_valid_i && head_sys);

`ifdef FORMAL
  always_comb begin : proc_assume
    if (rst_ni) begin
      assume (rule_queue);
      assume (rule_head_held);
      assume (rule_body);
      assume (rule_frep);
    end
  end

  always_comb begin : proc_assert
    if (rst_ni) begin
      // Handshakes and status.
      assert (!q_pop_o || q_valid_i);
      assert (!s0_valid_o || s0_ready_i);
      assert (idle_o == (!r_valid[0] && !r_disc));
      assert (!abort_prev_q || (loop_valid_i == 2'b00));
      // The chapter's pop rules.
      assert (!err_pop_abort);
      assert (!err_plain_early);
      assert (!err_table_full);
      // Every output is the one the reference names; popped plain entries and discarded
      // entries with an integer result leave in their pop cycle.
      assert (!s0_valid_o || exp_pop || exp_loop);
      assert (!exp_pop || s0_valid_o);
      assert (p_pop_data);
      assert (p_loop_flags);
      assert (p_trk_data);
      assert (!(abort_i && s0_valid_o));
      // Progress and no bubble.
      assert (!work || s0_valid_o || pop || r_cut);
      assert (!(work && head_entry_ready && !r_cut) || s0_valid_o);
      assert (p_pop_body);
      assert (p_pop_frep);
      assert (p_pop_disc);
      assert (p_disc_body);
    end
  end
`else
  a_rule_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) rule_queue)
  else $error("fpss_seq: queue valid against count %0d, or a push into a full queue", q_count_i);

  a_rule_head_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) rule_head_held)
  else $error("fpss_seq: queue head changed before its pop");

  a_rule_body :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) rule_body)
  else $error("fpss_seq: body entry %08h an frep or with integer result", q_data_i.instr);

  a_rule_frep :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) rule_frep)
  else $error("fpss_seq: frep %08h too long or with integer result", q_data_i.instr);

  a_pop_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) !q_pop_o || q_valid_i)
  else $error("fpss_seq: pop of an empty queue");

  a_valid_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) !s0_valid_o || s0_ready_i)
  else $error("fpss_seq: s0_valid_o without s0_ready_i");

  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      idle_o == (!r_valid[0] && !r_disc))
  else
    $error(
        "fpss_seq: idle_o %0d, loops %b, discard counts %0d (queue) %0d (body)",
        idle_o,
        r_valid,
        r_dq,
        r_db
    );

  a_disc_body :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) p_disc_body)
  else
    $error(
        "fpss_seq: discard body part %0d, %0d body words to come (queue part %0d)",
        r_db,
        body_rem_q,
        r_dq
    );

  a_abort_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !abort_prev_q || (loop_valid_i == 2'b00))
  else $error("fpss_seq: loop table not empty after an abort");

  a_pop_rules :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !err_pop_abort && !err_plain_early && !err_table_full)
  else $error("fpss_seq: pop in an abort cycle, plain pop before a loop ended or a third loop");

  a_out_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      (!s0_valid_o || exp_pop || exp_loop) && !(abort_i && s0_valid_o))
  else $error("fpss_seq: output %08h not expected", s0_instr_o);

  a_pop_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) !exp_pop || s0_valid_o)
  else $error("fpss_seq: popped entry %08h not issued in its pop cycle", q_data_i.instr);

  a_pop_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) p_pop_data)
  else $error("fpss_seq: output %08h for popped entry %08h", s0_instr_o, exp_instr);

  a_loop_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) p_loop_flags)
  else $error("fpss_seq: loop output with int_result or discard");

  a_trk_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q) p_trk_data)
  else
    $error(
        "fpss_seq: loop output %08h/%08h, expected %08h/%08h",
        s0_instr_o,
        s0_op_a_o,
        exp_instr,
        exp_op_a
    );

  a_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !work || s0_valid_o || pop || r_cut)
  else $error("fpss_seq: no progress with work pending");

  a_no_bubble :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      !(work && head_entry_ready && !r_cut) || s0_valid_o)
  else $error("fpss_seq: bubble with the head loop's next entry captured");

  a_pop_nowait :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !rst_seen_q)
      p_pop_body && p_pop_frep && p_pop_disc)
  else
    $error(
        "fpss_seq: body entry (%0d), frep (%0d) or discard (%0d) not popped",
        p_pop_body,
        p_pop_frep,
        p_pop_disc
    );
`endif

endmodule
