// nj_core_pkg: types internal to the integer core: the decoded instruction record that
// moves from decode to execute, operation encodings of the execute units, CSR numbers,
// exception causes and the custom-1 instruction fields.
//
// No logic; shared by the files of rtl/core only.
package nj_core_pkg;

  // ---------------------------------------------------------------------------------------
  // Base opcodes (instr[6:0])
  // ---------------------------------------------------------------------------------------
  localparam logic [6:0] OpcLoad = 7'b0000011;
  localparam logic [6:0] OpcLoadFp = 7'b0000111;
  localparam logic [6:0] OpcMiscMem = 7'b0001111;
  localparam logic [6:0] OpcOpImm = 7'b0010011;
  localparam logic [6:0] OpcAuipc = 7'b0010111;
  localparam logic [6:0] OpcStore = 7'b0100011;
  localparam logic [6:0] OpcStoreFp = 7'b0100111;
  localparam logic [6:0] OpcCustom1 = 7'b0101011;
  localparam logic [6:0] OpcAmo = 7'b0101111;
  localparam logic [6:0] OpcOp = 7'b0110011;
  localparam logic [6:0] OpcLui = 7'b0110111;
  localparam logic [6:0] OpcMadd = 7'b1000011;
  localparam logic [6:0] OpcMsub = 7'b1000111;
  localparam logic [6:0] OpcNmsub = 7'b1001011;
  localparam logic [6:0] OpcNmadd = 7'b1001111;
  localparam logic [6:0] OpcOpFp = 7'b1010011;
  localparam logic [6:0] OpcBranch = 7'b1100011;
  localparam logic [6:0] OpcJalr = 7'b1100111;
  localparam logic [6:0] OpcJal = 7'b1101111;
  localparam logic [6:0] OpcSystem = 7'b1110011;

  // Custom-1 funct3 values (doc: custom instructions chapter).
  localparam logic [2:0] Cust1Scfgr = 3'b000;
  localparam logic [2:0] Cust1Scfgw = 3'b001;
  localparam logic [2:0] Cust1FrepO = 3'b010;
  localparam logic [2:0] Cust1FrepI = 3'b011;

  // ---------------------------------------------------------------------------------------
  // CSR numbers
  // ---------------------------------------------------------------------------------------
  localparam logic [11:0] CsrFflags = 12'h001;
  localparam logic [11:0] CsrFrm = 12'h002;
  localparam logic [11:0] CsrFcsr = 12'h003;
  localparam logic [11:0] CsrMstatus = 12'h300;
  localparam logic [11:0] CsrMisa = 12'h301;
  localparam logic [11:0] CsrMie = 12'h304;
  localparam logic [11:0] CsrMtvec = 12'h305;
  localparam logic [11:0] CsrMstatush = 12'h310;
  localparam logic [11:0] CsrMscratch = 12'h340;
  localparam logic [11:0] CsrMepc = 12'h341;
  localparam logic [11:0] CsrMcause = 12'h342;
  localparam logic [11:0] CsrMtval = 12'h343;
  localparam logic [11:0] CsrMip = 12'h344;
  localparam logic [11:0] CsrMcountinhibit = 12'h320;
  localparam logic [11:0] CsrDcsr = 12'h7B0;  // debug CSRs: abstract commands only
  localparam logic [11:0] CsrDpc = 12'h7B1;
  localparam logic [11:0] CsrDscratch0 = 12'h7B2;
  localparam logic [11:0] CsrNjSsr = 12'h7C0;
  localparam logic [11:0] CsrNjFpstat = 12'h7C1;
  localparam logic [11:0] CsrNjMemerrAddr = 12'h7C2;
  localparam logic [11:0] CsrNjMemerr = 12'h7C3;
  localparam logic [11:0] CsrMcycle = 12'hB00;
  localparam logic [11:0] CsrMinstret = 12'hB02;
  localparam logic [11:0] CsrMcycleh = 12'hB80;
  localparam logic [11:0] CsrMinstreth = 12'hB82;
  localparam logic [11:0] CsrCycle = 12'hC00;
  localparam logic [11:0] CsrTime = 12'hC01;
  localparam logic [11:0] CsrTimeh = 12'hC81;
  localparam logic [11:0] CsrInstret = 12'hC02;
  localparam logic [11:0] CsrCycleh = 12'hC80;
  localparam logic [11:0] CsrInstreth = 12'hC82;
  localparam logic [11:0] CsrMvendorid = 12'hF11;
  localparam logic [11:0] CsrMarchid = 12'hF12;
  localparam logic [11:0] CsrMimpid = 12'hF13;
  localparam logic [11:0] CsrMhartid = 12'hF14;

  localparam logic [31:0] MimpidValue = 32'h0000_0001;

  // CSRs of the FP subsystem (offloaded).
  function automatic logic csr_is_fp(logic [11:0] addr);
    return (addr == CsrFflags) || (addr == CsrFrm) || (addr == CsrFcsr) ||
        (addr == CsrNjSsr) || (addr == CsrNjFpstat);
  endfunction

  // CSRs the core itself implements for M-mode code (the debug CSRs are not among them:
  // M-mode access to them is illegal).
  function automatic logic csr_is_core(logic [11:0] addr);
    unique case (addr)
      CsrMstatus, CsrMisa, CsrMie, CsrMtvec, CsrMstatush, CsrMcountinhibit, CsrMscratch,
      CsrMepc, CsrMcause, CsrMtval, CsrMip, CsrNjMemerrAddr, CsrNjMemerr, CsrMcycle,
      CsrMinstret, CsrMcycleh, CsrMinstreth, CsrCycle, CsrTime, CsrInstret, CsrCycleh,
      CsrTimeh, CsrInstreth, CsrMvendorid, CsrMarchid, CsrMimpid, CsrMhartid:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // mcountinhibit fields (TM, bit 1, is read-only zero: time is the cluster's mtime).
  localparam int unsigned McountinhibitCy = 0;
  localparam int unsigned McountinhibitIr = 2;

  // dcsr fields and fixed values (debug chapter).
  localparam logic [3:0] DcsrDebugver = 4'd4;
  localparam logic [2:0] DbgCauseEbreak = 3'd1;
  localparam logic [2:0] DbgCauseHaltreq = 3'd3;
  localparam logic [2:0] DbgCauseStep = 3'd4;

  // mstatus fields
  localparam int unsigned MstatusMie = 3;
  localparam int unsigned MstatusMpie = 7;
  localparam int unsigned MstatusFsLo = 13;
  localparam logic [1:0] FsOff = 2'b00;
  localparam logic [1:0] FsDirty = 2'b11;

  // The synthetic abort offloaded after an illegal instruction inside an frep body:
  // csrrw x0, nj_fpstat, x0 with op_a = ABORT | CAUSE 5.
  localparam logic [31:0] FpstatAbortInstr = {CsrNjFpstat, 5'd0, 3'b001, 5'd0, OpcSystem};
  localparam logic [31:0] FpstatAbortValue = 32'h0000_0015;

  // ---------------------------------------------------------------------------------------
  // Exception causes (mcause code field)
  // ---------------------------------------------------------------------------------------
  typedef enum logic [4:0] {
    ExcInstrMisaligned = 5'd0,
    ExcInstrAccess     = 5'd1,
    ExcIllegal         = 5'd2,
    ExcBreakpoint      = 5'd3,
    ExcLoadMisaligned  = 5'd4,
    ExcLoadAccess      = 5'd5,
    ExcStoreMisaligned = 5'd6,
    ExcStoreAccess     = 5'd7,
    ExcEcallM          = 5'd11
  } nj_core_exc_e;

  // Memory access size (funct3[1:0] of loads and stores).
  typedef enum logic [1:0] {
    MemByte   = 2'd0,
    MemHalf   = 2'd1,
    MemWord   = 2'd2,
    MemDouble = 2'd3   // FP double loads and stores (offloaded)
  } nj_core_mem_size_e;

  // ---------------------------------------------------------------------------------------
  // Data port
  // ---------------------------------------------------------------------------------------
  // Target of a core data access; the values are the SOURCE field of nj_memerr.
  typedef enum logic [1:0] {
    TgtTcdm   = 2'd0,
    TgtPeriph = 2'd1,
    TgtExt    = 2'd2
  } nj_core_target_e;

  // Memory access pushed by execute into the data port.
  typedef struct packed {
    nj_core_target_e target;
    logic [31:0] addr;  // byte address
    logic we;  // store (AMO, LR and SC have we = 0 and their kind in amo)
    nj_core_mem_size_e size;
    logic mem_unsigned;
    nj_pkg::nj_tcdm_amo_e amo;
    logic [31:0] wdata;  // rs2 value, not yet placed in its byte lanes
    logic [4:0] rd;  // destination, x0 for none
  } nj_core_lsu_req_t;

  // Imprecise memory error reported by the data port.
  typedef struct packed {
    logic valid;
    logic [31:0] addr;
    nj_core_target_e source;
    logic store;
  } nj_core_memerr_t;

  // ---------------------------------------------------------------------------------------
  // Decoded instruction
  // ---------------------------------------------------------------------------------------
  // Execute-stage function of an instruction.
  typedef enum logic [4:0] {
    FuAlu     = 5'd0,   // ALU result written early (also lui, auipc)
    FuBranch  = 5'd1,
    FuJal     = 5'd2,
    FuJalr    = 5'd3,
    FuLoad    = 5'd4,
    FuStore   = 5'd5,
    FuAmo     = 5'd6,   // AMO, LR, SC
    FuMul     = 5'd7,
    FuDiv     = 5'd8,
    FuCsr     = 5'd9,   // CSR in the core
    FuFence   = 5'd10,
    FuFenceI  = 5'd11,
    FuEcall   = 5'd12,
    FuEbreak  = 5'd13,
    FuMret    = 5'd14,
    FuWfi     = 5'd15,
    FuOffload = 5'd16,  // FP instruction, FP CSR access or frep
    FuScfg    = 5'd17   // stream configuration read or write
  } nj_core_fu_e;

  typedef enum logic [3:0] {
    AluAdd  = 4'd0,
    AluSub  = 4'd1,
    AluSll  = 4'd2,
    AluSlt  = 4'd3,
    AluSltu = 4'd4,
    AluXor  = 4'd5,
    AluSrl  = 4'd6,
    AluSra  = 4'd7,
    AluOr   = 4'd8,
    AluAnd  = 4'd9
  } nj_core_alu_op_e;

  typedef enum logic [1:0] {
    OpASelRs1  = 2'd0,
    OpASelPc   = 2'd1,
    OpASelZero = 2'd2
  } nj_core_op_a_sel_e;

  // Offload class of an offloaded instruction.
  typedef enum logic [2:0] {
    OffFpCompute = 3'd0,  // FP computation (may have an integer result)
    OffFpLoad    = 3'd1,
    OffFpStore   = 3'd2,
    OffCsr       = 3'd3,  // fflags, frm, fcsr, nj_ssr, nj_fpstat
    OffFrep      = 3'd4
  } nj_core_off_e;


  typedef struct packed {
    logic illegal;  // encoding unknown or malformed (static decision)
    nj_core_fu_e fu;
    nj_core_alu_op_e alu_op;
    nj_core_op_a_sel_e op_a_sel;
    logic op_b_imm;  // operand b is the immediate (else rs2)
    logic [31:0] imm;
    logic [4:0] rs1;
    logic [4:0] rs2;
    logic [4:0] rd;
    logic rs1_used;
    logic rs2_used;
    logic rd_early;  // rd (not x0) is written in execute
    logic rd_late;  // rd (not x0) is written by the late write-back
    logic [2:0] funct3;  // branch condition, mul/div op, CSR op
    nj_core_mem_size_e mem_size;
    logic mem_unsigned;  // zero-extending load
    nj_pkg::nj_tcdm_amo_e amo;
    logic [11:0] csr_addr;
    logic csr_write;  // the CSR instruction writes its CSR
    logic csr_read_only_addr;  // address bits [11:10] == 11
    nj_core_off_e off_class;
    logic off_int_result;  // offload returns an integer result for rd
    logic fs_needed;  // illegal while mstatus.FS is Off
    logic rm_used;  // the rm field (funct3) is a rounding mode
    logic frep_body_ok;  // may appear inside an frep body
    logic frm_write;  // offloaded CSR instruction that writes frm
    logic fcsr_write;  // offloaded CSR instruction that writes fcsr
    logic fs_dirty;  // committing this offload sets mstatus.FS to Dirty
    logic [4:0] frep_body_len;  // blen: body length minus 1
    logic scfg_read;  // scfgr (else scfgw)
  } nj_core_dec_t;

  // Decode-to-execute pipeline register.
  typedef struct packed {
    logic [31:0] pc;
    logic [31:0] pc4;  // pc + 4: link address and not-taken target
    logic [31:0] target;  // pc + imm: branch and jal target
    logic [31:0] instr;
    nj_core_dec_t dec;
    logic [31:0] rs1_val;
    logic [31:0] rs2_val;
    logic pred_taken;  // decode redirected fetch to target
    logic fetch_err;  // instruction access fault
    logic irq;  // take an interrupt instead of executing
    logic dbg;  // halt point: enter Debug Mode instead of executing (debug chapter)
    logic [4:0] irq_code;
  } nj_core_de_t;

endpackage
