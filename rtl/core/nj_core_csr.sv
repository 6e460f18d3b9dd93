// nj_core_csr: machine-mode CSRs, trap entry and return, interrupts, counters, the frm
// copy and the imprecise memory-error log of the integer core.
//
// Reads are combinational from registers (csr_addr_i of the instruction in execute);
// writes, trap entry (trap_i) and mret (mret_i) take effect at the end of the execute
// cycle in which the instruction commits or traps. irq_i is registered once; the pending
// and wake indications are functions of registers only. Interrupt priority: MEI, MSI,
// MTI, then local 19, 18, 17, 16. Counters: mcycle every cycle, minstret per retire_i,
// each unless inhibited by mcountinhibit (CY, IR) or, for mcycle, stopped in Debug Mode
// (cycle_stop_i); a CSR write to a counter takes precedence over its increment in that
// cycle. time/timeh read mtime_i (a level from the control block).
module nj_core_csr #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                         [31:0] hart_id_i,
    input  nj_pkg::nj_irq_t                     irq_i,            // mip-positioned levels
    input  logic                         [63:0] mtime_i,          // control block mtime
    input  logic                                cycle_stop_i,     // halted, dcsr.stopcount
    // CSR access of the instruction in execute
    input  logic                                csr_en_i,         // commits a core CSR op
    input  logic                         [11:0] csr_addr_i,
    input  logic                         [ 1:0] csr_op_i,         // 01 rw, 10 rs, 11 rc
    input  logic                                csr_write_i,      // the op writes
    input  logic                         [31:0] csr_wdata_i,      // rs1 value or uimm
    output logic                         [31:0] csr_rdata_o,
    // offloaded FP CSR writes (frm copy) and FS tracking
    input  logic                                frm_write_i,
    input  logic                                fcsr_write_i,
    input  logic                                fs_dirty_i,
    output logic                         [ 1:0] fs_o,
    output logic                         [ 2:0] frm_o,
    // trap entry and return
    input  logic                                trap_i,
    input  logic                                trap_irq_i,
    input  logic                         [ 4:0] trap_code_i,
    input  logic                         [31:0] trap_pc_i,
    input  logic                         [31:0] trap_tval_i,
    output logic                         [31:0] trap_target_o,
    input  logic                                mret_i,
    output logic                         [31:0] mepc_o,
    input  logic                                retire_i,
    // imprecise memory errors
    input  nj_core_pkg::nj_core_memerr_t        memerr_i,
    // interrupts
    output nj_pkg::nj_irq_t                     mie_o,
    output logic                                irq_pending_o,    // take an interrupt
    output logic                                irq_wake_o,       // (mip & mie) != 0
    output logic                         [ 4:0] irq_code_o        // highest-priority cause
);

  import nj_core_pkg::*;

  localparam logic [31:0] IrqMask = (32'd1 << nj_pkg::IrqMsi) | (32'd1 << nj_pkg::IrqMti) |
      (32'd1 << nj_pkg::IrqMei) | (32'd1 << nj_pkg::IrqFpIdle) | (32'd1 << nj_pkg::IrqBusErr) |
      (32'd1 << nj_pkg::IrqDma) | (32'd1 << nj_pkg::IrqWake);
  localparam logic [31:0] MisaValue = (32'd1 << 30) | (32'd1 << 0) | (32'd1 << 5) |
      (32'd1 << 8) | (32'd1 << 12) | (32'd1 << 23) | ((Cfg.Flen == 64) ? (32'd1 << 3) : 32'd0);

  // Counter halves (see the counter section)
  typedef struct packed {
    logic [31:0] value;
    logic [31:0] plus1;
  } counter_half_t;

  counter_half_t mcycle_lo_q;
  counter_half_t mcycle_hi_q;
  counter_half_t minstret_lo_q;
  counter_half_t minstret_hi_q;
  logic          mcycle_lo_ones_q;
  logic          minstret_lo_ones_q;
  logic          mcycle_lo_wr;
  logic          mcycle_hi_wr;
  logic          minstret_lo_wr;
  logic          minstret_hi_wr;
  logic [31:0]   wdata_plus1;
  logic          mcycle_inc;
  logic          minstret_inc;
  logic          inhibit_cy_q;
  logic          inhibit_ir_q;

  // Registered counter update (see the counter section)
  typedef struct packed {
    logic mcycle_lo_wr;
    logic mcycle_hi_wr;
    logic minstret_lo_wr;
    logic minstret_hi_wr;
    logic mcycle_inc;
    logic minstret_inc;
  } counter_upd_t;

  counter_upd_t  upd_q;
  counter_upd_t  upd_d;
  logic [31:0]   upd_wdata_q;
  counter_half_t mcycle_lo_arch;
  counter_half_t mcycle_hi_arch;
  counter_half_t minstret_lo_arch;
  counter_half_t minstret_hi_arch;
  logic          mcycle_lo_ones_arch;
  logic          minstret_lo_ones_arch;
  logic          counter_wr;

  // State
  logic        mie_bit_q;
  logic        mpie_q;
  logic [ 1:0] fs_q;
  logic [ 2:0] frm_q;
  logic [31:0] mie_q;
  logic [31:0] mtvec_q;
  logic [31:0] mscratch_q;
  logic [31:2] mepc_q;     // IALIGN = 32: bits 1:0 are zero
  logic [31:0] mcause_q;
  logic [31:0] mtval_q;
  logic [31:0] irq_q;
  logic        memerr_valid_q;
  logic        memerr_overflow_q;
  logic [ 1:0] memerr_source_q;
  logic        memerr_store_q;
  logic [31:0] memerr_addr_q;

  logic [31:0] mstatus;
  logic [31:0] mip;
  logic [31:0] wdata;
  logic [ 2:0] frm_operand;
  logic [ 2:0] frm_next;
  logic        wr;
  logic        memerr_clear;

  assign mstatus = {(fs_q == FsDirty), 16'd0, fs_q, 2'b11, 3'd0, mpie_q, 3'd0, mie_bit_q, 3'd0};
  assign mip = (irq_q & IrqMask) | (32'(memerr_valid_q) << nj_pkg::IrqBusErr);

  // ---------------------------------------------------------------------------------------
  // Read
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_read
    unique case (csr_addr_i)
      CsrMstatus: csr_rdata_o = mstatus;
      CsrMisa: csr_rdata_o = MisaValue;
      CsrMie: csr_rdata_o = mie_q;
      CsrMtvec: csr_rdata_o = mtvec_q;
      CsrMscratch: csr_rdata_o = mscratch_q;
      CsrMepc: csr_rdata_o = {mepc_q, 2'b00};
      CsrMcause: csr_rdata_o = mcause_q;
      CsrMtval: csr_rdata_o = mtval_q;
      CsrMip: csr_rdata_o = mip;
      CsrMcountinhibit: csr_rdata_o = {29'd0, inhibit_ir_q, 1'b0, inhibit_cy_q};
      CsrTime: csr_rdata_o = mtime_i[31:0];
      CsrTimeh: csr_rdata_o = mtime_i[63:32];
      CsrNjMemerrAddr: csr_rdata_o = memerr_addr_q;
      CsrNjMemerr: begin
        csr_rdata_o = {27'd0, memerr_store_q, memerr_source_q, memerr_overflow_q, memerr_valid_q};
      end
      CsrMcycle, CsrCycle: csr_rdata_o = mcycle_lo_arch.value;
      CsrMcycleh, CsrCycleh: csr_rdata_o = mcycle_hi_arch.value;
      CsrMinstret, CsrInstret: csr_rdata_o = minstret_lo_arch.value;
      CsrMinstreth, CsrInstreth: csr_rdata_o = minstret_hi_arch.value;
      CsrMimpid: csr_rdata_o = MimpidValue;
      CsrMhartid: csr_rdata_o = hart_id_i;
      default: csr_rdata_o = 32'd0;  // mstatush, mvendorid, marchid
    endcase
  end

  // Read-modify-write value of the instruction in execute.
  always_comb begin : proc_wdata
    unique case (csr_op_i)
      2'b10: wdata = csr_rdata_o | csr_wdata_i;
      2'b11: wdata = csr_rdata_o & ~csr_wdata_i;
      default: wdata = csr_wdata_i;
    endcase
  end

  assign wr = csr_en_i && csr_write_i;

  // ---------------------------------------------------------------------------------------
  // mstatus, mie, mtvec, mscratch, mepc, mcause, mtval
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_status_regs
    if (!rst_ni) begin
      mie_bit_q <= 1'b0;
      mpie_q    <= 1'b0;
      fs_q      <= FsOff;
      mie_q     <= '0;
      mtvec_q   <= '0;
      mcause_q  <= '0;
    end else begin
      if (trap_i) begin
        mpie_q    <= mie_bit_q;
        mie_bit_q <= 1'b0;
        mcause_q  <= {trap_irq_i, 26'd0, trap_code_i};
      end else if (mret_i) begin
        mie_bit_q <= mpie_q;
        mpie_q    <= 1'b1;
      end else if (wr && (csr_addr_i == CsrMstatus)) begin
        mie_bit_q <= wdata[MstatusMie];
        mpie_q    <= wdata[MstatusMpie];
        fs_q      <= wdata[MstatusFsLo+:2];
      end else if (wr && (csr_addr_i == CsrMcause)) begin
        mcause_q <= {wdata[31], 26'd0, wdata[4:0]};
      end
      if (fs_dirty_i) begin
        fs_q <= FsDirty;
      end
      if (wr && (csr_addr_i == CsrMie)) begin
        mie_q <= wdata & IrqMask;
      end
      if (wr && (csr_addr_i == CsrMtvec)) begin
        mtvec_q <= {wdata[31:2], 1'b0, wdata[0]};
      end
    end
  end

  always_ff @(posedge clk_i) begin : proc_trap_regs
    if (trap_i) begin
      mepc_q  <= trap_pc_i[31:2];
      mtval_q <= trap_tval_i;
    end else begin
      if (wr && (csr_addr_i == CsrMepc)) begin
        mepc_q <= wdata[31:2];
      end
      if (wr && (csr_addr_i == CsrMtval)) begin
        mtval_q <= wdata;
      end
    end
    if (wr && (csr_addr_i == CsrMscratch)) begin
      mscratch_q <= wdata;
    end
  end

  // ---------------------------------------------------------------------------------------
  // frm copy: offloaded writes of frm or fcsr, applied in program order at offload
  // ---------------------------------------------------------------------------------------
  assign frm_operand = fcsr_write_i ? csr_wdata_i[7:5] : csr_wdata_i[2:0];

  always_comb begin : proc_frm_next
    unique case (csr_op_i)
      2'b10: frm_next = frm_q | frm_operand;
      2'b11: frm_next = frm_q & ~frm_operand;
      default: frm_next = frm_operand;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_frm_reg
    if (!rst_ni) begin
      frm_q <= 3'd0;
    end else if (frm_write_i || fcsr_write_i) begin
      frm_q <= frm_next;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Counters: 32-bit halves. Each half keeps its value plus one in a register (updated with
  // it), and the upper half increments when the lower one wraps (whether the lower half is
  // all ones is registered as well). A cycle's counter update (the CSR write of a counter,
  // the increments) is itself registered (upd_q) and applied to the halves in the next
  // cycle; the architectural values (*_arch, what reads return) are the halves with that
  // update applied, a selection among registers. So the late commit and retire conditions
  // end in the update register and never reach a carry chain, which starts from registers
  // only (the halves and the registered write data). The values equal those of applying
  // each update in its own cycle.
  // ---------------------------------------------------------------------------------------

  assign mcycle_lo_wr = wr && (csr_addr_i == CsrMcycle);
  assign mcycle_hi_wr = wr && (csr_addr_i == CsrMcycleh);
  assign minstret_lo_wr = wr && (csr_addr_i == CsrMinstret);
  assign minstret_hi_wr = wr && (csr_addr_i == CsrMinstreth);
  assign counter_wr = mcycle_lo_wr || mcycle_hi_wr || minstret_lo_wr || minstret_hi_wr;
  assign mcycle_inc = !inhibit_cy_q && !cycle_stop_i;
  // A write to minstreth is a write to minstret too: it suppresses the increment of the
  // writing instruction's retirement in both halves (privileged spec, Zicntr).
  assign minstret_inc = retire_i && !inhibit_ir_q && !minstret_hi_wr;

  always_comb begin : proc_counter_upd
    upd_d.mcycle_lo_wr = mcycle_lo_wr;
    upd_d.mcycle_hi_wr = mcycle_hi_wr;
    upd_d.minstret_lo_wr = minstret_lo_wr;
    upd_d.minstret_hi_wr = minstret_hi_wr;
    upd_d.mcycle_inc = mcycle_inc;
    upd_d.minstret_inc = minstret_inc;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_inhibit
    if (!rst_ni) begin
      inhibit_cy_q <= 1'b0;
      inhibit_ir_q <= 1'b0;
    end else if (wr && (csr_addr_i == CsrMcountinhibit)) begin
      inhibit_cy_q <= wdata[McountinhibitCy];
      inhibit_ir_q <= wdata[McountinhibitIr];
    end
  end

  // Next state of one half: written, incremented or held.
  function automatic counter_half_t count_next(counter_half_t cur, logic write, logic [31:0] value,
                                               logic [31:0] value_plus1, logic inc);
    counter_half_t next;
    next = cur;
    if (write) begin
      next.value = value;
      next.plus1 = value_plus1;
    end else if (inc) begin
      next.value = cur.plus1;
      next.plus1 = cur.plus1 + 32'd1;
    end
    return next;
  endfunction

  // The registered update applied to the halves: all operands are registers.
  assign wdata_plus1 = upd_wdata_q + 32'd1;

  always_comb begin : proc_counter_arch
    mcycle_lo_arch = count_next(mcycle_lo_q, upd_q.mcycle_lo_wr, upd_wdata_q, wdata_plus1,
                                upd_q.mcycle_inc);
    mcycle_hi_arch = count_next(mcycle_hi_q, upd_q.mcycle_hi_wr, upd_wdata_q, wdata_plus1,
                                mcycle_lo_ones_q && upd_q.mcycle_inc && !upd_q.mcycle_lo_wr);
    minstret_lo_arch = count_next(minstret_lo_q, upd_q.minstret_lo_wr, upd_wdata_q,
                                  wdata_plus1, upd_q.minstret_inc);
    minstret_hi_arch = count_next(minstret_hi_q, upd_q.minstret_hi_wr, upd_wdata_q,
                                  wdata_plus1,
                                  minstret_lo_ones_q && upd_q.minstret_inc &&
                                  !upd_q.minstret_lo_wr);
    // *_lo_ones: the lower half holds all ones (it changes only with the half).
    if (upd_q.mcycle_lo_wr) begin
      mcycle_lo_ones_arch = &upd_wdata_q;
    end else if (upd_q.mcycle_inc) begin
      mcycle_lo_ones_arch = &mcycle_lo_q.plus1;
    end else begin
      mcycle_lo_ones_arch = mcycle_lo_ones_q;
    end
    if (upd_q.minstret_lo_wr) begin
      minstret_lo_ones_arch = &upd_wdata_q;
    end else if (upd_q.minstret_inc) begin
      minstret_lo_ones_arch = &minstret_lo_q.plus1;
    end else begin
      minstret_lo_ones_arch = minstret_lo_ones_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_counters
    if (!rst_ni) begin
      upd_q              <= '0;
      mcycle_lo_q        <= '{value: 32'd0, plus1: 32'd1};
      mcycle_hi_q        <= '{value: 32'd0, plus1: 32'd1};
      minstret_lo_q      <= '{value: 32'd0, plus1: 32'd1};
      minstret_hi_q      <= '{value: 32'd0, plus1: 32'd1};
      mcycle_lo_ones_q   <= 1'b0;
      minstret_lo_ones_q <= 1'b0;
    end else begin
      upd_q              <= upd_d;
      mcycle_lo_q        <= mcycle_lo_arch;
      mcycle_hi_q        <= mcycle_hi_arch;
      minstret_lo_q      <= minstret_lo_arch;
      minstret_hi_q      <= minstret_hi_arch;
      mcycle_lo_ones_q   <= mcycle_lo_ones_arch;
      minstret_lo_ones_q <= minstret_lo_ones_arch;
    end
  end

  always_ff @(posedge clk_i) begin : proc_counter_wdata
    if (counter_wr) begin
      upd_wdata_q <= wdata;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Imprecise memory-error log. A write of nj_memerr (any value) clears every field and the
  // address; an error in the same cycle is logged after the clear, so that a csrrw that
  // reads and clears the log loses no error.
  // ---------------------------------------------------------------------------------------
  assign memerr_clear = wr && (csr_addr_i == CsrNjMemerr);

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_memerr
    if (!rst_ni) begin
      memerr_valid_q    <= 1'b0;
      memerr_overflow_q <= 1'b0;
      memerr_source_q   <= '0;
      memerr_store_q    <= 1'b0;
      memerr_addr_q     <= '0;
    end else begin
      if (memerr_clear) begin
        memerr_valid_q    <= 1'b0;
        memerr_overflow_q <= 1'b0;
        memerr_source_q   <= '0;
        memerr_store_q    <= 1'b0;
        memerr_addr_q     <= '0;
      end
      if (memerr_i.valid) begin
        if (!memerr_valid_q || memerr_clear) begin
          memerr_valid_q  <= 1'b1;
          memerr_source_q <= memerr_i.source;
          memerr_store_q  <= memerr_i.store;
          memerr_addr_q   <= memerr_i.addr;
        end else begin
          memerr_overflow_q <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------------------
  logic [31:0] irq_active;

  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_irq_reg
    if (!rst_ni) begin
      irq_q <= '0;
    end else begin
      irq_q <= irq_i;
    end
  end

  assign irq_active = mip & mie_q;
  assign irq_wake_o = |irq_active;
  assign irq_pending_o = mie_bit_q && irq_wake_o;

  always_comb begin : proc_irq_priority
    irq_code_o = 5'(nj_pkg::IrqFpIdle);
    if (irq_active[nj_pkg::IrqMei]) begin
      irq_code_o = 5'(nj_pkg::IrqMei);
    end else if (irq_active[nj_pkg::IrqMsi]) begin
      irq_code_o = 5'(nj_pkg::IrqMsi);
    end else if (irq_active[nj_pkg::IrqMti]) begin
      irq_code_o = 5'(nj_pkg::IrqMti);
    end else if (irq_active[nj_pkg::IrqWake]) begin
      irq_code_o = 5'(nj_pkg::IrqWake);
    end else if (irq_active[nj_pkg::IrqDma]) begin
      irq_code_o = 5'(nj_pkg::IrqDma);
    end else if (irq_active[nj_pkg::IrqBusErr]) begin
      irq_code_o = 5'(nj_pkg::IrqBusErr);
    end
  end

  // Trap target: vectored mode sends interrupts to base + 4 * code.
  assign trap_target_o = (mtvec_q[0] && trap_irq_i) ?
      ({mtvec_q[31:2], 2'b00} + {25'd0, trap_code_i, 2'b00}) : {mtvec_q[31:2], 2'b00};

  assign mepc_o = {mepc_q, 2'b00};

  // PCs are 4-byte aligned; their bits 1:0 are not kept.
  logic unused_trap_pc;
  assign unused_trap_pc = ^trap_pc_i[1:0];
  assign fs_o = fs_q;
  assign frm_o = frm_q;
  assign mie_o = mie_q;

endmodule
