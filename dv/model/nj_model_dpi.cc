// DPI entry points of the cluster model for the test bench: the lock-step trace scoreboard
// and the final-memory comparison.
//
// The SystemVerilog trace monitors forward every record of a hart's four trace ports. An
// integer commit record steps the model's hart once and compares PC, instruction, trap and
// the early result; a late result (rd_late) is queued per register and compared with the
// design's write-back record (a TCDM load that read another hart's store which the model
// committed after the load is compared with the value that store left:
// Cluster::stored_since). FP issue records are compared in FP issue order with the issue
// records the model produced; FP write-back records are matched with the oldest expected
// write of the same register (different FPU units complete out of order).
// Values the model cannot know (counters, timer, stream status, peripheral errors) are
// taken from the design and written into the model's register.
//
// Interrupts: the core reports an interrupt as a trap record for the instruction it
// displaced, and the monitor passes the core's mcause, which holds the trap's cause in that
// cycle. A trap record with an interrupt cause makes the model take that same interrupt
// before the displaced instruction, at the same point of the program as the design, after
// checking that the model's state allows it (mstatus.MIE, mie, outside an frep window,
// pending where the model knows the source: MSIP written by a hart or the host, MEIP from
// the bench, the wake interrupt) and that no enabled source of higher priority (core
// chapter: MEI, MSI, MTI, wake, DMA, bus error, FP idle) is pending where the core sees it.
// The model knows the levels of MEIP, MSIP, MTIP (mtimecmp at or below the model's mtime,
// which does not advance in lock step: certain when set) and the wake interrupt
// (Hart::known_irq_levels); it changes them when the bench, the host or a hart's store
// changes their source, which the design's core sees some cycles later (synchronizers,
// peripheral port, control-block registers, the core's mip register). A known level
// therefore counts as seen by the core once the hart has read mip (the design's value) with
// that bit set after the model's last change of it; from then until the model changes it
// again the core has it pending (the design's clear follows the model's). The DMA,
// bus-error and FP-idle levels depend on design timing the model does not follow (DMA
// completion, the imprecise error response, the FP subsystem's idle flag): an interrupt of
// theirs that the design takes is accepted when enabled, and they never count against a
// lower one. The model's vector is compared with the PC of the next commit; the handler's
// reads of mcause and mepc compare the cause and the return address.
#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <deque>
#include <memory>
#include <unordered_set>
#include <vector>

#include "../tb/dpi/nj_host_harness.h"
#include "nj_model.h"

namespace {

struct LateWrite {
  uint32_t rd;
  uint32_t data;
  bool vol;
  uint32_t pc;
  bool amo = false;  // deferred atomic: apply its memory effect with the design's value
  uint32_t amo_addr = 0;
  uint32_t amo_f5 = 0;
  uint32_t amo_src = 0;
  bool dma_launch = false;  // a DMA launch read: the value is the design's transfer ID
  uint32_t memerr_csr = 0;  // an nj_memerr read while an error is in flight (Step)
  std::vector<uint32_t> memerr_ok;
  bool mip_read = false;  // a read of mip: its value shows the core's levels
  // A compared TCDM load (Step::tcdm_load): address, size, funct3 and commit sequence number,
  // for a store of another hart that the model committed after it (Cluster::stored_since).
  bool tcdm_load = false;
  uint32_t load_addr = 0;
  uint32_t load_size = 0;
  uint32_t load_f3 = 0;
  uint64_t load_seq = 0;
};

struct HartSb {
  std::deque<LateWrite> late;
  std::deque<uint32_t> exp_issue;
  std::deque<uint32_t> got_issue;
  std::deque<nj::FpWrite> exp_fpwb;
  std::deque<nj::FpWrite> got_fpwb;
  uint64_t commits = 0;
  uint64_t fp_issues = 0;
  uint64_t fp_writes = 0;
  uint64_t late_writes = 0;
  uint64_t later_store_loads = 0;  // loads that read a store the model committed after them
  uint64_t irqs = 0;
  uint64_t stream_pops = 0;
  uint64_t fp_ooo = 0;
  uint64_t irq_class[4] = {};  // MSI, MTI, MEI, local
  uint64_t irq_nested = 0;
  uint64_t irq_in_wfi = 0;
  unsigned irq_depth = 0;
  bool after_wfi = false;  // the last commit was a WFI (the hart sleeps until a wake-up)
  // Interrupt levels the model knows (Hart::known_irq_levels) after the last event, a count
  // of changes per mip bit, and the bits a read of mip showed pending with their change
  // count at that read (still valid while the count is unchanged).
  uint32_t irq_level = 0;
  uint64_t irq_epoch[32] = {};
  uint32_t irq_seen = 0;
  uint64_t irq_seen_epoch[32] = {};
  uint64_t irq_prio_checks = 0;  // takes with a seen lower-priority source (cover count)
  // Debug following of a halt that aborts an FREP loop: the last FP write of each register
  // the design showed (and the comparison accepted).
  uint64_t last_fpwb[32] = {};
  bool have_fpwb[32] = {};
};

std::unique_ptr<nj::Cluster> g_cl;
std::vector<HartSb> g_sb;
int g_errors = 0;
unsigned g_flen = 64;
constexpr int kMaxMessages = 20;
int g_mem_mismatches = 0;
constexpr int kMaxMemMessages = 32;

void error(unsigned h, const char *fmt, ...) __attribute__((format(printf, 2, 3)));

void error(unsigned h, const char *fmt, ...) {
  g_errors++;
  if (g_errors > kMaxMessages) return;
  char buf[512];
  va_list ap;
  va_start(ap, fmt);
  std::vsnprintf(buf, sizeof(buf), fmt, ap);
  va_end(ap);
  std::printf("SB ERROR: hart %u: %s\n", h, buf);
  if (g_errors == kMaxMessages) std::printf("SB: further mismatches are counted only\n");
  std::fflush(stdout);
}

bool is_fp_issue_class(uint32_t insn) {
  const uint32_t opc = insn & 0x7f;
  return opc == 0x07 || opc == 0x27 || opc == 0x43 || opc == 0x47 || opc == 0x4b ||
         opc == 0x4f || opc == 0x53 || opc == 0x5b || opc == 0x7b;
}

uint64_t fp_mask() { return g_flen == 64 ? ~0ull : 0xffffffffull; }

int ref_read(uint32_t addr, unsigned size, uint64_t *data) {
  if (!g_cl) return -1;
  uint64_t d = 0;
  const unsigned r = g_cl->host_read(addr, size, d, false);
  *data = d;
  return r == 0 ? 0 : -1;
}

// An nj_memerr or nj_memerr_addr read while the model's last logged error may still be on
// its way in the design (the log is imprecise): the design's value must be one the model's
// log held since that error was in flight; the model follows once the design shows its
// own value.
void memerr_check(unsigned h, uint32_t pc, uint32_t csr, const std::vector<uint32_t> &ok,
                  uint32_t data) {
  if (ok.empty()) return;
  if (std::find(ok.begin(), ok.end(), data) == ok.end()) {
    error(h, "pc 0x%08" PRIx32 ": CSR 0x%03" PRIx32 " design 0x%08" PRIx32
          ", model 0x%08" PRIx32 " (no state of the model's log)", pc, csr, data, ok.back());
    return;
  }
  g_cl->hart(h).memerr_observed(csr, data);
}

// Follows the interrupt levels the model knows: every change of one since the last call
// advances that bit's change count (a level changes at most once per model event: one
// store, one host write, one change of the bench's lines). Called after every event that
// can change a source.
void irq_track() {
  for (unsigned h = 0; h < g_sb.size(); h++) {
    HartSb &s = g_sb[h];
    const uint32_t lv = g_cl->hart(h).known_irq_levels();
    const uint32_t changed = lv ^ s.irq_level;
    for (unsigned b = 0; b < 32; b++) {
      if ((changed >> b) & 1u) s.irq_epoch[b]++;
    }
    s.irq_level = lv;
  }
}

// A read of mip returned the design's value v: the known levels it shows pending, which the
// model also has pending, are seen by the core from now on (until the model changes them).
void irq_mip_observed(unsigned h, uint32_t v) {
  HartSb &s = g_sb[h];
  const uint32_t seen = v & s.irq_level & nj::Hart::kIrqKnownMask;
  for (unsigned b = 0; b < 32; b++) {
    if ((seen >> b) & 1u) s.irq_seen_epoch[b] = s.irq_epoch[b];
  }
  s.irq_seen |= seen;
}

// The known levels the core sees pending now: seen in a mip read and unchanged since.
uint32_t irq_visible(unsigned h) {
  HartSb &s = g_sb[h];
  uint32_t v = 0;
  for (unsigned b = 0; b < 32; b++) {
    const bool valid = ((s.irq_seen >> b) & 1u) && s.irq_seen_epoch[b] == s.irq_epoch[b];
    if (valid && ((s.irq_level >> b) & 1u)) v |= 1u << b;
  }
  return v;
}

// A hart's DMA launch takes the transfer ID the design returned.
void bind(unsigned h, uint32_t id) {
  const std::string msg = g_cl->dma().bind_launch(h, id);
  if (!msg.empty()) error(h, "%s", msg.c_str());
}

void match_issue(unsigned h) {
  HartSb &s = g_sb[h];
  while (!s.exp_issue.empty() && !s.got_issue.empty()) {
    const uint32_t e = s.exp_issue.front();
    const uint32_t g = s.got_issue.front();
    s.exp_issue.pop_front();
    s.got_issue.pop_front();
    if (e != g) error(h, "FP issue: design 0x%08" PRIx32 ", model 0x%08" PRIx32, g, e);
  }
}

void match_fpwb(unsigned h) {
  HartSb &s = g_sb[h];
  for (auto g = s.got_fpwb.begin(); g != s.got_fpwb.end();) {
    bool found = false;
    for (auto e = s.exp_fpwb.begin(); e != s.exp_fpwb.end(); ++e) {
      if (e->rd != g->rd) continue;
      if (e != s.exp_fpwb.begin()) s.fp_ooo++;
      if ((e->data & fp_mask()) != (g->data & fp_mask())) {
        error(h, "FP write f%u: design 0x%016" PRIx64 ", model 0x%016" PRIx64, g->rd, g->data,
              e->data);
      }
      s.last_fpwb[g->rd & 31u] = g->data;
      s.have_fpwb[g->rd & 31u] = true;
      s.exp_fpwb.erase(e);
      found = true;
      break;
    }
    if (found) {
      g = s.got_fpwb.erase(g);
    } else {
      ++g;
    }
  }
}

}  // namespace

extern "C" {

// Creates the model. cfg_sel: 0 edge_main, 1 sensor_node.
int nj_sb_init(int cfg_sel, int hart_id_base) {
  nj::Cfg cfg = nj::Cfg::select(static_cast<unsigned>(cfg_sel));
  cfg.hart_id_base = static_cast<uint32_t>(hart_id_base);
  g_cl = std::make_unique<nj::Cluster>(cfg);
  g_flen = cfg.flen;
  for (unsigned h = 0; h < cfg.num_harts; h++) g_cl->hart(h).set_lockstep(true);
  g_cl->dma().lockstep = true;
  g_sb.assign(cfg.num_harts, HartSb());
  irq_track();
  g_errors = 0;
  g_mem_mismatches = 0;
  nj_host_set_ref_read(ref_read);
  return static_cast<int>(cfg.num_harts);
}

// A host write the design accepted (applied at its W handshake, in host order).
void nj_sb_host_write(int addr, int size, long long data) {
  if (!g_cl) return;
  g_cl->host_write(static_cast<uint32_t>(addr), static_cast<unsigned>(size),
                   static_cast<uint64_t>(data));
  irq_track();
}

// One integer commit or trap record.
int nj_sb_int(int hart, int pc, int insn, int trap, int cause, int rd_we, int rd_late, int rd,
              int data) {
  if (!g_cl) return 0;
  const unsigned h = static_cast<unsigned>(hart);
  HartSb &s = g_sb[h];
  nj::Hart &ht = g_cl->hart(h);
  const int before = g_errors;
  s.commits++;
  nj::Step st;
  const uint32_t ucause = static_cast<uint32_t>(cause);
  if (trap && (ucause >> 31)) {
    const unsigned code = ucause & 0x1fu;
    const bool wfi = s.after_wfi;
    s.after_wfi = false;
    std::string why;
    const uint32_t visible = irq_visible(h);
    if (!ht.take_interrupt_code(code, visible, st, why)) {
      error(h, "design took interrupt %u displacing pc 0x%08x; model: %s", code, pc,
            why.c_str());
      return g_errors - before;
    }
    // A source of lower priority seen pending and enabled: the take depended on priority.
    if ((visible & ht.mie() & ~(1u << code)) != 0) s.irq_prio_checks++;
    s.irqs++;
    s.irq_class[code == 3 ? 0 : code == 7 ? 1 : code == 11 ? 2 : 3]++;
    if (s.irq_depth > 0) s.irq_nested++;
    if (wfi) s.irq_in_wfi++;
    s.irq_depth++;
    if (st.pc != static_cast<uint32_t>(pc)) {
      error(h, "interrupt %u displaced pc 0x%08x, model's next pc 0x%08" PRIx32, code, pc, st.pc);
    }
    return g_errors - before;
  }
  if (!trap && static_cast<uint32_t>(insn) == 0x30200073u && s.irq_depth > 0) s.irq_depth--;
  s.after_wfi = !trap && static_cast<uint32_t>(insn) == 0x10500073u;
  if (!ht.running()) {
    error(h, "commit at pc 0x%08x while the model's hart is parked", pc);
    return g_errors - before;
  }
  ht.step(st);
  irq_track();
  const bool launch = g_cl->dma().take_launch(h);
  if (!st.valid) {
    error(h, "commit at pc 0x%08x where the model's hart waits", pc);
    return g_errors - before;
  }
  if (st.dbg_entry) {
    error(h, "pc 0x%08x: the design %s an ebreak at which the model enters Debug Mode "
          "(dcsr.ebreakm set by the debugger)", pc, trap ? "trapped at" : "committed");
    return g_errors - before;
  }
  // The word of an instruction access fault is not known: the data of an error line are
  // undefined (fetch chapter, errors).
  const bool insn_known = !(st.trap && st.cause == 1);
  if (st.pc != static_cast<uint32_t>(pc) ||
      (insn_known && st.insn != static_cast<uint32_t>(insn))) {
    error(h, "commit pc 0x%08x insn 0x%08x, model pc 0x%08" PRIx32 " insn 0x%08" PRIx32, pc,
          insn, st.pc, st.insn);
  }
  if (trap && st.trap && st.cause != ucause) {
    error(h, "pc 0x%08x: exception cause design %u, model %" PRIu32, pc, ucause, st.cause);
  }
  if (static_cast<bool>(trap) != st.trap) {
    if (trap && !st.trap) {
      error(h, "pc 0x%08x: design trapped, model did not", pc);
    } else {
      error(h, "pc 0x%08x: model trapped (mcause %" PRIu32 "), design did not", pc, st.cause);
    }
  }
  if (!st.trap) {
    const bool model_we = st.rd_we;
    const bool design_we = rd_we || rd_late;
    if (model_we != design_we || (model_we && st.rd != static_cast<uint32_t>(rd))) {
      error(h, "pc 0x%08x: rd write design %d x%d, model %d x%" PRIu32, pc, design_we ? 1 : 0,
            rd, model_we ? 1 : 0, st.rd);
    } else if (rd_late) {
      s.late.push_back(LateWrite{st.rd, st.rd_val, st.rd_volatile, st.pc, st.amo_deferred,
                                 st.amo_addr, st.amo_f5, st.amo_src, launch, st.memerr_csr,
                                 st.memerr_ok, st.mip_read, st.tcdm_load, st.mem_addr,
                                 st.mem_size, st.load_f3, st.load_seq});
    } else if (rd_we) {
      if (launch) bind(h, static_cast<uint32_t>(data));
      if (st.amo_deferred) {
        ht.apply_amo(st.amo_addr, st.amo_f5, st.amo_src, static_cast<uint32_t>(data));
      }
      if (st.rd_volatile) {
        ht.set_x(st.rd, static_cast<uint32_t>(data));
        memerr_check(h, st.pc, st.memerr_csr, st.memerr_ok, static_cast<uint32_t>(data));
        if (st.mip_read) irq_mip_observed(h, static_cast<uint32_t>(data));
      } else if (st.rd_val != static_cast<uint32_t>(data)) {
        error(h, "pc 0x%08x: x%d design 0x%08x, model 0x%08" PRIx32, pc, rd, data, st.rd_val);
      }
    }
  }
  if (launch && (st.trap || !(rd_we || rd_late) || st.rd == 0)) g_cl->dma().bind_launch_own(h);
  for (uint32_t w : st.fp_issue) s.exp_issue.push_back(w);
  s.stream_pops = ht.stream_accesses;
  for (const nj::FpWrite &w : st.fp_wb) s.exp_fpwb.push_back(w);
  match_issue(h);
  match_fpwb(h);
  return g_errors - before;
}

// One late integer write-back record.
int nj_sb_int_wb(int hart, int rd, int data) {
  if (!g_cl) return 0;
  const unsigned h = static_cast<unsigned>(hart);
  HartSb &s = g_sb[h];
  const int before = g_errors;
  s.late_writes++;
  for (auto it = s.late.begin(); it != s.late.end(); ++it) {
    if (it->rd != static_cast<uint32_t>(rd)) continue;
    if (it->dma_launch) bind(h, static_cast<uint32_t>(data));
    if (it->amo) {
      g_cl->hart(h).apply_amo(it->amo_addr, it->amo_f5, it->amo_src,
                              static_cast<uint32_t>(data));
    }
    if (it->vol) {
      g_cl->hart(h).set_x(it->rd, static_cast<uint32_t>(data));
      memerr_check(h, it->pc, it->memerr_csr, it->memerr_ok, static_cast<uint32_t>(data));
      if (it->mip_read) irq_mip_observed(h, static_cast<uint32_t>(data));
    } else if (it->data != static_cast<uint32_t>(data)) {
      // A load that reached its bank after another hart's store that the model committed
      // after the load's commit: the design's value must be the one that store left.
      nj::Hart &ht = g_cl->hart(h);
      if (it->tcdm_load &&
          g_cl->stored_since(h, it->load_addr, it->load_size, it->load_seq) &&
          ht.tcdm_load_value(it->load_addr, it->load_size, it->load_f3) ==
              static_cast<uint32_t>(data)) {
        ht.set_x(it->rd, static_cast<uint32_t>(data));
        s.later_store_loads++;
      } else {
        error(h, "late write x%d (pc 0x%08" PRIx32 "): design 0x%08x, model 0x%08" PRIx32, rd,
              it->pc, data, it->data);
      }
    }
    s.late.erase(it);
    return g_errors - before;
  }
  error(h, "late write x%d = 0x%08x without a pending instruction", rd, data);
  return g_errors - before;
}

int nj_sb_fp_issue(int hart, int insn) {
  if (!g_cl) return 0;
  const unsigned h = static_cast<unsigned>(hart);
  const int before = g_errors;
  if (!is_fp_issue_class(static_cast<uint32_t>(insn))) return 0;
  g_sb[h].fp_issues++;
  g_sb[h].got_issue.push_back(static_cast<uint32_t>(insn));
  match_issue(h);
  return g_errors - before;
}

int nj_sb_fp_wb(int hart, int rd, long long data) {
  if (!g_cl) return 0;
  const unsigned h = static_cast<unsigned>(hart);
  const int before = g_errors;
  g_sb[h].fp_writes++;
  g_sb[h].got_fpwb.push_back(nj::FpWrite{static_cast<uint32_t>(rd), static_cast<uint64_t>(data)});
  match_fpwb(h);
  return g_errors - before;
}

// End of test: every queue drained. Prints per-hart statistics.
int nj_sb_final() {
  if (!g_cl) return 0;
  for (unsigned h = 0; h < g_sb.size(); h++) {
    HartSb &s = g_sb[h];
    match_issue(h);
    match_fpwb(h);
    if (!s.late.empty()) {
      error(h, "%zu late integer write-backs never arrived (first x%" PRIu32
            ", pc 0x%08" PRIx32 ")",
            s.late.size(), s.late.front().rd, s.late.front().pc);
    }
    if (!s.exp_issue.empty()) {
      error(h, "%zu FP issue records expected but not seen (first 0x%08" PRIx32 ")",
            s.exp_issue.size(), s.exp_issue.front());
    }
    if (!s.got_issue.empty()) {
      error(h, "%zu FP issue records the model did not expect (first 0x%08" PRIx32 ")",
            s.got_issue.size(), s.got_issue.front());
    }
    if (!s.exp_fpwb.empty()) {
      error(h, "%zu FP writes expected but not seen (first f%" PRIu32 ")", s.exp_fpwb.size(),
            s.exp_fpwb.front().rd);
    }
    if (!s.got_fpwb.empty()) {
      error(h, "%zu FP writes the model did not expect (first f%" PRIu32 ")", s.got_fpwb.size(),
            s.got_fpwb.front().rd);
    }
    if (s.commits) {
      std::printf("SB: hart %u: %" PRIu64 " commits, %" PRIu64 " late write-backs (%" PRIu64
                  " loads of a store committed after them), %" PRIu64 " FP issues, %" PRIu64
                  " FP writes, %" PRIu64 " interrupts (%" PRIu64
                  " with a lower-priority source seen pending)\n",
                  h, s.commits, s.late_writes, s.later_store_loads, s.fp_issues, s.fp_writes,
                  s.irqs, s.irq_prio_checks);
    }
  }
  return g_errors;
}

// Cover counts of the trace scoreboard for the test plan's trace.* cover points.
long long nj_sb_cover(int point) {
  long long n = 0;
  for (const HartSb &s : g_sb) {
    switch (point) {
      case 0: n += static_cast<long long>(s.fp_ooo); break;
      case 1: n += static_cast<long long>(s.late_writes); break;
      case 2: n += static_cast<long long>(s.irqs); break;
      case 3: n += static_cast<long long>(s.stream_pops); break;
      case 4: case 5: case 6: case 7:
        n += static_cast<long long>(s.irq_class[point - 4]);
        break;
      case 8: n += static_cast<long long>(s.irq_nested); break;
      case 9: n += static_cast<long long>(s.irq_in_wfi); break;
      default: break;
    }
  }
  return n;
}

int nj_sb_errors() { return g_errors; }

// The test bench made the TCDM word at byte address addr uncorrectable.
void nj_sb_tcdm_poison(int addr) {
  if (g_cl) g_cl->mem().poison(static_cast<uint32_t>(addr));
}

// The cluster's reset under traffic: the model's harts and control block return to reset
// (TCDM contents kept), every pending comparison is dropped; errors so far are kept.
void nj_sb_reset() {
  if (!g_cl) return;
  // dscratch0 has no reset (debug chapter): a value the model knows is kept.
  std::vector<std::pair<uint32_t, uint32_t>> dscratch(g_sb.size());
  for (unsigned h = 0; h < g_sb.size(); h++) {
    g_cl->hart(h).dbg_reg_expect(nj::Hart::kCsrDscratch0, dscratch[h].first,
                                 dscratch[h].second);
  }
  g_cl->reset_keep_memory();
  for (unsigned h = 0; h < g_sb.size(); h++) {
    if (dscratch[h].second) g_cl->hart(h).dbg_csr_write(nj::Hart::kCsrDscratch0, dscratch[h].first);
  }
  g_sb.assign(g_cl->cfg().num_harts, HartSb());
  irq_track();
}

// External interrupt lines driven by the bench (bit per hart).
void nj_sb_ext_irq(int mask) {
  if (!g_cl) return;
  g_cl->set_ext_irq(static_cast<uint32_t>(mask));
  irq_track();
}

int nj_sb_mem_mismatches() { return g_mem_mismatches; }

// External-memory image for the narrow master's memory agent and the model: loads the
// file into the model; nj_sb_ext_byte hands its bytes to the agent one at a time.
std::vector<std::pair<uint32_t, uint8_t>> g_ext_bytes;
int nj_sb_ext_image(const char *path) {
  g_ext_bytes.clear();
  if (!g_cl || !g_cl->load_ext_image(path, &g_ext_bytes)) return -1;
  return static_cast<int>(g_ext_bytes.size());
}
int nj_sb_ext_byte(int i, int *addr, int *data) {
  if (i < 0 || static_cast<size_t>(i) >= g_ext_bytes.size()) return 0;
  *addr = static_cast<int>(g_ext_bytes[static_cast<size_t>(i)].first);
  *data = g_ext_bytes[static_cast<size_t>(i)].second;
  return 1;
}
// An external range the memory agent answers with an error.
void nj_sb_ext_err(int lo, int hi) {
  if (g_cl) g_cl->mem().add_ext_err(static_cast<uint32_t>(lo), static_cast<uint32_t>(hi));
}

// Next run of 64-bit TCDM words with at least one byte the model has defined, at or after
// byte address from: [lo, hi) as byte addresses. Returns 0 when there is none.
int nj_sb_mem_range(int from, int *lo, int *hi) {
  if (!g_cl) return 0;
  g_cl->dma().flush();
  const uint32_t base = g_cl->cfg().cluster_base;
  const uint32_t n = g_cl->mem().tcdm_bytes();
  auto word_defined = [&](uint32_t w) {
    for (uint32_t i = 0; i < 8; i++) {
      if (g_cl->mem().tcdm_defined(base + w + i)) return true;
    }
    return false;
  };
  const uint32_t f = static_cast<uint32_t>(from);
  uint32_t w = (f < base) ? 0 : ((f - base) & ~7u);
  while (w < n && !word_defined(w)) w += 8;
  if (w >= n) return 0;
  uint32_t e = w;
  while (e < n && word_defined(e)) e += 8;
  *lo = static_cast<int>(base + w);
  *hi = static_cast<int>(base + e);
  return 1;
}

// Compares one 64-bit TCDM word read by the host with the model's defined bytes.
int nj_sb_mem_check(int addr, long long data) {
  if (!g_cl) return 0;
  const uint32_t a = static_cast<uint32_t>(addr) & ~7u;
  int bad = 0;
  for (unsigned i = 0; i < 8; i++) {
    if (!g_cl->mem().in_tcdm(a + i, 1) || !g_cl->mem().tcdm_defined(a + i)) continue;
    const uint8_t m = static_cast<uint8_t>(g_cl->mem().read_tcdm(a + i, 1));
    const uint8_t d = static_cast<uint8_t>(static_cast<uint64_t>(data) >> (8 * i));
    if (m != d) bad++;
  }
  if (bad) {
    g_mem_mismatches++;
    if (g_mem_mismatches <= kMaxMemMessages) {
      std::printf("MEM SB ERROR: 0x%08" PRIx32 ": design 0x%016llx, model 0x%016" PRIx64 "\n",
                  a, static_cast<unsigned long long>(data), g_cl->mem().read_tcdm(a, 8));
    } else if (g_mem_mismatches == kMaxMemMessages + 1) {
      std::printf("MEM SB: further mismatching words are counted, not printed\n");
    }
  }
  return bad ? 1 : 0;
}

// ---- DMA hooks ------------------------------------------------------------------------
// A host read of the DMA window the design answered (launch reads have side effects).
void nj_sb_host_read(int addr, int size) {
  if (!g_cl) return;
  uint64_t d = 0;
  g_cl->host_read(static_cast<uint32_t>(addr), static_cast<unsigned>(size), d);
}

// Settings of the DMA port's memory agent: fill pattern and error ranges (resp 2 or 3).
void nj_sb_dma_fill(int fill) {
  if (g_cl) g_cl->dma().set_fill(fill != 0);
}

void nj_sb_dma_err_range(int lo, int hi, int resp) {
  if (g_cl) {
    g_cl->dma().add_error_range(static_cast<uint32_t>(lo), static_cast<uint32_t>(hi),
                                static_cast<unsigned>(resp));
  }
}

namespace {
std::unordered_set<uint32_t> g_ext_seen;
}

// One byte the DMA wrote into the port's memory (end of test): compared with the model
// where the model defines it. Returns 1 on a mismatch.
int nj_sb_dma_ext_check(int addr, int data) {
  if (!g_cl) return 0;
  const uint32_t a = static_cast<uint32_t>(addr);
  g_cl->dma().flush();
  g_ext_seen.insert(a);
  if (!g_cl->dma().ext_defined(a)) return 0;
  const uint8_t m = g_cl->dma().ext_read(a);
  if (m != static_cast<uint8_t>(data)) {
    g_errors++;
    if (g_errors <= kMaxMessages) {
      std::printf("SB ERROR: DMA memory 0x%08" PRIx32 ": design 0x%02x, model 0x%02x\n", a,
                  data & 0xff, m);
    }
    return 1;
  }
  return 0;
}

// Bytes the model's DMA wrote that the port's memory never received; counts as errors.
int nj_sb_dma_ext_final() {
  if (!g_cl) return 0;
  g_cl->dma().flush();
  int missing = 0;
  for (const auto &kv : g_cl->dma().ext_written()) {
    if (g_cl->dma().ext_defined(kv.first) && !g_ext_seen.count(kv.first)) {
      if (missing == 0) {
        std::printf("SB ERROR: DMA memory 0x%08" PRIx32 " written by the model, not by the design\n",
                    kv.first);
      }
      missing++;
    }
  }
  if (missing) g_errors++;
  std::printf("SB: DMA memory: %zu bytes written by the design, %zu by the model, %" PRIu64
              " transfers launched\n", g_ext_seen.size(), g_cl->dma().ext_written().size(),
              g_cl->dma().launched());
  return missing;
}

// Debug following: a debugger wrote a GPR (or FPR) of the halted hart through an abstract
// command that completed without cmderr; the model's hart adopts the value, so that the
// lock-step comparison of the instructions after the resume stays valid.
void nj_sb_dbg_gpr(int hart, int rd, int data) {
  if (!g_cl || hart < 0 || static_cast<size_t>(hart) >= g_sb.size()) return;
  g_cl->hart(static_cast<unsigned>(hart)).set_x(static_cast<unsigned>(rd) & 31u,
                                                static_cast<uint32_t>(data));
}

void nj_sb_dbg_fpr(int hart, int rd, long long data) {
  if (!g_cl || hart < 0 || static_cast<size_t>(hart) >= g_sb.size()) return;
  g_cl->hart(static_cast<unsigned>(hart)).set_f(static_cast<unsigned>(rd) & 31u,
                                                static_cast<uint64_t>(data));
}

// Debug following of a halt (debug chapter, "FP subsystem and FREP on halt"): called once
// the hart reports halted, when its FP subsystem is idle. The FP instructions a halt request
// discarded (an aborted FREP loop and what was queued behind it) are exactly the expected FP
// issue records the design has not shown; they are dropped with their expected register
// writes, and every FP register whose expected writes were dropped takes the value of its
// last write the design showed (already compared). A register of the loop that the design
// never wrote cannot be followed: an error. Returns the number of dropped issue records.
int nj_sb_dbg_halt(int hart) {
  if (!g_cl || hart < 0 || static_cast<size_t>(hart) >= g_sb.size()) return 0;
  const unsigned h = static_cast<unsigned>(hart);
  HartSb &s = g_sb[h];
  match_issue(h);
  match_fpwb(h);
  if (!s.got_issue.empty() || !s.got_fpwb.empty()) {
    error(h, "halt: %zu FP issue and %zu FP write records of the design not matched",
          s.got_issue.size(), s.got_fpwb.size());
  }
  const int dropped = static_cast<int>(s.exp_issue.size());
  for (const nj::FpWrite &w : s.exp_fpwb) {
    const unsigned r = w.rd & 31u;
    if (!s.have_fpwb[r]) {
      error(h, "halt: f%u discarded before the design wrote it; the model cannot follow", r);
      continue;
    }
    g_cl->hart(h).set_f(r, s.last_fpwb[r]);
  }
  if (dropped) {
    std::printf("SB: hart %u: halt discarded %d FP instructions and %zu FP writes\n", h,
                dropped, s.exp_fpwb.size());
  }
  s.exp_issue.clear();
  s.exp_fpwb.clear();
  return dropped;
}

// Debug following: the debugger wrote dpc of the halted hart; it resumes there.
void nj_sb_dbg_pc(int hart, int pc) {
  if (!g_cl || hart < 0 || static_cast<size_t>(hart) >= g_sb.size()) return;
  g_cl->hart(static_cast<unsigned>(hart)).start(static_cast<uint32_t>(pc));
}

// Debug following: the debugger wrote a CSR of the halted hart (fcsr, frm, fflags, dcsr,
// dpc, dscratch0, ...) through an abstract command that completed without cmderr; the
// model's hart performs the same write as an M-mode csrrw would (side effects included; the
// debug registers with their fields' access rules).
// With kDbgCsrCheck in hart (nj_tb_model_csr_check): data is the value the debugger read
// from debug register csr; it is compared with the model's (Hart::dbg_reg_expect) in the
// bits the model knows, and a difference is a scoreboard error.
constexpr int kDbgCsrCheck = 0x10;
void nj_sb_dbg_csr(int hart, int csr, int data) {
  const bool check = (hart & kDbgCsrCheck) != 0;
  hart &= ~kDbgCsrCheck;
  if (!g_cl || hart < 0 || static_cast<size_t>(hart) >= g_sb.size()) return;
  const unsigned h = static_cast<unsigned>(hart);
  const uint32_t a = static_cast<uint32_t>(csr) & 0xfffu;
  const uint32_t d = static_cast<uint32_t>(data);
  if (!check) {
    g_cl->hart(h).dbg_csr_write(a, d);
    return;
  }
  uint32_t exp = 0;
  uint32_t known = 0;
  if (!g_cl->hart(h).dbg_reg_expect(a, exp, known)) {
    error(h, "debugger read of CSR 0x%03" PRIx32 ": the model checks dcsr, dpc and dscratch0 only",
          a);
  } else if (known == 0) {
    error(h, "debugger read of CSR 0x%03" PRIx32 " = 0x%08" PRIx32
          ": the model does not know it (no debugger write followed)", a, d);
  } else if (((d ^ exp) & known) != 0) {
    error(h, "debugger read of CSR 0x%03" PRIx32 ": design 0x%08" PRIx32 ", model 0x%08" PRIx32
          " (compared bits 0x%08" PRIx32 ")", a, d, exp, known);
  } else {
    std::printf("SB: hart %u: debugger read of CSR 0x%03" PRIx32 " = 0x%08" PRIx32
                " agrees with the model\n", h, a, d);
  }
}

}  // extern "C"
