// Multipath estimation from the shape taps of the channel model
#include <chrono>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "../../model/csl_model.h"
#include "../../model/csl_sync_model.h"
#include "../../siggen/codes.h"
#include "../../siggen/siggen.h"

namespace {

namespace reg = csl::reg;

constexpr double kFs = csl::siggen::kSampleRate;
constexpr double kTwo32 = 4294967296.0;
constexpr double kL1 = 1575.42e6;
constexpr double kCaRate = 1.023e6;
constexpr uint32_t kCodeLength = 1023;
constexpr uint32_t kCaRatio = 174308;
constexpr int kChannel = 5;
constexpr int kPrn = 11;
constexpr uint64_t kStartBlock = 40;

constexpr uint16_t kStShape = 0x02E4;
constexpr uint32_t kShapeEnable = 1u << 0;
constexpr int kShapeFirst = -42;
constexpr int kShapeStep = 12;
constexpr uint8_t kOffsetEarly = 8;
constexpr uint8_t kOffsetVeryEarly = 16;

int failures = 0;

void check(bool ok, const std::string &what) {
  if (!ok) {
    ++failures;
    std::printf("FAIL %s\n", what.c_str());
  }
}

struct Case {
  double delay = 0.0;  // chips
  double phase = 0.0;  // degrees
  double relative = 0.5;
};

struct Options {
  bool target = false;
  double seconds = 1.0;
  double cn0 = 45.0;
  uint64_t seed = 1;
  std::string only;  // one case as delay,phase
  double delay = -1.0;  // the three phases of one delay
};

// Coefficient word with the smallest shift, K = m * 2^(s - 48)
uint16_t gain_word(double value) {
  for (int shift = 0; shift < 64; ++shift) {
    const double mantissa = std::round(value * std::ldexp(1.0, 48 - shift));
    if (mantissa < 1024) return uint16_t((shift << 10) | int(mantissa));
  }
  return 0;
}

// Third-order Costas PLL of 15 Hz without FLL, and a carrier-aided
// first-order DLL of 2 Hz on E and L, for 1 ms intervals
std::array<uint32_t, 8> loop_words() {
  const double samples = 38400.0;
  const double interval = samples / kFs;
  const double w0 = 15.0 / 0.7845;
  const double dll_bandwidth = 2.0;
  std::array<uint32_t, 8> w{};
  w[0] = 0x1u | 0x2u | 0x4u | (1u << 4) | (1u << 10) | (3u << 12) | (4u << 16) | (16u << 20) |
         (24u << 26);
  w[1] = gain_word(2.4 * w0 / kFs) | (uint32_t(gain_word(1.1 * w0 * w0 * interval / kFs)) << 16);
  w[2] = gain_word(w0 * w0 * w0 * interval * interval / kFs);

  // The E-L power discriminator has a slope of about 2.667 per chip at d1 = 8
  const uint16_t kdp = gain_word(2.0 * 4.0 * dll_bandwidth * interval / (2.667 * samples));
  w[3] = uint32_t(kdp) << 16;
  const int16_t offset = int16_t(std::lround(-10.0 * std::log10(interval) * 256.0));
  w[4] = uint32_t(uint16_t(offset)) << 16;
  w[5] = kCaRatio;
  return w;
}

double wrap(double value, double period) {
  value = std::fmod(value, period);
  if (value > period / 2) value -= period;
  if (value <= -period / 2) value += period;
  return value;
}

// Generator reflections against the direct path they copy
void generator_checks() {
  const csl::codes::CodeSetup code = csl::codes::gps_ca(7);
  csl::siggen::Satellite direct;
  direct.data_chips = csl::codes::chip_sequence(code, true, kCodeLength);
  direct.pilot_chips = direct.data_chips;
  direct.data_weight = 1.0;
  direct.pilot_weight = 0.0;
  direct.code_phase = 211.6;
  direct.code_rate = kCaRate * (1.0 + 2100.0 / kL1);
  direct.carrier_phase = 0.3;
  direct.doppler = 2100.0;
  direct.data_bits = {0, 1, 1, 0, 1, 0, 0};
  direct.bit_offset = 11.0;
  direct.boc_log2 = 1;
  direct.amplitude = 1.0;

  const csl::siggen::Reflection first{0.37, 0.5, 0.125, 3.5};
  const csl::siggen::Reflection second{1.9, 0.25, 0.6, -7.0};
  csl::siggen::Satellite reflected = direct;
  reflected.reflections = {first, second};

  // Each reflection as a satellite of its own: later code, carrier offset
  // and Doppler, scaled amplitude
  csl::siggen::Generator together(1), apart(1);
  together.sigma = 0.0;
  apart.sigma = 0.0;
  together.add(reflected);
  apart.add(direct);
  for (const auto &path : {first, second}) {
    csl::siggen::Satellite copy = direct;
    copy.code_phase -= path.delay;
    copy.carrier_phase += path.phase;
    copy.doppler += path.doppler;
    copy.code_rate = direct.code_rate;
    copy.amplitude = path.amplitude;
    apart.add(copy);
  }
  double worst = 0.0;
  for (uint64_t n = 0; n < 2000000; n += 7) {
    double i_together, q_together, i_apart, q_apart;
    together.signal(n, i_together, q_together);
    apart.signal(n, i_apart, q_apart);
    worst = std::max(worst, std::hypot(i_together - i_apart, q_together - q_apart));
  }
  check(worst < 1e-9, "reflections differ from delayed copies of the direct path by " + std::to_string(worst));

  // A reflection of zero amplitude leaves every noisy sample as it was
  csl::siggen::Generator plain(3), silent(3);
  plain.add(direct);
  csl::siggen::Satellite quiet = direct;
  quiet.reflections = {csl::siggen::Reflection{0.5, 0.0, 0.25, 10.0}};
  silent.add(quiet);
  std::vector<int> i_plain, q_plain, i_silent, q_silent;
  plain.generate(100000, i_plain, q_plain);
  silent.generate(100000, i_silent, q_silent);
  check(i_plain == i_silent && q_plain == q_silent, "a reflection of zero amplitude changes the samples");

  // Limits
  bool refused = false;
  try {
    csl::siggen::Generator bad(1);
    csl::siggen::Satellite late = direct;
    late.reflections = {csl::siggen::Reflection{-0.1, 0.5, 0.0, 0.0}};
    bad.add(late);
    bad.generate(16, i_plain, q_plain);
  } catch (const std::invalid_argument &) {
    refused = true;
  }
  check(refused, "a negative reflection delay is accepted");
  refused = false;
  try {
    csl::siggen::Generator bad(1);
    csl::siggen::Satellite many = direct;
    many.reflections = {first, second, first};
    bad.add(many);
    bad.generate(16, i_plain, q_plain);
  } catch (const std::invalid_argument &) {
    refused = true;
  }
  check(refused, "three reflections are accepted");
}

struct CaseResult {
  bool ran = false;
  std::string reason;
  double seconds = 0.0;
  size_t dumps = 0;
  size_t shapes = 0;
};

// One case through the model with its loops closed. Writes the model's dump
// and shape records and, for each dump, the mean offset of the direct path's
// code from the prompt over its interval.
CaseResult run_case(const Case &c, const Options &options, int index, const std::string &folder) {
  CaseResult result;
  const auto begin = std::chrono::steady_clock::now();
  const double doppler = 1250.3;

  csl::siggen::Generator generator(options.seed + uint64_t(index));
  generator.sigma = 1.0;
  generator.scale = 2.0;
  generator.mid_rise = true;

  const csl::codes::CodeSetup code = csl::codes::gps_ca(kPrn);
  csl::siggen::Satellite sat;
  sat.data_chips = csl::codes::chip_sequence(code, true, kCodeLength);
  sat.pilot_chips = csl::codes::chip_sequence(code, false, kCodeLength);
  sat.data_weight = 1.0;
  sat.pilot_weight = 0.0;
  sat.code_phase = 517.375;
  sat.code_rate = kCaRate * (1.0 + doppler / kL1);
  sat.carrier_phase = 0.21;
  sat.doppler = doppler;
  sat.chips_per_bit = 20.0 * kCodeLength;
  sat.bit_offset = 0.0;
  sat.cn0_dbhz = options.cn0;
  std::mt19937_64 bits(options.seed * 31 + uint64_t(index));
  for (int b = 0; b < 64; ++b) sat.data_bits.push_back(int8_t(bits() & 1));
  sat.reflections = {csl::siggen::Reflection{c.delay, c.relative, c.phase / 360.0, 0.0}};
  generator.add(sat);

  csl::Model model;
  model.units.plumbing = true;
  model.units.sync = true;
  model.units.loop = true;
  model.units.conditioning = true;
  model.units.shape = true;
  csl::SyncModel sync;
  model.dump_side = &sync;
  std::unique_ptr<csl::LoopUnit> loops = csl::loop_model_unit();
  if (!loops) {
    result.reason = "the loop model is not in the build";
    return result;
  }
  model.loop_unit = loops.get();
  model.reset();

  uint64_t fed = 0;
  auto at = [&](int64_t block, int slot) { return csl::Position{fed, block, slot}; };

  // Servo off with the threshold between the converter levels at 1.5 and
  // 2.5 LSB, as the servo would settle for sigma 2 LSB
  model.write(reg::kIcCtrl, 0xA02, at(-1, csl::kChannels));
  model.write(reg::kIcThresh, 512, at(-1, csl::kChannels));

  // Start image on the direct path at the start block
  const uint64_t first = 16 * kStartBlock;
  const double position = std::fmod(generator.code_position(sat, first), double(kCodeLength));
  const uint64_t fixed = uint64_t(std::llround(position * kTwo32));
  const double carrier = generator.carrier_cycles(sat, first);
  csl::Setup setup = code.setup;
  setup.interval_epochs = 1;
  setup.sum_shift = 0;
  setup.one_bit = false;
  setup.offset_early = kOffsetEarly;
  setup.offset_very_early = kOffsetVeryEarly;
  const csl::Position when = at(-1, csl::kChannels);
  for (auto &w : csl::codes::staging_writes(setup)) model.write(w.first, w.second, when);
  const std::array<uint32_t, 8> words = loop_words();
  for (int w = 0; w < 8; ++w) model.write(uint16_t(reg::kStLoop + 4 * w), words[size_t(w)], when);
  const uint32_t shape = kShapeEnable | (uint32_t(uint8_t(int8_t(kShapeFirst))) << 8) | (uint32_t(kShapeStep) << 16);
  if (model.write(kStShape, shape, when) != csl::Resp::Okay) {
    result.reason = "the model answers SLVERR to ST_SHAPE";
    return result;
  }
  const uint32_t rate = uint32_t(std::llround(sat.code_rate / kFs * kTwo32));
  model.write(reg::kStCarrPhase, uint32_t(std::llround((carrier - std::floor(carrier)) * kTwo32)), when);
  model.write(reg::kStCarrFreq, uint32_t(int32_t(std::llround(doppler / kFs * kTwo32))), when);
  model.write(reg::kStCodeRate, rate, when);
  model.write(reg::kStCodeChip, uint32_t(fixed >> 32) % kCodeLength, when);
  model.write(reg::kStCodeFrac, uint32_t(fixed), when);
  model.write(reg::kStStartLo, uint32_t(kStartBlock), when);
  model.write(reg::kStStartHi, 0, when);
  model.write(reg::kCmd, uint32_t(kChannel) | (uint32_t(csl::Op::Start) << 8), when);
  uint32_t status = 0;
  model.read(reg::kCmd, status, when);
  if ((status & 7) != 0) {
    result.reason = "start refused with result " + std::to_string(status & 7);
    return result;
  }

  const std::string stem = folder + "/case" + std::to_string(index);
  std::ofstream records(stem + ".rec", std::ios::binary);
  std::ofstream truth(stem + ".truth");
  truth << "# delay " << c.delay << " phase " << c.phase << " relative " << c.relative << " cn0 " << options.cn0
        << " prn " << kPrn << " early " << int(kOffsetEarly) << " very_early " << int(kOffsetVeryEarly) << "\n";

  // Feed a block, sweep it, then compare the prompt with the direct path at
  // the next block's first sample, where the context stands
  const uint64_t total = uint64_t(options.seconds * kFs) / 16 * 16;
  constexpr int kChunkBlocks = 64;
  std::vector<int> samples_i, samples_q;
  double offset_sum = 0.0;
  uint64_t offset_count = 0;
  for (int64_t block = 0; uint64_t(block) * 16 < total; ++block) {
    const size_t chunk_index = size_t(block % kChunkBlocks) * 16;
    if (chunk_index == 0) generator.generate(16 * kChunkBlocks, samples_i, samples_q);
    for (size_t k = chunk_index; k < chunk_index + 16; ++k) model.sample(samples_i[k], samples_q[k]);
    fed += 16;
    model.advance(at(block, csl::kChannels));

    const csl::Channel &ch = model.channel(kChannel);
    if (ch.state == csl::ChannelState::Running) {
      const double prompt = double(ch.code_chip) + double(ch.code_frac) / kTwo32;
      offset_sum += wrap(generator.code_position(sat, fed) - prompt, double(kCodeLength));
      ++offset_count;
    }

    for (const csl::Record &record : model.dump_records) {
      records.write(reinterpret_cast<const char *>(record.bytes), 64);
      if (record.bytes[0] == 0x01) {
        ++result.dumps;
        uint64_t boundary = 0;
        for (int b = 7; b >= 0; --b) boundary = (boundary << 8) | record.bytes[8 + b];
        char line[128];
        std::snprintf(line, sizeof line, "%llu %.9f %llu\n", (unsigned long long)boundary,
                      offset_count ? offset_sum / double(offset_count) : 0.0, (unsigned long long)offset_count);
        truth << line;
        offset_sum = 0.0;
        offset_count = 0;
      } else if (record.bytes[0] == 0x03) {
        ++result.shapes;
      }
    }
    model.dump_records.clear();
    model.meas_records.clear();
  }

  result.ran = true;
  result.seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  return result;
}

std::string folder_of(const std::string &path) {
  const size_t slash = path.find_last_of('/');
  return slash == std::string::npos ? "." : path.substr(0, slash);
}

std::string quoted(const std::string &text) { return "'" + text + "'"; }

}  // namespace

int main(int argc, char **argv) {
  Options options;
  for (int a = 1; a < argc; ++a) {
    const std::string arg = argv[a];
    if (arg == "+target") options.target = true;
    else if (arg.rfind("+seconds=", 0) == 0) options.seconds = std::stod(arg.substr(9));
    else if (arg.rfind("+cn0=", 0) == 0) options.cn0 = std::stod(arg.substr(5));
    else if (arg.rfind("+seed=", 0) == 0) options.seed = std::stoull(arg.substr(6));
    else if (arg.rfind("+case=", 0) == 0) options.only = arg.substr(6);
    else if (arg.rfind("+delay=", 0) == 0) options.delay = std::stod(arg.substr(7));
    else if (arg.rfind("+csl_", 0) == 0) continue;
    else {
      std::printf("FAIL unknown argument %s\n", arg.c_str());
      return 1;
    }
  }

  const std::string source = folder_of(__FILE__);
  const std::string estimator = source + "/estimate.py";
  std::string out = folder_of(argv[0]) + "/multipath";
  std::system(("mkdir -p " + quoted(out)).c_str());

  generator_checks();
  std::printf("generator reflections: %s\n", failures ? "FAIL" : "pass");
  std::fflush(stdout);

  if (!options.target) {
    const int code = std::system(("python3 " + quoted(estimator) + " --self-test").c_str());
    check(code == 0, "estimator self-test");
    std::printf("%s\n", failures ? "FAIL" : "PASS");
    return failures ? 1 : 0;
  }

  std::vector<Case> cases;
  for (double delay : {0.25, 0.5, 0.75}) {
    for (double phase : {0.0, 90.0, 180.0}) {
      char name[32];
      std::snprintf(name, sizeof name, "%g,%g", delay, phase);
      const bool chosen = options.delay < 0.0 || std::fabs(options.delay - delay) < 1e-9;
      if (chosen && (options.only.empty() || options.only == name)) cases.push_back(Case{delay, phase, 0.5});
    }
  }
  check(!cases.empty(), "no case matches the arguments");

  const auto begin = std::chrono::steady_clock::now();
  for (size_t k = 0; k < cases.size(); ++k) {
    CaseResult r;
    try {
      r = run_case(cases[k], options, int(k), out);
    } catch (const std::exception &error) {
      r.reason = error.what();
    }
    if (!r.ran) {
      check(false, "case " + std::to_string(k) + " did not run: " + r.reason);
      continue;
    }
    std::printf("case %zu delay %.2f phase %.0f: %zu dumps, %zu shape records, %.1f s\n", k, cases[k].delay,
                cases[k].phase, r.dumps, r.shapes, r.seconds);
    std::fflush(stdout);
  }
  std::printf("model runs took %.1f s\n",
              std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count());
  std::fflush(stdout);

  if (!failures) {
    const int code = std::system(("python3 " + quoted(estimator) + " " + quoted(out)).c_str());
    check(code == 0, "multipath fit of the target run");
  }
  std::printf("%s\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
