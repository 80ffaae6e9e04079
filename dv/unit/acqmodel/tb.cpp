// Self-tests of the acquisition model against the specification's example,
// the code library and the signal generator's known delay and Doppler
#include <cmath>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "../acq/acq_env.h"

using csl::AcqJob;
using csl::AcqModel;
using csl::AcqResult;
using csl::AcqSample;
using csl::AcqStart;
namespace acq = csl::acq;
namespace acqenv = csl::acqenv;

namespace {

int failures = 0;
int checks = 0;

template <typename A, typename B>
void check_eq(const std::string &what, A actual, B expected) {
  ++checks;
  if (!(actual == static_cast<A>(expected))) {
    ++failures;
    std::printf("FAIL %s: got %lld (0x%llx), expected %lld (0x%llx)\n", what.c_str(),
                (long long)actual, (unsigned long long)actual, (long long)expected,
                (unsigned long long)expected);
  }
}

void check(bool condition, const std::string &what) {
  ++checks;
  if (!condition) {
    ++failures;
    std::printf("FAIL %s\n", what.c_str());
  }
}

uint32_t no_memory(uint32_t) { return 0; }

// The worked example of the handover arithmetic
void handover_example() {
  AcqModel model;
  AcqJob job;
  job.code_len = 1023;
  job.rate = 0x06D1EC3B;
  job.period = 2400;
  job.bins = 1;
  AcqResult result;
  result.snap_start = 1000005;
  result.peaks[0].hypothesis = 600;
  AcqStart start;
  bool ok = model.handover_start(job, result, 122501, start);
  check(ok, "handover example in range");
  check_eq("handover example block", start.block, 124901);
  check_eq("handover example chip", start.code_chip, 300);
  check_eq("handover example fraction", start.code_frac, 0x55D7FA89u);

  // A period that does not match the code leaves X out of range
  job.period = 2500;
  ok = model.handover_start(job, result, 122501 + 200000, start);
  check(!ok, "handover with a wrong period is out of range");
}

// Code buffers against the code library's own chip sequences
void code_buffers() {
  AcqModel model;
  for (int prn = 1; prn <= 32; ++prn) {
    AcqJob job;
    acqenv::set_code(job, csl::codes::gps_ca(prn), false);
    std::vector<uint8_t> buffer = model.code_buffer(job, no_memory);
    std::vector<int8_t> chips = csl::codes::chip_sequence(csl::codes::gps_ca(prn), false, 1023);
    int wrong = 0;
    for (int g = 0; g < 1023; ++g) wrong += (buffer[g] ? -1 : 1) != chips[g];
    check_eq("C/A PRN " + std::to_string(prn) + " chips that differ", wrong, 0);
  }

  for (int with_data = 0; with_data < 2; ++with_data) {
    csl::codes::CodeSetup code = csl::codes::boc_memory(21, 4092, 1, with_data, 100);
    std::vector<uint32_t> memory(4096, 0);
    for (size_t w = 0; w < code.memory.size(); ++w) memory[(100 + w) % 4096] = code.memory[w];
    AcqJob job;
    acqenv::set_code(job, code, true);
    std::vector<uint8_t> buffer =
        model.code_buffer(job, [&](uint32_t word) { return memory[word]; });
    std::vector<int8_t> chips = csl::codes::chip_sequence(code, false, 4092);
    int wrong = 0;
    for (int g = 0; g < 4092; ++g) {
      wrong += (buffer[2 * g] ? -1 : 1) != chips[g];
      wrong += buffer[2 * g + 1] != (buffer[2 * g] ^ 1);
    }
    check_eq("BOC memory code entries that differ, data " + std::to_string(with_data), wrong, 0);
  }
}

void push_limits() {
  AcqJob job = acqenv::ca_job(1, 0.0, 0.0, 500.0, 5, 10);
  check_eq("C/A job legal", AcqModel::push_check(job), acq::kPushAccepted);
  AcqJob bad = job;
  bad.mux = true;
  check_eq("mux refused", AcqModel::push_check(bad), acq::kPushBadField);
  bad = job;
  bad.code_len = 511;
  check_eq("short code refused", AcqModel::push_check(bad), acq::kPushBadField);
  bad = job;
  bad.bins = 65;
  check_eq("65 bins refused", AcqModel::push_check(bad), acq::kPushBadField);
  bad = job;
  bad.handover = true;
  bad.channel = 96;
  bad.period = 2400;
  check_eq("channel 96 refused", AcqModel::push_check(bad), acq::kPushBadField);
  bad = job;
  bad.rate = 1u << 31;
  check_eq("rate 2^31 refused", AcqModel::push_check(bad), acq::kPushBadField);
}

void register_file() {
  AcqModel model;
  uint32_t data = 0;
  check(!model.read(acq::kSearch, data), "JOB_SEARCH reads");
  check_eq("JOB_SEARCH reset", data, acq::kSearchReset);
  model.read(acq::kHoCorr, data);
  check_eq("HO_CORR reset", data, acq::kHoCorrReset);
  check(model.read(0xCC, data), "0x08CC answers an error");
  check(model.write(acq::kResStatus, 1), "a write to RES_STATUS answers an error");
  model.write(acq::kGenCtrl, 0xFFFFFFFFu);
  model.read(acq::kGenCtrl, data);
  check_eq("JOB_GEN_CTRL undefined bits", data, 0x17u);
  for (int n = 0; n < acq::kQueueDepth; ++n) {
    model.write(acq::kCmd, 1);
  }
  model.read(acq::kCmd, data);
  check_eq("push with bad staged fields", data, acq::kPushBadField);
}

struct Trial {
  bool detected = false;
  bool located = false;
  double loss_db = 0.0;
};

// One search of a C/A signal with known delay and Doppler
Trial search_trial(uint64_t seed, double cn0, int noncoherent, double doppler, bool print) {
  std::mt19937_64 random(seed);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  csl::siggen::Generator generator(seed);
  csl::siggen::Satellite satellite;
  const int prn = 1 + int(seed % 32);
  satellite.pilot_chips = csl::codes::chip_sequence(csl::codes::gps_ca(prn), false, 1023);
  satellite.pilot_weight = 1.0;
  satellite.data_weight = 0.0;
  satellite.code_phase = 1023.0 * uniform(random);
  satellite.doppler = doppler;
  satellite.code_rate = acqenv::kCaChipRate * (1.0 + doppler / acqenv::kL1);
  satellite.carrier_phase = uniform(random);
  satellite.cn0_dbhz = cn0;
  generator.add(satellite);

  AcqJob job = acqenv::ca_job(prn, acqenv::kCaChipRate * doppler / acqenv::kL1, 0.0, 500.0, 5,
                              noncoherent);
  const uint64_t start = 1000 + seed % 777;
  std::vector<int> i_samples, q_samples;
  generator.generate(start + 400000, i_samples, q_samples);
  auto source = [&](uint64_t count) {
    return AcqSample{256 * i_samples[count], 256 * q_samples[count], false};
  };
  AcqModel model;
  AcqResult result = model.search(job, start, source, no_memory);
  acqenv::Truth truth = acqenv::truth(job, generator, satellite, start);

  Trial trial;
  trial.detected = result.detected;
  double code_error = acqenv::code_error_chips(job, result.peaks[0].hypothesis, truth);
  double bin_error = std::fabs(acqenv::bin_hz(job, result.peaks[0].bin, 0.0, 500.0) - doppler);
  trial.located = code_error <= 0.5 && bin_error <= 500.0;

  // Loss of the nearest cell from the grid: half-chip code offset and the
  // Doppler offset from the nearest bin
  double fraction = truth.hypothesis - std::floor(truth.hypothesis);
  double code_offset = std::min(fraction, 1.0 - fraction) / 2.0;
  double nearest = std::round(doppler / 500.0) * 500.0;
  double x = M_PI * (doppler - nearest) * 1e-3;
  double sinc = x == 0.0 ? 1.0 : std::sin(x) / x;
  double gain = (1.0 - code_offset) * sinc;
  trial.loss_db = -20.0 * std::log10(gain);
  if (print) {
    std::printf("  seed %llu PRN %2d: peak h %u bin %u power %u, truth h %.2f at %.0f Hz, "
                "floor %llu, %s, %s\n",
                (unsigned long long)seed, prn, result.peaks[0].hypothesis, result.peaks[0].bin,
                result.peaks[0].power, truth.hypothesis, doppler,
                (unsigned long long)result.floor, result.detected ? "detected" : "not detected",
                trial.located ? "located" : "missed");
  }
  return trial;
}

}  // namespace

int main(int argc, char **argv) {
  int trials = 4;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+trials=", 0) == 0) trials = std::stoi(arg.substr(8));
  }

  handover_example();
  code_buffers();
  push_limits();
  register_file();

  // A strong signal must be found where the generator put it
  for (uint64_t seed = 1; seed <= 2; ++seed) {
    Trial trial = search_trial(seed, 48.0, 2, seed == 1 ? 730.0 : -250.0, true);
    check(trial.detected && trial.located, "strong signal found, seed " + std::to_string(seed));
  }

  // The 35 dB-Hz search on the model alone, printed without a pass mark
  int located = 0;
  int detected = 0;
  for (int t = 0; t < trials; ++t) {
    Trial trial = search_trial(100 + uint64_t(t), 35.0, 10, -1000.0 + 97.0 * t, true);
    located += trial.located;
    detected += trial.detected && trial.located;
  }
  std::printf("model alone at 35 dB-Hz: located %d of %d, detected and located %d\n", located,
              trials, detected);

  std::printf("%d checks, %d failed\n", checks, failures);
  if (failures) {
    std::printf("FAILED\n");
    return 1;
  }
  std::printf("PASSED\n");
  return 0;
}
