// Unit test of csl_loop, closed around the channel model's correlator sums
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "loop_bench.h"
#include "loop_unit.h"

namespace {

using loopbench::Bench;
using loopbench::Signal;
using loopbench::Start;
using loopbench::Tracking;

int failures = 0;
int checks = 0;
int g_argc = 0;
char **g_argv = nullptr;
bool g_long = false;
bool g_model_only = false;
uint64_t g_seed = 0;

void check(bool ok, const std::string &what) {
  ++checks;
  if (!ok) {
    ++failures;
    std::printf("FAIL %s\n", what.c_str());
  }
}

std::string source_dir() {
  std::string path = __FILE__;
  const size_t slash = path.rfind('/');
  return slash == std::string::npos ? std::string(".") : path.substr(0, slash);
}

// Runs bounds.py and returns its key=value lines
std::map<std::string, std::string> bounds(const std::string &arguments) {
  std::map<std::string, std::string> values;
  const std::string command = "python3 " + source_dir() + "/bounds.py " + arguments;
  FILE *pipe = popen(command.c_str(), "r");
  if (!pipe) {
    check(false, "bounds.py could not be started");
    return values;
  }
  char line[512];
  while (std::fgets(line, sizeof line, pipe)) {
    std::string text(line);
    while (!text.empty() && (text.back() == '\n' || text.back() == '\r')) text.pop_back();
    const size_t equals = text.find('=');
    if (equals == std::string::npos) {
      check(false, "bounds.py printed an unparsed line: " + text);
      continue;
    }
    values[text.substr(0, equals)] = text.substr(equals + 1);
  }
  const int status = pclose(pipe);
  check(status == 0, "bounds.py " + arguments + " exited with " + std::to_string(status));
  return values;
}

double number(const std::map<std::string, std::string> &values, const std::string &key) {
  auto found = values.find(key);
  if (found == values.end()) {
    check(false, "bounds.py gave no " + key);
    return std::nan("");
  }
  return std::strtod(found->second.c_str(), nullptr);
}

// Loop setup words

struct Gains {
  uint16_t kp = 0, kf = 0, ka = 0;
};

Gains pll_design(double bandwidth, double interval, int order) {
  char arguments[128];
  std::snprintf(arguments, sizeof arguments, "design --bn %g --interval %g --order %d", bandwidth,
                interval, order);
  const auto values = bounds(arguments);
  Gains g;
  g.kp = uint16_t(number(values, "kp"));
  g.kf = uint16_t(number(values, "kf"));
  g.ka = uint16_t(number(values, "ka"));
  return g;
}

// Coefficient word of a gain in units of 2^-48 per mantissa step, smallest shift
uint16_t gain_word(double value) {
  for (int shift = 0; shift < 64; ++shift) {
    const double mantissa = std::round(value * std::ldexp(1.0, 48 - shift));
    if (mantissa < 1024) return uint16_t((shift << 10) | int(mantissa));
  }
  return 0;
}

constexpr uint32_t kCarrEn = 1u << 0;
constexpr uint32_t kCodeEn = 1u << 1;
constexpr uint32_t kThird = 1u << 2;
constexpr uint32_t kFllEn = 1u << 3;
constexpr uint32_t kPcpc = 1u << 9;
constexpr uint32_t kAidEn = 1u << 10;
constexpr uint32_t kCaRatio = 174308;

struct Loop {
  bool carrier = true;
  bool code = true;
  bool third = true;
  bool pcpc = false;
  uint8_t disc = csl::kCarrDiscCostas;
  Gains pll;
  double interval = 1e-3;
  double pcpc_bandwidth = 10.0;
  // FLL share of the frequency error per interval in normal mode, 0 for none
  double fll_share = 0.0;
  uint8_t cn0_log2 = 5;

  std::array<uint32_t, 8> words() const {
    std::array<uint32_t, 8> w{};
    const double samples = interval * loopbench::kFs;
    w[0] = (carrier ? kCarrEn : 0) | (code ? kCodeEn : 0) | (third ? kThird : 0) |
           (uint32_t(disc) << 4) | (pcpc ? kPcpc : 0) | kAidEn | (uint32_t(cn0_log2) << 12) |
           (4u << 16) | (16u << 20) | (24u << 26);
    w[1] = pll.kp | (uint32_t(pll.kf) << 16);
    // FLL gain on the H2 estimate: a quarter of the frequency error per interval
    uint16_t kff = pcpc ? gain_word(0.25 / samples) : 0;
    if (!pcpc && fll_share > 0) {
      kff = gain_word(fll_share / samples);
      w[0] |= kFllEn;
    }
    w[2] = pll.ka | (uint32_t(kff) << 16);
    // First-order DLL of about 1 Hz on the carrier-aided code rate. The
    // normalized power discriminator has a slope of 2.667 per chip at 0.5 chip
    // early-late spacing.
    const uint16_t kdp = gain_word(2.0 * 4.0 * 1.0 * interval / (2.667 * samples));
    w[3] = uint32_t(kdp) << 16;
    const int16_t offset = int16_t(std::lround(-10.0 * std::log10(interval) * 256.0));
    w[4] = uint32_t(uint16_t(offset)) << 16;
    w[5] = kCaRatio | (2u << 24);
    const double w0 = pcpc_bandwidth / 0.53;
    w[6] = gain_word(1.414 * w0 * interval) | (uint32_t(gain_word(w0 * w0 * interval * interval)) << 16);
    return w;
  }
};

// Harness: one bench, the unit under test and the model side by side

// A processed dump as the unit and the model left it
struct DumpSeen {
  bool setup_version = false;
  uint32_t win_count = 0;
  uint32_t model_win_count = 0;
  csl::LoopResult result;
  csl::LoopResult model_result;
};

class Harness {
 public:
  explicit Harness(uint64_t seed, const std::string &name)
      : bench(seed + g_seed), name_(name), random_(seed * 7919 + 1) {
    unit = g_model_only ? loopbench::make_model_unit() : loopbench::make_rtl_unit(g_argc, g_argv);
  }

  // One block through the unit; returns the number of entries it held
  size_t block(int block_cycles = 0) {
    loopbench::BlockEntries b = bench.run_block();
    if (b.entries.empty()) return 0;
    feed(b.block, b.entries, block_cycles);
    return b.entries.size();
  }

  // The next dump of the channel is lost as in a full dump queue, and the one
  // after it carries the gap flag
  void drop_next(int channel) { drop_[channel] = true; }

  void feed(int64_t block, const std::vector<csl::DumpEntry> &offered, int block_cycles) {
    std::vector<csl::DumpEntry> entries;
    std::vector<uint8_t> gaps;
    for (const auto &e : offered) {
      const bool dump = !e.start_marker && !e.apply_marker;
      if (dump && drop_.count(e.channel)) {
        drop_.erase(e.channel);
        gap_.insert(e.channel);
        ++dropped;
        continue;
      }
      entries.push_back(e);
      gaps.push_back(dump && gap_.erase(e.channel) ? 1 : 0);
    }
    std::vector<csl::SyncInfo> syncs;
    std::vector<csl::LoopResult> expected;
    // The model's WIN_COUNT after each dump it processed, -1 for other entries
    std::vector<int64_t> windows;
    for (size_t n = 0; n < entries.size(); ++n) {
      csl::DumpEntry e = entries[n];
      loopbench::set_model_gap(e, gaps[n] != 0, 0);
      csl::SyncInfo s;
      const uint32_t r = uint32_t(random_());
      s.bit_sync = r & 1;
      s.sec_sync = (r >> 1) & 1;
      s.sync_fail = (r >> 2) & 1;
      s.sync_event = (r >> 3) & 1;
      s.align.valid = (r >> 4) & 1;
      s.align.interval_count = uint8_t((r >> 5) & 31);
      s.align.sec_index = uint8_t((r >> 10) & 127);
      syncs.push_back(s);
      expected.push_back(model.process(e, s));
      const csl::LoopModel::State &state = model.state(e.channel);
      const bool processed =
          !e.start_marker && !e.apply_marker && state.valid && state.generation == e.generation;
      windows.push_back(processed ? int64_t(state.win_count) : -1);
    }
    for (const auto &e : entries) {
      if (!e.start_marker && !e.apply_marker) prompts[e.channel].push_back(e.sums[2]);
    }
    const loopbench::Outcome out = unit->run(block, entries, syncs, gaps, block_cycles);
    cycles += out.cycles;
    max_cycles = std::max(max_cycles, out.cycles);
    late += out.late;
    compare(entries, gaps, expected, windows, out);
    for (size_t n = 0; n < std::min(entries.size(), out.results.size()); ++n) {
      const auto &e = entries[n];
      if (e.start_marker || e.apply_marker) continue;
      flags[e.channel].push_back(uint16_t(out.results[n]));
      if (windows[n] < 0 || n >= out.win_counts.size()) continue;
      DumpSeen d;
      d.setup_version = e.setup_version;
      d.win_count = out.win_counts[n];
      d.model_win_count = uint32_t(windows[n]);
      d.result.phase_err = uint16_t(out.results[n] >> 48);
      d.result.code_err = uint16_t(out.results[n] >> 32);
      d.result.cn0 = uint16_t(out.results[n] >> 16);
      d.result.flags = uint16_t(out.results[n]);
      d.model_result = expected[n];
      seen[e.channel].push_back(d);
    }
    check_rate_clamp(entries, expected, out);
    for (const auto &p : out.updates) bench.post(p.channel, p.update);
  }

  void run_blocks(int64_t count, int block_cycles = 0) {
    for (int64_t n = 0; n < count; ++n) block(block_cycles);
  }

  // Runs until a channel has closed `count` more intervals
  void run_dumps(int channel, size_t count) {
    const size_t goal = bench.tracking(channel).size() + count;
    int64_t guard = 0;
    while (bench.tracking(channel).size() < goal && guard++ < int64_t(count + 4) * 48000) block();
  }

  void finish() {
    check(mismatches == 0, name_ + ": " + std::to_string(mismatches) + " mismatches against the model");
    check(late == 0, name_ + ": " + std::to_string(late) + " updates dropped as late");
    check(!unit->assertion_failed(), name_ + ": an assertion failed in the design");
    check(timeouts == 0, name_ + ": the unit stopped answering (cycle watchdog)");
    std::printf("%s: %llu entries, %llu updates compared, %llu applied, %d mismatches\n", name_.c_str(),
                (unsigned long long)entries_seen, (unsigned long long)updates_seen,
                (unsigned long long)bench.updates_applied, mismatches);
  }

  Bench bench;
  std::unique_ptr<loopbench::LoopUnit> unit;
  csl::LoopModel model;
  int mismatches = 0;
  int late = 0;
  int timeouts = 0;
  uint64_t cycles = 0;
  uint64_t max_cycles = 0;
  uint64_t entries_seen = 0;
  uint64_t updates_seen = 0;
  std::map<int, std::vector<csl::LoopSum>> prompts;
  // Record flags of every dump
  std::map<int, std::vector<uint16_t>> flags;
  std::map<int, std::vector<DumpSeen>> seen;
  // Posted code rates above R + (R >> 4), and those exactly at it
  std::map<int, int> rates_over_limit;
  std::map<int, int> rates_at_limit;
  int dropped = 0;

 private:
  std::map<int, bool> drop_;
  std::set<int> gap_;
  std::map<int, uint32_t> rate_reference_;

  // Posted code rates against the rate of the start or the last code-rate
  // commit, worked out here from the markers rather than taken from the model
  void check_rate_clamp(const std::vector<csl::DumpEntry> &entries,
                        const std::vector<csl::LoopResult> &expected, const loopbench::Outcome &out) {
    size_t posted = 0;
    for (size_t n = 0; n < entries.size(); ++n) {
      const auto &e = entries[n];
      if (e.start_marker) rate_reference_[e.channel] = e.code_rate;
      if (e.apply_marker && (csl::decode_marker(e).mask & 0x02)) rate_reference_[e.channel] = e.code_rate;
      if (!expected[n].has_update) continue;
      if (posted >= out.updates.size()) break;
      const csl::LoopUpdate &u = out.updates[posted++].update;
      if (!u.code_rate_valid || !rate_reference_.count(e.channel)) continue;
      const uint64_t r = rate_reference_[e.channel];
      const uint64_t limit = std::min<uint64_t>(r + (r >> 4), 0x60000000u);
      if (u.code_rate > limit) ++rates_over_limit[e.channel];
      if (u.code_rate == limit) ++rates_at_limit[e.channel];
    }
  }

  void mismatch(const std::string &what) {
    if (mismatches < 12) std::printf("MISMATCH %s: %s\n", name_.c_str(), what.c_str());
    ++mismatches;
  }

  void compare(const std::vector<csl::DumpEntry> &entries, const std::vector<uint8_t> &gaps,
               const std::vector<csl::LoopResult> &expected, const std::vector<int64_t> &windows,
               const loopbench::Outcome &out) {
    if (out.timed_out) ++timeouts;
    entries_seen += entries.size();
    if (out.dumps.size() != entries.size()) {
      mismatch("block gave " + std::to_string(out.dumps.size()) + " records for " +
               std::to_string(entries.size()) + " entries");
    }
    char text[256];
    for (size_t n = 0; n < std::min(out.dumps.size(), entries.size()); ++n) {
      const auto &a = out.dump_words[n];
      const auto b = loopbench::pack_dump(entries[n], gaps[n] != 0).words;
      if (a != b) mismatch("record " + std::to_string(n) + " dump fields differ");
      const uint64_t want = loopbench::pack_result(expected[n]);
      if (out.results[n] != want) {
        std::snprintf(text, sizeof text,
                      "channel %d boundary %llu%s: loop result %016llx, model %016llx",
                      entries[n].channel, (unsigned long long)entries[n].boundary,
                      entries[n].start_marker ? " (start)" : entries[n].apply_marker ? " (apply)" : "",
                      (unsigned long long)out.results[n], (unsigned long long)want);
        mismatch(text);
      }
      if (windows[n] >= 0 && (n >= out.win_counts.size() || out.win_counts[n] != uint64_t(windows[n]))) {
        std::snprintf(text, sizeof text, "channel %d boundary %llu: WIN_COUNT %lld, model %lld",
                      entries[n].channel, (unsigned long long)entries[n].boundary,
                      n < out.win_counts.size() ? (long long)out.win_counts[n] : -1LL, (long long)windows[n]);
        mismatch(text);
      }
    }
    std::vector<loopbench::Posted> want;
    int events = 0;
    for (size_t n = 0; n < entries.size(); ++n) {
      if (!expected[n].has_update) continue;
      want.push_back(loopbench::Posted{entries[n].channel, expected[n].update});
      if (expected[n].update.status.flags &
          (csl::loopflag::kLockLoss | csl::loopflag::kPhaseJump | csl::loopflag::kHalfCycle)) {
        ++events;
      }
    }
    updates_seen += want.size();
    if (out.updates.size() != want.size()) {
      mismatch(std::to_string(out.updates.size()) + " updates posted, model " + std::to_string(want.size()));
    }
    for (size_t n = 0; n < std::min(out.updates.size(), want.size()); ++n) {
      const auto &u = out.updates[n].update, &w = want[n].update;
      if (out.updates[n].channel != want[n].channel || u != w) {
        std::snprintf(text, sizeof text,
                      "update ch %d/%d: target %llu/%llu gen %d/%d carr %d:%08x/%d:%08x rate %d:%08x/%d:%08x "
                      "step %d:%d,%08x/%d:%d,%08x cn0 %04x/%04x flags %04x/%04x res %08x,%08x/%08x,%08x",
                      out.updates[n].channel, want[n].channel, (unsigned long long)u.target_block,
                      (unsigned long long)w.target_block, u.generation, w.generation, u.carr_freq_valid,
                      u.carr_freq, w.carr_freq_valid, w.carr_freq, u.code_rate_valid, u.code_rate,
                      w.code_rate_valid, w.code_rate, u.cycle_step_valid, u.cycle_step, u.phase_step,
                      w.cycle_step_valid, w.cycle_step, w.phase_step, u.status.cn0, w.status.cn0,
                      u.status.flags, w.status.flags, u.status.residual_phase, u.status.residual_rate,
                      w.status.residual_phase, w.status.residual_rate);
        mismatch(text);
      }
    }
    if (out.events != events) {
      mismatch("loop_host_event pulsed " + std::to_string(out.events) + " times, model " +
               std::to_string(events));
    }
  }

  std::string name_;
  std::mt19937_64 random_;
};

// Statistics of tracked intervals

struct Stats {
  double rms_deg = 0, mean_deg = 0, max_deg = 0, reference = 0;
  double freq_rms = 0, freq_mean = 0;
  size_t count = 0;
  size_t largest_step_index = 0;
  double largest_step_deg = 0;
};

// Phase errors relative to the nearest multiple of `ambiguity` cycles of
// their first value, so a Costas loop may settle on either half cycle
Stats statistics(const std::deque<Tracking> &history, size_t first, size_t count, double ambiguity) {
  Stats s;
  if (history.size() <= first) return s;
  const size_t last = std::min(history.size(), first + count);
  s.reference = std::round(history[first].phase_error / ambiguity) * ambiguity;
  double sum = 0, squares = 0, freq_sum = 0, freq_squares = 0;
  for (size_t k = first; k < last; ++k) {
    const double e = history[k].phase_error - s.reference;
    sum += e;
    squares += e * e;
    s.max_deg = std::max(s.max_deg, std::fabs(e) * 360.0);
    freq_sum += history[k].freq_error;
    freq_squares += history[k].freq_error * history[k].freq_error;
    if (k > first) {
      const double step = std::fabs(history[k].phase_error - history[k - 1].phase_error) * 360.0;
      if (step > s.largest_step_deg) {
        s.largest_step_deg = step;
        s.largest_step_index = k;
      }
    }
  }
  s.count = last - first;
  s.mean_deg = sum / double(s.count) * 360.0;
  s.rms_deg = std::sqrt(squares / double(s.count)) * 360.0;
  s.freq_mean = freq_sum / double(s.count);
  s.freq_rms = std::sqrt(freq_squares / double(s.count));
  return s;
}

// Interval length and update delay in samples, from the last two boundaries
void interval_shape(const std::deque<Tracking> &history, double &samples, double &delay) {
  samples = 38400.0;
  delay = 2048.0;
  if (history.size() < 2) return;
  const uint64_t last = history.back().boundary;
  samples = double(last - history[history.size() - 2].boundary);
  delay = double(2048 - int(last % 16));
}

// C/N0 seen by the correlator, from the locked prompt sums (data wiped by the sign of I)
double measured_cn0(const std::vector<csl::LoopSum> &prompts, size_t first, double interval) {
  double amplitude = 0, power = 0;
  size_t count = 0;
  for (size_t k = first; k < prompts.size(); ++k) {
    amplitude += std::fabs(double(prompts[k].i));
    power += double(prompts[k].q) * prompts[k].q;
    ++count;
  }
  if (count == 0 || power == 0) return 0;
  amplitude /= double(count);
  power /= double(count);
  return 10.0 * std::log10(amplitude * amplitude / (2.0 * power * interval));
}

std::vector<int8_t> random_bits(uint64_t seed, int count) {
  std::mt19937_64 random(seed);
  std::vector<int8_t> bits;
  for (int n = 0; n < count; ++n) bits.push_back(int8_t(random() & 1));
  return bits;
}

Signal static_signal(double cn0) {
  Signal s;
  s.prn = 7;
  s.doppler = 1250.3;
  s.carrier_phase = 0.37;
  s.code_phase = 511.3;
  s.cn0_dbhz = cn0;
  s.data_bits = random_bits(5, 200);
  s.bit_offset = 0.0;
  return s;
}

Start loop_start(const Loop &loop, int epochs = 1) {
  Start st;
  st.block = 40;
  st.interval_epochs = uint8_t(epochs);
  st.loop_cfg = loop.words();
  return st;
}

std::string gains_arguments(const Loop &loop, double samples, double delay) {
  char text[256];
  std::snprintf(text, sizeof text, "analyse --kp 0x%X --kf 0x%X --ka 0x%X %s --samples %.0f --delay %.0f",
                loop.pll.kp, loop.pll.kf, loop.pll.ka, loop.third ? "--third" : "", samples, delay);
  return text;
}

// Targets

void test_jitter() {
  const size_t settle = 200, epochs = g_long ? 2000 : 500;
  Harness h(11, "jitter");
  Loop loop;
  loop.pll = pll_design(10.0, 1e-3, 3);
  h.bench.add(0, static_signal(45.0), loop_start(loop));
  h.run_dumps(0, settle + epochs);
  h.finish();

  const auto &history = h.bench.tracking(0);
  const Stats s = statistics(history, settle, epochs, 0.5);
  double samples, delay;
  interval_shape(history, samples, delay);
  char extra[128];
  std::snprintf(extra, sizeof extra, " --cn0 45 --threshold %u --costas%s", h.bench.threshold(),
                h.bench.mid_rise() ? " --mid-rise" : "");
  const auto b = bounds(gains_arguments(loop, samples, delay) + extra);
  const double sigma = number(b, "sigma_deg");
  std::printf("jitter: %zu epochs at 45 dB-Hz, 10 Hz third order: RMS %.3f deg, mean %+.3f deg, "
              "max %.2f deg; thermal sigma %.3f deg (Bn %.2f Hz, C/N0 after quantization %.2f dB-Hz, "
              "threshold %u, %s input)\n",
              s.count, s.rms_deg, s.mean_deg, s.max_deg, sigma, number(b, "bn_hz"),
              number(b, "cn0_eff_dbhz"), h.bench.threshold(), h.bench.mid_rise() ? "mid-rise" : "mid-tread");
  double code_sum = 0;
  for (size_t k = settle; k < history.size(); ++k) code_sum += history[k].code_error;
  const double code_count = double(history.size() - settle);
  const double cn0_sums = measured_cn0(h.prompts[0], settle, 1e-3);
  std::snprintf(extra, sizeof extra, " --cn0 %.3f --threshold 0 --costas --no-losses", cn0_sums);
  const double sigma_sums = number(bounds(gains_arguments(loop, samples, delay) + extra), "sigma_deg");
  std::printf("jitter: C/N0 from the prompt sums %.2f dB-Hz, code error mean %+.4f chip; sigma at that "
              "C/N0 %.3f deg (printed only)\n",
              cn0_sums, code_sum / code_count, sigma_sums);
  check(s.count == epochs, "jitter: not every epoch was tracked");
  check(s.rms_deg <= 1.2 * sigma, "jitter: RMS phase error above 1.2 times the thermal sigma");
  check(std::fabs(s.mean_deg) < 1.0, "jitter: mean phase error of 1 degree or more");
}

void test_dynamics() {
  const size_t settle = 100, epochs = g_long ? 2000 : 300;
  Harness h(12, "dynamics");
  Loop loop;
  loop.pll = pll_design(15.0, 1e-3, 3);
  Signal sig = static_signal(40.0);
  sig.doppler_rate = 100.0;
  h.bench.add(0, sig, loop_start(loop));
  h.run_dumps(0, settle + epochs);
  h.finish();

  const Stats s = statistics(h.bench.tracking(0), settle, epochs, 0.5);
  std::printf("dynamics: %zu epochs at 40 dB-Hz through 100 Hz/s, 15 Hz third order: RMS %.2f deg, "
              "max %.2f deg, mean frequency error %+.3f Hz\n",
              s.count, s.rms_deg, s.max_deg, s.freq_mean);
  check(s.count == epochs, "dynamics: not every epoch was tracked");
  // A Costas loop slips by half a cycle, so a slip shows as an error past a quarter
  check(s.max_deg < 90.0, "dynamics: cycle slip (phase error reached a quarter cycle)");
}

void test_poles() {
  const size_t settle = 150, epochs = 200;
  const double step = 0.05;
  Harness h(13, "poles");
  Loop loop;
  loop.pll = pll_design(10.0, 1e-3, 3);
  h.bench.add(0, static_signal(60.0), loop_start(loop));
  h.run_dumps(0, settle);

  // Phase step of the signal at the first block of an interval
  const double before = statistics(h.bench.tracking(0), settle - 100, 100, 0.5).mean_deg / 360.0;
  const size_t first = h.bench.tracking(0).size();
  h.bench.satellite(0).carrier_phase += step;
  h.run_dumps(0, epochs);
  h.finish();

  const auto &history = h.bench.tracking(0);
  double samples, delay;
  interval_shape(history, samples, delay);
  char extra[64];
  std::snprintf(extra, sizeof extra, " --step %zu", epochs);
  const auto b = bounds(gains_arguments(loop, samples, delay) + extra);
  double squares = 0;
  const double reference = std::round(history[first - 1].phase_error * 2) / 2;
  std::printf("poles: N %.0f, D %.0f, Bn %.3f Hz, stable %d\n", samples, delay, number(b, "bn_hz"),
              int(number(b, "stable")));
  for (int p = 0; p < 5; ++p) {
    const std::string key = "pole" + std::to_string(p);
    if (b.count(key)) std::printf("  pole %s\n", b.at(key).c_str());
  }
  for (size_t k = 0; k < epochs && first + k < history.size(); ++k) {
    const double measured = (history[first + k].phase_error - reference - before) / step;
    const double predicted = number(b, "step" + std::to_string(k));
    squares += (measured - predicted) * (measured - predicted);
    if (k == 0 || k == 5 || k == 20 || k == 50 || k == 100 || k == 200) {
      std::printf("  epoch %3zu after the step: measured %+.4f, predicted %+.4f\n", k, measured, predicted);
    }
  }
  const double rms = std::sqrt(squares / double(epochs));
  std::printf("poles: RMS difference of the step response %.4f of the step\n", rms);
  check(history.size() >= first + epochs, "poles: not every epoch was tracked");
  check(number(b, "stable") == 1.0, "poles: closed loop not stable");
  check(rms < 0.05, "poles: step response differs from the transfer function by 5% of the step or more");
}

// Normal PLL and PCPC on one signal, printed without a pass mark
void test_pcpc_compare() {
  const size_t settle = 100, epochs = g_long ? 2000 : 150;
  Harness h(14, "pcpc_compare");
  Loop normal;
  normal.pll = pll_design(10.0, 1e-3, 3);
  Loop pcpc = normal;
  pcpc.pcpc = true;
  Signal sig = static_signal(45.0);
  sig.doppler = 1250.5;
  h.bench.add(0, sig, loop_start(normal));
  Start st = loop_start(pcpc);
  h.bench.add(1, sig, st);
  // The second channel sees the same satellite twice; take it out
  h.bench.satellite(1).cn0_dbhz = -100.0;
  h.run_dumps(0, settle + epochs);
  h.finish();

  const Stats a = statistics(h.bench.tracking(0), settle, epochs, 0.5);
  const Stats b = statistics(h.bench.tracking(1), settle, epochs, 0.5);
  std::printf("pcpc_compare (no pass mark), 1,250.5 Hz at 45 dB-Hz, 1 ms, %zu epochs:\n", a.count);
  std::printf("  normal PLL: RMS %.3f deg, mean %+.3f deg, NCO frequency error RMS %.3f Hz\n", a.rms_deg,
              a.mean_deg, a.freq_rms);
  std::printf("  PCPC:       RMS %.3f deg, mean %+.3f deg, NCO frequency error RMS %.3f Hz\n", b.rms_deg,
              b.mean_deg, b.freq_rms);
}

// Directed cases

void test_data_flip() {
  Harness h(15, "data_flip");
  Loop loop;
  loop.interval = 5e-3;
  loop.pll = pll_design(10.0, 5e-3, 3);
  Signal sig = static_signal(45.0);
  sig.data_bits = {0, 1};
  // Bit edges two code epochs into some 5 ms intervals
  sig.bit_offset = 2.0 * 1023;
  h.bench.add(0, sig, loop_start(loop, 5));
  h.run_dumps(0, 100);
  h.finish();
  const Stats s = statistics(h.bench.tracking(0), 40, 60, 0.5);
  std::printf("data_flip: 5 ms intervals with a bit flip inside: RMS %.2f deg, max %.2f deg\n", s.rms_deg,
              s.max_deg);
  check(s.max_deg < 90.0, "data_flip: cycle slip");
}

void test_freq_commit() {
  Harness h(16, "freq_commit");
  Loop loop;
  loop.pll = pll_design(10.0, 1e-3, 3);
  h.bench.add(0, static_signal(45.0), loop_start(loop));
  h.run_dumps(0, 100);
  const uint32_t word = h.bench.context(0).carr_freq + uint32_t(std::lround(1.0 / loopbench::kFs * 4294967296.0));
  h.bench.commit_carrier(0, word);
  const uint64_t held_before = h.bench.updates_held;
  h.run_dumps(0, 2);
  const bool held = h.bench.updates_held > held_before;
  h.run_dumps(0, 200);
  h.finish();
  // The third-order loop's slow pole pair takes several hundred epochs to
  // settle after a host step, so the check is that it holds lock
  const Stats s = statistics(h.bench.tracking(0), 100, 302, 0.5);
  std::printf("freq_commit: 1 Hz host step reloads the filter; after it max %.2f deg, "
              "frequency error %+.3f Hz over the last 100 epochs\n",
              s.max_deg, statistics(h.bench.tracking(0), h.bench.tracking(0).size() - 100, 100, 0.5).freq_mean);
  check(held, "freq_commit: the update from the dump before the commit was not held off");
  check(s.max_deg < 90.0, "freq_commit: cycle slip after the reload");
}

void test_partial_commit() {
  Harness h(17, "partial_commit");
  Loop loop;
  loop.pll = pll_design(10.0, 1e-3, 3);
  h.bench.add(0, static_signal(45.0), loop_start(loop));
  h.run_dumps(0, 100);
  Loop faster = loop;
  faster.pll = pll_design(15.0, 1e-3, 3);
  std::array<uint32_t, 8> words = faster.words();
  // Word 1 only (kp and kf); ka stays at its 10 Hz value
  h.bench.commit_loop(0, 0x02, words);
  h.run_dumps(0, 120);
  h.finish();
  const Stats s = statistics(h.bench.tracking(0), 100, 120, 0.5);
  std::printf("partial_commit: new kp and kf through an apply marker; RMS %.2f deg after\n", s.rms_deg);
  check(h.bench.loop_cfg(0)[1] == words[1] && h.bench.loop_cfg(0)[2] == loop.words()[2],
        "partial_commit: the marker did not carry the merged setup");
  check(s.max_deg < 90.0, "partial_commit: cycle slip after the coefficient change");
}

void test_restart() {
  Harness h(18, "restart");
  // The host takes a record in about half the cycles
  h.unit->host_ready(0.5);
  // A dump for a channel never started must be ignored whatever the state RAM holds
  csl::DumpEntry stray;
  stray.channel = 50;
  stray.generation = 1;
  stray.boundary = 16 * 30 + 3;
  stray.sums[2] = {1000, -2000};
  h.feed(30, {stray}, 0);

  Loop loop;
  loop.pll = pll_design(10.0, 1e-3, 3);
  h.bench.add(0, static_signal(45.0), loop_start(loop));
  h.run_dumps(0, 100);
  h.bench.stop(0);
  int64_t guard = 0;
  while (h.bench.context(0).state != csl::ChannelState::Stopped && guard++ < 10000) h.block();

  // Restart on another satellite within 128 blocks of the last dump
  h.run_blocks(20);
  Signal other = static_signal(45.0);
  other.prn = 21;
  other.doppler = -1500.2;
  other.code_phase = 100.7;
  Start st = loop_start(loop);
  st.block = uint64_t(h.bench.next_block() + 10);
  check(h.bench.restart(0, other, st), "restart: start refused");
  h.run_dumps(0, 200);
  h.finish();
  const Stats s = statistics(h.bench.tracking(0), 150, 50, 0.5);
  std::printf("restart: relocked on PRN 21 at -1,500.2 Hz; RMS %.2f deg, frequency error %+.3f Hz, "
              "%llu stale updates discarded\n",
              s.rms_deg, s.freq_mean, (unsigned long long)h.bench.updates_discarded);
  check(std::fabs(s.freq_mean) < 0.5, "restart: loop not locked on the new signal");
}

Loop pcpc_loop(double interval, double bandwidth) {
  Loop loop;
  loop.pcpc = true;
  loop.interval = interval;
  loop.pcpc_bandwidth = bandwidth;
  loop.disc = csl::kCarrDiscAtan2;
  return loop;
}

void test_pcpc_ramp() {
  const size_t intervals = g_long ? 500 : 40;
  Harness h(19, "pcpc_ramp");
  Loop loop = pcpc_loop(20e-3, 5.0);
  Signal sig = static_signal(45.0);
  sig.data_bits.clear();
  sig.doppler_rate = 100.0;
  h.bench.add(0, sig, loop_start(loop, 20));
  h.run_dumps(0, intervals);
  h.finish();
  // Slips are judged on the measured phase, with the bench's own
  // extrapolation of the residual printed beside it
  std::deque<Tracking> extrapolated = h.bench.tracking(0);
  for (auto &t : extrapolated) t.phase_error = t.phase_error_unwrapped;
  const Stats s = statistics(h.bench.tracking(0), 20, intervals - 20, 1.0);
  const Stats x = statistics(extrapolated, 20, intervals - 20, 1.0);
  std::printf("pcpc_ramp: 20 ms through 100 Hz/s: RMS %.2f deg, max %.2f deg, NCO frequency lag %+.2f Hz; "
              "extrapolated residual max %.2f deg\n",
              s.rms_deg, s.max_deg, s.freq_mean, x.max_deg);
  check(s.max_deg < 180.0, "pcpc_ramp: cycle slip");
}

void test_pcpc_wrap() {
  Harness h(20, "pcpc_wrap");
  Loop loop = pcpc_loop(1e-3, 10.0);
  loop.carrier = false;
  Signal sig = static_signal(45.0);
  sig.data_bits.clear();
  Start st = loop_start(loop);
  st.freq_offset = -2.3;
  h.bench.add(0, sig, st);
  h.run_dumps(0, g_long ? 2000 : 900);
  h.finish();
  const Stats s = statistics(h.bench.tracking(0), 150, g_long ? 1850 : 750, 1.0);
  std::printf("pcpc_wrap: open NCO 2.3 Hz off, residual over %llu cycle steps: RMS %.2f deg, max %.2f deg, "
              "largest epoch-to-epoch step %.2f deg at epoch %zu\n",
              (unsigned long long)h.bench.cycle_steps, s.rms_deg, s.max_deg, s.largest_step_deg,
              s.largest_step_index);
  check(h.bench.cycle_steps >= 2, "pcpc_wrap: the residual never wrapped");
  check(s.max_deg < 90.0 && s.largest_step_deg < 90.0,
        "pcpc_wrap: measured phase (NCO plus residual) not continuous");
}

void test_pcpc_fraction() {
  Harness h(21, "pcpc_fraction");
  Loop loop = pcpc_loop(1e-3, 10.0);
  Signal sig = static_signal(45.0);
  sig.data_bits.clear();
  sig.doppler = 1250.5;
  Start st = loop_start(loop);
  st.freq_offset = -0.5;
  h.bench.add(0, sig, st);
  h.run_dumps(0, 300);
  h.finish();
  const Stats s = statistics(h.bench.tracking(0), 200, 100, 1.0);
  std::printf("pcpc_fraction: 1,250.5 Hz from an NCO at 1,250.0 Hz: NCO frequency error %+.3f Hz, "
              "RMS %.2f deg\n",
              s.freq_mean, s.rms_deg);
  // The H2-driven FLL leaves about 3 Hz RMS on the NCO word at 1 ms, so a
  // 100-epoch mean scatters by a few tenths of a hertz. The fault this test
  // looks for (DR-3) is off by 250 Hz.
  check(std::fabs(s.freq_mean) < 1.0, "pcpc_fraction: frequency estimate off by 1 Hz or more");
  check(s.max_deg < 180.0, "pcpc_fraction: cycle slip");
}

// PCPC on and off and 2-bit to 1-bit on a locked channel (DR-11)
void test_mode_switch() {
  Harness h(24, "mode_switch");
  Loop loop = pcpc_loop(1e-3, 10.0);
  loop.pcpc = false;
  loop.pll = pll_design(10.0, 1e-3, 3);
  Signal sig = static_signal(45.0);
  sig.data_bits.clear();
  h.bench.add(0, sig, loop_start(loop));
  h.run_dumps(0, 120);

  Loop pcpc = loop;
  pcpc.pcpc = true;
  h.bench.commit_loop(0, 0x01, pcpc.words());
  h.run_dumps(0, 100);
  h.bench.commit_loop(0, 0x01, loop.words());
  h.run_dumps(0, 100);
  h.bench.commit_input_mode(0, true);
  h.run_dumps(0, 100);
  h.finish();

  const Stats s = statistics(h.bench.tracking(0), 100, 320, 1.0);
  std::printf("mode_switch: PCPC on, off, then 1-bit input: measured phase RMS %.2f deg, max %.2f deg, "
              "largest epoch-to-epoch step %.2f deg at epoch %zu\n",
              s.rms_deg, s.max_deg, s.largest_step_deg, s.largest_step_index);
  check(s.max_deg < 90.0, "mode_switch: slip or discontinuous measured phase at a mode change");
}

// Share of a channel's dumps from `first` on with the lock flag set
double locked_share(Harness &h, int channel, size_t first, size_t last) {
  const auto &f = h.flags[channel];
  last = std::min(last, f.size());
  if (first >= last) return 0.0;
  size_t locked = 0;
  for (size_t k = first; k < last; ++k) locked += (f[k] & csl::loopflag::kLock) ? 1 : 0;
  return double(locked) / double(last - first);
}

// Dumps from `first` on that flagged a phase jump or a half cycle
int slips_since(Harness &h, int channel, size_t first) {
  const auto &f = h.flags[channel];
  int count = 0;
  for (size_t k = first; k < f.size(); ++k) {
    count += (f[k] & (csl::loopflag::kPhaseJump | csl::loopflag::kHalfCycle)) ? 1 : 0;
  }
  return count;
}

// 1 ms to 2 ms intervals on a locked channel, with gains for the new length
void run_interval_change(bool pcpc_mode) {
  const std::string name = pcpc_mode ? "interval_change_pcpc" : "interval_change";
  Harness h(pcpc_mode ? 26 : 25, name);
  Loop loop = pcpc_mode ? pcpc_loop(1e-3, 10.0) : Loop();
  if (!pcpc_mode) loop.pll = pll_design(10.0, 1e-3, 3);
  Signal sig = static_signal(45.0);
  sig.data_bits.clear();
  h.bench.add(0, sig, loop_start(loop));
  h.run_dumps(0, 150);

  Loop longer = loop;
  longer.interval = 2e-3;
  if (!pcpc_mode) longer.pll = pll_design(10.0, 2e-3, 3);
  h.bench.commit_interval(0, 2);
  h.bench.commit_loop(0, 0xFF, longer.words());
  const size_t change = h.bench.tracking(0).size();
  const size_t flags_before = h.flags[0].size();
  h.run_dumps(0, 100);
  h.finish();

  const double ambiguity = pcpc_mode ? 1.0 : 0.5;
  const Stats s = statistics(h.bench.tracking(0), 100, h.bench.tracking(0).size() - 100, ambiguity);
  const Stats after = statistics(h.bench.tracking(0), change, 100, ambiguity);
  std::printf("%s: 1 ms to 2 ms at dump %zu: measured phase RMS %.2f deg, max %.2f deg, largest "
              "epoch-to-epoch step %.2f deg at dump %zu; RMS after the change %.2f deg\n",
              name.c_str(), change, s.rms_deg, s.max_deg, s.largest_step_deg, s.largest_step_index,
              after.rms_deg);
  check(s.max_deg < 45.0, name + ": phase jump or slip at the interval change");
  check(s.largest_step_deg < 30.0, name + ": measured phase not continuous at the interval change");
  // The change restarts the lock windows, so the lock flag comes back once the indicator settles
  const double before_share = locked_share(h, 0, flags_before - 50, flags_before);
  const double after_share = locked_share(h, 0, h.flags[0].size() - 50, h.flags[0].size());
  std::printf("%s: locked in %.0f%% of the 50 dumps before the change and %.0f%% of the last 50\n",
              name.c_str(), 100.0 * before_share, 100.0 * after_share);
  check(slips_since(h, 0, flags_before) == 0, name + ": phase jump or half cycle flagged after the change");
  check(after_share >= before_share - 0.1, name + ": lock flag set less often after the change");
}

void test_interval_change() { run_interval_change(false); }
void test_interval_change_pcpc() { run_interval_change(true); }

// A dump lost between two others, in normal and in PCPC mode
void run_gap(bool pcpc_mode) {
  const std::string name = pcpc_mode ? "gap_pcpc" : "gap";
  Harness h(pcpc_mode ? 28 : 27, name);
  Loop loop = pcpc_mode ? pcpc_loop(1e-3, 10.0) : Loop();
  if (!pcpc_mode) {
    loop.pll = pll_design(10.0, 1e-3, 3);
    loop.fll_share = 0.02;
  }
  Signal sig = static_signal(45.0);
  sig.data_bits.clear();
  h.bench.add(0, sig, loop_start(loop));
  h.run_dumps(0, 150);
  const size_t before = h.flags[0].size();
  h.drop_next(0);
  h.run_dumps(0, 2);
  h.drop_next(0);
  h.run_dumps(0, 100);
  h.finish();

  const double ambiguity = pcpc_mode ? 1.0 : 0.5;
  const Stats s = statistics(h.bench.tracking(0), 100, h.bench.tracking(0).size() - 100, ambiguity);
  std::printf("%s: %d dumps dropped: measured phase RMS %.2f deg, max %.2f deg, largest "
              "epoch-to-epoch step %.2f deg\n",
              name.c_str(), h.dropped, s.rms_deg, s.max_deg, s.largest_step_deg);
  const double before_share = locked_share(h, 0, before - 50, before);
  const double after_share = locked_share(h, 0, before, h.flags[0].size());
  std::printf("%s: locked in %.0f%% of the 50 dumps before the first drop and %.0f%% after it\n",
              name.c_str(), 100.0 * before_share, 100.0 * after_share);
  check(h.dropped == 2, name + ": the dumps were not dropped");
  check(after_share >= before_share - 0.1, name + ": lock flag set less often after the drops");
  check(slips_since(h, 0, before) == 0, name + ": phase jump or half cycle flagged after a drop");
  check(s.max_deg < 45.0 && s.largest_step_deg < 30.0, name + ": measured phase jumped at a gap");
}

void test_gap() { run_gap(false); }
void test_gap_pcpc() { run_gap(true); }

// A code loop with a large gain on noise alone drives the posted rate into the
// clamp, before and after a commit of a lower code rate
void test_rate_clamp() {
  Harness h(29, "rate_clamp");
  Loop loop;
  loop.carrier = false;
  loop.pll = pll_design(10.0, 1e-3, 3);
  std::array<uint32_t, 8> words = loop.words();
  // KDP of 2,000 rate LSBs per unit of code error, so noise moves the rate by
  // about 15% and reaches the upper clamp often and zero almost never
  words[3] = (words[3] & 0xFFFFu) | (uint32_t((33u << 10) | 1000u) << 16);
  Signal sig = static_signal(45.0);
  Start st = loop_start(loop);
  st.loop_cfg = words;
  h.bench.add(0, sig, st);
  h.bench.satellite(0).cn0_dbhz = -100.0;
  h.run_dumps(0, 40);
  const int before = h.rates_at_limit[0];
  const uint32_t lower = uint32_t(std::lround(h.bench.context(0).code_rate * 0.9));
  h.bench.commit_code_rate(0, lower);
  h.run_dumps(0, 40);
  h.finish();
  std::printf("rate_clamp: %d posts at R + (R >> 4) before the commit, %d after, %d above it\n", before,
              h.rates_at_limit[0] - before, h.rates_over_limit[0]);
  check(h.rates_over_limit[0] == 0, "rate_clamp: a posted code rate above R + (R >> 4)");
  check(before > 0 && h.rates_at_limit[0] > before, "rate_clamp: the clamp never bound");
}

// CN0_LOG2 lowered from 4 to 1 by a commit of ST_LOOP[0] alone while the
// window of an open-loop channel stands at WIN_COUNT 5. We lower it first in
// the channel's first window and then once more after a window has
// completed, so that the dropped window has an estimate to keep.
void test_cn0_window_lowered() {
  const int channel = 9;
  Harness h(30, "cn0_window_lowered");
  Loop loop;
  loop.carrier = false;
  loop.code = false;
  loop.cn0_log2 = 4;
  Loop lowered = loop;
  lowered.cn0_log2 = 1;
  check(h.bench.add(channel, static_signal(45.0), loop_start(loop)), "cn0_window_lowered: start refused");
  const auto &seen = h.seen[channel];
  int64_t guard = 0;
  auto run_until = [&](const std::function<bool()> &done) {
    while (!done() && guard++ < 2000000) h.block();
  };
  auto lower_at_five = [&](size_t &first_lowered) {
    run_until([&] { return !seen.empty() && seen.back().model_win_count == 5; });
    const size_t committed = seen.size();
    const bool version = seen.empty() ? false : seen.back().setup_version;
    h.bench.commit_loop(channel, 0x01, lowered.words());
    run_until([&] { return seen.size() >= committed + 3 && seen[seen.size() - 3].setup_version != version; });
    first_lowered = seen.size() - 3;
  };

  size_t first = 0, second = 0;
  lower_at_five(first);
  h.bench.commit_loop(channel, 0x01, loop.words());
  lower_at_five(second);
  h.finish();

  std::printf("cn0_window_lowered: dump, setup version, WIN_COUNT, CN0, CN0_VALID (design/model)\n");
  for (size_t k = 0; k < seen.size(); ++k) {
    const DumpSeen &d = seen[k];
    const bool valid = d.result.flags & csl::loopflag::kCn0Valid;
    const bool model_valid = d.model_result.flags & csl::loopflag::kCn0Valid;
    std::printf("  %3zu  v%d  %3u/%-3u  %04x/%04x  %d/%d%s\n", k + 1, int(d.setup_version), d.win_count,
                d.model_win_count, d.result.cn0, d.model_result.cn0, int(valid), int(model_valid),
                k == first || k == second ? "  (first dump with K = 2)" : "");
    check(d.win_count == d.model_win_count && d.result.cn0 == d.model_result.cn0 && valid == model_valid,
          "cn0_window_lowered: dump " + std::to_string(k + 1) + " differs from the model");
  }

  // The first dump with K = 2 drops the window and keeps CN0 and CN0_VALID,
  // and the second after it closes a new window of two dumps
  check(second + 2 < seen.size() && first > 0 && second > first,
        "cn0_window_lowered: a commit was never applied");
  if (!(second + 2 < seen.size() && first > 0 && second > first)) return;
  for (const size_t k : {first, second}) {
    const std::string when = k == first ? " in the first window" : " after a completed window";
    const DumpSeen &last = seen[k - 1], &drop = seen[k], &next = seen[k + 1], &estimate = seen[k + 2];
    check(last.model_win_count >= 5, "cn0_window_lowered: the window was not past K at the commit" + when);
    check(drop.win_count == 0 && next.win_count == 1 && estimate.win_count == 0,
          "cn0_window_lowered: WIN_COUNT is not 0, 1, 0 after the commit" + when);
    check(drop.result.cn0 == last.result.cn0 && next.result.cn0 == last.result.cn0 &&
              ((drop.result.flags ^ last.result.flags) & csl::loopflag::kCn0Valid) == 0,
          "cn0_window_lowered: the dropped window changed CN0 or CN0_VALID" + when);
    check((estimate.result.flags & csl::loopflag::kCn0Valid) && estimate.result.cn0 != 0 &&
              estimate.result.cn0 != 0xFFFF,
          "cn0_window_lowered: no estimate at the second dump after the drop" + when);
  }
  check(!(seen[first].result.flags & csl::loopflag::kCn0Valid) &&
            (seen[second].result.flags & csl::loopflag::kCn0Valid),
        "cn0_window_lowered: CN0_VALID not clear in the first window and set after a completed one");
}

void test_burst() {
  Harness h(22, "burst96");
  Loop loop;
  loop.pll = pll_design(10.0, 1e-3, 3);
  for (int c = 0; c < csl::kChannels; ++c) {
    Signal sig = static_signal(45.0);
    sig.prn = 1 + c % 32;
    sig.doppler = 1250.3 + 10.0 * (c / 32);
    check(h.bench.add(c, sig, loop_start(loop)), "burst96: start refused");
  }
  int bursts = 0;
  uint64_t worst = 0;
  int64_t guard = 0;
  while (bursts < 4 && guard++ < 20000) {
    loopbench::BlockEntries b = h.bench.run_block();
    if (b.entries.empty()) continue;
    const uint64_t before = h.cycles;
    h.feed(b.block, b.entries, 160);
    size_t dumps = 0;
    for (const auto &e : b.entries) dumps += !e.start_marker && !e.apply_marker;
    if (dumps == size_t(csl::kChannels)) {
      ++bursts;
      worst = std::max(worst, h.cycles - before);
    }
  }
  h.finish();
  std::printf("burst96: %d blocks with 96 dumps, longest burst %llu cycles (budget %d)\n", bursts,
              (unsigned long long)worst, 128 * 160);
  check(bursts == 4, "burst96: channels did not close in one block");
  check(worst <= 128 * 160, "burst96: a burst took longer than 128 blocks");
}

void test_window() {
  Harness h(23, "window");
  for (uint16_t addr : {0x000, 0x004, 0x020, 0x03C}) {
    for (bool write : {false, true}) {
      bool error = false;
      uint32_t rdata = 0;
      const bool done = h.unit->window(write, addr, 0xA5A55A5Au, error, rdata);
      check(done && error, "window: access at offset " + std::to_string(addr) + " not answered with an error");
    }
  }
  h.finish();
}

struct Test {
  const char *name;
  std::function<void()> run;
};

}  // namespace

int main(int argc, char **argv) {
  g_argc = argc;
  g_argv = argv;
  std::string only;
  for (int n = 1; n < argc; ++n) {
    if (!std::strcmp(argv[n], "+long")) g_long = true;
    if (!std::strcmp(argv[n], "+model_only")) g_model_only = true;
    if (!std::strncmp(argv[n], "+test=", 6)) only = argv[n] + 6;
    if (!std::strncmp(argv[n], "+seed=", 6)) g_seed = std::strtoull(argv[n] + 6, nullptr, 0);
  }
  const std::vector<Test> tests = {
      {"window", test_window},           {"restart", test_restart},
      {"freq_commit", test_freq_commit}, {"partial_commit", test_partial_commit},
      {"data_flip", test_data_flip},     {"burst96", test_burst},
      {"poles", test_poles},             {"jitter", test_jitter},
      {"dynamics", test_dynamics},       {"pcpc_compare", test_pcpc_compare},
      {"pcpc_wrap", test_pcpc_wrap},     {"pcpc_fraction", test_pcpc_fraction},
      {"pcpc_ramp", test_pcpc_ramp},     {"mode_switch", test_mode_switch},
      {"interval_change", test_interval_change},
      {"interval_change_pcpc", test_interval_change_pcpc},
      {"gap", test_gap},                 {"gap_pcpc", test_gap_pcpc},
      {"rate_clamp", test_rate_clamp},
      {"cn0_window_lowered", test_cn0_window_lowered},
  };
  // Failing tests listed in doc/known_issues.rst; they are reported but do not fail the run.
  const std::vector<std::string> known = {};
  int unexpected = 0;
  for (const auto &t : tests) {
    if (!only.empty() && only != t.name) continue;
    const int before = failures;
    t.run();
    const bool passed = failures == before;
    const bool listed = std::find(known.begin(), known.end(), t.name) != known.end();
    if (!passed && !listed) unexpected += 1;
    std::printf("%s %s%s\n", passed ? "PASS" : (listed ? "KNOWN FAILURE" : "FAIL"), t.name,
                passed && listed ? " (listed as a known failure, now passes)" : "");
    std::fflush(stdout);
  }
  std::printf("%d checks, %d failed, %d tests failed outside the known list\n", checks, failures,
              unexpected);
  return unexpected ? 1 : 0;
}
