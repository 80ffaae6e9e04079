// Self-tests of the acquisition model against the specification's example,
// the code library and the signal generator's known delay and Doppler
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "../acq/acq_env.h"
#include "loss_study.h"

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
  check(!model.write(acq::kHoShape, 0xFFFFFFFFu), "HO_SHAPE takes a write");
  model.read(acq::kHoShape, data);
  check_eq("HO_SHAPE reads back its fields", data, 0x003FFF01u);
  check(model.write(acq::kResStatus, 1), "a write to RES_STATUS answers an error");
  model.write(acq::kGenCtrl, 0xFFFFFFFFu);
  model.read(acq::kGenCtrl, data);
  check_eq("JOB_GEN_CTRL undefined bits", data, 0x17u);
  for (int n = 0; n < acq::kQueueDepth; ++n) {
    model.write(acq::kCmd, 1);
  }
  model.read(acq::kCmd, data);
  check_eq("push with bad staged fields", data, acq::kPushBadField);

  model.read(acq::kDetect, data);
  check_eq("JOB_DETECT reset", data, acq::kDetectReset);
  model.write(acq::kDetect, 0xFFFFFFFFu);
  model.read(acq::kDetect, data);
  check_eq("JOB_DETECT undefined bits", data, 0x003FFFFFu);
  model.write(acq::kDetect, 0x00351234u);
  AcqJob job = model.staged_job();
  check_eq("SEP_HYPS", job.separation_hypotheses, 5);
  check_eq("SEP_BINS", job.separation_bins, 3);
  check_eq("THR", job.detect_threshold, 0x1234);
}

// Requantizer steps at exact multiples of n T
void requantizer() {
  const int64_t n = 19, step = 40;
  check_eq("zero sum", AcqModel::requantize(0, n, step), 1);
  check_eq("small negative sum", AcqModel::requantize(-1, n, step), -1);
  check_eq("just below n T", AcqModel::requantize(n * step - 1, n, step), 1);
  check_eq("at n T", AcqModel::requantize(n * step, n, step), 3);
  check_eq("at -3 n T", AcqModel::requantize(-3 * n * step, n, step), -7);
  check_eq("just below 7 n T", AcqModel::requantize(7 * n * step - 1, n, step), 13);
  check_eq("at 7 n T", AcqModel::requantize(7 * n * step, n, step), 15);
  check_eq("far past 7 n T", AcqModel::requantize(-100 * n * step, n, step), -15);
  check_eq("step 0", AcqModel::requantize(0, n, 0), 15);

  // Snapshot of a constant input: every sample lands on the same level
  AcqModel model;
  AcqJob job = acqenv::ca_job(1, 0.0, 0.0, 500.0, 1, 1);
  job.thresh = 100;
  auto source = [](uint64_t) { return AcqSample{250, -450, false}; };
  model.capture(job, 0, source);
  check_eq("snapshot length", model.snapshot_length(), 2046);
  int wrong = 0;
  for (uint32_t k = 0; k < model.snapshot_length(); ++k) {
    wrong += model.snapshot_i()[k] != 5 || model.snapshot_q()[k] != -9;
  }
  check_eq("constant input levels that differ", wrong, 0);
}

// Peak lists for hand-placed powers
std::vector<std::vector<uint32_t>> cells(uint32_t bins, uint32_t hypotheses,
                                         const std::vector<std::array<uint32_t, 3>> &list) {
  std::vector<std::vector<uint32_t>> powers(bins, std::vector<uint32_t>(hypotheses, 0));
  for (const auto &cell : list) powers[cell[1]][cell[0]] = cell[2];
  return powers;
}

void check_peaks(const std::string &what, const std::array<csl::AcqPeak, 4> &peaks,
                 const std::vector<std::array<uint32_t, 2>> &expected) {
  for (size_t p = 0; p < 4; ++p) {
    uint32_t h = p < expected.size() ? expected[p][0] : 0;
    uint32_t b = p < expected.size() ? expected[p][1] : 0;
    check(peaks[p].hypothesis == h && peaks[p].bin == b,
          what + " peak " + std::to_string(p) + " at (" + std::to_string(peaks[p].hypothesis) +
              ", " + std::to_string(peaks[p].bin) + "), expected (" + std::to_string(h) + ", " +
              std::to_string(b) + ")");
  }
}

void peak_rules() {
  AcqJob job = acqenv::ca_job(1, 0.0, 0.0, 500.0, 5, 1);
  job.separation_hypotheses = 4;
  job.separation_bins = 1;

  // The worked example: six strongest cells in falling power
  auto powers = cells(5, 2046, {{600, 2, 900}, {601, 2, 800}, {2, 3, 700}, {2044, 3, 600},
                                {600, 4, 500}, {1200, 2, 400}, {7, 0, 3}, {1500, 1, 2}});
  check_peaks("example", AcqModel::distinct_peaks(job, powers),
              {{600, 2}, {2, 3}, {600, 4}, {1200, 2}});

  // The review's case: a strong cell removes two kept neighbours, and the
  // spare places of the list bring back the cell pushed off before
  powers = cells(7, 2046, {{100, 0, 50}, {400, 0, 40}, {700, 0, 20}, {1000, 5, 35}, {1008, 5, 30},
                           {1004, 6, 45}});
  for (auto &row : powers) {
    for (auto &power : row) power = std::max<uint32_t>(power, 1);
  }
  job.bins = 7;
  check_peaks("removals refilled", AcqModel::distinct_peaks(job, powers),
              {{100, 0}, {1004, 6}, {400, 0}, {700, 0}});
  job.bins = 5;

  // A chain of three neighbours: C is lost only when A comes last. Cells of
  // power 0 are cells too and fill the list from bin 0.
  job.separation_hypotheses = 2;
  job.separation_bins = 0;
  powers = cells(5, 2046, {{10, 1, 10}, {12, 1, 20}, {14, 1, 30}});
  check_peaks("chain with A last", AcqModel::distinct_peaks(job, powers), {{14, 1}, {0, 0}, {3, 0}, {6, 0}});
  powers = cells(5, 2046, {{10, 1, 30}, {12, 1, 20}, {14, 1, 10}});
  check_peaks("chain with A first", AcqModel::distinct_peaks(job, powers), {{10, 1}, {14, 1}, {0, 0}, {3, 0}});
  powers = cells(5, 2046, {{10, 1, 20}, {12, 1, 30}, {14, 1, 10}});
  check_peaks("chain with A between", AcqModel::distinct_peaks(job, powers), {{12, 1}, {0, 0}, {3, 0}, {6, 0}});

  // Equal powers: the earlier cell ranks first and drops an equal neighbour
  powers = cells(5, 2046, {{100, 0, 50}, {101, 0, 50}, {900, 3, 50}, {5, 4, 60}});
  check_peaks("equal powers", AcqModel::distinct_peaks(job, powers), {{5, 4}, {100, 0}, {900, 3}});

  // Bins do not wrap; a separation over the whole search reaches across
  job.separation_hypotheses = 0;
  job.separation_bins = 3;
  powers = cells(5, 2046, {{40, 0, 70}, {40, 4, 80}});
  check_peaks("bins 0 and 4, separation 3", AcqModel::distinct_peaks(job, powers),
              {{40, 4}, {40, 0}, {0, 0}, {1, 0}});
  job.bins = 4;
  powers = cells(4, 2046, {{40, 0, 70}, {40, 3, 80}});
  check_peaks("bins 0 and 3, separation 3", AcqModel::distinct_peaks(job, powers),
              {{40, 3}, {0, 0}, {1, 0}, {2, 0}});

  // No separation: the four strongest, ties in search order
  job.bins = 5;
  job.separation_hypotheses = 0;
  job.separation_bins = 0;
  powers = cells(5, 2046, {{1, 0, 5}, {2, 0, 9}, {3, 0, 9}, {0, 1, 7}, {2045, 4, 9}, {8, 2, 1}});
  check_peaks("no separation", AcqModel::distinct_peaks(job, powers),
              {{2, 0}, {3, 0}, {2045, 4}, {0, 1}});

  // Random powers against the rule's properties
  std::mt19937_64 random(7);
  int separated = 0, strongest = 0, plain = 0;
  for (int round = 0; round < 200; ++round) {
    job.separation_hypotheses = uint32_t(random() % 16);
    job.separation_bins = uint32_t(random() % 4);
    const uint32_t hypotheses = uint32_t(job.hypotheses());
    std::vector<std::vector<uint32_t>> grid(5, std::vector<uint32_t>(hypotheses));
    for (auto &row : grid) {
      for (auto &power : row) power = uint32_t(random() % 64);
    }
    auto peaks = AcqModel::distinct_peaks(job, grid);
    for (int p = 0; p < 4; ++p) {
      for (int q = p + 1; q < 4; ++q) {
        int64_t d = std::abs(int64_t(peaks[p].hypothesis) - int64_t(peaks[q].hypothesis));
        d = std::min<int64_t>(d, hypotheses - d);
        separated += d <= job.separation_hypotheses &&
                     std::abs(int(peaks[p].bin) - int(peaks[q].bin)) <= int(job.separation_bins);
      }
    }
    uint32_t best = 0, best_h = 0, best_b = 0;
    for (uint32_t b = 0; b < 5; ++b) {
      for (uint32_t h = 0; h < hypotheses; ++h) {
        if (grid[b][h] > best) best = grid[b][h], best_h = h, best_b = b;
      }
    }
    strongest += peaks[0].hypothesis != best_h || peaks[0].bin != best_b;

    // Without separation the list is a stable sort by falling power
    job.separation_hypotheses = 0;
    job.separation_bins = 0;
    std::vector<std::array<uint32_t, 3>> order;
    for (uint32_t b = 0; b < 5; ++b) {
      for (uint32_t h = 0; h < hypotheses; ++h) order.push_back({grid[b][h], b, h});
    }
    std::stable_sort(order.begin(), order.end(),
                     [](const auto &x, const auto &y) { return x[0] > y[0]; });
    peaks = AcqModel::distinct_peaks(job, grid);
    for (int p = 0; p < 4; ++p) plain += peaks[p].bin != order[p][1] || peaks[p].hypothesis != order[p][2];
  }
  check_eq("random rounds with two kept neighbours", separated, 0);
  check_eq("random rounds whose peak 0 is not the first strongest cell", strongest, 0);
  check_eq("random rounds whose plain list is not the stable sort", plain, 0);
}

AcqResult numbered(uint32_t floor) {
  AcqResult result;
  result.floor = floor;
  return result;
}

uint32_t window_read(AcqModel &model, uint16_t offset) {
  uint32_t data = 0;
  model.read(offset, data);
  return data;
}

// Result queue of four, with the finished job held behind it
void result_queue() {
  AcqModel model;
  check_eq("empty queue RES_STATUS", window_read(model, acq::kResStatus), 0);
  model.write(acq::kCmd, 4);
  check_eq("pop of an empty queue", window_read(model, acq::kResStatus), 0);

  for (uint32_t n = 1; n <= 4; ++n) check(model.post(numbered(100 * n)), "post " + std::to_string(n));
  check_eq("RESULTS with four", (window_read(model, acq::kStatus) >> 12) & 7, 4);
  check(!model.post(numbered(500)), "fifth result held");
  check(model.holding(), "held result");
  check_eq("oldest floor", window_read(model, acq::kResFloorLo), 100);
  check_eq("oldest SEQ", window_read(model, acq::kResStatus) >> 16, 1);

  for (uint32_t n = 1; n <= 5; ++n) {
    check_eq("floor of result " + std::to_string(n), window_read(model, acq::kResFloorLo), 100 * n);
    check_eq("SEQ of result " + std::to_string(n), window_read(model, acq::kResStatus) >> 16, n);
    model.write(acq::kCmd, 4);
    check(!model.holding(), "nothing held after pop " + std::to_string(n));
  }
  check_eq("RESULTS after five pops", (window_read(model, acq::kStatus) >> 12) & 7, 0);
  check_eq("RES_FLOOR of an empty queue", window_read(model, acq::kResFloorLo), 0);

  // An abort keeps a held result and the queued ones
  for (uint32_t n = 6; n <= 10; ++n) model.post(numbered(100 * n));
  model.write(acq::kCmd, 2);
  check(model.holding(), "abort keeps the held result");
  check_eq("RESULTS after the abort", (window_read(model, acq::kStatus) >> 12) & 7, 4);
  model.write(acq::kCmd, 6);
  check_eq("pop with abort", window_read(model, acq::kResFloorLo), 700);
  check(!model.holding(), "the held result entered at the pop");
  check_eq("RESULTS after the pop", (window_read(model, acq::kStatus) >> 12) & 7, 4);

  // A pop and a push in one write both act
  AcqJob job = acqenv::ca_job(1, 0.0, 0.0, 500.0, 5, 10);
  for (auto &write : acqenv::job_writes(job)) model.write(write.first, write.second);
  model.write(acq::kCmd, 5);
  check_eq("push with pop queued", model.queue().size(), 1);
  check_eq("pop with push", window_read(model, acq::kResFloorLo), 800);
  for (uint32_t n = 9; n <= 10; ++n) {
    model.pop();
    check_eq("result after the abort", window_read(model, acq::kResFloorLo), 100 * n);
  }

  model.reset();
  check_eq("RESULTS after reset", (window_read(model, acq::kStatus) >> 12) & 7, 0);
  model.post(numbered(1));
  check_eq("SEQ restarts after reset", window_read(model, acq::kResStatus) >> 16, 1);
}

// A job without NEW needs a capture of its own rate and BOC flag
void snapshot_reuse() {
  AcqModel model;
  AcqJob job = acqenv::ca_job(3, 0.0, 0.0, 500.0, 1, 1);
  job.new_snapshot = false;
  auto noise = [](uint64_t count) {
    return AcqSample{int32_t((count * 2654435761u) % 1024) - 512, int32_t((count * 40503u) % 1000) - 500, false};
  };
  AcqResult result = model.search(job, 0, noise, no_memory);
  check_eq("reuse after reset refused", result.job_status, acq::kJobMismatch);
  check(!result.detected && result.floor == 0 && result.peaks[0].power == 0 && result.snap_start == 0,
        "refused result is all 0");
  model.post(result);
  check_eq("refused RES_STATUS", window_read(model, acq::kResStatus), (1u << 8) | (1u << 16));

  AcqJob capture = job;
  capture.new_snapshot = true;
  result = model.search(capture, 1234, noise, no_memory);
  check_eq("capture searched", result.job_status, acq::kJobSearched);
  const uint64_t floor = result.floor;
  result = model.search(job, 999, noise, no_memory);
  check_eq("reuse at the same rate searched", result.job_status, acq::kJobSearched);
  check_eq("reuse keeps the snapshot start", result.snap_start, 1234);
  check_eq("reuse gives the same floor", result.floor, floor);

  // Reuse within Rk >> 16 of the capture's rate either way
  const uint32_t window = job.rate >> 16;
  AcqJob other = job;
  other.rate = job.rate + window;
  check_eq("reuse at Rk + window", model.search(other, 0, noise, no_memory).job_status,
           acq::kJobSearched);
  other.rate = job.rate - window;
  check_eq("reuse at Rk - window", model.search(other, 0, noise, no_memory).job_status,
           acq::kJobSearched);
  other.rate = job.rate + window + 1;
  check_eq("reuse past Rk + window", model.search(other, 0, noise, no_memory).job_status,
           acq::kJobMismatch);
  other.rate = job.rate - window - 1;
  check(model.reuse_refused(other), "reuse below Rk - window");
  other = job;
  other.boc = true;
  other.rate = job.rate >> 1;
  check(model.reuse_refused(other), "reuse with another BOC flag");
  check_eq("snapshot kept after a refusal", model.snapshot_length(), 2046);

  // An aborted capture still counts as started, with an empty snapshot
  other = capture;
  other.rate += 4 * window;
  model.start_capture(other);
  model.abort(true);
  AcqJob reuse = other;
  reuse.new_snapshot = false;
  result = model.search(reuse, 0, noise, no_memory);
  check_eq("reuse after an aborted capture searched", result.job_status, acq::kJobSearched);
  check(result.short_snapshot && result.floor == 0, "empty snapshot is SHORT with floor 0");
  check(model.reuse_refused(job), "first rate refused after the aborted capture of another");
  model.reset();
  check(model.reuse_refused(job), "reuse refused after reset");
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
  // Step near a third of the sum's deviation for the 4-bit snapshot
  job.thresh = 40;
  job.shift = 3;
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
  bool study = false;
  int model_checks = 2;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+trials=", 0) == 0) trials = std::stoi(arg.substr(8));
    if (arg == "+loss_study") study = true;
    if (arg.rfind("+model_checks=", 0) == 0) model_checks = std::stoi(arg.substr(14));
  }

  if (study) {
    int study_failures = csl::acqstudy::run(trials, model_checks);
    std::printf("%s\n", study_failures ? "FAILED" : "PASSED");
    return study_failures ? 1 : 0;
  }

  handover_example();
  code_buffers();
  push_limits();
  register_file();
  requantizer();
  peak_rules();
  result_queue();
  snapshot_reuse();

  // A strong signal must be found where the generator put it
  for (uint64_t seed = 1; seed <= 2; ++seed) {
    Trial trial = search_trial(seed, 48.0, 2, seed == 1 ? 730.0 : -250.0, true);
    check(trial.detected && trial.located, "strong signal found, seed " + std::to_string(seed));
  }

  // The 35 dB-Hz search on the model alone, printed without a pass mark
  int located = 0;
  int detected = 0;
  for (int t = 0; t < trials; ++t) {
    Trial trial = search_trial(100 + uint64_t(t), 35.0, 10, -1000.0 + std::fmod(97.0 * t, 2000.0), true);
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
