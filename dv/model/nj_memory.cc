// TCDM, external memory and the map of defined TCDM bytes.
//
// A TCDM byte is defined once the host or a hart has written it; the final-memory
// scoreboard compares only defined bytes, because the design's TCDM starts from random
// contents. External memory (behind the narrow master) reads 0 where never written, the
// same default as the test bench's AXI memory agent.
#include "nj_model.h"

namespace nj {

Memory::Memory(const Cfg &cfg)
    : cfg_(cfg), tcdm_(cfg.tcdm_bytes, 0), defined_(cfg.tcdm_bytes, 0) {}

bool Memory::in_tcdm(uint32_t addr, unsigned size) const {
  const uint32_t off = addr - cfg_.cluster_base;
  return addr >= cfg_.cluster_base && off < cfg_.tcdm_bytes && off + size <= cfg_.tcdm_bytes;
}

uint64_t Memory::read_tcdm(uint32_t addr, unsigned size) const {
  const uint32_t off = addr - cfg_.cluster_base;
  uint64_t v = 0;
  for (unsigned i = 0; i < size; i++) v |= static_cast<uint64_t>(tcdm_[off + i]) << (8 * i);
  return v;
}

bool Memory::write_tcdm(uint32_t addr, unsigned size, uint64_t data) {
  const uint32_t off = addr - cfg_.cluster_base;
  // A partial write of an uncorrectable word writes nothing (error response); a full write
  // heals it.
  if (size < 8 && poisoned(addr)) return false;
  if (!poisoned_.empty()) poisoned_.erase(addr >> 3);
  if (inj_armed_ && ((off >> 3) % cfg_.tcdm_banks) == inj_bank_) {
    const unsigned n = __builtin_popcount(inj_mask_[0]) + __builtin_popcount(inj_mask_[1]) +
                       __builtin_popcount(inj_mask_[2] & 0xffu);
    if (n >= 2) poison(addr);
    inj_armed_ = false;
  }
  for (unsigned i = 0; i < size; i++) {
    tcdm_[off + i] = static_cast<uint8_t>(data >> (8 * i));
    defined_[off + i] = 1;
  }
  return true;
}

void Memory::undefine_tcdm(uint32_t addr) { defined_[addr - cfg_.cluster_base] = 0; }

bool Memory::tcdm_defined(uint32_t addr) const {
  // An uncorrectable word has no defined contents (the final-memory check skips it).
  return defined_[addr - cfg_.cluster_base] != 0 && !poisoned(addr);
}

uint64_t Memory::read_ext(uint32_t addr, unsigned size) const {
  uint64_t v = 0;
  for (unsigned i = 0; i < size; i++) {
    auto it = ext_.find(addr + i);
    if (it != ext_.end()) v |= static_cast<uint64_t>(it->second) << (8 * i);
  }
  return v;
}

void Memory::write_ext(uint32_t addr, unsigned size, uint64_t data) {
  for (unsigned i = 0; i < size; i++) ext_[addr + i] = static_cast<uint8_t>(data >> (8 * i));
}

Cfg Cfg::select(unsigned sel) {
  Cfg c;
  if (sel == 1) {
    c = Cfg{2, 32, 2, 2, 4, 32768, 8, 0x10000000u, 0x10000000u, 0, 16, 2, 4, 4};
  } else {
    c = Cfg{8, 64, 3, 4, 16, 131072, 32, 0x10000000u, 0x10000000u, 0, 64, 8, 16, 8};
  }
  return c;
}

}  // namespace nj
