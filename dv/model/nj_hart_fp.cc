// FP side of a hart: F and D instructions, FP CSRs (fflags, frm, fcsr), nj_ssr and
// nj_fpstat, stream semantics on ft0 .. ft<NumStreams-1>, frep (outer and inner
// repetition with register staggering) and the 2xFP32 SIMD instructions of custom-2 and
// custom-3 (FLEN 64 only; lane 0 in bits [31:0], lane 1 in [63:32], flags OR-ed).
//
// Arithmetic: Berkeley SoftFloat 3, RISC-V specialization (canonical NaN, saturating
// conversions, RISC-V fmin/fmax), linked from the build inside Spike's Python package.
// Rounding-mode and flag encodings of SoftFloat equal the RISC-V ones. NaN-boxing of FP32
// values in 64-bit registers is done here.
//
// frep in the model: the body is executed as it arrives in program order (repetition 0);
// in outer mode the remaining repetitions replay the captured body after its last
// instruction, in inner mode each instruction is repeated before the next arrives. Each
// executed repetition produces one FP issue record with the staggered register fields. An
// FP abort while the body is being offloaded discards the rest of it: the remaining body
// instructions stay in the core's window (an illegal one traps) and execute nothing.
#include <softfloat.h>

#include "nj_model.h"

namespace nj {

namespace {

constexpr uint32_t kIllegal = 2;
constexpr uint32_t kLoadMisaligned = 4;
constexpr uint32_t kLoadFault = 5;
constexpr uint32_t kStoreMisaligned = 6;
constexpr uint32_t kStoreFault = 7;

inline uint32_t bits(uint32_t v, unsigned hi, unsigned lo) {
  return (v >> lo) & ((1u << (hi - lo + 1)) - 1u);
}

inline float32_t f32(uint32_t v) {
  float32_t r;
  r.v = v;
  return r;
}
inline float64_t f64(uint64_t v) {
  float64_t r;
  r.v = v;
  return r;
}

// Instruction classes of OP-FP by funct7 (format bit cleared).
enum FpOp : uint32_t {
  kFadd = 0x00,
  kFsub = 0x04,
  kFmul = 0x08,
  kFdiv = 0x0c,
  kFsgnj = 0x10,
  kFminmax = 0x14,
  kFcvtFF = 0x20,
  kFsqrt = 0x2c,
  kFcmp = 0x50,
  kFcvtIF = 0x60,  // FP to integer
  kFcvtFI = 0x68,  // integer to FP
  kFmvXF = 0x70,  // fmv.x.w, fclass
  kFmvFX = 0x78,
};

// custom-3 funct7 values (2xFP32 SIMD, ISA chapter).
enum SimdOp : uint32_t {
  kVadd = 0x00,
  kVsub = 0x04,
  kVmul = 0x08,
  kVdiv = 0x0c,
  kVsgnj = 0x10,
  kVminmax = 0x14,
  kVsqrt = 0x2c,
  kVpack = 0x30,
  kVsum = 0x34,
};

constexpr uint32_t kOpcSimdFma = 0x5b;  // custom-2
constexpr uint32_t kOpcSimd = 0x7b;  // custom-3

bool has_rm(uint32_t insn) {
  const uint32_t opc = insn & 0x7f;
  if (opc == 0x43 || opc == 0x47 || opc == 0x4b || opc == 0x4f) return true;
  if (opc == kOpcSimdFma) return true;
  if (opc == kOpcSimd) {
    const uint32_t f7 = bits(insn, 31, 25);
    return f7 == kVadd || f7 == kVsub || f7 == kVmul || f7 == kVdiv || f7 == kVsqrt ||
           f7 == kVsum;
  }
  if (opc != 0x53) return false;
  const uint32_t f7 = bits(insn, 31, 25) & ~1u;
  return f7 == kFadd || f7 == kFsub || f7 == kFmul || f7 == kFdiv || f7 == kFsqrt ||
         f7 == kFcvtFF || f7 == kFcvtIF || f7 == kFcvtFI;
}

// Which fields of an FP instruction name FP registers: bit 0 rd, 1 rs1, 2 rs2, 3 rs3.
unsigned fp_fields(uint32_t insn) {
  const uint32_t opc = insn & 0x7f;
  if (opc == 0x07) return 1u;
  if (opc == 0x27) return 4u;
  if (opc == 0x43 || opc == 0x47 || opc == 0x4b || opc == 0x4f) return 0xfu;
  if (opc == kOpcSimdFma) return 0xfu;
  if (opc == kOpcSimd) {
    const uint32_t v7 = bits(insn, 31, 25);
    return (v7 == kVsqrt || v7 == kVsum) ? 3u : 7u;
  }
  const uint32_t f7 = bits(insn, 31, 25) & ~1u;
  switch (f7) {
    case kFadd: case kFsub: case kFmul: case kFdiv: case kFsgnj: case kFminmax: return 7u;
    case kFsqrt: case kFcvtFF: return 3u;
    case kFcmp: return 6u;
    case kFcvtIF: case kFmvXF: return 2u;
    case kFcvtFI: case kFmvFX: return 1u;
    default: return 0u;
  }
}

// frep register staggering of one body instruction in a repetition with stagger offset k:
// each field selected by smsk (bit 0 rd, 1 rs1, 2 rs2, 3 rs3) that names a register in
// this instruction gets k added modulo 32. Every body instruction names FP registers only.
uint32_t stagger(uint32_t insn, unsigned smsk, unsigned k) {
  static const unsigned kLo[4] = {7, 15, 20, 27};
  const unsigned sel = smsk & fp_fields(insn);
  uint32_t w = insn;
  for (unsigned f = 0; f < 4; f++) {
    if (sel & (1u << f)) {
      const unsigned lo = kLo[f];
      w = (w & ~(31u << lo)) | (((bits(w, lo + 4, lo) + k) & 31u) << lo);
    }
  }
  return w;
}

}  // namespace

uint32_t Hart::unbox_s(uint64_t v) const {
  if (cl_.cfg().flen == 64 && (v >> 32) != 0xffffffffu) return 0x7fc00000u;
  return static_cast<uint32_t>(v);
}

uint64_t Hart::box_s(uint32_t v) const { return 0xffffffff00000000ull | v; }

bool Hart::is_frep_body_legal(uint32_t insn) const {
  const uint32_t opc = insn & 0x7f;
  if (opc == 0x43 || opc == 0x47 || opc == 0x4b || opc == 0x4f) return true;
  if (opc == kOpcSimdFma || opc == kOpcSimd) return true;
  if (opc != 0x53) return false;
  const uint32_t f7 = bits(insn, 31, 25) & ~1u;
  return !(f7 == kFcmp || f7 == kFcvtIF || f7 == kFmvXF);
}

void Hart::discard_streams() {
  const unsigned esize = cl_.cfg().flen / 8;
  for (auto &s : streams_) {
    std::vector<uint32_t> addrs;
    s->lookahead(cl_.cfg().stream_rd_credits, addrs);
    for (uint32_t a : addrs) {
      if (cl_.mem().in_tcdm(a, esize)) cl_.mem().check_read(a, esize, Src::Stream);
    }
    s->discard();
  }
}

// Destinations of failed FP loads: the abort (CAUSE 3) is taken in the cycle after the
// error response, and instructions that issued before it complete. An instruction that
// reads or writes a failed load's destination cannot issue before that cycle (RAW or WAW
// on its pending bit), so it is in S0 at the abort and is discarded, with everything queued
// behind it: in the model, every FP instruction up to the end of the abort's window (a
// fence or wfi, which wait for the FP subsystem, or an FP instruction with an integer
// result, see fp_abort_settle). Independent instructions between the load and that first
// user are taken to have issued before the abort.
void Hart::fp_load_error(unsigned rd) {
  fp_bus_err_ = true;
  fp_load_err_regs_ |= 1u << (rd & 31u);
}

void Hart::fp_abort_apply() {
  fpstat_ = 0x2u | (3u << 2);
  fp_aborted_ = true;  // a repetition being executed stops
  fp_load_err_regs_ = 0;
  frep_abort();
  discard_streams();
}

void Hart::frep_abort() {
  if (frep_.active && frep_.body.size() < frep_.blen) {
    frep_.discard = true;
  } else {
    frep_ = Frep();
  }
}

void Hart::fp_abort_settle() {
  if (fp_load_err_regs_ != 0) fp_abort_apply();
  fp_discarding_ = false;
}

bool Hart::fp_discarded(uint32_t insn) {
  if (fp_discarding_) return true;
  if (fp_load_err_regs_ == 0) return false;
  // FP register fields (an FP load's rd: WAW; an FP store's rs2).
  const unsigned fields = fp_fields(insn);
  static const unsigned kLsb[4] = {7, 15, 20, 27};
  bool uses = false;
  for (unsigned k = 0; k < 4; k++) {
    if (!((fields >> k) & 1u)) continue;
    const unsigned r = bits(insn, kLsb[k] + 4, kLsb[k]);  // FP register fields only
    if ((ssr_ & 1u) && r < streams_.size()) continue;  // a stream, not the register
    if ((fp_load_err_regs_ >> r) & 1u) uses = true;
  }
  if (!uses) return false;
  fp_abort_apply();
  fp_discarding_ = true;
  return true;
}

// Reads FP source register r; a stream register with stream semantics on pops one element.
uint64_t Hart::fp_src(unsigned r, bool &err) {
  if ((ssr_ & 1u) && r < streams_.size()) {
    Stream &s = *streams_[r];
    Stream::Elem e;
    if (!s.next_elem(cl_.mem(), e) || e.write) {
      err = true;
      return 0;
    }
    stream_accesses++;
    const unsigned esize = cl_.cfg().flen / 8;
    if (e.err || (e.first && cl_.mem().check_read(e.addr, esize, Src::Stream) ==
                                 Ecc::Uncorrectable)) {
      // Error element or uncorrectable element: the consuming instruction does not execute
      // (abort).
      err = true;
      s.advance();
      return 0;
    }
    if (e.first) {
      uint64_t v = cl_.mem().read_tcdm(e.addr, esize);
      if (esize == 4) v = box_s(static_cast<uint32_t>(v));
      s.read_buffer = v;
    }
    s.advance();
    return s.read_buffer;
  }
  return f_[r];
}

// Writes FP destination r; a stream register with stream semantics on pushes one element.
void Hart::fp_dst(unsigned r, uint64_t v, Step &st) {
  fp_dirty();
  if ((ssr_ & 1u) && r < streams_.size()) {
    Stream &s = *streams_[r];
    Stream::Elem e;
    if (s.next_elem(cl_.mem(), e) && e.write) {
      stream_accesses++;
      const unsigned esize = cl_.cfg().flen / 8;
      // An error element writes nothing (ERROR; a scatter error element also raises the FP
      // subsystem's sticky bus error, as does an error response to the write).
      if (e.err || !cl_.mem().write_tcdm(e.addr, esize, v, Src::Stream)) {
        s.note_write_error();
        if (!e.err || e.scatter_err) fp_bus_err_ = true;
      }
      if (!e.err) unfenced_stream_words_.insert(e.addr >> 3);
      s.advance();
    }
    return;
  }
  f_[r] = v;
  st.fp_wb.push_back(FpWrite{r, v});
}

bool Hart::fp_legal(uint32_t insn, int &rm) {
  if (!fp_enabled()) return false;
  const uint32_t opc = insn & 0x7f;
  const bool dbl = (opc == 0x07 || opc == 0x27) ? bits(insn, 14, 12) == 3
                                                  : (bits(insn, 26, 25) == 1);
  if (cl_.cfg().flen == 32 && dbl && opc != 0x53) return false;
  if (opc == 0x53) {
    const uint32_t fmt = bits(insn, 26, 25);
    if (fmt > 1 || (fmt == 1 && cl_.cfg().flen == 32)) return false;
    // fcvt.s.d carries D in rs2, its fmt field says S.
    if ((bits(insn, 31, 25) & ~1u) == kFcvtFF && cl_.cfg().flen == 32) return false;
  }
  if ((opc == 0x43 || opc == 0x47 || opc == 0x4b || opc == 0x4f) && bits(insn, 26, 25) > 1) {
    return false;
  }
  if (opc == kOpcSimdFma || opc == kOpcSimd) {
    if (cl_.cfg().flen != 64) return false;
    if (opc == kOpcSimd) {
      const uint32_t v7 = bits(insn, 31, 25);
      const uint32_t f3 = bits(insn, 14, 12);
      switch (v7) {
        case kVadd: case kVsub: case kVmul: case kVdiv: break;
        case kVsqrt: case kVsum: if (bits(insn, 24, 20) != 0) return false; break;
        case kVsgnj: if (f3 > 2) return false; break;
        case kVminmax: if (f3 > 1) return false; break;
        case kVpack: if (f3 != 0) return false; break;
        default: return false;
      }
    }
  }
  rm = static_cast<int>(bits(insn, 14, 12));
  if (has_rm(insn)) {
    if (rm == 5 || rm == 6) return false;
    if (rm == 7) {
      if (frm_ >= 5) return false;
      rm = static_cast<int>(frm_);
    }
  }
  return true;
}

void Hart::exec_fp(uint32_t insn, Step &st) {
  const uint32_t opc = insn & 0x7f;
  st.offloaded = true;
  // FP CSRs and the offloaded custom CSRs.
  if (opc == 0x73) {
    if (!fp_enabled()) {
      trap(kIllegal, insn, st);
      return;
    }
    fp_abort_settle();
    const uint32_t csr = insn >> 20;
    const unsigned rs1 = bits(insn, 19, 15);
    const uint32_t f3 = bits(insn, 14, 12);
    const uint32_t src = (f3 >= 5) ? rs1 : x_[rs1];
    const bool writes = ((f3 & 3u) == 1) || rs1 != 0;
    uint32_t old = 0;
    switch (csr) {
      case 0x001: old = fflags_; break;
      case 0x002: old = frm_; break;
      case 0x003: old = (frm_ << 5) | fflags_; break;
      case 0x7c0: old = ssr_; break;
      default: old = fpstat_ & ~1u; break;
    }
    uint32_t nv = old;
    if ((f3 & 3u) == 1) nv = src;
    if ((f3 & 3u) == 2) nv = old | src;
    if ((f3 & 3u) == 3) nv = old & ~src;
    if (writes) {
      switch (csr) {
        case 0x001: fflags_ = nv & 0x1f; break;
        case 0x002: frm_ = nv & 7u; break;
        case 0x003: fflags_ = nv & 0x1f; frm_ = (nv >> 5) & 7u; break;
        case 0x7c0:
          // Disabling stream semantics cancels every job (stream chapter).
          if ((ssr_ & 1u) && !(nv & 1u)) {
            discard_streams();
          }
          ssr_ = nv & 1u;
          break;
        default:
          if (nv & 1u) {
            const uint32_t cause = (nv >> 2) & 7u;
            fpstat_ = 0x2u | ((cause ? cause : 1u) << 2);
            frep_ = Frep();
            discard_streams();
          } else {
            // Only ABORTED is written; CAUSE keeps the last abort's cause.
            fpstat_ = (fpstat_ & 0x1cu) | (nv & 0x2u);
          }
          // A write with bit 1 = 0 clears the sticky bus error.
          if (!(nv & 0x2u)) fp_bus_err_ = false;
          break;
      }
      if (csr != 0x7c1) fp_dirty();
    }
    write_rd(bits(insn, 11, 7), old, st);
    pc_ += 4;
    return;
  }
  int rm = 0;
  // frep.o / frep.i
  if (opc == 0x2b) {
    const unsigned blen = bits(insn, 24, 20) + 1;
    if (!fp_enabled() || bits(insn, 11, 7) != 0 || blen > cl_.cfg().rep_buf_entries) {
      trap(kIllegal, insn, st);
      return;
    }
    frep_ = Frep();
    frep_.active = true;
    frep_.inner = bits(insn, 12, 12) != 0;
    frep_.count = static_cast<uint64_t>(x_[bits(insn, 19, 15)]) + 1;
    frep_.blen = blen;
    frep_.smsk = bits(insn, 28, 25);
    frep_.scnt = bits(insn, 31, 29) + 1;
    pc_ += 4;
    return;
  }
  if (!fp_legal(insn, rm)) {
    trap(kIllegal, insn, st);
    return;
  }
  // FP loads and stores: address checked here (TCDM only), then offloaded.
  if (opc == 0x07 || opc == 0x27) {
    const bool is_store = opc == 0x27;
    const uint32_t f3 = bits(insn, 14, 12);
    if (f3 != 2 && f3 != 3) {
      trap(kIllegal, insn, st);
      return;
    }
    const unsigned size = (f3 == 3) ? 8 : 4;
    const uint32_t imm = is_store ? sext((bits(insn, 31, 25) << 5) | bits(insn, 11, 7), 12)
                                  : sext(insn >> 20, 12);
    const uint32_t addr = x_[bits(insn, 19, 15)] + imm;
    if (addr & (size - 1)) {
      trap(is_store ? kStoreMisaligned : kLoadMisaligned, addr, st);
      return;
    }
    if (!cl_.mem().in_tcdm(addr, size)) {
      trap(is_store ? kStoreFault : kLoadFault, addr, st);
      return;
    }
    if (fp_discarded(insn)) {  // discarded by an FP load-error abort: no access
      pc_ += 4;
      return;
    }
    st.fp_issue.push_back(insn);
    st.mem_valid = true;
    st.mem_addr = addr;
    st.mem_size = size;
    st.mem_store = is_store;
    fp_ops_++;
    if (is_store) {
      bool err = false;
      const uint64_t v = fp_src(bits(insn, 24, 20), err);
      const uint64_t d = (size == 8) ? v : static_cast<uint32_t>(v);
      st.mem_data = d;
      // A partial write of an uncorrectable word writes nothing: the sticky bus error only.
      if (!cl_.mem().write_tcdm(addr, size, d, Src::Core)) fp_bus_err_ = true;
    } else if (cl_.mem().check_read(addr, size, Src::Core) == Ecc::Uncorrectable) {
      fp_load_error(bits(insn, 11, 7));  // nothing written
    } else {
      const uint64_t d = cl_.mem().read_tcdm(addr, size);
      fp_dst(bits(insn, 11, 7), (size == 8) ? d : box_s(static_cast<uint32_t>(d)), st);
    }
    pc_ += 4;
    return;
  }
  if (frep_.active) {
    // Body instruction: repetition 0 now, the others as frep specifies; after an abort in
    // this body, nothing (the sequencer discards the rest of the body).
    frep_.body.push_back(insn);
    if (!frep_.discard) {
      const Frep f = frep_;
      const uint64_t reps_now = f.inner ? f.count : 1;
      fp_aborted_ = false;
      for (uint64_t i = 0; i < reps_now && !fp_aborted_; i++) {
        exec_fp_body(stagger(insn, f.smsk, static_cast<unsigned>(i % f.scnt)), st);
      }
      if (fp_aborted_) frep_abort();
      if (frep_.active && frep_.body.size() == frep_.blen && !frep_.discard && !frep_.inner) {
        frep_replay(st);
      }
    }
    if (frep_.active && frep_.body.size() == frep_.blen) frep_ = Frep();
    pc_ += 4;
    return;
  }
  exec_fp_body(insn, st);
  pc_ += 4;
}

void Hart::frep_replay(Step &st) {
  const Frep f = frep_;
  fp_aborted_ = false;
  for (uint64_t i = 1; i < f.count && !fp_aborted_; i++) {
    const unsigned k = i % f.scnt;
    for (uint32_t insn : f.body) {
      exec_fp_body(stagger(insn, f.smsk, k), st);
      if (fp_aborted_) break;
    }
  }
}

// One 2xFP32 SIMD instruction on the 64-bit sources a, b, c (rounding mode and flags in
// SoftFloat's globals). Lanes are independent; the flags of both lanes accumulate.
uint64_t Hart::simd_op(uint32_t insn, uint64_t a, uint64_t b, uint64_t c) {
  const uint32_t opc = insn & 0x7f;
  const uint32_t f3 = bits(insn, 14, 12);
  const uint32_t v7 = bits(insn, 31, 25);
  auto lane = [](uint64_t v, unsigned l) { return static_cast<uint32_t>(v >> (32 * l)); };
  if (opc == kOpcSimd && v7 == kVpack) {
    return (static_cast<uint64_t>(unbox_s(b)) << 32) | unbox_s(a);
  }
  if (opc == kOpcSimd && v7 == kVsum) {
    return box_s(f32_add(f32(lane(a, 0)), f32(lane(a, 1))).v);
  }
  uint64_t res = 0;
  for (unsigned l = 0; l < 2; l++) {
    const uint32_t x = lane(a, l), y = lane(b, l), z = lane(c, l);
    const uint32_t s = 1u << 31;
    uint32_t r = 0;
    if (opc == kOpcSimdFma) {
      const uint32_t form = bits(insn, 26, 25);  // madd, msub, nmsub, nmadd
      const bool neg_prod = form >= 2;
      const bool neg_add = form == 1 || form == 3;
      r = f32_mulAdd(f32(x ^ (neg_prod ? s : 0)), f32(y), f32(z ^ (neg_add ? s : 0))).v;
    } else {
      switch (v7) {
        case kVadd: r = f32_add(f32(x), f32(y)).v; break;
        case kVsub: r = f32_sub(f32(x), f32(y)).v; break;
        case kVmul: r = f32_mul(f32(x), f32(y)).v; break;
        case kVdiv: r = f32_div(f32(x), f32(y)).v; break;
        case kVsqrt: r = f32_sqrt(f32(x)).v; break;
        case kVsgnj: {
          const uint32_t sign = (f3 == 0) ? (y & s) : (f3 == 1) ? (~y & s) : ((x ^ y) & s);
          r = (x & ~s) | sign;
          break;
        }
        case kVminmax:
          r = (f3 == 0) ? f32_min(f32(x), f32(y)).v : f32_max(f32(x), f32(y)).v;
          break;
        default: break;
      }
    }
    res |= static_cast<uint64_t>(r) << (32 * l);
  }
  return res;
}

// One FP computational instruction (already checked legal). Integer results go to rd.
void Hart::exec_fp_body(uint32_t insn, Step &st) {
  const uint32_t opc = insn & 0x7f;
  const unsigned rd = bits(insn, 11, 7);
  const unsigned r1 = bits(insn, 19, 15);
  const unsigned r2 = bits(insn, 24, 20);
  const unsigned r3 = bits(insn, 31, 27);
  const bool dbl = bits(insn, 26, 25) == 1;
  int rm = static_cast<int>(bits(insn, 14, 12));
  if (rm == 7) rm = static_cast<int>(frm_);
  if (opc == 0x53) {
    const uint32_t f7 = bits(insn, 31, 25) & ~1u;
    if (f7 == kFcmp || f7 == kFcvtIF || f7 == kFmvXF) fp_abort_settle();  // integer result
  }
  if (fp_discarded(insn)) return;
  st.fp_issue.push_back(insn);
  fp_ops_++;
  softfloat_roundingMode = static_cast<uint_fast8_t>(rm);
  softfloat_exceptionFlags = 0;
  const unsigned fields = fp_fields(insn);
  bool serr = false;
  // Sources in field order rs1, rs2, rs3 (stream pops follow that order).
  const uint64_t a = (fields & 2u) ? fp_src(r1, serr) : 0;
  const uint64_t b = (fields & 4u) ? fp_src(r2, serr) : 0;
  const uint64_t c = (fields & 8u) ? fp_src(r3, serr) : 0;
  uint64_t res = 0;
  bool int_res = false;
  uint32_t ires = 0;
  if (opc == kOpcSimdFma || opc == kOpcSimd) {
    res = simd_op(insn, a, b, c);
  } else if (opc != 0x53) {
    // Fused multiply-add family: fmsub = a*b-c, fnmsub = -(a*b)+c, fnmadd = -(a*b)-c.
    const bool neg_prod = (opc == 0x4b || opc == 0x4f);
    const bool neg_add = (opc == 0x47 || opc == 0x4f);
    if (dbl) {
      const uint64_t s = 1ull << 63;
      res = f64_mulAdd(f64(a ^ (neg_prod ? s : 0)), f64(b), f64(c ^ (neg_add ? s : 0))).v;
    } else {
      const uint32_t s = 1u << 31;
      res = box_s(f32_mulAdd(f32(unbox_s(a) ^ (neg_prod ? s : 0)), f32(unbox_s(b)),
                             f32(unbox_s(c) ^ (neg_add ? s : 0)))
                      .v);
    }
  } else {
    const uint32_t f7 = bits(insn, 31, 25) & ~1u;
    const uint32_t f3 = bits(insn, 14, 12);
    const uint32_t sa = unbox_s(a), sb = unbox_s(b);
    switch (f7) {
      case kFadd: res = dbl ? f64_add(f64(a), f64(b)).v : box_s(f32_add(f32(sa), f32(sb)).v); break;
      case kFsub: res = dbl ? f64_sub(f64(a), f64(b)).v : box_s(f32_sub(f32(sa), f32(sb)).v); break;
      case kFmul: res = dbl ? f64_mul(f64(a), f64(b)).v : box_s(f32_mul(f32(sa), f32(sb)).v); break;
      case kFdiv: res = dbl ? f64_div(f64(a), f64(b)).v : box_s(f32_div(f32(sa), f32(sb)).v); break;
      case kFsqrt: res = dbl ? f64_sqrt(f64(a)).v : box_s(f32_sqrt(f32(sa)).v); break;
      case kFsgnj:
        if (dbl) {
          const uint64_t s = 1ull << 63;
          const uint64_t sign = (f3 == 0) ? (b & s) : (f3 == 1) ? (~b & s) : ((a ^ b) & s);
          res = (a & ~s) | sign;
        } else {
          const uint32_t s = 1u << 31;
          const uint32_t sign = (f3 == 0) ? (sb & s) : (f3 == 1) ? (~sb & s) : ((sa ^ sb) & s);
          res = box_s((sa & ~s) | sign);
        }
        break;
      case kFminmax:
        if (dbl) res = (f3 == 0) ? f64_min(f64(a), f64(b)).v : f64_max(f64(a), f64(b)).v;
        else res = box_s((f3 == 0) ? f32_min(f32(sa), f32(sb)).v : f32_max(f32(sa), f32(sb)).v);
        break;
      case kFcvtFF:
        if (dbl) res = f32_to_f64(f32(sa)).v;  // fcvt.d.s
        else res = box_s(f64_to_f32(f64(a)).v);  // fcvt.s.d
        break;
      case kFcmp:
        int_res = true;
        if (dbl) {
          ires = (f3 == 2) ? f64_eq(f64(a), f64(b)) : (f3 == 1) ? f64_lt(f64(a), f64(b))
                                                                 : f64_le(f64(a), f64(b));
        } else {
          ires = (f3 == 2) ? f32_eq(f32(sa), f32(sb)) : (f3 == 1) ? f32_lt(f32(sa), f32(sb))
                                                                   : f32_le(f32(sa), f32(sb));
        }
        break;
      case kFcvtIF: {
        int_res = true;
        const bool uns = r2 == 1;
        const auto m = static_cast<uint_fast8_t>(rm);
        if (dbl) {
          ires = uns ? static_cast<uint32_t>(f64_to_ui32(f64(a), m, true))
                     : static_cast<uint32_t>(f64_to_i32(f64(a), m, true));
        } else {
          ires = uns ? static_cast<uint32_t>(f32_to_ui32(f32(sa), m, true))
                     : static_cast<uint32_t>(f32_to_i32(f32(sa), m, true));
        }
        break;
      }
      case kFcvtFI: {
        const uint32_t v = x_[r1];
        const bool uns = r2 == 1;
        if (dbl) res = uns ? ui32_to_f64(v).v : i32_to_f64(static_cast<int32_t>(v)).v;
        else res = box_s(uns ? ui32_to_f32(v).v : i32_to_f32(static_cast<int32_t>(v)).v);
        break;
      }
      case kFmvXF:
        int_res = true;
        if (f3 == 0) ires = static_cast<uint32_t>(a);  // fmv.x.w: raw low bits
        else ires = dbl ? f64_classify(f64(a)) : f32_classify(f32(sa));
        break;
      case kFmvFX:
        res = box_s(x_[r1]);
        break;
      default:
        break;
    }
  }
  if (serr) {
    // A consumed stream error: the instruction does not execute; the sequencer aborts the
    // repetition and everything queued behind it and flushes the streams (cause 2).
    fpstat_ = 0x2u | (2u << 2);
    fp_aborted_ = true;
    st.fp_issue.pop_back();
    fp_ops_--;
    discard_streams();
    return;
  }
  fflags_ |= softfloat_exceptionFlags & 0x1fu;
  if (softfloat_exceptionFlags) fp_dirty();
  if (int_res) {
    write_rd(rd, ires, st);
  } else {
    fp_dst(rd, res, st);
  }
}

}  // namespace nj
