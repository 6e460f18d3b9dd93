// nj_fpss_seq_formal: proof harness of the FP sequencer nj_fpss_seq for SymbiYosys.
//
// The input queue is an abstract nj_fifo head (the fifo proofs cover the FIFO): a count of
// entries in a harness register, valid while above zero; the head's data and every other
// input are free, constrained by nj_fpss_seq_formal_props (dv/assert/fpss): the head stable
// until popped, no push into a full queue (the core's credits) and the core's offload rules
// for FREP bodies. Iteration counts, op_a, abort_i and s0_ready_i are free; trk_arm_i picks
// the tracked body entry. Reset is asserted in the first cycle and may be asserted again at
// any time. The properties are those of nj_fpss_seq_formal_props against the reference
// nj_fpss_seq_ref (dv/formal/models). This harness adds the lemmas that tie the
// reference's state to the sequencer's registers and ring (k-induction) and the covers;
// with Lemmas at 0 only the properties are asserted (planted-fault runs, bounded).
module nj_fpss_seq_formal #(
    parameter int unsigned CfgSel = nj_cfg_pkg::CfgSelEdgeMain,
    parameter bit Lemmas = 1'b1,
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
  logic [QCntWidth-1:0] cnt_q;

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

  nj_fpss_seq_formal_props #(
      .Cfg(Cfg)
  ) u_formal_props (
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
      .idle_o         (idle),
      .loop_valid_i   ({u_dut.loop_q[1].valid, u_dut.loop_q[0].valid}),
      .trk_arm_i      (trk_arm_i)
  );

  // Input queue level: pushes minus pops, as nj_fifo counts them.
  assign pop = q_pop && q_valid;
  assign q_valid = (cnt_q != '0);
  assign q_count = cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_queue
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      cnt_q <= cnt_q + QCntWidth'(q_push_i) - QCntWidth'(pop);
    end
  end

  logic init_q = 1'b1;
  logic cut_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_cut_prev
    if (!rst_ni) begin
      cut_prev_q <= 1'b0;
    end else begin
      cut_prev_q <= u_formal_props.r_disc_cut;
    end
  end

  always_ff @(posedge clk_i) begin : proc_init
    init_q <= 1'b0;
  end

  always_comb begin : proc_assume
    if (init_q) assume (!rst_ni);
  end

  // The reference's state and the properties module's stream position.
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
  logic                 exp_loop;
  logic                 exp_loop_trk;
  len_t                 body_rem_q;
  logic                 head_frep;
  logic                 head_sys;
  logic [   LenWidth:0] used_sum;
  idx_t                 trk_slot;

  for (genvar k = 0; k < 2; k++) begin : gen_ref_loop
    assign r_len[k] = u_formal_props.r_len[k];
    assign r_ncap[k] = u_formal_props.r_ncap[k];
    assign r_max[k] = u_formal_props.r_max[k];
    assign r_smsk[k] = u_formal_props.r_smsk[k];
    assign r_scnt[k] = u_formal_props.r_scnt[k];
  end
  assign r_valid = u_formal_props.r_valid;
  assign r_inner = u_formal_props.r_inner;
  assign r_j = u_formal_props.r_j;
  assign r_i = u_formal_props.r_i;
  assign r_off = u_formal_props.r_off;
  assign r_dq = u_formal_props.r_dq;
  assign r_db = u_formal_props.r_db;
  assign r_disc = u_formal_props.r_disc;
  assign r_disc_cut = u_formal_props.r_disc_cut;
  assign r_cap = u_formal_props.r_cap;
  assign r_cap_sel = u_formal_props.r_cap_sel;
  assign r_cut = u_formal_props.r_cut;
  assign r_trk_valid = u_formal_props.r_trk_valid;
  assign r_trk_loop = u_formal_props.r_trk_loop;
  assign r_trk_j = u_formal_props.r_trk_j;
  assign r_trk_instr = u_formal_props.r_trk_instr;
  assign r_trk_op_a = u_formal_props.r_trk_op_a;
  assign exp_loop = u_formal_props.exp_loop;
  assign exp_loop_trk = u_formal_props.exp_loop_trk;
  assign body_rem_q = u_formal_props.body_rem_q;
  assign head_frep = u_formal_props.head_frep;
  assign head_sys = u_formal_props.head_sys;
  assign used_sum = u_formal_props.used_sum;
  assign trk_slot = u_dut.loop_q[r_trk_loop].start + r_trk_j;

  // ---------------------------------------------------------------------------------------
  // Lemmas: the reference's state as the sequencer holds it.
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_lemma
    if (Lemmas && rst_ni && !init_q) begin
      assert (cnt_q <= QCntWidth'(Depth));
      assert (!r_valid[1] || r_valid[0]);
      assert (!(r_valid[1] && (r_ncap[0] != r_len[0])));
      assert (!r_disc || (r_valid == 2'b00));
      assert (r_dq <= 6'(cnt_q));
      assert (r_db <= 6'(Entries));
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
      assert (u_dut.disc_queue_q == r_dq);
      assert (u_dut.disc_body_q == r_db);
      // Offload stream position against the capture and the discard counts: in discard
      // mode the body part covers the body words to come (but with the core's abort
      // request at the head, after a cut), and it is exact while it exceeds the queue part.
      if (!r_disc && r_cap) begin
        assert (body_rem_q == r_len[r_cap_sel] - r_ncap[r_cap_sel]);
      end else if (!r_disc) begin
        assert ((body_rem_q == '0) || (q_valid && head_sys));
      end else begin
        assert ((6'(body_rem_q) <= r_db) || (q_valid && head_sys));
        assert ((r_db <= r_dq) || (6'(body_rem_q) == r_db));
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
      cover (pop && r_disc && head_frep && (r_dq < 6'd3));
      // The core's abort request cutting a discarded body: after the entries queued at the
      // abort, and among them; a CSR access discarded as a queued entry while a body part
      // is counted; an entry executed right after a cut.
      cover (r_disc_cut && (r_dq == '0) && (r_db > 6'd1));
      cover (r_disc_cut && (r_dq != '0));
      cover (pop && r_disc && head_sys && !r_disc_cut && (r_db != '0));
      cover (s0_valid && u_formal_props.exp_pop && !s0_discard && cut_prev_q);
    end
  end

endmodule
