// Input chain losses of the channel model against their closed forms
#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "../../model/csl_model.h"
#include "../../siggen/codes.h"
#include "../../siggen/siggen.h"

namespace {

namespace reg = csl::reg;
using Phasor = std::complex<double>;

constexpr double kFs = csl::siggen::kSampleRate;
constexpr double kTwo32 = 4294967296.0;
constexpr double kCn0 = 45.0;
constexpr int kSatellites = 4;

// Closed forms from the analog samples at a noise sigma of 2 LSB into a
// mid-rise converter
constexpr double kLossSettled = 0.80;
constexpr double kLossFixed = 0.55;
constexpr double kLossTable = 0.03;
constexpr double kTolerance = 0.2;

struct ChainSetting {
  std::string name;
  bool mid_rise = true;
  uint32_t ic_ctrl = 0;
  uint32_t threshold = 0xC0;
  int epochs = 1000;
};

// Prompt sums of one channel, and the same interval correlated in floating
// point before and after the 4-bit converter
struct ChannelSums {
  std::vector<Phasor> model, analog, four_bit;
};

struct ChainResult {
  double four_bit = 0, requantized = 0, pre_shift = 0, total = 0;
  uint32_t threshold = 0;
  bool complete = false;
};

// Signal and noise power of a constant phasor in noise, pooled over channels
double snr_of(const std::vector<std::vector<Phasor>> &sums) {
  double signal = 0, noise = 0;
  for (const auto &values : sums) {
    Phasor mean = 0;
    for (const Phasor &v : values) mean += v;
    mean /= double(values.size());
    double variance = 0;
    for (const Phasor &v : values) variance += std::norm(v - mean);
    variance /= double(values.size() - 1);
    signal += std::norm(mean) - variance / double(values.size());
    noise += variance;
  }
  return signal / noise;
}

double db(double ratio) { return 10.0 * std::log10(ratio); }

ChainResult run_chain(const ChainSetting &setting, int &checks, int &failures) {
  csl::siggen::Generator generator(41);
  generator.sigma = 1.0;
  generator.scale = 2.0;
  std::mt19937_64 noise_source(97);
  std::normal_distribution<double> normal(0.0, 1.0);

  // Pilot-only C/A satellites with NCO words that match them exactly
  const uint64_t start_block = 8000;
  const double dopplers[kSatellites] = {1250.3, -2710.7, 433.9, 3617.2};
  std::vector<csl::codes::CodeSetup> codes;
  std::vector<uint32_t> freq(kSatellites), rate(kSatellites);
  for (int s = 0; s < kSatellites; ++s) {
    codes.push_back(csl::codes::gps_ca(3 + 5 * s));
    csl::siggen::Satellite sat;
    sat.pilot_chips = csl::codes::chip_sequence(codes.back(), false, 1023);
    sat.pilot_weight = 1.0;
    sat.data_weight = 0.0;
    freq[size_t(s)] = uint32_t(int32_t(std::llround(dopplers[s] / kFs * kTwo32)));
    rate[size_t(s)] = uint32_t(std::llround(1.023e6 * (1.0 + dopplers[s] / 1575.42e6) / kFs * kTwo32));
    sat.doppler = double(int32_t(freq[size_t(s)])) / kTwo32 * kFs;
    sat.code_rate = double(rate[size_t(s)]) / kTwo32 * kFs;
    sat.code_phase = 97.3 * s + 11.0;
    sat.carrier_phase = 0.11 + 0.2 * s;
    sat.cn0_dbhz = kCn0;
    generator.add(sat);
  }

  csl::Model model;
  model.reset();
  uint64_t fed = 0;
  auto when = [&](int64_t block) { return csl::Position{fed, block, csl::kChannels}; };
  model.write(reg::kIcCtrl, setting.ic_ctrl, when(-1));
  model.write(reg::kIcThresh, setting.threshold, when(-1));

  // Channels s and s + 4 follow satellite s with pre-shifts 0 and 2
  const uint64_t first = 16 * start_block;
  for (int c = 0; c < 2 * kSatellites; ++c) {
    const int s = c % kSatellites;
    const auto &sat = generator.satellites()[size_t(s)];
    csl::Setup setup = codes[size_t(s)].setup;
    setup.interval_epochs = 1;
    setup.sum_shift = c < kSatellites ? 0 : 2;
    for (auto &w : csl::codes::staging_writes(setup)) model.write(w.first, w.second, when(-1));
    const double position = std::fmod(generator.code_position(sat, first), 1023.0);
    const uint64_t fixed = uint64_t(std::llround(position * kTwo32));
    const double carrier = generator.carrier_cycles(sat, first);
    model.write(reg::kStCarrPhase, uint32_t(std::llround((carrier - std::floor(carrier)) * kTwo32)), when(-1));
    model.write(reg::kStCarrFreq, freq[size_t(s)], when(-1));
    model.write(reg::kStCodeRate, rate[size_t(s)], when(-1));
    model.write(reg::kStCodeChip, uint32_t(fixed >> 32) % 1023, when(-1));
    model.write(reg::kStCodeFrac, uint32_t(fixed), when(-1));
    model.write(reg::kStStartLo, uint32_t(start_block), when(-1));
    model.write(reg::kStStartHi, 0, when(-1));
    model.write(reg::kCmd, uint32_t(c) | (uint32_t(csl::Op::Start) << 8), when(-1));
  }

  // Samples, with floating-point prompts between the epochs of the NCO words
  std::vector<ChannelSums> sums(2 * kSatellites);
  std::vector<std::vector<uint64_t>> epochs(kSatellites), boundaries(2 * kSatellites);
  std::vector<uint64_t> origin(kSatellites);
  std::vector<int64_t> last_epoch(kSatellites, -1);
  std::vector<Phasor> open_analog(kSatellites), open_four(kSatellites);
  const uint64_t period = uint64_t(1023) << 32;
  for (int s = 0; s < kSatellites; ++s) {
    const double position = std::fmod(generator.code_position(generator.satellites()[size_t(s)], first), 1023.0);
    origin[size_t(s)] = uint64_t(std::llround(position * kTwo32));
  }
  // Replica phasors stepped per sample and renewed every block
  std::vector<Phasor> carrier(kSatellites), carrier_step(kSatellites);
  for (int s = 0; s < kSatellites; ++s) carrier_step[size_t(s)] = std::polar(1.0, -2.0 * M_PI * generator.satellites()[size_t(s)].doppler / kFs);

  const double offset = setting.mid_rise ? 0.5 : 0.0;
  const uint64_t last = first + uint64_t(setting.epochs + 6) * 38400;
  for (int64_t block = 0; 16 * uint64_t(block) < last; ++block) {
    for (int s = 0; s < kSatellites; ++s) {
      carrier[size_t(s)] = std::polar(1.0, -2.0 * M_PI * generator.carrier_cycles(generator.satellites()[size_t(s)], fed));
    }
    for (int k = 0; k < csl::kBlockSamples; ++k) {
      const uint64_t n = fed;
      double value_i, value_q;
      generator.signal(n, value_i, value_q);
      value_i += normal(noise_source);
      value_q += normal(noise_source);
      const int code_i = csl::siggen::quantize(value_i, generator.scale, setting.mid_rise);
      const int code_q = csl::siggen::quantize(value_q, generator.scale, setting.mid_rise);
      model.sample(code_i, code_q);
      ++fed;
      if (n < first) continue;

      for (int s = 0; s < kSatellites; ++s) {
        const auto &sat = generator.satellites()[size_t(s)];
        const uint64_t position = origin[size_t(s)] + (n - first) * rate[size_t(s)];
        const int64_t epoch = int64_t(position / period);
        if (epoch != last_epoch[size_t(s)] && n > first) {
          if (last_epoch[size_t(s)] >= 0 && !epochs[size_t(s)].empty()) {
            sums[size_t(s)].analog.push_back(open_analog[size_t(s)]);
            sums[size_t(s)].four_bit.push_back(open_four[size_t(s)]);
          }
          epochs[size_t(s)].push_back(n);
          open_analog[size_t(s)] = 0;
          open_four[size_t(s)] = 0;
        }
        last_epoch[size_t(s)] = epoch;
        const int chip = sat.pilot_chips[size_t((position % period) >> 32)];
        const Phasor wipe = double(chip) * carrier[size_t(s)];
        carrier[size_t(s)] *= carrier_step[size_t(s)];
        open_analog[size_t(s)] += Phasor(value_i, value_q) * wipe;
        open_four[size_t(s)] += Phasor(code_i + offset, code_q + offset) * wipe;
      }
    }
    model.advance(when(block));

    while (!model.dump_records.empty()) {
      const csl::DumpFields d = model.dump_records.front().dump();
      model.dump_records.pop_front();
      sums[d.channel].model.push_back(Phasor(d.sums[2][0], d.sums[2][1]));
      boundaries[d.channel].push_back(d.boundary);
    }
  }

  // The first dumps carry the settling of the DC estimate and the servo
  ChainResult result;
  result.threshold = model.threshold();
  const size_t skip = 4;
  size_t count = sums[0].model.size();
  for (int c = 0; c < 2 * kSatellites; ++c) count = std::min(count, sums[size_t(c)].model.size());
  for (int s = 0; s < kSatellites; ++s) count = std::min(count, sums[size_t(s)].analog.size());
  ++checks;
  if (count < size_t(setting.epochs) + skip) {
    ++failures;
    std::printf("FAIL input chain %s: %zu dumps of %d\n", setting.name.c_str(), count, setting.epochs);
    return result;
  }
  count = size_t(setting.epochs) + skip;
  bool aligned = true;
  for (int c = 0; c < 2 * kSatellites; ++c) {
    for (size_t k = 0; k < count; ++k) aligned &= boundaries[size_t(c)][k] == epochs[size_t(c % kSatellites)][k + 1];
  }
  ++checks;
  if (!aligned) {
    ++failures;
    std::printf("FAIL input chain %s: dump boundaries off the NCO epochs\n", setting.name.c_str());
    return result;
  }

  std::vector<std::vector<Phasor>> analog, four_bit, shift0, shift2;
  for (int s = 0; s < kSatellites; ++s) {
    auto pick = [&](const std::vector<Phasor> &v) { return std::vector<Phasor>(v.begin() + skip, v.begin() + count); };
    analog.push_back(pick(sums[size_t(s)].analog));
    four_bit.push_back(pick(sums[size_t(s)].four_bit));
    shift0.push_back(pick(sums[size_t(s)].model));
    shift2.push_back(pick(sums[size_t(s + kSatellites)].model));
  }
  const double nominal = kCn0 + db(1e-3);
  result.four_bit = db(snr_of(analog)) - db(snr_of(four_bit));
  result.requantized = db(snr_of(four_bit)) - db(snr_of(shift0));
  result.pre_shift = db(snr_of(shift0)) - db(snr_of(shift2));
  result.total = db(snr_of(analog)) - db(snr_of(shift2));
  result.complete = true;
  std::printf("input chain %s: %zu dumps on %d channels, threshold 0x%03X at the end. Loss %.2f dB (4-bit %.2f, "
              "requantizer and table %.2f, pre-shift 2 %.3f). Against %.1f dB-Hz: analog sums %+.2f dB, model %+.2f dB\n",
              setting.name.c_str(), count - skip, 2 * kSatellites, result.threshold, result.total, result.four_bit,
              result.requantized, result.pre_shift, kCn0, db(snr_of(analog)) - nominal, db(snr_of(shift2)) - nominal);
  return result;
}

}  // namespace

void test_input_chain(int &checks, int &failures) {
  // A listed failure is printed and does not fail the run
  auto expect = [&](const ChainResult &r, double figure, const std::string &what, bool listed) {
    if (!r.complete) return;
    const bool met = std::fabs(r.total - figure) <= kTolerance;
    std::printf("%s input chain %s: loss %.2f dB, closed form %.2f dB\n",
                met ? "PASS" : (listed ? "KNOWN FAILURE" : "FAIL"), what.c_str(), r.total, figure);
    ++checks;
    if (!met && !listed) ++failures;
  };

  // As a user runs it: DC removal and the servo on from their reset values
  ChainSetting user{"servo", true, 0xA06, 0xC0, 600};
  expect(run_chain(user, checks, failures), kLossSettled + kLossTable, "with the servo", false);

  // The threshold held half-way between two converter levels
  ChainSetting fixed{"threshold 0x200", true, 0xA02, 0x200, 400};
  expect(run_chain(fixed, checks, failures), kLossFixed + kLossTable, "at threshold 0x200", false);

  // Printed only: a mid-tread converter into the requantizer with DC removal off
  ChainSetting tread{"mid-tread", false, 0x000, 0xC0, 150};
  run_chain(tread, checks, failures);
}
