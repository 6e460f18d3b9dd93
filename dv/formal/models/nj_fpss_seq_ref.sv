// nj_fpss_seq_ref: formal reference of FREP expansion, for the sequencer's proof.
//
// Follows the custom instruction chapter (frep fields, repetition, staggering) and the FP
// subsystem chapter (capture cut by a CSR access, abort and discard counts) over the stream
// of entries the sequencer pops, and names the output S0 must receive next: a popped plain
// entry (once, unstaggered, in the cycle of its pop), an entry discarded with an integer
// result (flagged), or the next repetition of the head loop's next body entry. Loop bodies
// are not stored: the data of one body entry, picked by trk_arm_i at its pop, is kept with
// its loop and body index, so the harness checks the data of every output of that entry;
// the entry is arbitrary, so every output is checked. Two loop records (the chapter's loop
// table); err_* flags name pops the chapter does not allow. Combinational outputs describe
// the current cycle after its pop; the state advances with the pops and with out_i (the
// sequencer's output strobe). No handshake of its own: it observes.
module nj_fpss_seq_ref #(
    parameter int unsigned Entries = 16,
    parameter int unsigned QCntWidth = 4,
    localparam int unsigned IdxWidth = $clog2(Entries),
    localparam int unsigned LenWidth = IdxWidth + 1,
    localparam int unsigned DiscWidth = 6
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // queue head and its pop
    input  logic                 q_valid_i,
    input  logic [         31:0] q_instr_i,
    input  logic [         31:0] q_op_a_i,
    input  logic                 q_int_result_i,
    input  logic [QCntWidth-1:0] q_count_i,
    input  logic                 q_push_i,
    input  logic                 pop_i,
    input  logic                 abort_i,
    input  logic                 out_i,
    input  logic                 trk_arm_i,
    // expected output of this cycle
    output logic                 exp_pop_o,         // the popped entry goes to S0 now
    output logic                 exp_loop_o,        // the head loop's next output is due
    output logic                 exp_loop_trk_o,    // ... and it is the tracked entry
    output logic [         31:0] exp_instr_o,
    output logic [         31:0] exp_op_a_o,
    output logic                 exp_int_result_o,
    output logic                 exp_discard_o,
    // chapter violations by the observed pops
    output logic                 err_pop_abort_o,   // pop in an abort cycle
    output logic                 err_plain_early_o, // plain entry popped while a loop waits
    output logic                 err_table_full_o,  // frep popped with two loops registered
    // state, for the harness's lemmas and progress properties
    output logic [          1:0] loop_valid_o,
    output logic [ LenWidth-1:0] loop_len_o        [2],
    output logic [ LenWidth-1:0] loop_ncap_o       [2],
    output logic [         31:0] loop_max_o        [2],
    output logic [          1:0] loop_inner_o,
    output logic [          3:0] loop_smsk_o       [2],
    output logic [          2:0] loop_scnt_o       [2],
    output logic [ IdxWidth-1:0] rep_j_o,
    output logic [         31:0] rep_i_o,
    output logic [          2:0] rep_off_o,
    output logic [DiscWidth-1:0] disc_queue_o,      // discard count, queue part
    output logic [DiscWidth-1:0] disc_body_o,       // discard count, body part
    output logic                 disc_cut_o,        // the pop is the abort request cutting it
    output logic                 cap_o,             // a loop body is being captured
    output logic                 cap_sel_o,         // ... by record 1
    output logic                 cut_o,             // this cycle cuts the capture
    output logic                 trk_valid_o,
    output logic                 trk_loop_o,
    output logic [ IdxWidth-1:0] trk_j_o,
    output logic [         31:0] trk_instr_o,
    output logic [         31:0] trk_op_a_o
);

  localparam logic [6:0] OpcSystem = 7'b1110011;
  localparam logic [6:0] OpcCustom1 = 7'b0101011;

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [LenWidth-1:0] len_t;
  typedef logic [DiscWidth-1:0] disc_t;

  typedef struct packed {
    logic        valid;
    len_t        len;    // body length (after a cut: the entries captured)
    len_t        ncap;   // body entries popped so far
    logic [31:0] max;    // last repetition index
    logic        inner;
    logic [3:0]  smsk;
    logic [2:0]  scnt;   // stagger count minus one
  } ref_loop_t;

  // Register staggering as the custom instruction and FP subsystem chapters state it: only
  // the selected fields that name a register. rd and rs1 in OP-FP, the R4 opcodes (MADD,
  // MSUB, NMSUB, NMADD, custom-2) and custom-3; rs2 there too, except in the OP-FP words
  // with funct5 bit 3 set (fsqrt 01011, fcvt between FP formats 01000, fcvt to and from
  // integer 11000 and 11010, fclass and fmv 11100 and 11110) and in custom-3 vfsqrt.s
  // (01011) and vfsum.s (01101); rs3 in the R4 opcodes only. Other opcodes stay as they are.
  function automatic logic [31:0] ref_stagger(logic [31:0] instr, logic [3:0] smsk,
                                              logic [2:0] off);
    logic [31:0] word;
    logic [ 6:0] opc;
    logic [ 4:0] f5;
    logic        fp_op;
    logic        r4;
    logic        rs2_reg;
    opc = instr[6:0];
    f5 = instr[31:27];
    r4 = (opc == 7'h43) || (opc == 7'h47) || (opc == 7'h4b) || (opc == 7'h4f) ||
         (opc == 7'h5b);
    fp_op = r4 || (opc == 7'h53) || (opc == 7'h7b);
    rs2_reg = r4;
    if (opc == 7'h53) begin
      rs2_reg = !f5[3];
    end
    if (opc == 7'h7b) begin
      rs2_reg = (f5 != 5'b01011) && (f5 != 5'b01101);
    end
    word = instr;
    if (fp_op && smsk[0]) word[11:7] = instr[11:7] + {2'b00, off};
    if (fp_op && smsk[1]) word[19:15] = instr[19:15] + {2'b00, off};
    if (rs2_reg && smsk[2]) word[24:20] = instr[24:20] + {2'b00, off};
    if (r4 && smsk[3]) word[31:27] = instr[31:27] + {2'b00, off};
    return word;
  endfunction

  ref_loop_t   loop_q    [2];
  ref_loop_t   loop_d    [2];
  idx_t        j_q;
  idx_t        j_d;
  logic [31:0] i_q;
  logic [31:0] i_d;
  logic [ 2:0] off_q;
  logic [ 2:0] off_d;
  disc_t       dq_q;
  disc_t       dq_d;
  disc_t       db_q;
  disc_t       db_d;
  logic        trk_valid_q;
  logic        trk_valid_d;
  logic        trk_loop_q;
  logic        trk_loop_d;
  idx_t        trk_j_q;
  idx_t        trk_j_d;
  logic [31:0] trk_instr_q;
  logic [31:0] trk_instr_d;
  logic [31:0] trk_op_a_q;
  logic [31:0] trk_op_a_d;

  logic        head_frep;
  logic        head_sys;
  len_t        head_len;
  logic        cap_act;
  logic        cap_sel;
  logic        cut;
  logic        disc;
  logic        disc_cut;
  disc_t       q_next;
  disc_t       abort_db;

  assign head_frep = (q_instr_i[6:0] == OpcCustom1) && (q_instr_i[14:13] == 2'b01);
  assign head_sys = (q_instr_i[6:0] == OpcSystem);
  assign head_len = len_t'(q_instr_i[24:20]) + len_t'(1);

  // The record whose body is being captured: the newest one with entries still to come.
  always_comb begin : proc_cap
    cap_act = 1'b0;
    cap_sel = 1'b0;
    if (loop_q[1].valid && (loop_q[1].ncap != loop_q[1].len)) begin
      cap_act = 1'b1;
      cap_sel = 1'b1;
    end else if (loop_q[0].valid && (loop_q[0].ncap != loop_q[0].len)) begin
      cap_act = 1'b1;
    end
  end

  // Discard mode: either discard count above zero.
  assign disc = (dq_q != '0) || (db_q != '0);

  // A CSR access in place of a body entry ends the capture (the core's abort request).
  assign cut = !abort_i && !disc && cap_act && q_valid_i && head_sys;

  // Discard counts at an abort: the queue part is the queue after this cycle's push, the
  // body part the rest of the body being captured, or what a discard in progress still
  // owes of a body if that is larger.
  assign q_next = disc_t'(q_count_i) + disc_t'(q_push_i);

  always_comb begin : proc_abort_cnt
    abort_db = db_q;
    if (cap_act && (disc_t'(loop_q[cap_sel].len - loop_q[cap_sel].ncap) > abort_db)) begin
      abort_db = disc_t'(loop_q[cap_sel].len - loop_q[cap_sel].ncap);
    end
  end

  // In discard mode, a CSR access popped while the body part exceeds the queue part is the
  // core's abort request cutting the discarded body: it ends the body part.
  assign disc_cut = pop_i && !abort_i && disc && head_sys && (db_q > dq_q);

  always_comb begin : proc_next
    ref_loop_t new_loop;
    logic      last;
    new_loop = '0;
    loop_d[0] = loop_q[0];
    loop_d[1] = loop_q[1];
    j_d = j_q;
    i_d = i_q;
    off_d = off_q;
    dq_d = dq_q;
    db_d = db_q;
    trk_valid_d = trk_valid_q;
    trk_loop_d = trk_loop_q;
    trk_j_d = trk_j_q;
    trk_instr_d = trk_instr_q;
    trk_op_a_d = trk_op_a_q;
    exp_pop_o = 1'b0;
    exp_loop_o = 1'b0;
    exp_loop_trk_o = 1'b0;
    exp_instr_o = q_instr_i;
    exp_op_a_o = q_op_a_i;
    exp_int_result_o = q_int_result_i;
    exp_discard_o = 1'b0;
    err_plain_early_o = 1'b0;
    err_table_full_o = 1'b0;
    last = 1'b0;

    // Cut: the body is the entries captured so far; outer mode runs its current pass only.
    // A record with nothing left to issue leaves.
    if (cut) begin
      loop_d[cap_sel].len = loop_q[cap_sel].ncap;
      if (!loop_q[cap_sel].inner) loop_d[cap_sel].max = cap_sel ? 32'd0 : i_q;
      if ((loop_q[cap_sel].ncap == '0) || (!cap_sel && (len_t'(j_q) == loop_q[0].ncap))) begin
        loop_d[cap_sel] = '0;
        if (!cap_sel) begin
          j_d = '0;
          i_d = '0;
          off_d = '0;
        end
        if (trk_valid_q && (trk_loop_q == cap_sel)) trk_valid_d = 1'b0;
      end
    end

    // Classification of the popped entry.
    if (pop_i && !abort_i) begin
      if (disc) begin
        // Every removal counts against both parts; an frep's body follows it; the abort
        // request ends the body it cuts.
        if (dq_q != '0) dq_d = dq_q - disc_t'(1);
        if (db_q != '0) db_d = db_q - disc_t'(1);
        if (head_frep && (disc_t'(head_len) > db_d)) db_d = disc_t'(head_len);
        if (disc_cut) db_d = '0;
        exp_pop_o = q_int_result_i && !head_frep;
        exp_discard_o = 1'b1;
      end else if (cap_act && !cut) begin
        loop_d[cap_sel].ncap = loop_q[cap_sel].ncap + len_t'(1);
        if (trk_arm_i && !trk_valid_q) begin
          trk_valid_d = 1'b1;
          trk_loop_d = cap_sel;
          trk_j_d = idx_t'(loop_q[cap_sel].ncap);
          trk_instr_d = q_instr_i;
          trk_op_a_d = q_op_a_i;
        end
      end else if (head_frep) begin
        new_loop.valid = 1'b1;
        new_loop.len = head_len;
        new_loop.max = q_op_a_i;
        new_loop.inner = q_instr_i[12];
        new_loop.smsk = q_instr_i[28:25];
        new_loop.scnt = q_instr_i[31:29];
        if (!loop_d[0].valid) begin
          loop_d[0] = new_loop;
        end else if (!loop_d[1].valid) begin
          loop_d[1] = new_loop;
        end else begin
          err_table_full_o = 1'b1;
        end
      end else begin
        exp_pop_o = 1'b1;
        err_plain_early_o = loop_d[0].valid;
      end
    end

    // The head loop's next output: body entry j, repetition i, stagger offset i mod (scnt+1).
    if (!exp_pop_o && loop_d[0].valid && (len_t'(j_q) < loop_d[0].ncap)) begin
      exp_loop_o = 1'b1;
      exp_loop_trk_o = trk_valid_d && !trk_loop_d && (trk_j_d == j_q);
      exp_instr_o = ref_stagger(trk_instr_d, loop_d[0].smsk, off_q);
      exp_op_a_o = trk_op_a_d;
      exp_int_result_o = 1'b0;
      if (out_i) begin
        last = (len_t'(j_q) == loop_d[0].len - len_t'(1)) && (i_q == loop_d[0].max);
        if (!loop_d[0].inner) begin
          if (len_t'(j_q) == loop_d[0].len - len_t'(1)) begin
            j_d = '0;
            i_d = i_q + 32'd1;
            off_d = (off_q == loop_d[0].scnt) ? 3'd0 : off_q + 3'd1;
          end else begin
            j_d = j_q + idx_t'(1);
          end
        end else begin
          if (i_q == loop_d[0].max) begin
            j_d = j_q + idx_t'(1);
            i_d = '0;
            off_d = '0;
          end else begin
            i_d = i_q + 32'd1;
            off_d = (off_q == loop_d[0].scnt) ? 3'd0 : off_q + 3'd1;
          end
        end
        if (last) begin
          loop_d[0] = loop_d[1];
          loop_d[1] = '0;
          j_d = '0;
          i_d = '0;
          off_d = '0;
          if (trk_valid_d && !trk_loop_d) trk_valid_d = 1'b0;
          trk_loop_d = 1'b0;
        end
      end
    end

    if (abort_i) begin
      loop_d[0] = '0;
      loop_d[1] = '0;
      j_d = '0;
      i_d = '0;
      off_d = '0;
      dq_d = q_next;
      db_d = abort_db;
      trk_valid_d = 1'b0;
    end
  end

  assign err_pop_abort_o = pop_i && abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_regs
    if (!rst_ni) begin
      loop_q[0] <= '0;
      loop_q[1] <= '0;
      j_q <= '0;
      i_q <= '0;
      off_q <= '0;
      dq_q <= '0;
      db_q <= '0;
      trk_valid_q <= 1'b0;
      trk_loop_q <= 1'b0;
      trk_j_q <= '0;
      trk_instr_q <= '0;
      trk_op_a_q <= '0;
    end else begin
      loop_q[0] <= loop_d[0];
      loop_q[1] <= loop_d[1];
      j_q <= j_d;
      i_q <= i_d;
      off_q <= off_d;
      dq_q <= dq_d;
      db_q <= db_d;
      trk_valid_q <= trk_valid_d;
      trk_loop_q <= trk_loop_d;
      trk_j_q <= trk_j_d;
      trk_instr_q <= trk_instr_d;
      trk_op_a_q <= trk_op_a_d;
    end
  end

  for (genvar k = 0; k < 2; k++) begin : gen_loop_out
    assign loop_valid_o[k] = loop_q[k].valid;
    assign loop_len_o[k] = loop_q[k].len;
    assign loop_ncap_o[k] = loop_q[k].ncap;
    assign loop_max_o[k] = loop_q[k].max;
    assign loop_inner_o[k] = loop_q[k].inner;
    assign loop_smsk_o[k] = loop_q[k].smsk;
    assign loop_scnt_o[k] = loop_q[k].scnt;
  end
  assign rep_j_o = j_q;
  assign rep_i_o = i_q;
  assign rep_off_o = off_q;
  assign disc_queue_o = dq_q;
  assign disc_body_o = db_q;
  assign disc_cut_o = disc_cut;
  assign cap_o = cap_act;
  assign cap_sel_o = cap_sel;
  assign cut_o = cut;
  assign trk_valid_o = trk_valid_q;
  assign trk_loop_o = trk_loop_q;
  assign trk_j_o = trk_j_q;
  assign trk_instr_o = trk_instr_q;
  assign trk_op_a_o = trk_op_a_q;

endmodule
