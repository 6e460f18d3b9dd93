// nj_core: RV32IMA/Zicsr machine-mode integer core, single issue, in order, three stages
// (fetch, decode, execute), with FP offload, stream configuration port and late write-back.
//
// This file holds the decode/execute register and the instances of the fetch, decode and
// execute stages (nj_core_exec: ALU, data port, multiplier, divider, offload, write-back),
// the register file, CSR file, scoreboard, Debug Mode unit and the registered status,
// performance and trace outputs. Latencies and hazards are described in the core chapter:
// ALU back to back, multiply 3, TCDM load 5, branch penalties 0/1/2.
// Handshakes: fetch (same-cycle L0 hit), TCDM (req/gnt, fixed-latency response), 32-bit
// ports (valid/ready, in-order responses), offload (credits), sync (valid/ready through a
// skid buffer), stream configuration (valid/ready, read data one cycle after acceptance),
// debug (levels from the debug module, four-phase abstract access; debug chapter).
module nj_core #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input  logic                           clk_i,               // gated core clock
    input  logic                           rst_ni,
    input  logic                    [31:0] hart_id_i,
    // control block
    input  nj_pkg::nj_hart_ctrl_t          hart_ctrl_i,
    input  nj_pkg::nj_irq_t                irq_i,
    output nj_pkg::nj_irq_t                irq_enable_o,
    input  logic                    [63:0] mtime_i,             // control block mtime
    // debug module, and the FP subsystem's debug port
    input  nj_pkg::nj_dbg_req_t            dbg_req_i,
    output nj_pkg::nj_dbg_rsp_t            dbg_rsp_o,
    output nj_pkg::nj_fp_dbg_req_t         fp_dbg_req_o,
    input  logic                    [63:0] fp_dbg_rdata_i,
    input  logic                           frep_active_i,
    output logic                           fpss_dbg_abort_o,
    output logic                           sleep_o,
    output nj_pkg::nj_hart_status_t        status_o,
    // instruction fetch (L0)
    output nj_pkg::nj_fetch_req_t          fetch_req_o,
    input  nj_pkg::nj_fetch_rsp_t          fetch_rsp_i,
    output logic                           fetch_flush_o,
    input  logic                           fetch_flush_done_i,
    // TCDM data port
    output logic                           tcdm_req_valid_o,
    output nj_pkg::nj_tcdm_req_t           tcdm_req_o,
    input  logic                           tcdm_gnt_i,
    input  nj_pkg::nj_tcdm_rsp_t           tcdm_rsp_i,
    // peripheral port
    output logic                           periph_req_valid_o,
    output nj_pkg::nj_mem32_req_t          periph_req_o,
    input  logic                           periph_req_ready_i,
    input  nj_pkg::nj_mem32_rsp_t          periph_rsp_i,
    // external path
    output logic                           ext_req_valid_o,
    output nj_pkg::nj_mem32_req_t          ext_req_o,
    input  logic                           ext_req_ready_i,
    input  nj_pkg::nj_mem32_rsp_t          ext_rsp_i,
    // offload to the FP subsystem
    output logic                           offload_valid_o,
    output nj_pkg::nj_offload_req_t        offload_req_o,
    input  logic [$clog2(Cfg.OffloadDepth):0] offload_credit_cnt_i,  // credits returned (wrapping)
    // sync path and FP subsystem status
    input  logic                           sync_valid_i,
    input  nj_pkg::nj_sync_rsp_t           sync_rsp_i,
    output logic                           sync_ready_o,
    input  logic                           fpss_idle_i,
    input  logic                           streams_drained_i,
    input  logic [nj_pkg::CaqCntWidth-1:0] caq_retire_cnt_i,  // CAQ entries retired (wrapping)
    // stream configuration
    output logic                           scfg_valid_o,
    output nj_pkg::nj_scfg_req_t           scfg_req_o,
    input  logic                           scfg_ready_i,
    input  nj_pkg::nj_scfg_rsp_t           scfg_rsp_i,
    // performance events and trace
    output nj_pkg::nj_perf_event_t         perf_o,
    output nj_pkg::nj_trace_int_t          trace_int_o,
    output nj_pkg::nj_trace_int_wb_t       trace_int_wb_o
);

  import nj_core_pkg::*;

  if (!nj_cfg_pkg::cfg_check(Cfg)) begin : gen_cfg_check
    $error("nj_core: invalid configuration");
  end
  if (Cfg.NumStreams > 4) begin : gen_streams_check
    $error("nj_core: the stream configuration port addresses at most 4 streams");
  end

  // ---------------------------------------------------------------------------------------
  // Signals between the stages
  // ---------------------------------------------------------------------------------------
  logic             id_valid;
  logic      [31:0] id_pc;
  logic      [31:0] id_instr;
  logic             id_err;
  logic             id_ready;
  logic             parked;             // to the hart status only
  logic             running;            // left park (!parked), for the core's logic
  logic             fetch_flush_next;   // fetch_flush_o of the next cycle
  logic             dbg_halted_next;    // dbg_halted of the next cycle

  logic      [ 4:0] rf_rs1_addr;
  logic      [ 4:0] rf_rs2_addr;
  logic      [31:0] rf_rs1;
  logic      [31:0] rf_rs2;
  logic      [31:0] target_d;
  logic             advance_d;
  logic             redirect_d;

  logic             valid_e_q;
  nj_core_de_t      de_e_q;
  nj_core_de_t      de_d;
  logic      [31:0] result_e;
  logic             stall_e;
  logic             commit_e;
  logic             trap_e;
  logic             trap_irq_e;
  logic      [ 4:0] trap_code_e;
  logic      [31:0] trap_tval_e;
  logic             redirect_e;
  logic      [31:0] redirect_target_e;
  logic             early_we_e;
  logic             sb_alloc_e;

  // late write-back
  logic             wb_we;
  logic      [ 4:0] wb_rd;
  logic      [31:0] wb_data;
  logic             wb_release;
  logic      [ 4:0] wb_release_rd;

  // scoreboard
  logic      [31:0] sb_busy;
  logic             sb_full;
  logic             sb_empty;

  // CSR
  logic      [31:0] csr_rdata;
  logic      [ 1:0] fs;
  logic      [ 2:0] frm;
  logic      [31:0] trap_target;
  logic      [31:0] mepc;
  logic             irq_pending;
  logic             irq_wake;
  logic      [ 4:0] irq_code;
  logic             csr_en;
  logic      [31:0] csr_operand;
  logic             mret_e;
  logic             fs_dirty;
  logic             frm_write;
  logic             fcsr_write;
  nj_core_memerr_t  memerr;

  // execute units
  logic             units_idle;
  logic             off_credits_all;
  logic             wfi;
  logic             frep_window;
  logic             frep_sent;
  logic             offload_stall;

  // debug
  logic             dbg_halted;
  logic             dbg_unpark;
  logic             dbg_halt_pending;
  logic             dbg_step;
  logic             dbg_entry_wait;
  logic             dbg_entry_ebreak;
  logic             dbg_enter;
  logic             dbg_ebreakm;
  logic             dbg_resume;
  logic      [31:0] dbg_dpc;
  logic             dbg_cycle_stop;
  logic             dbg_halt_quiet;
  logic      [ 4:0] dbg_gpr_raddr;
  logic             dbg_gpr_we;
  logic      [ 4:0] dbg_gpr_waddr;
  logic      [31:0] dbg_gpr_wdata;
  logic             dbg_csr_sel;
  logic             dbg_csr_we;
  logic      [11:0] dbg_csr_addr;
  logic      [31:0] dbg_csr_wdata;
  logic             dbg_frm_write;
  logic             dbg_fcsr_write;
  logic             dbg_fs_dirty;
  logic             core_quiet;

  // ---------------------------------------------------------------------------------------
  // Fetch
  // ---------------------------------------------------------------------------------------
  assign id_ready = !id_valid || advance_d;

  nj_core_fetch u_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .run_i       (hart_ctrl_i.run || dbg_unpark),
      .boot_addr_i (hart_ctrl_i.boot_addr),
      .parked_o    (parked),
      .running_o   (running),
      .fetch_req_o (fetch_req_o),
      .fetch_rsp_i (fetch_rsp_i),
      .hold_i      (fetch_flush_o || dbg_halted),
      .hold_next_i (fetch_flush_next || dbg_halted_next),
      .e_redirect_i(redirect_e),
      .e_target_i  (redirect_target_e),
      .d_redirect_i(redirect_d),
      .d_target_i  (target_d),
      .id_ready_i  (id_ready),
      .id_valid_o  (id_valid),
      .id_pc_o     (id_pc),
      .id_instr_o  (id_instr),
      .id_err_o    (id_err)
  );

  // ---------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------
  nj_core_decode #(
      .Cfg(Cfg)
  ) u_decode (
      .id_valid_i     (id_valid),
      .id_pc_i        (id_pc),
      .id_instr_i     (id_instr),
      .id_err_i       (id_err),
      .rf_rs1_addr_o  (rf_rs1_addr),
      .rf_rs2_addr_o  (rf_rs2_addr),
      .rf_rs1_i       (rf_rs1),
      .rf_rs2_i       (rf_rs2),
      .e_valid_i      (valid_e_q),
      .e_de_i         (de_e_q),
      .e_result_i     (result_e),
      .e_stall_i      (stall_e),
      .wb_we_i        (wb_we),
      .wb_rd_i        (wb_rd),
      .wb_data_i      (wb_data),
      .wb_release_i   (wb_release),
      .wb_release_rd_i(wb_release_rd),
      .sb_busy_i      (sb_busy),
      .irq_pending_i  (irq_pending),
      .irq_code_i     (irq_code),
      .irq_wake_i     (irq_wake),
      .frep_window_i  (frep_window),
      .wfi_i          (wfi),
      .dbg_halt_pending_i(dbg_halt_pending),
      .dbg_step_i     (dbg_step),
      .advance_o      (advance_d),
      .redirect_o     (redirect_d),
      .target_o       (target_d),
      .de_o           (de_d)
  );

  nj_core_regfile u_regfile (
      .clk_i     (clk_i),
      .rs1_addr_i(rf_rs1_addr),
      .rs1_data_o(rf_rs1),
      .rs2_addr_i(dbg_halted ? dbg_gpr_raddr : rf_rs2_addr),
      .rs2_data_o(rf_rs2),
      .wr0_en_i  (early_we_e || dbg_gpr_we),
      .wr0_addr_i(dbg_halted ? dbg_gpr_waddr : de_e_q.dec.rd),
      .wr0_data_i(dbg_halted ? dbg_gpr_wdata : result_e),
      .wr1_en_i  (wb_we),
      .wr1_addr_i(wb_rd),
      .wr1_data_i(wb_data)
  );

  // ---------------------------------------------------------------------------------------
  // Decode/execute register
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_de_valid
    if (!rst_ni) begin
      valid_e_q <= 1'b0;
    end else if (redirect_e) begin
      valid_e_q <= 1'b0;
    end else if (!stall_e) begin
      valid_e_q <= advance_d;
    end
  end

  always_ff @(posedge clk_i) begin : proc_de_data
    if (advance_d) begin
      de_e_q <= de_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Execute stage and its units
  // ---------------------------------------------------------------------------------------
  nj_core_exec #(
      .Cfg(Cfg)
  ) u_exec (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .hart_idx_i          (hart_id_i[nj_pkg::HartIdxWidth-1:0]),
      .valid_i             (valid_e_q),
      .de_i                (de_e_q),
      .stall_o             (stall_e),
      .commit_o            (commit_e),
      .redirect_o          (redirect_e),
      .redirect_target_o   (redirect_target_e),
      .result_o            (result_e),
      .early_we_o          (early_we_e),
      .sb_alloc_o          (sb_alloc_e),
      .wfi_o               (wfi),
      .frep_window_o       (frep_window),
      .frep_sent_o         (frep_sent),
      .offload_stall_o     (offload_stall),
      .units_idle_o        (units_idle),
      .off_credits_all_o   (off_credits_all),
      .wb_we_o             (wb_we),
      .wb_rd_o             (wb_rd),
      .wb_data_o           (wb_data),
      .wb_release_o        (wb_release),
      .wb_release_rd_o     (wb_release_rd),
      .csr_rdata_i         (csr_rdata),
      .fs_i                (fs),
      .frm_i               (frm),
      .trap_target_i       (trap_target),
      .mepc_i              (mepc),
      .irq_wake_i          (irq_wake),
      .csr_en_o            (csr_en),
      .csr_operand_o       (csr_operand),
      .mret_o              (mret_e),
      .fs_dirty_o          (fs_dirty),
      .frm_write_o         (frm_write),
      .fcsr_write_o        (fcsr_write),
      .trap_o              (trap_e),
      .trap_irq_o          (trap_irq_e),
      .trap_code_o         (trap_code_e),
      .trap_tval_o         (trap_tval_e),
      .memerr_o            (memerr),
      .sb_full_i           (sb_full),
      .dbg_ebreakm_i       (dbg_ebreakm),
      .dbg_halt_quiet_i    (dbg_halt_quiet),
      .dbg_wake_i          (dbg_halt_pending),
      .dbg_resume_i        (dbg_resume),
      .dbg_dpc_i           (dbg_dpc),
      .dbg_entry_wait_o    (dbg_entry_wait),
      .dbg_entry_ebreak_o  (dbg_entry_ebreak),
      .dbg_enter_o         (dbg_enter),
      .fetch_flush_o       (fetch_flush_o),
      .fetch_flush_next_o  (fetch_flush_next),
      .fetch_flush_done_i  (fetch_flush_done_i),
      .tcdm_req_valid_o    (tcdm_req_valid_o),
      .tcdm_req_o          (tcdm_req_o),
      .tcdm_gnt_i          (tcdm_gnt_i),
      .tcdm_rsp_i          (tcdm_rsp_i),
      .periph_req_valid_o  (periph_req_valid_o),
      .periph_req_o        (periph_req_o),
      .periph_req_ready_i  (periph_req_ready_i),
      .periph_rsp_i        (periph_rsp_i),
      .ext_req_valid_o     (ext_req_valid_o),
      .ext_req_o           (ext_req_o),
      .ext_req_ready_i     (ext_req_ready_i),
      .ext_rsp_i           (ext_rsp_i),
      .offload_valid_o     (offload_valid_o),
      .offload_req_o       (offload_req_o),
      .offload_credit_cnt_i(offload_credit_cnt_i),
      .sync_valid_i        (sync_valid_i),
      .sync_rsp_i          (sync_rsp_i),
      .sync_ready_o        (sync_ready_o),
      .fpss_idle_i         (fpss_idle_i),
      .streams_drained_i   (streams_drained_i),
      .caq_retire_cnt_i    (caq_retire_cnt_i),
      .scfg_valid_o        (scfg_valid_o),
      .scfg_req_o          (scfg_req_o),
      .scfg_ready_i        (scfg_ready_i),
      .scfg_rsp_i          (scfg_rsp_i)
  );

  // ---------------------------------------------------------------------------------------
  // CSR file and scoreboard (shared with decode and Debug Mode)
  // ---------------------------------------------------------------------------------------
  nj_core_csr #(
      .Cfg(Cfg)
  ) u_csr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .hart_id_i    (hart_id_i),
      .irq_i        (irq_i),
      .mtime_i      (mtime_i),
      .cycle_stop_i (dbg_cycle_stop),
      .csr_en_i     (dbg_csr_sel ? dbg_csr_we : csr_en),
      .csr_addr_i   (dbg_csr_sel ? dbg_csr_addr : de_e_q.dec.csr_addr),
      .csr_op_i     (dbg_csr_sel ? 2'b01 : de_e_q.dec.funct3[1:0]),
      .csr_write_i  (dbg_csr_sel || de_e_q.dec.csr_write),
      .csr_wdata_i  (dbg_csr_sel ? dbg_csr_wdata : csr_operand),
      .csr_rdata_o  (csr_rdata),
      .frm_write_i  (frm_write || dbg_frm_write),
      .fcsr_write_i (fcsr_write || dbg_fcsr_write),
      .fs_dirty_i   (fs_dirty || dbg_fs_dirty),
      .fs_o         (fs),
      .frm_o        (frm),
      .trap_i       (trap_e),
      .trap_irq_i   (trap_irq_e),
      .trap_code_i  (trap_code_e),
      .trap_pc_i    (de_e_q.pc),
      .trap_tval_i  (trap_tval_e),
      .trap_target_o(trap_target),
      .mret_i       (mret_e),
      .mepc_o       (mepc),
      .retire_i     (commit_e),
      .memerr_i     (memerr),
      .mie_o        (irq_enable_o),
      .irq_pending_o(irq_pending),
      .irq_wake_o   (irq_wake),
      .irq_code_o   (irq_code)
  );

  nj_core_scoreboard #(
      .Depth(Cfg.ScoreboardDepth)
  ) u_scoreboard (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (sb_alloc_e),
      .alloc_rd_i  (de_e_q.dec.rd),
      .release_i   (wb_release),
      .release_rd_i(wb_release_rd),
      .busy_o      (sb_busy),
      .full_o      (sb_full),
      .empty_o     (sb_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Debug Mode: halt points, dcsr/dpc/dscratch0, abstract register accesses
  // ---------------------------------------------------------------------------------------
  assign core_quiet = sb_empty && units_idle && off_credits_all;

  nj_core_debug #(
      .Cfg(Cfg)
  ) u_debug (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dbg_req_i     (dbg_req_i),
      .dbg_rsp_o     (dbg_rsp_o),
      .parked_i      (!running),
      .boot_addr_i   (hart_ctrl_i.boot_addr),
      .unpark_o      (dbg_unpark),
      .halted_o      (dbg_halted),
      .halted_next_o (dbg_halted_next),
      .halt_pending_o(dbg_halt_pending),
      .step_active_o (dbg_step),
      .mark_i        (advance_d && de_d.dbg),
      .advance_i     (advance_d),
      .entry_wait_i  (dbg_entry_wait),
      .entry_ebreak_i(dbg_entry_ebreak),
      .enter_i       (dbg_enter),
      .entry_pc_i    (de_e_q.pc),
      .core_quiet_i  (core_quiet),
      .fpss_idle_i   (fpss_idle_i),
      .halt_quiet_o  (dbg_halt_quiet),
      .ebreakm_o     (dbg_ebreakm),
      .resume_o      (dbg_resume),
      .dpc_o         (dbg_dpc),
      .cycle_stop_o  (dbg_cycle_stop),
      .frep_active_i (frep_active_i),
      .frep_sent_i   (frep_sent),
      .fpss_abort_o  (fpss_dbg_abort_o),
      .fp_req_o      (fp_dbg_req_o),
      .fp_rdata_i    (fp_dbg_rdata_i),
      .gpr_raddr_o   (dbg_gpr_raddr),
      .gpr_rdata_i   (rf_rs2),
      .gpr_we_o      (dbg_gpr_we),
      .gpr_waddr_o   (dbg_gpr_waddr),
      .gpr_wdata_o   (dbg_gpr_wdata),
      .csr_sel_o     (dbg_csr_sel),
      .csr_we_o      (dbg_csr_we),
      .csr_addr_o    (dbg_csr_addr),
      .csr_wdata_o   (dbg_csr_wdata),
      .csr_rdata_i   (csr_rdata),
      .fs_i          (fs),
      .frm_write_o   (dbg_frm_write),
      .fcsr_write_o  (dbg_fcsr_write),
      .fs_dirty_o    (dbg_fs_dirty)
  );

  // ---------------------------------------------------------------------------------------
  // Status, sleep, performance events and trace (all registered)
  // ---------------------------------------------------------------------------------------
  nj_core_status u_status (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wfi_i         (wfi),
      .irq_wake_i    (irq_wake || dbg_halt_pending),
      .quiet_i       (sb_empty && units_idle && !valid_e_q),
      .parked_i      (parked),
      .commit_i      (commit_e),
      .trap_i        (trap_e),
      .offload_stall_i(offload_stall),
      .pc_i          (de_e_q.pc),
      .instr_i       (de_e_q.instr),
      .rd_i          (de_e_q.dec.rd),
      .rd_we_i       (early_we_e),
      .rd_late_i     (sb_alloc_e),
      .rd_data_i     (result_e),
      .wb_we_i       (wb_we),
      .wb_rd_i       (wb_rd),
      .wb_data_i     (wb_data),
      .sleep_o       (sleep_o),
      .status_o      (status_o),
      .perf_o        (perf_o),
      .trace_int_o   (trace_int_o),
      .trace_int_wb_o(trace_int_wb_o)
  );

  // Inputs the core does not use.
  logic unused_inputs;
  assign unused_inputs = ^hart_ctrl_i.msip ^ ^hart_ctrl_i.mtip ^
      hart_ctrl_i.meip ^ hart_ctrl_i.wake_irq ^ hart_ctrl_i.dma_irq ^ ^hart_id_i[31:3];

endmodule
