// nj_core_decode: decode stage of the integer core.
//
// Decodes the instruction of the fetch/decode register, selects its operands (bypass from
// the early result of the instruction in execute, then from this cycle's late write-back,
// then the register file), checks the scoreboard (RAW on used sources, WAW on rd, and the
// late destination of the instruction in execute), inserts a pending interrupt on the
// instruction entering execute, blocks while WFI waits, and predicts backward branches and
// jal taken (target adder here; the redirect costs one bubble). A pending debug halt marks
// the instruction entering execute as a halt point instead (before interrupts; not inside
// an frep window); while single stepping no interrupt is inserted. Combinational; the
// decode/execute register is in nj_core. advance_o moves the instruction into execute.
module nj_core_decode #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    // fetch/decode register
    input  logic                             id_valid_i,
    input  logic                      [31:0] id_pc_i,
    input  logic                      [31:0] id_instr_i,
    input  logic                             id_err_i,
    // register file read
    output logic                      [ 4:0] rf_rs1_addr_o,
    output logic                      [ 4:0] rf_rs2_addr_o,
    input  logic                      [31:0] rf_rs1_i,
    input  logic                      [31:0] rf_rs2_i,
    // instruction in execute
    input  logic                             e_valid_i,
    input  nj_core_pkg::nj_core_de_t         e_de_i,
    input  logic                      [31:0] e_result_i,
    input  logic                             e_stall_i,
    // late write-back of this cycle
    input  logic                             wb_we_i,
    input  logic                      [ 4:0] wb_rd_i,
    input  logic                      [31:0] wb_data_i,
    input  logic                             wb_release_i,
    input  logic                      [ 4:0] wb_release_rd_i,
    // core state
    input  logic                      [31:0] sb_busy_i,
    input  logic                             irq_pending_i,
    input  logic                      [ 4:0] irq_code_i,
    input  logic                             irq_wake_i,
    input  logic                             frep_window_i,
    input  logic                             wfi_i,
    input  logic                             dbg_halt_pending_i,
    input  logic                             dbg_step_i,
    // outcome
    output logic                             advance_o,
    output logic                             redirect_o,
    output logic                      [31:0] target_o,
    output nj_core_pkg::nj_core_de_t         de_o
);

  import nj_core_pkg::*;

  nj_core_dec_t        dec_d;
  logic         [31:0] op1_d;
  logic         [31:0] op2_d;
  logic                hazard_d;
  logic                early_e;
  logic                late_e;
  logic                take_irq_d;
  logic                take_dbg_d;
  logic                e_blocks_insert;
  logic                block_d;
  logic                predict_d;

  // Fields of the record in execute used only there.
  logic unused_e_de;
  assign unused_e_de = ^{e_de_i.pc, e_de_i.pc4, e_de_i.target, e_de_i.instr, e_de_i.rs1_val,
                         e_de_i.rs2_val, e_de_i.pred_taken, e_de_i.fetch_err, e_de_i.irq,
                         e_de_i.irq_code, e_de_i.dbg};

  assign rf_rs1_addr_o = dec_d.rs1;
  assign rf_rs2_addr_o = dec_d.rs2;

  nj_core_decoder #(
      .Cfg(Cfg)
  ) u_decoder (
      .instr_i(id_instr_i),
      .dec_o  (dec_d)
  );


  // Bypass: the early result of the instruction in execute (it commits whenever decode
  // advances), then the late write-back of this cycle, then the register file.
  function automatic logic [31:0] bypass(logic [4:0] rs, logic [31:0] rf_value, logic e_early,
                                         logic [4:0] e_rd, logic [31:0] e_result, logic wb_valid,
                                         logic [4:0] wb_reg, logic [31:0] wb_value);
    if (e_early && (e_rd == rs) && (rs != 5'd0)) begin
      return e_result;
    end
    if (wb_valid && (wb_reg == rs) && (rs != 5'd0)) begin
      return wb_value;
    end
    return rf_value;
  endfunction

  assign early_e = e_valid_i && e_de_i.dec.rd_early;
  assign late_e = e_valid_i && e_de_i.dec.rd_late;
  assign op1_d = bypass(dec_d.rs1, rf_rs1_i, early_e, e_de_i.dec.rd, e_result_i, wb_we_i,
                        wb_rd_i, wb_data_i);
  assign op2_d = bypass(dec_d.rs2, rf_rs2_i, early_e, e_de_i.dec.rd, e_result_i, wb_we_i,
                        wb_rd_i, wb_data_i);

  // ---------------------------------------------------------------------------------------
  // Decode: hazards, interrupt insertion, prediction
  // ---------------------------------------------------------------------------------------
  // A register is pending when the scoreboard holds it (and the late write-back does not
  // release it now) or the instruction in execute will write it late.
  function automatic logic reg_pending(logic [4:0] r, logic [31:0] busy, logic rel,
                                       logic [4:0] rel_rd, logic e_late, logic [4:0] e_rd);
    logic pending;
    pending = busy[r] && !(rel && (rel_rd == r));
    pending |= e_late && (e_rd == r);
    return pending && (r != 5'd0);
  endfunction

  always_comb begin : proc_hazard
    hazard_d = 1'b0;
    if (dec_d.rs1_used && reg_pending(
            dec_d.rs1, sb_busy_i, wb_release_i, wb_release_rd_i, late_e, e_de_i.dec.rd
        )) begin
      hazard_d = 1'b1;
    end
    if (dec_d.rs2_used && reg_pending(
            dec_d.rs2, sb_busy_i, wb_release_i, wb_release_rd_i, late_e, e_de_i.dec.rd
        )) begin
      hazard_d = 1'b1;
    end
    // WAW: a late result must never overwrite a younger value.
    if ((dec_d.rd_early || dec_d.rd_late) && reg_pending(
            dec_d.rd, sb_busy_i, wb_release_i, wb_release_rd_i, late_e, e_de_i.dec.rd
        )) begin
      hazard_d = 1'b1;
    end
  end

  // Interrupts are inserted on the instruction entering execute, except while an frep
  // body is being offloaded and behind an instruction that may change the enables. Debug
  // halt points follow the frep rule only and take priority; no interrupt while stepping.
  always_comb begin : proc_irq_insert
    e_blocks_insert = 1'b0;
    if (e_valid_i) begin
      if ((e_de_i.dec.fu == FuOffload) && (e_de_i.dec.off_class == OffFrep)) begin
        e_blocks_insert = 1'b1;
      end
    end
    take_dbg_d = dbg_halt_pending_i && !frep_window_i && !e_blocks_insert;
    take_irq_d = irq_pending_i && !frep_window_i && !e_blocks_insert && !take_dbg_d &&
        !dbg_step_i;
    if (e_valid_i) begin
      if ((e_de_i.dec.fu == FuCsr) || (e_de_i.dec.fu == FuMret)) begin
        take_irq_d = 1'b0;
      end
    end
  end

  // WFI: nothing enters execute until an enabled interrupt or a debug halt is pending.
  assign block_d = (wfi_i || (e_valid_i && (e_de_i.dec.fu == FuWfi))) && !irq_wake_i &&
      !dbg_halt_pending_i;

  assign advance_o = id_valid_i && !e_stall_i && !block_d &&
      (take_irq_d || take_dbg_d || id_err_i || !hazard_d);

  // Static prediction: backward branches and jal redirect fetch from decode.
  assign target_o = id_pc_i + dec_d.imm;
  assign predict_d = !dec_d.illegal && (target_o[1:0] == 2'b00) &&
      ((dec_d.fu == FuJal) || ((dec_d.fu == FuBranch) && dec_d.imm[31]));
  assign redirect_o = advance_o && !take_irq_d && !take_dbg_d && !id_err_i && predict_d;

  always_comb begin : proc_de_next
    de_o.pc = id_pc_i;
    de_o.pc4 = id_pc_i + 32'd4;
    de_o.target = target_o;
    de_o.instr = id_instr_i;
    de_o.dec = dec_d;
    de_o.rs1_val = op1_d;
    de_o.rs2_val = op2_d;
    de_o.pred_taken = predict_d && (dec_d.fu == FuBranch);
    de_o.fetch_err = id_err_i;
    de_o.irq = take_irq_d;
    de_o.irq_code = irq_code_i;
    de_o.dbg = take_dbg_d;
    // An instruction that does not execute has no register effect.
    if (take_irq_d || take_dbg_d || id_err_i) begin
      de_o.dec.rd_early = 1'b0;
      de_o.dec.rd_late = 1'b0;
      de_o.dec.off_int_result = 1'b0;
    end
  end

endmodule
