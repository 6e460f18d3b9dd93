// nj_fpu_tb_vec: one FPU operation of the bench with its expected result and flags (from
// softfloatpy, through gen_vectors.py), and what the FPU chapter says each operation reads:
// which operands, and which of their bits. Every bit an operation does not read is filled
// with random data when the request is built, so a design that reads it fails.
class nj_fpu_tb_vec;
  nj_fp_pkg::nj_fpu_op_e op;
  nj_fp_pkg::nj_fp_fmt_e fmt;
  nj_fp_pkg::nj_fp_fmt_e dst_fmt;
  logic                  int_unsigned;
  nj_fp_pkg::nj_fp_rm_e  rm;
  logic           [63:0] operand  [3];
  logic           [63:0] result;
  logic           [ 4:0] flags;
  bit                    special;  // division or square root on special operands only
  string                 src;  // vector file and line, for messages
  int unsigned           line;
  int unsigned           latency;  // cycles from accept to result, set by the scoreboard

  // Operands the operation reads (op0, op1, op2 in that order).
  function automatic int unsigned num_operands();
    case (op)
      nj_fp_pkg::FpOpFmadd, nj_fp_pkg::FpOpFmsub, nj_fp_pkg::FpOpFnmsub,
      nj_fp_pkg::FpOpFnmadd:
      return 3;
      nj_fp_pkg::FpOpSqrt, nj_fp_pkg::FpOpClass, nj_fp_pkg::FpOpF2F, nj_fp_pkg::FpOpF2I,
      nj_fp_pkg::FpOpI2F:
      return 1;
      default: return 2;
    endcase
  endfunction

  // Bits of a read operand that carry its value: [31:0] for FP32 and for the integer of
  // I2F, all 64 bits for FP64 and 2xFP32.
  function automatic logic [63:0] operand_mask();
    if (op == nj_fp_pkg::FpOpI2F || fmt == nj_fp_pkg::FpFmtS) return 64'h0000_0000_ffff_ffff;
    return '1;
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic nj_fp_pkg::nj_fpu_req_t make_req(logic [7:0] tag, bit fill);
    nj_fp_pkg::nj_fpu_req_t req;
    logic [63:0] mask;
    mask = operand_mask();
    req.op = op;
    req.fmt = fmt;
    req.rm = rm;
    req.tag = tag;
    // dst_fmt is read by F2F only, int_unsigned by F2I and I2F only
    req.dst_fmt = dst_fmt;
    if (fill && op != nj_fp_pkg::FpOpF2F)
      req.dst_fmt = nj_fp_pkg::nj_fp_fmt_e'($urandom_range(0, 2));
    req.int_unsigned = int_unsigned;
    if (fill && op != nj_fp_pkg::FpOpF2I && op != nj_fp_pkg::FpOpI2F) begin
      req.int_unsigned = 1'($urandom_range(0, 1));
    end
    for (int i = 0; i < 3; i++) begin
      logic [63:0] junk;
      junk = fill ? rand64() : '0;
      if (i < int'(num_operands())) begin
        req.operands[i] = (operand[i] & mask) | (junk & ~mask);
      end else begin
        req.operands[i] = junk;
      end
    end
    return req;
  endfunction

  function automatic string fmt_name(nj_fp_pkg::nj_fp_fmt_e f);
    case (f)
      nj_fp_pkg::FpFmtS: return "s";
      nj_fp_pkg::FpFmtD: return "d";
      default: return "vs";
    endcase
  endfunction

  function automatic string op_name();
    string n;
    n = op.name();
    return n.substr(4, n.len() - 1).tolower();
  endfunction

  function automatic bit rounds();
    case (op)
      nj_fp_pkg::FpOpSgnj, nj_fp_pkg::FpOpSgnjn, nj_fp_pkg::FpOpSgnjx, nj_fp_pkg::FpOpMin,
      nj_fp_pkg::FpOpMax, nj_fp_pkg::FpOpFeq, nj_fp_pkg::FpOpFlt, nj_fp_pkg::FpOpFle,
      nj_fp_pkg::FpOpClass:
      return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  function automatic string rm_name();
    string n;
    n = rm.name();
    return n.substr(4, n.len() - 1).tolower();
  endfunction

  // Operation and format, e.g. "fmadd.d", "f2i.s.u", "f2f.d.s".
  function automatic string kind_name();
    string n;
    n = {op_name(), ".", fmt_name(fmt)};
    if (op == nj_fp_pkg::FpOpF2F) n = {n, ".", fmt_name(dst_fmt)};
    if ((op == nj_fp_pkg::FpOpF2I || op == nj_fp_pkg::FpOpI2F) && int_unsigned) n = {n, ".u"};
    return n;
  endfunction

  // Group for the latency table: the unit, the format and, for division and square root,
  // whether the operands skip the iterations.
  function automatic string lat_class();
    case (op)
      nj_fp_pkg::FpOpDiv, nj_fp_pkg::FpOpSqrt:
      return special ? {op_name(), "_special"} : {op_name(), "_", fmt_name(fmt)};
      nj_fp_pkg::FpOpF2F: return {"f2f_", fmt_name(fmt), "2", fmt_name(dst_fmt)};
      nj_fp_pkg::FpOpF2I, nj_fp_pkg::FpOpI2F: return {"conv_", fmt_name(fmt)};
      nj_fp_pkg::FpOpFmadd, nj_fp_pkg::FpOpFmsub, nj_fp_pkg::FpOpFnmsub,
      nj_fp_pkg::FpOpFnmadd, nj_fp_pkg::FpOpAdd, nj_fp_pkg::FpOpSub, nj_fp_pkg::FpOpMul:
      return {"fma_", fmt_name(fmt)};
      default: return {"noncomp_", fmt_name(fmt)};
    endcase
  endfunction

  function automatic bit is_fma();
    return op <= nj_fp_pkg::FpOpMul;
  endfunction

  function automatic bit is_divsqrt();
    return op == nj_fp_pkg::FpOpDiv || op == nj_fp_pkg::FpOpSqrt;
  endfunction

  // The format needs the FP64 datapaths (absent when Cfg.Flen == 32).
  function automatic bit needs_flen64();
    return fmt != nj_fp_pkg::FpFmtS || (op == nj_fp_pkg::FpOpF2F && dst_fmt != nj_fp_pkg::FpFmtS);
  endfunction

  function automatic string describe();
    return $sformatf(
        "%s:%0d %s %s op0=%016h op1=%016h op2=%016h",
        src,
        line,
        kind_name(),
        rm_name(),
        operand[0],
        operand[1],
        operand[2]
    );
  endfunction
endclass
