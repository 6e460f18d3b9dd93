// Cluster model: memory map for host accesses, wake, the stand-alone round-robin scheduler
// and the commit log in Spike's --log-commits format.
#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

#include "nj_model.h"

namespace nj {

Cluster::Cluster(const Cfg &cfg) : cfg_(cfg), mem_(cfg), ctrl_(*this), dma_(*this) {
  for (unsigned h = 0; h < cfg.num_harts; h++) harts_.push_back(std::make_unique<Hart>(*this, h));
}

unsigned Cluster::host_read(uint32_t addr, unsigned size, uint64_t &data, bool checked) {
  data = 0;
  const bool in_window = (addr >> 20) == (cfg_.cluster_base >> 20);
  const uint32_t off = addr & (kWindowBytes - 1);
  if (!in_window || off >= kReservedOffset) return 3;
  if (off < kCtrlOffset) {
    if (off + size > cfg_.tcdm_bytes) return 2;
    data = mem_.read_tcdm(addr, size);
    // An uncorrectable word answers SLVERR (registers chapter, interrupts of an
    // uncorrectable error).
    if (checked && mem_.check_read(addr, size, Src::Host) == Ecc::Uncorrectable) return 2;
    return 0;
  }
  if (off >= kDmaOffset) {
    // DMA window: 32-bit registers, a 64-bit beat is two registers, lower first.
    uint64_t v = 0;
    for (unsigned i = 0; i < size; i += 4) {
      uint32_t d = 0;
      bool vol = false;
      if (dma_.read(-1, (off - kDmaOffset + i) & ~3u, d, vol) != Access::Ok) return 2;
      v |= static_cast<uint64_t>(d) << (8 * i);
    }
    data = v;
    return 0;
  }
  uint64_t v = 0;
  for (unsigned i = 0; i < size; i += 4) {
    uint32_t d = 0;
    if (ctrl_.read(-1, (off - kCtrlOffset + i) & ~3u, d) != Access::Ok) return 2;
    v |= static_cast<uint64_t>(d) << (8 * i);
  }
  data = v;
  return 0;
}

unsigned Cluster::host_write(uint32_t addr, unsigned size, uint64_t data) {
  const bool in_window = (addr >> 20) == (cfg_.cluster_base >> 20);
  const uint32_t off = addr & (kWindowBytes - 1);
  if (!in_window || off >= kReservedOffset) return 3;
  if (off < kCtrlOffset) {
    if (off + size > cfg_.tcdm_bytes) return 2;
    return mem_.write_tcdm(addr, size, data, Src::Host) ? 0 : 2;
  }
  if (off >= kDmaOffset) {
    for (unsigned i = 0; i < size; i += 4) {
      const uint32_t d = static_cast<uint32_t>(data >> (8 * i));
      if (dma_.write(-1, (off - kDmaOffset + i) & ~3u, d) != Access::Ok) return 2;
    }
    return 0;
  }
  for (unsigned i = 0; i < size; i += 4) {
    const uint32_t d = static_cast<uint32_t>(data >> (8 * i));
    if (ctrl_.write(-1, (off - kCtrlOffset + i) & ~3u, d, 0xf) != Access::Ok) return 2;
  }
  return 0;
}

void Cluster::wake(uint32_t mask) { ctrl_.write(-1, 0x044, mask, 0xf); }

bool Cluster::load_ext_image(const std::string &path,
                             std::vector<std::pair<uint32_t, uint8_t>> *bytes) {
  FILE *f = std::fopen(path.c_str(), "rb");
  if (!f) return false;
  std::vector<uint8_t> d;
  int ch;
  while ((ch = std::fgetc(f)) != EOF) d.push_back(static_cast<uint8_t>(ch));
  std::fclose(f);
  auto le32 = [&](size_t p) {
    return static_cast<uint32_t>(d[p]) | (static_cast<uint32_t>(d[p + 1]) << 8) |
           (static_cast<uint32_t>(d[p + 2]) << 16) | (static_cast<uint32_t>(d[p + 3]) << 24);
  };
  if (d.size() < 8 || le32(0) != 0x31584A4Eu) return false;
  const uint32_t n = le32(4);
  size_t p = 8;
  for (uint32_t s = 0; s < n; s++) {
    if (p + 8 > d.size()) return false;
    const uint32_t addr = le32(p);
    const uint32_t len = le32(p + 4);
    p += 8;
    if (p + len > d.size()) return false;
    for (uint32_t i = 0; i < len; i++) {
      mem_.write_ext(addr + i, 1, d[p + i]);
      if (bytes) bytes->push_back({addr + i, d[p + i]});
    }
    p += (len + 7u) & ~7u;
  }
  return true;
}

void Cluster::reset_keep_memory() {
  ctrl_.reset();  // with the TCDM's scrubber, injection and ECC log state
  dma_.reset();
  ext_irq_ = 0;
  for (unsigned h = 0; h < cfg_.num_harts; h++) {
    const bool ls = harts_[h]->lockstep;
    harts_[h] = std::make_unique<Hart>(*this, h);
    harts_[h]->set_lockstep(ls);
  }
}

bool Cluster::step_all() {
  bool progress = false;
  for (unsigned n = 0; n < cfg_.num_harts; n++) {
    const unsigned h = (rr_ + n) % cfg_.num_harts;
    Hart &ht = *harts_[h];
    if (!ht.running()) continue;
    Step st;
    ht.step(st);
    if (st.valid) {
      progress = true;
      log_step(st, h);
    } else if (!ht.sleeping()) {
      progress = true;  // waiting on a barrier or a full stream shadow: time moves on
    }
  }
  rr_ = (rr_ + 1) % cfg_.num_harts;
  steps_++;
  mem_.scrub_cycle();
  // mtime counts rtc_i edges; the model advances it once per 64 steps.
  if ((steps_ & 63u) == 0) ctrl_.tick(1);
  return progress;
}

void Cluster::log_step(const Step &st, unsigned h) {
  if (!log_file) return;
  // Spike logs no record for an instruction that traps or an interrupt entry.
  if (st.irq || st.trap) return;
  std::fprintf(log_file, "core %3u: 3 0x%08" PRIx32 " (0x%08" PRIx32 ")", h, st.pc, st.insn);
  if (st.rd_we) std::fprintf(log_file, " x%-2u 0x%08" PRIx32, st.rd, st.rd_val);
  for (const FpWrite &w : st.fp_wb) {
    std::fprintf(log_file, " f%-2u 0x%016" PRIx64, w.rd, w.data);
  }
  if (st.mem_valid) {
    std::fprintf(log_file, " mem 0x%08" PRIx32, st.mem_addr);
    if (st.mem_store) {
      const unsigned digits = 2 * st.mem_size;
      std::fprintf(log_file, " 0x%0*" PRIx64, static_cast<int>(digits), st.mem_data);
    }
  }
  std::fprintf(log_file, "\n");
}

void Cluster::note_store(unsigned hart, uint32_t addr, unsigned size) {
  for (uint32_t w = addr >> 2; w <= (addr + size - 1) >> 2; w++) {
    store_notes_[w] = StoreNote{hart, commit_seq};
  }
}

bool Cluster::stored_since(unsigned hart, uint32_t addr, unsigned size, uint64_t seq) const {
  for (uint32_t w = addr >> 2; w <= (addr + size - 1) >> 2; w++) {
    const auto it = store_notes_.find(w);
    if (it != store_notes_.end() && it->second.hart != hart && it->second.seq > seq) {
      return true;
    }
  }
  return false;
}

bool Cluster::racy_load(unsigned hart, uint32_t addr, unsigned size) const {
  for (uint32_t w = addr >> 2; w <= (addr + size - 1) >> 2; w++) {
    const auto it = store_notes_.find(w);
    if (it != store_notes_.end() && it->second.hart != hart &&
        commit_seq - it->second.seq < kRacyCommits) {
      return true;
    }
  }
  return false;
}

}  // namespace nj
