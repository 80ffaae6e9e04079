// Located rate and step losses of the acquisition search at 35 dB-Hz
#include "loss_study.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "../acq/acq_env.h"

namespace csl {
namespace acqstudy {

namespace {

using Complex = std::complex<double>;
namespace acqenv = csl::acqenv;

constexpr double kTwoPi = 6.283185307179586476925286766559;
constexpr int kFftLog2 = 12;
constexpr int kFftSize = 1 << kFftLog2;
constexpr int kBins = 5;
constexpr int kNoncoherent = 10;
constexpr double kBinHz = 500.0;
constexpr double kCn0 = 35.0;
// Cells this many half chips or closer to the signal are left out of the noise statistics
constexpr double kSignalGuard = 4.0;
constexpr int kModelQuantizer = 2;

// Radix-2 transform without normalization. `inverse` uses the positive exponent.
class Fft {
 public:
  Fft() : twiddle_(kFftSize / 2), reversed_(kFftSize) {
    for (int n = 0; n < kFftSize / 2; ++n) twiddle_[n] = std::polar(1.0, -kTwoPi * n / kFftSize);
    for (int n = 0; n < kFftSize; ++n) {
      int r = 0;
      for (int bit = 0; bit < kFftLog2; ++bit) r |= ((n >> bit) & 1) << (kFftLog2 - 1 - bit);
      reversed_[n] = r;
    }
  }

  void transform(std::vector<Complex> &x, bool inverse) const {
    for (int n = 0; n < kFftSize; ++n) {
      if (n < reversed_[n]) std::swap(x[n], x[reversed_[n]]);
    }
    for (int half = 1; half < kFftSize; half <<= 1) {
      const int stride = kFftSize / (2 * half);
      for (int start = 0; start < kFftSize; start += 2 * half) {
        for (int n = 0; n < half; ++n) {
          Complex w = twiddle_[n * stride];
          if (inverse) w = std::conj(w);
          const Complex a = x[start + n];
          const Complex b = x[start + n + half] * w;
          x[start + n] = a + b;
          x[start + n + half] = a - b;
        }
      }
    }
  }

 private:
  std::vector<Complex> twiddle_;
  std::vector<int> reversed_;
};

// Snapshot requantizers: sign and magnitude with `levels` magnitudes
// 1, 3, 5 ..., thresholds at multiples of n T like the 2-bit rule
struct Quantizer {
  const char *name;
  int levels;
  uint32_t thresh;
  uint32_t shift;
};

// Uniform steps near the Gaussian optimum (1.0, 0.586 and 0.335 sigma) on the
// 2-bit threshold of 118, two more 4-bit steps, and shifts that keep the
// rounded sums at similar size. The 4-bit rule of 40 and shift 3 is also run
// through the model for the first trials.
const std::array<Quantizer, 5> kQuantizers = {{
    {"2-bit T 118", 2, 118, 1},
    {"3-bit T 69", 4, 69, 2},
    {"4-bit T 40", 8, 40, 3},
    {"4-bit T 36", 8, 36, 3},
    {"4-bit T 44", 8, 44, 3},
}};

int requantize(int64_t sum, int64_t count, const Quantizer &q) {
  const int64_t magnitude = sum < 0 ? -sum : sum;
  int m = 0;
  while (m + 1 < q.levels && magnitude >= int64_t(m + 1) * count * int64_t(q.thresh)) ++m;
  const int value = 2 * m + 1;
  return sum < 0 ? -value : value;
}

int64_t reduce(int64_t sum, uint32_t shift, bool &clipped) {
  const int64_t rounded = (sum + (shift > 0 ? int64_t(1) << (shift - 1) : 0)) >> shift;
  if (rounded > 32767 || rounded < -32768) clipped = true;
  return std::min<int64_t>(std::max<int64_t>(rounded, -32768), 32767);
}

// Chains of processing, each ending in coherent sums on the same grid
enum Stage { kIdeal, kResampled, kRequantized, kTable, kRounded };
struct Chain {
  std::string name;
  Stage stage;
  int quantizer;
};

std::vector<Chain> chains() {
  std::vector<Chain> list = {{"ideal (input rate, float)", kIdeal, -1},
                             {"resampler (float sums)", kResampled, -1}};
  for (int q = 0; q < int(kQuantizers.size()); ++q) {
    const std::string name = kQuantizers[size_t(q)].name;
    list.push_back({name + " snapshot, exact wipe", kRequantized, q});
    list.push_back({name + " snapshot, carrier table", kTable, q});
    list.push_back({name + " snapshot, rounded sums", kRounded, q});
  }
  return list;
}

enum Statistic { kPlain, kPair, kNeighbour, kStatistics };
const char *const kStatisticNames[kStatistics] = {"cell", "pair sum", "larger neighbour"};

// Figures gathered over the trials for one chain
struct Tally {
  std::array<int, kStatistics> located{};
  // Strongest cell within one bin index of the bin nearest the Doppler
  int located_near_bin = 0;
  Complex cross = 0.0;
  double power = 0.0;
  double reference_power = 0.0;
  double signal_power = 0.0;
  double noise_power = 0.0;
  long noise_cells = 0;
  long clipped = 0;
  long saturated = 0;
};

struct Signal {
  csl::siggen::Generator generator;
  csl::siggen::Satellite satellite;
  AcqJob job;
  uint64_t start = 0;
  std::vector<int> i_samples, q_samples;
  double doppler = 0.0;
  explicit Signal(uint64_t seed) : generator(seed) {}
};

double wrapped(double difference, double period) {
  difference = std::fmod(difference, period);
  if (difference > period / 2) difference -= period;
  if (difference < -period / 2) difference += period;
  return difference;
}

double signed_cycles(uint32_t word) { return double(int32_t(word)) / acqenv::kTwo32; }

}  // namespace

int run(int trials, int model_checks) {
  const Fft fft;
  const std::vector<Chain> list = chains();
  std::vector<Tally> tallies(list.size());
  int failures = 0;

  for (int trial = 0; trial < trials; ++trial) {
    const uint64_t seed = 5000 + uint64_t(trial);
    std::mt19937_64 random(seed);
    std::uniform_real_distribution<double> uniform(0.0, 1.0);

    // Signal and job
    Signal signal(seed);
    const int prn = 1 + int(seed % 32);
    csl::siggen::Satellite &sat = signal.satellite;
    sat.pilot_chips = csl::codes::chip_sequence(csl::codes::gps_ca(prn), false, 1023);
    sat.pilot_weight = 1.0;
    sat.data_weight = 0.0;
    sat.code_phase = 1023.0 * uniform(random);
    sat.doppler = -1000.0 + 2000.0 * uniform(random);
    sat.code_rate = acqenv::kCaChipRate * (1.0 + sat.doppler / acqenv::kL1);
    sat.carrier_phase = uniform(random);
    sat.cn0_dbhz = kCn0;
    signal.generator.add(sat);
    AcqJob job = acqenv::ca_job(prn, acqenv::kCaChipRate * sat.doppler / acqenv::kL1, 0.0,
                                kBinHz, kBins, kNoncoherent);
    signal.start = 1000 + seed % 777;
    signal.generator.generate(signal.start + 400000, signal.i_samples, signal.q_samples);
    const acqenv::Truth truth = acqenv::truth(job, signal.generator, sat, signal.start);

    const int hypotheses = int(job.hypotheses());
    const int length = hypotheses * kNoncoherent;
    const uint64_t step = job.entry_rate() << 1;

    // Boxcar sums of the input, and the input-rate wipe of the ideal chain
    std::vector<int64_t> sum_i(static_cast<size_t>(length), 0), sum_q(static_cast<size_t>(length), 0), count(static_cast<size_t>(length), 0);
    std::vector<uint32_t> frequency(kBins);
    for (int b = 0; b < kBins; ++b) {
      frequency[size_t(b)] =
          uint32_t(int64_t(job.freq) + (b - (kBins >> 1)) * int64_t(job.freq_step));
    }
    std::vector<std::vector<Complex>> ideal(kBins, std::vector<Complex>(static_cast<size_t>(length), 0.0));
    for (uint64_t t = 0;; ++t) {
      const uint64_t k = (static_cast<unsigned __int128>(t) * step) >> 32;
      if (k >= uint64_t(length)) break;
      const int value_i = 256 * signal.i_samples[signal.start + t];
      const int value_q = 256 * signal.q_samples[signal.start + t];
      sum_i[k] += value_i;
      sum_q[k] += value_q;
      count[k] += 1;
      const Complex value(value_i, value_q);
      for (int b = 0; b < kBins; ++b) {
        const double cycles = double(t) * signed_cycles(frequency[size_t(b)]) * double(step) /
                              acqenv::kTwo32;
        ideal[size_t(b)][k] += value * std::polar(1.0, -kTwoPi * (cycles - std::floor(cycles)));
      }
    }

    // Replica spectrum: two periods, so that k + h needs no wrap
    std::vector<uint8_t> code = AcqModel().code_buffer(job, [](uint32_t) { return 0u; });
    std::vector<Complex> replica(kFftSize, 0.0);
    for (int x = 0; x < 2 * hypotheses; ++x) {
      replica[size_t(x)] = code[size_t((x % hypotheses) >> 1)] ? -1.0 : 1.0;
    }
    fft.transform(replica, false);

    // Nearest cell of the signal
    const double true_h = truth.hypothesis;
    const int nearest_bin =
        std::min(kBins - 1, std::max(0, int(std::lround(sat.doppler / kBinHz)) + (kBins >> 1)));
    const int nearest_h = int(std::lround(true_h)) % hypotheses;

    std::vector<std::vector<std::vector<Complex>>> reference;
    std::vector<std::vector<uint32_t>> model_powers;
    std::vector<int8_t> model_snapshot_i;
    if (trial < model_checks) {
      AcqModel model;
      AcqJob model_job = job;
      model_job.thresh = kQuantizers[kModelQuantizer].thresh;
      model_job.shift = kQuantizers[kModelQuantizer].shift;
      auto source = [&](uint64_t n) {
        return AcqSample{256 * signal.i_samples[n], 256 * signal.q_samples[n], false};
      };
      model.search(model_job, signal.start, source, [](uint32_t) { return 0u; });
      model_powers = model.powers();
      model_snapshot_i = model.snapshot_i();
    }

    for (size_t c = 0; c < list.size(); ++c) {
      const Chain &chain = list[c];
      Tally &tally = tallies[c];
      const Quantizer *q = chain.quantizer >= 0 ? &kQuantizers[size_t(chain.quantizer)] : nullptr;

      // Snapshot values of the chain
      std::vector<int> value_i(static_cast<size_t>(length)), value_q(static_cast<size_t>(length));
      if (q) {
        for (int k = 0; k < length; ++k) {
          value_i[size_t(k)] = requantize(sum_i[size_t(k)], count[size_t(k)], *q);
          value_q[size_t(k)] = requantize(sum_q[size_t(k)], count[size_t(k)], *q);
        }
        if (trial < model_checks && chain.stage == kRounded && chain.quantizer == kModelQuantizer) {
          int wrong = 0;
          for (int k = 0; k < length; ++k) wrong += value_i[size_t(k)] != model_snapshot_i[size_t(k)];
          if (wrong) {
            ++failures;
            std::printf("FAIL trial %d: %d snapshot samples differ from the model\n", trial, wrong);
          }
        }
      }

      std::vector<std::vector<std::vector<Complex>>> sums(
          kBins, std::vector<std::vector<Complex>>(kNoncoherent, std::vector<Complex>(size_t(hypotheses))));
      std::vector<std::vector<double>> power(kBins, std::vector<double>(size_t(hypotheses), 0.0));
      for (int b = 0; b < kBins; ++b) {
        // Wipe-off
        std::vector<Complex> wiped(static_cast<size_t>(length));
        for (int k = 0; k < length; ++k) {
          const uint32_t phase = uint32_t(uint64_t(k) * frequency[size_t(b)]);
          switch (chain.stage) {
            case kIdeal: wiped[size_t(k)] = ideal[size_t(b)][size_t(k)]; break;
            case kResampled:
              wiped[size_t(k)] = Complex(double(sum_i[size_t(k)]), double(sum_q[size_t(k)])) *
                                 std::polar(1.0, -kTwoPi * double(phase) / acqenv::kTwo32);
              break;
            case kRequantized:
              wiped[size_t(k)] = Complex(value_i[size_t(k)], value_q[size_t(k)]) *
                                 std::polar(1.0, -kTwoPi * double(phase) / acqenv::kTwo32);
              break;
            default: {
              int cosine, sine;
              AcqModel::carrier_replica(phase, cosine, sine);
              const int vi = value_i[size_t(k)], vq = value_q[size_t(k)];
              wiped[size_t(k)] = Complex(vi * cosine + vq * sine, vq * cosine - vi * sine);
            }
          }
        }

        // Coherent sums of every interval by circular correlation
        for (int m = 0; m < kNoncoherent; ++m) {
          std::vector<Complex> block(kFftSize, 0.0);
          for (int j = 0; j < hypotheses; ++j) block[size_t(j)] = wiped[size_t(m * hypotheses + j)];
          fft.transform(block, true);
          for (int f = 0; f < kFftSize; ++f) block[size_t(f)] *= replica[size_t(f)];
          fft.transform(block, true);
          for (int h = 0; h < hypotheses; ++h) {
            Complex sum = block[size_t(h)] / double(kFftSize);
            if (chain.stage == kTable || chain.stage == kRounded) {
              sum = Complex(std::round(sum.real()), std::round(sum.imag()));
            }
            if (chain.stage == kRounded) {
              bool clipped = false;
              const int64_t r_i = reduce(int64_t(sum.real()), q->shift, clipped);
              const int64_t r_q = reduce(int64_t(sum.imag()), q->shift, clipped);
              tally.clipped += clipped;
              sum = Complex(double(r_i), double(r_q));
              double total = power[size_t(b)][size_t(h)] + double(r_i * r_i + r_q * r_q);
              if (total > 4294967295.0) {
                total = 4294967295.0;
                ++tally.saturated;
              }
              power[size_t(b)][size_t(h)] = total;
            } else {
              power[size_t(b)][size_t(h)] += std::norm(sum);
            }
            sums[size_t(b)][size_t(m)][size_t(h)] = sum;
          }
        }
      }
      if (c == 0) reference = sums;

      if (trial < model_checks && chain.stage == kRounded && chain.quantizer == kModelQuantizer) {
        int wrong = 0;
        for (int b = 0; b < kBins; ++b) {
          for (int h = 0; h < hypotheses; ++h) {
            wrong += uint32_t(power[size_t(b)][size_t(h)]) != model_powers[size_t(b)][size_t(h)];
          }
        }
        if (wrong) {
          ++failures;
          std::printf("FAIL trial %d: %d powers differ from the model\n", trial, wrong);
        }
      }

      // Noise cells against the ideal chain, and the nearest cell's power
      for (int b = 0; b < kBins; ++b) {
        for (int h = 0; h < hypotheses; ++h) {
          if (std::fabs(wrapped(h - true_h, hypotheses)) <= kSignalGuard) continue;
          for (int m = 0; m < kNoncoherent; ++m) {
            const Complex a = sums[size_t(b)][size_t(m)][size_t(h)];
            const Complex r = reference[size_t(b)][size_t(m)][size_t(h)];
            tally.cross += a * std::conj(r);
            tally.power += std::norm(a);
            tally.reference_power += std::norm(r);
          }
          tally.noise_power += power[size_t(b)][size_t(h)];
          ++tally.noise_cells;
        }
      }
      tally.signal_power += power[size_t(nearest_bin)][size_t(nearest_h)];

      // Strongest cell of each statistic, in search order with the earlier cell first
      for (int s = 0; s < kStatistics; ++s) {
        double best = -1.0;
        double best_h = 0.0;
        int best_b = 0;
        for (int b = 0; b < kBins; ++b) {
          const std::vector<double> &row = power[size_t(b)];
          for (int h = 0; h < hypotheses; ++h) {
            const double previous = row[size_t((h + hypotheses - 1) % hypotheses)];
            const double next = row[size_t((h + 1) % hypotheses)];
            double value = row[size_t(h)];
            double place = h;
            if (s == kPair) {
              value += next;
              place = h + 0.5;
            } else if (s == kNeighbour) {
              value += std::max(previous, next);
            }
            if (value > best) {
              best = value;
              best_h = place;
              best_b = b;
            }
          }
        }
        const double code_error = std::fabs(wrapped(best_h - true_h, hypotheses)) / 2.0;
        const double bin_error = std::fabs(acqenv::bin_hz(job, uint32_t(best_b), 0.0, kBinHz) - sat.doppler);
        tally.located[size_t(s)] += code_error <= 0.5 && bin_error <= kBinHz;
        if (s == kPlain) tally.located_near_bin += code_error <= 0.5 && std::abs(best_b - nearest_bin) <= 1;
      }
    }
  }

  // Tables
  std::printf("\nLoss study: %d trials, C/A at %.0f dB-Hz, 1 ms coherent, %d noncoherent, %d bins of "
              "%.0f Hz, Doppler uniform in +-1 kHz\n",
              trials, kCn0, kNoncoherent, kBins, kBinHz);
  std::printf("%-40s %8s %8s %8s %8s %10s %10s %8s %8s\n", "chain", "cell", "pair", "neighbour",
              "near bin", "loss dB", "signal dB", "clipped", "sat");
  const Tally &ideal = tallies[0];
  const double ideal_signal = ideal.signal_power / trials / (ideal.noise_power / ideal.noise_cells) - 1.0;
  for (size_t c = 0; c < list.size(); ++c) {
    const Tally &t = tallies[c];
    const double rho2 = std::norm(t.cross) / (t.power * t.reference_power);
    const double signal = t.signal_power / trials / (t.noise_power / t.noise_cells) - 1.0;
    std::printf("%-40s %7.1f%% %7.1f%% %8.1f%% %7.1f%% %10.3f %10.3f %8ld %8ld\n",
                list[c].name.c_str(), 100.0 * t.located[kPlain] / trials,
                100.0 * t.located[kPair] / trials, 100.0 * t.located[kNeighbour] / trials,
                100.0 * t.located_near_bin / trials, -10.0 * std::log10(rho2),
                -10.0 * std::log10(signal / ideal_signal), t.clipped, t.saturated);
  }
  std::printf("(%s, %s, %s: located rates of the three statistics, within half a chip and "
              "500 Hz; near bin: the cell statistic within one bin index of the nearest bin; "
              "loss from the correlation with the ideal chain over the noise cells; signal from "
              "the nearest cell's mean power over the noise mean)\n",
              kStatisticNames[kPlain], kStatisticNames[kPair], kStatisticNames[kNeighbour]);
  if (model_checks > 0) {
    std::printf("%s rounded chain against csl::AcqModel::search in %d trials: %s\n",
                kQuantizers[kModelQuantizer].name, std::min(model_checks, trials),
                failures ? "differs" : "identical snapshot and powers");
  }
  return failures;
}

}  // namespace acqstudy
}  // namespace csl
