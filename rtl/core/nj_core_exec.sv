// nj_core_exec: execute stage of the integer core and its units.
//
// Takes the decode/execute register (valid_i, de_i) of nj_core and holds the execute
// operand and result muxes, the ALU and branch comparator, the address adder, the execute
// control (exceptions, stalls, commit, redirect, fence, WFI, frep window), the data port
// (LSU) with the consistency address queue, the multiplier, the divider, the offload
// register, the stream configuration register, the sync skid buffer and the late write-back
// arbiter. The CSR file and the scoreboard stay in nj_core (shared with decode and Debug
// Mode); their inputs and outputs pass through the CSR and scoreboard port groups here.
// Latencies (core chapter, producer to dependent in execute): early results (result_o,
// early_we_o in the commit cycle) 1, multiply 3, divide 35, TCDM load 5.
// Handshakes: TCDM (req/gnt, fixed-latency response), 32-bit ports (valid/ready, in-order
// responses), offload (credits, levels), sync (valid/ready through the skid buffer), stream
// configuration (valid/ready, read data one cycle after acceptance). Every stall of the
// stage comes from registers of the core (stall_o from nj_core_exec_ctrl).
module nj_core_exec #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic     [      nj_pkg::HartIdxWidth-1:0] hart_idx_i,
    // decode/execute register
    input  logic                                     valid_i,
    input  nj_core_pkg::nj_core_de_t                 de_i,
    // outcome of the instruction in execute (to decode, fetch and the status registers)
    output logic                                     stall_o,
    output logic                                     commit_o,
    output logic                                     redirect_o,
    output logic     [                         31:0] redirect_target_o,
    output logic     [                         31:0] result_o,           // early result
    output logic                                     early_we_o,
    output logic                                     sb_alloc_o,         // rd written late
    output logic                                     wfi_o,
    output logic                                     frep_window_o,
    output logic                                     frep_sent_o,
    output logic                                     offload_stall_o,
    output logic                                     units_idle_o,       // LSU, mul, div, scfg
    output logic                                     off_credits_all_o,
    // late write-back (register file port 1, decode bypass, scoreboard release)
    output logic                                     wb_we_o,
    output logic     [                          4:0] wb_rd_o,
    output logic     [                         31:0] wb_data_o,
    output logic                                     wb_release_o,
    output logic     [                          4:0] wb_release_rd_o,
    // CSR file
    input  logic     [                         31:0] csr_rdata_i,
    input  logic     [                          1:0] fs_i,
    input  logic     [                          2:0] frm_i,
    input  logic     [                         31:0] trap_target_i,
    input  logic     [                         31:0] mepc_i,
    input  logic                                     irq_wake_i,
    output logic                                     csr_en_o,
    output logic     [                         31:0] csr_operand_o,
    output logic                                     mret_o,
    output logic                                     fs_dirty_o,
    output logic                                     frm_write_o,
    output logic                                     fcsr_write_o,
    output logic                                     trap_o,
    output logic                                     trap_irq_o,
    output logic     [                          4:0] trap_code_o,
    output logic     [                         31:0] trap_tval_o,
    output nj_core_pkg::nj_core_memerr_t             memerr_o,
    // scoreboard
    input  logic                                     sb_full_i,
    // Debug Mode
    input  logic                                     dbg_ebreakm_i,
    input  logic                                     dbg_halt_quiet_i,
    input  logic                                     dbg_wake_i,         // halt pending
    input  logic                                     dbg_resume_i,
    input  logic     [                         31:0] dbg_dpc_i,
    output logic                                     dbg_entry_wait_o,
    output logic                                     dbg_entry_ebreak_o,
    output logic                                     dbg_enter_o,
    // instruction fetch flush (fence.i)
    output logic                                     fetch_flush_o,
    output logic                                     fetch_flush_next_o,  // its next value
    input  logic                                     fetch_flush_done_i,
    // TCDM data port
    output logic                                     tcdm_req_valid_o,
    output nj_pkg::nj_tcdm_req_t                     tcdm_req_o,
    input  logic                                     tcdm_gnt_i,
    input  nj_pkg::nj_tcdm_rsp_t                     tcdm_rsp_i,
    // peripheral port
    output logic                                     periph_req_valid_o,
    output nj_pkg::nj_mem32_req_t                    periph_req_o,
    input  logic                                     periph_req_ready_i,
    input  nj_pkg::nj_mem32_rsp_t                    periph_rsp_i,
    // external path
    output logic                                     ext_req_valid_o,
    output nj_pkg::nj_mem32_req_t                    ext_req_o,
    input  logic                                     ext_req_ready_i,
    input  nj_pkg::nj_mem32_rsp_t                    ext_rsp_i,
    // offload to the FP subsystem
    output logic                                     offload_valid_o,
    output nj_pkg::nj_offload_req_t                  offload_req_o,
    input  logic     [    $clog2(Cfg.OffloadDepth):0] offload_credit_cnt_i,
    // sync path and FP subsystem status
    input  logic                                     sync_valid_i,
    input  nj_pkg::nj_sync_rsp_t                     sync_rsp_i,
    output logic                                     sync_ready_o,
    input  logic                                     fpss_idle_i,
    input  logic                                     streams_drained_i,
    input  logic     [     nj_pkg::CaqCntWidth-1:0]  caq_retire_cnt_i,
    // stream configuration
    output logic                                     scfg_valid_o,
    output nj_pkg::nj_scfg_req_t                     scfg_req_o,
    input  logic                                     scfg_ready_i,
    input  nj_pkg::nj_scfg_rsp_t                     scfg_rsp_i
);

  import nj_core_pkg::*;

  localparam int unsigned MemOutstanding = 4;
  localparam int unsigned CaqDepth = nj_pkg::CaqDepth;

  if (!nj_cfg_pkg::cfg_check(Cfg)) begin : gen_cfg_check
    $error("nj_core_exec: invalid configuration");
  end

  // ---------------------------------------------------------------------------------------
  // Signals between the units of the stage
  // ---------------------------------------------------------------------------------------
  logic                                 [31:0] op_a_e;
  logic                                 [31:0] op_b_e;
  logic                                 [31:0] alu_result_e;
  logic                                 [31:0] alu_sum_e;
  logic                                        br_taken_e;
  logic                                        scfg_zero_e;

  logic                                        lsu_push;
  nj_core_lsu_req_t                            lsu_req;
  logic                                        lsu_push_ready;
  logic                                        lsu_queue_empty;
  logic                                        lsu_idle;
  logic                                        lsu_wb_valid;
  logic                                 [ 4:0] lsu_wb_rd;
  logic                                 [31:0] lsu_wb_data;
  logic                                        mul_start;
  logic                                        mul_ready;
  logic                                        mul_res_valid;
  logic                                        mul_res_ready;
  logic                                 [ 4:0] mul_res_rd;
  logic                                 [31:0] mul_res_data;
  logic                                        mul_busy;
  logic                                        div_start;
  logic                                        div_ready;
  logic                                        div_res_valid;
  logic                                        div_res_ready;
  logic                                 [ 4:0] div_res_rd;
  logic                                 [31:0] div_res_data;
  logic                                        div_busy;
  logic                                        off_push;
  nj_pkg::nj_offload_req_t                     off_req;
  logic                                        off_can_push;
  logic                                        off_abort;
  logic                                        off_abort_pending;
  logic                                        caq_push;
  nj_pkg::nj_tcdm_addr_t                       caq_addr;
  logic                 [CaqDepth-1:0]         caq_valid;
  nj_pkg::nj_tcdm_addr_t [CaqDepth-1:0]        caq_entries;
  logic                                        caq_full;
  logic                                        caq_empty;
  logic                                        scfg_push;
  nj_pkg::nj_scfg_req_t                        scfg_push_req;
  logic                                        scfg_can_push;
  logic                                        scfg_wb_valid;
  logic                                        scfg_wb_ready;
  logic                                 [ 4:0] scfg_wb_rd;
  logic                                 [31:0] scfg_wb_data;
  logic                                        scfg_busy;
  logic                                        sync_out_valid;
  logic                                        sync_out_ready;
  nj_pkg::nj_sync_rsp_t                        sync_out;

  // ---------------------------------------------------------------------------------------
  // Operands, ALU, address adder and early result
  // ---------------------------------------------------------------------------------------
  always_comb begin : proc_operands_e
    unique case (de_i.dec.op_a_sel)
      OpASelPc: op_a_e = de_i.pc;
      OpASelZero: op_a_e = '0;
      default: op_a_e = de_i.rs1_val;
    endcase
    op_b_e = de_i.dec.op_b_imm ? de_i.dec.imm : de_i.rs2_val;
  end

  nj_core_alu u_alu (
      .alu_op_i   (de_i.dec.alu_op),
      .op_a_i     (op_a_e),
      .op_b_i     (op_b_e),
      .result_o   (alu_result_e),
      .br_funct3_i(de_i.dec.funct3),
      .br_a_i     (de_i.rs1_val),
      .br_b_i     (de_i.rs2_val),
      .br_taken_o (br_taken_e)
  );

  // Memory address and jalr target: a dedicated adder on the operand registers, without the
  // ALU operand muxes in front of it (the address check and the trap redirect follow it).
  assign alu_sum_e = de_i.rs1_val + de_i.dec.imm;

  always_comb begin : proc_result_e
    unique case (de_i.dec.fu)
      FuJal, FuJalr: result_o = de_i.pc4;
      FuCsr: result_o = csr_rdata_i;
      FuScfg: result_o = '0;
      default: result_o = alu_result_e;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Execute control
  // ---------------------------------------------------------------------------------------
  nj_core_exec_ctrl #(
      .Cfg(Cfg)
  ) u_exec_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .valid_i            (valid_i),
      .de_i               (de_i),
      .alu_sum_i          (alu_sum_e),
      .br_taken_i         (br_taken_e),
      .fs_i               (fs_i),
      .frm_i              (frm_i),
      .trap_target_i      (trap_target_i),
      .mepc_i             (mepc_i),
      .irq_wake_i         (irq_wake_i),
      .ebreakm_i          (dbg_ebreakm_i),
      .halt_quiet_i       (dbg_halt_quiet_i),
      .dbg_wake_i         (dbg_wake_i),
      .dbg_resume_i       (dbg_resume_i),
      .dpc_i              (dbg_dpc_i),
      .dbg_entry_wait_o   (dbg_entry_wait_o),
      .dbg_entry_ebreak_o (dbg_entry_ebreak_o),
      .dbg_enter_o        (dbg_enter_o),
      .lsu_push_ready_i   (lsu_push_ready),
      .lsu_queue_empty_i  (lsu_queue_empty),
      .lsu_idle_i         (lsu_idle),
      .mul_ready_i        (mul_ready),
      .div_ready_i        (div_ready),
      .sb_full_i          (sb_full_i),
      .off_can_push_i     (off_can_push),
      .off_abort_pending_i(off_abort_pending),
      .off_credits_all_i  (off_credits_all_o),
      .caq_full_i         (caq_full),
      .scfg_can_push_i    (scfg_can_push),
      .fpss_idle_i        (fpss_idle_i),
      .streams_drained_i  (streams_drained_i),
      .fetch_flush_done_i (fetch_flush_done_i),
      .stall_o            (stall_o),
      .commit_o           (commit_o),
      .trap_o             (trap_o),
      .trap_irq_o         (trap_irq_o),
      .trap_code_o        (trap_code_o),
      .trap_tval_o        (trap_tval_o),
      .redirect_o         (redirect_o),
      .redirect_target_o  (redirect_target_o),
      .early_we_o         (early_we_o),
      .sb_alloc_o         (sb_alloc_o),
      .scfg_zero_o        (scfg_zero_e),
      .lsu_push_o         (lsu_push),
      .lsu_req_o          (lsu_req),
      .off_push_o         (off_push),
      .off_req_o          (off_req),
      .off_abort_o        (off_abort),
      .caq_push_o         (caq_push),
      .caq_addr_o         (caq_addr),
      .scfg_push_o        (scfg_push),
      .scfg_req_o         (scfg_push_req),
      .mul_start_o        (mul_start),
      .div_start_o        (div_start),
      .csr_en_o           (csr_en_o),
      .csr_operand_o      (csr_operand_o),
      .mret_o             (mret_o),
      .fs_dirty_o         (fs_dirty_o),
      .frm_write_o        (frm_write_o),
      .fcsr_write_o       (fcsr_write_o),
      .wfi_o              (wfi_o),
      .frep_window_o      (frep_window_o),
      .frep_sent_o        (frep_sent_o),
      .fetch_flush_o      (fetch_flush_o),
      .fetch_flush_next_o (fetch_flush_next_o),
      .offload_stall_o    (offload_stall_o)
  );

  // ---------------------------------------------------------------------------------------
  // Data port and consistency address queue
  // ---------------------------------------------------------------------------------------
  nj_core_lsu #(
      .MemOutstanding(MemOutstanding),
      .CaqDepth      (CaqDepth)
  ) u_lsu (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .hart_idx_i        (hart_idx_i),
      .push_valid_i      (lsu_push),
      .push_ready_o      (lsu_push_ready),
      .push_req_i        (lsu_req),
      .caq_valid_i       (caq_valid),
      .caq_addr_i        (caq_entries),
      .tcdm_req_valid_o  (tcdm_req_valid_o),
      .tcdm_req_o        (tcdm_req_o),
      .tcdm_gnt_i        (tcdm_gnt_i),
      .tcdm_rsp_i        (tcdm_rsp_i),
      .periph_req_valid_o(periph_req_valid_o),
      .periph_req_o      (periph_req_o),
      .periph_req_ready_i(periph_req_ready_i),
      .periph_rsp_i      (periph_rsp_i),
      .ext_req_valid_o   (ext_req_valid_o),
      .ext_req_o         (ext_req_o),
      .ext_req_ready_i   (ext_req_ready_i),
      .ext_rsp_i         (ext_rsp_i),
      .wb_valid_o        (lsu_wb_valid),
      .wb_rd_o           (lsu_wb_rd),
      .wb_data_o         (lsu_wb_data),
      .memerr_o          (memerr_o),
      .queue_empty_o     (lsu_queue_empty),
      .idle_o            (lsu_idle)
  );

  nj_core_caq #(
      .Depth(CaqDepth)
  ) u_caq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (caq_push),
      .push_addr_i (caq_addr),
      .retire_cnt_i(caq_retire_cnt_i),
      .valid_o     (caq_valid),
      .addr_o      (caq_entries),
      .full_o      (caq_full),
      .empty_o     (caq_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Multiplier and divider
  // ---------------------------------------------------------------------------------------
  nj_core_mul u_mul (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (mul_start),
      .start_ready_o (mul_ready),
      .op_i          (de_i.dec.funct3[1:0]),
      .op_a_i        (de_i.rs1_val),
      .op_b_i        (de_i.rs2_val),
      .rd_i          (de_i.dec.rd),
      .result_valid_o(mul_res_valid),
      .result_ready_i(mul_res_ready),
      .result_rd_o   (mul_res_rd),
      .result_data_o (mul_res_data),
      .busy_o        (mul_busy)
  );

  nj_core_div u_div (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (div_start),
      .start_ready_o (div_ready),
      .op_i          (de_i.dec.funct3[1:0]),
      .op_a_i        (de_i.rs1_val),
      .op_b_i        (de_i.rs2_val),
      .rd_i          (de_i.dec.rd),
      .result_valid_o(div_res_valid),
      .result_ready_i(div_res_ready),
      .result_rd_o   (div_res_rd),
      .result_data_o (div_res_data),
      .busy_o        (div_busy)
  );

  // ---------------------------------------------------------------------------------------
  // Offload register and stream configuration register
  // ---------------------------------------------------------------------------------------
  nj_core_offload #(
      .Depth(Cfg.OffloadDepth)
  ) u_offload (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (off_push),
      .push_req_i     (off_req),
      .can_push_o     (off_can_push),
      .abort_req_i    (off_abort),
      .abort_pending_o(off_abort_pending),
      .offload_valid_o(offload_valid_o),
      .offload_req_o  (offload_req_o),
      .credit_cnt_i   (offload_credit_cnt_i),
      .credits_all_o  (off_credits_all_o)
  );

  nj_core_scfg u_scfg (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (scfg_push),
      .push_req_i  (scfg_push_req),
      .push_rd_i   (de_i.dec.rd),
      .can_push_o  (scfg_can_push),
      .scfg_valid_o(scfg_valid_o),
      .scfg_req_o  (scfg_req_o),
      .scfg_ready_i(scfg_ready_i),
      .scfg_rsp_i  (scfg_rsp_i),
      .wb_valid_o  (scfg_wb_valid),
      .wb_ready_i  (scfg_wb_ready),
      .wb_rd_o     (scfg_wb_rd),
      .wb_data_o   (scfg_wb_data),
      .busy_o      (scfg_busy)
  );

  // ---------------------------------------------------------------------------------------
  // Sync path and late write-back arbiter
  // ---------------------------------------------------------------------------------------
  nj_skid_buffer #(
      .data_t(nj_pkg::nj_sync_rsp_t)
  ) u_sync_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sync_valid_i),
      .in_ready_o (sync_ready_o),
      .in_data_i  (sync_rsp_i),
      .out_valid_o(sync_out_valid),
      .out_ready_i(sync_out_ready),
      .out_data_o (sync_out)
  );

  nj_core_wb u_wb (
      .lsu_valid_i   (lsu_wb_valid),
      .lsu_rd_i      (lsu_wb_rd),
      .lsu_data_i    (lsu_wb_data),
      .mul_valid_i   (mul_res_valid),
      .mul_ready_o   (mul_res_ready),
      .mul_rd_i      (mul_res_rd),
      .mul_data_i    (mul_res_data),
      .div_valid_i   (div_res_valid),
      .div_ready_o   (div_res_ready),
      .div_rd_i      (div_res_rd),
      .div_data_i    (div_res_data),
      .scfg_valid_i  (scfg_wb_valid),
      .scfg_ready_o  (scfg_wb_ready),
      .scfg_rd_i     (scfg_wb_rd),
      .scfg_data_i   (scfg_wb_data),
      .sync_valid_i  (sync_out_valid),
      .sync_ready_o  (sync_out_ready),
      .sync_rd_i     (sync_out.rd),
      .sync_data_i   (sync_out.data),
      .sync_discard_i(sync_out.discard),
      .rf_we_o       (wb_we_o),
      .rf_rd_o       (wb_rd_o),
      .rf_data_o     (wb_data_o),
      .release_o     (wb_release_o),
      .release_rd_o  (wb_release_rd_o)
  );

  assign units_idle_o = lsu_idle && !mul_busy && !div_busy && !scfg_busy;

  // Outputs of the units the stage does not use.
  logic unused_outputs;
  assign unused_outputs = caq_empty ^ scfg_zero_e;

endmodule
