// nj_core_debug: Debug Mode of the integer core (debug chapter): halt state, dcsr, dpc,
// dscratch0, single step, the FP subsystem's debug abort, and the abstract register
// access executor of a halted hart.
//
// Halt points: haltreq (registered once) or a completed single step mark the next
// instruction entering execute (halt_pending_o, decided in decode); ebreak with
// dcsr.ebreakm is decided in execute. dcsr.cause at entry: haltreq over ebreak over step.
// Execute holds the halt point until halt_quiet_i, then pulses enter_i; a parked hart
// halts directly. FP abort (one-cycle pulse fpss_abort_o), wherever the halt point is:
// registered haltreq with an FREP loop in the FP subsystem (again for each frep sent
// after it), or the FP subsystem busy for DrainLimit + 1 cycles while a halt waits. Resume:
// once per rising resumereq level, one-cycle resume_o (execute redirects fetch to dpc).
// Abstract accesses: four-phase with the debug module (cmd_valid held until cmd_ack,
// cmd_ack held until cmd_valid falls); GPR and core CSR accesses take one cycle, FPR and
// FP CSR accesses three (request register, FP subsystem answer register, capture). All
// outputs to the debug module and the FP subsystem are registers.
module nj_core_debug #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // debug module
    input  nj_pkg::nj_dbg_req_t            dbg_req_i,
    output nj_pkg::nj_dbg_rsp_t            dbg_rsp_o,
    // park and fetch
    input  logic                           parked_i,
    input  logic                    [31:0] boot_addr_i,
    output logic                           unpark_o,         // halted out of park
    output logic                           halted_o,         // Debug Mode: fetch held
    output logic                           halted_next_o,    // halted_o of the next cycle
    // decode and execute
    output logic                           halt_pending_o,   // mark the next instruction
    output logic                           step_active_o,    // stepping: no interrupts
    input  logic                           mark_i,           // a marked instruction advances
    input  logic                           advance_i,        // decode advances (any)
    input  logic                           entry_wait_i,     // a halt point waits in execute
    input  logic                           entry_ebreak_i,   // ... and it is an ebreak
    input  logic                           enter_i,          // the halt point enters
    input  logic                    [31:0] entry_pc_i,
    input  logic                           core_quiet_i,     // core units idle
    input  logic                           fpss_idle_i,
    output logic                           halt_quiet_o,     // registered
    output logic                           ebreakm_o,
    output logic                           resume_o,
    output logic                    [31:0] dpc_o,
    output logic                           cycle_stop_o,     // mcycle stopped (stopcount)
    // FP subsystem
    input  logic                           frep_active_i,
    input  logic                           frep_sent_i,      // an frep is being offloaded
    output logic                           fpss_abort_o,
    output nj_pkg::nj_fp_dbg_req_t         fp_req_o,
    input  logic                    [63:0] fp_rdata_i,
    // register file and CSR file access while halted
    output logic                    [ 4:0] gpr_raddr_o,
    input  logic                    [31:0] gpr_rdata_i,
    output logic                           gpr_we_o,
    output logic                    [ 4:0] gpr_waddr_o,
    output logic                    [31:0] gpr_wdata_o,
    output logic                           csr_sel_o,        // CSR port driven by debug
    output logic                           csr_we_o,
    output logic                    [11:0] csr_addr_o,
    output logic                    [31:0] csr_wdata_o,
    input  logic                    [31:0] csr_rdata_i,
    input  logic                    [ 1:0] fs_i,
    output logic                           frm_write_o,      // frm copy follows FP CSRs
    output logic                           fcsr_write_o,
    output logic                           fs_dirty_o
);

  import nj_core_pkg::*;

  localparam int unsigned DrainLimit = 1023;
  localparam int unsigned DrainWidth = 10;

  typedef enum logic [1:0] {
    CmdIdle,
    CmdFpReq,
    CmdFpData,
    CmdAck
  } cmd_state_e;

  logic                   haltreq_q;
  logic                   halted_q;
  logic                   resume_seen_q;
  logic                   step_q;
  logic                   step_sent_q;
  logic             [2:0] mark_cause_q;
  logic             [2:0] cause_q;
  logic                   ebreakm_q;
  logic                   stopcount_q;
  logic                   dcsr_step_q;
  logic            [31:2] dpc_q;
  logic            [31:0] dscratch0_q;
  logic                   abort_q;
  logic                   frep_abort_done_q;
  logic [DrainWidth-1:0]  drain_cnt_q;
  logic                   frep_active_q;
  logic                   fpss_idle_q;
  logic                   halt_quiet_q;
  cmd_state_e             state_q;
  logic                   ack_q;
  logic                   err_q;
  logic            [63:0] rdata_q;
  logic                   fp_valid_q;
  logic                   fp_csr_q;
  logic                   fp_write_q;
  logic            [11:0] fp_addr_q;
  logic            [63:0] fp_wdata_q;

  logic                   park_halt;
  logic                   halt_wait;
  logic                   frep_abort;
  logic                   drain_abort;
  logic             [2:0] entry_cause;
  logic                   resume;
  logic                   cmd_start;
  logic                   is_gpr;
  logic                   is_fpr;
  logic                   is_csr;
  logic                   csr_dbg;
  logic                   csr_core;
  logic                   csr_fp;
  logic                   csr_ro;
  logic                   cmd_err;
  logic                   fp_path;
  logic            [31:0] dcsr;
  logic            [31:0] dbg_csr_rdata;
  logic            [63:0] fpr_wdata;
  logic                   fp_write_ok;

  // ---------------------------------------------------------------------------------------
  // Halt, resume and step
  // ---------------------------------------------------------------------------------------
  assign park_halt = parked_i && haltreq_q && !halted_q;
  // Cause of the halt point in execute, in the specification's priority: a halt request
  // pending at entry (also one that arrived while an ebreak or a step's halt point waited
  // for the core to be quiet), then ebreak, then the cause recorded with the mark.
  assign entry_cause = haltreq_q ? DbgCauseHaltreq :
                       (entry_ebreak_i ? DbgCauseEbreak : mark_cause_q);
  assign resume = halted_q && dbg_req_i.resumereq && !resume_seen_q && (state_q == CmdIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_halt_regs
    if (!rst_ni) begin
      haltreq_q     <= 1'b0;
      halted_q      <= 1'b0;
      resume_seen_q <= 1'b0;
      step_q        <= 1'b0;
      step_sent_q   <= 1'b0;
      mark_cause_q  <= DbgCauseHaltreq;
      cause_q       <= '0;
      frep_active_q <= 1'b0;
      fpss_idle_q   <= 1'b0;
      halt_quiet_q  <= 1'b0;
    end else begin
      haltreq_q     <= dbg_req_i.haltreq;
      fpss_idle_q   <= fpss_idle_i;
      // Quiet for a halt, decided while the halt point is in execute (so that accesses
      // pushed by the instruction ahead of it are seen): the core's units idle and the
      // FP subsystem idle in two consecutive cycles.
      halt_quiet_q  <= entry_wait_i && !enter_i && core_quiet_i && fpss_idle_i && fpss_idle_q;
      frep_active_q <= frep_active_i;
      if (!dbg_req_i.resumereq) begin
        resume_seen_q <= 1'b0;
      end
      if (mark_i) begin
        mark_cause_q <= haltreq_q ? DbgCauseHaltreq : DbgCauseStep;
      end
      if (step_q && advance_i && !mark_i) begin
        step_sent_q <= 1'b1;
      end
      if (enter_i || park_halt) begin
        halted_q    <= 1'b1;
        step_q      <= 1'b0;
        step_sent_q <= 1'b0;
        cause_q     <= park_halt ? DbgCauseHaltreq : entry_cause;
      end else if (resume) begin
        halted_q      <= 1'b0;
        resume_seen_q <= 1'b1;
        step_q        <= dcsr_step_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_dpc_reg
    if (park_halt) begin
      dpc_q <= boot_addr_i[31:2];
    end else if (enter_i) begin
      dpc_q <= entry_pc_i[31:2];
    end else if (cmd_start && csr_dbg && dbg_req_i.cmd_write &&
                 (dbg_req_i.cmd_regno == CsrDpc)) begin
      dpc_q <= dbg_req_i.cmd_wdata[31:2];
    end
  end

  // A halt waits from the registered halt request, the stepped instruction's entry into
  // execute or a halt point in execute, until it enters (halt_quiet_q). A halt request
  // aborts an FREP loop once; an frep the core sends after that abort (it was in execute
  // or in the offload register) arms it again, as that loop reaches the FP subsystem after
  // the abort. A halt that waits while the FP subsystem stays busy for DrainLimit + 1
  // cycles aborts it as well, again after each further DrainLimit + 1 busy cycles. Neither
  // depends on where the halt point is, so execute waiting behind the FP subsystem (fence,
  // credit, stream operand) ends.
  assign halt_wait = !halted_q && !halt_quiet_q && (haltreq_q || step_sent_q || entry_wait_i);
  assign frep_abort = halt_wait && haltreq_q && frep_active_q && !frep_abort_done_q;
  assign drain_abort = halt_wait && (drain_cnt_q == DrainWidth'(DrainLimit));

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_abort_regs
    if (!rst_ni) begin
      abort_q           <= 1'b0;
      frep_abort_done_q <= 1'b0;
      drain_cnt_q       <= '0;
    end else begin
      abort_q <= frep_abort || drain_abort;
      if (!halt_wait || fpss_idle_q || drain_abort) begin
        drain_cnt_q <= '0;
      end else begin
        drain_cnt_q <= drain_cnt_q + 1'b1;
      end
      // An frep in the offload register in the abort cycle is in the FP subsystem's queue
      // when the abort arrives there (one cycle later), so the abort covers it.
      if (!halt_wait) begin
        frep_abort_done_q <= 1'b0;
      end else if (frep_abort) begin
        frep_abort_done_q <= 1'b1;
      end else if (frep_sent_i) begin
        frep_abort_done_q <= 1'b0;
      end
    end
  end

  assign halt_quiet_o = halt_quiet_q;
  assign halt_pending_o = (haltreq_q || step_sent_q) && !halted_q;
  assign step_active_o = step_q;
  assign unpark_o = park_halt;
  assign halted_o = halted_q;
  assign halted_next_o = enter_i || park_halt || (halted_q && !resume);
  assign resume_o = resume;
  assign dpc_o = {dpc_q, 2'b00};

  // PCs are 4-byte aligned; dpc keeps bits 31:2.
  logic unused_pc_low;
  assign unused_pc_low = ^{boot_addr_i[1:0], entry_pc_i[1:0]};
  assign ebreakm_o = ebreakm_q;
  assign cycle_stop_o = halted_q && stopcount_q;
  assign fpss_abort_o = abort_q;

  // ---------------------------------------------------------------------------------------
  // dcsr and dscratch0
  // ---------------------------------------------------------------------------------------
  assign dcsr = {DcsrDebugver, 12'd0, ebreakm_q, 4'd0, stopcount_q, 1'b0, cause_q, 3'd0,
                 dcsr_step_q, 2'b11};

  always_comb begin : proc_dbg_csr_read
    unique case (dbg_req_i.cmd_regno)
      CsrDcsr: dbg_csr_rdata = dcsr;
      CsrDpc: dbg_csr_rdata = {dpc_q, 2'b00};
      default: dbg_csr_rdata = dscratch0_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_dcsr_regs
    if (!rst_ni) begin
      ebreakm_q   <= 1'b0;
      stopcount_q <= 1'b1;
      dcsr_step_q <= 1'b0;
    end else if (cmd_start && csr_dbg && dbg_req_i.cmd_write &&
                 (dbg_req_i.cmd_regno == CsrDcsr)) begin
      ebreakm_q   <= dbg_req_i.cmd_wdata[15];
      stopcount_q <= dbg_req_i.cmd_wdata[10];
      dcsr_step_q <= dbg_req_i.cmd_wdata[2];
    end
  end

  always_ff @(posedge clk_i) begin : proc_dscratch_reg
    if (cmd_start && csr_dbg && dbg_req_i.cmd_write && (dbg_req_i.cmd_regno == CsrDscratch0)) begin
      dscratch0_q <= dbg_req_i.cmd_wdata[31:0];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Abstract register access executor
  // ---------------------------------------------------------------------------------------
  assign cmd_start = halted_q && dbg_req_i.cmd_valid && (state_q == CmdIdle) && !ack_q;
  assign is_gpr = (dbg_req_i.cmd_kind == nj_pkg::DbgRegGpr);
  assign is_fpr = (dbg_req_i.cmd_kind == nj_pkg::DbgRegFpr);
  assign is_csr = (dbg_req_i.cmd_kind == nj_pkg::DbgRegCsr);
  assign csr_dbg = is_csr && ((dbg_req_i.cmd_regno == CsrDcsr) ||
                              (dbg_req_i.cmd_regno == CsrDpc) ||
                              (dbg_req_i.cmd_regno == CsrDscratch0));
  assign csr_core = is_csr && csr_is_core(dbg_req_i.cmd_regno);
  assign csr_fp = is_csr && csr_is_fp(dbg_req_i.cmd_regno);
  assign csr_ro = (dbg_req_i.cmd_regno[11:10] == 2'b11);
  assign cmd_err = (is_csr && !csr_dbg && !csr_core && !csr_fp) ||
                   (csr_core && dbg_req_i.cmd_write && csr_ro) ||
                   (!is_gpr && !is_fpr && !is_csr);
  assign fp_path = is_fpr || csr_fp;
  assign fp_write_ok = cmd_start && !cmd_err && fp_path && dbg_req_i.cmd_write;

  // A 32-bit write of a 64-bit FP register is NaN-boxed, as flw writes it.
  if (Cfg.Flen == 64) begin : gen_fpr_box
    assign fpr_wdata = (is_fpr && !dbg_req_i.cmd_wide) ?
        {32'hffff_ffff, dbg_req_i.cmd_wdata[31:0]} : dbg_req_i.cmd_wdata;
  end else begin : gen_fpr_nobox
    // The debug module sends no 64-bit access at Flen 32.
    logic unused_wide;
    assign unused_wide = dbg_req_i.cmd_wide ^ (|dbg_req_i.cmd_wdata[63:32]);
    assign fpr_wdata = {32'd0, dbg_req_i.cmd_wdata[31:0]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_cmd_ctrl
    if (!rst_ni) begin
      state_q        <= CmdIdle;
      ack_q          <= 1'b0;
      err_q          <= 1'b0;
      fp_valid_q <= 1'b0;
    end else begin
      fp_valid_q <= 1'b0;
      unique case (state_q)
        CmdIdle: begin
          if (cmd_start) begin
            err_q <= cmd_err;
            if (!cmd_err && fp_path) begin
              fp_valid_q <= 1'b1;
              state_q        <= CmdFpReq;
            end else begin
              ack_q   <= 1'b1;
              state_q <= CmdAck;
            end
          end
        end
        CmdFpReq: begin
          state_q <= CmdFpData;
        end
        CmdFpData: begin
          ack_q   <= 1'b1;
          state_q <= CmdAck;
        end
        default: begin  // CmdAck
          if (!dbg_req_i.cmd_valid) begin
            ack_q   <= 1'b0;
            state_q <= CmdIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin : proc_cmd_data
    if (cmd_start) begin
      fp_csr_q   <= csr_fp;
      fp_write_q <= dbg_req_i.cmd_write;
      fp_addr_q  <= dbg_req_i.cmd_regno;
      fp_wdata_q <= fpr_wdata;
      if (is_gpr) begin
        rdata_q <= {32'd0, gpr_rdata_i};
      end else if (csr_dbg) begin
        rdata_q <= {32'd0, dbg_csr_rdata};
      end else begin
        rdata_q <= {32'd0, csr_rdata_i};
      end
    end else if (state_q == CmdFpData) begin
      rdata_q <= fp_rdata_i;
    end
  end

  assign gpr_raddr_o = dbg_req_i.cmd_regno[4:0];
  assign gpr_we_o = cmd_start && is_gpr && dbg_req_i.cmd_write;
  assign gpr_waddr_o = dbg_req_i.cmd_regno[4:0];
  assign gpr_wdata_o = dbg_req_i.cmd_wdata[31:0];
  assign csr_sel_o = halted_q;
  assign csr_we_o = cmd_start && csr_core && !cmd_err && dbg_req_i.cmd_write;
  assign csr_addr_o = dbg_req_i.cmd_regno;
  assign csr_wdata_o = dbg_req_i.cmd_wdata[31:0];
  assign frm_write_o = fp_write_ok && csr_fp && (dbg_req_i.cmd_regno == CsrFrm);
  assign fcsr_write_o = fp_write_ok && csr_fp && (dbg_req_i.cmd_regno == CsrFcsr);
  assign fs_dirty_o = fp_write_ok && (fs_i != FsOff);
  assign fp_req_o.valid = fp_valid_q;
  assign fp_req_o.csr = fp_csr_q;
  assign fp_req_o.write = fp_write_q;
  assign fp_req_o.addr = fp_addr_q;
  assign fp_req_o.wdata = fp_wdata_q;

  assign dbg_rsp_o.halted = halted_q;
  assign dbg_rsp_o.cmd_ack = ack_q;
  assign dbg_rsp_o.cmd_err = err_q;
  assign dbg_rsp_o.cmd_rdata = rdata_q;

endmodule
