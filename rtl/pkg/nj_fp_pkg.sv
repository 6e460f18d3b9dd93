// nj_fp_pkg: floating-point formats, rounding modes, exception flags and the interface
// between the FP subsystem and the FPU.
//
// The FPU sees operands already unboxed by the FP subsystem: FP32 values sit in bits
// [31:0], 2xFP32 SIMD values in [63:32] (lane 1) and [31:0] (lane 0). FP32 results come
// back in [31:0] (upper bits zero) and the FP subsystem NaN-boxes them on write-back.
// Integer operands (conversion to FP) sit in [31:0]; integer results (compare, classify,
// conversion to integer) come back in [31:0], sign-extended to 64 bits where the RISC-V
// instruction writes a sign-extended XLEN value.
package nj_fp_pkg;

  localparam int unsigned FpuTagWidth = 8;
  localparam int unsigned FpWidthMax = 64;

  typedef enum logic [1:0] {
    FpFmtS  = 2'd0,  // FP32
    FpFmtD  = 2'd1,  // FP64
    FpFmtVs = 2'd2   // 2xFP32 SIMD, lanes independent
  } nj_fp_fmt_e;

  // RISC-V rounding-mode encoding; FpRmDyn never reaches the FPU (the FP subsystem
  // resolves it from frm, and an invalid mode is an illegal instruction in the core).
  typedef enum logic [2:0] {
    FpRmRne = 3'd0,
    FpRmRtz = 3'd1,
    FpRmRdn = 3'd2,
    FpRmRup = 3'd3,
    FpRmRmm = 3'd4,
    FpRmDyn = 3'd7
  } nj_fp_rm_e;

  // fflags bit positions (RISC-V fcsr order).
  localparam int unsigned FlagNx = 0;
  localparam int unsigned FlagUf = 1;
  localparam int unsigned FlagOf = 2;
  localparam int unsigned FlagDz = 3;
  localparam int unsigned FlagNv = 4;

  typedef logic [4:0] nj_fp_flags_t;

  // FPU operations. The FPU routes each to one of its units: FMA (Fmadd to Mul), the
  // non-computational unit (sign injection, min/max, compare, classify), the conversion
  // unit (F2F, F2I, I2F) and the iterative divide/square-root unit (Div, Sqrt).
  typedef enum logic [4:0] {
    FpOpFmadd  = 5'd0,   // op0 * op1 + op2
    FpOpFmsub  = 5'd1,   // op0 * op1 - op2
    FpOpFnmsub = 5'd2,   // -(op0 * op1) + op2
    FpOpFnmadd = 5'd3,   // -(op0 * op1) - op2
    FpOpAdd    = 5'd4,   // op0 + op1
    FpOpSub    = 5'd5,   // op0 - op1
    FpOpMul    = 5'd6,   // op0 * op1
    FpOpDiv    = 5'd7,   // op0 / op1
    FpOpSqrt   = 5'd8,   // sqrt(op0)
    FpOpSgnj   = 5'd9,
    FpOpSgnjn  = 5'd10,
    FpOpSgnjx  = 5'd11,
    FpOpMin    = 5'd12,
    FpOpMax    = 5'd13,
    FpOpFeq    = 5'd14,  // integer result 0 or 1
    FpOpFlt    = 5'd15,
    FpOpFle    = 5'd16,
    FpOpClass  = 5'd17,  // integer result, the RISC-V 10-bit class mask
    FpOpF2F    = 5'd18,  // fmt to dst_fmt (FP32 <-> FP64)
    FpOpF2I    = 5'd19,  // fmt to 32-bit integer, int_unsigned selects the type
    FpOpI2F    = 5'd20   // 32-bit integer to fmt, int_unsigned selects the type
  } nj_fpu_op_e;

  typedef struct packed {
    nj_fpu_op_e op;
    nj_fp_fmt_e fmt;  // source format; also the result format except for F2F
    nj_fp_fmt_e dst_fmt;  // F2F only
    logic int_unsigned;  // F2I and I2F: unsigned integer
    nj_fp_rm_e rm;  // resolved rounding mode, never FpRmDyn
    logic [2:0][FpWidthMax-1:0] operands;  // op0, op1, op2
    logic [FpuTagWidth-1:0] tag;  // returned with the result, opaque to the FPU
  } nj_fpu_req_t;

  typedef struct packed {
    logic [FpWidthMax-1:0] result;
    nj_fp_flags_t flags;  // SIMD: OR of both lanes
    logic [FpuTagWidth-1:0] tag;
  } nj_fpu_rsp_t;

  // Fixed latencies (cycles from acceptance to result valid when the output is not
  // back-pressured).
  localparam int unsigned FmaLatency = 4;

  // Canonical NaNs.
  localparam logic [31:0] CanonNanS = 32'h7fc0_0000;
  localparam logic [63:0] CanonNanD = 64'h7ff8_0000_0000_0000;

endpackage
