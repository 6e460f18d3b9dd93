// Stream unit (ISA chapter, stream register indices): configuration registers, a running
// job and one shadow job. Element address = base + sum(i[d] * stride[d]) with dimension 0
// innermost; each element is delivered repeat + 1 times. The model moves one element per
// FP operand access (architectural order), not ahead of use like the design's prefetch.
#include "nj_model.h"

namespace nj {

uint32_t Stream::cfg_read(unsigned reg) const {
  const unsigned dims = cfg_.stream_dims;
  if (reg == 0) {
    uint32_t s = 0;
    if (!jobs_.empty()) s |= 1u;
    if (jobs_.size() >= 2) s |= 2u;
    if (done_) s |= 4u;
    if (error_) s |= 8u;
    return s;
  }
  if (reg == 1) return repeat_;
  if (reg >= 2 && reg < 6) return (reg - 2 < dims) ? bound_[reg - 2] : 0;
  if (reg >= 6 && reg < 10) return (reg - 6 < dims) ? static_cast<uint32_t>(stride_[reg - 6]) : 0;
  if (reg >= 24 && reg < 28) return (reg - 24 < dims) ? last_rptr_[reg - 24] : 0;
  if (reg >= 28 && reg < 32) return (reg - 28 < dims) ? last_wptr_[reg - 28] : 0;
  return 0;
}

bool Stream::cfg_write(unsigned reg, uint32_t v) {
  const unsigned dims = cfg_.stream_dims;
  if (reg == 0) {
    if (v & 8u) error_ = false;
    return true;
  }
  if (reg == 1) {
    repeat_ = v;
    return true;
  }
  if (reg >= 2 && reg < 6) {
    if (reg - 2 < dims) bound_[reg - 2] = v;
    return true;
  }
  if (reg >= 6 && reg < 10) {
    if (reg - 6 < dims) stride_[reg - 6] = static_cast<int32_t>(v);
    return true;
  }
  if (reg >= 24 && reg < 32) {
    const bool write = reg >= 28;
    const unsigned d = (reg - 24) % 4;
    if (d >= dims) return true;
    if (jobs_.size() >= 2 && !lockstep) return false;  // shadow full: the scfgw waits
    Job j;
    j.write = write;
    j.dims = d + 1;
    j.base = v;
    j.repeat = repeat_;
    for (unsigned k = 0; k < 4; k++) {
      j.bound[k] = (k < j.dims) ? bound_[k] : 0;
      j.stride[k] = (k < j.dims) ? stride_[k] : 0;
    }
    const uint32_t esize = cfg_.flen / 8;
    bool bad = (v % esize) != 0;
    for (unsigned k = 0; k < j.dims; k++) {
      if (static_cast<uint32_t>(j.stride[k]) % esize != 0) bad = true;
    }
    if (write) last_wptr_[d] = v; else last_rptr_[d] = v;
    done_ = false;
    if (bad) {
      error_ = true;
      return true;
    }
    jobs_.push_back(j);
    return true;
  }
  return true;
}

bool Stream::next_addr(uint32_t &addr, bool &write, bool &first_of_repeat) {
  if (jobs_.empty()) return false;
  const Job &j = jobs_.front();
  int64_t a = j.base;
  for (unsigned k = 0; k < j.dims; k++) a += static_cast<int64_t>(j.idx[k]) * j.stride[k];
  addr = static_cast<uint32_t>(a);
  write = j.write;
  first_of_repeat = (j.rep == 0);
  return true;
}

void Stream::advance() {
  if (jobs_.empty()) return;
  Job &j = jobs_.front();
  if (j.rep < j.repeat) {
    j.rep++;
    return;
  }
  j.rep = 0;
  for (unsigned k = 0; k < j.dims; k++) {
    if (j.idx[k] < j.bound[k]) {
      j.idx[k]++;
      return;
    }
    j.idx[k] = 0;
  }
  jobs_.pop_front();
  if (jobs_.empty()) done_ = true;
}

}  // namespace nj
