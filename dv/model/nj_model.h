// Instruction-level model of the Nightjar-CC cluster.
//
// Harts (RV32IMAFD, Zicsr, M-mode traps, the stream extension and frep of the ISA chapter),
// the TCDM with its SECDED state, ECC log, scrubber and error injection (nj_memory.h), an
// external memory behind the narrow master, the DMA engine, and the control block's
// behaviour (boot address, wake, EOC and its host interrupt, MSIP, mtime/mtimecmp, barrier,
// counters). FP arithmetic is Berkeley SoftFloat 3
// with its RISC-V specialization (the build shipped inside Spike's Python package).
//
// The model runs stand-alone (harts round-robin, one instruction per step) or in lock step
// with the design, where the trace scoreboard steps a hart once per commit of the design.
#ifndef NJ_MODEL_H
#define NJ_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <algorithm>
#include <vector>

#include "nj_memory.h"

namespace nj {

// One FP register write expected in the design's FP write-back trace.
struct FpWrite {
  uint32_t rd;
  uint64_t data;
};

// Everything one step of a hart did, for the commit log and the trace scoreboard.
struct Step {
  bool valid = false;  // an instruction committed or trapped
  uint32_t pc = 0;
  uint32_t insn = 0;
  bool trap = false;
  uint32_t cause = 0;
  bool irq = false;  // an interrupt was taken before this instruction
  bool rd_we = false;
  uint32_t rd = 0;
  uint32_t rd_val = 0;
  bool rd_volatile = false;  // value the model cannot know (counters, timer)
  bool mip_read = false;     // a read of mip (lock step: the design's value shows its levels)
  bool dbg_entry = false;    // ebreak with dcsr.ebreakm: Debug Mode entry, no commit, no trap
  bool offloaded = false;  // offloaded to the FP subsystem
  std::vector<uint32_t> fp_issue;  // FP issue records (instruction words after staggering)
  std::vector<FpWrite> fp_wb;  // FP register writes
  bool mem_valid = false;
  uint32_t mem_addr = 0;
  bool mem_store = false;
  uint64_t mem_data = 0;
  unsigned mem_size = 0;
  // Lock step with several harts running: an SC whose memory effect waits for the design's
  // result (the bank's order of the harts' atomics decides it).
  bool amo_deferred = false;
  uint32_t amo_addr = 0;
  uint32_t amo_f5 = 0;
  uint32_t amo_src = 0;
  // Lock step: a read of nj_memerr (0x7C3) or nj_memerr_addr (0x7C2) while a logged error
  // may not yet be in the design's log (imprecise): the values the design may show, oldest
  // first, the model's own last (empty otherwise).
  uint32_t memerr_csr = 0;
  std::vector<uint32_t> memerr_ok;
  // Lock step: an integer load of a TCDM word whose value the model compares (not
  // volatile), with its funct3 and the cluster's commit sequence number at its commit.
  bool tcdm_load = false;
  uint32_t load_f3 = 0;
  uint64_t load_seq = 0;
};

class Cluster;

// Control block behaviour (registers chapter).
class Ctrl {
 public:
  explicit Ctrl(Cluster &cl);
  // Host or hart access; hart < 0 for the host. Returns Wait for a barrier read that has
  // to wait (the hart retries the instruction).
  Access read(int hart, uint32_t off, uint32_t &data);
  Access write(int hart, uint32_t off, uint32_t data, uint8_t be);
  bool irq_eoc() const { return (irq_status_ & irq_enable_ & 1u) != 0; }
  bool irq_dma() const { return (irq_status_ & irq_enable_ & 2u) != 0; }
  bool irq_err() {
    sync_ecc();
    return (irq_status_ & irq_enable_ & 4u) != 0;
  }
  // IRQ_STATUS.err from the TCDM model's uncorrectable errors.
  void sync_ecc();
  bool msip(unsigned h) const { return msip_[h] & 1u; }
  bool mtip(unsigned h) const { return mtime_ >= mtimecmp_[h]; }
  bool wake_irq(unsigned h) const { return (wake_irq_ >> h) & 1u; }
  void tick(uint64_t n) { mtime_ += n; }
  void eoc_event();
  void dma_event(bool err);  // a DMA transfer completed (failed when err)
  // The cluster's reset: every register to its reset value.
  void reset();
  void ecc_err_event();      // an uncorrectable TCDM word was read (IRQ_STATUS.err)
  uint32_t boot_addr() const { return boot_addr_; }
  bool barrier_waiting(unsigned h) const { return (barrier_arrived_ >> h) & 1u; }

 private:
  Cluster &cl_;
  uint32_t boot_addr_;
  uint32_t run_ = 0;
  uint32_t wake_irq_ = 0;
  uint32_t eoc_[8] = {};
  uint32_t eoc_done_ = 0;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t msip_[8] = {};
  uint64_t mtime_ = 0;
  uint64_t mtimecmp_[8];
  uint32_t barrier_mask_ = 0xff;
  uint32_t barrier_arrived_ = 0;
  uint32_t barrier_count_ = 0;
  uint32_t barrier_release_ = 0;  // harts whose barrier read may complete
  uint32_t perf_ctrl_ = 1;
  std::array<std::array<uint64_t, 8>, 8> perf_shadow_ = {};
  std::array<uint64_t, 7> perf_cluster_shadow_ = {};
  uint32_t qch_timeout_ = 256;  // QCH_TIMEOUT
};

// DMA engine behaviour (DMA chapter) and the memory behind the DMA's AXI port.
class Dma {
 public:
  explicit Dma(Cluster &cl);
  // Accesses at offset off of the DMA window; requester is the hart index, -1 the host.
  Access read(int requester, uint32_t off, uint32_t &data, bool &vol);
  Access write(int requester, uint32_t off, uint32_t data);
  // Level of hart h's DMA interrupt (mip bit 18).
  bool hart_irq(unsigned h);
  // Completes every launched transfer (end of test, observations of completion).
  void flush();
  // Cluster reset: registers, queue and IDs to their reset values (memory kept).
  void reset();
  // Memory behind the DMA port: the test bench agent's settings.
  void set_fill(bool f) { fill_ = f; }
  void add_error_range(uint32_t lo, uint32_t hi, unsigned resp);
  bool ext_defined(uint32_t a) const;
  uint8_t ext_read(uint32_t a) const;
  const std::unordered_map<uint32_t, uint8_t> &ext_written() const { return ext_; }
  static uint8_t fill_byte(uint32_t a);
  uint64_t launched() const { return launched_; }
  // Lock step: a hart's launch takes its transfer ID from the design. The launch read
  // (performed at the hart's commit) checks the descriptor and holds it; bind_launch gives
  // it the ID the design returned to that hart, so that the model's queue, IDs and ABORT
  // by ID follow the design's order of the requesters' launches. Returns a message when
  // the design's answer contradicts the model's check, else an empty string.
  bool lockstep = false;
  bool take_launch(unsigned hart);  // this hart's last access created a launch to bind
  std::string bind_launch(unsigned hart, uint32_t id);
  void bind_launch_own(unsigned hart);  // the ID was not written back (rd = x0)

 private:
  struct Set {
    uint32_t src = 0, dst = 0, len = 0, reps1 = 1, src_stride1 = 0, dst_stride1 = 0;
    uint32_t reps2 = 1, src_stride2 = 0, dst_stride2 = 0;
    uint32_t irq_enable = 0, irq_status = 0, last_id = 0;
  };
  struct Desc {
    uint32_t src = 0, dst = 0, len = 0, reps1 = 1, reps2 = 1;
    int32_t src_stride1 = 0, dst_stride1 = 0, src_stride2 = 0, dst_stride2 = 0;
    unsigned set = 0;
    uint32_t seq = 0;
    uint32_t abort_cause = 0;
  };
  struct ErrRange {
    uint32_t lo, hi;
    unsigned resp;
  };
  static constexpr unsigned kQueueDepth = 8;
  bool in_window(uint32_t a) const;
  uint32_t check(const Desc &d) const;
  uint32_t launch(unsigned set, int requester);
  void enqueue(Desc d);
  uint32_t run_checks(const Desc &d);
  uint32_t axi_error(const Desc &d, uint32_t axi_addr) const;
  unsigned resp_for(uint64_t lo, uint64_t hi) const;
  void copy(const Desc &d, bool undefined);
  void complete_one();
  void finish(const Desc &d, uint32_t cause);
  void abort(uint32_t id);
  uint32_t status_word() const;

  Cluster &cl_;
  std::vector<Set> sets_;
  std::deque<Desc> queue_;
  std::deque<Desc> recent_;  // the last completed transfers (abort races)
  std::vector<uint32_t> xfer_status_;
  struct Pending {
    bool valid = false;
    bool fresh = false;
    Desc desc;
    uint32_t cause = 0;
  };
  Pending pending_[8];
  uint32_t next_seq_ = 0;
  uint32_t done_id_ = 0xffff;
  uint64_t launched_ = 0;
  uint64_t completed_ = 0;
  bool fill_ = false;
  std::vector<ErrRange> err_ranges_;
  std::unordered_map<uint32_t, uint8_t> ext_;
  std::unordered_set<uint32_t> ext_undef_;
};

// One stream unit (stream chapter): configuration registers, a running and a shadow job.
// An affine job's element is at base + sum(i[d] * stride[d]). An indirect job (idx_cfg
// INDIRECT set at the launch, 1-D or 2-D) walks an index array that way and its element is
// at data_base + (index << SHIFT), the index read from the TCDM when the element is used.
class Stream {
 public:
  struct Job {
    bool write = false;
    unsigned dims = 1;
    uint32_t base = 0;
    uint32_t repeat = 0;
    uint32_t bound[4] = {};
    int32_t stride[4] = {};
    uint32_t idx[4] = {};
    uint32_t rep = 0;
    bool err = false;
    bool launch_err = false;  // configuration error found at the launch: element 0 is bad
    bool indirect = false;
    unsigned idx_bytes = 0;  // 1, 2 or 4
    unsigned shift = 0;
    uint32_t data_base = 0;
  };
  // One element of the running job as the FP subsystem sees it.
  struct Elem {
    uint32_t addr = 0;  // data byte address
    bool write = false;
    bool first = false;  // first delivery of the element (of its repeat + 1)
    bool err = false;    // error element: a gather pop aborts, a scatter writes nothing
    bool scatter_err = false;  // scatter error element: also the sticky bus error
  };
  // idx_cfg fields (register 10).
  static constexpr uint32_t kIdxSizeMask = 0x3u;
  static constexpr unsigned kIdxShiftLsb = 4;
  static constexpr uint32_t kIdxShiftMask = 0x7u;
  static constexpr uint32_t kIdxIndirect = 1u << 8;
  static constexpr uint32_t kIdxCfgMask = 0x173u;
  Stream(const Cfg &cfg, unsigned index) : cfg_(cfg), index_(index) {}
  uint32_t cfg_read(unsigned reg) const;
  // Returns false when the launch must wait (shadow job full).
  bool cfg_write(unsigned reg, uint32_t value);
  // Current element of the running job; false when there is none. Checks the addresses
  // (configuration errors end a read job at the failing element and make a write job
  // discard the rest) and reads the index of an indirect job from mem.
  bool next_elem(const Memory &mem, Elem &e);
  // Next element address of the running job (affine view, no checks); false when none.
  bool next_addr(uint32_t &addr, bool &write, bool &first_of_repeat);
  void advance();
  // A scatter element was not written (error element or error response): ERROR.
  void note_write_error() { error_ = true; }
  void discard() { jobs_.clear(); }
  // Addresses of the next n elements of affine read jobs whose TCDM read has not been
  // delivered yet, in order: what the unit has prefetched when its FIFO is full.
  void lookahead(unsigned n, std::vector<uint32_t> &addrs) const;
  bool lockstep = false;  // never refuse a launch: the model consumes jobs architecturally
  bool idle() const { return jobs_.empty(); }
  uint64_t read_buffer = 0;  // element delivered for repeats

 private:
  uint32_t walk_addr(const Job &j) const;
  Cfg cfg_;
  unsigned index_;
  uint32_t repeat_ = 0;
  uint32_t bound_[4] = {};
  int32_t stride_[4] = {};
  uint32_t last_rptr_[4] = {};
  uint32_t last_wptr_[4] = {};
  uint32_t idx_cfg_ = 0;
  uint32_t data_base_ = 0;
  bool done_ = false;
  bool error_ = false;
  std::deque<Job> jobs_;
};

// One hart.
class Hart {
 public:
  Hart(Cluster &cl, unsigned index);
  void reset();
  void start(uint32_t pc);
  // Executes one instruction (or takes one interrupt first when take_irq). Fills st.
  void step(Step &st);
  // Lock step: the design entered a trap vector for an interrupt.
  bool take_interrupt(Step &st);
  // Interrupt codes, highest priority first (core chapter, interrupts): MEI, MSI, MTI, then
  // the local interrupts wake, DMA, bus error and FP idle.
  static constexpr unsigned kIrqPriority[7] = {11, 3, 7, 19, 18, 17, 16};
  // Interrupt levels the model knows independently of the design's timing, as mip bits:
  // MEIP (the bench's irq_ext_i), MSIP (the control block's MSIP), MTIP (mtime >= mtimecmp
  // with the model's mtime, which in lock step does not advance: a lower bound of the
  // design's, so a set bit is certain and a clear bit is not), wake (WAKE_IRQ_STATUS). The
  // DMA (18), bus-error (17) and FP-idle (16) levels depend on the design's timing.
  static constexpr uint32_t kIrqKnownMask = (1u << 3) | (1u << 7) | (1u << 11) | (1u << 19);
  uint32_t known_irq_levels() const;
  // Lock step: the design took interrupt `code` before the model's next instruction. Takes
  // it when the model's state allows it (mstatus.MIE, mie, no frep window, pending where
  // the model knows the source: MSIP, MEIP, wake) and no source of higher priority in
  // `visible` (mip bits the scoreboard knows the core sees pending) is enabled in mie; else
  // returns false and the reason in why.
  bool take_interrupt_code(unsigned code, uint32_t visible, Step &st, std::string &why);
  uint32_t pending_irqs() const;
  uint32_t mie() const { return mie_; }
  bool running() const { return running_; }
  bool sleeping() const { return sleeping_; }
  void set_sleeping(bool s) { sleeping_ = s; }
  uint32_t pc() const { return pc_; }
  uint32_t index() const { return index_; }
  uint32_t mtvec() const { return mtvec_; }
  uint64_t instret() const { return minstret_; }
  uint64_t fp_ops() const { return fp_ops_; }
  uint32_t x(unsigned r) const { return x_[r]; }
  // The value an integer load (funct3 f3) of TCDM bytes [addr, addr + size) returns from
  // the model's memory now.
  uint32_t tcdm_load_value(uint32_t addr, unsigned size, uint32_t f3) const;
  // Lock step: adopt a value the model cannot know (counter, timer, status reads).
  void set_x(unsigned r, uint32_t v) {
    if (r != 0) x_[r] = v;
  }
  bool irq_would_be_taken() const {
    return ((mstatus_ >> 3) & 1u) && (pending_irqs() & mie_) != 0;
  }
  bool in_frep_window() const { return frep_.active; }
  uint32_t fpstat() const { return fpstat_; }
  // Lock step: the design's value of an nj_memerr read the model marked volatile
  // (Step::memerr_ok): once the design shows the model's log, its reads are compared again.
  void memerr_observed(uint32_t csr, uint32_t design_val);
  // Lock step: the memory effect of a deferred SC (Step::amo_deferred) given the result
  // the design returned.
  void apply_amo(uint32_t addr, uint32_t f5, uint32_t src, uint32_t design_rd);
  uint64_t f(unsigned r) const { return f_[r]; }
  // Debug following: a value a debugger wrote into the halted hart's FP register.
  void set_f(unsigned r, uint64_t v) { f_[r & 31u] = v; }
  // Debug following: a CSR a debugger wrote (as an M-mode csrrw, with its side effects;
  // an FP CSR write sets mstatus.FS to Dirty unless it is Off, debug chapter). The core
  // debug registers dcsr, dpc and dscratch0 take the debugger's value with their fields'
  // access rules (debug chapter, core debug registers); a dpc write is where the hart
  // resumes.
  bool dbg_csr_write(uint32_t csr, uint32_t v) {
    if (csr >= kCsrDcsr && csr <= kCsrDscratch0) return dbg_reg_write(csr, v);
    if (csr < 0x001 || csr > 0x003) return csr_write(csr, v);
    if (csr != 0x002) fflags_ = v & 0x1fu;
    if (csr == 0x002) frm_ = v & 7u;
    if (csr == 0x003) frm_ = (v >> 5) & 7u;
    if (mstatus_ & (3u << 13)) mstatus_ |= 3u << 13;
    return true;
  }
  // Debug following: the value of dcsr, dpc or dscratch0 the model expects a debugger to
  // read from the halted hart, and the bits of it the model knows (dcsr.cause is written by
  // the design's Debug Mode entry, which the model does not see; dpc is the PC at which the
  // model's hart continues, the boot address for a parked hart; dscratch0 is known once a
  // debugger's write was followed). Returns false for any other CSR.
  bool dbg_reg_expect(uint32_t csr, uint32_t &value, uint32_t &known) const;
  uint32_t dcsr() const { return dcsr_; }
  static constexpr uint32_t kCsrDcsr = 0x7b0;
  static constexpr uint32_t kCsrDpc = 0x7b1;
  static constexpr uint32_t kCsrDscratch0 = 0x7b2;
  // dcsr: reset value (debugver 4, stopcount 1, prv 3) and fields (debug chapter).
  static constexpr uint32_t kDcsrReset = 0x40000403u;
  static constexpr uint32_t kDcsrEbreakm = 1u << 15;
  static constexpr uint32_t kDcsrStopcount = 1u << 10;
  static constexpr uint32_t kDcsrStep = 1u << 2;
  static constexpr uint32_t kDcsrWritable = kDcsrEbreakm | kDcsrStopcount | kDcsrStep;
  static constexpr uint32_t kDcsrCauseMask = 7u << 6;
  static constexpr uint32_t kDcsrCauseEbreak = 1u << 6;
  bool lockstep = false;
  uint64_t stream_accesses = 0;  // stream pops and pushes (cover point)
  void set_lockstep(bool l) {
    lockstep = l;
    for (auto &s : streams_) s->lockstep = l;
  }

 private:
  friend class Cluster;
  // Integer side.
  void exec(uint32_t insn, Step &st);
  void exec_op(uint32_t insn, Step &st);
  void exec_mem(uint32_t insn, Step &st);
  void exec_amo(uint32_t insn, Step &st);
  void exec_system(uint32_t insn, Step &st);
  void exec_custom1(uint32_t insn, Step &st);
  bool csr_read(uint32_t csr, uint32_t &val, bool &vol);
  bool csr_write(uint32_t csr, uint32_t val);
  void trap(uint32_t cause, uint32_t tval, Step &st);
  // Instruction fetch from the TCDM (fetch chapter): the line of pc and the next one (the
  // L0's next-line prefetch, same 4 KiB page) are refilled once after a fence.i, each
  // refill a checked read of the line's four words (master class 4). Returns true when
  // the line of pc is an error line (a refill found an uncorrectable word).
  bool fetch_tcdm(uint32_t pc);
  bool refill_line(uint32_t line);
  // An error response to the core's own load, store or AMO: the imprecise log nj_memerr
  // (custom instruction chapter; source 0 TCDM, 1 peripheral port, 2 external path).
  void log_memerr(uint32_t src, bool store, uint32_t addr);
  void write_rd(unsigned rd, uint32_t val, Step &st, bool vol = false);
  Access load(uint32_t addr, unsigned size, uint64_t &data, bool &vol);
  Access store(uint32_t addr, unsigned size, uint64_t data, bool check = true);
  // FP side.
  bool fp_enabled() const { return ((mstatus_ >> 13) & 3u) != 0; }
  void fp_dirty() { mstatus_ |= (3u << 13); }
  bool fp_legal(uint32_t insn, int &rm);
  void exec_fp(uint32_t insn, Step &st);
  void exec_fp_body(uint32_t insn, Step &st);
  uint64_t simd_op(uint32_t insn, uint64_t a, uint64_t b, uint64_t c);
  uint64_t fp_src(unsigned r, bool &err);
  void fp_dst(unsigned r, uint64_t v, Step &st);
  uint32_t unbox_s(uint64_t v) const;
  uint64_t box_s(uint32_t v) const;
  bool is_frep_body_legal(uint32_t insn) const;
  void frep_replay(Step &st);
  // Flush of every stream unit: the elements a read stream had prefetched are read (and
  // checked) though never consumed, then the jobs are cancelled.
  void discard_streams();
  // FP load error (FP subsystem chapter, FP LSU and Abort): the load writes nothing and
  // raises the sticky bus error; the abort (CAUSE 3) discards the instruction waiting for
  // the load's destination and everything offloaded behind it.
  void fp_load_error(unsigned rd);
  // Whether an FP instruction is discarded by a pending or running FP load-error abort
  // (uses: the FP registers it reads or writes, stream registers excluded).
  bool fp_discarded(uint32_t insn);
  // The abort's window ends (fence, wfi, an FP instruction with an integer result): a
  // pending abort takes effect now, a running discard stops.
  void fp_abort_settle();
  void fp_abort_apply();
  // An FP abort ends the frep loop: the rest of a body still being offloaded is discarded.
  void frep_abort();

  bool dbg_reg_write(uint32_t csr, uint32_t v);

  Cluster &cl_;
  unsigned index_;
  // Core debug registers. The model's dcsr changes only by a followed debugger write and
  // by an ebreak it executes with ebreakm set (cause 1); step and stopcount are held for
  // the comparison (a step's halt and mcycle are design events the host program follows).
  uint32_t dcsr_ = kDcsrReset;
  uint32_t dscratch0_ = 0;
  bool dscratch0_known_ = false;
  bool running_ = false;
  bool sleeping_ = false;
  uint32_t pc_ = 0;
  uint32_t x_[32] = {};
  uint64_t f_[32] = {};
  uint32_t fflags_ = 0;
  uint32_t frm_ = 0;
  uint32_t mstatus_ = 0;
  uint32_t mie_ = 0;
  uint32_t mtvec_ = 0;
  uint32_t mscratch_ = 0;
  uint32_t mepc_ = 0;
  uint32_t mcause_ = 0;
  uint32_t mtval_ = 0;
  uint64_t mcycle_ = 0;
  uint64_t minstret_ = 0;
  uint32_t mcountinhibit_ = 0;
  uint64_t fp_ops_ = 0;
  uint32_t ssr_ = 0;
  uint32_t fpstat_ = 0;
  bool fp_aborted_ = false;  // a consumed stream error aborted the running repetition
  bool fp_bus_err_ = false;  // the FP subsystem's sticky bus error (mip bit 17)
  uint32_t fp_load_err_regs_ = 0;  // destinations of failed FP loads, abort not yet taken
  bool fp_discarding_ = false;     // an FP load-error abort discards offloaded instructions
  uint32_t memerr_ = 0;
  uint32_t err_src_ = 1;  // nj_memerr.SOURCE of the last BusError: 0 TCDM, 1 peripheral
  uint32_t memerr_addr_ = 0;
  // Lock step: the states (nj_memerr, nj_memerr_addr) of the log since the first error the
  // design may not have logged yet; empty when the design's log has caught up.
  std::vector<std::pair<uint32_t, uint32_t>> memerr_inflight_;
  // Instruction fetch: TCDM lines refilled since the last fence.i (value: error line), and
  // the line of the last fetch.
  std::unordered_map<uint32_t, bool> fetched_lines_;
  uint32_t fetch_line_ = ~0u;
  bool fetch_line_err_ = false;
  bool resv_valid_ = false;
  uint32_t resv_addr_ = 0;
  // frep capture. active: the core's window, from frep to the body's last instruction or a
  // trap inside the body. discard: an abort while the body was being offloaded discards the
  // rest of it (FP subsystem chapter, Abort); the window stays open.
  struct Frep {
    bool active = false;
    bool discard = false;
    bool inner = false;
    uint64_t count = 0;  // repetitions: rs1 + 1 (33 bits)
    unsigned blen = 0;  // body instructions
    unsigned smsk = 0;
    unsigned scnt = 1;
    std::vector<uint32_t> body;
  } frep_;
  std::vector<std::unique_ptr<Stream>> streams_;
  // TCDM words (byte address / 8) written through a write stream since the hart's last
  // fence: a core load of such a word is not ordered with the stream write (ISA chapter),
  // so in lock step its value is taken from the design.
  std::unordered_set<uint32_t> unfenced_stream_words_;
};

class Cluster {
 public:
  explicit Cluster(const Cfg &cfg);
  const Cfg &cfg() const { return cfg_; }
  Memory &mem() { return mem_; }
  Ctrl &ctrl() { return ctrl_; }
  Dma &dma() { return dma_; }
  Hart &hart(unsigned h) { return *harts_[h]; }
  // Host accesses through the AXI slave (byte address, 4 or 8 bytes). Returns the AXI
  // response: 0 OKAY, 2 SLVERR, 3 DECERR.
  // checked false: a reference read of the model's state (no ECC event, no side effect
  // on the TCDM).
  unsigned host_read(uint32_t addr, unsigned size, uint64_t &data, bool checked = true);
  unsigned host_write(uint32_t addr, unsigned size, uint64_t data);
  // Stand-alone: one round-robin step over all runnable harts. Returns false when no hart
  // can make progress.
  bool step_all();
  void wake(uint32_t mask);
  // Last hart to store to each TCDM word (lock step: a load of a word another hart wrote
  // last is volatile, since the harts' order at the banks is the design's).
  void note_writer(uint32_t addr, unsigned size, unsigned hart) {
    for (uint32_t a = addr & ~3u; a < addr + size; a += 4) writer_[a] = static_cast<uint8_t>(hart);
  }
  bool written_by_other(uint32_t addr, unsigned size, unsigned hart) const {
    for (uint32_t a = addr & ~3u; a < addr + size; a += 4) {
      auto it = writer_.find(a);
      if (it != writer_.end() && it->second != hart) return true;
    }
    return false;
  }
  unsigned running_harts() const {
    unsigned n = 0;
    for (const auto &h : harts_) n += h->running() ? 1u : 0u;
    return n;
  }
  // The cluster's reset: harts and the control block to reset values; TCDM contents and
  // the map of defined bytes are kept (as in the SRAM).
  void reset_keep_memory();
  // External interrupt lines irq_ext_i (bit per hart).
  void set_ext_irq(uint32_t mask) { ext_irq_ = mask; }
  // External-memory image (NJX1: magic, count, then per section address, length and the
  // bytes padded to 8) into the external memory; the bytes also go to *bytes when given.
  bool load_ext_image(const std::string &path,
                      std::vector<std::pair<uint32_t, uint8_t>> *bytes = nullptr);
  uint32_t ext_irq() const { return ext_irq_; }
  uint64_t steps() const { return steps_; }
  // Lock step: integer stores and AMOs to TCDM words, by hart and commit sequence number.
  // The model performs a store when the design commits it, a few cycles before the design's
  // bank is written, so another hart polling that word may still load the old value in the
  // design: such a load (within kRacyCommits commits after the store) takes the design's
  // value instead of the model's. Spin loops on shared memory need this; data exchanged
  // after a barrier or a fence is compared as usual.
  // The other order: a load commits (is pushed into its hart's data-port queue) before
  // another hart's store to the word commits, but reaches the bank after the store's write
  // (the load waited for its bank). The model computed the old value at the load's commit;
  // at the load's write-back the store has committed in the model too (a store commits
  // before it can reach the bank), so the design's value is accepted only when the last
  // store to the word is another hart's, committed after the load, and the value equals
  // what the model's memory holds after it (stored_since, Hart::tcdm_load_value).
  static constexpr uint64_t kRacyCommits = 64;
  uint64_t commit_seq = 0;
  void note_store(unsigned hart, uint32_t addr, unsigned size);
  bool racy_load(unsigned hart, uint32_t addr, unsigned size) const;
  // The last store to a word of [addr, addr + size) is another hart's, committed after
  // commit sequence number seq.
  bool stored_since(unsigned hart, uint32_t addr, unsigned size, uint64_t seq) const;
  std::string log_path;  // commit log in Spike's format (stand-alone runs)
  void log_step(const Step &st, unsigned h);
  FILE *log_file = nullptr;

 private:
  Cfg cfg_;
  Memory mem_;
  Ctrl ctrl_;
  Dma dma_;
  uint32_t ext_irq_ = 0;
  std::unordered_map<uint32_t, uint8_t> writer_;
  std::vector<std::unique_ptr<Hart>> harts_;
  uint64_t steps_ = 0;
  unsigned rr_ = 0;
  struct StoreNote {
    unsigned hart;
    uint64_t seq;
  };
  std::unordered_map<uint32_t, StoreNote> store_notes_;  // by 32-bit word address
};

// Sign extension helper.
inline uint32_t sext(uint32_t v, unsigned bits) {
  const uint32_t m = 1u << (bits - 1);
  v &= (bits == 32) ? 0xffffffffu : ((1u << bits) - 1u);
  return (v ^ m) - m;
}

}  // namespace nj

#endif
