// AXI4 slave memory behind the record master
#include <cinttypes>

#include "Vcsl_baseband.h"
#include "csl_tb.h"

namespace csl_tb {

namespace {
constexpr uint64_t kUnwritten = 0xDEADBEEFDEADBEEFull;
}

void AxiMemory::reset() {
  open_.clear();
  answered_.clear();
  awready_ = false;
  wready_ = false;
  aw_stall_run_ = 0;
  w_stall_run_ = 0;
  aw_wait_run_ = 0;
  w_wait_run_ = 0;
  aw_presented_ = -1;
  response_wait_max = 0;
  response_wait_min = -1;
  for (auto &window : windows_) {
    window.error_seen = false;
    window.aw_count = 0;
  }
  injections_.clear();
}

void AxiMemory::set_window(int ring, uint64_t base, uint64_t bytes) {
  windows_[ring].base = base;
  windows_[ring].bytes = bytes;
  windows_[ring].aw_count = 0;
  windows_[ring].error_seen = false;
}

int AxiMemory::ring_of(uint64_t addr) const {
  for (int ring = 0; ring < 2; ++ring) {
    const RingWindow &w = windows_[ring];
    if (w.bytes != 0 && addr >= w.base && addr < w.base + w.bytes) return ring;
  }
  return -1;
}

uint64_t AxiMemory::read64(uint64_t addr) const {
  auto it = words_.find(addr >> 3);
  return it == words_.end() ? kUnwritten ^ addr : it->second;
}

void AxiMemory::read_record(uint64_t addr, uint8_t out[64]) const {
  for (int word = 0; word < 8; ++word) {
    const uint64_t value = read64(addr + 8 * word);
    for (int byte = 0; byte < 8; ++byte) out[8 * word + byte] = static_cast<uint8_t>(value >> (8 * byte));
  }
}

uint64_t AxiMemory::written_at(uint64_t addr) const {
  auto it = stamps_.find(addr >> 6);
  return it == stamps_.end() ? 0 : it->second;
}

void AxiMemory::drive() {
  Vcsl_baseband *d = h_.dut_;
  const uint64_t now = h_.cycle();
  if (h_.in_reset_) {
    d->m_axi_awready = 0;
    d->m_axi_wready = 0;
    d->m_axi_bvalid = 0;
    d->m_axi_bresp = 0;
    b_presenting_ = false;
    return;
  }
  const bool hold = now >= policy.hold_from && now < policy.hold_until;

  // Backpressure, at most stall_max cycles in a row unless a hold is set
  auto ready = [&](double stall, int &run) {
    if (hold) return false;
    if (stall > 0.0 && run < policy.stall_max && h_.uniform() < stall) {
      ++run;
      return false;
    }
    run = 0;
    return true;
  };
  awready_ = ready(policy.aw_stall, aw_stall_run_);
  wready_ = ready(policy.w_stall, w_stall_run_);

  // Fixed waits count the cycles that the current valid has been held
  if (policy.aw_wait > 0) awready_ = !hold && aw_wait_run_ >= policy.aw_wait;
  if (policy.w_wait > 0) wready_ = !hold && w_wait_run_ >= policy.w_wait;
  d->m_axi_awready = awready_;
  d->m_axi_wready = wready_;

  if (!b_presenting_ && !answered_.empty() && !hold && !policy.hold_responses && answered_.front().due <= now) {
    b_presenting_ = true;
    const int64_t wait = static_cast<int64_t>(now) - answered_.front().last_cycle;
    if (wait > response_wait_max) response_wait_max = wait;
    if (response_wait_min < 0 || wait < response_wait_min) response_wait_min = wait;
  }
  d->m_axi_bvalid = b_presenting_;
  d->m_axi_bresp = b_presenting_ ? static_cast<uint8_t>(answered_.front().resp) : static_cast<uint8_t>(h_.rng() & 3);
}

void AxiMemory::sample() {
  Vcsl_baseband *d = h_.dut_;
  const int64_t now = static_cast<int64_t>(h_.cycle());
  if (h_.in_reset_) return;

  // An AW presented before an error response may still complete after it
  if (d->m_axi_awvalid && aw_presented_ < 0) aw_presented_ = now;
  aw_wait_run_ = d->m_axi_awvalid && !awready_ ? aw_wait_run_ + 1 : 0;
  w_wait_run_ = d->m_axi_wvalid && !wready_ ? w_wait_run_ + 1 : 0;
  if (d->m_axi_awvalid && awready_) {
    Burst burst;
    burst.addr = d->m_axi_awaddr;
    burst.index = bursts++;
    burst.ring = ring_of(burst.addr);
    h_.check(d->m_axi_awlen == 7 && d->m_axi_awsize == 3 && d->m_axi_awburst == 1,
             "burst 0x%010" PRIx64 ": awlen %d awsize %d awburst %d", burst.addr, d->m_axi_awlen, d->m_axi_awsize,
             d->m_axi_awburst);
    h_.check(d->m_axi_awcache == 3 && d->m_axi_awprot == 0, "burst 0x%010" PRIx64 ": awcache %d awprot %d",
             burst.addr, d->m_axi_awcache, d->m_axi_awprot);
    h_.check((burst.addr & 63) == 0, "burst 0x%010" PRIx64 " not on a record boundary", burst.addr);
    h_.check(burst.ring >= 0, "burst 0x%010" PRIx64 " outside both rings", burst.addr);
    if (burst.ring >= 0) {
      RingWindow &window = windows_[burst.ring];
      h_.check(!window.error_seen || aw_presented_ <= window.error_cycle + 1,
               "ring %d issued burst 0x%010" PRIx64 " after its error response", burst.ring, burst.addr);
      auto inj = injections_.find({burst.ring, window.aw_count});
      if (inj != injections_.end()) burst.resp = inj->second;
      ++window.aw_count;
    }
    aw_presented_ = -1;
    open_.push_back(burst);
    h_.check(outstanding() <= kMaxOutstanding, "%d bursts outstanding", outstanding());
    if (outstanding() > max_outstanding_seen) max_outstanding_seen = outstanding();
  }

  if (d->m_axi_wvalid && wready_) {
    if (open_.empty()) {
      h_.fail("W beat taken before its AW");
    } else {
      Burst &burst = open_.front();
      h_.check(d->m_axi_wstrb == 0xFF, "burst 0x%010" PRIx64 " beat %d wstrb 0x%02x", burst.addr, burst.beats,
               d->m_axi_wstrb);
      burst.data[burst.beats++] = d->m_axi_wdata;
      const bool last = burst.beats == 8;
      h_.check(d->m_axi_wlast == last, "burst 0x%010" PRIx64 " beat %d wlast %d", burst.addr, burst.beats - 1,
               d->m_axi_wlast);
      if (last) {
        burst.last_cycle = now;
        const uint32_t span = policy.b_max > policy.b_min ? policy.b_max - policy.b_min : 0;
        burst.due = static_cast<uint64_t>(now) + policy.b_min + (span ? h_.rng() % (span + 1) : 0);
        if (on_written) on_written(burst);
        answered_.push_back(burst);
        open_.pop_front();
      }
    }
  }

  if (b_presenting_ && d->m_axi_bready) {
    const Burst burst = answered_.front();
    const int before = outstanding();
    answered_.pop_front();
    b_presenting_ = false;
    if (burst.resp == BusResp::Okay) {
      for (int word = 0; word < 8; ++word) words_[(burst.addr >> 3) + word] = burst.data[word];
      stamps_[burst.addr >> 6] = static_cast<uint64_t>(now) + 1;
      last_okay_cycle = now;
      last_okay_addr = burst.addr;

      // The last record of a strobe frees the measurement buffer
      const uint8_t channel = static_cast<uint8_t>((burst.data[0] >> 8) & 0x7F);
      if (burst.ring == 1 && (burst.data[0] & 0xFF) == 0x02 && channel == kChannels - 1) {
        // The design frees the buffer for sweeps from three cycles after the response
        h_.model.meas_done(h_.position_at(static_cast<uint64_t>(now) + 2));
      }
    } else {
      ++errors_answered;
      last_error_cycle = now;
      last_error_addr = burst.addr;
      outstanding_at_last_error = before;
      // An error on a burst issued before the restart is absorbed with the
      // error that stopped the ring
      if (burst.ring >= 0 && burst.index >= windows_[burst.ring].restart_burst) {
        windows_[burst.ring].error_seen = true;
        windows_[burst.ring].error_cycle = now;
      }
    }
  }
}

}  // namespace csl_tb
