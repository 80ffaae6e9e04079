// Numeric and restart checks at the top level
#include <algorithm>
#include <cmath>
#include <string>

#include "Vcsl_baseband.h"
#include "csl_test_util.h"
#include "verilated.h"

namespace csl_tb {
namespace {

constexpr uint32_t kFastRate = 0x60000000;  // C/A epoch every 2,728 samples
constexpr int64_t kAccMax = (1 << 23) - 1;
constexpr int64_t kAccMin = -(1 << 23);
constexpr int kPromptI = 4;
constexpr int kPromptQ = 5;
constexpr double kTwoPi = 6.283185307179586476925286766559;

uint64_t le64(const uint8_t *p) {
  uint64_t value = 0;
  for (int n = 7; n >= 0; --n) value = value << 8 | p[n];
  return value;
}

uint32_t le32(const uint8_t *p) { return static_cast<uint32_t>(le64(p) & 0xFFFFFFFF); }

int32_t record_sum(const csl::Record &record, int index) {
  const uint8_t *p = record.bytes + 16 + 3 * index;
  int32_t value = static_cast<int32_t>(p[0] | (p[1] << 8) | (p[2] << 16));
  if (value & 0x800000) value -= 0x1000000;
  return value;
}

int record_channel(const csl::Record &record) { return record.bytes[1] & 0x7F; }
int record_generation(const csl::Record &record) { return record.bytes[2] & 0x3; }
bool record_flag(const csl::Record &record, int bit) { return ((record.bytes[2] >> bit) & 1) != 0; }

constexpr int kFlagVersion = 2;
constexpr int kFlagLast = 3;
constexpr int kFlagSat = 4;
constexpr int kFlagFreqCommit = 5;
constexpr int kFlagFirst = 6;

uint32_t degrees_word(double degrees) {
  return static_cast<uint32_t>(static_cast<int64_t>(std::llround(degrees / 360.0 * 4294967296.0)));
}

double wrap_degrees(double degrees) {
  while (degrees > 180.0) degrees -= 360.0;
  while (degrees <= -180.0) degrees += 360.0;
  return degrees;
}

int64_t floor_div(int64_t a, int64_t b) { return a >= 0 ? a / b : -((-a + b - 1) / b); }

// Accepted samples by sample number, for the independent correlator
struct Recorder {
  SampleSource inner;
  std::vector<int8_t> i;
  std::vector<int8_t> q;

  void attach(Harness &h) {
    h.source = [this](uint64_t n, int &si, int &sq) {
      inner(n, si, sq);
      if (n >= i.size()) {
        i.resize(n + 1);
        q.resize(n + 1);
      }
      i[n] = static_cast<int8_t>(si);
      q[n] = static_cast<int8_t>(sq);
    };
  }
};

// DC removal and requantization of the input conditioning, 2-bit mode
struct Conditioning {
  bool dc_enable = true;
  int dc_shift = 10;
  int64_t threshold = 192;
};

Conditioning read_conditioning(Harness &h) {
  const uint32_t control = h.read(reg::IC_CTRL);
  h.check((control & 0x5) == 0, "IC_CTRL 0x%08x: the test needs ONE_BIT and SERVO_EN clear", control);
  Conditioning c;
  c.dc_enable = (control >> 1) & 1;
  c.dc_shift = static_cast<int>((control >> 8) & 0xF);
  c.threshold = h.read(reg::IC_THRESH) & 0xFFF;
  return c;
}

// Sample values v (+-1 or +-3), with a mark on every sample whose magnitude bit is clear
void requantize(const Recorder &recorded, const Conditioning &c, std::vector<int8_t> &vi, std::vector<int8_t> &vq,
                std::vector<uint8_t> &small) {
  const size_t count = recorded.i.size();
  vi.resize(count);
  vq.resize(count);
  small.assign(count, 0);
  int64_t acc[2] = {0, 0};
  for (size_t n = 0; n < count; ++n) {
    const int x[2] = {recorded.i[n], recorded.q[n]};
    int v[2];
    for (int path = 0; path < 2; ++path) {
      const int64_t d = acc[path] >> 8;
      const int64_t y = 256 * x[path] - ((d + 64) >> 7) * 128;
      if (c.dc_enable) acc[path] += (65536 * static_cast<int64_t>(x[path]) - acc[path]) >> c.dc_shift;
      const bool magnitude = (y < 0 ? -y : y) >= c.threshold;
      v[path] = (y < 0 ? -1 : 1) * (magnitude ? 3 : 1);
      if (!magnitude) small[n] = 1;
    }
    vi[n] = static_cast<int8_t>(v[0]);
    vq[n] = static_cast<int8_t>(v[1]);
  }
}

// 32-phase carrier table, the quadrants by rotation
void carrier(uint32_t phase, int &cos_value, int &sin_value) {
  static const int kCos[8] = {7, 7, 6, 5, 4, 3, 2, 1};
  static const int kSin[8] = {1, 2, 3, 4, 5, 6, 7, 7};
  const int index = static_cast<int>(phase >> 27);
  cos_value = kCos[index & 7];
  sin_value = kSin[index & 7];
  for (int quadrant = 0; quadrant < (index >> 3); ++quadrant) {
    const int rotated = -sin_value;
    sin_value = cos_value;
    cos_value = rotated;
  }
}

int64_t shift_half_even(int64_t sum, int shift) {
  if (shift == 0) return sum;
  const int64_t t = sum >> shift;
  const int64_t r = sum - (t << shift);
  const int64_t h = int64_t(1) << (shift - 1);
  return (r > h || (r == h && (t & 1))) ? t + 1 : t;
}

int64_t shift_half_up(int64_t sum, int shift) {
  if (shift == 0) return sum;
  return (sum + (int64_t(1) << (shift - 1))) >> shift;
}

// Prompt sums of one closed interval, computed from the spec's arithmetic
struct Interval {
  uint64_t boundary = 0;
  uint32_t start_phase = 0;
  int64_t even[2] = {0, 0};
  int64_t up[2] = {0, 0};
  double exact[2] = {0.0, 0.0};
  bool saturated = false;
};

// Replays a channel started from `image` (no commits) on the recorded
// samples and returns the intervals that close before sample `end`
std::vector<Interval> prompt_intervals(const Image &image, const std::vector<int8_t> &chips,
                                       const std::vector<int8_t> &vi, const std::vector<int8_t> &vq, uint64_t end) {
  std::vector<Interval> closed;
  const int epochs = static_cast<int>(image.interval & 0x1F);
  const int shift = static_cast<int>((image.interval >> 12) & 0x3);
  const int64_t length = image.code_len;
  const int64_t span = length << 32;
  const int64_t start = static_cast<int64_t>(((static_cast<uint64_t>(image.code_chip)) << 32) | image.code_frac);
  const uint64_t first = 16 * image.start_block;
  end = std::min<uint64_t>(end, vi.size());
  if (epochs == 0 || image.code_rate == 0) return closed;

  Interval open;
  int64_t segment[2] = {0, 0};
  bool have_segment = false;
  bool first_segment = true;
  int64_t segment_block = -1;
  int64_t arm_index = 0;
  bool armed = false;

  auto flush = [&]() {
    if (!have_segment) return;
    for (int part = 0; part < 2; ++part) {
      const int64_t even = shift_half_even(segment[part], shift);
      const int64_t up = shift_half_up(segment[part], shift);
      open.exact[part] += std::ldexp(static_cast<double>(segment[part]), -shift);
      if (first_segment) {
        open.even[part] = even;
        open.up[part] = up;
      } else {
        const int64_t total = open.even[part] + even;
        open.even[part] = std::clamp(total, kAccMin, kAccMax);
        if (open.even[part] != total) open.saturated = true;
        open.up[part] = std::clamp(open.up[part] + up, kAccMin, kAccMax);
      }
      segment[part] = 0;
    }
    have_segment = false;
    first_segment = false;
  };

  for (uint64_t n = first; n < end; ++n) {
    const int64_t steps = static_cast<int64_t>(n - first);
    const int64_t position = start + steps * static_cast<int64_t>(image.code_rate);
    const int64_t previous = position - static_cast<int64_t>(image.code_rate);
    const bool epoch = floor_div(position, span) > floor_div(previous, span);
    const uint32_t phase = image.carr_phase + static_cast<uint32_t>(static_cast<uint64_t>(steps) * image.carr_freq);

    if (!armed) {
      if (!epoch) continue;
      armed = true;
      arm_index = floor_div(position, span);
      open = Interval();
      open.start_phase = phase;
      first_segment = true;
      segment_block = static_cast<int64_t>(n >> 4);
    } else if (epoch && (floor_div(position, span) - arm_index) % epochs == 0) {
      flush();
      open.boundary = n;
      closed.push_back(open);
      open = Interval();
      open.start_phase = phase;
      first_segment = true;
    }
    if (static_cast<int64_t>(n >> 4) != segment_block) {
      flush();
      segment_block = static_cast<int64_t>(n >> 4);
    }

    const int64_t chip = (position - arm_index * span) >> 32;
    const int code = chips[static_cast<size_t>(chip % length)];
    int c = 0;
    int s = 0;
    carrier(phase, c, s);
    const int wiped_i = vi[n] * c + vq[n] * s;
    const int wiped_q = vq[n] * c - vi[n] * s;
    segment[0] += wiped_i * code;
    segment[1] += wiped_q * code;
    have_segment = true;
  }
  return closed;
}

// Sample of the e-th crossing of a code length after the start position
uint64_t epoch_sample(const Image &image, uint64_t e) {
  const unsigned __int128 a0 = (static_cast<unsigned __int128>(image.code_chip) << 32) | image.code_frac;
  const unsigned __int128 target = static_cast<unsigned __int128>(e) * (static_cast<uint64_t>(image.code_len) << 32);
  const unsigned __int128 travel = target > a0 ? target - a0 : 0;
  const uint64_t steps = static_cast<uint64_t>((travel + image.code_rate - 1) / image.code_rate);
  return 16 * image.start_block + steps;
}

// Component whose code position at sample 16 * block is `position`
Component satellite_at(int prn, uint32_t code_rate, double doppler, uint64_t block, uint64_t position,
                       double amplitude, uint32_t phase) {
  Component c;
  c.chips = ca_chips(prn);
  c.code_rate = code_rate;
  const unsigned __int128 span = static_cast<unsigned __int128>(1023) << 32;
  const unsigned __int128 travel = static_cast<unsigned __int128>(16 * block) * code_rate;
  c.code_pos0 = static_cast<uint64_t>((span * 1024 + position - travel % span) % span);
  c.carr_freq = freq_word(doppler);
  c.carr_phase0 = phase;
  c.amplitude = amplitude;
  return c;
}

std::vector<csl::Record> channel_dumps(const Harness &h, int channel) {
  std::vector<csl::Record> out;
  for (const auto &record : h.dump.seen) {
    if (record_channel(record) == channel) out.push_back(record);
  }
  return out;
}

// Compares the dumps of one channel and generation with the independent intervals
int compare_prompt(Harness &h, const std::vector<csl::Record> &dumps, const std::vector<Interval> &intervals,
                   int channel, const char *what) {
  int matched = 0;
  for (const auto &record : dumps) {
    const uint64_t boundary = le64(record.bytes + 8);
    auto found = std::find_if(intervals.begin(), intervals.end(),
                              [&](const Interval &interval) { return interval.boundary == boundary; });
    if (!h.check(found != intervals.end(), "%s: channel %d dump boundary %llu is not an interval boundary of the image",
                 what, channel, static_cast<unsigned long long>(boundary))) {
      continue;
    }
    const int64_t got_i = record_sum(record, kPromptI);
    const int64_t got_q = record_sum(record, kPromptQ);
    const uint32_t got_phase = le32(record.bytes + 52);
    const bool same = got_i == found->even[0] && got_q == found->even[1] && got_phase == found->start_phase;
    h.check(same,
            "%s: channel %d boundary %llu: prompt (%lld, %lld) start phase 0x%08x, independent sums (%lld, %lld) "
            "phase 0x%08x",
            what, channel, static_cast<unsigned long long>(boundary), static_cast<long long>(got_i),
            static_cast<long long>(got_q), got_phase, static_cast<long long>(found->even[0]),
            static_cast<long long>(found->even[1]), found->start_phase);
    if (found->saturated) {
      h.check(record_flag(record, kFlagSat), "%s: channel %d boundary %llu: prompt sum clipped but SAT clear", what,
              channel, static_cast<unsigned long long>(boundary));
    }
    if (same) ++matched;
  }
  return matched;
}

// Rings on and input off, so the tests can pick start blocks before the first sample
void bring_up_quiet(Harness &h) {
  BenchSetup setup;
  setup.input = false;
  bring_up(h, setup);
}

}  // namespace

// Round half to even keeps the prompt phase unbiased over 20 ms at shift 2
CSL_TEST(sum_rounding_bias, 9000000) {
  bring_up_quiet(h);
  h.write(reg::IC_THRESH, 512);
  const Conditioning conditioning = read_conditioning(h);

  // Every channel on its own signal: the 32 C/A codes, each used at three delays
  constexpr int kSatellites = kChannels;
  const double noise = 2.0;
  const double cn0 = 45.0;
  const double amplitude = noise * std::sqrt(2.0 * std::pow(10.0, cn0 / 10.0) / kSampleRate);
  // A mid-rise converter with DC removal, the input chain the quoted C/N0
  // assumes
  Composite signal(h.options.seed ^ 0x5EEDull, noise);
  signal.mid_rise = true;
  Recorder recorded;
  const uint64_t start = 4;

  std::vector<Image> images;
  std::vector<double> offsets;
  for (int k = 0; k < kSatellites; ++k) {
    const int prn = 1 + k % 32;
    const double doppler = 28.7 + 50.0 * (k - 48);
    const uint32_t rate = rate_word(1.023e6 * (1.0 + doppler / 1575.42e6));
    const uint64_t chip = static_cast<uint64_t>(1020 - k % 32 - 100 * (k / 32));
    const uint64_t position = (chip << 32) + ((0x0F0F0F0Full * static_cast<uint64_t>(k)) & 0xFFFFFFFFull);
    signal.add(satellite_at(prn, rate, doppler, start, position, amplitude, h.random32()));

    Image image = ca_image(prn, signal.parts.back(), start);
    image.interval = 20 | (2u << 12);
    const double offset = -20.0 - 0.5 * k;
    image.carr_phase -= degrees_word(offset);
    const double cycles = static_cast<double>(static_cast<int32_t>(image.carr_freq)) * 768000.0 / 4294967296.0;
    h.check(std::fabs(cycles - std::round(cycles)) > 0.01, "channel %d: %.4f carrier cycles per 20 ms", k, cycles);
    start_channel(h, k, image);
    images.push_back(image);
    offsets.push_back(offset);
  }

  recorded.inner = signal.source();
  recorded.attach(h);
  h.set_input(true);

  uint64_t last = 0;
  for (const Image &image : images) last = std::max(last, epoch_sample(image, 21));
  h.wait_until([&] { return h.samples() > last + 48; }, 8600000, "the first 20 ms interval of every channel");
  finish(h);

  std::vector<int8_t> vi;
  std::vector<int8_t> vq;
  std::vector<uint8_t> small;
  requantize(recorded, conditioning, vi, vq, small);

  std::vector<double> errors;
  std::vector<double> errors_up;
  double magnitude = 0.0;
  double excess[2] = {0.0, 0.0};
  std::vector<double> rounding_even;
  std::vector<double> rounding_up;
  std::vector<double> group_errors[3];
  for (int k = 0; k < kSatellites; ++k) {
    const auto dumps = channel_dumps(h, k);
    h.check(dumps.size() == 1, "channel %d: %zu dumps, one 20 ms interval was run", k, dumps.size());
    const auto intervals = prompt_intervals(images[k], signal.parts[k].chips, vi, vq, recorded.i.size());
    compare_prompt(h, dumps, intervals, k, "rounding");
    for (const auto &record : dumps) {
      h.check(record_flag(record, kFlagFirst) && !record_flag(record, kFlagSat), "channel %d: dump flags 0x%02x", k,
              record.bytes[2]);
      const double angle = std::atan2(record_sum(record, kPromptQ), record_sum(record, kPromptI)) * 360.0 / kTwoPi;
      errors.push_back(wrap_degrees(angle - offsets[k]));
      group_errors[k / 32].push_back(errors.back());
      magnitude += std::hypot(record_sum(record, kPromptI), record_sum(record, kPromptQ));
      const uint64_t boundary = le64(record.bytes + 8);
      for (const Interval &interval : intervals) {
        if (interval.boundary != boundary) continue;
        excess[0] += static_cast<double>(interval.up[0] - interval.even[0]);
        excess[1] += static_cast<double>(interval.up[1] - interval.even[1]);
        const double exact = std::atan2(interval.exact[1], interval.exact[0]);
        const double even = std::atan2(static_cast<double>(interval.even[1]), static_cast<double>(interval.even[0]));
        const double rounded_up = std::atan2(static_cast<double>(interval.up[1]), static_cast<double>(interval.up[0]));
        rounding_even.push_back(wrap_degrees((even - exact) * 360.0 / kTwoPi));
        rounding_up.push_back(wrap_degrees((rounded_up - exact) * 360.0 / kTwoPi));
        errors_up.push_back(wrap_degrees(rounded_up * 360.0 / kTwoPi - offsets[k]));
      }
    }
  }

  auto stats = [](const std::vector<double> &values, double &mean, double &sem, double &deviation) {
    mean = 0.0;
    for (double v : values) mean += v;
    mean /= std::max<size_t>(values.size(), 1);
    double squares = 0.0;
    for (double v : values) squares += (v - mean) * (v - mean);
    deviation = values.size() > 1 ? std::sqrt(squares / static_cast<double>(values.size() - 1)) : 0.0;
    sem = values.empty() ? 0.0 : deviation / std::sqrt(static_cast<double>(values.size()));
  };
  double mean = 0.0;
  double sem = 0.0;
  double deviation = 0.0;
  stats(errors, mean, sem, deviation);
  h.note("prompt phase error over %zu dumps (half to even, from the design): mean %+.3f deg, sd %.3f deg, "
         "standard error %.3f deg, margin to 1 deg %.1f standard errors",
         errors.size(), mean, deviation, sem, sem > 0.0 ? (1.0 - std::fabs(mean)) / sem : 0.0);
  double mean_up = 0.0;
  double sem_up = 0.0;
  double deviation_up = 0.0;
  stats(errors_up, mean_up, sem_up, deviation_up);
  const double dumps = static_cast<double>(std::max<size_t>(errors_up.size(), 1));
  h.note("same dumps with plain half-up rounding (independent sums, no pass mark): mean %+.3f deg, "
         "standard error %.3f deg, half up adds %.0f to I and %.0f to Q per dump, mean prompt magnitude %.0f",
         mean_up, sem_up, excess[0] / dumps, excess[1] / dumps, magnitude / dumps);
  for (int group = 0; group < 3; ++group) {
    double group_mean = 0.0;
    double group_sem = 0.0;
    double group_deviation = 0.0;
    stats(group_errors[group], group_mean, group_sem, group_deviation);
    h.note("channels %d to %d: mean %+.3f deg, sd %.3f deg", 32 * group, 32 * group + 31, group_mean,
           group_deviation);
  }

  // Rounding alone, against the unrounded sums of the same samples, so without noise
  double rounding_mean = 0.0;
  double rounding_sem = 0.0;
  double rounding_deviation = 0.0;
  stats(rounding_even, rounding_mean, rounding_sem, rounding_deviation);
  h.note("phase moved by the rounding alone: half to even %+.4f deg (sd %.4f)", rounding_mean, rounding_deviation);
  stats(rounding_up, rounding_mean, rounding_sem, rounding_deviation);
  h.note("phase moved by the rounding alone: half up %+.4f deg (sd %.4f)", rounding_mean, rounding_deviation);
  h.check(errors.size() == kSatellites, "%zu of %d dumps seen", errors.size(), kSatellites);
  h.check(std::fabs(mean) < 1.0, "mean prompt phase error %+.3f deg (standard error %.3f deg), limit 1 deg", mean, sem);
}

namespace {

// Hard-limited carrier on a C/A code: every sample at +-7, so every magnitude bit is set
void full_scale(Harness &h, int shift, bool expect_saturation) {
  bring_up_quiet(h);
  const Conditioning conditioning = read_conditioning(h);
  const uint64_t start = 4;
  Component sat = satellite_at(9, rate_word(1.023e6), 1871.3, start, (1021ull << 32) + 0x40000000u, 7.0, 0x12345678);
  Recorder recorded;
  recorded.inner = [&sat](uint64_t n, int &i, int &q) {
    const int chip = sat.chips[(sat.position(n) >> 32) % sat.chips.size()];
    int c = 0;
    int s = 0;
    carrier(sat.phase(n), c, s);
    i = c * chip > 0 ? 7 : -7;
    q = s * chip > 0 ? 7 : -7;
  };

  // Channel 0 in phase with the signal, channel 1 half a cycle off
  std::vector<Image> images;
  for (int channel = 0; channel < 2; ++channel) {
    Image image = ca_image(9, sat, start);
    image.interval = 20 | (static_cast<uint32_t>(shift) << 12);
    image.carr_phase += channel ? 0x80000000u : 0u;
    start_channel(h, channel, image);
    images.push_back(image);
  }
  recorded.attach(h);
  h.set_input(true);

  const uint64_t closing = epoch_sample(images[0], 21);
  h.wait_until([&] { return h.samples() > closing + 48; }, 8600000, "one 20 ms interval");
  finish(h);

  std::vector<int8_t> vi;
  std::vector<int8_t> vq;
  std::vector<uint8_t> small;
  requantize(recorded, conditioning, vi, vq, small);
  size_t weak = 0;
  for (uint64_t n = 16 * start; n < small.size(); ++n) weak += small[n];
  h.check(weak == 0, "%zu samples after the start block lack the magnitude bit", weak);

  for (int channel = 0; channel < 2; ++channel) {
    const auto dumps = channel_dumps(h, channel);
    h.check(dumps.size() == 1, "channel %d: %zu dumps, one interval was run", channel, dumps.size());
    const auto intervals = prompt_intervals(images[channel], sat.chips, vi, vq, recorded.i.size());
    compare_prompt(h, dumps, intervals, channel, expect_saturation ? "saturation" : "full scale");
    for (const auto &record : dumps) {
      const bool saturated = record_flag(record, kFlagSat);
      h.check(saturated == expect_saturation, "channel %d: SAT %d at sum_shift %d over 20 ms", channel, saturated,
              shift);
      const int64_t prompt = record_sum(record, kPromptI);
      h.note("channel %d: prompt I %lld, Q %lld, SAT %d", channel, static_cast<long long>(prompt),
             static_cast<long long>(record_sum(record, kPromptQ)), saturated);
      if (expect_saturation) {
        const int64_t clip = channel == 0 ? kAccMax : kAccMin;
        h.check(prompt == clip, "channel %d: prompt I %lld, clipped value %lld expected", channel,
                static_cast<long long>(prompt), static_cast<long long>(clip));
      } else {
        for (int index = 0; index < 12; ++index) {
          const int64_t value = record_sum(record, index);
          h.check(value > kAccMin && value < kAccMax, "channel %d: sum %d at the clip value %lld without saturation",
                  channel, index, static_cast<long long>(value));
        }
      }
    }
    for (const auto &interval : intervals) {
      h.check(interval.saturated == expect_saturation, "independent prompt sums: saturation %d at sum_shift %d",
              interval.saturated, shift);
    }
  }
}

}  // namespace

CSL_TEST(accum_no_saturation, 9000000) { full_scale(h, 2, false); }

CSL_TEST(accum_saturation_flag, 9000000) { full_scale(h, 0, true); }

// A stopped channel started again on another PRN shows nothing of its old run
CSL_TEST(restart_other_prn, 1500000) {
  bring_up_quiet(h);
  const Conditioning conditioning = read_conditioning(h);
  Composite signal(h.options.seed ^ 0x3E57ull, 2.0);
  signal.add(satellite_at(5, kFastRate, 3200.0, 0, 0x123456789ull, 1.0, 0x2468ACE0));
  signal.add(satellite_at(17, kFastRate, -1500.0, 0, 0x2F0000000ull, 1.0, 0x13579BDF));
  Recorder recorded;
  recorded.inner = signal.source();
  recorded.attach(h);
  h.set_input(true);

  const int channel = 9;
  Image old_image = ca_image(5, signal.parts[0], block_ahead(h, 20));
  old_image.interval = 1;
  start_channel(h, channel, old_image);
  wait_state(h, channel, STATE_RUNNING, 200000);
  const int old_generation = status_generation(channel_status(h, channel));

  // Flip the setup version with a commit of the same code rate
  h.write(reg::ST_CODE_RATE, old_image.code_rate);
  h.write(reg::ST_MASK, 1u << 1);
  h.check(h.command(channel, OP_COMMIT) == RESULT_ACCEPTED, "code rate commit refused");
  h.wait_until([&] { return ((channel_status(h, channel) >> 10) & 1) != 0; }, 100000, "the setup version to flip");

  // Commit a frequency and stop in one interval, so the commit is still pending at the stop
  uint64_t epoch = 2;
  while (epoch_sample(old_image, epoch) < h.samples() + 200) ++epoch;
  h.wait_until([&] { return h.samples() >= epoch_sample(old_image, epoch) + 300; }, 100000, "a fresh interval");
  h.write(reg::ST_CARR_FREQ, old_image.carr_freq + freq_word(40.0));
  h.write(reg::ST_MASK, 1u << 0);
  h.check(h.command(channel, OP_COMMIT) == RESULT_ACCEPTED, "frequency commit refused");
  h.check(h.command(channel, OP_STOP) == RESULT_ACCEPTED, "stop refused");
  const uint64_t last_boundary = epoch_sample(old_image, epoch + 1);
  h.check(h.samples() + 16 < last_boundary, "commit and stop did not land in one interval");
  wait_state(h, channel, STATE_STOPPED, 100000);
  uint32_t status = channel_status(h, channel);
  h.check(((status >> 8) & 1) == 1, "CH_STATUS 0x%08x: the commit of the last interval is not pending", status);

  // Start again within 128 blocks of the last dump
  Image new_image = ca_image(17, signal.parts[1], block_ahead(h, 6));
  new_image.interval = 1;
  h.stage(new_image, true);
  const int result = h.command(channel, OP_START);
  h.check(result == RESULT_ACCEPTED, "restart refused with result %d", result);
  const int64_t gap = static_cast<int64_t>(new_image.start_block) - static_cast<int64_t>(last_boundary / 16);
  h.note("restart at block %llu, %lld blocks after the last dump",
         static_cast<unsigned long long>(new_image.start_block), static_cast<long long>(gap));
  h.check(gap > 0 && gap < 128, "restart %lld blocks after the last dump", static_cast<long long>(gap));
  status = channel_status(h, channel);
  const int new_generation = (old_generation + 1) & 3;
  h.check(status_state(status) == STATE_ARMED && status_generation(status) == new_generation &&
              ((status >> 8) & 7) == 0,
          "CH_STATUS 0x%08x after the restart: armed, generation %d, no commit, abort or setup version expected",
          status, new_generation);

  // Strobe inside the first interval of the new run
  const uint64_t arm = epoch_sample(new_image, 1);
  const uint64_t strobe = arm + 1000;
  h.write(reg::STB_CMP_LO, static_cast<uint32_t>(strobe));
  h.write(reg::STB_CMP_HI, static_cast<uint32_t>(strobe >> 32));
  h.write(reg::STB_CTRL, CMP_ARM);
  h.wait_until([&] { return h.samples() > epoch_sample(new_image, 4) + 64; }, 400000, "three new intervals");
  finish(h);

  h.write(reg::CTX_SEL, channel);
  h.check(h.read(reg::CTX_CARR_FREQ) == new_image.carr_freq, "context frequency is not the new image's");
  h.check(h.read(reg::CTX_CODE_RATE) == new_image.code_rate, "context code rate is not the new image's");

  // Records: the old run ends with LAST, the new one starts clean
  std::vector<int8_t> vi;
  std::vector<int8_t> vq;
  std::vector<uint8_t> small;
  requantize(recorded, conditioning, vi, vq, small);
  const auto dumps = channel_dumps(h, channel);
  std::vector<csl::Record> fresh;
  bool ended = false;
  for (const auto &record : dumps) {
    const uint64_t boundary = le64(record.bytes + 8);
    if (record_generation(record) == old_generation && !ended) {
      if (record_flag(record, kFlagLast)) {
        ended = true;
        h.check(boundary == last_boundary, "LAST dump at %llu, the stop's boundary is %llu",
                static_cast<unsigned long long>(boundary), static_cast<unsigned long long>(last_boundary));
      }
      continue;
    }
    h.check(record_generation(record) == new_generation, "dump at %llu after the LAST carries generation %d",
            static_cast<unsigned long long>(boundary), record_generation(record));
    fresh.push_back(record);
  }
  h.check(ended, "no LAST dump from the old run");
  h.check(fresh.size() >= 3, "%zu dumps from the new run", fresh.size());
  for (size_t n = 0; n < fresh.size(); ++n) {
    const csl::Record &record = fresh[n];
    const bool flags_clean = record_flag(record, kFlagFirst) == (n == 0) && !record_flag(record, kFlagLast) &&
                             !record_flag(record, kFlagSat) && !record_flag(record, kFlagFreqCommit) &&
                             !record_flag(record, kFlagVersion);
    h.check(flags_clean, "new run dump %zu: flags 0x%02x", n, record.bytes[2]);
    h.check(le64(record.bytes + 8) == epoch_sample(new_image, n + 2), "new run dump %zu at %llu, epoch at %llu", n,
            static_cast<unsigned long long>(le64(record.bytes + 8)),
            static_cast<unsigned long long>(epoch_sample(new_image, n + 2)));
  }
  const auto intervals = prompt_intervals(new_image, signal.parts[1].chips, vi, vq, recorded.i.size());
  compare_prompt(h, fresh, intervals, channel, "restart");

  // Measurement at the strobe against the NCO arithmetic of the new image alone
  int seen = 0;
  for (const auto &record : h.meas.seen) {
    if (record_channel(record) != channel) continue;
    ++seen;
    const uint64_t steps = strobe - 16 * new_image.start_block;
    const __int128 phi = static_cast<__int128>(new_image.carr_phase) +
                         static_cast<__int128>(steps) * static_cast<int32_t>(new_image.carr_freq);
    const uint64_t cycles = static_cast<uint64_t>(phi >> 32) & ((uint64_t(1) << 40) - 1);
    const unsigned __int128 span = static_cast<unsigned __int128>(new_image.code_len) << 32;
    const unsigned __int128 a0 = (static_cast<unsigned __int128>(new_image.code_chip) << 32) | new_image.code_frac;
    const unsigned __int128 position = (a0 + static_cast<unsigned __int128>(steps) * new_image.code_rate) % span;
    uint64_t got_cycles = 0;
    for (int b = 4; b >= 0; --b) got_cycles = got_cycles << 8 | record.bytes[40 + b];
    h.check(le64(record.bytes + 8) == strobe, "strobe sample %llu",
            static_cast<unsigned long long>(le64(record.bytes + 8)));
    h.check((record.bytes[2] & 3) == new_generation && ((record.bytes[2] >> 2) & 7) == STATE_RUNNING,
            "measurement flags 0x%02x", record.bytes[2]);
    h.check(le32(record.bytes + 16) == static_cast<uint32_t>(position) &&
                le32(record.bytes + 20) == static_cast<uint32_t>(position >> 32) && le32(record.bytes + 24) == 0,
            "measurement code 0x%08x chip %u epoch %u, expected 0x%08x chip %u epoch 0", le32(record.bytes + 16),
            le32(record.bytes + 20), le32(record.bytes + 24), static_cast<uint32_t>(position),
            static_cast<uint32_t>(position >> 32));
    h.check(le32(record.bytes + 28) == new_image.code_rate && le32(record.bytes + 36) == new_image.carr_freq,
            "measurement rate 0x%08x frequency 0x%08x", le32(record.bytes + 28), le32(record.bytes + 36));
    h.check(le32(record.bytes + 32) == static_cast<uint32_t>(phi) && got_cycles == cycles,
            "measurement phase 0x%08x cycles 0x%010llx, from the start image 0x%08x 0x%010llx",
            le32(record.bytes + 32), static_cast<unsigned long long>(got_cycles), static_cast<uint32_t>(phi),
            static_cast<unsigned long long>(cycles));
  }
  h.check(seen == 1, "%d measurement records of channel %d", seen, channel);
}

// Rate 0 by commit leaves a channel running without boundaries until an abort
CSL_TEST(abort_running_rate0, 1500000) {
  bring_up_quiet(h);
  const Conditioning conditioning = read_conditioning(h);
  Composite signal(h.options.seed ^ 0xAB0Dull, 2.0);
  signal.add(satellite_at(12, kFastRate, 800.0, 0, 0x3A5000000ull, 1.0, 0x0C0FFEE0));
  Recorder recorded;
  recorded.inner = signal.source();
  recorded.attach(h);
  h.set_input(true);

  const int channel = 22;
  Image image = ca_image(12, signal.parts[0], block_ahead(h, 20));
  image.interval = 2;
  start_channel(h, channel, image);
  wait_state(h, channel, STATE_RUNNING, 200000);
  const int old_generation = status_generation(channel_status(h, channel));

  // Rate 0 committed just after a boundary, so it applies after the next one
  uint64_t boundary_epoch = 3;
  while (epoch_sample(image, boundary_epoch) < h.samples() + 200) boundary_epoch += 2;
  h.wait_until([&] { return h.samples() >= epoch_sample(image, boundary_epoch) + 200; }, 100000, "a boundary");
  h.write(reg::ST_CODE_RATE, 0);
  h.write(reg::ST_MASK, 1u << 1);
  h.check(h.command(channel, OP_COMMIT) == RESULT_ACCEPTED, "rate-0 commit refused");
  const uint64_t frozen = epoch_sample(image, boundary_epoch + 2);
  h.check(h.samples() + 16 < frozen, "the commit did not land before the next boundary");

  h.wait_until([&] { return h.samples() > frozen + 3 * 2 * 2728; }, 400000, "three intervals with rate 0");
  uint32_t status = channel_status(h, channel);
  h.check(status_state(status) == STATE_RUNNING, "CH_STATUS 0x%08x: a rate-0 channel left running", status);
  h.check(h.command(channel, OP_ABORT) == RESULT_ACCEPTED, "abort refused");
  h.run(400);
  status = channel_status(h, channel);
  h.check(status_state(status) == STATE_STOPPED && ((status >> 9) & 1) == 0,
          "CH_STATUS 0x%08x 400 cycles after the abort", status);

  // Start again on the same channel
  Image again = ca_image(12, signal.parts[0], block_ahead(h, 8));
  again.interval = 1;
  h.stage(again, true);
  h.check(h.command(channel, OP_START) == RESULT_ACCEPTED, "start after the abort refused");
  const int new_generation = (old_generation + 1) & 3;
  h.check(status_generation(channel_status(h, channel)) == new_generation, "generation did not move on");
  h.wait_until([&] { return h.samples() > epoch_sample(again, 4) + 64; }, 400000, "three new intervals");
  finish(h);

  std::vector<int8_t> vi;
  std::vector<int8_t> vq;
  std::vector<uint8_t> small;
  requantize(recorded, conditioning, vi, vq, small);
  std::vector<csl::Record> old_run;
  std::vector<csl::Record> new_run;
  for (const auto &record : channel_dumps(h, channel)) {
    (record_generation(record) == old_generation ? old_run : new_run).push_back(record);
  }
  h.check(!old_run.empty() && le64(old_run.back().bytes + 8) == frozen,
          "last dump before the abort at %llu, the last boundary with a rate is %llu",
          old_run.empty() ? 0ull : static_cast<unsigned long long>(le64(old_run.back().bytes + 8)),
          static_cast<unsigned long long>(frozen));
  for (const auto &record : old_run) {
    h.check(!record_flag(record, kFlagLast), "the abort made a LAST dump");
  }
  compare_prompt(h, old_run, prompt_intervals(image, signal.parts[0].chips, vi, vq, frozen + 1), channel,
                 "before the abort");

  h.check(new_run.size() >= 3, "%zu dumps after the restart", new_run.size());
  for (size_t n = 0; n < new_run.size(); ++n) {
    h.check(record_generation(new_run[n]) == new_generation, "restart dump %zu generation %d", n,
            record_generation(new_run[n]));
    h.check(record_flag(new_run[n], kFlagFirst) == (n == 0), "restart dump %zu flags 0x%02x", n, new_run[n].bytes[2]);
  }
  compare_prompt(h, new_run, prompt_intervals(again, signal.parts[0].chips, vi, vq, recorded.i.size()), channel,
                 "after the restart");
}

namespace {

struct RamRun {
  std::vector<csl::Record> dumps;
  std::vector<csl::Record> meas;
  uint32_t snapshot[9]{};
};

// Two channels from start to a few dumps, with a strobe, from a given harness
void ram_scenario(Harness &x, RamRun &out) {
  bring_up_quiet(x);
  Composite signal(x.options.seed ^ 0x4A11ull, 2.0);
  signal.add(satellite_at(3, kFastRate, -600.0, 0, 0x3F0000000ull, 1.0, 0x01234567));
  x.source = signal.source();

  // Snapshot of a never-started channel, which shows the context RAM's start contents
  x.write(reg::CTX_SEL, 60);
  for (int word = 0; word < 9; ++word) {
    auto txn = std::make_shared<AxilTxn>();
    txn->addr = static_cast<uint16_t>(reg::CTX_CARR_PHASE + 4 * word);
    txn->check_model = false;
    x.access(txn);
    out.snapshot[word] = txn->rdata;
  }

  Image first = ca_image(3, signal.parts[0], 6);
  first.interval = 1;
  start_channel(x, 4, first);
  Image second = first;
  second.interval = 2 | (1u << 12);
  second.carr_freq += freq_word(150.0);
  start_channel(x, 5, second);
  x.set_input(true);

  const uint64_t strobe = epoch_sample(first, 2) + 777;
  x.write(reg::STB_CMP_LO, static_cast<uint32_t>(strobe));
  x.write(reg::STB_CMP_HI, 0);
  x.write(reg::STB_CTRL, CMP_ARM);
  x.wait_until([&] { return x.samples() > epoch_sample(first, 5) + 64; }, 300000, "four intervals");
  finish(x);
  out.dumps = x.dump.seen;
  out.meas = x.meas.seen;
}

uint64_t ram_seed_of(const Options &options) {
  for (const auto &arg : options.plusargs) {
    if (arg.rfind("+csl_ram_seed=", 0) == 0) return std::stoull(arg.substr(14));
  }
  return (options.seed % 0x7FFFFFFF) + 1;
}

}  // namespace

// The same scenario from two RAM start states gives the same records
CSL_TEST(random_ram_start, 800000) {
  const uint64_t first_seed = ram_seed_of(h.options);
  const uint64_t second_seed = (first_seed + 1000003) % 0x7FFFFFFF + 1;
  RamRun a;
  RamRun b;
  ram_scenario(h, a);

  Options other = h.options;
  other.plusargs.erase(std::remove_if(other.plusargs.begin(), other.plusargs.end(),
                                      [](const std::string &arg) { return arg.rfind("+csl_ram_seed=", 0) == 0; }),
                       other.plusargs.end());
  other.plusargs.push_back("+csl_ram_seed=" + std::to_string(second_seed));
  {
    // The second model takes over the thread's current context, so it is handed back to h afterwards
    auto second = std::make_unique<Harness>(other);
    second->budget = h.budget;
    try {
      ram_scenario(*second, b);
    } catch (const TestAbort &abort) {
      h.fail("second RAM seed run stopped: %s", abort.why.c_str());
    }
    h.check(second->errors() == 0, "second RAM seed run had %d errors", second->errors());
    second.reset();
    Verilated::threadContextp(h.dut()->contextp());
  }

  h.note("RAM seeds %llu and %llu", static_cast<unsigned long long>(first_seed),
         static_cast<unsigned long long>(second_seed));
  bool snapshot_differs = false;
  for (int word = 0; word < 9; ++word) snapshot_differs |= a.snapshot[word] != b.snapshot[word];
  h.note("never-started channel 60 snapshot %s between the seeds (phase 0x%08x / 0x%08x)",
         snapshot_differs ? "differs" : "is the same", a.snapshot[0], b.snapshot[0]);

  h.check(a.dumps.size() >= 4, "only %zu dumps in the first run", a.dumps.size());
  h.check(a.meas.size() == kChannels, "%zu measurement records in the first run", a.meas.size());
  h.check(a.dumps.size() == b.dumps.size() && a.meas.size() == b.meas.size(),
          "record counts differ between RAM seeds: dumps %zu / %zu, measurements %zu / %zu", a.dumps.size(),
          b.dumps.size(), a.meas.size(), b.meas.size());
  auto same = [&](const std::vector<csl::Record> &x, const std::vector<csl::Record> &y, const char *kind) {
    for (size_t n = 0; n < std::min(x.size(), y.size()); ++n) {
      if (!h.check(std::equal(x[n].bytes, x[n].bytes + 64, y[n].bytes), "%s record %zu differs between RAM seeds",
                   kind, n)) {
        return;
      }
    }
  };
  same(a.dumps, b.dumps, "dump");
  same(a.meas, b.meas, "measurement");
}

}  // namespace csl_tb
