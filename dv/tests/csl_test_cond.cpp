// Input conditioning: adaptive notches and the pulse blanker
#include <algorithm>
#include <cmath>
#include <vector>

#include "csl_test_util.h"

namespace csl_tb {
namespace {

constexpr uint32_t kFastRate = 0x60000000;
constexpr uint64_t kFastEpoch = 2728;
constexpr uint32_t kNotchEnable = 1u << 0;
constexpr uint32_t kNotchFreeze = 1u << 1;
constexpr uint32_t kBlankEnable = 1u << 0;

bool conditioning_built(Harness &h) {
  if (h.model.units.conditioning) return true;
  h.fail("the design has no notch filters or blanker: run with +csl_units=conditioning once they are merged");
  return false;
}

uint32_t notch_ctrl(bool enable, bool freeze, uint32_t pole, uint32_t step) {
  return (enable ? kNotchEnable : 0) | (freeze ? kNotchFreeze : 0) | (pole << 4) | (step << 8);
}

Component satellite(Harness &h, int prn) {
  Component sat;
  sat.chips = ca_chips(prn);
  sat.code_rate = kFastRate;
  sat.code_pos0 = h.rng() % (64ull * (1023ull << 32));
  sat.carr_freq = freq_word(-400.0);
  sat.carr_phase0 = h.random32();
  sat.amplitude = 1.5;
  return sat;
}

// A constant chip on a carrier is a CW tone
Component tone(double hertz, double amplitude, uint32_t phase) {
  Component cw;
  cw.chips = {1};
  cw.code_rate = 0;
  cw.carr_freq = freq_word(hertz);
  cw.carr_phase0 = phase;
  cw.amplitude = amplitude;
  return cw;
}

// Move a tone to a new frequency from sample n without a phase step
void retune(Component &cw, double hertz, uint64_t n) {
  const uint32_t phase = cw.phase(n);
  cw.carr_freq = freq_word(hertz);
  cw.carr_phase0 = phase - static_cast<uint32_t>(n) * cw.carr_freq;
}

double estimate_cycles(uint32_t est) {
  const int16_t z_r = static_cast<int16_t>(est & 0xFFFF);
  const int16_t z_i = static_cast<int16_t>(est >> 16);
  return std::atan2(static_cast<double>(z_i), static_cast<double>(z_r)) / (2.0 * M_PI);
}

// The estimate registers are exact only with the input paused
uint32_t paused_read(Harness &h, uint16_t addr) {
  h.set_input(false);
  h.run(40);
  const uint32_t value = h.read(addr);
  h.set_input(true);
  return value;
}

struct PromptStats {
  double prompt = 0.0;
  double very_early = 0.0;
  int dumps = 0;
};

PromptStats prompt_stats(Harness &h, int channel) {
  PromptStats stats;
  for (const auto &record : h.dump.seen) {
    if ((record.bytes[1] & 0x7F) != channel) continue;
    stats.prompt += dump_power(record, 2);
    stats.very_early += dump_power(record, 0);
    ++stats.dumps;
  }
  return stats;
}

}  // namespace

// A CW interferer 1.5 MHz above the centre, notched by the first notch while
// a channel tracks a satellite under it
CSL_TEST(cond_cw_notch, 1500000) {
  bring_up(h);
  if (!conditioning_built(h)) return;
  h.write(reg::IC_CTRL, 0);
  h.write(reg::IC_NOTCH1_CTRL, notch_ctrl(true, false, 4, 8));

  Composite signal(h.options.seed, 1.0);
  Component sat = satellite(h, 6);
  const double offset = 1.5e6;
  signal.add(sat);
  signal.add(tone(offset, 4.0, h.random32()));
  h.source = signal.source();
  const Image image = aligned(ca_image(6, sat, 0), sat, block_ahead(h, 20));
  start_channel(h, 5, image);

  h.run(40 * kFastEpoch * kSampleCycles);
  const double estimate = estimate_cycles(paused_read(h, reg::IC_NOTCH1_EST));
  const double want = offset / kSampleRate;
  h.check(std::fabs(estimate - want) < 0.002, "notch 1 at %.4f cycle per sample, the tone is at %.4f", estimate, want);
  finish(h);

  const double suppression = 10.0 * std::log10(h.model.notch_power_in / std::max(1.0, h.model.notch_power_out));
  const PromptStats stats = prompt_stats(h, 5);
  const double ratio = stats.dumps ? 10.0 * std::log10(stats.prompt / std::max(1.0, stats.very_early)) : 0.0;
  h.note("CW at %.2f MHz: power through the notches down %.1f dB; channel 5 prompt over very early %.1f dB in %d dumps",
         offset / 1e6, suppression, ratio, stats.dumps);
  h.note("C/N0 of the channel needs the loop unit and is not printed");
  h.check(stats.dumps >= 30, "only %d dumps of channel 5", stats.dumps);

  // Very early leads prompt by d2/32 chip and keeps 1 - d2/32 of its amplitude
  // on the correlation triangle, so the reset d2 of 8 allows at most 2.5 dB
  // even without noise. We accept 0.5 dB below that for the noise and the
  // tone left after the notch, while a lost satellite would give about 0 dB.
  const double lead = static_cast<double>((image.corr >> 8) & 0x1F) / 32.0;
  const double triangle = -20.0 * std::log10(1.0 - lead);
  h.check(ratio > triangle - 0.5, "the channel does not see its satellite through the notch (%.1f dB, triangle %.1f dB)",
          ratio, triangle);
}

// The interferer steps up in frequency and the notch follows each step
CSL_TEST(cond_notch_moving, 1500000) {
  bring_up(h);
  if (!conditioning_built(h)) return;
  h.write(reg::IC_CTRL, 0);
  h.write(reg::IC_NOTCH1_CTRL, notch_ctrl(true, false, 4, 7));
  h.write(reg::IC_NOTCH2_CTRL, notch_ctrl(true, false, 3, 9));

  Composite signal(h.options.seed, 1.0);
  signal.add(tone(-3.0e6, 4.0, h.random32()));
  h.source = signal.source();

  for (double hertz : {-3.0e6, -2.6e6, -2.2e6, -1.8e6}) {
    retune(signal.parts[0], hertz, h.samples());
    h.run(20000 * kSampleCycles);
    const double estimate = estimate_cycles(paused_read(h, reg::IC_NOTCH1_EST));
    h.check(std::fabs(estimate - hertz / kSampleRate) < 0.003, "notch 1 at %.4f cycle per sample, tone at %.4f",
            estimate, hertz / kSampleRate);
    h.read(reg::IC_NOTCH2_EST);
  }
  finish(h);
}

// Strong pulses blanked with a hold-off; the test finds the blanked samples
// from the input on its own and the model excludes them from every sum
CSL_TEST(cond_pulse_blank, 1200000) {
  bring_up(h);
  if (!conditioning_built(h)) return;
  h.write(reg::IC_CTRL, 0);
  const uint32_t threshold = 256 * 13;
  const uint32_t holdoff = 5;
  h.write(reg::IC_BLANK_THRESH, threshold);
  h.write(reg::IC_BLANK_CTRL, kBlankEnable | (holdoff << 8));

  Composite signal(h.options.seed, 1.0);
  Component sat = satellite(h, 21);
  signal.add(sat);
  // The driver may ask again for a sample it has not yet handed over, so the
  // last values asked for each sample count are the ones accepted
  std::vector<std::pair<int, int>> fed;
  const uint64_t period = 1000 + h.random32() % 700;
  h.source = [&](uint64_t n, int &i, int &q) {
    signal.sample(n, i, q);
    if (n % period < 4) {
      i = 7;
      q = -7;
    }
    if (fed.size() <= n) fed.resize(n + 1);
    fed[n] = {i, q};
  };
  for (int channel : {0, 47, 95}) {
    Image image = aligned(ca_image(21, sat, 0), sat, block_ahead(h, 20));
    image.interval = static_cast<uint32_t>(1 + channel % 3);
    start_channel(h, channel, image);
  }
  h.run(30 * kFastEpoch * kSampleCycles);
  h.set_input(false);
  h.run(40);

  // Without DC removal or notches the blanker sees 256 x
  uint64_t expected = 0;
  uint32_t hold = 0;
  for (uint64_t n = 0; n < h.samples(); ++n) {
    const uint32_t level = 256u * static_cast<uint32_t>(std::abs(fed[n].first) + std::abs(fed[n].second));
    if (level >= threshold) {
      ++expected;
      hold = holdoff;
    } else if (hold > 0) {
      ++expected;
      --hold;
    }
  }
  const uint32_t count = h.read(reg::IC_BLANK_COUNT);
  h.check(count == static_cast<uint32_t>(expected), "IC_BLANK_COUNT %u, the input had %llu samples to blank", count,
          static_cast<unsigned long long>(expected));
  h.check(expected >= 9 * (4 + holdoff), "only %llu blanked samples", static_cast<unsigned long long>(expected));
  h.set_input(true);
  finish(h);
}

// Notch and blank settings changed at random points while channels run
CSL_TEST(cond_change_midrun, 1500000) {
  bring_up(h);
  if (!conditioning_built(h)) return;

  Composite signal(h.options.seed, 1.5);
  Component sat = satellite(h, 13);
  signal.add(sat);
  signal.add(tone(0.9e6, 3.0, h.random32()));
  h.source = [&](uint64_t n, int &i, int &q) {
    signal.sample(n, i, q);
    if (n % 777 < 3) i = -8;
  };
  for (int channel : {2, 3, 64}) {
    start_channel(h, channel, aligned(ca_image(13, sat, 0), sat, block_ahead(h, 20)));
  }

  for (int change = 0; change < 24; ++change) {
    h.run(static_cast<uint64_t>(h.between(500, 12000)));
    switch (h.between(0, 4)) {
      case 0:
        h.write(reg::IC_NOTCH1_CTRL, notch_ctrl(h.between(0, 3) != 0, h.between(0, 3) == 0,
                                                static_cast<uint32_t>(h.between(0, 7)),
                                                static_cast<uint32_t>(h.between(0, 15))));
        break;
      case 1:
        h.write(reg::IC_NOTCH2_CTRL, notch_ctrl(h.between(0, 1) != 0, h.between(0, 3) == 0,
                                                static_cast<uint32_t>(h.between(0, 7)),
                                                static_cast<uint32_t>(h.between(0, 15))));
        break;
      case 2:
        h.write(reg::IC_BLANK_CTRL, (h.between(0, 3) != 0 ? kBlankEnable : 0) |
                                        (static_cast<uint32_t>(h.between(0, 255)) << 8));
        break;
      case 3: h.write(reg::IC_BLANK_THRESH, static_cast<uint32_t>(h.between(0, 0x7FFF))); break;
      default: h.write(reg::IC_CTRL, 0x0A02u ^ (h.between(0, 1) ? 0x2u : 0u)); break;
    }
  }
  h.set_input(false);
  h.run(40);
  h.read(reg::IC_NOTCH1_EST);
  h.read(reg::IC_NOTCH2_EST);
  h.read(reg::IC_BLANK_COUNT);
  h.set_input(true);
  finish(h);
}

}  // namespace csl_tb
