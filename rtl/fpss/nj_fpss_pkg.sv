// nj_fpss_pkg: types and the instruction decoder of the FP subsystem.
//
// The sequencer hands S0 a decoded instruction (nj_fpss_dec_t) produced by decode() from
// the (staggered) instruction word, op_a and int_result of an offload. The decoder is pure
// combinational logic; the FP subsystem chapter lists the instructions and their paths.
// The FPU tag layout (destination register, destination kind, NaN-box) is fixed here.
package nj_fpss_pkg;

  import nj_fp_pkg::*;

  // RISC-V major opcodes handled by the FP subsystem.
  localparam logic [6:0] OpcLoadFp = 7'b0000111;
  localparam logic [6:0] OpcStoreFp = 7'b0100111;
  localparam logic [6:0] OpcMadd = 7'b1000011;
  localparam logic [6:0] OpcMsub = 7'b1000111;
  localparam logic [6:0] OpcNmsub = 7'b1001011;
  localparam logic [6:0] OpcNmadd = 7'b1001111;
  localparam logic [6:0] OpcOpFp = 7'b1010011;
  localparam logic [6:0] OpcSystem = 7'b1110011;
  localparam logic [6:0] OpcCustom1 = 7'b0101011;
  localparam logic [6:0] OpcCustom2 = 7'b1011011;  // 2xFP32 SIMD fused multiply-add
  localparam logic [6:0] OpcCustom3 = 7'b1111011;  // 2xFP32 SIMD computational

  // custom-3 funct5 values (bits [31:27]; bits [26:25] are 0).
  localparam logic [4:0] SimdF5Sqrt = 5'b01011;
  localparam logic [4:0] SimdF5Pack = 5'b01100;
  localparam logic [4:0] SimdF5Sum = 5'b01101;

  // CSR numbers reaching the FP subsystem.
  localparam logic [11:0] CsrFflags = 12'h001;
  localparam logic [11:0] CsrFrm = 12'h002;
  localparam logic [11:0] CsrFcsr = 12'h003;
  localparam logic [11:0] CsrNjSsr = 12'h7c0;
  localparam logic [11:0] CsrNjFpstat = 12'h7c1;

  // nj_fpstat CAUSE codes.
  typedef enum logic [2:0] {
    AbortNone     = 3'd0,
    AbortSoftware = 3'd1,
    AbortStream   = 3'd2,
    AbortLoad     = 3'd3,
    AbortDebug    = 3'd4,
    AbortIllegal  = 3'd5
  } nj_fpss_abort_e;

  // What S0 does with an instruction.
  typedef enum logic [2:0] {
    KindNone  = 3'd0,  // unknown encoding: consumed without effect
    KindFpu   = 3'd1,  // FPU operation
    KindLoad  = 3'd2,  // flw, fld
    KindStore = 3'd3,  // fsw, fsd
    KindMvXW  = 3'd4,  // fmv.x.w: integer result from a source register, no FPU
    KindCsr   = 3'd5   // FP CSR access
  } nj_fpss_kind_e;

  // Operand routing across the two FP32 lanes of a 64-bit register (issue stage).
  typedef enum logic [1:0] {
    LaneNone = 2'd0,  // operands as read
    LanePack = 2'd1,  // both operands {rs2.s, rs1.s} (vfcpka.s.s through sign injection)
    LaneSum  = 2'd2   // operands rs1 lane 0 and rs1 lane 1 (vfsum.s through FP32 add)
  } nj_fpss_lane_e;

  // Destination kind carried in the FPU tag.
  typedef enum logic [1:0] {
    DestFp     = 2'd0,
    DestInt    = 2'd1,
    DestStream = 2'd2,
    DestNone   = 2'd3
  } nj_fpss_dest_e;

  // FPU units that return integer results (each returns in order).
  typedef enum logic {
    IntUnitNoncomp = 1'b0,
    IntUnitConv    = 1'b1
  } nj_fpss_int_unit_e;

  typedef struct packed {
    logic [31:0] instr;  // staggered instruction word (trace)
    logic [31:0] op_a;  // integer operand or address
    logic int_result;  // offload carries an integer result for the sync path
    nj_fpss_kind_e kind;
    nj_fpu_op_e fpu_op;
    nj_fp_fmt_e fmt;  // source format (FPU convention)
    nj_fp_fmt_e dst_fmt;  // F2F destination format
    logic int_unsigned;
    logic [2:0] rm;  // instruction rounding-mode field (7: dynamic)
    logic [2:0] use_rs;  // FP register source used: bit 0 rs1, 1 rs2, 2 rs3
    logic [2:0][4:0] rs;  // source register numbers
    logic op0_int;  // operand 0 is op_a (I2F, fmv.w.x) instead of an FP register
    logic op1_int;  // operand 1 is op_a (fmv.w.x)
    nj_fpss_lane_e lane;  // SIMD lane routing of the operands
    logic unbox;  // FP32 sources: NaN-box check on register operands
    logic fp_dest;  // writes FP register rd
    logic box_dest;  // FP32 result: NaN-box on write
    logic [4:0] rd;
    nj_fpss_int_unit_e int_unit;
    logic mem_double;  // fld, fsd
    logic [11:0] csr;
    logic [2:0] csr_funct3;
  } nj_fpss_dec_t;

  // FPU tag layout: [4:0] register, [6:5] destination kind, [7] NaN-box the result.
  function automatic logic [FpuTagWidth-1:0] tag_pack(logic [4:0] dest_reg, nj_fpss_dest_e kind,
                                                      logic box);
    return {box, kind, dest_reg};
  endfunction

  // Decodes one offloaded instruction (frep is handled by the sequencer and never reaches
  // here). flen64 selects whether FP32 values are NaN-boxed in the register file.
  function automatic nj_fpss_dec_t decode(logic [31:0] instr, logic [31:0] op_a, logic int_result,
                                          logic flen64);
    nj_fpss_dec_t dec;
    logic [4:0] funct5;
    logic [1:0] fmt_field;
    logic [2:0] funct3;
    nj_fp_fmt_e fmt;
    funct5 = instr[31:27];
    fmt_field = instr[26:25];
    funct3 = instr[14:12];
    fmt = (fmt_field == 2'b01) ? FpFmtD : FpFmtS;
    dec = '0;
    dec.instr = instr;
    dec.op_a = op_a;
    dec.int_result = int_result;
    dec.kind = KindNone;
    dec.fpu_op = FpOpAdd;
    dec.lane = LaneNone;
    dec.fmt = fmt;
    dec.dst_fmt = fmt;
    dec.rm = funct3;
    dec.rs[0] = instr[19:15];
    dec.rs[1] = instr[24:20];
    dec.rs[2] = instr[31:27];
    dec.rd = instr[11:7];
    dec.int_unit = IntUnitNoncomp;
    dec.csr = instr[31:20];
    dec.csr_funct3 = funct3;
    dec.unbox = flen64 && (fmt == FpFmtS);
    dec.box_dest = flen64 && (fmt == FpFmtS);
    unique case (instr[6:0])
      OpcLoadFp: begin
        dec.kind = KindLoad;
        dec.fp_dest = 1'b1;
        dec.mem_double = (funct3 == 3'b011);
        dec.box_dest = flen64 && (funct3 == 3'b010);
      end
      OpcStoreFp: begin
        dec.kind = KindStore;
        dec.use_rs = 3'b010;
        dec.mem_double = (funct3 == 3'b011);
        dec.unbox = 1'b0;
      end
      OpcMadd, OpcMsub, OpcNmsub, OpcNmadd: begin
        dec.kind = KindFpu;
        dec.use_rs = 3'b111;
        dec.fp_dest = 1'b1;
        unique case (instr[6:0])
          OpcMadd: dec.fpu_op = FpOpFmadd;
          OpcMsub: dec.fpu_op = FpOpFmsub;
          OpcNmsub: dec.fpu_op = FpOpFnmsub;
          default: dec.fpu_op = FpOpFnmadd;
        endcase
      end
      OpcOpFp: begin
        dec.kind = KindFpu;
        dec.fp_dest = 1'b1;
        dec.use_rs = 3'b011;
        unique case (funct5)
          5'b00000: dec.fpu_op = FpOpAdd;
          5'b00001: dec.fpu_op = FpOpSub;
          5'b00010: dec.fpu_op = FpOpMul;
          5'b00011: dec.fpu_op = FpOpDiv;
          5'b01011: begin
            dec.fpu_op = FpOpSqrt;
            dec.use_rs = 3'b001;
          end
          5'b00100: begin
            dec.fpu_op = (funct3 == 3'b000) ? FpOpSgnj :
                         (funct3 == 3'b001) ? FpOpSgnjn : FpOpSgnjx;
          end
          5'b00101: dec.fpu_op = (funct3 == 3'b000) ? FpOpMin : FpOpMax;
          5'b01000: begin
            // fcvt.s.d / fcvt.d.s: fmt field is the destination, rs2 the source format.
            dec.fpu_op = FpOpF2F;
            dec.use_rs = 3'b001;
            dec.fmt = (instr[21:20] == 2'b01) ? FpFmtD : FpFmtS;
            dec.dst_fmt = fmt;
            dec.unbox = flen64 && (instr[21:20] == 2'b00);
            dec.box_dest = flen64 && (fmt == FpFmtS);
            dec.int_unit = IntUnitConv;
          end
          5'b10100: begin
            dec.fpu_op = (funct3 == 3'b010) ? FpOpFeq : (funct3 == 3'b001) ? FpOpFlt : FpOpFle;
            dec.fp_dest = 1'b0;
            dec.box_dest = 1'b0;
          end
          5'b11100: begin
            dec.use_rs = 3'b001;
            dec.fp_dest = 1'b0;
            dec.box_dest = 1'b0;
            if (funct3 == 3'b001) begin
              dec.fpu_op = FpOpClass;
            end else begin
              dec.kind = KindMvXW;
              dec.unbox = 1'b0;
            end
          end
          5'b11000: begin
            dec.fpu_op = FpOpF2I;
            dec.use_rs = 3'b001;
            dec.fp_dest = 1'b0;
            dec.box_dest = 1'b0;
            dec.int_unsigned = instr[20];
            dec.int_unit = IntUnitConv;
          end
          5'b11010: begin
            dec.fpu_op = FpOpI2F;
            dec.use_rs = 3'b000;
            dec.op0_int = 1'b1;
            dec.int_unsigned = instr[20];
            dec.unbox = 1'b0;
          end
          5'b11110: begin
            // fmv.w.x: sign injection of the integer bits with themselves keeps every bit.
            dec.fpu_op = FpOpSgnj;
            dec.fmt = FpFmtS;
            dec.dst_fmt = FpFmtS;
            dec.use_rs = 3'b000;
            dec.op0_int = 1'b1;
            dec.op1_int = 1'b1;
            dec.unbox = 1'b0;
            dec.box_dest = flen64;
          end
          default: begin
            dec.kind = KindNone;
            dec.use_rs = 3'b000;
            dec.fp_dest = 1'b0;
          end
        endcase
      end
      OpcCustom2: begin
        // 2xFP32 fused multiply-add, bits [26:25] select the form.
        dec.kind = KindFpu;
        dec.use_rs = 3'b111;
        dec.fp_dest = 1'b1;
        dec.fmt = FpFmtVs;
        dec.dst_fmt = FpFmtVs;
        dec.unbox = 1'b0;
        dec.box_dest = 1'b0;
        unique case (fmt_field)
          2'b00: dec.fpu_op = FpOpFmadd;
          2'b01: dec.fpu_op = FpOpFmsub;
          2'b10: dec.fpu_op = FpOpFnmsub;
          default: dec.fpu_op = FpOpFnmadd;
        endcase
      end
      OpcCustom3: begin
        // 2xFP32 two-operand group (the core has checked the encoding).
        dec.kind = KindFpu;
        dec.use_rs = 3'b011;
        dec.fp_dest = 1'b1;
        dec.fmt = FpFmtVs;
        dec.dst_fmt = FpFmtVs;
        dec.unbox = 1'b0;
        dec.box_dest = 1'b0;
        unique case (funct5)
          5'b00000: dec.fpu_op = FpOpAdd;
          5'b00001: dec.fpu_op = FpOpSub;
          5'b00010: dec.fpu_op = FpOpMul;
          5'b00011: dec.fpu_op = FpOpDiv;
          5'b01011: begin
            dec.fpu_op = FpOpSqrt;
            dec.use_rs = 3'b001;
          end
          5'b00100: begin
            dec.fpu_op = (funct3 == 3'b000) ? FpOpSgnj :
                         (funct3 == 3'b001) ? FpOpSgnjn : FpOpSgnjx;
          end
          5'b00101: dec.fpu_op = (funct3 == 3'b000) ? FpOpMin : FpOpMax;
          SimdF5Pack: begin
            // Lane 0 from rs1, lane 1 from rs2, each an FP32 value (NaN-box checked).
            dec.fpu_op = FpOpSgnj;
            dec.lane = LanePack;
            dec.unbox = 1'b1;
          end
          SimdF5Sum: begin
            // FP32 sum of the two lanes of rs1, NaN-boxed.
            dec.fpu_op = FpOpAdd;
            dec.lane = LaneSum;
            dec.use_rs = 3'b001;
            dec.fmt = FpFmtS;
            dec.dst_fmt = FpFmtS;
            dec.box_dest = 1'b1;
          end
          default: begin
            dec.kind = KindNone;
            dec.use_rs = 3'b000;
            dec.fp_dest = 1'b0;
          end
        endcase
      end
      OpcSystem: begin
        dec.kind = KindCsr;
        dec.unbox = 1'b0;
        dec.box_dest = 1'b0;
      end
      default: begin
        dec.kind = KindNone;
        dec.unbox = 1'b0;
        dec.box_dest = 1'b0;
      end
    endcase
    return dec;
  endfunction

  // Operand fields that FREP staggering may change (bit 0 rd, 1 rs1, 2 rs2, 3 rs3): those
  // naming a register. rd and rs1 in OP-FP, custom-3 and the R4 formats (MADD, MSUB, NMSUB,
  // NMADD, custom-2); rs2 in the R4 formats, in OP-FP with funct5 bit 3 clear (set in fsqrt,
  // fcvt, fclass and fmv, where rs2 is a function field) and in custom-3 other than vfsqrt.s
  // and vfsum.s; rs3 in the R4 formats. Other opcodes (never in a loop body): none.
  function automatic logic [3:0] stagger_fields(logic [6:0] opcode, logic [4:0] funct5);
    logic [3:0] fields;
    unique case (opcode)
      OpcMadd, OpcMsub, OpcNmsub, OpcNmadd, OpcCustom2: fields = 4'b1111;
      OpcOpFp: fields = {1'b0, !funct5[3], 2'b11};
      OpcCustom3: fields = {1'b0, (funct5 != SimdF5Sqrt) && (funct5 != SimdF5Sum), 2'b11};
      default: fields = 4'b0000;
    endcase
    return fields;
  endfunction

  // Applies FREP register staggering to the fields selected by smsk that name a register.
  function automatic logic [31:0] stagger(logic [31:0] instr, logic [3:0] smsk, logic [2:0] offset);
    logic [31:0] result;
    logic [ 3:0] sel;
    result = instr;
    sel = smsk & stagger_fields(instr[6:0], instr[31:27]);
    if (sel[0]) result[11:7] = instr[11:7] + 5'(offset);
    if (sel[1]) result[19:15] = instr[19:15] + 5'(offset);
    if (sel[2]) result[24:20] = instr[24:20] + 5'(offset);
    if (sel[3]) result[31:27] = instr[31:27] + 5'(offset);
    return result;
  endfunction

endpackage
