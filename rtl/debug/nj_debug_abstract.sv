// nj_debug_abstract: abstract commands of the debug module: abstractcs, command, data0,
// data1, the Access Register checks and the command handshake with the selected hart.
//
// A command write is checked in its cycle (cmdtype, control bits, transfer, hart state,
// regno, aarsize; cmderr per the debug chapter). An accepted access sets busy and waits
// until the hart's acknowledge of any earlier access is low, raises the hart's cmd_valid
// (a register) until cmd_ack, takes the result, drops cmd_valid and clears busy once the
// hart has dropped cmd_ack. If the hart leaves the halted state meanwhile (reset), the
// command ends with cmderr 4. Accesses to abstractcs, command, data0 or data1 while busy
// set cmderr 1 (if 0) and change nothing else. cmderr is sticky: an error is recorded only
// while cmderr is 0 (a busy access first), until the debugger writes 1s to clear it.
// dmactive = 0 clears this state.
module nj_debug_abstract #(
    parameter int unsigned NumHarts = 8,
    parameter int unsigned Flen = 64
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  dmactive_i,
    input  logic [nj_debug_pkg::HartSelLen-1:0]   hartsel_i,
    input  logic                                  sel_exists_i,
    // DMI accesses (one per cycle)
    input  logic                                  acc_valid_i,
    input  logic                                  acc_write_i,
    input  logic [nj_debug_pkg::DmiAddrWidth-1:0] acc_addr_i,
    input  logic [31:0]                           acc_wdata_i,
    // harts
    input  logic [NumHarts-1:0]                   halted_i,
    input  logic [NumHarts-1:0]                   cmd_ack_i,
    input  logic [NumHarts-1:0]                   cmd_err_i,
    input  logic [NumHarts-1:0][63:0]             cmd_rdata_i,
    output logic [NumHarts-1:0]                   cmd_valid_o,
    output nj_pkg::nj_dbg_reg_kind_e              cmd_kind_o,
    output logic                                  cmd_write_o,
    output logic                                  cmd_wide_o,
    output logic [11:0]                           cmd_regno_o,
    output logic [63:0]                           cmd_wdata_o,
    // state and read values
    output logic                                  busy_o,
    output logic [31:0]                           abstractcs_o,
    output logic [31:0]                           data0_o,
    output logic [31:0]                           data1_o
);

  import nj_debug_pkg::*;

  typedef enum logic [1:0] {
    AbsIdle,
    AbsStart,
    AbsWait,
    AbsRelease
  } abs_state_e;

  abs_state_e               state_q;
  nj_cmderr_e               cmderr_q;
  logic [NumHarts-1:0]      sel_q;
  logic [NumHarts-1:0]      cmd_valid_q;
  nj_pkg::nj_dbg_reg_kind_e kind_q;
  logic                     write_q;
  logic                     wide_q;
  logic [11:0]              regno_q;
  logic [31:0]              data0_q;
  logic [31:0]              data1_q;

  logic                     busy;
  logic                     acc_data0;
  logic                     acc_data1;
  logic                     acc_abstractcs;
  logic                     acc_command;
  logic                     busy_err;
  logic                     cmderr_free;
  logic                     cmd_go;
  nj_cmderr_e               check_err;
  logic                     check_ok;
  logic                     check_access;
  nj_pkg::nj_dbg_reg_kind_e check_kind;
  logic [15:0]              regno;
  logic [2:0]               aarsize;
  logic                     size_ok;
  logic [NumHarts-1:0]      sel_onehot;
  logic                     sel_halted;
  logic                     sel_ack;
  logic                     sel_err;
  logic [63:0]              sel_rdata;

  assign busy = (state_q != AbsIdle);
  assign acc_data0 = acc_valid_i && dmactive_i && (acc_addr_i == DmData0);
  assign acc_data1 = acc_valid_i && dmactive_i && (acc_addr_i == DmData1);
  assign acc_abstractcs = acc_valid_i && dmactive_i && acc_write_i && (acc_addr_i == DmAbstractcs);
  assign acc_command = acc_valid_i && dmactive_i && acc_write_i && (acc_addr_i == DmCommand);
  assign busy_err = busy && (acc_data0 || acc_data1 || acc_abstractcs || acc_command);
  // A failing command may record its error only if no error is held and none is set now.
  assign cmderr_free = (cmderr_q == CmdErrNone) && !busy_err;
  assign cmd_go = acc_command && !busy && (cmderr_q == CmdErrNone);

  always_comb begin : proc_sel
    for (int unsigned h = 0; h < NumHarts; h++) begin
      sel_onehot[h] = (32'(hartsel_i) == h);
    end
    sel_halted = |(sel_onehot & halted_i);
    sel_ack = |(sel_q & cmd_ack_i);
    sel_err = |(sel_q & cmd_err_i);
    sel_rdata = '0;
    for (int unsigned h = 0; h < NumHarts; h++) begin
      if (sel_q[h]) begin
        sel_rdata = sel_rdata | cmd_rdata_i[h];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Command checks, in the order of the debug chapter
  // ---------------------------------------------------------------------------------------
  assign regno = acc_wdata_i[15:0];
  assign aarsize = acc_wdata_i[CmdAarsizeLo+:3];
  // 32-bit accesses to every register; 64-bit accesses to FPRs at Flen 64.
  assign size_ok = (aarsize == Aarsize32) ||
      ((aarsize == Aarsize64) && (Flen == 64) && (regno >= RegnoFprBase));

  always_comb begin : proc_check
    check_err = CmdErrNone;
    check_access = 1'b0;
    check_kind = nj_pkg::DbgRegCsr;
    if (regno >= RegnoFprBase) begin
      check_kind = nj_pkg::DbgRegFpr;
    end else if (regno >= RegnoGprBase) begin
      check_kind = nj_pkg::DbgRegGpr;
    end
    if (acc_wdata_i[31:24] != CmdTypeAccessReg) begin
      check_err = CmdErrNotSupported;
    end else if (acc_wdata_i[23] || acc_wdata_i[CmdPostincrement] || acc_wdata_i[CmdPostexec]) begin
      check_err = CmdErrNotSupported;
    end else if (!acc_wdata_i[CmdTransfer]) begin
      check_err = CmdErrNone;
    end else if (!sel_exists_i || !sel_halted) begin
      check_err = CmdErrHaltResume;
    end else if (regno >= RegnoFprBase + 16'd32) begin
      check_err = CmdErrException;
    end else if (!size_ok) begin
      check_err = CmdErrNotSupported;
    end else begin
      check_access = 1'b1;
    end
  end

  assign check_ok = (check_err == CmdErrNone);

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : proc_ctrl_regs
    if (!rst_ni) begin
      state_q     <= AbsIdle;
      cmderr_q    <= CmdErrNone;
      sel_q       <= '0;
      cmd_valid_q <= '0;
      data0_q     <= '0;
      data1_q     <= '0;
    end else if (!dmactive_i) begin
      state_q     <= AbsIdle;
      cmderr_q    <= CmdErrNone;
      sel_q       <= '0;
      cmd_valid_q <= '0;
      data0_q     <= '0;
      data1_q     <= '0;
    end else begin
      if (busy_err && (cmderr_q == CmdErrNone)) begin
        cmderr_q <= CmdErrBusy;
      end else if (acc_abstractcs && !busy) begin
        cmderr_q <= nj_cmderr_e'(cmderr_q & ~acc_wdata_i[10:8]);
      end
      if (!busy && acc_write_i && acc_data0) begin
        data0_q <= acc_wdata_i;
      end
      if (!busy && acc_write_i && acc_data1) begin
        data1_q <= acc_wdata_i;
      end
      unique case (state_q)
        AbsIdle: begin
          if (cmd_go) begin
            if (!check_ok) begin
              cmderr_q <= check_err;
            end else if (check_access) begin
              sel_q   <= sel_onehot;
              state_q <= AbsStart;
            end
          end
        end
        AbsStart: begin
          // Wait until the hart has dropped the acknowledge of an earlier access.
          if (!(|(sel_q & halted_i))) begin
            if (cmderr_free) begin
              cmderr_q <= CmdErrHaltResume;
            end
            state_q <= AbsIdle;
          end else if (!sel_ack) begin
            cmd_valid_q <= sel_q;
            state_q     <= AbsWait;
          end
        end
        AbsWait: begin
          if (!(|(sel_q & halted_i))) begin
            if (cmderr_free) begin
              cmderr_q <= CmdErrHaltResume;
            end
            cmd_valid_q <= '0;
            state_q     <= AbsIdle;
          end else if (sel_ack) begin
            cmd_valid_q <= '0;
            state_q     <= AbsRelease;
            if (sel_err) begin
              if (cmderr_free) begin
                cmderr_q <= CmdErrException;
              end
            end else if (!write_q) begin
              data0_q <= sel_rdata[31:0];
              if (wide_q) begin
                data1_q <= sel_rdata[63:32];
              end
            end
          end
        end
        default: begin  // AbsRelease
          if (!sel_ack || !(|(sel_q & halted_i))) begin
            state_q <= AbsIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin : proc_cmd_regs
    if (cmd_go && check_access) begin
      kind_q  <= check_kind;
      write_q <= acc_wdata_i[CmdWrite];
      wide_q  <= (aarsize == Aarsize64);
      regno_q <= (check_kind == nj_pkg::DbgRegCsr) ? regno[11:0] : {7'd0, regno[4:0]};
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_kind_o = kind_q;
  assign cmd_write_o = write_q;
  assign cmd_wide_o = wide_q;
  assign cmd_regno_o = regno_q;
  assign cmd_wdata_o = {data1_q, data0_q};
  assign busy_o = busy;

  always_comb begin : proc_read
    abstractcs_o = '0;
    abstractcs_o[12] = busy;
    abstractcs_o[10:8] = cmderr_q;
    abstractcs_o[3:0] = 4'(DataCount);
    data0_o = data0_q;
    data1_o = data1_q;
  end

endmodule
