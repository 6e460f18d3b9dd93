// nj_core_exec_ctrl: execute-stage control of the integer core.
//
// For the instruction in execute: decides its exception (in priority order), its stall
// conditions (all from registered state of the core, never from the address or another
// unit's combinational output), commit, the fetch redirect, and the pushes into the data
// port, offload register, stream configuration register, multiplier and divider. Holds the
// fence.i flush state, the WFI state and the frep body window. An instruction either
// traps (immediately, even if it would stall), commits (no stall) or waits. A halt point
// (debug mark, or ebreak with dcsr.ebreakm) neither traps nor commits: it waits for
// halt_quiet_i and then enters Debug Mode (dbg_enter_o); a resume redirects to dpc_i.
module nj_core_exec_ctrl #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // instruction in execute
    input  logic                                 valid_i,
    input  nj_core_pkg::nj_core_de_t             de_i,
    input  logic                          [31:0] alu_sum_i,         // rs1 + imm
    input  logic                                 br_taken_i,
    // core state
    input  logic                          [ 1:0] fs_i,
    input  logic                          [ 2:0] frm_i,
    input  logic                          [31:0] trap_target_i,
    input  logic                          [31:0] mepc_i,
    input  logic                                 irq_wake_i,
    // debug
    input  logic                                 ebreakm_i,
    input  logic                                 halt_quiet_i,      // registered
    input  logic                                 dbg_wake_i,        // halt pending: leave WFI
    input  logic                                 dbg_resume_i,
    input  logic                          [31:0] dpc_i,
    output logic                                 dbg_entry_wait_o,  // halt point in execute
    output logic                                 dbg_entry_ebreak_o,
    output logic                                 dbg_enter_o,
    // unit readiness (registered state)
    input  logic                                 lsu_push_ready_i,
    input  logic                                 lsu_queue_empty_i,
    input  logic                                 lsu_idle_i,
    input  logic                                 mul_ready_i,
    input  logic                                 div_ready_i,
    input  logic                                 sb_full_i,
    input  logic                                 off_can_push_i,
    input  logic                                 off_abort_pending_i,
    input  logic                                 off_credits_all_i,
    input  logic                                 caq_full_i,
    input  logic                                 scfg_can_push_i,
    input  logic                                 fpss_idle_i,
    input  logic                                 streams_drained_i,
    input  logic                                 fetch_flush_done_i,
    // outcome
    output logic                                 stall_o,           // not done this cycle
    output logic                                 commit_o,
    output logic                                 trap_o,
    output logic                                 trap_irq_o,
    output logic                          [ 4:0] trap_code_o,
    output logic                          [31:0] trap_tval_o,
    output logic                                 redirect_o,
    output logic                          [31:0] redirect_target_o,
    output logic                                 early_we_o,        // rd written now
    output logic                                 sb_alloc_o,        // rd written late
    output logic                                 scfg_zero_o,       // scfgr of no stream
    // pushes
    output logic                                 lsu_push_o,
    output nj_core_pkg::nj_core_lsu_req_t        lsu_req_o,
    output logic                                 off_push_o,
    output nj_pkg::nj_offload_req_t              off_req_o,
    output logic                                 off_abort_o,
    output logic                                 caq_push_o,
    output nj_pkg::nj_tcdm_addr_t                caq_addr_o,
    output logic                                 scfg_push_o,
    output nj_pkg::nj_scfg_req_t                 scfg_req_o,
    output logic                                 mul_start_o,
    output logic                                 div_start_o,
    // CSR side effects
    output logic                                 csr_en_o,
    output logic                          [31:0] csr_operand_o,
    output logic                                 mret_o,
    output logic                                 fs_dirty_o,
    output logic                                 frm_write_o,
    output logic                                 fcsr_write_o,
    // core state
    output logic                                 wfi_o,             // WFI state
    output logic                                 frep_window_o,     // decode: inside a body
    output logic                                 frep_sent_o,       // frep in offload register
    output logic                                 fetch_flush_o,     // fence.i flush level
    output logic                                 fetch_flush_next_o,  // its next value
    output logic                                 offload_stall_o
);

  import nj_core_pkg::*;

  localparam logic [11:0] WindowTag = Cfg.ClusterBase[31:20];
  localparam logic [19:0] TcdmLimit = Cfg.TcdmBytes[19:0];

  nj_core_dec_t dec;
  assign dec = de_i.dec;

  // Fields of the decoded record used only in other stages.
  logic unused_dec;
  assign unused_dec = ^{dec.alu_op, dec.op_a_sel, dec.op_b_imm, dec.rs1, dec.rs2,
                        dec.csr_addr, dec.csr_write, dec.csr_read_only_addr};

  // ---------------------------------------------------------------------------------------
  // Address map and alignment of the access in execute
  // ---------------------------------------------------------------------------------------
  logic            in_window;
  logic            addr_tcdm;
  logic            addr_periph;
  logic            addr_fault;
  logic            addr_misaligned;
  nj_core_target_e addr_target;
  logic            is_fp_mem;
  logic            is_mem;
  logic            is_load_kind;
  logic            tcdm_only;

  assign is_fp_mem = (dec.fu == FuOffload) &&
      ((dec.off_class == OffFpLoad) || (dec.off_class == OffFpStore));
  assign is_mem = (dec.fu == FuLoad) || (dec.fu == FuStore) || (dec.fu == FuAmo) || is_fp_mem;
  assign is_load_kind = (dec.fu == FuLoad) || ((dec.fu == FuAmo) && (dec.amo == nj_pkg::TcdmAmoLr))
      || ((dec.fu == FuOffload) && (dec.off_class == OffFpLoad));
  assign tcdm_only = (dec.fu == FuAmo) || is_fp_mem;

  assign in_window = (alu_sum_i[31:20] == WindowTag);
  assign addr_tcdm = in_window && (alu_sum_i[19:0] < TcdmLimit);
  assign addr_periph = in_window && (alu_sum_i[19:13] == 7'b1000000);
  assign addr_fault = tcdm_only ? !addr_tcdm : (in_window && !addr_tcdm && !addr_periph);
  assign addr_target = !in_window ? TgtExt : (addr_periph ? TgtPeriph : TgtTcdm);

  always_comb begin : proc_misaligned
    unique case (dec.mem_size)
      MemByte: addr_misaligned = 1'b0;
      MemHalf: addr_misaligned = alu_sum_i[0];
      MemWord: addr_misaligned = (alu_sum_i[1:0] != 2'b00);
      default: addr_misaligned = (alu_sum_i[2:0] != 3'b000);
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // frep body window
  // ---------------------------------------------------------------------------------------
  // frep_remaining_q: body instructions still to commit; frep_last_q: it is 1, so the
  // instruction in execute, if any, is the last one of the window (it commits or traps
  // whenever decode advances).
  logic [5:0] frep_remaining_q;
  logic [5:0] frep_remaining_d;
  logic       frep_last_q;
  logic       frep_last_d;
  logic       frep_sent_q;
  logic       frep_window;
  logic       is_frep;

  assign frep_window = (frep_remaining_q != '0);
  assign is_frep = (dec.fu == FuOffload) && (dec.off_class == OffFrep);

  // ---------------------------------------------------------------------------------------
  // Exceptions, highest priority first
  // ---------------------------------------------------------------------------------------
  logic        illegal;
  logic        rm_invalid;
  logic [31:0] jalr_target;
  logic        jump_misaligned;
  logic [31:0] jump_target;
  logic        exc;

  assign rm_invalid = dec.rm_used && (dec.funct3 == 3'd7) && (frm_i > 3'd4);
  assign illegal = dec.illegal || (dec.fs_needed && (fs_i == FsOff)) || rm_invalid ||
      (frep_window && !dec.frep_body_ok);
  assign jalr_target = {alu_sum_i[31:1], 1'b0};
  assign jump_target = (dec.fu == FuJalr) ? jalr_target : de_i.target;
  assign jump_misaligned = (((dec.fu == FuJal) || (dec.fu == FuJalr) ||
                             ((dec.fu == FuBranch) && br_taken_i)) && jump_target[1]);

  always_comb begin : proc_exception
    exc = 1'b1;
    trap_irq_o = 1'b0;
    trap_code_o = 5'(ExcIllegal);
    trap_tval_o = '0;
    if (de_i.dbg) begin
      exc = 1'b0;
    end else if (de_i.irq) begin
      trap_irq_o  = 1'b1;
      trap_code_o = de_i.irq_code;
    end else if (de_i.fetch_err) begin
      trap_code_o = 5'(ExcInstrAccess);
      trap_tval_o = de_i.pc;
    end else if (illegal) begin
      trap_code_o = 5'(ExcIllegal);
      trap_tval_o = de_i.instr;
    end else if (jump_misaligned) begin
      trap_code_o = 5'(ExcInstrMisaligned);
      trap_tval_o = jump_target;
    end else if (dec.fu == FuEcall) begin
      trap_code_o = 5'(ExcEcallM);
    end else if ((dec.fu == FuEbreak) && !ebreakm_i) begin
      trap_code_o = 5'(ExcBreakpoint);
      trap_tval_o = de_i.pc;
    end else if (is_mem && addr_misaligned) begin
      trap_code_o = is_load_kind ? 5'(ExcLoadMisaligned) : 5'(ExcStoreMisaligned);
      trap_tval_o = alu_sum_i;
    end else if (is_mem && addr_fault) begin
      trap_code_o = is_load_kind ? 5'(ExcLoadAccess) : 5'(ExcStoreAccess);
      trap_tval_o = alu_sum_i;
    end else begin
      exc = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stall conditions (registered state only)
  // ---------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    FenceIIdle,
    FenceIFlush,
    FenceIDone
  } fencei_state_e;

  fencei_state_e fencei_state_q;
  fencei_state_e fencei_state_d;
  logic          fpss_idle_q;
  logic          streams_drained_q;
  logic          fp_quiet_q;
  logic          scfg_valid_stream;
  logic          wait_cond;
  logic          late_unit;

  assign scfg_valid_stream = ({30'd0, de_i.rs2_val[6:5]} < Cfg.NumStreams);
  assign late_unit = (dec.rd != 5'd0);

  always_comb begin : proc_wait
    wait_cond = 1'b0;
    unique case (dec.fu)
      FuLoad, FuStore, FuAmo: begin
        wait_cond = !lsu_push_ready_i || (dec.rd_late && sb_full_i);
      end
      FuMul: begin
        wait_cond = late_unit && (!mul_ready_i || sb_full_i);
      end
      FuDiv: begin
        wait_cond = late_unit && (!div_ready_i || sb_full_i);
      end
      FuOffload: begin
        wait_cond = !off_can_push_i || off_abort_pending_i || (dec.off_int_result && sb_full_i) ||
            (is_fp_mem && (caq_full_i || !lsu_queue_empty_i));
      end
      FuScfg: begin
        wait_cond = scfg_valid_stream && (!scfg_can_push_i || (dec.rd_late && sb_full_i));
      end
      FuFence: begin
        wait_cond = !(lsu_idle_i && off_credits_all_i && fp_quiet_q && fpss_idle_q &&
                      streams_drained_q);
      end
      FuFenceI: begin
        wait_cond = (fencei_state_q != FenceIDone);
      end
      default: begin
        wait_cond = 1'b0;
      end
    endcase
  end

  // Halt points wait for the core to be quiet instead of their own conditions.
  logic dbg_entry;

  assign dbg_entry = de_i.dbg || ((dec.fu == FuEbreak) && ebreakm_i);
  assign stall_o = valid_i && !exc && (dbg_entry ? !halt_quiet_i : wait_cond);
  assign trap_o = valid_i && exc;
  assign commit_o = valid_i && !exc && !dbg_entry && !wait_cond;
  assign dbg_entry_wait_o = valid_i && !exc && dbg_entry;
  assign dbg_entry_ebreak_o = !de_i.dbg;
  assign dbg_enter_o = valid_i && !exc && dbg_entry && halt_quiet_i;

  // fence.i: wait for the data port, then flush the instruction caches.
  always_comb begin : proc_fencei_next
    fencei_state_d = fencei_state_q;
    unique case (fencei_state_q)
      FenceIIdle: begin
        if (valid_i && !exc && !de_i.dbg && (dec.fu == FuFenceI) && lsu_idle_i) begin
          fencei_state_d = FenceIFlush;
        end
      end
      FenceIFlush: begin
        if (fetch_flush_done_i) begin
          fencei_state_d = FenceIDone;
        end
      end
      default: begin  // FenceIDone: the fence.i commits in this cycle
        fencei_state_d = FenceIIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_fencei
    if (!rst_ni) begin
      fencei_state_q <= FenceIIdle;
    end else begin
      fencei_state_q <= fencei_state_d;
    end
  end

  assign fetch_flush_o = (fencei_state_q == FenceIFlush);
  assign fetch_flush_next_o = (fencei_state_d == FenceIFlush);

  // The FP subsystem's status levels are registered before use (no stall depends on
  // another unit's output combinationally) and must have been quiet for two cycles, so
  // that an offload sent shortly before is reflected in them.
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_fp_quiet
    if (!rst_ni) begin
      fpss_idle_q       <= 1'b0;
      streams_drained_q <= 1'b0;
      fp_quiet_q        <= 1'b0;
    end else begin
      fpss_idle_q       <= fpss_idle_i;
      streams_drained_q <= streams_drained_i;
      fp_quiet_q        <= fpss_idle_q && streams_drained_q && off_credits_all_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Redirect
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_redirect
    redirect_o = 1'b0;
    redirect_target_o = trap_target_i;
    if (dbg_resume_i) begin
      // Leaving Debug Mode (execute is empty then).
      redirect_o = 1'b1;
      redirect_target_o = dpc_i;
    end else if (trap_o) begin
      redirect_o = 1'b1;
    end else if (dbg_enter_o) begin
      // Entering Debug Mode: discard what fetch and decode hold.
      redirect_o = 1'b1;
      redirect_target_o = de_i.pc;
    end else if (commit_o) begin
      unique case (dec.fu)
        FuJalr: begin
          redirect_o = 1'b1;
          redirect_target_o = jalr_target;
        end
        FuBranch: begin
          redirect_o = (br_taken_i != de_i.pred_taken);
          redirect_target_o = br_taken_i ? de_i.target : de_i.pc4;
        end
        FuMret: begin
          redirect_o = 1'b1;
          redirect_target_o = mepc_i;
        end
        FuFenceI: begin
          redirect_o = 1'b1;
          redirect_target_o = de_i.pc4;
        end
        default: begin
          redirect_o = 1'b0;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------------------
  assign scfg_zero_o = (dec.fu == FuScfg) && !scfg_valid_stream;
  assign early_we_o = commit_o && (dec.rd_early || (scfg_zero_o && dec.rd_late));
  assign sb_alloc_o = commit_o && dec.rd_late && !scfg_zero_o;

  // ---------------------------------------------------------------------------------------
  // Pushes
  // ---------------------------------------------------------------------------------------
  assign lsu_push_o = commit_o && ((dec.fu == FuLoad) || (dec.fu == FuStore) || (dec.fu == FuAmo));

  always_comb begin : proc_lsu_req
    lsu_req_o.target = addr_target;
    lsu_req_o.addr = alu_sum_i;
    lsu_req_o.we = (dec.fu == FuStore);
    lsu_req_o.size = dec.mem_size;
    lsu_req_o.mem_unsigned = dec.mem_unsigned;
    lsu_req_o.amo = dec.amo;
    lsu_req_o.wdata = de_i.rs2_val;
    lsu_req_o.rd = dec.rd_late ? dec.rd : 5'd0;
  end

  assign csr_operand_o = dec.funct3[2] ? dec.imm : de_i.rs1_val;

  assign off_push_o = commit_o && (dec.fu == FuOffload);
  always_comb begin : proc_off_req
    off_req_o.instr = de_i.instr;
    // No offloaded instruction reads an integer rs2 (FP stores take their data from the
    // FP register file; the rs2 field of frep is the body length).
    off_req_o.op_b = dec.rs2_used ? de_i.rs2_val : '0;
    off_req_o.int_result = dec.off_int_result;
    if (is_fp_mem) begin
      off_req_o.op_a = alu_sum_i;
    end else if (dec.off_class == OffCsr) begin
      off_req_o.op_a = csr_operand_o;
    end else begin
      off_req_o.op_a = dec.rs1_used ? de_i.rs1_val : '0;
    end
  end

  assign caq_push_o = off_push_o && is_fp_mem;
  assign caq_addr_o = alu_sum_i[18:3];
  assign off_abort_o = trap_o && frep_window;

  assign scfg_push_o = commit_o && (dec.fu == FuScfg) && scfg_valid_stream;
  always_comb begin : proc_scfg_req
    scfg_req_o.write = !dec.scfg_read;
    scfg_req_o.stream = de_i.rs2_val[6:5];
    scfg_req_o.reg_idx = de_i.rs2_val[4:0];
    scfg_req_o.wdata = de_i.rs1_val;
  end

  assign mul_start_o = commit_o && (dec.fu == FuMul) && late_unit;
  assign div_start_o = commit_o && (dec.fu == FuDiv) && late_unit;

  assign csr_en_o = commit_o && (dec.fu == FuCsr);
  assign mret_o = commit_o && (dec.fu == FuMret);
  assign fs_dirty_o = off_push_o && dec.fs_dirty;
  assign frm_write_o = off_push_o && dec.frm_write;
  assign fcsr_write_o = off_push_o && dec.fcsr_write;
  assign offload_stall_o = valid_i && !exc && !dbg_entry && (dec.fu == FuOffload) &&
      !off_can_push_i;

  // ---------------------------------------------------------------------------------------
  // WFI state and frep window
  // ---------------------------------------------------------------------------------------
  logic wfi_q;

  // The commit selects among precomputed values only (the count compares are of registers
  // and decoded fields), so it meets no comparator on its way into frep_last_q.
  always_comb begin : proc_frep_next
    frep_remaining_d = frep_remaining_q;
    frep_last_d = frep_last_q;
    if (trap_o) begin
      frep_remaining_d = '0;
      frep_last_d = 1'b0;
    end else if (off_push_o && is_frep) begin
      frep_remaining_d = {1'b0, dec.frep_body_len} + 6'd1;
      frep_last_d = (dec.frep_body_len == '0);
    end else if (off_push_o && frep_window) begin
      frep_remaining_d = frep_remaining_q - 6'd1;
      frep_last_d = (frep_remaining_q == 6'd2);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_state
    if (!rst_ni) begin
      wfi_q            <= 1'b0;
      frep_remaining_q <= '0;
      frep_last_q      <= 1'b0;
      frep_sent_q      <= 1'b0;
    end else begin
      if (commit_o && (dec.fu == FuWfi) && !irq_wake_i) begin
        wfi_q <= 1'b1;
      end else if (irq_wake_i || dbg_wake_i) begin
        wfi_q <= 1'b0;
      end
      frep_remaining_q <= frep_remaining_d;
      frep_last_q      <= frep_last_d;
      frep_sent_q      <= off_push_o && is_frep;
    end
  end

  assign wfi_o = wfi_q;
  // Decode's window closes in the cycle the last body instruction is in execute: when the
  // next instruction advances, that one commits (or traps, which discards decode).
  assign frep_window_o = frep_window && !(frep_last_q && valid_i);
  assign frep_sent_o = frep_sent_q;

endmodule
