// Integer side of a hart: RV32IMA, Zicsr, M-mode traps and interrupts, WFI, and the
// stream configuration instructions (scfgr, scfgw) of custom-1. FP instructions, FP CSRs,
// nj_ssr, nj_fpstat and frep are executed by the FP side (nj_hart_fp.cc).
//
// Address map of the core chapter: TCDM below Cfg.TcdmBytes, access fault up to 0x8_0000,
// peripheral port (control block, DMA window) up to 0x8_2000, access fault above, external
// memory outside the window. AMO, LR, SC and FP loads and stores are legal in TCDM only.
#include <cstdio>

#include "nj_model.h"

namespace nj {

namespace {

enum Cause : uint32_t {
  kInstrMisaligned = 0,
  kInstrFault = 1,
  kIllegal = 2,
  kBreakpoint = 3,
  kLoadMisaligned = 4,
  kLoadFault = 5,
  kStoreMisaligned = 6,
  kStoreFault = 7,
  kEcallM = 11,
};

constexpr uint32_t kMieMask = (1u << 3) | (1u << 7) | (1u << 11) | (0xfu << 16);

inline uint32_t bits(uint32_t v, unsigned hi, unsigned lo) {
  return (v >> lo) & ((hi - lo == 31) ? 0xffffffffu : ((1u << (hi - lo + 1)) - 1u));
}

// A loaded value extended to 32 bits by the load's funct3 (LB, LH, LBU, LHU; LW unchanged).
inline uint32_t load_extend(uint32_t v, uint32_t f3) {
  switch (f3) {
    case 0: return sext(v, 8);
    case 1: return sext(v, 16);
    case 4: return v & 0xffu;
    case 5: return v & 0xffffu;
    default: return v;
  }
}

}  // namespace

Hart::Hart(Cluster &cl, unsigned index) : cl_(cl), index_(index) {
  for (unsigned s = 0; s < cl.cfg().num_streams; s++) {
    streams_.push_back(std::make_unique<Stream>(cl.cfg(), s));
  }
  reset();
}

void Hart::reset() {
  running_ = false;
  sleeping_ = false;
  for (auto &r : x_) r = 0;
  for (auto &r : f_) r = 0;
  mstatus_ = 3u << 11;  // MPP reads 11
  mie_ = 0;
  mtvec_ = 0;
  mcycle_ = 0;
  minstret_ = 0;
  dcsr_ = kDcsrReset;
  unfenced_stream_words_.clear();
  fetched_lines_.clear();
  fetch_line_ = ~0u;
  fetch_line_err_ = false;
}

void Hart::start(uint32_t pc) {
  running_ = true;
  sleeping_ = false;
  pc_ = pc;
}

uint32_t Hart::pending_irqs() const {
  const Ctrl &c = cl_.ctrl();
  uint32_t mip = 0;
  if (c.msip(index_)) mip |= 1u << 3;
  if (c.mtip(index_)) mip |= 1u << 7;
  if (c.wake_irq(index_)) mip |= 1u << 19;
  if (cl_.dma().hart_irq(index_)) mip |= 1u << 18;
  if ((cl_.ext_irq() >> index_) & 1u) mip |= 1u << 11;
  if ((memerr_ & 1u) || fp_bus_err_) mip |= 1u << 17;
  mip |= 1u << 16;  // the model's FP subsystem is always idle between instructions
  return mip;
}

uint32_t Hart::known_irq_levels() const {
  const Ctrl &c = cl_.ctrl();
  uint32_t mip = 0;
  if (c.msip(index_)) mip |= 1u << 3;
  if (c.mtip(index_)) mip |= 1u << 7;
  if ((cl_.ext_irq() >> index_) & 1u) mip |= 1u << 11;
  if (c.wake_irq(index_)) mip |= 1u << 19;
  return mip;
}

void Hart::write_rd(unsigned rd, uint32_t val, Step &st, bool vol) {
  if (rd == 0) return;
  x_[rd] = val;
  st.rd_we = true;
  st.rd = rd;
  st.rd_val = val;
  st.rd_volatile = st.rd_volatile || vol;
}

void Hart::trap(uint32_t cause, uint32_t tval, Step &st) {
  // A trap inside an frep window (an illegal body instruction, an instruction access
  // fault): the core offloads its abort request, which cuts the body (nothing more is
  // repeated) and aborts with CAUSE 5; after an abort that discards the rest of this body,
  // the sequencer discards the request with it and nj_fpstat keeps that abort's CAUSE.
  if (frep_.active) {
    if (!frep_.discard) fpstat_ = (fpstat_ & ~0x1cu) | 0x2u | (5u << 2);
    frep_ = Frep();
  }
  st.trap = true;
  st.cause = cause;
  mepc_ = pc_;
  mcause_ = cause;
  mtval_ = tval;
  const uint32_t mie = (mstatus_ >> 3) & 1u;
  mstatus_ = (mstatus_ & ~((1u << 7) | (1u << 3))) | (mie << 7);
  const bool vectored = (mtvec_ & 1u) && (cause & 0x80000000u);
  pc_ = (mtvec_ & ~3u) + (vectored ? 4u * (cause & 0x1fu) : 0u);
}

bool Hart::take_interrupt(Step &st) {
  const uint32_t p = pending_irqs() & mie_;
  for (unsigned code : kIrqPriority) {
    if ((p >> code) & 1u) {
      st.valid = true;
      st.irq = true;
      st.pc = pc_;
      trap(0x80000000u | code, 0, st);
      sleeping_ = false;
      return true;
    }
  }
  return false;
}

void Hart::apply_amo(uint32_t addr, uint32_t f5, uint32_t src, uint32_t design_rd) {
  // SC (the only deferred atomic): 0 is success.
  if (f5 == 3 && design_rd == 0) store(addr, 4, src, false);
}

bool Hart::take_interrupt_code(unsigned code, uint32_t visible, Step &st, std::string &why) {
  why.clear();
  if (!((mstatus_ >> 3) & 1u)) {
    why = "mstatus.MIE is 0";
  } else if (!((mie_ >> code) & 1u)) {
    why = "the interrupt is not enabled in mie";
  } else if (frep_.active) {
    why = "inside an frep window";
  } else if ((code == 3 || code == 11 || code == 19) && !((pending_irqs() >> code) & 1u)) {
    why = "the model has no such interrupt pending";
  } else {
    // Priority: no enabled source of higher priority may be pending where the core sees it.
    const uint32_t higher = visible & mie_;
    for (unsigned c : kIrqPriority) {
      if (c == code) break;
      if ((higher >> c) & 1u) {
        why = "interrupt " + std::to_string(c) +
              " of higher priority is enabled and pending (seen in the hart's mip)";
        break;
      }
    }
  }
  if (!why.empty()) return false;
  st.valid = true;
  st.irq = true;
  st.pc = pc_;
  trap(0x80000000u | code, 0, st);
  sleeping_ = false;
  return true;
}

void Hart::step(Step &st) {
  st = Step();
  if (!running_) return;
  // Stand-alone: interrupts are taken between instructions, outside an frep window.
  if (!lockstep && !frep_.active && ((mstatus_ >> 3) & 1u) && (pending_irqs() & mie_)) {
    take_interrupt(st);
    return;
  }
  if (sleeping_) {
    if (lockstep || (pending_irqs() & mie_)) {
      sleeping_ = false;
    } else {
      return;
    }
  }
  st.valid = true;
  st.pc = pc_;
  if (pc_ & 3u) {
    trap(kInstrMisaligned, pc_, st);
    return;
  }
  uint64_t w = 0;
  bool vol = false;
  if (!cl_.mem().in_tcdm(pc_, 4)) {
    const uint32_t off = pc_ - cl_.cfg().cluster_base;
    const bool in_window = (pc_ >> 20) == (cl_.cfg().cluster_base >> 20);
    if (in_window) {
      (void)off;
      trap(kInstrFault, pc_, st);
      return;
    }
    if (cl_.mem().ext_err(pc_, 4)) {
      // The line's refill answered with an AXI error: precise fault on execution.
      trap(kInstrFault, pc_, st);
      return;
    }
    w = cl_.mem().read_ext(pc_, 4);
  } else {
    if (fetch_tcdm(pc_)) {
      // Error line: the access fault is raised only for a word that executes.
      trap(kInstrFault, pc_, st);
      return;
    }
    w = cl_.mem().read_tcdm(pc_, 4);
  }
  (void)vol;
  const uint32_t insn = static_cast<uint32_t>(w);
  st.insn = insn;
  const uint32_t old_pc = pc_;
  exec(insn, st);
  cl_.commit_seq++;
  if (st.trap || st.dbg_entry) return;
  if (pc_ == old_pc && st.valid == false) return;
  if (!(mcountinhibit_ & 1u)) mcycle_++;
  if (!(mcountinhibit_ & 4u)) minstret_++;
}

bool Hart::refill_line(uint32_t line) {
  const auto it = fetched_lines_.find(line);
  if (it != fetched_lines_.end()) return it->second;
  const bool err = cl_.mem().check_read(line << 5, 32, Src::Fetch) == Ecc::Uncorrectable;
  fetched_lines_[line] = err;
  return err;
}

bool Hart::fetch_tcdm(uint32_t pc) {
  const uint32_t line = pc >> 5;
  if (line == fetch_line_) return fetch_line_err_;
  fetch_line_ = line;
  fetch_line_err_ = refill_line(line);
  // Next-line prefetch, never across a 4 KiB page (an L0 or L1 prefetch of an error line
  // is logged like a demand refill, and faults nothing by itself).
  const uint32_t next = line + 1;
  if ((next & 0x7fu) != 0 && cl_.mem().in_tcdm(next << 5, 32)) refill_line(next);
  return fetch_line_err_;
}

void Hart::log_memerr(uint32_t src, bool store, uint32_t addr) {
  if (lockstep && memerr_inflight_.empty()) memerr_inflight_.push_back({memerr_, memerr_addr_});
  if (memerr_ & 1u) {
    memerr_ |= 2u;  // OVERFLOW; the logged fields and address stay the first error's
  } else {
    memerr_ = 1u | (src << 2) | (store ? (1u << 4) : 0u);
    memerr_addr_ = addr;
  }
  if (lockstep) memerr_inflight_.push_back({memerr_, memerr_addr_});
}

void Hart::memerr_observed(uint32_t csr, uint32_t design_val) {
  if (memerr_inflight_.empty()) return;
  const auto &last = memerr_inflight_.back();
  if (csr == 0x7c3 && design_val == memerr_ && last.first == memerr_ &&
      last.second == memerr_addr_) {
    memerr_inflight_.clear();
  }
}

Access Hart::load(uint32_t addr, unsigned size, uint64_t &data, bool &vol) {
  const Cfg &c = cl_.cfg();
  const bool in_window = (addr >> 20) == (c.cluster_base >> 20);
  const uint32_t off = addr & (kWindowBytes - 1);
  data = 0;
  if (!in_window) {
    data = cl_.mem().read_ext(addr, size);
    if (cl_.mem().ext_err(addr, size)) {
      // SLVERR or DECERR from the narrow master's memory: the data are undefined (in
      // lock step the design's).
      err_src_ = 2;
      vol = true;
      return Access::BusError;
    }
    return Access::Ok;
  }
  err_src_ = 1;
  if (off < c.tcdm_bytes) {
    data = cl_.mem().read_tcdm(addr, size);
    if (cl_.mem().check_read(addr, size, Src::Core) == Ecc::Uncorrectable) {
      // Uncorrectable word: error response; the data are the stored bits, uncorrected
      // (TCDM chapter), which in lock step are the design's value (a poisoned word's bits
      // are unknown to the model).
      err_src_ = 0;
      vol = true;
      return Access::BusError;
    }
    if (!unfenced_stream_words_.empty() &&
        (unfenced_stream_words_.count(addr >> 3) ||
         unfenced_stream_words_.count((addr + size - 1) >> 3))) {
      vol = true;
    }
    if (lockstep && cl_.racy_load(index_, addr, size)) vol = true;
    // Lock step with several harts: data another hart stored last may reach this hart's
    // load earlier or later than the commit traces say (polling loops): the design's value.
    if (lockstep && cl_.running_harts() > 1 && cl_.written_by_other(addr, size, index_)) {
      vol = true;
    }
    return Access::Ok;
  }
  if (off < kCtrlOffset || off >= kReservedOffset) return Access::Fault;
  if (off >= kDmaOffset) {
    uint32_t d = 0;
    const Access a = cl_.dma().read(static_cast<int>(index_), (off - kDmaOffset) & ~3u, d, vol);
    data = (static_cast<uint64_t>(d) >> (8 * (off & 3u)));
    return a;
  }
  uint32_t d = 0;
  const uint32_t reg = (off - kCtrlOffset) & ~3u;
  const Access a = cl_.ctrl().read(static_cast<int>(index_), reg, d);
  if (a == Access::Wait) return a;
  // Counters, timer, barrier state, ECC log and counts, scrubber progress and INJ_STATUS
  // change with the design's timing (in lock step the model has no cycle time). The
  // scrubber's settings and the injection's bank and masks hold what software wrote and are
  // compared.
  const bool settings = (reg >= 0x900 && reg < 0x90c) || (reg >= 0xa00 && reg < 0xa10);
  if ((reg >= 0x140 && reg < 0x148) || (reg >= 0x200 && !settings)) vol = true;
  data = (static_cast<uint64_t>(d) >> (8 * (off & 3u)));
  return a;
}

Access Hart::store(uint32_t addr, unsigned size, uint64_t data, bool check) {
  const Cfg &c = cl_.cfg();
  const bool in_window = (addr >> 20) == (c.cluster_base >> 20);
  const uint32_t off = addr & (kWindowBytes - 1);
  if (!in_window) {
    if (cl_.mem().ext_err(addr, size)) {
      err_src_ = 2;  // error response: the memory behind the narrow master keeps its bytes
      return Access::BusError;
    }
    cl_.mem().write_ext(addr, size, data);
    return Access::Ok;
  }
  err_src_ = 1;
  if (off < c.tcdm_bytes) {
    if (!cl_.mem().write_tcdm(addr, size, data, Src::Core, check)) {
      err_src_ = 0;  // partial write of an uncorrectable word: nothing written
      return Access::BusError;
    }
    if (lockstep) cl_.note_store(index_, addr, size);
    cl_.note_writer(addr, size, index_);
    // A store clears any hart's reservation on that word.
    for (unsigned h = 0; h < c.num_harts; h++) {
      Hart &o = cl_.hart(h);
      if (o.resv_valid_ && (o.resv_addr_ >> 2) == (addr >> 2)) o.resv_valid_ = false;
    }
    return Access::Ok;
  }
  if (off < kCtrlOffset || off >= kReservedOffset) return Access::Fault;
  if (off >= kDmaOffset) {
    return cl_.dma().write(static_cast<int>(index_), (off - kDmaOffset) & ~3u,
                           static_cast<uint32_t>(data << (8 * (off & 3u))));
  }
  const uint32_t reg = (off - kCtrlOffset) & ~3u;
  const uint32_t sh = 8 * (off & 3u);
  const uint8_t be = static_cast<uint8_t>(((1u << size) - 1u) << (off & 3u));
  return cl_.ctrl().write(static_cast<int>(index_), reg, static_cast<uint32_t>(data << sh), be);
}

void Hart::exec(uint32_t insn, Step &st) {
  const uint32_t opc = insn & 0x7f;
  const unsigned rd = bits(insn, 11, 7);
  const unsigned rs1 = bits(insn, 19, 15);
  const uint32_t imm_i = sext(insn >> 20, 12);
  const uint32_t next = pc_ + 4;

  // Inside an frep body window only FP computational instructions are legal.
  if (frep_.active && !is_frep_body_legal(insn)) {
    trap(kIllegal, insn, st);
    return;
  }
  switch (opc) {
    case 0x37:  // LUI
      write_rd(rd, insn & 0xfffff000u, st);
      pc_ = next;
      return;
    case 0x17:  // AUIPC
      write_rd(rd, pc_ + (insn & 0xfffff000u), st);
      pc_ = next;
      return;
    case 0x6f: {  // JAL
      const uint32_t off = sext((bits(insn, 31, 31) << 20) | (bits(insn, 19, 12) << 12) |
                                    (bits(insn, 20, 20) << 11) | (bits(insn, 30, 21) << 1),
                                21);
      const uint32_t t = pc_ + off;
      if (t & 3u) {
        trap(kInstrMisaligned, t, st);
        return;
      }
      write_rd(rd, next, st);
      pc_ = t;
      return;
    }
    case 0x67: {  // JALR
      if (bits(insn, 14, 12) != 0) break;
      const uint32_t t = (x_[rs1] + imm_i) & ~1u;
      if (t & 3u) {
        trap(kInstrMisaligned, t, st);
        return;
      }
      write_rd(rd, next, st);
      pc_ = t;
      return;
    }
    case 0x63: {  // branches
      const uint32_t a = x_[rs1], b = x_[bits(insn, 24, 20)];
      bool take;
      switch (bits(insn, 14, 12)) {
        case 0: take = a == b; break;
        case 1: take = a != b; break;
        case 4: take = static_cast<int32_t>(a) < static_cast<int32_t>(b); break;
        case 5: take = static_cast<int32_t>(a) >= static_cast<int32_t>(b); break;
        case 6: take = a < b; break;
        case 7: take = a >= b; break;
        default: trap(kIllegal, insn, st); return;
      }
      const uint32_t off = sext((bits(insn, 31, 31) << 12) | (bits(insn, 7, 7) << 11) |
                                    (bits(insn, 30, 25) << 5) | (bits(insn, 11, 8) << 1),
                                13);
      if (take) {
        const uint32_t t = pc_ + off;
        if (t & 3u) {
          trap(kInstrMisaligned, t, st);
          return;
        }
        pc_ = t;
      } else {
        pc_ = next;
      }
      return;
    }
    case 0x03:
    case 0x23:
      exec_mem(insn, st);
      return;
    case 0x13:
    case 0x33:
      exec_op(insn, st);
      return;
    case 0x0f:  // FENCE, FENCE.I
      if (bits(insn, 14, 12) > 1) break;
      // fence orders every older stream write before the core's later loads and stores,
      // and waits for the FP subsystem (the window of an FP load-error abort ends).
      if (bits(insn, 14, 12) == 0) {
        unfenced_stream_words_.clear();
        fp_abort_settle();
      } else {
        // fence.i empties the L0 and the L1: the next fetch of every line refills it.
        fetched_lines_.clear();
        fetch_line_ = ~0u;
      }
      pc_ = next;
      return;
    case 0x2f:
      exec_amo(insn, st);
      return;
    case 0x73:
      exec_system(insn, st);
      return;
    case 0x2b:
      exec_custom1(insn, st);
      return;
    case 0x07: case 0x27: case 0x43: case 0x47: case 0x4b: case 0x4f: case 0x53:
    case 0x5b: case 0x7b:
      exec_fp(insn, st);
      return;
    default:
      break;
  }
  trap(kIllegal, insn, st);
}

void Hart::exec_op(uint32_t insn, Step &st) {
  const unsigned rd = bits(insn, 11, 7);
  const uint32_t f3 = bits(insn, 14, 12);
  const uint32_t f7 = bits(insn, 31, 25);
  const uint32_t a = x_[bits(insn, 19, 15)];
  const bool is_imm = (insn & 0x7f) == 0x13;
  const uint32_t b = is_imm ? sext(insn >> 20, 12) : x_[bits(insn, 24, 20)];
  uint32_t r = 0;
  if (!is_imm && f7 == 1) {  // M extension
    const int32_t sa = static_cast<int32_t>(a), sb = static_cast<int32_t>(b);
    switch (f3) {
      case 0: r = a * b; break;
      case 1: r = static_cast<uint32_t>((static_cast<int64_t>(sa) * sb) >> 32); break;
      case 2: {
        const int64_t p = static_cast<int64_t>(sa) * static_cast<int64_t>(static_cast<uint64_t>(b));
        r = static_cast<uint32_t>(static_cast<uint64_t>(p) >> 32);
        break;
      }
      case 3: r = static_cast<uint32_t>((static_cast<uint64_t>(a) * b) >> 32); break;
      case 4:
        r = (b == 0) ? 0xffffffffu
            : (a == 0x80000000u && sb == -1) ? a : static_cast<uint32_t>(sa / sb);
        break;
      case 5: r = (b == 0) ? 0xffffffffu : a / b; break;
      case 6:
        r = (b == 0) ? a : (a == 0x80000000u && sb == -1) ? 0 : static_cast<uint32_t>(sa % sb);
        break;
      case 7: r = (b == 0) ? a : a % b; break;
    }
    write_rd(rd, r, st);
    pc_ += 4;
    return;
  }
  const unsigned shamt = b & 31u;
  bool ok = true;
  switch (f3) {
    case 0:
      if (is_imm) r = a + b;
      else if (f7 == 0) r = a + b;
      else if (f7 == 0x20) r = a - b;
      else ok = false;
      break;
    case 1:
      if (f7 != 0) ok = false;
      r = a << shamt;
      break;
    case 2:
      if (!is_imm && f7 != 0) ok = false;
      r = static_cast<int32_t>(a) < static_cast<int32_t>(b);
      break;
    case 3:
      if (!is_imm && f7 != 0) ok = false;
      r = a < b;
      break;
    case 4:
      if (!is_imm && f7 != 0) ok = false;
      r = a ^ b;
      break;
    case 5:
      if (f7 == 0) r = a >> shamt;
      else if (f7 == 0x20) r = static_cast<uint32_t>(static_cast<int32_t>(a) >> shamt);
      else ok = false;
      break;
    case 6:
      if (!is_imm && f7 != 0) ok = false;
      r = a | b;
      break;
    case 7:
      if (!is_imm && f7 != 0) ok = false;
      r = a & b;
      break;
  }
  if (!ok) {
    trap(kIllegal, insn, st);
    return;
  }
  write_rd(rd, r, st);
  pc_ += 4;
}

void Hart::exec_mem(uint32_t insn, Step &st) {
  const unsigned rd = bits(insn, 11, 7);
  const uint32_t f3 = bits(insn, 14, 12);
  const bool is_store = (insn & 0x7f) == 0x23;
  const uint32_t imm = is_store ? sext((bits(insn, 31, 25) << 5) | bits(insn, 11, 7), 12)
                                : sext(insn >> 20, 12);
  const uint32_t addr = x_[bits(insn, 19, 15)] + imm;
  unsigned size;
  switch (f3 & 3u) {
    case 0: size = 1; break;
    case 1: size = 2; break;
    case 2: size = 4; break;
    default: trap(kIllegal, insn, st); return;
  }
  if ((is_store && f3 > 2) || (!is_store && (f3 == 3 || f3 > 5))) {
    trap(kIllegal, insn, st);
    return;
  }
  if (addr & (size - 1)) {
    trap(is_store ? kStoreMisaligned : kLoadMisaligned, addr, st);
    return;
  }
  st.mem_valid = true;
  st.mem_addr = addr;
  st.mem_size = size;
  st.mem_store = is_store;
  if (is_store) {
    const uint64_t mask = (size == 4) ? 0xffffffffull : ((1ull << (8 * size)) - 1);
    const uint64_t data = x_[bits(insn, 24, 20)] & mask;
    st.mem_data = data;
    const Access a = store(addr, size, data);
    if (a == Access::Fault) {
      st.mem_valid = false;
      trap(kStoreFault, addr, st);
      return;
    }
    if (a == Access::BusError) log_memerr(err_src_, true, addr);
    pc_ += 4;
    return;
  }
  uint64_t d = 0;
  bool vol = false;
  const Access a = load(addr, size, d, vol);
  if (a == Access::Wait) {
    st.valid = false;  // barrier: retry the same instruction later
    st.mem_valid = false;
    return;
  }
  if (a == Access::Fault) {
    st.mem_valid = false;
    trap(kLoadFault, addr, st);
    return;
  }
  if (a == Access::BusError) {
    log_memerr(err_src_, false, addr);
    vol = true;
  }
  const uint32_t v = load_extend(static_cast<uint32_t>(d), f3);
  write_rd(rd, v, st, vol);
  if (lockstep && !vol && a == Access::Ok && cl_.mem().in_tcdm(addr, size)) {
    st.tcdm_load = true;
    st.load_f3 = f3;
    st.load_seq = cl_.commit_seq;
  }
  pc_ += 4;
}

uint32_t Hart::tcdm_load_value(uint32_t addr, unsigned size, uint32_t f3) const {
  return load_extend(static_cast<uint32_t>(cl_.mem().read_tcdm(addr, size)), f3);
}

void Hart::exec_amo(uint32_t insn, Step &st) {
  const unsigned rd = bits(insn, 11, 7);
  const uint32_t f5 = bits(insn, 31, 27);
  const uint32_t addr = x_[bits(insn, 19, 15)];
  const uint32_t src = x_[bits(insn, 24, 20)];
  if (bits(insn, 14, 12) != 2 || (f5 == 2 && bits(insn, 24, 20) != 0)) {
    trap(kIllegal, insn, st);
    return;
  }
  static const uint32_t valid_f5[] = {0, 1, 2, 3, 4, 8, 12, 16, 20, 24, 28};
  bool known = false;
  for (uint32_t v : valid_f5) known = known || v == f5;
  if (!known) {
    trap(kIllegal, insn, st);
    return;
  }
  if (addr & 3u) {
    trap(f5 == 2 ? kLoadMisaligned : kStoreMisaligned, addr, st);
    return;
  }
  if (!cl_.mem().in_tcdm(addr, 4)) {
    trap(f5 == 2 ? kLoadFault : kStoreFault, addr, st);
    return;
  }
  Memory &m = cl_.mem();
  const uint32_t old = static_cast<uint32_t>(m.read_tcdm(addr, 4));
  st.mem_valid = true;
  st.mem_addr = addr;
  st.mem_size = 4;
  // The bank reads (and checks) the word for every LR, SC and AMO; an LR and a failed SC
  // queue the repair of a corrected word, a successful SC and an AMO write it back.
  const bool sc_ok = (f5 == 3) && resv_valid_ && resv_addr_ == addr;
  const bool deferred_sc = (f5 == 3) && lockstep && cl_.running_harts() > 1 && rd != 0;
  const Ecc ecc = m.check_read(addr, 4, Src::Core, f5 == 2 || (f5 == 3 && !sc_ok && !deferred_sc));
  if (ecc == Ecc::Uncorrectable) {
    // Uncorrectable word: an LR, SC or AMO gets an error response and the stored data (in
    // lock step the design's value); an SC fails; nothing is written (TCDM chapter, error
    // reporting).
    log_memerr(0, f5 != 2, addr);
    if (f5 == 2) {
      resv_valid_ = true;  // an LR sets its reservation even when its read fails
      resv_addr_ = addr;
    } else if (f5 == 3) {
      resv_valid_ = false;
    }
    write_rd(rd, f5 == 3 ? 1u : old, st, f5 != 3);
    pc_ += 4;
    return;
  }
  // Lock step with several harts: the harts' atomics meet in the bank in an order the
  // commit traces do not give. The values they return are the design's (volatile); an AMO
  // updates the model's memory with the model's value (the tests use commutative
  // operations on contended words, so the final memory does not depend on the order); an
  // SC writes when the design's write-back reports success.
  bool amo_vol = false;
  if (lockstep && cl_.running_harts() > 1) {
    if (f5 == 3 && rd != 0) {
      st.amo_deferred = true;
      st.amo_addr = addr;
      st.amo_f5 = f5;
      st.amo_src = src;
      resv_valid_ = false;
      write_rd(rd, 1u, st, true);
      pc_ += 4;
      return;
    }
    amo_vol = true;
  }
  if (f5 == 2) {  // LR
    resv_valid_ = true;
    resv_addr_ = addr;
    write_rd(rd, old, st, amo_vol);
    pc_ += 4;
    return;
  }
  if (f5 == 3) {  // SC
    const bool ok = resv_valid_ && resv_addr_ == addr;
    resv_valid_ = false;
    // A failed SC accesses no memory (and is logged without an address, as Spike does).
    st.mem_valid = ok;
    if (ok) {
      st.mem_store = true;
      st.mem_data = src;
      store(addr, 4, src, false);
    }
    write_rd(rd, ok ? 0u : 1u, st);
    pc_ += 4;
    return;
  }
  uint32_t r = 0;
  const int32_t so = static_cast<int32_t>(old), ss = static_cast<int32_t>(src);
  switch (f5) {
    case 1: r = src; break;
    case 0: r = old + src; break;
    case 4: r = old ^ src; break;
    case 12: r = old & src; break;
    case 8: r = old | src; break;
    case 16: r = static_cast<uint32_t>(so < ss ? so : ss); break;
    case 20: r = static_cast<uint32_t>(so > ss ? so : ss); break;
    case 24: r = old < src ? old : src; break;
    case 28: r = old > src ? old : src; break;
  }
  // The value another hart's AMO left may not be in the design's bank yet (lock step).
  const bool racy = lockstep && cl_.racy_load(index_, addr, 4);
  st.mem_store = true;
  st.mem_data = r;
  store(addr, 4, r, false);
  write_rd(rd, old, st, racy || amo_vol);
  pc_ += 4;
}

bool Hart::csr_read(uint32_t csr, uint32_t &v, bool &vol) {
  const Cfg &c = cl_.cfg();
  vol = false;
  switch (csr) {
    case 0x300: {
      const bool dirty = ((mstatus_ >> 13) & 3u) == 3u;
      v = (mstatus_ & ((1u << 3) | (1u << 7) | (3u << 13))) | (3u << 11) | (dirty ? 1u << 31 : 0);
      return true;
    }
    case 0x301:
      v = (1u << 30) | (1u << 0) | (1u << 5) | (1u << 8) | (1u << 12) | (1u << 23) |
          (c.flen == 64 ? (1u << 3) : 0);
      return true;
    case 0x304: v = mie_; return true;
    case 0x305: v = mtvec_ & ~2u; return true;
    case 0x310: v = 0; return true;
    case 0x340: v = mscratch_; return true;
    case 0x341: v = mepc_ & ~3u; return true;
    case 0x342: v = mcause_; return true;
    case 0x343: v = mtval_; return true;
    case 0x344: v = pending_irqs(); vol = true; return true;
    case 0x320: v = mcountinhibit_; return true;
    case 0x7c2: v = memerr_addr_; return true;
    case 0x7c3: v = memerr_; return true;
    case 0xb00: case 0xc00: v = static_cast<uint32_t>(mcycle_); vol = true; return true;
    case 0xb80: case 0xc80: v = static_cast<uint32_t>(mcycle_ >> 32); vol = true; return true;
    case 0xb02: case 0xc02: v = static_cast<uint32_t>(minstret_); vol = true; return true;
    case 0xb82: case 0xc82: v = static_cast<uint32_t>(minstret_ >> 32); vol = true; return true;
    case 0xc01: case 0xc81: {
      // time, timeh: the control block's mtime (the design's value in lock step).
      uint32_t d = 0;
      cl_.ctrl().read(-1, csr == 0xc01 ? 0x140 : 0x144, d);
      v = d;
      vol = true;
      return true;
    }
    case 0xf11: case 0xf12: v = 0; return true;
    case 0xf13: v = 1; return true;
    case 0xf14: v = c.hart_id_base + index_; return true;
    default: return false;
  }
}

bool Hart::csr_write(uint32_t csr, uint32_t v) {
  switch (csr) {
    case 0x300:
      mstatus_ = (v & ((1u << 3) | (1u << 7) | (3u << 13))) | (3u << 11);
      return true;
    case 0x301: return true;
    case 0x304: mie_ = v & kMieMask; return true;
    case 0x305: mtvec_ = v & ~2u; return true;
    case 0x310: return true;
    case 0x340: mscratch_ = v; return true;
    case 0x341: mepc_ = v & ~3u; return true;
    case 0x342: mcause_ = v & 0x8000001fu; return true;
    case 0x343: mtval_ = v; return true;
    case 0x344: return true;
    case 0x320: mcountinhibit_ = v & 0x5u; return true;  // CY and IR
    case 0x7c2: return true;
    case 0x7c3:
      // Clears the whole log; an error the design has not logged yet is not followed.
      memerr_ = 0;
      memerr_addr_ = 0;
      memerr_inflight_.clear();
      return true;
    case 0xb00: mcycle_ = (mcycle_ & ~0xffffffffull) | v; return true;
    case 0xb80: mcycle_ = (mcycle_ & 0xffffffffull) | (static_cast<uint64_t>(v) << 32); return true;
    case 0xb02: minstret_ = (minstret_ & ~0xffffffffull) | v; return true;
    case 0xb82:
      minstret_ = (minstret_ & 0xffffffffull) | (static_cast<uint64_t>(v) << 32);
      return true;
    default: return false;
  }
}

void Hart::exec_system(uint32_t insn, Step &st) {
  const unsigned rd = bits(insn, 11, 7);
  const unsigned rs1 = bits(insn, 19, 15);
  const uint32_t f3 = bits(insn, 14, 12);
  const uint32_t csr = insn >> 20;
  if (f3 == 0) {
    if (rd != 0 || rs1 != 0) {
      trap(kIllegal, insn, st);
      return;
    }
    switch (insn >> 20) {
      case 0x000: trap(kEcallM, 0, st); return;
      case 0x001:
        if (dcsr_ & kDcsrEbreakm) {
          // Debug Mode entry (debug chapter): the ebreak neither traps nor retires; dpc is
          // its PC, where the model's hart stays until the debugger moves it.
          dcsr_ = (dcsr_ & ~kDcsrCauseMask) | kDcsrCauseEbreak;
          st.dbg_entry = true;
          return;
        }
        trap(kBreakpoint, pc_, st);
        return;
      case 0x302: {  // MRET
        const uint32_t mpie = (mstatus_ >> 7) & 1u;
        mstatus_ = (mstatus_ & ~(1u << 3)) | (mpie << 3) | (1u << 7);
        pc_ = mepc_ & ~3u;
        return;
      }
      case 0x105:  // WFI
        fp_abort_settle();
        pc_ += 4;
        if (!lockstep && (pending_irqs() & mie_) == 0) sleeping_ = true;
        return;
      default: trap(kIllegal, insn, st); return;
    }
  }
  if (f3 == 4) {
    trap(kIllegal, insn, st);
    return;
  }
  // FP CSRs and the offloaded custom CSRs.
  if (csr == 0x001 || csr == 0x002 || csr == 0x003 || csr == 0x7c0 || csr == 0x7c1) {
    exec_fp(insn, st);
    return;
  }
  const bool is_imm = f3 >= 5;
  const uint32_t src = is_imm ? rs1 : x_[rs1];
  const unsigned op = f3 & 3u;
  const bool writes = (op == 1) || rs1 != 0;
  uint32_t old = 0;
  bool vol = false;
  if (!csr_read(csr, old, vol)) {
    trap(kIllegal, insn, st);
    return;
  }
  st.mip_read = csr == 0x344;
  if ((csr == 0x7c2 || csr == 0x7c3) && !memerr_inflight_.empty()) {
    // Lock step: the design may not have logged the last error yet (imprecise).
    vol = true;
    st.memerr_csr = csr;
    for (const auto &e : memerr_inflight_) {
      st.memerr_ok.push_back(csr == 0x7c3 ? e.first : e.second);
    }
  }
  if (writes && (csr >> 10) == 3u) {
    trap(kIllegal, insn, st);
    return;
  }
  if (writes) {
    uint32_t nv = old;
    if (op == 1) nv = src;
    if (op == 2) nv = old | src;
    if (op == 3) nv = old & ~src;
    if (csr == 0xb00 || csr == 0xb80 || csr == 0xb02 || csr == 0xb82) {
      // The counter write wins over this instruction's increment.
      csr_write(csr, nv);
      if (csr == 0xb02 || csr == 0xb82) minstret_--;
      if (csr == 0xb00 || csr == 0xb80) mcycle_--;
    } else {
      csr_write(csr, nv);
    }
  }
  write_rd(rd, old, st, vol);
  pc_ += 4;
}

void Hart::exec_custom1(uint32_t insn, Step &st) {
  const unsigned rd = bits(insn, 11, 7);
  const unsigned rs1 = bits(insn, 19, 15);
  const uint32_t f3 = bits(insn, 14, 12);
  const uint32_t f7 = bits(insn, 31, 25);
  if (f3 == 2 || f3 == 3) {
    exec_fp(insn, st);
    return;
  }
  if (f3 == 0 && f7 == 0 && rs1 == 0) {  // scfgr
    const uint32_t a = x_[bits(insn, 24, 20)];
    const unsigned s = (a >> 5) & 3u;
    const uint32_t v = (s < streams_.size()) ? streams_[s]->cfg_read(a & 31u) : 0;
    // Status depends on the design's prefetch timing.
    write_rd(rd, v, st, (a & 31u) == 0);
    pc_ += 4;
    return;
  }
  if (f3 == 1 && f7 == 0 && rd == 0) {  // scfgw
    const uint32_t a = x_[bits(insn, 24, 20)];
    const unsigned s = (a >> 5) & 3u;
    if (s < streams_.size()) {
      if (!streams_[s]->cfg_write(a & 31u, x_[rs1])) {
        st.valid = false;  // shadow job full: the instruction waits
        return;
      }
    }
    pc_ += 4;
    return;
  }
  trap(kIllegal, insn, st);
}

bool Hart::dbg_reg_write(uint32_t csr, uint32_t v) {
  switch (csr) {
    case kCsrDcsr: dcsr_ = (dcsr_ & ~kDcsrWritable) | (v & kDcsrWritable); return true;
    case kCsrDpc: start(v & ~3u); return true;
    case kCsrDscratch0:
      dscratch0_ = v;
      dscratch0_known_ = true;
      return true;
    default: return false;
  }
}

bool Hart::dbg_reg_expect(uint32_t csr, uint32_t &value, uint32_t &known) const {
  switch (csr) {
    case kCsrDcsr:
      value = dcsr_;
      known = ~kDcsrCauseMask;
      return true;
    case kCsrDpc:
      value = running_ ? pc_ : cl_.ctrl().boot_addr();
      known = ~0u;
      return true;
    case kCsrDscratch0:
      value = dscratch0_;
      known = dscratch0_known_ ? ~0u : 0u;
      return true;
    default: return false;
  }
}

}  // namespace nj
