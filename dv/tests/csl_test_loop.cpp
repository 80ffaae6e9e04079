// Closed carrier and code loops through the full design
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <set>
#include <string>

#include "csl_test_util.h"

namespace csl_tb {
namespace {

// C/A chips on a fast code clock, one epoch in 2,728 samples (71 us)
constexpr uint32_t kFastRate = 0x60000000;
constexpr uint64_t kEpoch = 2728;
constexpr uint64_t kSpan = 1023ull << 32;

constexpr uint32_t kCarrEn = 1u << 0;
constexpr uint32_t kCodeEn = 1u << 1;
constexpr uint32_t kThird = 1u << 2;
constexpr uint32_t kFllEn = 1u << 3;
constexpr uint32_t kCostas = 1u << 4;
constexpr uint32_t kFllData = 1u << 7;
constexpr uint32_t kPcpc = 1u << 9;
constexpr uint32_t kAidEn = 1u << 10;
constexpr uint32_t kCaRatio = 174308;

Component fast_sat(int prn, double doppler, uint64_t seed) {
  Component c;
  c.chips = ca_chips(prn);
  c.code_rate = kFastRate;
  c.code_pos0 = (seed * 0x9E3779B97F4A7C15ull) % kSpan;
  c.carr_freq = freq_word(doppler);
  c.carr_phase0 = static_cast<uint32_t>(seed * 2654435761u);
  c.amplitude = 2.5;
  c.bit_epochs = 20;
  c.bit_seed = static_cast<uint32_t>(seed);
  return c;
}

// Coefficient word with the smallest shift, K = m * 2^(s - 48)
uint16_t gain_word(double value) {
  for (int shift = 0; shift < 64; ++shift) {
    const double mantissa = std::round(value * std::ldexp(1.0, 48 - shift));
    if (mantissa < 1024) return static_cast<uint16_t>((shift << 10) | static_cast<int>(mantissa));
  }
  return 0;
}

struct LoopDesign {
  double pll_bandwidth = 500.0;
  double dll_bandwidth = 200.0;
  double fll_fraction = 0.05;
  double fll_rate_fraction = 0.0;
  int epochs = 1;
  bool carrier = true;
  bool code = true;
  bool pcpc = false;
  double pcpc_bandwidth = 300.0;
  uint64_t epoch_samples = kEpoch;
  uint32_t pli_shift = 4;
  bool fll = true;
  bool aiding = false;
};

// Third-order PLL, with FLL assist unless turned off, and a first-order DLL.
// Aiding is off unless asked for, because the fast code clock is not tied to
// the carrier
std::array<uint32_t, 8> loop_words(const LoopDesign &d) {
  const double samples = static_cast<double>(d.epochs * d.epoch_samples);
  const double interval = samples / kSampleRate;
  const double w0 = d.pll_bandwidth / 0.7845;
  std::array<uint32_t, 8> w{};
  w[0] = (d.carrier ? kCarrEn : 0) | (d.code ? kCodeEn : 0) | kThird | (d.fll ? kFllEn : 0) | kCostas | kFllData |
         (d.pcpc ? kPcpc : 0) | (d.aiding ? kAidEn : 0) | (3u << 12) | (d.pli_shift << 16) | (16u << 20) |
         (24u << 26);
  const uint16_t kp = gain_word(2.4 * w0 / kSampleRate);
  const uint16_t kf = gain_word(1.1 * w0 * w0 * interval / kSampleRate);
  const uint16_t ka = gain_word(w0 * w0 * w0 * interval * interval / kSampleRate);
  const uint16_t kff = d.fll ? gain_word(d.fll_fraction / samples) : 0;
  w[1] = kp | (static_cast<uint32_t>(kf) << 16);
  w[2] = ka | (static_cast<uint32_t>(kff) << 16);

  // The power discriminator has a slope of about 2.667 per chip
  const uint16_t kdp = gain_word(2.0 * 4.0 * d.dll_bandwidth * interval / (2.667 * samples));
  w[3] = gain_word(d.fll_rate_fraction / samples) | (static_cast<uint32_t>(kdp) << 16);
  const int16_t offset = static_cast<int16_t>(std::lround(-10.0 * std::log10(interval) * 256.0));
  w[4] = static_cast<uint32_t>(static_cast<uint16_t>(offset)) << 16;
  w[5] = (d.aiding ? kCaRatio : 0) | (2u << 24);
  const double wp = d.pcpc_bandwidth / 0.53;
  w[6] = gain_word(1.414 * wp * interval) | (static_cast<uint32_t>(gain_word(wp * wp * interval * interval)) << 16);
  return w;
}

Image loop_image(const Image &base, const std::array<uint32_t, 8> &words) {
  Image image = base;
  for (int w = 0; w < 8; ++w) image.loop[w] = words[w];
  return image;
}

// Start words off the signal by a frequency, a phase and a code offset
Image offset_image(Image image, double hertz, double cycles, double chips) {
  image.carr_freq -= freq_word(hertz);
  image.carr_phase -= static_cast<uint32_t>(static_cast<int64_t>(std::llround(cycles * 4294967296.0)));
  const uint64_t position = (static_cast<uint64_t>(image.code_chip) << 32) | image.code_frac;
  const int64_t shift = std::llround(chips * 4294967296.0);
  set_position(image, static_cast<uint64_t>((static_cast<int64_t>(position) + shift + static_cast<int64_t>(kSpan)) %
                                            static_cast<int64_t>(kSpan)));
  return image;
}

struct StartError {
  double hertz = 0.0;
  double cycles = 0.0;
  double chips = 0.0;
};

// One satellite in noise, tracked by channels with closed loops. The signal
// is in place from construction, and a test may change the input path before
// it starts a channel. The bench must outlive the run, because the harness
// draws its samples from the bench's own signal.
class LoopBench {
 public:
  LoopBench(Harness &h, int prn, const Component &satellite, uint64_t noise_seed, double noise = 2.0)
      : signal(noise_seed, noise), sat(satellite), prn_(prn), h_(h) {
    h.model.keep_chain = true;
    signal.add(sat);
    h.source = signal.source();
  }
  LoopBench(const LoopBench &) = delete;
  LoopBench &operator=(const LoopBench &) = delete;

  // Start 20 blocks ahead on the signal's words, less an error if given
  Image start(int channel, const LoopDesign &design, uint32_t interval = 1, const StartError &error = StartError{},
              uint32_t sync = 0) {
    Image image = aligned(ca_image(prn_, sat, 0), sat, block_ahead(h_, 20));
    const uint64_t position = (static_cast<uint64_t>(image.code_chip) << 32) | image.code_frac;
    set_position(image, position % kSpan);
    if (error.hertz != 0.0 || error.cycles != 0.0 || error.chips != 0.0) {
      image = offset_image(image, error.hertz, error.cycles, error.chips);
    }
    image = loop_image(image, loop_words(design));
    image.interval = interval;
    image.sync = sync;
    start_channel(h_, channel, image);
    return image;
  }

  Composite signal;
  Component sat;

 private:
  int prn_;
  Harness &h_;
};

// First sample at which the code position reaches e code lengths
uint64_t epoch_sample(const Image &image, uint64_t e) {
  const unsigned __int128 a0 = (static_cast<unsigned __int128>(image.code_chip) << 32) | image.code_frac;
  const unsigned __int128 target = static_cast<unsigned __int128>(e) * (static_cast<uint64_t>(image.code_len) << 32);
  const unsigned __int128 travel = target > a0 ? target - a0 : 0;
  const uint64_t steps = static_cast<uint64_t>((travel + image.code_rate - 1) / image.code_rate);
  return 16 * image.start_block + steps;
}

// Periodic measurement strobe, so the measurement records carry loop fields
void strobe_every(Harness &h, uint32_t period) {
  const uint64_t first = h.samples() + 4000;
  h.write(reg::STB_CMP_LO, static_cast<uint32_t>(first));
  h.write(reg::STB_CMP_HI, static_cast<uint32_t>(first >> 32));
  h.write(reg::STB_PERIOD, period);
  h.write(reg::STB_CTRL, CMP_ARM | CMP_PERIODIC);
}

// CH_LOOP of a channel now and then while the run goes on
void run_reading(Harness &h, const std::vector<int> &channels, uint64_t cycles, uint64_t every = 40000) {
  const uint64_t end = h.cycle() + cycles;
  while (h.cycle() < end) {
    h.run(std::min<uint64_t>(every, end - h.cycle()));
    for (int channel : channels) {
      clear_of_slot(h, channel);
      h.read(static_cast<uint16_t>(reg::CH_LOOP + 4 * channel));
    }
  }
}

// Truth of one dump: carrier frequency and phase error against the signal
struct Truth {
  uint64_t boundary = 0;
  double freq_hz = 0.0;
  double phase = 0.0;  // cycles, folded to a half cycle for Costas
  double phase_err = 0.0;
  double code_err = 0.0;
  bool committed = false;
  bool version = false;
  uint32_t carr_freq = 0;
};

double signed_cycles(uint32_t word) { return static_cast<int32_t>(word) / 4294967296.0; }

std::vector<Truth> truth_of(Harness &h, int channel, const Component &sat, int generation = -1) {
  std::vector<Truth> out;
  for (const auto &link : h.model.chain) {
    const csl::QueueEntry &e = link.entry;
    if (e.channel != channel || e.marker()) continue;
    if (generation >= 0 && e.generation != generation) continue;
    Truth t;
    t.boundary = e.boundary;
    t.freq_hz = signed_cycles(e.carr_freq - sat.carr_freq) * kSampleRate;
    const uint32_t error = sat.phase(e.opened) - e.start_phase;
    double folded = signed_cycles(error << 1) / 2.0;
    t.phase = folded;
    t.phase_err = static_cast<int16_t>(link.loop.phase_err) / 65536.0;
    t.code_err = static_cast<int16_t>(link.loop.code_err) / 32768.0;
    t.committed = e.freq_committed;
    t.version = e.setup_version;
    t.carr_freq = e.carr_freq;
    out.push_back(t);
  }
  return out;
}

double mean_abs(const std::vector<Truth> &v, size_t from, size_t to, double Truth::*field) {
  double sum = 0.0;
  size_t count = 0;
  for (size_t n = from; n < to && n < v.size(); ++n, ++count) sum += std::fabs(v[n].*field);
  return count ? sum / static_cast<double>(count) : 0.0;
}

void check_pull_in(Harness &h, const std::vector<Truth> &truth, double start_hz) {
  const size_t n = truth.size();
  if (!h.check(n >= 12, "only %zu dumps of the tracked channel", n)) return;
  for (size_t k = 0; k < n; k += std::max<size_t>(1, n / 8)) {
    h.note("dump %zu: freq error %.1f Hz, phase error %.4f cycle, e_p %.4f, e_c %.4f", k, truth[k].freq_hz,
           truth[k].phase, truth[k].phase_err, truth[k].code_err);
  }
  const double early_phase = mean_abs(truth, 0, 4, &Truth::phase);
  const double late_phase = mean_abs(truth, n - 4, n, &Truth::phase);
  const double early_code = mean_abs(truth, 0, 4, &Truth::code_err);
  const double late_code = mean_abs(truth, n - 4, n, &Truth::code_err);
  const double late_freq = mean_abs(truth, n - 4, n, &Truth::freq_hz);
  h.check(late_phase < 0.6 * early_phase,
          "carrier phase error %.4f cycle over the last dumps, %.4f over the first: the PLL does not pull in", late_phase,
          early_phase);
  h.check(late_freq < start_hz, "carrier frequency still %.1f Hz off at the end, %.1f at the start", late_freq,
          start_hz);
  h.check(late_code < 0.7 * early_code, "code error %.4f over the last dumps, %.4f over the first: the DLL does not pull in",
          late_code, early_code);
}

uint32_t err_status(Harness &h) { return h.read(reg::ERR_STATUS); }

// Accumulated carrier phase of each measurement record of a channel, in
// cycles, less the signal's own accumulated phase at the strobe sample
std::vector<std::pair<uint64_t, double>> phase_track(Harness &h, int channel, const Component &sat) {
  std::vector<std::pair<uint64_t, double>> out;
  for (const auto &record : h.meas.seen) {
    const csl::MeasFields m = record.meas();
    if (m.channel != channel || m.state != STATE_RUNNING) continue;
    const int64_t cycles = static_cast<int64_t>(m.carr_cycles << 24) >> 24;
    const double measured =
        static_cast<double>(cycles) + (static_cast<double>(m.carr_phase) + static_cast<double>(m.residual)) / 4294967296.0;
    const __int128 signal = static_cast<__int128>(sat.carr_phase0) +
                            static_cast<__int128>(m.strobe) * static_cast<int32_t>(sat.carr_freq);
    const double truth = static_cast<double>(signal) / 4294967296.0;
    out.push_back({m.strobe, measured - truth});
  }
  return out;
}

// Every strobe from `from` on lies within 0.05 cycle of the locked offset,
// which is a whole or half cycle for a Costas loop
void check_phase_track(Harness &h, const std::vector<std::pair<uint64_t, double>> &track, uint64_t from,
                       const char *what) {
  size_t first = 0;
  while (first < track.size() && track[first].first < from) ++first;
  if (!h.check(first >= 1 && first + 4 < track.size(), "%s: %zu strobes, %zu before the check", what, track.size(),
               first)) {
    return;
  }
  const double offset = track[first - 1].second;
  const double locked = std::round(2.0 * offset) / 2.0;
  double worst = 0.0;
  for (size_t n = first - 1; n < track.size(); ++n) {
    const double error = track[n].second - locked;
    worst = std::max(worst, std::fabs(error));
    h.check(std::fabs(error) < 0.05, "%s: strobe at sample %llu measures %.4f cycle off the locked phase", what,
            static_cast<unsigned long long>(track[n].first), error);
  }
  h.note("%s: %zu strobes, largest error %.4f cycle", what, track.size() - first + 1, worst);
}


// PCPC on a locked channel, then a commit of a new interval length with the
// PCPC gains for that length: the measured phase must follow the signal
// through the change
void pcpc_length_change(Harness &h, LoopBench &bench, int channel, int from_epochs, int to_epochs) {
  LoopDesign design;
  design.pll_bandwidth = 250.0;
  design.epochs = from_epochs;
  Image image = bench.start(channel, design, static_cast<uint32_t>(from_epochs));
  wait_state(h, channel, STATE_RUNNING, 200000);
  strobe_every(h, kEpoch + 13);
  const uint64_t from_span = static_cast<uint64_t>(from_epochs) * kEpoch * kSampleCycles;
  run_reading(h, {channel}, 8 * from_span);

  Image entry = image;
  entry.loop[0] |= kPcpc;
  entry.mask = MASK_LOOP_WORD0;
  h.stage(entry);
  h.check(h.command(channel, OP_COMMIT) == RESULT_ACCEPTED, "PCPC entry commit refused");
  const uint64_t entered = h.samples();
  run_reading(h, {channel}, 10 * from_span);

  LoopDesign next = design;
  next.epochs = to_epochs;
  const std::array<uint32_t, 8> words = loop_words(next);
  Image change = entry;
  for (int w = 0; w < 8; ++w) change.loop[w] = words[w];
  change.loop[0] |= kPcpc;
  change.interval = (entry.interval & ~0x1Fu) | static_cast<uint32_t>(to_epochs);
  change.mask = MASK_INTERVAL | (0xFFu * MASK_LOOP_WORD0);
  h.stage(change);
  h.check(h.command(channel, OP_COMMIT) == RESULT_ACCEPTED, "commit of %d-epoch intervals refused", to_epochs);
  const uint64_t changed = h.samples();
  run_reading(h, {channel}, std::max(8 * to_epochs, 24) * kEpoch * kSampleCycles);
  h.write(reg::STB_CTRL, 0);
  finish(h);

  // Interval lengths before and after the change, and PCPC on throughout
  int before = 0;
  int after = 0;
  int pcpc_after = 0;
  uint64_t previous = 0;
  for (const auto &link : h.model.chain) {
    if (link.entry.channel != channel || link.entry.marker()) continue;
    if (previous != 0) {
      const uint64_t epochs = (link.entry.boundary - previous + kEpoch / 2) / kEpoch;
      if (link.entry.boundary < changed && epochs == static_cast<uint64_t>(from_epochs)) ++before;
      if (link.entry.boundary > changed && epochs == static_cast<uint64_t>(to_epochs)) {
        ++after;
        if (link.loop.flags & (1u << 6)) ++pcpc_after;
      }
    }
    previous = link.entry.boundary;
  }
  h.note("%d intervals of %d epochs before the change, %d of %d epochs after it, %d of those in PCPC", before,
         from_epochs, after, to_epochs, pcpc_after);
  h.check(after >= 6 && pcpc_after == after, "%d intervals of %d epochs after the change, %d in PCPC", after, to_epochs,
          pcpc_after);
  check_phase_track(h, phase_track(h, channel, bench.sat), entered, "PCPC interval change");
}

// Dump records of one channel as the ring delivered them
struct DumpView {
  uint64_t boundary = 0;
  bool aligned = false;
  bool freq_commit = false;
  uint16_t lock = 0;
};

std::vector<DumpView> dumps_of(Harness &h, int channel) {
  std::vector<DumpView> out;
  for (const auto &record : h.dump.seen) {
    if ((record.bytes[1] & 0x7F) != channel) continue;
    const csl::DumpFields fields = record.dump();
    out.push_back({fields.boundary, (record.bytes[3] & 1) != 0, fields.freq_commit, fields.lock});
  }
  return out;
}

// Whole code periods of a signal from sample 0 to a sample
uint64_t signal_epoch(const Component &sat, uint64_t sample) {
  const unsigned __int128 position =
      static_cast<unsigned __int128>(sat.code_pos0) + static_cast<unsigned __int128>(sample) * sat.code_rate;
  return static_cast<uint64_t>(position / kSpan);
}

// Key and value lines of the loop analysis script, which sits with the loop
// unit test; a script that cannot run fails the test
std::map<std::string, double> loop_bounds(Harness &h, const std::string &arguments) {
  std::map<std::string, double> values;
  std::string folder = __FILE__;
  folder = folder.find('/') == std::string::npos ? "dv/tests" : folder.substr(0, folder.rfind('/'));
  const std::string command = "python3 " + folder + "/../unit/loop/bounds.py " + arguments + " 2>&1";
  FILE *pipe = popen(command.c_str(), "r");
  if (!h.check(pipe != nullptr, "could not start %s", command.c_str())) return values;
  char line[512];
  while (std::fgets(line, sizeof line, pipe)) {
    std::string text(line);
    while (!text.empty() && (text.back() == '\n' || text.back() == '\r')) text.pop_back();
    const size_t equals = text.find('=');
    if (!h.check(equals != std::string::npos, "unparsed line from the loop analysis: %s", text.c_str())) continue;
    values[text.substr(0, equals)] = std::strtod(text.c_str() + equals + 1, nullptr);
  }
  const int status = pclose(pipe);
  h.check(status == 0, "%s exited with status %d", command.c_str(), status);
  return values;
}

double bound_value(Harness &h, const std::map<std::string, double> &values, const char *key) {
  const auto found = values.find(key);
  if (!h.check(found != values.end(), "the loop analysis gave no %s", key)) return std::nan("");
  return found->second;
}

uint64_t plusarg_value(Harness &h, const char *name, uint64_t fallback) {
  const std::string prefix = std::string("+") + name + "=";
  for (const std::string &arg : h.options.plusargs) {
    if (arg.rfind(prefix, 0) == 0) return std::strtoull(arg.c_str() + prefix.size(), nullptr, 0);
  }
  return fallback;
}

}  // namespace

// Pull-in from 40 Hz, a tenth of a cycle and a quarter chip off
CSL_TEST(loop_track, 1200000) {
  bring_up(h);
  LoopBench bench(h, 7, fast_sat(7, 1200.0, 3 + h.options.seed), h.options.seed ^ 0x1007);
  const Component &sat = bench.sat;
  const int channel = 11;
  bench.start(channel, LoopDesign{}, 1, {40.0, 0.1, 0.25});
  strobe_every(h, 20011);
  run_reading(h, {channel}, 620000);
  h.write(reg::STB_CTRL, 0);
  finish(h);

  check_pull_in(h, truth_of(h, channel, sat), 40.0);
  h.check((err_status(h) & ERR_LOOP_LATE) == 0, "LOOP_LATE set with one channel");
  h.check(h.meas.records > 0, "no measurement record");
}

// A data bit flips inside an interval of two epochs while the loops are closed
CSL_TEST(loop_data_flip, 1200000) {
  bring_up(h);
  Component steady = fast_sat(5, -800.0, 17 + h.options.seed);
  steady.bit_epochs = 0;
  LoopBench bench(h, 5, steady, h.options.seed ^ 0xF11B);
  const Component &sat = bench.sat;
  const int channel = 40;
  LoopDesign design;
  design.epochs = 2;
  design.pll_bandwidth = 250.0;
  design.dll_bandwidth = 100.0;
  const Image image = bench.start(channel, design, 2, {20.0, 0.05, 0.1});

  // Flip the sign 5/8 into the seventh interval, after the loop has settled
  const uint64_t arm = epoch_sample(image, 1);
  const uint64_t flip = arm + 6 * 2 * kEpoch + kEpoch + kEpoch / 4;
  bench.signal.parts[0].flip_from = flip;
  run_reading(h, {channel}, 700000);
  finish(h);

  const std::vector<Truth> truth = truth_of(h, channel, sat);
  size_t across = truth.size();
  for (size_t n = 0; n < truth.size(); ++n) {
    if (truth[n].boundary > flip && truth[n].boundary - flip < 2 * kEpoch) across = n;
  }
  if (!h.check(across + 3 < truth.size(), "no interval holds the flip with dumps after it (%zu dumps)", truth.size())) {
    return;
  }
  h.note("flip at sample %llu in dump %zu", static_cast<unsigned long long>(flip), across);
  const double after = mean_abs(truth, across + 1, truth.size(), &Truth::phase);
  h.check(after < 0.05, "carrier phase error %.4f cycle after the flip: the PLL lost the carrier", after);
}

// Host carrier frequency commit applied in the slot that closes an interval
CSL_TEST(loop_commit_race, 1600000) {
  bring_up(h);
  LoopBench bench(h, 12, fast_sat(12, 600.0, 29 + h.options.seed), h.options.seed ^ 0xC0);
  const Component &sat = bench.sat;
  const int channel = 23;
  bench.start(channel, LoopDesign{});
  wait_state(h, channel, STATE_RUNNING, 200000);
  h.run(60000);

  // Aim the commit at the slot of the block holding the next boundary, a
  // cycle earlier, on it and a cycle later. The ring readers pause around
  // each commit so that their polls do not move its handshake.
  h.dump.quiet_for_timing();
  h.meas.quiet_for_timing();
  const int64_t latency = write_latency(h);
  h.dump.paused = false;
  h.meas.paused = false;
  std::vector<uint32_t> committed;
  std::vector<uint64_t> dump_blocks;
  for (int attempt = 0; attempt < 3; ++attempt) {
    h.dump.quiet_for_timing();
    h.meas.quiet_for_timing();
    uint64_t boundary = 0;
    for (auto it = h.model.chain.rbegin(); it != h.model.chain.rend(); ++it) {
      if (it->entry.channel == channel && !it->entry.marker()) {
        boundary = it->entry.boundary;
        break;
      }
    }
    uint64_t next = boundary + kEpoch;
    while (next / 16 <= h.current_block() + 3) next += kEpoch;
    const uint32_t word = sat.carr_freq + freq_word(15.0 * (attempt + 1));
    h.write(reg::ST_CARR_FREQ, word);
    h.write(reg::ST_MASK, MASK_CARR_FREQ);
    const int64_t slot = h.predict_sweep(static_cast<int64_t>(next / 16)) + channel;
    const int64_t offset = write_at(h, reg::CMD, cmd_word(channel, OP_COMMIT), slot + attempt - 1, latency);
    h.dump.paused = false;
    h.meas.paused = false;
    h.check(offset == 0, "commit of %.0f Hz aimed %d cycles from the slot of block %llu, landed %lld off", 15.0 * (attempt + 1),
            attempt - 1, static_cast<unsigned long long>(next / 16), static_cast<long long>(offset));
    committed.push_back(word);
    dump_blocks.push_back(next / 16);
    h.run(5 * kEpoch * kSampleCycles);
  }
  finish(h);

  // In the design's records: the slot aimed at closed an interval, that dump
  // ran under the old setup and the next one carries FREQ_COMMIT, because the
  // apply read comes a sweep after the dump slot
  const std::vector<DumpView> dumps = dumps_of(h, channel);
  for (size_t n = 0; n < dump_blocks.size(); ++n) {
    size_t at = dumps.size();
    for (size_t k = 0; k < dumps.size(); ++k) {
      if (dumps[k].boundary / 16 == dump_blocks[n]) at = k;
    }
    if (!h.check(at + 1 < dumps.size(), "commit %zu: no dump record closes in block %llu, or none follows it", n,
                 static_cast<unsigned long long>(dump_blocks[n]))) {
      continue;
    }
    h.check(!dumps[at].freq_commit && dumps[at + 1].freq_commit,
            "commit %zu: FREQ_COMMIT %d on the dump at %llu and %d on the next one at %llu", n, dumps[at].freq_commit,
            static_cast<unsigned long long>(dumps[at].boundary), dumps[at + 1].freq_commit,
            static_cast<unsigned long long>(dumps[at + 1].boundary));
  }

  // Each commit shows in one dump, and the dump after it runs on the committed word
  const std::vector<Truth> truth = truth_of(h, channel, sat);
  size_t seen = 0;
  for (size_t n = 0; n + 1 < truth.size(); ++n) {
    if (!truth[n].committed) continue;
    if (seen < committed.size()) {
      h.check(truth[n + 1].carr_freq == committed[seen],
              "dump after FREQ_COMMIT %zu ran on 0x%08x, the commit wrote 0x%08x: an older update was applied", seen,
              truth[n + 1].carr_freq, committed[seen]);
    }
    ++seen;
  }
  h.check(seen == committed.size(), "%zu dumps with FREQ_COMMIT, %zu commits", seen, committed.size());
}

// Every channel closes an interval in the same block; all updates must be on time
CSL_TEST(loop_burst_96, 2000000) {
  BenchSetup setup;
  setup.meas_ring = false;
  bring_up(h, setup);
  Composite signal(h.options.seed ^ 0x96, 2.0);
  Component sat = fast_sat(19, 2500.0, 41 + h.options.seed);
  signal.add(sat);
  h.source = signal.source();

  const uint64_t start = block_ahead(h, 400);
  const Image image = loop_image(aligned(ca_image(19, sat, 0), sat, start), loop_words(LoopDesign{}));
  for (int channel = 0; channel < kChannels; ++channel) start_channel(h, channel, image);
  h.check(h.current_block() < start, "the 96 starts ran past the start block");
  run_reading(h, {0, 95}, 4 * kEpoch * kSampleCycles + 60000, 30000);
  finish(h);

  const uint32_t errors = err_status(h);
  h.check((errors & ERR_LOOP_LATE) == 0, "ERR_STATUS 0x%08x: LOOP_LATE after a burst of 96 dumps", errors);
  h.check(h.dump.records >= 3u * kChannels, "only %llu dump records", static_cast<unsigned long long>(h.dump.records));
}

// Commit of some loop words only; the new setup applies from the next interval
CSL_TEST(loop_partial_commit, 1600000) {
  bring_up(h);
  LoopBench bench(h, 3, fast_sat(3, -1500.0, 53 + h.options.seed), h.options.seed ^ 0x9C);
  const Component &sat = bench.sat;
  const int channel = 60;
  const Image image = bench.start(channel, LoopDesign{}, 1, {30.0, 0.05, 0.1});
  wait_state(h, channel, STATE_RUNNING, 200000);
  h.run(80000);

  // Narrower PLL and DLL: words 1 to 3
  LoopDesign narrow;
  narrow.pll_bandwidth = 200.0;
  narrow.dll_bandwidth = 50.0;
  const std::array<uint32_t, 8> words = loop_words(narrow);
  Image change = image;
  for (int w = 1; w <= 3; ++w) change.loop[w] = words[w];
  change.mask = (MASK_LOOP_WORD0 << 1) | (MASK_LOOP_WORD0 << 2) | (MASK_LOOP_WORD0 << 3);
  h.stage(change);
  h.check(h.command(channel, OP_COMMIT) == RESULT_ACCEPTED, "commit of loop words 1 to 3 refused");
  run_reading(h, {channel}, 100000);

  // Carrier loop opened by word 0 alone
  change.loop[0] &= ~kCarrEn;
  change.mask = MASK_LOOP_WORD0;
  h.stage(change);
  h.check(h.command(channel, OP_COMMIT) == RESULT_ACCEPTED, "commit of loop word 0 refused");
  run_reading(h, {channel}, 120000);
  finish(h);

  // Markers carry the words after each commit
  int applies = 0;
  for (const auto &link : h.model.chain) {
    const csl::QueueEntry &e = link.entry;
    if (e.channel != channel || !e.apply_marker) continue;
    ++applies;
    h.check(e.loop_cfg[1] == words[1] && e.loop_cfg[3] == words[3] && e.loop_cfg[4] == image.loop[4],
            "apply marker %d does not carry the merged loop words", applies);
  }
  h.check(applies == 2, "%d apply markers, 2 expected", applies);

  // With the carrier loop open the frequency stays put from the second dump of the new version
  const std::vector<Truth> truth = truth_of(h, channel, sat);
  size_t first_open = truth.size();
  int flips = 0;
  for (size_t n = 1; n < truth.size(); ++n) {
    if (truth[n].version != truth[n - 1].version && ++flips == 2) first_open = n;
  }
  if (!h.check(first_open + 3 < truth.size(), "too few dumps after the second commit (%zu of %zu)", first_open,
               truth.size())) {
    return;
  }
  for (size_t n = first_open + 2; n < truth.size(); ++n) {
    h.check(truth[n].carr_freq == truth[first_open + 1].carr_freq,
            "carrier word moved to 0x%08x at dump %zu with the carrier loop open", truth[n].carr_freq, n);
  }
}

// CN0_LOG2 lowered from 4 to 1 by a commit at WIN_COUNT 5 of the first window.
// The commit applies at the boundary that closes the sixth dump, the seventh
// takes the count past 2 and ends the window without an estimate, and the
// ninth gives the first estimate, over dumps 8 and 9.
CSL_TEST(loop_cn0_lowered, 700000) {
  bring_up(h);
  LoopBench bench(h, 12, fast_sat(12, 900.0, 71 + h.options.seed), h.options.seed ^ 0xC40);
  const int channel = 9;
  LoopDesign open;
  open.carrier = false;
  open.code = false;
  std::array<uint32_t, 8> words = loop_words(open);
  words[0] = (words[0] & ~(0xFu << 12)) | (4u << 12);
  Image image = aligned(ca_image(12, bench.sat, 0), bench.sat, block_ahead(h, 20));
  set_position(image, ((static_cast<uint64_t>(image.code_chip) << 32) | image.code_frac) % kSpan);
  image = loop_image(image, words);
  start_channel(h, channel, image);
  strobe_every(h, 9001);

  // Commit mid-interval after the fifth dump
  auto dumps_seen = [&] {
    h.model.advance(h.position_at(h.cycle()));
    std::vector<uint64_t> boundaries;
    for (const auto &link : h.model.chain) {
      if (link.entry.channel == channel && !link.entry.marker()) boundaries.push_back(link.entry.boundary);
    }
    return boundaries;
  };
  h.wait_until([&] { return dumps_seen().size() >= 5; }, 250000, "the fifth dump");
  const uint64_t fifth = dumps_seen()[4];
  h.wait_until([&] { return h.samples() >= fifth + kEpoch / 3; }, 40000, "a third of the sixth interval");
  h.write(static_cast<uint16_t>(reg::ST_LOOP), (words[0] & ~(0xFu << 12)) | (1u << 12));
  h.write(reg::ST_MASK, MASK_LOOP_WORD0);
  h.check(h.command(channel, OP_COMMIT) == RESULT_ACCEPTED, "commit of CN0_LOG2 1 refused");
  run_reading(h, {channel}, 8 * 10 * kEpoch, 9001);
  h.write(reg::STB_CTRL, 0);
  finish(h);

  // Committed at WIN_COUNT 5, applied after the interval open at the commit
  int before = 0;
  bool applied = false;
  for (const auto &link : h.model.chain) {
    if (link.entry.channel != channel) continue;
    if (link.entry.apply_marker) {
      applied = true;
      break;
    }
    if (!link.entry.marker()) ++before;
  }
  h.check(applied && before == 6, "apply marker after %d dumps (found %d), expected after 6", before, applied);

  // Records as the ring gave them
  std::vector<csl::DumpFields> records;
  for (const auto &record : h.dump.seen) {
    if (record.bytes[0] == 0x01 && (record.bytes[1] & 0x7F) == channel) records.push_back(record.dump());
  }
  if (!h.check(records.size() >= 13, "only %zu dump records of channel %d", records.size(), channel)) return;
  for (size_t n = 0; n < records.size(); ++n) {
    h.note("dump %zu: CN0 0x%04x, LOCK 0x%04x", n + 1, records[n].cn0, records[n].lock);
  }
  for (size_t n = 0; n < 8; ++n) {
    h.check(records[n].cn0 == 0 && (records[n].lock & 2) == 0,
            "dump %zu: CN0 0x%04x and CN0_VALID %d before the first estimate", n + 1, records[n].cn0,
            (records[n].lock >> 1) & 1);
  }
  for (size_t n = 8; n < 13; n += 2) {
    h.check((records[n].lock & 2) != 0 && records[n].cn0 != 0 && records[n].cn0 != 0xFFFF,
            "dump %zu: CN0 0x%04x and CN0_VALID %d, an estimate of 2 dumps expected", n + 1, records[n].cn0,
            (records[n].lock >> 1) & 1);
  }
  h.check(h.meas.records > 0, "no measurement record");
}

// Stop, then start on another PRN within 128 blocks of the last dump
CSL_TEST(loop_restart, 1600000) {
  bring_up(h);
  h.model.keep_chain = true;
  Composite signal(h.options.seed ^ 0x3E, 2.0);
  signal.add(fast_sat(5, 3200.0, 61 + h.options.seed));
  signal.add(fast_sat(17, -1500.0, 67 + h.options.seed));
  signal.parts[1].amplitude = 2.0;
  h.source = signal.source();

  const int channel = 9;
  Image old_image = offset_image(aligned(ca_image(5, signal.parts[0], 0), signal.parts[0], block_ahead(h, 20)), 30.0,
                                 0.05, 0.1);
  old_image = loop_image(old_image, loop_words(LoopDesign{}));
  start_channel(h, channel, old_image);
  wait_state(h, channel, STATE_RUNNING, 200000);
  run_reading(h, {channel}, 120000);
  const int old_generation = status_generation(channel_status(h, channel));

  h.check(h.command(channel, OP_STOP) == RESULT_ACCEPTED, "stop refused");
  wait_state(h, channel, STATE_STOPPED, 100000);
  uint64_t last_boundary = 0;
  for (const auto &link : h.model.chain) {
    if (link.entry.channel == channel && !link.entry.marker()) last_boundary = link.entry.boundary;
  }

  LoopDesign second;
  second.pll_bandwidth = 300.0;
  Image new_image = ca_image(17, signal.parts[1], block_ahead(h, 6));
  new_image = loop_image(new_image, loop_words(second));
  h.stage(new_image, true);
  h.check(h.command(channel, OP_START) == RESULT_ACCEPTED, "restart refused");
  const int64_t gap = static_cast<int64_t>(new_image.start_block) - static_cast<int64_t>(last_boundary / 16);
  h.note("restart %lld blocks after the last dump", static_cast<long long>(gap));
  h.check(gap > 0 && gap < 128, "restart %lld blocks after the last dump, not within 128", static_cast<long long>(gap));
  run_reading(h, {channel}, 160000);
  finish(h);

  // The new run starts from its own words and state
  const int new_generation = (old_generation + 1) & 3;
  const std::vector<Truth> truth = truth_of(h, channel, signal.parts[1], new_generation);
  if (!h.check(truth.size() >= 4, "only %zu dumps of the new run", truth.size())) return;
  h.check(truth[0].carr_freq == new_image.carr_freq,
          "first dump of the new run on carrier word 0x%08x, the start wrote 0x%08x", truth[0].carr_freq,
          new_image.carr_freq);
  for (size_t n = 0; n < truth.size(); ++n) {
    h.note("new run dump %zu: carrier %.1f Hz off, phase error %.4f cycle", n, truth[n].freq_hz, truth[n].phase);
  }
  // An update of the old run would put the carrier about 4.7 kHz off
  const double drift = mean_abs(truth, 0, truth.size(), &Truth::freq_hz);
  const double phase = mean_abs(truth, 0, truth.size(), &Truth::phase);
  h.check(drift < 500.0, "new run %.1f Hz off its signal on average: an update of the old run reached it", drift);
  h.check(phase < 0.05, "new run carrier phase error %.4f cycle on average", phase);
  for (const auto &link : h.model.chain) {
    const csl::QueueEntry &e = link.entry;
    if (e.channel != channel || e.marker() || e.generation != new_generation) continue;
    h.check(!e.first || link.loop.cn0 == 0, "first dump of the new run reports C/N0 %u", link.loop.cn0);
  }
}

// PCPC entered and left by commits of word 0 with the loops closed
CSL_TEST(loop_pcpc_short, 1600000) {
  bring_up(h);
  LoopBench bench(h, 22, fast_sat(22, 900.0, 71 + h.options.seed), h.options.seed ^ 0x9C9C);
  const Component &sat = bench.sat;
  const int channel = 77;
  LoopDesign design;
  design.epochs = 2;
  design.pll_bandwidth = 250.0;
  const Image image = bench.start(channel, design, 2);
  wait_state(h, channel, STATE_RUNNING, 200000);
  strobe_every(h, 20011);
  h.run(60000);

  Image change = image;
  change.loop[0] |= kPcpc;
  change.mask = MASK_LOOP_WORD0;
  h.stage(change);
  h.check(h.command(channel, OP_COMMIT) == RESULT_ACCEPTED, "PCPC entry commit refused");
  run_reading(h, {channel}, 300000);

  change.loop[0] &= ~kPcpc;
  h.stage(change);
  h.check(h.command(channel, OP_COMMIT) == RESULT_ACCEPTED, "PCPC exit commit refused");
  run_reading(h, {channel}, 100000);
  h.write(reg::STB_CTRL, 0);
  finish(h);

  int pcpc_dumps = 0;
  for (const auto &link : h.model.chain) {
    if (link.entry.channel == channel && !link.entry.marker() && (link.loop.flags & (1u << 6)) != 0) ++pcpc_dumps;
  }
  h.check(pcpc_dumps >= 4, "only %d dumps ran in PCPC mode", pcpc_dumps);
  const std::vector<Truth> truth = truth_of(h, channel, sat);
  if (h.check(truth.size() >= 4, "only %zu dumps", truth.size())) {
    const double end = mean_abs(truth, truth.size() - 3, truth.size(), &Truth::phase);
    h.check(end < 0.05, "carrier phase error %.4f cycle after leaving PCPC", end);
  }
}

// PCPC entered and left on a locked channel, a strobe in every interval: the
// measured phase (NCO cycles, fraction and residual) must follow the signal
// without a cycle jump across the entry and the exit
CSL_TEST(loop_pcpc_continuity, 1600000) {
  bring_up(h);
  LoopBench bench(h, 24, fast_sat(24, -1100.0, 83 + h.options.seed), h.options.seed ^ 0x5C5C);
  const Component &sat = bench.sat;
  const int channel = 35;
  LoopDesign design;
  design.pll_bandwidth = 250.0;
  const Image image = bench.start(channel, design);
  wait_state(h, channel, STATE_RUNNING, 200000);
  strobe_every(h, kEpoch + 13);
  run_reading(h, {channel}, 12 * kEpoch * kSampleCycles);

  Image change = image;
  change.loop[0] |= kPcpc;
  change.mask = MASK_LOOP_WORD0;
  h.stage(change);
  h.check(h.command(channel, OP_COMMIT) == RESULT_ACCEPTED, "PCPC entry commit refused");
  const uint64_t entry = h.samples();
  run_reading(h, {channel}, 16 * kEpoch * kSampleCycles);

  change.loop[0] &= ~kPcpc;
  h.stage(change);
  h.check(h.command(channel, OP_COMMIT) == RESULT_ACCEPTED, "PCPC exit commit refused");
  run_reading(h, {channel}, 12 * kEpoch * kSampleCycles);
  h.write(reg::STB_CTRL, 0);
  finish(h);

  int steps = 0;
  for (const auto &link : h.model.chain) {
    if (link.entry.channel == channel && !link.entry.marker() && (link.loop.flags & (1u << 6)) != 0) ++steps;
  }
  h.check(steps >= 10, "only %d dumps ran in PCPC mode", steps);
  check_phase_track(h, phase_track(h, channel, sat), entry, "PCPC entry and exit");
}

// Interval length changed on a locked channel, first with the normal PLL
// (two to four epochs), then in PCPC (four to two), with gains for the new
// length committed alongside
CSL_TEST(loop_interval_change, 4000000) {
  bring_up(h);
  LoopBench bench(h, 26, fast_sat(26, 1700.0, 89 + h.options.seed), h.options.seed ^ 0x1C1C);
  const Component &sat = bench.sat;
  const int channel = 47;
  LoopDesign design;
  design.pll_bandwidth = 200.0;
  design.epochs = 2;
  Image image = bench.start(channel, design, 2);
  wait_state(h, channel, STATE_RUNNING, 200000);
  strobe_every(h, 2 * kEpoch + 29);
  run_reading(h, {channel}, 8 * 2 * kEpoch * kSampleCycles);

  auto change_length = [&](int epochs, bool pcpc) {
    LoopDesign next = design;
    next.epochs = epochs;
    const std::array<uint32_t, 8> words = loop_words(next);
    Image change = image;
    for (int w = 0; w < 8; ++w) change.loop[w] = words[w];
    if (pcpc) change.loop[0] |= kPcpc;
    change.interval = (image.interval & ~0x1Fu) | static_cast<uint32_t>(epochs);
    change.mask = MASK_INTERVAL | (0xFFu * MASK_LOOP_WORD0);
    h.stage(change);
    h.check(h.command(channel, OP_COMMIT) == RESULT_ACCEPTED, "commit of %d-epoch intervals refused", epochs);
    image = change;
    return h.samples();
  };

  const uint64_t longer = change_length(4, false);
  run_reading(h, {channel}, 6 * 4 * kEpoch * kSampleCycles);
  Image entry = image;
  entry.loop[0] |= kPcpc;
  entry.mask = MASK_LOOP_WORD0;
  h.stage(entry);
  h.check(h.command(channel, OP_COMMIT) == RESULT_ACCEPTED, "PCPC entry commit refused");
  image = entry;
  run_reading(h, {channel}, 8 * 4 * kEpoch * kSampleCycles);
  change_length(2, true);
  run_reading(h, {channel}, 10 * 2 * kEpoch * kSampleCycles);
  h.write(reg::STB_CTRL, 0);
  finish(h);

  int lengths[21] = {};
  uint64_t previous = 0;
  for (const auto &link : h.model.chain) {
    if (link.entry.channel != channel || link.entry.marker()) continue;
    if (previous != 0) {
      const uint64_t epochs = (link.entry.boundary - previous + kEpoch / 2) / kEpoch;
      if (epochs <= 20) ++lengths[epochs];
    }
    previous = link.entry.boundary;
  }
  h.check(lengths[2] >= 10 && lengths[4] >= 10, "%d intervals of two epochs and %d of four", lengths[2], lengths[4]);
  check_phase_track(h, phase_track(h, channel, sat), longer, "interval changes");
}

// Two bit-aligned channels with closed loops on one signal. Once aligned they
// take gains for 2-epoch intervals, then a commit of ST_SYNC (channel 30) or
// ST_INTERVAL (channel 31) with gains for one epoch returns them to 1-epoch
// intervals. Both search again, align again and get their 2-epoch gains back.
CSL_TEST(loop_realign, 2000000) {
  bring_up(h);
  const uint32_t bit_len = 2;
  h.write(reg::SYNC_BIT, 2 | (3u << 8));
  h.write(reg::SYNC_TIMEOUT, 0);

  // Every bit edge changes sign, so that each search declares at its second edge
  Component data = fast_sat(16, 1300.0, 97 + h.options.seed);
  data.bit_epochs = 0;
  const std::vector<int8_t> primary = data.chips;
  data.chips.clear();
  for (uint32_t e = 0; e < 2 * bit_len; ++e) {
    for (int8_t chip : primary) data.chips.push_back(static_cast<int8_t>(e < bit_len ? chip : -chip));
  }
  LoopBench bench(h, 16, data, h.options.seed ^ 0xA11);
  const Component &sat = bench.sat;

  // A PLI shift of 1 lets the lock flag return within five dumps of a window restart
  LoopDesign one_epoch;
  one_epoch.pll_bandwidth = 250.0;
  one_epoch.pli_shift = 1;
  LoopDesign long_gains = one_epoch;
  long_gains.epochs = static_cast<int>(bit_len);

  const int by_sync = 30;
  const int by_interval = 31;
  const uint32_t interval = interval_word(bit_len, ALIGN_BIT, 0);
  const Image image = bench.start(by_sync, one_epoch, interval, StartError{}, bit_len);
  bench.start(by_interval, one_epoch, interval, StartError{}, bit_len);
  wait_state(h, by_interval, STATE_RUNNING, 200000);
  strobe_every(h, kEpoch + 13);

  auto catch_up = [&] { h.model.advance(h.position_at(h.cycle())); };
  auto aligned_after = [&](int channel, uint64_t sample) {
    int count = 0;
    for (const auto &link : h.model.chain) {
      if (link.entry.channel == channel && !link.entry.marker() && link.entry.aligned && link.entry.boundary > sample) {
        ++count;
      }
    }
    return count;
  };
  auto commit = [&](int channel, uint32_t fields, const LoopDesign &design) {
    Image change = image;
    const std::array<uint32_t, 8> words = loop_words(design);
    for (int w = 0; w < 8; ++w) change.loop[w] = words[w];
    change.mask = fields | (0xFFu * MASK_LOOP_WORD0);
    h.stage(change);
    h.check(h.command(channel, OP_COMMIT) == RESULT_ACCEPTED, "commit of mask 0x%04x on channel %d refused",
            change.mask, channel);
  };

  h.wait_until([&] { catch_up(); return aligned_after(by_sync, 0) >= 1 && aligned_after(by_interval, 0) >= 1; },
               1500000, "both channels aligned");
  commit(by_sync, 0, long_gains);
  commit(by_interval, 0, long_gains);
  const uint64_t aligned_from = h.samples();
  run_reading(h, {by_sync, by_interval}, 3 * bit_len * kEpoch * kSampleCycles);

  // A commit decided between a boundary and its apply read would end the
  // interval that opened at that boundary, so both commits go in mid-epoch
  for (;;) {
    uint64_t e = 1;
    while (epoch_sample(image, e) <= h.samples()) ++e;
    if (h.samples() - epoch_sample(image, e - 1) >= 200 && epoch_sample(image, e) - h.samples() >= 400) break;
    h.run(100 * kSampleCycles);
  }
  std::map<int, uint64_t> committed;
  commit(by_sync, MASK_SYNC, one_epoch);
  committed[by_sync] = h.samples();
  commit(by_interval, MASK_INTERVAL, one_epoch);
  committed[by_interval] = h.samples();

  // Aligned again: an aligned dump after an unaligned one
  auto realigned = [&](int channel) {
    bool single = false;
    for (const auto &link : h.model.chain) {
      if (link.entry.channel != channel || link.entry.marker() || link.entry.boundary <= committed[channel]) continue;
      if (!link.entry.aligned) single = true;
      if (single && link.entry.aligned) return true;
    }
    return false;
  };
  h.wait_until([&] { catch_up(); return realigned(by_sync) && realigned(by_interval); }, 1500000,
               "both channels aligned again");
  commit(by_sync, 0, long_gains);
  commit(by_interval, 0, long_gains);
  run_reading(h, {by_sync, by_interval}, 3 * bit_len * kEpoch * kSampleCycles);
  h.write(reg::STB_CTRL, 0);
  finish(h);

  for (int channel : {by_sync, by_interval}) {
    const std::vector<DumpView> dumps = dumps_of(h, channel);
    const uint64_t commit_sample = committed[channel];

    // The interval open at the commit closes aligned, then 1-epoch intervals
    // until the new alignment, which opens on a bit edge
    size_t first = 0;
    while (first < dumps.size() && dumps[first].boundary <= commit_sample) ++first;
    if (!h.check(first + 2 < dumps.size(), "channel %d: no dumps after the commit", channel)) continue;
    h.check(dumps[first].aligned, "channel %d: the interval open at the commit did not close aligned", channel);
    int single = 0;
    int realigned = 0;
    for (size_t n = first + 1; n < dumps.size(); ++n) {
      const uint64_t epochs = (dumps[n].boundary - dumps[n - 1].boundary + kEpoch / 2) / kEpoch;
      if (!dumps[n].aligned) {
        h.check(realigned == 0, "channel %d: unaligned dump at %llu after the new alignment", channel,
                static_cast<unsigned long long>(dumps[n].boundary));
        h.check(epochs == 1, "channel %d: unaligned interval of %llu epochs closing at %llu", channel,
                static_cast<unsigned long long>(epochs), static_cast<unsigned long long>(dumps[n].boundary));
        ++single;
        continue;
      }
      ++realigned;
      const uint64_t opened = signal_epoch(sat, dumps[n - 1].boundary);
      h.check(epochs == bit_len && opened % bit_len == 0,
              "channel %d: aligned interval of %llu epochs opening at signal epoch %llu", channel,
              static_cast<unsigned long long>(epochs), static_cast<unsigned long long>(opened));
    }
    h.note("channel %d: %d one-epoch dumps after the commit, then %d aligned", channel, single, realigned);
    h.check(single >= 2 && realigned >= 2, "channel %d: %d one-epoch and %d aligned dumps after the commit", channel,
            single, realigned);

    // Locked throughout: no loss, jump, half cycle or slip, and the lock
    // flag back by the end
    uint16_t slips = 0xFFFF;
    for (const DumpView &dump : dumps) {
      if (dump.boundary <= aligned_from) continue;
      h.check((dump.lock & 0x1C) == 0, "channel %d: lock flags 0x%04x at %llu", channel, dump.lock,
              static_cast<unsigned long long>(dump.boundary));
      if (slips == 0xFFFF) slips = dump.lock >> 12;
      h.check((dump.lock >> 12) == slips, "channel %d: slip count %u at %llu, %u before", channel, dump.lock >> 12,
              static_cast<unsigned long long>(dump.boundary), slips);
    }
    h.check((dumps.back().lock & 1) != 0, "channel %d: lock flag clear at the last dump", channel);
    if (channel == by_sync) {
      for (size_t n = first; n < dumps.size(); ++n) {
        h.check((dumps[n].lock & 1) != 0, "channel %d: lock flag clear at %llu after the ST_SYNC commit", channel,
                static_cast<unsigned long long>(dumps[n].boundary));
      }
    }
    check_phase_track(h, phase_track(h, channel, sat), aligned_from, channel == by_sync ? "ST_SYNC" : "ST_INTERVAL");
  }
}

// Carrier frequency commits landed in the cycle of a channel's apply read,
// alone or with an earlier commit pending, and in the cycle of its dump slot,
// on six channels with closed loops. A commit that takes effect in the apply
// cycle or later waits for the next boundary.
CSL_TEST(loop_commit_at_apply, 2400000) {
  bring_up(h);
  LoopBench bench(h, 13, fast_sat(13, 800.0, 101 + h.options.seed), h.options.seed ^ 0xA991);
  const Component &sat = bench.sat;
  const int channels[] = {6, 29, 30, 63, 64, 95};
  Image image;
  for (int channel : channels) image = bench.start(channel, LoopDesign{});
  wait_state(h, channels[5], STATE_RUNNING, 200000);
  h.run(4 * kEpoch * kSampleCycles);

  // The ring readers' polls would share the slave with the timed commits
  h.dump.quiet_for_timing();
  h.meas.quiet_for_timing();
  const int64_t latency = write_latency(h);

  enum Aim { AT_DUMP, AT_APPLY, BEHIND_PENDING };
  struct Attempt {
    int channel;
    Aim aim;
    uint64_t boundary;
    int64_t offset;
    uint32_t pending_word;
    uint32_t word;
  };
  std::vector<Attempt> attempts;
  std::map<int, std::set<int>> exact;
  std::map<int, uint64_t> free_from;
  uint32_t step = 0;
  for (Aim aim : {AT_DUMP, AT_APPLY, BEHIND_PENDING}) {
    for (int channel : channels) {
      for (int tries = 0; tries < 3; ++tries) {
        // A boundary well ahead and clear of the channel's last attempt, with
        // the previous boundary's apply behind us
        uint64_t e = 1;
        while (epoch_sample(image, e) / 16 < h.current_block() + 12 || epoch_sample(image, e) < free_from[channel]) ++e;
        while (h.current_block() <= epoch_sample(image, e - 1) / 16 + 2) h.run(160);
        const uint64_t boundary = epoch_sample(image, e);
        free_from[channel] = boundary + 2 * kEpoch;

        Attempt attempt{channel, aim, boundary, 0, 0, 0};
        ++step;
        if (aim == BEHIND_PENDING) {
          attempt.pending_word = sat.carr_freq - freq_word(12.0 + step);
          h.write(reg::ST_CARR_FREQ, attempt.pending_word);
          h.write(reg::ST_MASK, MASK_CARR_FREQ);
          h.check(h.command(channel, OP_COMMIT) == RESULT_ACCEPTED, "pending commit on channel %d refused", channel);
        }
        attempt.word = sat.carr_freq + freq_word(12.0 + step);
        h.write(reg::ST_CARR_FREQ, attempt.word);
        h.write(reg::ST_MASK, MASK_CARR_FREQ);
        const int64_t block = static_cast<int64_t>(boundary / 16) + (aim == AT_DUMP ? 0 : 1);
        const int64_t slot = h.predict_sweep(block) + channel;
        attempt.offset = write_at(h, reg::CMD, cmd_word(channel, OP_COMMIT), slot, latency);

        // Apply read of this boundary and 40 cycles for the pending flag
        const int64_t apply = h.predict_sweep(static_cast<int64_t>(boundary / 16) + 1) + channel;
        while (static_cast<int64_t>(h.cycle()) < apply + 40) h.step();
        const bool pending = (channel_status(h, channel) >> 8) & 1;
        const bool deferred = aim != AT_DUMP && attempt.offset >= 0;
        h.check(pending == deferred, "channel %d: commit %lld cycles from its %s slot, pending %d after the apply",
                channel, static_cast<long long>(attempt.offset), aim == AT_DUMP ? "dump" : "apply", pending);
        attempts.push_back(attempt);
        h.note("channel %d: commit aimed at the %s slot of block %llu%s, landed %lld off", channel,
               aim == AT_DUMP ? "dump" : "apply", static_cast<unsigned long long>(block),
               aim == BEHIND_PENDING ? " behind a pending commit" : "", static_cast<long long>(attempt.offset));
        if (attempt.offset == 0) {
          exact[channel].insert(aim);
          break;
        }
      }
    }
  }
  h.dump.paused = false;
  h.meas.paused = false;
  run_reading(h, {channels[0]}, 3 * kEpoch * kSampleCycles);
  finish(h);
  for (int channel : channels) {
    h.check(exact[channel].size() == 3, "channel %d: %zu of its three commits landed in the cycle aimed at (dump %d, "
            "apply %d, behind a pending commit %d)", channel, exact[channel].size(), exact[channel].count(AT_DUMP) ? 1 : 0,
            exact[channel].count(AT_APPLY) ? 1 : 0, exact[channel].count(BEHIND_PENDING) ? 1 : 0);
  }

  // FREQ_COMMIT on the dump after each apply, which closes on the applied
  // word. A deferred commit applies one boundary later.
  for (const Attempt &attempt : attempts) {
    const bool deferred = attempt.aim != AT_DUMP && attempt.offset >= 0;
    std::vector<std::pair<uint64_t, uint32_t>> expected;
    if (!deferred) expected.push_back({attempt.boundary + kEpoch, attempt.word});
    if (attempt.aim == BEHIND_PENDING && deferred) expected.push_back({attempt.boundary + kEpoch, attempt.pending_word});
    if (deferred) expected.push_back({attempt.boundary + 2 * kEpoch, attempt.word});

    const std::vector<DumpView> dumps = dumps_of(h, attempt.channel);
    for (const DumpView &dump : dumps) {
      if (dump.boundary <= attempt.boundary || dump.boundary > attempt.boundary + 2 * kEpoch) continue;
      bool wanted = false;
      for (const auto &[boundary, word] : expected) wanted |= dump.boundary == boundary;
      h.check(dump.freq_commit == wanted, "channel %d: FREQ_COMMIT %d on the dump at %llu, commit %lld cycles from its "
              "%s slot at boundary %llu", attempt.channel, dump.freq_commit, static_cast<unsigned long long>(dump.boundary),
              static_cast<long long>(attempt.offset), attempt.aim == AT_DUMP ? "dump" : "apply",
              static_cast<unsigned long long>(attempt.boundary));
    }
    const std::vector<Truth> truth = truth_of(h, attempt.channel, sat);
    for (const auto &[boundary, word] : expected) {
      bool found = false;
      for (const Truth &dump : truth) {
        if (dump.boundary != boundary) continue;
        found = true;
        h.check(dump.carr_freq == word, "channel %d: the dump at %llu after the apply closed on 0x%08x, 0x%08x "
                "expected", attempt.channel, static_cast<unsigned long long>(boundary), dump.carr_freq, word);
      }
      h.check(found, "channel %d: no dump at %llu", attempt.channel, static_cast<unsigned long long>(boundary));
    }
  }
}

// PCPC interval changes on a locked channel, from one epoch to five and from
// two to one, with the PCPC gains for the new length in the same commit
CSL_TEST(loop_pcpc_lengthen, 2600000) {
  bring_up(h);
  LoopBench bench(h, 28, fast_sat(28, -600.0, 107 + h.options.seed), h.options.seed ^ 0x15C5);
  pcpc_length_change(h, bench, 52, 1, 5);
}

CSL_TEST(loop_pcpc_shorten, 2000000) {
  bring_up(h);
  LoopBench bench(h, 29, fast_sat(29, 1400.0, 109 + h.options.seed), h.options.seed ^ 0x25C5);
  pcpc_length_change(h, bench, 53, 2, 1);
}

// Narrow loops at 1 ms on the real C/A code rate: the channel locks, then the
// signal is removed, and the lock loss must raise LOOP_EVENT with the lock
// loss and slip flags in the records
CSL_TEST(loop_lock_loss, 16000000) {
  bring_up(h);
  h.model.keep_chain = true;
  h.write(reg::IRQ_ENABLE, IRQ_LOOP_EVENT);
  Composite signal(h.options.seed ^ 0x10CC, 2.0);
  Component sat;
  sat.chips = ca_chips(8);
  sat.code_rate = rate_word(1.023e6 * (1.0 + 1800.0 / 1575.42e6));
  sat.code_pos0 = (h.rng() % 1023) << 32;
  sat.carr_freq = freq_word(1800.0);
  sat.carr_phase0 = h.random32();
  sat.amplitude = 0.4;
  signal.add(sat);
  h.source = signal.source();

  const int channel = 66;
  LoopDesign design;
  design.epochs = 1;
  design.epoch_samples = 38400;
  design.pll_bandwidth = 15.0;
  design.dll_bandwidth = 2.0;
  design.pli_shift = 2;
  Image image = loop_image(aligned(ca_image(8, sat, 0), sat, block_ahead(h, 20)), loop_words(design));
  image.interval = 1;
  start_channel(h, channel, image);

  // Locked: a dump with the lock flag and no event so far
  auto flags_seen = [&](uint16_t bit, uint64_t from) {
    for (const auto &link : h.model.chain) {
      if (link.entry.channel == channel && !link.entry.marker() && link.entry.boundary > from &&
          (link.loop.flags & bit)) {
        return true;
      }
    }
    return false;
  };
  h.wait_until([&] { h.model.advance(h.position_at(h.cycle())); return flags_seen(1u << 0, 0); }, 9000000,
               "the lock flag");
  h.run(5 * 384000);
  h.check((h.read(reg::IRQ_STATUS) & IRQ_LOOP_EVENT) == 0, "LOOP_EVENT while the channel is locked");

  // Signal removed
  signal.parts[0].amplitude = 0.0;
  const uint64_t removed = h.samples();
  h.wait_until([&] { return (h.read(reg::IRQ_STATUS) & IRQ_LOOP_EVENT) != 0; }, 6000000, "LOOP_EVENT after the loss");
  h.check(h.dut_irq(), "irq low with LOOP_EVENT enabled and set");
  h.run(10 * 384000);
  finish(h);

  h.check(flags_seen(1u << 2, removed), "no dump after the removal carries LOCK_LOSS");
  bool slipped = false;
  for (const auto &record : h.dump.seen) {
    if ((record.bytes[1] & 0x7F) != channel || record.dump().boundary <= removed) continue;
    const uint16_t flags = record.dump().lock;
    if ((flags & ((1u << 3) | (1u << 4))) || (flags >> 12) != 0) slipped = true;
  }
  h.check(slipped, "no slip flag or slip count in the records after the removal");
}

// PCPC on a 100 Hz/s Doppler ramp at 20 ms intervals, real C/A code rate
CSL_TEST(loop_pcpc_ramp, 45000000) {
  bring_up(h);
  h.model.keep_chain = true;
  Composite noise(h.options.seed ^ 0x7A, 2.0);
  Component sat;
  sat.chips = ca_chips(8);
  sat.code_rate = rate_word(1.023e6);
  sat.code_pos0 = (h.options.seed * 0x9E3779B97F4A7C15ull) % kSpan;
  sat.carr_freq = freq_word(-300.0);
  sat.amplitude = 1.5;
  const double ramp = 100.0 / (kSampleRate * kSampleRate);  // cycles per sample squared
  const double f0 = signed_cycles(sat.carr_freq);
  h.source = [&](uint64_t n, int &i, int &q) {
    noise.sample(n, i, q);
    const double x = static_cast<double>(n);
    const double cycles = f0 * x + 0.5 * ramp * x * x;
    const double angle = 2.0 * M_PI * (cycles - std::floor(cycles));
    const uint64_t chip = static_cast<uint64_t>(sat.position(n) >> 32);
    const double value = sat.amplitude * sat.chips[chip];
    i = std::clamp(i + static_cast<int>(std::lround(value * std::cos(angle))), -8, 7);
    q = std::clamp(q + static_cast<int>(std::lround(value * std::sin(angle))), -8, 7);
  };

  const int channel = 2;
  const uint64_t start = block_ahead(h, 20);
  LoopDesign design;
  design.epochs = 20;
  design.pll_bandwidth = 10.0;
  design.dll_bandwidth = 1.0;
  design.pcpc = true;
  design.pcpc_bandwidth = 10.0;
  design.fll_fraction = 0.25;
  design.fll_rate_fraction = 0.25 * 0.25 / 4.0;
  Image image = ca_image(8, sat, start);
  const double first = static_cast<double>(16 * start);
  image.carr_freq = freq_word((f0 + ramp * first) * kSampleRate);
  const double phase = f0 * first + 0.5 * ramp * first * first;
  image.carr_phase = static_cast<uint32_t>(std::llround((phase - std::floor(phase)) * 4294967296.0));
  image = loop_image(image, loop_words(design));
  // Shift the sums by 2 so that 20 ms of signal stays inside 24 bits
  image.interval = 20 | (2u << 12);
  start_channel(h, channel, image);
  run_reading(h, {channel}, 40000000, 1000000);
  finish(h);

  // A first-order FLL would lag the ramp by 100 Hz/s x 20 ms / 0.25 = 8 Hz
  // and slip, so the ramp runs with a rate term of a sixteenth of the error
  std::vector<double> errors;
  std::vector<double> phases;
  for (const auto &link : h.model.chain) {
    const csl::QueueEntry &e = link.entry;
    if (e.channel != channel || e.marker()) continue;
    const double middle = static_cast<double>(e.opened) + 0.5 * static_cast<double>(e.samples);
    const double truth = (f0 + ramp * middle) * kSampleRate;
    errors.push_back(signed_cycles(e.carr_freq) * kSampleRate - truth);
    phases.push_back(static_cast<int16_t>(link.loop.phase_err) / 65536.0);
    h.note("dump at %llu: carrier %.2f Hz from the ramp, e_p %.4f cycle", static_cast<unsigned long long>(e.boundary),
           errors.back(), phases.back());
  }
  if (h.check(errors.size() >= 4, "only %zu dumps on the ramp", errors.size())) {
    h.check(std::fabs(errors.back()) < 15.0, "carrier %.2f Hz off the ramp at the end", errors.back());
    h.check(std::fabs(phases.back()) < 0.1, "PCPC phase error %.4f cycle at the end", phases.back());
  }
}

// Phase jitter through the real input path: 45 dB-Hz C/A with data bits, a
// mid-rise 4-bit input with DC removal and the requantizer servo, a 10 Hz
// third-order Costas PLL at 1 ms
CSL_TEST(loop_jitter, 62000000) {
  BenchSetup setup;
  setup.input = false;
  bring_up(h, setup);

  // Input chain
  h.write(reg::IC_THRESH, 384);
  h.write(reg::IC_CTRL, 0x0A06);
  const double noise = 2.0;
  const double cn0 = 45.0;
  const double chain_loss = 0.83;
  Component weak;
  weak.chips = ca_chips(7);
  weak.code_rate = rate_word(1.023e6 * (1.0 + 1250.3 / 1575.42e6));
  const uint64_t chip = h.rng() % 1023;
  weak.code_pos0 = chip << 32 | h.random32();
  weak.carr_freq = freq_word(1250.3);
  weak.carr_phase0 = h.random32();
  weak.amplitude = noise * std::sqrt(2.0 * std::pow(10.0, cn0 / 10.0) / kSampleRate);
  weak.bit_epochs = 20;
  weak.bit_seed = h.random32();
  LoopBench bench(h, 7, weak, h.options.seed ^ 0x717E, noise);
  bench.signal.mid_rise = true;
  const Component &sat = bench.sat;
  h.set_input(true);

  // Channel on the true code phase, Doppler and carrier phase
  const int channel = 19;
  LoopDesign design;
  design.epoch_samples = 38400;
  design.pll_bandwidth = 10.0;
  design.dll_bandwidth = 1.0;
  design.fll = false;
  design.aiding = true;
  const std::array<uint32_t, 8> words = loop_words(design);
  bench.start(channel, design);

  // Starting on the truth leaves no transient, but the noise part of the
  // phase error only reaches 96% of its final variance after 100 epochs of
  // a 10 Hz loop, so those are skipped
  const uint64_t settle = plusarg_value(h, "settle", 100);
  const uint64_t measured = std::max<uint64_t>(1, plusarg_value(h, "epochs", 50));
  std::vector<const csl::QueueEntry *> dumps;
  size_t scanned = 0;
  while (dumps.size() < settle + measured + 1) {
    h.run(384000);
    h.model.advance(h.position_at(h.cycle()));
    for (; scanned < h.model.chain.size(); ++scanned) {
      const csl::QueueEntry &e = h.model.chain[scanned].entry;
      if (e.channel != channel || e.marker()) continue;
      dumps.push_back(&e);
      const double error = signed_cycles((sat.phase(e.opened) - e.start_phase) << 1) / 2.0;
      h.note("dump %zu at sample %llu: phase error %+.3f deg at the open", dumps.size() - 1,
             static_cast<unsigned long long>(e.opened), 360.0 * error);
    }
    std::fflush(stdout);
  }
  finish(h);

  // Error against the replica phase averaged over the interval, taken as the
  // mean of the errors at its two ends
  std::vector<double> errors;
  for (size_t n = settle; n < settle + measured; ++n) {
    const csl::QueueEntry &open = *dumps[n];
    const csl::QueueEntry &close = *dumps[n + 1];
    h.check(close.opened == open.opened + open.samples, "dump %zu does not open where dump %zu closed", n + 1, n);
    const double first = signed_cycles((sat.phase(open.opened) - open.start_phase) << 1) / 2.0;
    const double last = signed_cycles((sat.phase(close.opened) - close.start_phase) << 1) / 2.0;
    errors.push_back(180.0 * (first + last));
  }
  double sum = 0.0;
  double squares = 0.0;
  double largest = 0.0;
  for (double e : errors) {
    sum += e;
    squares += e * e;
    largest = std::max(largest, std::fabs(e));
  }
  const double mean = sum / static_cast<double>(errors.size());
  const double rms = std::sqrt(squares / static_cast<double>(errors.size()));

  // Thermal sigma of this loop and update delay at the C/N0 left after the input chain
  const uint64_t samples = dumps.back()->opened - dumps[dumps.size() - 2]->opened;
  const uint64_t delay = 2048 - dumps.back()->boundary % 16;
  char arguments[256];
  std::snprintf(arguments, sizeof arguments,
                "analyse --kp 0x%X --kf 0x%X --ka 0x%X --third --samples %llu --delay %llu --cn0 %.2f --costas "
                "--no-losses",
                words[1] & 0xFFFF, words[1] >> 16, words[2] & 0xFFFF, static_cast<unsigned long long>(samples),
                static_cast<unsigned long long>(delay), cn0 - chain_loss);
  const std::map<std::string, double> bound = loop_bounds(h, arguments);
  const double sigma = bound_value(h, bound, "sigma_deg");
  h.note("loop_jitter: %zu epochs after %llu skipped: RMS %.3f deg, mean %+.3f deg, largest %.3f deg; thermal sigma "
         "%.3f deg (B_n %.3f Hz, %.2f dB-Hz after the input chain), limit %.3f deg; threshold %u at the end",
         errors.size(), static_cast<unsigned long long>(settle), rms, mean, largest, sigma,
         bound_value(h, bound, "bn_hz"), cn0 - chain_loss, 1.2 * sigma, h.model.threshold());
  h.check(rms <= 1.2 * sigma, "RMS phase error %.3f deg above 1.2 times the thermal sigma of %.3f deg", rms, sigma);
  h.check(std::fabs(mean) < 1.0, "mean phase error %+.3f deg, not under 1 degree", mean);
}

}  // namespace csl_tb
