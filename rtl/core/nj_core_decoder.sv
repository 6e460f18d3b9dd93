// nj_core_decoder: RV32IMA, Zicsr, F/D offload and custom-1 instruction decoder.
//
// Combinational, no state. Produces the decoded record of nj_core_pkg for the decode
// stage. Every decision that depends only on the instruction word and the configuration
// is made here (unknown and malformed encodings, CSR existence and read-only writes, static
// rounding modes 5 and 6, FP formats of the configuration, frep body length); decisions
// that depend on core state (mstatus.FS, the frm copy, the frep body window) are made in
// execute from the flags produced here.
module nj_core_decoder #(
    parameter nj_cfg_pkg::nj_cfg_t Cfg = nj_cfg_pkg::NjCfgEdgeMain
) (
    input  logic                      [31:0] instr_i,  // instruction word
    output nj_core_pkg::nj_core_dec_t        dec_o     // decoded record
);

  import nj_core_pkg::*;

  localparam bit HasDouble = (Cfg.Flen == 64);

  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  logic [4:0] funct5;
  logic [1:0] fp_fmt;
  logic [4:0] rd;
  logic [4:0] rs1;
  logic [4:0] rs2;
  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;
  logic fmt_ok;  // S, and D or packed S when Flen = 64
  logic fmt_scalar_ok;  // S, and D when Flen = 64
  logic rm_static_ok;  // rounding-mode field is 0..4 or 7
  logic csr_exists;
  logic csr_offloaded;

  assign opcode = instr_i[6:0];
  assign funct3 = instr_i[14:12];
  assign funct7 = instr_i[31:25];
  assign funct5 = instr_i[31:27];
  assign fp_fmt = instr_i[26:25];
  assign rd = instr_i[11:7];
  assign rs1 = instr_i[19:15];
  assign rs2 = instr_i[24:20];

  assign imm_i = {{20{instr_i[31]}}, instr_i[31:20]};
  assign imm_s = {{20{instr_i[31]}}, instr_i[31:25], instr_i[11:7]};
  assign imm_b = {{19{instr_i[31]}}, instr_i[31], instr_i[7], instr_i[30:25], instr_i[11:8], 1'b0};
  assign imm_u = {instr_i[31:12], 12'h000};
  assign imm_j = {
    {11{instr_i[31]}}, instr_i[31], instr_i[19:12], instr_i[20], instr_i[30:21], 1'b0
  };

  assign fmt_ok = (fp_fmt == 2'b00) || (HasDouble && ((fp_fmt == 2'b01) || (fp_fmt == 2'b11)));
  assign fmt_scalar_ok = (fp_fmt == 2'b00) || (HasDouble && (fp_fmt == 2'b01));
  assign rm_static_ok = (funct3 != 3'd5) && (funct3 != 3'd6);

  // CSR map: which addresses exist, and which of them the FP subsystem owns.
  assign csr_offloaded = csr_is_fp(instr_i[31:20]);
  assign csr_exists = csr_offloaded || csr_is_core(instr_i[31:20]);

  always_comb begin : proc_decode
    dec_o = '0;
    dec_o.fu = FuAlu;
    dec_o.alu_op = AluAdd;
    dec_o.op_a_sel = OpASelRs1;
    dec_o.amo = nj_pkg::TcdmAmoNone;
    dec_o.off_class = OffFpCompute;
    dec_o.mem_size = MemWord;
    dec_o.rs1 = rs1;
    dec_o.rs2 = rs2;
    dec_o.rd = rd;
    dec_o.funct3 = funct3;
    dec_o.csr_addr = instr_i[31:20];
    dec_o.frep_body_len = instr_i[24:20];
    dec_o.imm = imm_i;

    unique case (opcode)
      OpcLui: begin
        dec_o.op_a_sel = OpASelZero;
        dec_o.op_b_imm = 1'b1;
        dec_o.imm = imm_u;
        dec_o.rd_early = (rd != 5'd0);
      end
      OpcAuipc: begin
        dec_o.op_a_sel = OpASelPc;
        dec_o.op_b_imm = 1'b1;
        dec_o.imm = imm_u;
        dec_o.rd_early = (rd != 5'd0);
      end
      OpcJal: begin
        dec_o.fu = FuJal;
        dec_o.imm = imm_j;
        dec_o.rd_early = (rd != 5'd0);
      end
      OpcJalr: begin
        dec_o.fu = FuJalr;
        dec_o.op_b_imm = 1'b1;
        dec_o.rs1_used = 1'b1;
        dec_o.rd_early = (rd != 5'd0);
        dec_o.illegal = (funct3 != 3'b000);
      end
      OpcBranch: begin
        dec_o.fu = FuBranch;
        dec_o.imm = imm_b;
        dec_o.rs1_used = 1'b1;
        dec_o.rs2_used = 1'b1;
        dec_o.illegal = (funct3 == 3'b010) || (funct3 == 3'b011);
      end
      OpcLoad: begin
        dec_o.fu = FuLoad;
        dec_o.op_b_imm = 1'b1;
        dec_o.rs1_used = 1'b1;
        dec_o.rd_late = (rd != 5'd0);
        dec_o.mem_size = nj_core_mem_size_e'(funct3[1:0]);
        dec_o.mem_unsigned = funct3[2];
        dec_o.illegal = (funct3 == 3'b011) || (funct3 == 3'b110) || (funct3 == 3'b111);
      end
      OpcStore: begin
        dec_o.fu = FuStore;
        dec_o.op_b_imm = 1'b1;
        dec_o.imm = imm_s;
        dec_o.rs1_used = 1'b1;
        dec_o.rs2_used = 1'b1;
        dec_o.mem_size = nj_core_mem_size_e'(funct3[1:0]);
        dec_o.illegal = (funct3[2] == 1'b1) || (funct3[1:0] == 2'b11);
      end
      OpcOpImm: begin
        dec_o.op_b_imm = 1'b1;
        dec_o.rs1_used = 1'b1;
        dec_o.rd_early = (rd != 5'd0);
        unique case (funct3)
          3'b000: dec_o.alu_op = AluAdd;
          3'b010: dec_o.alu_op = AluSlt;
          3'b011: dec_o.alu_op = AluSltu;
          3'b100: dec_o.alu_op = AluXor;
          3'b110: dec_o.alu_op = AluOr;
          3'b111: dec_o.alu_op = AluAnd;
          3'b001: begin
            dec_o.alu_op = AluSll;
            dec_o.illegal = (funct7 != 7'b0000000);
          end
          default: begin  // 3'b101
            dec_o.alu_op = funct7[5] ? AluSra : AluSrl;
            dec_o.illegal = (funct7 != 7'b0000000) && (funct7 != 7'b0100000);
          end
        endcase
      end
      OpcOp: begin
        dec_o.rs1_used = 1'b1;
        dec_o.rs2_used = 1'b1;
        dec_o.rd_early = (rd != 5'd0);
        if (funct7 == 7'b0000001) begin
          dec_o.fu = funct3[2] ? FuDiv : FuMul;
          dec_o.rd_early = 1'b0;
          dec_o.rd_late = (rd != 5'd0);
        end else begin
          unique case (funct3)
            3'b000: dec_o.alu_op = funct7[5] ? AluSub : AluAdd;
            3'b001: dec_o.alu_op = AluSll;
            3'b010: dec_o.alu_op = AluSlt;
            3'b011: dec_o.alu_op = AluSltu;
            3'b100: dec_o.alu_op = AluXor;
            3'b101: dec_o.alu_op = funct7[5] ? AluSra : AluSrl;
            3'b110: dec_o.alu_op = AluOr;
            default: dec_o.alu_op = AluAnd;
          endcase
          dec_o.illegal = !((funct7 == 7'b0000000) ||
                            ((funct7 == 7'b0100000) && ((funct3 == 3'b000) || (funct3 == 3'b101))));
        end
      end
      OpcMiscMem: begin
        if (funct3 == 3'b000) begin
          dec_o.fu = FuFence;
        end else if (funct3 == 3'b001) begin
          dec_o.fu = FuFenceI;
        end else begin
          dec_o.illegal = 1'b1;
        end
      end
      OpcAmo: begin
        dec_o.fu = FuAmo;
        dec_o.rs1_used = 1'b1;
        dec_o.rs2_used = 1'b1;
        dec_o.rd_late = (rd != 5'd0);
        dec_o.imm = '0;
        dec_o.op_b_imm = 1'b1;
        dec_o.illegal = (funct3 != 3'b010);
        unique case (funct5)
          5'b00010: begin
            dec_o.amo = nj_pkg::TcdmAmoLr;
            dec_o.rs2_used = 1'b0;
            if (rs2 != 5'd0) dec_o.illegal = 1'b1;
          end
          5'b00011: dec_o.amo = nj_pkg::TcdmAmoSc;
          5'b00001: dec_o.amo = nj_pkg::TcdmAmoSwap;
          5'b00000: dec_o.amo = nj_pkg::TcdmAmoAdd;
          5'b00100: dec_o.amo = nj_pkg::TcdmAmoXor;
          5'b01100: dec_o.amo = nj_pkg::TcdmAmoAnd;
          5'b01000: dec_o.amo = nj_pkg::TcdmAmoOr;
          5'b10000: dec_o.amo = nj_pkg::TcdmAmoMin;
          5'b10100: dec_o.amo = nj_pkg::TcdmAmoMax;
          5'b11000: dec_o.amo = nj_pkg::TcdmAmoMinu;
          5'b11100: dec_o.amo = nj_pkg::TcdmAmoMaxu;
          default: dec_o.illegal = 1'b1;
        endcase
      end
      OpcSystem: begin
        if (funct3 == 3'b000) begin
          unique case (instr_i)
            32'h0000_0073: dec_o.fu = FuEcall;
            32'h0010_0073: dec_o.fu = FuEbreak;
            32'h3020_0073: dec_o.fu = FuMret;
            32'h1050_0073: dec_o.fu = FuWfi;
            default: dec_o.illegal = 1'b1;
          endcase
        end else if (funct3 == 3'b100) begin
          dec_o.illegal = 1'b1;
        end else begin
          dec_o.fu = csr_offloaded ? FuOffload : FuCsr;
          dec_o.off_class = OffCsr;
          dec_o.rs1_used = !funct3[2];
          dec_o.imm = {27'd0, rs1};
          dec_o.op_b_imm = funct3[2];
          dec_o.csr_write = (funct3[1:0] == 2'b01) || (rs1 != 5'd0);
          dec_o.csr_read_only_addr = (instr_i[31:30] == 2'b11);
          dec_o.illegal = !csr_exists || (dec_o.csr_write && dec_o.csr_read_only_addr);
          if (csr_offloaded) begin
            dec_o.rd_late = (rd != 5'd0);
            dec_o.off_int_result = (rd != 5'd0);
            dec_o.fs_needed = 1'b1;
            dec_o.frm_write = dec_o.csr_write && (instr_i[31:20] == CsrFrm);
            dec_o.fcsr_write = dec_o.csr_write && (instr_i[31:20] == CsrFcsr);
            dec_o.fs_dirty = dec_o.csr_write;
          end else begin
            dec_o.rd_early = (rd != 5'd0);
          end
        end
      end
      OpcLoadFp, OpcStoreFp: begin
        dec_o.fu = FuOffload;
        dec_o.off_class = (opcode == OpcLoadFp) ? OffFpLoad : OffFpStore;
        dec_o.op_b_imm = 1'b1;
        dec_o.imm = (opcode == OpcLoadFp) ? imm_i : imm_s;
        dec_o.rs1_used = 1'b1;
        dec_o.fs_needed = 1'b1;
        dec_o.fs_dirty = (opcode == OpcLoadFp);
        dec_o.mem_size = (funct3 == 3'b011) ? MemDouble : MemWord;
        dec_o.illegal = !((funct3 == 3'b010) || (HasDouble && (funct3 == 3'b011)));
      end
      OpcMadd, OpcMsub, OpcNmsub, OpcNmadd: begin
        dec_o.fu = FuOffload;
        dec_o.off_class = OffFpCompute;
        dec_o.fs_needed = 1'b1;
        dec_o.fs_dirty = 1'b1;
        dec_o.rm_used = 1'b1;
        dec_o.frep_body_ok = 1'b1;
        dec_o.illegal = !fmt_ok || !rm_static_ok;
      end
      OpcOpFp: begin
        dec_o.fu = FuOffload;
        dec_o.off_class = OffFpCompute;
        dec_o.fs_needed = 1'b1;
        dec_o.fs_dirty = 1'b1;
        dec_o.frep_body_ok = 1'b1;
        unique case (funct5)
          5'b00000, 5'b00001, 5'b00010, 5'b00011: begin  // fadd, fsub, fmul, fdiv
            dec_o.rm_used = 1'b1;
            dec_o.illegal = !fmt_ok || !rm_static_ok;
          end
          5'b01011: begin  // fsqrt
            dec_o.rm_used = 1'b1;
            dec_o.illegal = !fmt_ok || !rm_static_ok || (rs2 != 5'd0);
          end
          5'b00100: begin  // fsgnj, fsgnjn, fsgnjx
            dec_o.illegal = !fmt_ok || (funct3 > 3'd2);
          end
          5'b00101: begin  // fmin, fmax
            dec_o.illegal = !fmt_ok || (funct3 > 3'd1);
          end
          5'b01000: begin  // fcvt.s.d, fcvt.d.s
            dec_o.rm_used = 1'b1;
            dec_o.illegal = !HasDouble || !rm_static_ok ||
                            !(((fp_fmt == 2'b00) && (rs2 == 5'd1)) ||
                              ((fp_fmt == 2'b01) && (rs2 == 5'd0)));
          end
          5'b10100: begin  // feq, flt, fle
            dec_o.frep_body_ok = 1'b0;
            dec_o.rd_late = (rd != 5'd0);
            dec_o.off_int_result = (rd != 5'd0);
            dec_o.illegal = !fmt_scalar_ok || (funct3 > 3'd2);
          end
          5'b11000: begin  // fcvt.w.fmt, fcvt.wu.fmt
            dec_o.frep_body_ok = 1'b0;
            dec_o.rm_used = 1'b1;
            dec_o.rd_late = (rd != 5'd0);
            dec_o.off_int_result = (rd != 5'd0);
            dec_o.illegal = !fmt_scalar_ok || !rm_static_ok || (rs2 > 5'd1);
          end
          5'b11010: begin  // fcvt.fmt.w, fcvt.fmt.wu
            dec_o.frep_body_ok = 1'b0;
            dec_o.rm_used = 1'b1;
            dec_o.rs1_used = 1'b1;
            dec_o.illegal = !fmt_scalar_ok || !rm_static_ok || (rs2 > 5'd1);
          end
          5'b11100: begin  // fmv.x.w (funct3 0), fclass (funct3 1)
            dec_o.frep_body_ok = 1'b0;
            dec_o.rd_late = (rd != 5'd0);
            dec_o.off_int_result = (rd != 5'd0);
            dec_o.illegal = (rs2 != 5'd0) ||
                            !(((funct3 == 3'd0) && (fp_fmt == 2'b00)) ||
                              ((funct3 == 3'd1) && fmt_scalar_ok));
          end
          5'b11110: begin  // fmv.w.x
            dec_o.frep_body_ok = 1'b0;
            dec_o.rs1_used = 1'b1;
            dec_o.illegal = (rs2 != 5'd0) || (funct3 != 3'd0) || (fp_fmt != 2'b00);
          end
          default: dec_o.illegal = 1'b1;
        endcase
        // The packed-single format exists for the computational group only.
        if ((fp_fmt == 2'b11) && !((funct5 <= 5'b00101) || (funct5 == 5'b01011))) begin
          dec_o.illegal = 1'b1;
        end
      end
      OpcCustom1: begin
        unique case (funct3)
          Cust1Scfgr: begin
            dec_o.fu = FuScfg;
            dec_o.scfg_read = 1'b1;
            dec_o.rs2_used = 1'b1;
            dec_o.rd_late = (rd != 5'd0);
            dec_o.illegal = (funct7 != 7'd0) || (rs1 != 5'd0);
          end
          Cust1Scfgw: begin
            dec_o.fu = FuScfg;
            dec_o.rs1_used = 1'b1;
            dec_o.rs2_used = 1'b1;
            dec_o.illegal = (funct7 != 7'd0) || (rd != 5'd0);
          end
          Cust1FrepO, Cust1FrepI: begin
            dec_o.fu = FuOffload;
            dec_o.off_class = OffFrep;
            dec_o.rs1_used = 1'b1;
            dec_o.fs_needed = 1'b1;
            dec_o.fs_dirty = 1'b1;
            dec_o.illegal = (rd != 5'd0) || ({27'd0, rs2} >= Cfg.RepBufEntries);
          end
          default: dec_o.illegal = 1'b1;
        endcase
      end
      default: begin
        dec_o.illegal = 1'b1;
      end
    endcase

    // An illegal instruction has no effect before it traps in execute.
    if (dec_o.illegal) begin
      dec_o.rd_early = 1'b0;
      dec_o.rd_late = 1'b0;
      dec_o.off_int_result = 1'b0;
    end
  end

endmodule
