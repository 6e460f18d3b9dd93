// nj_debug_pkg: types and constants of the debug module: the DMI request and response,
// the Debug Module register addresses, field positions and fixed values (debug chapter;
// "RISC-V External Debug Support", Debug Module registers).
//
// No logic; used by the files of rtl/debug only.
package nj_debug_pkg;

  localparam int unsigned DmiAddrWidth = 7;
  localparam int unsigned HartSelLen = 4;  // writable hartsel bits (dmcontrol[19:16])

  typedef enum logic [1:0] {
    DmiOpNop   = 2'd0,
    DmiOpRead  = 2'd1,
    DmiOpWrite = 2'd2,
    DmiOpRsvd  = 2'd3
  } nj_dmi_op_e;

  typedef struct packed {
    logic [DmiAddrWidth-1:0] addr;
    nj_dmi_op_e op;
    logic [31:0] data;
  } nj_dmi_req_t;

  typedef struct packed {
    logic [31:0] data;
    logic [1:0] resp;  // always 0 (success)
  } nj_dmi_rsp_t;

  // Debug Module register addresses.
  localparam logic [DmiAddrWidth-1:0] DmData0 = 7'h04;
  localparam logic [DmiAddrWidth-1:0] DmData1 = 7'h05;
  localparam logic [DmiAddrWidth-1:0] DmDmcontrol = 7'h10;
  localparam logic [DmiAddrWidth-1:0] DmDmstatus = 7'h11;
  localparam logic [DmiAddrWidth-1:0] DmHartinfo = 7'h12;
  localparam logic [DmiAddrWidth-1:0] DmAbstractcs = 7'h16;
  localparam logic [DmiAddrWidth-1:0] DmCommand = 7'h17;
  localparam logic [DmiAddrWidth-1:0] DmHaltsum0 = 7'h40;

  // dmcontrol fields.
  localparam int unsigned DmcHaltreq = 31;
  localparam int unsigned DmcResumereq = 30;
  localparam int unsigned DmcAckhavereset = 28;
  localparam int unsigned DmcHartselLo = 16;
  localparam int unsigned DmcNdmreset = 1;
  localparam int unsigned DmcDmactive = 0;

  localparam logic [3:0] DmVersion = 4'd3;  // version 1.0 of the specification
  localparam int unsigned DataCount = 2;
  localparam logic [31:0] HartinfoValue = 32'h0010_0000;  // nscratch 1, no data shadowing

  // abstractcs.cmderr values.
  typedef enum logic [2:0] {
    CmdErrNone         = 3'd0,
    CmdErrBusy         = 3'd1,
    CmdErrNotSupported = 3'd2,
    CmdErrException    = 3'd3,
    CmdErrHaltResume   = 3'd4
  } nj_cmderr_e;

  // Access Register command fields.
  localparam logic [7:0] CmdTypeAccessReg = 8'd0;
  localparam int unsigned CmdAarsizeLo = 20;
  localparam int unsigned CmdPostincrement = 19;
  localparam int unsigned CmdPostexec = 18;
  localparam int unsigned CmdTransfer = 17;
  localparam int unsigned CmdWrite = 16;
  localparam logic [2:0] Aarsize32 = 3'd2;
  localparam logic [2:0] Aarsize64 = 3'd3;

  // Abstract register numbers.
  localparam logic [15:0] RegnoGprBase = 16'h1000;
  localparam logic [15:0] RegnoFprBase = 16'h1020;

endpackage
