// Strobes, PPS, compare arming and the measurement ring
#include <map>
#include <set>

#include "csl_test_util.h"

namespace csl_tb {
namespace {

// Channels in every state for the measurement records
void populate(Harness &h, Composite &signal) {
  Component sat;
  sat.chips = ca_chips(2);
  sat.code_rate = 0x60000000;
  sat.code_pos0 = 0x1234567890ull;
  sat.carr_freq = freq_word(-2200.0);
  sat.amplitude = 2.0;
  signal.add(sat);
  Image image = ca_image(2, sat, 0);

  start_channel(h, 0, aligned(image, sat, block_ahead(h, 12)));
  Image far = aligned(image, sat, block_ahead(h, 1000000));
  start_channel(h, 1, far);
  Image frozen = aligned(image, sat, block_ahead(h, 12));
  frozen.code_rate = 0;
  start_channel(h, 2, frozen);
  Image slow = aligned(image, sat, block_ahead(h, 12));
  slow.interval = 20 | (2u << 12);
  start_channel(h, 3, slow);
  for (int channel = 90; channel < 96; ++channel) {
    Image other = aligned(image, sat, block_ahead(h, 12));
    other.carr_freq += static_cast<uint32_t>(channel * 1000);
    start_channel(h, channel, other);
  }
}

}  // namespace

CSL_TEST(strobe_modes, 1200000) {
  bring_up(h);
  Composite signal(h.options.seed, 2.0);
  h.source = signal.source();
  populate(h, signal);
  wait_state(h, 0, STATE_RUNNING, 100000);
  h.write(reg::IRQ_ENABLE, IRQ_STROBE | IRQ_PPS | IRQ_MEAS_DONE);

  // One-shot
  uint64_t at = h.samples() + 400;
  h.write(reg::STB_CMP_LO, static_cast<uint32_t>(at));
  h.write(reg::STB_CMP_HI, 0);
  h.write(reg::STB_CTRL, CMP_ARM);
  h.check((h.read(reg::STB_CTRL) & CMP_ARM) != 0, "STB_CTRL.ARM not set after arming");
  h.wait_until([&] { return h.samples() > at + 40; }, 100000, "the one-shot strobe");
  h.run(20000);
  h.check(h.read(reg::STB_COUNT) == 1, "one-shot strobe not counted");
  h.check(h.read(reg::STB_LAST_LO) == at, "STB_LAST is not the strobe sample");
  h.check((h.read(reg::IRQ_STATUS) & IRQ_STROBE) != 0, "IRQ_STATUS.STROBE not set");
  h.check(h.dut_irq(), "irq low with STROBE enabled and set");
  h.write(reg::IRQ_STATUS, 0xFFFFFFFF);

  // Periodic, then disarmed
  at = h.samples() + 300;
  h.write(reg::STB_CMP_LO, static_cast<uint32_t>(at));
  h.write(reg::STB_PERIOD, 3001);
  h.write(reg::STB_CTRL, CMP_ARM | CMP_PERIODIC);
  h.wait_until([&] { return h.samples() > at + 3 * 3001 + 100; }, 300000, "the periodic strobes");
  h.write(reg::STB_CTRL, 0);
  h.run(40000);

  // Period below 16 is refused
  h.write(reg::STB_PERIOD, 15);
  h.write(reg::STB_CMP_LO, static_cast<uint32_t>(h.samples() + 1000));
  const uint32_t refused = h.read(reg::REFUSE_COUNT);
  h.write(reg::STB_CTRL, CMP_ARM | CMP_PERIODIC);
  h.check(h.read(reg::REFUSE_COUNT) == refused + 1, "periodic strobe with period 15 not refused");
  h.check((h.read(reg::ERR_STATUS) & ERR_COMPARE_REFUSED) != 0, "COMPARE_REFUSED not set");
  h.check((h.read(reg::STB_CTRL) & CMP_ARM) == 0, "refused strobe left armed");
  h.write(reg::STB_PERIOD, 16);

  // Periodic PPS with a strobe on each pulse
  PpsWatch watch;
  std::map<uint64_t, uint64_t> accepted;
  h.on_cycle = [&] {
    watch.sample(h);
    accepted[h.samples()] = static_cast<uint64_t>(h.last_accept());
  };
  const uint64_t pps = h.samples() + 500;
  const uint32_t period = 3000;
  h.write(reg::PPS_CMP_LO, static_cast<uint32_t>(pps));
  h.write(reg::PPS_CMP_HI, 0);
  h.write(reg::PPS_PERIOD, period);
  h.write(reg::PPS_WIDTH, 77);
  h.write(reg::PPS_CTRL, CMP_ARM | CMP_PERIODIC);
  h.write(reg::STB_CTRL, CMP_ARM | STB_ON_PPS);
  h.wait_until([&] { return h.samples() > pps + 3 * period + 100; }, 400000, "three PPS pulses");
  h.write(reg::PPS_CTRL, 0);
  h.write(reg::STB_CTRL, 0);
  h.run(2000);
  h.on_cycle = nullptr;

  // Pulse n rises in the cycle after sample pps + n * period is accepted
  h.check(watch.pulses.size() == 4, "%zu PPS pulses, 4 expected", watch.pulses.size());
  for (size_t n = 0; n < watch.pulses.size() && n < 4; ++n) {
    const uint64_t sample = pps + n * period;
    const uint64_t accept = accepted.count(sample + 1) ? accepted[sample + 1] : 0;
    h.check(watch.pulses[n].first == accept + 1, "PPS %zu rose in cycle %llu, sample %llu accepted in cycle %llu", n,
            static_cast<unsigned long long>(watch.pulses[n].first), static_cast<unsigned long long>(sample),
            static_cast<unsigned long long>(accept));
    h.check(watch.pulses[n].second == 77, "PPS %zu was %llu cycles wide", n,
            static_cast<unsigned long long>(watch.pulses[n].second));
  }
  h.check((h.read(reg::IRQ_STATUS) & IRQ_PPS) != 0, "IRQ_STATUS.PPS not set");

  finish(h);
  h.check(h.meas.records >= 96 * 7, "only %llu measurement records", static_cast<unsigned long long>(h.meas.records));
}

CSL_TEST(compare_sweep, 1500000) {
  bring_up(h, BenchSetup{10, 9, false, false, true});
  Composite signal(h.options.seed, 2.0);
  h.source = signal.source();
  populate(h, signal);
  h.run(3000);

  // Strobe arm: effect on every cycle of a block span around the sweep start of block K,
  // naming a sample of K or of K + 1
  const int64_t latency = write_latency(h);
  std::set<int64_t> reached[2];
  uint32_t strobes = h.read(reg::STB_COUNT);
  uint32_t refusals = h.read(reg::REFUSE_COUNT);
  for (int attempt = 0; attempt < 420; ++attempt) {
    const int which = attempt & 1;
    int64_t want = -80;
    while (reached[which].count(want) && want < 79) ++want;
    if (reached[which].size() >= 160) break;

    const uint64_t block = h.current_block() + 3;
    const uint64_t named = 16 * (block + static_cast<uint64_t>(which)) + static_cast<uint64_t>(attempt % 16);
    h.write(reg::STB_CMP_LO, static_cast<uint32_t>(named));
    h.write(reg::STB_CMP_HI, 0);
    const int64_t sweep = h.predict_sweep(static_cast<int64_t>(block));
    const int64_t offset = write_at(h, reg::STB_CTRL, CMP_ARM, sweep + want, latency) + want;
    if (offset >= -80 && offset < 80) reached[which].insert(offset);

    // Refused only if the sweep of the named block has started by cycle a + 2
    const bool late = which == 0 && offset >= 0;
    h.wait_until([&] { return h.samples() > named + 48; }, 20000, "the named block's sweep");
    h.run(40);
    const uint32_t now_strobes = h.read(reg::STB_COUNT);
    const uint32_t now_refusals = h.read(reg::REFUSE_COUNT);
    h.check(now_strobes - strobes == (late ? 0u : 1u) && now_refusals - refusals == (late ? 1u : 0u),
            "strobe arm %lld cycles from the sweep of block %llu naming block %llu: %u strobes, %u refusals",
            static_cast<long long>(offset), static_cast<unsigned long long>(block),
            static_cast<unsigned long long>(named / 16), now_strobes - strobes, now_refusals - refusals);
    strobes = now_strobes;
    refusals = now_refusals;
    h.write(reg::STB_CTRL, 0);
  }
  h.check(reached[0].size() >= 160 && reached[1].size() >= 160, "offsets reached: %zu naming K, %zu naming K+1",
          reached[0].size(), reached[1].size());

  // PPS arm: effect on cycles around the acceptance of the named sample
  std::set<int64_t> pps_reached;
  for (int attempt = 0; attempt < 30 && pps_reached.size() < 7; ++attempt) {
    int64_t want = -3;
    while (pps_reached.count(want) && want < 3) ++want;
    const uint64_t named = h.samples() + 30;
    h.write(reg::PPS_CMP_LO, static_cast<uint32_t>(named));
    h.write(reg::PPS_CMP_HI, 0);
    const int64_t accept = h.predict_accept(named);
    const int64_t offset = write_at(h, reg::PPS_CTRL, CMP_ARM, accept + want, latency) + want;
    pps_reached.insert(offset);
    const bool late = offset >= 0;
    h.run(100);
    const uint32_t now_refusals = h.read(reg::REFUSE_COUNT);
    h.check(now_refusals - refusals == (late ? 1u : 0u), "PPS arm %lld cycles from the acceptance of sample %llu: %u refusals",
            static_cast<long long>(offset), static_cast<unsigned long long>(named), now_refusals - refusals);
    refusals = now_refusals;
    h.write(reg::PPS_CTRL, 0);
  }
  h.check(pps_reached.size() >= 7, "only %zu PPS offsets reached", pps_reached.size());
  finish(h);
}

CSL_TEST(meas_ring, 1000000) {
  BenchSetup setup;
  setup.meas_log2 = 7;
  bring_up(h, setup);
  Composite signal(h.options.seed, 2.0);
  h.source = signal.source();
  populate(h, signal);
  h.meas.poll_interval = 300;

  // Stop one channel so that a strobe also sees stopping and stopped ones
  wait_state(h, 90, STATE_RUNNING, 100000);
  h.command(90, OP_STOP);
  const uint64_t at = h.samples() + 200;
  h.write(reg::STB_CMP_LO, static_cast<uint32_t>(at));
  h.write(reg::STB_CMP_HI, 0);
  h.write(reg::STB_PERIOD, 1999);
  h.write(reg::STB_CTRL, CMP_ARM | CMP_PERIODIC);
  h.wait_until([&] { return h.samples() > at + 8 * 1999 + 100; }, 800000, "eight strobes");
  h.write(reg::STB_CTRL, 0);
  finish(h);

  h.check(h.meas.records >= 96 * 8, "only %llu measurement records", static_cast<unsigned long long>(h.meas.records));
  h.check(h.meas.wraps >= 5, "measurement ring wrapped only %llu times", static_cast<unsigned long long>(h.meas.wraps));
  std::set<int> states;
  for (const auto &record : h.meas.seen) states.insert((record.bytes[2] >> 2) & 7);
  h.check(states.size() >= 4, "measurement records show only %zu channel states", states.size());
}

}  // namespace csl_tb
