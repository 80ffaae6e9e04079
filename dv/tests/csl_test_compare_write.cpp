// PPS and strobe compare registers written while armed
#include <map>

#include "csl_test_util.h"

namespace csl_tb {
namespace {

// pps_out pulses, and the cycle in which each sample was accepted
struct PulseWatch : PpsWatch {
  std::map<uint64_t, uint64_t> accepted;
  void sample(Harness &h) {
    PpsWatch::sample(h);
    if (h.last_accept() >= 0) accepted[h.samples() - 1] = static_cast<uint64_t>(h.last_accept());
  }
};

void wait_samples(Harness &h, uint64_t sample, const char *what) {
  h.wait_until([&] { return h.samples() > sample; }, 20 * (sample - h.samples()) + 20000, what);
}

void check_readback(Harness &h, uint16_t addr, uint32_t written, const char *name) {
  const uint32_t value = h.read(addr);
  h.check(value == written, "%s reads 0x%08x, written 0x%08x", name, value, written);
}

}  // namespace

// PPS_CMP written below the sample count, and PPS_PERIOD set to 0, while the
// PPS is armed, and the same for the strobe compare. Compare and period are
// those of the arm, and the registers read back as written.
CSL_TEST(compare_rewrite, 600000) {
  BenchSetup setup;
  setup.meas_log2 = 8;
  bring_up(h, setup);
  for (int n = 0; n < 2; ++n) {
    Image image = short_code_image(1023, 0x60000000, block_ahead(h, 10), static_cast<uint64_t>(300 * n) << 32);
    start_channel(h, 40 + n, image);
  }
  PulseWatch watch;
  h.on_cycle = [&] { watch.sample(h); };
  const uint32_t width = 50;
  h.write(reg::PPS_WIDTH, width);
  std::vector<uint64_t> pps_expected;

  // One-shot PPS, PPS_CMP then written below the count
  const uint64_t once = h.samples() + 1500;
  h.write(reg::PPS_CMP_LO, static_cast<uint32_t>(once));
  h.write(reg::PPS_CMP_HI, 0);
  h.write(reg::PPS_CTRL, CMP_ARM);
  uint32_t below = static_cast<uint32_t>(h.samples() - 100);
  h.write(reg::PPS_CMP_LO, below);
  check_readback(h, reg::PPS_CMP_LO, below, "PPS_CMP_LO");
  h.check((h.read(reg::PPS_CTRL) & CMP_ARM) != 0, "PPS disarmed by a PPS_CMP write");
  wait_samples(h, once + 20, "the one-shot PPS");
  pps_expected.push_back(once);
  h.check((h.read(reg::PPS_CTRL) & CMP_ARM) == 0, "one-shot PPS still armed after its pulse");
  h.check((h.read(reg::IRQ_STATUS) & IRQ_PPS) != 0, "IRQ_STATUS.PPS not set by the one-shot PPS");
  h.write(reg::IRQ_STATUS, IRQ_PPS);

  // Periodic PPS, PPS_PERIOD then set to 0 and PPS_CMP below the count
  const uint64_t first = h.samples() + 500;
  const uint32_t period = 1200;
  h.write(reg::PPS_CMP_LO, static_cast<uint32_t>(first));
  h.write(reg::PPS_PERIOD, period);
  h.write(reg::PPS_CTRL, CMP_ARM | CMP_PERIODIC);
  wait_samples(h, first + 10, "the first periodic PPS");
  h.write(reg::PPS_PERIOD, 0);
  below = static_cast<uint32_t>(h.samples() - 50);
  h.write(reg::PPS_CMP_LO, below);
  check_readback(h, reg::PPS_PERIOD, 0, "PPS_PERIOD");
  wait_samples(h, first + 3 * period + 20, "three more periodic PPS");
  for (uint64_t k = 0; k < 4; ++k) pps_expected.push_back(first + k * period);
  check_readback(h, reg::PPS_CMP_LO, below, "PPS_CMP_LO after periodic pulses");
  h.check(h.read(reg::PPS_CTRL) == (CMP_ARM | CMP_PERIODIC), "periodic PPS no longer armed");
  h.write(reg::PPS_CTRL, 0);
  h.run(1000);

  // Periodic strobe, STB_PERIOD then set to 0 and STB_CMP below the count
  const uint32_t strobes = h.read(reg::STB_COUNT);
  const uint64_t strobe = h.samples() + 600;
  const uint32_t strobe_period = 2000;
  h.write(reg::STB_CMP_LO, static_cast<uint32_t>(strobe));
  h.write(reg::STB_CMP_HI, 0);
  h.write(reg::STB_PERIOD, strobe_period);
  h.write(reg::STB_CTRL, CMP_ARM | CMP_PERIODIC);
  wait_samples(h, strobe + 40, "the first periodic strobe");
  h.write(reg::STB_PERIOD, 0);
  below = static_cast<uint32_t>(h.samples() - 64);
  h.write(reg::STB_CMP_LO, below);
  check_readback(h, reg::STB_PERIOD, 0, "STB_PERIOD");
  wait_samples(h, strobe + 3 * strobe_period + 40, "three more periodic strobes");
  h.run(200);
  h.check(h.read(reg::STB_COUNT) - strobes == 4, "periodic strobes counted %u, 4 expected",
          h.read(reg::STB_COUNT) - strobes);
  check_readback(h, reg::STB_LAST_LO, static_cast<uint32_t>(strobe + 3 * strobe_period), "STB_LAST_LO");
  check_readback(h, reg::STB_CMP_LO, below, "STB_CMP_LO after periodic strobes");
  h.check(h.read(reg::STB_CTRL) == (CMP_ARM | CMP_PERIODIC), "periodic strobe no longer armed");
  h.write(reg::STB_CTRL, 0);

  // One-shot strobe, STB_CMP then written below the count
  const uint64_t single = h.samples() + 1000;
  h.write(reg::STB_CMP_LO, static_cast<uint32_t>(single));
  h.write(reg::STB_CTRL, CMP_ARM);
  below = static_cast<uint32_t>(h.samples() - 32);
  h.write(reg::STB_CMP_LO, below);
  wait_samples(h, single + 40, "the one-shot strobe");
  h.run(200);
  h.check(h.read(reg::STB_COUNT) - strobes == 5, "one-shot strobe not counted");
  check_readback(h, reg::STB_LAST_LO, static_cast<uint32_t>(single), "STB_LAST_LO");
  check_readback(h, reg::STB_CMP_LO, below, "STB_CMP_LO");
  h.check((h.read(reg::STB_CTRL) & CMP_ARM) == 0, "one-shot strobe still armed after its strobe");
  h.on_cycle = nullptr;

  // Pulse n rises in the cycle after its sample is accepted
  h.check(h.model.pps_samples.size() == pps_expected.size(), "model gave %zu PPS, %zu expected",
          h.model.pps_samples.size(), pps_expected.size());
  for (size_t n = 0; n < h.model.pps_samples.size() && n < pps_expected.size(); ++n) {
    h.check(h.model.pps_samples[n] == pps_expected[n], "model PPS %zu at sample %llu, %llu expected", n,
            static_cast<unsigned long long>(h.model.pps_samples[n]),
            static_cast<unsigned long long>(pps_expected[n]));
  }
  h.check(watch.pulses.size() == pps_expected.size(), "%zu PPS pulses, %zu expected", watch.pulses.size(),
          pps_expected.size());
  for (size_t n = 0; n < watch.pulses.size() && n < pps_expected.size(); ++n) {
    const uint64_t accept = watch.accepted.count(pps_expected[n]) ? watch.accepted[pps_expected[n]] : 0;
    h.check(watch.pulses[n].first == accept + 1, "PPS %zu rose in cycle %llu, sample %llu accepted in cycle %llu", n,
            static_cast<unsigned long long>(watch.pulses[n].first),
            static_cast<unsigned long long>(pps_expected[n]), static_cast<unsigned long long>(accept));
    h.check(watch.pulses[n].second == width, "PPS %zu was %llu cycles wide", n,
            static_cast<unsigned long long>(watch.pulses[n].second));
  }

  finish(h);
  h.check(h.meas.records == 96 * 5, "%llu measurement records, 480 expected",
          static_cast<unsigned long long>(h.meas.records));
}

}  // namespace csl_tb
