// Cycle timing of irq against IRQ_STATUS, IRQ_ENABLE and the PPS pulse
#include <algorithm>
#include <cstdio>
#include <map>
#include <vector>

#include "csl_test_util.h"

namespace csl_tb {
namespace {

// A write of IRQ_ENABLE or IRQ_STATUS accepted in cycle a holds in the
// register from a + 3, and irq follows one cycle later
constexpr int64_t kRegisterHolds = 3;
constexpr int64_t kIrqLatency = 1;

// Expected register contents as steps in time, and irq and pps_out as seen in
// every cycle
class IrqTrace {
 public:
  explicit IrqTrace(Harness &h) : h_(h) {
    h.on_cycle = [this] {
      // Sampled after the edge, so the value is the one of the next cycle
      const uint64_t next = h_.cycle() + 1;
      irq_[next] = h_.dut_irq();
      pps_[next] = h_.dut_pps();
      if (watch_sample_ >= 0 && accept_ < 0 && h_.samples() > static_cast<uint64_t>(watch_sample_)) {
        accept_ = h_.last_accept();
      }
    };
  }
  ~IrqTrace() { h_.on_cycle = nullptr; }
  IrqTrace(const IrqTrace &) = delete;
  IrqTrace &operator=(const IrqTrace &) = delete;

  void set_enable(int64_t from, uint32_t value) { steps_.push_back({from, kEnable, value}); }
  void set_status(int64_t from, uint32_t bits) { steps_.push_back({from, kSet, bits}); }
  void clear_status(int64_t from, uint32_t bits) { steps_.push_back({from, kClear, bits}); }

  bool enabled(int64_t cycle) const {
    std::vector<Step> steps = steps_;
    std::stable_sort(steps.begin(), steps.end(), [](const Step &x, const Step &y) { return x.from < y.from; });
    uint32_t enable = 0, status = 0;
    for (const Step &s : steps) {
      if (s.from > cycle) continue;
      if (s.kind == kEnable) enable = s.bits;
      if (s.kind == kSet) status |= s.bits;
      if (s.kind == kClear) status &= ~s.bits;
    }
    return (enable & status) != 0;
  }

  // irq in every cycle of [from, to] against the registers one cycle earlier
  void check(int64_t from, int64_t to, const char *what) {
    int shown = 0;
    for (int64_t n = from; n <= to; ++n) {
      const auto seen = irq_.find(static_cast<uint64_t>(n));
      if (!h_.check(seen != irq_.end(), "%s: irq not sampled in cycle %lld", what, static_cast<long long>(n))) return;
      const bool want = enabled(n - kIrqLatency);
      if (seen->second != want && shown++ < 4) {
        h_.fail("%s: irq %d in cycle %lld (%lld after the window's start), expected %d", what, seen->second,
                static_cast<long long>(n), static_cast<long long>(n - from), want);
      }
    }
  }

  // First cycle of [from, to] in which pps_out is high, or -1
  int64_t pps_rise(int64_t from, int64_t to) const {
    for (int64_t n = from; n <= to; ++n) {
      const auto seen = pps_.find(static_cast<uint64_t>(n));
      if (seen != pps_.end() && seen->second) return n;
    }
    return -1;
  }

  // Accept cycle of a sample, once it has been accepted
  void watch(uint64_t sample) {
    watch_sample_ = static_cast<int64_t>(sample);
    accept_ = -1;
  }
  int64_t accepted() const { return accept_; }

 private:
  enum Kind { kEnable, kSet, kClear };
  struct Step {
    int64_t from;
    Kind kind;
    uint32_t bits;
  };
  Harness &h_;
  std::vector<Step> steps_;
  std::map<uint64_t, bool> irq_;
  std::map<uint64_t, bool> pps_;
  int64_t watch_sample_ = -1;
  int64_t accept_ = -1;
};

int64_t write_accepted(Harness &h, uint16_t addr, uint32_t data) {
  auto txn = std::make_shared<AxilTxn>();
  txn->write = true;
  txn->addr = addr;
  txn->data = data;
  h.access(txn);
  return txn->accept_cycle;
}

// A write placed so that it holds in its register from a chosen cycle
int64_t write_holding_from(Harness &h, uint16_t addr, uint32_t data, int64_t holds, int64_t latency) {
  const int64_t offset = write_at(h, addr, data, holds - kRegisterHolds + 2, latency);
  h.check(offset == 0, "write of 0x%04x placed %lld cycles off its aim", addr, static_cast<long long>(offset));
  return holds + offset - kRegisterHolds;
}

// IRQ_STATUS without the model, from a read placed on a chosen cycle
uint32_t status_held_in(Harness &h, int64_t cycle, int64_t latency) {
  const int64_t present = cycle - 1 - latency;
  while (static_cast<int64_t>(h.cycle()) < present) h.step();
  auto txn = std::make_shared<AxilTxn>();
  txn->addr = reg::IRQ_STATUS;
  txn->check_model = false;
  h.access(txn);
  h.check(txn->accept_cycle + 1 == cycle, "IRQ_STATUS read placed %lld cycles off its aim",
          static_cast<long long>(txn->accept_cycle + 1 - cycle));
  return txn->rdata;
}

// One-shot strobe, waited for until IRQ_STATUS.STROBE shows
void strobe_once(Harness &h) {
  const uint64_t at = h.samples() + 200;
  h.write(reg::STB_CMP_LO, static_cast<uint32_t>(at));
  h.write(reg::STB_CMP_HI, static_cast<uint32_t>(at >> 32));
  h.write(reg::STB_CTRL, CMP_ARM);
  h.wait_until([&] { return h.samples() > at + 40; }, 10000, "the strobe sample");
  h.wait_until([&] { return (h.read(reg::IRQ_STATUS) & IRQ_STROBE) != 0; }, 4000, "IRQ_STATUS.STROBE");
}

// One-shot PPS; returns the sample
uint64_t pps_once(Harness &h, IrqTrace &trace, uint64_t ahead) {
  const uint64_t at = h.samples() + ahead;
  h.write(reg::PPS_CMP_LO, static_cast<uint32_t>(at));
  h.write(reg::PPS_CMP_HI, static_cast<uint32_t>(at >> 32));
  h.write(reg::PPS_CTRL, CMP_ARM);
  trace.watch(at);
  return at;
}

}  // namespace

// irq rises and falls one cycle after the enabled status changes: after
// IRQ_ENABLE writes and W1C writes, at a PPS pulse, and when a write and a
// PPS pulse change the registers at the same edge
CSL_TEST(irq_registered, 400000) {
  BenchSetup setup;
  setup.dump_ring = false;
  setup.meas_ring = false;
  bring_up(h, setup);
  IrqTrace trace(h);
  const int64_t latency = write_latency(h);
  auto enable = [&](uint32_t value) {
    trace.set_enable(write_accepted(h, reg::IRQ_ENABLE, value) + kRegisterHolds, value);
  };
  auto clear = [&](uint32_t bits) {
    trace.clear_status(write_accepted(h, reg::IRQ_STATUS, bits) + kRegisterHolds, bits);
  };
  enable(0);

  // STROBE set, then enabled, disabled, enabled and cleared
  strobe_once(h);
  int64_t from = static_cast<int64_t>(h.cycle());
  trace.set_status(from - 40, IRQ_STROBE);
  enable(IRQ_STROBE);
  h.run(9);
  enable(IRQ_PPS);
  h.run(9);
  enable(IRQ_STROBE | IRQ_PPS);
  h.run(9);
  clear(IRQ_STROBE);
  h.run(12);
  trace.check(from, static_cast<int64_t>(h.cycle()), "IRQ_ENABLE and W1C writes");
  h.check((h.read(reg::IRQ_STATUS) & IRQ_STROBE) == 0, "STROBE not cleared");

  // IRQ_STATUS.PPS is set at the pulse, in a cycle that the interface leaves
  // open. Reads return the state held in cycle a + 1, so one read on each of
  // six pulses, with PPS disabled, finds the first cycle that holds it. Then
  // irq must follow it one cycle later with PPS enabled.
  const int64_t width = 5;
  h.write(reg::PPS_WIDTH, static_cast<uint32_t>(width));
  int64_t set_offset = -1;
  std::vector<int64_t> accepts;
  enable(0);
  for (int64_t k = 0; k <= width; ++k) {
    const uint64_t sample = pps_once(h, trace, 400);
    const int64_t accept = h.predict_accept(sample);
    const bool set = (status_held_in(h, accept + k, latency) & IRQ_PPS) != 0;
    if (set && set_offset < 0) set_offset = k;
    h.check(set == (set_offset >= 0), "IRQ_STATUS.PPS %d in the cycle %lld after the PPS sample's, but set at %lld",
            set, static_cast<long long>(k), static_cast<long long>(set_offset));
    h.run(10);
    h.check(trace.accepted() == accept, "PPS sample accepted in cycle %lld, predicted %lld",
            static_cast<long long>(trace.accepted()), static_cast<long long>(accept));
    const int64_t rise = trace.pps_rise(accept - 10, accept + 10);
    h.check(rise == accept + 1, "pps_out rose %lld cycles after the PPS sample's cycle, 1 expected",
            static_cast<long long>(rise - accept));
    accepts.push_back(accept);
    clear(IRQ_PPS);
  }
  if (!h.check(set_offset >= 1 && set_offset <= width, "IRQ_STATUS.PPS set %lld cycles after the PPS sample's, "
               "outside the pulse", static_cast<long long>(set_offset))) {
    return;
  }
  h.note("IRQ_STATUS.PPS holds from %lld cycles after the PPS sample's cycle", static_cast<long long>(set_offset));
  for (int64_t accept : accepts) trace.set_status(accept + set_offset, IRQ_PPS);
  trace.check(accepts.front() - 20, static_cast<int64_t>(h.cycle()), "PPS pulses with PPS disabled");

  enable(IRQ_PPS);
  {
    const uint64_t sample = pps_once(h, trace, 400);
    const int64_t accept = h.predict_accept(sample);
    h.wait_until([&] { return static_cast<int64_t>(h.cycle()) > accept + 20; }, 6000, "the PPS pulse");
    trace.set_status(accept + set_offset, IRQ_PPS);
    clear(IRQ_PPS);
    h.run(12);
    trace.check(accept - 20, static_cast<int64_t>(h.cycle()), "PPS pulse and its W1C");
  }

  // IRQ_ENABLE.PPS cleared at the edge that sets IRQ_STATUS.PPS, and a cycle
  // either side of it
  for (int64_t skew : {0, -1, 1}) {
    clear(IRQ_PPS);
    enable(IRQ_PPS);
    h.run(8);
    from = static_cast<int64_t>(h.cycle());
    const uint64_t sample = pps_once(h, trace, 300);
    const int64_t accept = h.predict_accept(sample);
    const int64_t a = write_holding_from(h, reg::IRQ_ENABLE, 0, accept + set_offset + skew, latency);
    trace.set_enable(a + kRegisterHolds, 0);
    trace.set_status(accept + set_offset, IRQ_PPS);
    h.run(16);
    h.check(trace.accepted() == accept && trace.pps_rise(accept - 10, accept + 10) == accept + 1,
            "PPS sample or pulse off its predicted cycle, skew %lld", static_cast<long long>(skew));
    char what[64];
    std::snprintf(what, sizeof what, "IRQ_ENABLE.PPS cleared at the PPS edge %+lld", static_cast<long long>(skew));
    trace.check(from, static_cast<int64_t>(h.cycle()), what);
  }

  // W1C of STROBE at the edge that sets IRQ_STATUS.PPS, both enabled, and a
  // cycle either side of it
  for (int64_t skew : {0, -1, 1}) {
    clear(IRQ_PPS);
    enable(IRQ_PPS | IRQ_STROBE);
    strobe_once(h);
    from = static_cast<int64_t>(h.cycle());
    trace.set_status(from - 40, IRQ_STROBE);
    const uint64_t sample = pps_once(h, trace, 300);
    const int64_t accept = h.predict_accept(sample);
    const int64_t a = write_holding_from(h, reg::IRQ_STATUS, IRQ_STROBE, accept + set_offset + skew, latency);
    trace.clear_status(a + kRegisterHolds, IRQ_STROBE);
    trace.set_status(accept + set_offset, IRQ_PPS);
    h.run(16);
    h.check(trace.accepted() == accept && trace.pps_rise(accept - 10, accept + 10) == accept + 1,
            "PPS sample or pulse off its predicted cycle, skew %lld", static_cast<long long>(skew));
    char what[64];
    std::snprintf(what, sizeof what, "STROBE cleared at the PPS edge %+lld", static_cast<long long>(skew));
    trace.check(from, static_cast<int64_t>(h.cycle()), what);
  }

  enable(0);
  clear(0xFFFFFFFF);
  finish(h);
}

}  // namespace csl_tb
