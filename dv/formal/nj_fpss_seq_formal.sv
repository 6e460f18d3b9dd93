// nj_fpss_seq_formal: proof harness of the FP sequencer nj_fpss_seq for SymbiYosys.
//
// The input queue is an abstract nj_fifo head: a count, valid while above zero, the head
// stable until popped, no push into a full queue (the core's credits). The core's offload
// rules (custom instruction chapter) are assumed of the popped stream: the blen + 1 entries
// after an frep are body instructions (not frep, not a CSR access, no integer result) or
// end early at the core's abort request (a CSR access without result); an frep has
// blen + 1 <= RepBufEntries and no integer result. Iteration counts, op_a, abort_i and
// s0_ready_i are free. Reset in the first cycle and at any time. nj_fpss_seq_ref
// (dv/formal/models) names the next S0 output; proved: every output is the one it names
// (data and staggering through an arbitrary tracked body entry), popped plain entries leave
// in their pop cycle, no pop of an empty queue, no pop or output in an abort cycle,
// s0_valid_o only with s0_ready_i (a load strobe), idle_o exactly without loop or discard,
// the loop table empty after an abort, and progress: with s0_ready_i and work pending, each
// cycle without abort outputs, pops or cuts a capture, and a captured head-loop entry
// leaves in every such cycle (no bubble, also between loops); body entries, discards
// without result and an frep with room are popped without waiting for S0. Lemmas tie the
// reference's state to the sequencer's for k-induction.
module nj_fpss_seq_formal #(
    parameter int unsigned CfgSel = nj_cfg_pkg::CfgSelEdgeMain,
    parameter bit Lemmas = 1'b1,  // 0: properties only (planted-fault runs, bounded)
    localparam nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::cfg_select(CfgSel),
    localparam int unsigned Entries = Cfg.RepBufEntries,
    localparam int unsigned Depth = Cfg.OffloadDepth,
    localparam int unsigned QCntWidth = $clog2(Depth + 1),
    localparam int unsigned IdxWidth = $clog2(Entries),
    localparam int unsigned LenWidth = IdxWidth + 1
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    q_push_i,
    input nj_pkg::nj_offload_req_t q_data_i,
    input logic                    abort_i,
    input logic                    s0_ready_i,
    input logic                    trk_arm_i
);

  localparam logic [6:0] OpcSystem = 7'b1110011;
  localparam logic [6:0] OpcCustom1 = 7'b0101011;

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [LenWidth-1:0] len_t;

  logic                 q_valid;
  logic [QCntWidth-1:0] q_count;
  logic                 q_pop;
  logic                 s0_valid;
  logic [         31:0] s0_instr;
  logic [         31:0] s0_op_a;
  logic                 s0_int_result;
  logic                 s0_discard;
  logic                 idle;
  logic                 pop;

  nj_fpss_seq #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .q_valid_i      (q_valid),
      .q_data_i       (q_data_i),
      .q_count_i      (q_count),
      .q_push_i       (q_push_i),
      .q_pop_o        (q_pop),
      .abort_i        (abort_i),
      .s0_ready_i     (s0_ready_i),
      .s0_valid_o     (s0_valid),
      .s0_instr_o     (s0_instr),
      .s0_op_a_o      (s0_op_a),
      .s0_int_result_o(s0_int_result),
      .s0_discard_o   (s0_discard),
      .idle_o         (idle)
  );

  assign pop = q_pop && q_valid;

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
  logic [          5:0] r_disc;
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
      .q_valid_i        (q_valid),
      .q_instr_i        (q_data_i.instr),
      .q_op_a_i         (q_data_i.op_a),
      .q_int_result_i   (q_data_i.int_result),
      .q_count_i        (q_count),
      .q_push_i         (q_push_i),
      .pop_i            (pop),
      .abort_i          (abort_i),
      .out_i            (s0_valid),
      .trk_arm_i        (trk_arm_i),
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
      .disc_o           (r_disc),
      .cap_o            (r_cap),
      .cap_sel_o        (r_cap_sel),
      .cut_o            (r_cut),
      .trk_valid_o      (r_trk_valid),
      .trk_loop_o       (r_trk_loop),
      .trk_j_o          (r_trk_j),
      .trk_instr_o      (r_trk_instr),
      .trk_op_a_o       (r_trk_op_a)
  );

  // ---------------------------------------------------------------------------------------
  // Environment: queue head and the core's offload rules.
  // ---------------------------------------------------------------------------------------
  logic                    head_frep;
  logic                    head_sys;
  logic [QCntWidth-1:0]    cnt_q;
  logic                    held_q;
  nj_pkg::nj_offload_req_t held_data_q;
  len_t                    body_rem_q;

  assign head_frep = (q_data_i.instr[6:0] == OpcCustom1) && (q_data_i.instr[14:13] == 2'b01);
  assign head_sys = (q_data_i.instr[6:0] == OpcSystem);
  assign q_valid = (cnt_q != '0);
  assign q_count = cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_queue
    if (!rst_ni) begin
      cnt_q <= '0;
      held_q <= 1'b0;
      held_data_q <= '0;
      body_rem_q <= '0;
    end else begin
      cnt_q <= cnt_q + QCntWidth'(q_push_i) - QCntWidth'(pop);
      held_q <= q_valid && !pop;
      held_data_q <= q_data_i;
      if (pop) begin
        if (body_rem_q != '0) begin
          body_rem_q <= head_sys ? len_t'(0) : body_rem_q - len_t'(1);
        end else if (head_frep) begin
          body_rem_q <= len_t'(q_data_i.instr[24:20]) + len_t'(1);
        end
      end
    end
  end

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
    if (q_push_i) assume (cnt_q < QCntWidth'(Depth));
    if (held_q) assume (q_data_i == held_data_q);
    if (q_valid && (body_rem_q != '0)) begin
      if (head_sys) begin
        assume (!q_data_i.int_result);
      end else begin
        assume (!head_frep && !q_data_i.int_result);
      end
    end
    if (q_valid && (body_rem_q == '0) && head_frep) begin
      assume ((q_data_i.instr[24:20] < 5'(Entries)) && !q_data_i.int_result);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Properties.
  // ---------------------------------------------------------------------------------------
  logic abort_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_prev
    if (!rst_ni) begin
      abort_prev_q <= 1'b0;
    end else begin
      abort_prev_q <= abort_i;
    end
  end

  // Ring entries the registered loops hold; the tracked entry's ring slot.
  logic [LenWidth:0] used_sum;
  idx_t              trk_slot;

  assign used_sum = (r_valid[0] ? {1'b0, r_len[0]} : '0) + (r_valid[1] ? {1'b0, r_len[1]} : '0);
  assign trk_slot = u_dut.loop_q[r_trk_loop].start + r_trk_j;

  // Work the sequencer can do in this cycle with S0 ready: a discard, the head loop's next
  // entry (captured, or at the queue head), a pass-through or an frep with no loop.
  logic work;
  logic head_entry_ready;

  assign head_entry_ready = r_valid[0] && (len_t'(r_j) < r_ncap[0]);
  assign work = !abort_i && s0_ready_i &&
                (((r_disc != '0) && q_valid) || head_entry_ready ||
                 (r_valid[0] && q_valid) || (!r_valid[0] && q_valid));

  always_comb begin : proc_assert
    if (rst_ni && !init_q) begin
      // Handshakes and status.
      assert (!q_pop || q_valid);
      assert (!s0_valid || s0_ready_i);
      assert (idle == (!r_valid[0] && (r_disc == '0)));
      assert (!abort_prev_q || (!u_dut.loop_q[0].valid && !u_dut.loop_q[1].valid));
      // The chapter's pop rules.
      assert (!err_pop_abort);
      assert (!err_plain_early);
      assert (!err_table_full);
      // Every output is the one the reference names; popped plain and discarded entries
      // with an integer result leave in their pop cycle.
      assert (!s0_valid || exp_pop || exp_loop);
      assert (!exp_pop || s0_valid);
      if (s0_valid && exp_pop) begin
        assert (s0_instr == exp_instr);
        assert (s0_op_a == exp_op_a);
        assert (s0_int_result == exp_int_result);
        assert (s0_discard == exp_discard);
      end
      if (s0_valid && exp_loop) begin
        assert (!s0_int_result && !s0_discard);
      end
      if (s0_valid && exp_loop_trk) begin
        assert (s0_instr == exp_instr);
        assert (s0_op_a == exp_op_a);
      end
      assert (!(abort_i && s0_valid));
      // Progress and no bubble.
      assert (!work || s0_valid || pop || r_cut);
      assert (!(work && head_entry_ready && !r_cut) || s0_valid);
      // Pops that wait for nothing: a body entry (S0 back-pressure does not stop capture),
      // an frep with a free record and ring room, a discarded entry without integer result.
      assert (!(!abort_i && (r_disc == '0) && r_cap && q_valid && !head_sys) || pop);
      assert (!(!abort_i && (r_disc == '0) && !r_cap && !r_valid[1] && q_valid && head_frep &&
                (used_sum + (LenWidth + 1)'(q_data_i.instr[24:20]) + 1'b1 <=
                 (LenWidth + 1)'(Entries))) || pop);
      assert (!(!abort_i && (r_disc != '0) && q_valid &&
                (!q_data_i.int_result || head_frep || s0_ready_i)) || pop);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Lemmas: the reference's state as the sequencer holds it.
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_lemma
    if (Lemmas && rst_ni && !init_q) begin
      assert (cnt_q <= QCntWidth'(Depth));
      assert (!r_valid[1] || r_valid[0]);
      assert (!(r_valid[1] && (r_ncap[0] != r_len[0])));
      assert ((r_disc == '0) || (r_valid == 2'b00));
      assert (r_disc <= 6'(Entries + Depth));
      for (int k = 0; k < 2; k++) begin
        assert (u_dut.loop_q[k].valid == r_valid[k]);
        if (r_valid[k]) begin
          assert ((r_len[k] != '0) && (r_len[k] <= len_t'(Entries)));
          assert (r_ncap[k] <= r_len[k]);
          assert (len_t'(u_dut.loop_q[k].last) + len_t'(1) == r_len[k]);
          assert (u_dut.loop_q[k].captured == r_ncap[k]);
          assert (u_dut.loop_q[k].iter_max == r_max[k]);
          assert (u_dut.loop_q[k].inner == r_inner[k]);
          assert (u_dut.loop_q[k].smsk == r_smsk[k]);
          assert (u_dut.loop_q[k].scnt == r_scnt[k]);
        end else begin
          assert (u_dut.loop_q[k] == '0);
        end
      end
      assert ({1'b0, u_dut.used_q} == used_sum);
      assert (used_sum <= (LenWidth + 1)'(Entries));
      if (r_valid[1]) begin
        assert (u_dut.loop_q[1].start == u_dut.loop_q[0].start + idx_t'(r_len[0]));
        assert (u_dut.wptr_q == u_dut.loop_q[1].start + idx_t'(r_ncap[1]));
      end else if (r_valid[0]) begin
        assert (u_dut.wptr_q == u_dut.loop_q[0].start + idx_t'(r_ncap[0]));
      end
      // Replay position.
      assert (u_dut.body_idx_q == r_j);
      assert (u_dut.iter_q == r_i);
      assert (u_dut.stg_q == r_off);
      if (r_valid[0]) begin
        assert (len_t'(r_j) < r_len[0]);
        assert (r_i <= r_max[0]);
        assert (r_off <= r_scnt[0]);
        assert ((r_i != '0) || (r_off == '0));
        if (r_ncap[0] != r_len[0]) begin
          assert (len_t'(r_j) <= r_ncap[0]);
          if (!r_inner[0]) assert (r_i == '0);
          if (r_inner[0] && (len_t'(r_j) == r_ncap[0])) assert (r_i == '0);
        end
      end else begin
        assert ((r_j == '0) && (r_i == '0) && (r_off == '0));
      end
      assert (u_dut.disc_cnt_q == r_disc);
      // Offload stream position against the capture.
      if ((r_disc == '0) && r_cap) begin
        assert (body_rem_q == r_len[r_cap_sel] - r_ncap[r_cap_sel]);
      end else if (r_disc == '0) begin
        assert ((body_rem_q == '0) || (q_valid && head_sys));
      end else begin
        assert ((6'(body_rem_q) <= r_disc) || (q_valid && head_sys));
      end
      // The tracked entry sits in its ring slot.
      if (r_trk_valid) begin
        assert (r_valid[r_trk_loop]);
        assert (len_t'(r_trk_j) < r_ncap[r_trk_loop]);
        assert (u_dut.ring_q[trk_slot].instr == r_trk_instr);
        assert (u_dut.ring_q[trk_slot].op_a == r_trk_op_a);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Reachability.
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_cover
    if (rst_ni && !init_q) begin
      // Both records registered, the ring full.
      cover ((r_valid == 2'b11) && (used_sum == (LenWidth + 1)'(Entries)));
      // Back-to-back: the head loop's last output with the next loop captured.
      cover (s0_valid && exp_loop && r_valid[1] && (r_ncap[1] == r_len[1]) &&
             (len_t'(r_j) == r_len[0] - len_t'(1)) && (r_i == r_max[0]));
      // The tracked entry replayed from the ring with a stagger offset, both modes, after
      // the stagger counter wrapped once, at a ring slot past the wrap of the ring index.
      cover (s0_valid && exp_loop_trk && !r_inner[0] && (r_off != '0) &&
             (r_i > 32'(r_scnt[0])) && (len_t'(trk_slot) < len_t'(u_dut.loop_q[0].start)));
      cover (s0_valid && exp_loop_trk && r_inner[0] && (r_off == 3'd2) && (r_smsk[0] == 4'hf));
      // Cuts: a loop kept with its captured entries, and one removed.
      cover (r_cut && r_valid[0] && (r_ncap[r_cap_sel] != '0) && !u_dut.cut_empty);
      cover (r_cut && u_dut.cut_empty && r_cap_sel);
      // Abort during a capture with more body to come than queued entries; a discarded
      // entry with an integer result; a discard extended by an frep.
      cover (abort_i && r_cap && (r_len[r_cap_sel] - r_ncap[r_cap_sel] > len_t'(q_count)));
      cover (s0_valid && s0_discard);
      cover (pop && (r_disc != '0) && head_frep && (r_disc < 6'd3));
      // The core's abort request that ends a body, discarded with the offloads behind it
      // because an abort during the capture counted the body's full length.
      cover (pop && (r_disc > 6'd1) && head_sys && (body_rem_q != '0));
    end
  end

endmodule
