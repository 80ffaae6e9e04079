// Shared steps of the top-level tests
#pragma once

#include "csl_tb.h"
#include "csl_tb_regs.h"
#include "csl_tb_stim.h"

namespace csl_tb {

constexpr uint64_t kDumpBase = 0x12'3400'0000ull;
constexpr uint64_t kMeasBase = 0x12'3800'0000ull;

struct BenchSetup {
  int dump_log2 = 10;
  int meas_log2 = 9;
  bool dump_ring = true;
  bool meas_ring = true;
  bool input = true;
};

// Reset, rings on, input on
inline void bring_up(Harness &h, const BenchSetup &setup = BenchSetup()) {
  h.reset(8);
  h.run(4);
  h.dump.configure(kDumpBase, setup.dump_log2);
  h.meas.configure(kMeasBase, setup.meas_log2);
  if (setup.dump_ring) h.dump.enable();
  if (setup.meas_ring) h.meas.enable();
  h.fe_running = true;
  if (setup.input) h.set_input(true);
}

// State changes appear with the slot's write-back, so accesses to a channel
// keep clear of the 32 cycles after its slot read (see status_timing)
inline void clear_of_slot(Harness &h, int channel) {
  for (int guard = 0; guard < 400; ++guard) {
    const int64_t effect = static_cast<int64_t>(h.cycle()) + 6;
    const csl::Position pos = h.position_at(h.cycle());
    int64_t sweep = pos.sweep_block >= 0 ? h.sweep_start(pos.sweep_block) : -1000;
    while (sweep + 160 <= effect) sweep += 160;
    const int64_t offset = effect - (sweep + channel);
    if ((offset < -3 || offset > 36) && (offset + 160 < -3 || offset + 160 > 36)) return;
    h.step();
  }
}

inline uint32_t channel_status(Harness &h, int channel) {
  clear_of_slot(h, channel);
  return h.read(static_cast<uint16_t>(reg::CH_STATUS + 4 * channel));
}

inline void wait_state(Harness &h, int channel, int state, uint64_t limit) {
  const uint64_t end = h.cycle() + limit;
  while (status_state(channel_status(h, channel)) != state) {
    if (h.cycle() > end) {
      h.fail("channel %d did not reach state %d within %llu cycles", channel, state,
             static_cast<unsigned long long>(limit));
      throw TestAbort{"channel state"};
    }
    h.run(200);
  }
}

inline int start_channel(Harness &h, int channel, const Image &image, int expect = RESULT_ACCEPTED) {
  h.stage(image);
  const int result = h.command(channel, OP_START);
  if (expect >= 0) {
    h.check(result == expect, "start of channel %d gave result %d, the test expects %d", channel, result, expect);
  }
  return result;
}

// A block far enough ahead for the staging writes of one channel
inline uint64_t block_ahead(Harness &h, uint64_t blocks) { return h.current_block() + blocks; }

// Aligned dumps of one channel that the model has seen so far
inline int aligned_dumps(const Harness &h, int channel) {
  int count = 0;
  for (const auto &link : h.model.chain) {
    if (link.entry.channel == channel && !link.entry.marker() && link.entry.aligned) ++count;
  }
  return count;
}

// Input off, pipeline and bus idle, both rings read out and balanced
inline void finish(Harness &h) {
  h.mem.policy.hold_until = 0;
  h.mem.policy.hold_responses = false;
  h.run(2000);
  h.set_input(false);
  h.fe_running = false;
  h.run(3000);
  if (h.dump.active) h.dump.drain();
  if (h.meas.active) h.meas.drain();
}

// Sum magnitude of correlator k in a dump record (I and Q)
inline double dump_power(const csl::Record &record, int correlator) {
  auto sum = [&](int index) {
    const uint8_t *p = record.bytes + 16 + 3 * index;
    int32_t value = static_cast<int32_t>(p[0] | (p[1] << 8) | (p[2] << 16));
    if (value & 0x800000) value -= 0x1000000;
    return static_cast<double>(value);
  };
  const double i = sum(2 * correlator);
  const double q = sum(2 * correlator + 1);
  return i * i + q * q;
}

// Put the command's effect (cycle a + 2) on a chosen cycle, as near as the
// slave's handshake latency allows; returns the achieved offset
inline int64_t write_at(Harness &h, uint16_t addr, uint32_t data, int64_t effect_cycle, int64_t latency) {
  const int64_t present = effect_cycle - 2 - latency;
  while (static_cast<int64_t>(h.cycle()) < present) h.step();
  auto txn = std::make_shared<AxilTxn>();
  txn->write = true;
  txn->addr = addr;
  txn->data = data;
  h.access(txn);
  return txn->accept_cycle + 2 - effect_cycle;
}

// Same for a read, returning once the read is accepted
inline TxnPtr read_at(Harness &h, uint16_t addr, int64_t effect_cycle, int64_t latency) {
  const int64_t present = effect_cycle - 2 - latency;
  while (static_cast<int64_t>(h.cycle()) < present) h.step();
  auto txn = std::make_shared<AxilTxn>();
  txn->addr = addr;
  h.submit(txn);
  h.wait_until([&] { return txn->accept_cycle >= 0; }, 2000, "a timed read");
  return txn;
}

// Cycles from presenting a write to its acceptance on an idle slave
inline int64_t write_latency(Harness &h) {
  auto txn = std::make_shared<AxilTxn>();
  txn->write = true;
  txn->addr = reg::ST_MASK;
  txn->data = 0;
  h.access(txn);
  return txn->accept_cycle - static_cast<int64_t>(txn->present_cycle);
}

// pps_out pulses as (first cycle, width)
struct PpsWatch {
  std::vector<std::pair<uint64_t, uint64_t>> pulses;
  bool high = false;
  uint64_t rise = 0;
  void sample(Harness &h) {
    // Sampled after the edge, so the value is the one of the next cycle
    const bool now = h.dut_pps();
    if (now && !high) rise = h.cycle() + 1;
    if (!now && high) pulses.emplace_back(rise, h.cycle() + 1 - rise);
    high = now;
  }
};

}  // namespace csl_tb
