// Self-tests of the loop unit model against the specification's examples and
// double-precision evaluation
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>

#include "csl_loop_model.h"

namespace {

int failures = 0;
int checks = 0;

void check(bool ok, const std::string &what) {
  ++checks;
  if (!ok) {
    ++failures;
    std::printf("FAIL %s\n", what.c_str());
  }
}

csl::DiscRequest prompt_request(int32_t i, int32_t q, uint8_t mode) {
  csl::DiscRequest r;
  r.sums[2] = {i, q};
  r.carr_disc = mode;
  return r;
}

// Corner outputs with rotate = 0
void test_corners() {
  struct Corner {
    int i, q;
    int atan2, costas, nbdpd;
  };
  const int a = 123456;
  const Corner corners[] = {
      {0, 0, 0, 0, 0},
      {a, 0, 0, 0, 0},
      {-a, 0, -32768, 0, -32768},
      {0, a, 16384, -16384, 16384},
      {0, -a, -16384, -16384, -16384},
      {a, a, 8192, 8192, 8192},
      {-a, a, 24576, -8192, 24576},
      {-a, -a, -24576, 8192, -24576},
      {a, -a, -8192, -8192, -8192},
  };
  for (const Corner &c : corners) {
    const int expected[3] = {c.atan2, c.costas, c.nbdpd};
    for (uint8_t mode = 0; mode < 3; ++mode) {
      const csl::DiscAnswer d = csl::discriminate(prompt_request(c.i, c.q, mode));
      check(d.phase_err == expected[mode],
            "corner (" + std::to_string(c.i) + ", " + std::to_string(c.q) + ") mode " +
                std::to_string(mode) + ": got " + std::to_string(d.phase_err) + ", expected " +
                std::to_string(expected[mode]));
    }
  }
}

// Random prompts, rotations and previous prompts against double precision
void test_random() {
  std::mt19937_64 random(7);
  const double cycle = 65536.0;
  int worst_phase = 0, worst_freq = 0, worst_code = 0, worst_prompt = 0;
  for (int n = 0; n < 20000; ++n) {
    const int scale = 1 << int(random() % 24);
    auto value = [&]() { return int32_t(int64_t(random() % (2 * uint64_t(scale))) - scale); };
    csl::DiscRequest r;
    for (auto &s : r.sums) s = {std::max(value(), -(1 << 23)), std::max(value(), -(1 << 23))};
    r.carr_data = random() & 1;
    r.fll_data = random() & 1;
    r.dll_wide = random() & 1;
    r.carr_disc = uint8_t(random() % 3);
    r.rotate = uint32_t(random());
    r.prev_valid = true;
    r.prev_i = int32_t(int64_t(random() % (1u << 31)) - (1 << 30));
    r.prev_q = int32_t(int64_t(random() % (1u << 31)) - (1 << 30));
    const csl::DiscAnswer d = csl::discriminate(r);

    const csl::LoopSum &p = r.sums[r.carr_data ? 5 : 2];
    if (p.i == 0 && p.q == 0) continue;
    const double turn = -double(r.rotate) / 4294967296.0 * 2 * M_PI;
    const double ri = p.i * std::cos(turn) - p.q * std::sin(turn);
    const double rq = p.i * std::sin(turn) + p.q * std::cos(turn);
    double phase = std::atan2(rq, ri) / (2 * M_PI);
    if (r.carr_disc == csl::kCarrDiscCostas) phase = std::atan(rq / ri) / (2 * M_PI);
    if (r.carr_disc == csl::kCarrDiscNbdpd) {
      phase = (rq >= 0 ? 0.25 : -0.25) * (1.0 - ri / (std::fabs(ri) + std::fabs(rq)));
    }
    auto distance = [&](double value, int16_t got, double period) {
      double diff = std::fmod(value * cycle - got, period * cycle);
      if (diff > period * cycle / 2) diff -= period * cycle;
      if (diff < -period * cycle / 2) diff += period * cycle;
      return std::fabs(diff);
    };
    const double phase_diff = distance(phase, d.phase_err, 1.0);
    worst_phase = std::max(worst_phase, int(std::ceil(phase_diff - 1e-9)));
    check(phase_diff <= 1.0, "phase_err within 1 LSB, mode " + std::to_string(r.carr_disc));

    const double freq = std::atan2(r.prev_i * rq - r.prev_q * ri, r.prev_i * ri + r.prev_q * rq) /
                        (2 * M_PI) * 128.0 / 128.0;
    const double freq_diff = r.fll_data ? distance(freq, d.freq_err, 0.5) : distance(freq, d.freq_err, 1.0);
    worst_freq = std::max(worst_freq, int(std::ceil(freq_diff - 1e-9)));
    check(freq_diff <= 1.0, "freq_err within 1 LSB");

    const double pi_expected = ri * 128.0, pq_expected = rq * 128.0;
    const double prompt_diff = std::max(std::fabs(pi_expected - d.prompt_i), std::fabs(pq_expected - d.prompt_q));
    const double allowed = 1.0 + std::hypot(pi_expected, pq_expected) * std::pow(2.0, -17);
    worst_prompt = std::max(worst_prompt, int(std::ceil(prompt_diff)));
    check(prompt_diff <= allowed, "rotated prompt within its accuracy");

    const auto &es = r.sums[r.dll_wide ? 0 : 1];
    const auto &ls = r.sums[r.dll_wide ? 4 : 3];
    const double e = double(es.i) * es.i + double(es.q) * es.q;
    const double l = double(ls.i) * ls.i + double(ls.q) * ls.q;
    if (e + l > 0) {
      const double code = std::min(32767.0, std::max(-32767.0, 32768.0 * (e - l) / (e + l)));
      const double code_diff = std::fabs(code - d.code_err);
      worst_code = std::max(worst_code, int(std::ceil(code_diff - 1e-9)));
      check(code_diff <= 1.5, "code_err within 1 LSB of its rounding");
    }
    const double power = double(p.i) * p.i + double(p.q) * p.q;
    check(d.prompt_power == uint64_t(power) >> 16, "prompt power exact");
  }
  std::printf("discriminators: worst phase %d, freq %d, code %d LSB, prompt %d\n", worst_phase,
              worst_freq, worst_code, worst_prompt);
}

void test_marker() {
  csl::Marker m;
  m.mask = 0x2ABC;
  m.sync_cfg = 0x8001;
  for (int w = 0; w < 8; ++w) m.loop_cfg[size_t(w)] = 0x80000001u * uint32_t(w + 1) ^ 0x5A5A5A5Au;
  csl::DumpEntry e;
  csl::encode_marker(e, m);
  const csl::Marker back = csl::decode_marker(e);
  check(back.mask == m.mask && back.sync_cfg == m.sync_cfg && back.loop_cfg == m.loop_cfg,
        "marker round trip");
  // Word 0 sits in the low 24 bits of the VE Q sum and the low byte of VE I
  check((uint32_t(e.sums[0].q) & 0xFFFFFF) == (m.loop_cfg[0] & 0xFFFFFF), "marker word 0 placement");
}

// One third-order dump worked by hand from the filter equations
void test_filter_step() {
  csl::LoopModel model;
  csl::DumpEntry start;
  start.start_marker = true;
  start.channel = 3;
  start.generation = 2;
  start.carr_freq = 0x00123456;
  start.code_rate = 0x06D1A1B3;
  csl::Marker m;
  m.loop_cfg[0] = 0x1 | 0x2 | 0x4 | (3u << 12) | (4u << 16) | (20u << 20);
  m.loop_cfg[1] = 0x4B57 | (0x2E80u << 16);
  m.loop_cfg[2] = 0x13B5;
  m.loop_cfg[3] = 0x2C00u << 16;
  m.loop_cfg[4] = 0x1000 | (0x1E00u << 16);
  csl::encode_marker(start, m);
  model.process(start, csl::SyncInfo{});

  csl::DumpEntry dump;
  dump.channel = 3;
  dump.generation = 2;
  dump.boundary = 160007;
  dump.carr_freq = start.carr_freq;
  dump.code_rate = start.code_rate;
  dump.sums[2] = {40000, 40000};
  dump.sums[1] = {30000, 0};
  dump.sums[3] = {10000, 0};
  const csl::LoopResult r = model.process(dump, csl::SyncInfo{});

  // e_p = 1/8 cycle = 8192
  const __int128 e = 8192;
  const __int128 a = (e * 949) << 4;
  const __int128 v = (__int128(start.carr_freq) << 32) + a + ((e * 640) << 11);
  const uint32_t f_new = uint32_t((v + ((e * 855) << 18) + (__int128(1) << 31)) >> 32);
  check(r.phase_err == 8192, "hand-worked phase error");
  check(r.has_update && r.update.carr_freq_valid && r.update.carr_freq == f_new,
        "hand-worked carrier word");
  check(r.update.target_block == 160007 / 16 + 128, "target block");
  // code_err: 2^15 (9e8 - 1e8) / 1e9 = 26214.4
  check(r.code_err == 26214, "hand-worked code error " + std::to_string(int16_t(r.code_err)));
  const int64_t vc = (int64_t(start.code_rate) << 32) + ((int64_t(26214) * 0) << 4);
  const int64_t r_new = (vc + (int64_t(26214) << 11) + (int64_t(1) << 31)) >> 32;
  check(r.update.code_rate_valid && r.update.code_rate == uint32_t(r_new), "hand-worked code rate");

  // A dump of another generation is not processed
  dump.generation = 1;
  const csl::LoopResult stale = model.process(dump, csl::SyncInfo{});
  check(!stale.has_update && stale.phase_err == 0 && stale.flags == 0, "stale generation ignored");
}

// C/N0 of synthetic prompt sums against the value they were made with
void test_cn0() {
  std::mt19937_64 random(11);
  std::normal_distribution<double> normal(0.0, 1.0);
  const double sigma = 2000.0;  // noise per component of a 1 ms sum
  for (double cn0 : {35.0, 45.0}) {
    csl::LoopModel model;
    csl::DumpEntry start;
    start.start_marker = true;
    csl::Marker m;
    m.loop_cfg[0] = (8u << 12);
    m.loop_cfg[4] = uint32_t(0x1E00) << 16;
    csl::encode_marker(start, m);
    model.process(start, csl::SyncInfo{});
    // Amplitude from C/N0 = A^2 / (2 sigma^2 T)
    const double amplitude = std::sqrt(std::pow(10.0, cn0 / 10.0) * 2 * sigma * sigma * 1e-3);
    double sum = 0;
    int windows = 0;
    for (int n = 0; n < 256 * 16; ++n) {
      csl::DumpEntry d;
      d.boundary = 38400 * uint64_t(n + 1);
      const double sign = (n / 20) % 2 ? -1.0 : 1.0;
      d.sums[2] = {int32_t(std::lround(sign * amplitude + sigma * normal(random))),
                   int32_t(std::lround(sigma * normal(random)))};
      const csl::LoopResult r = model.process(d, csl::SyncInfo{});
      if (n % 256 == 255) {
        sum += r.cn0 / 256.0;
        ++windows;
      }
    }
    const double mean = sum / windows;
    std::printf("C/N0 %.1f dB-Hz estimated as %.2f\n", cn0, mean);
    check(std::fabs(mean - cn0) < 1.0, "C/N0 estimate within 1 dB at " + std::to_string(cn0));
  }
}

csl::DumpEntry cn0_marker(bool apply, bool version, uint8_t cn0_log2) {
  csl::DumpEntry e;
  e.start_marker = !apply;
  e.apply_marker = apply;
  e.setup_version = version;
  csl::Marker m;
  m.mask = apply ? (1u << 5) : 0;
  m.loop_cfg[0] = uint32_t(cn0_log2) << 12;
  m.loop_cfg[4] = uint32_t(0x1E00) << 16;
  csl::encode_marker(e, m);
  return e;
}

csl::DumpEntry cn0_dump(int n, bool version) {
  csl::DumpEntry d;
  d.setup_version = version;
  d.boundary = 38400 * uint64_t(n + 1);
  d.sums[2] = {int32_t(20000 + 700 * (n % 5)), int32_t(1500 - 900 * (n % 3))};
  return d;
}

// CN0_LOG2 lowered below the open count: the window ends without an estimate
// at the dump that passes K, and the next K dumps give one
void test_cn0_lowered() {
  for (int first : {0, 8}) {
    csl::LoopModel model;
    model.process(cn0_marker(false, false, first ? 3 : 4), csl::SyncInfo{});
    int n = 0;
    csl::LoopResult r;
    for (; n < first; ++n) r = model.process(cn0_dump(n, false), csl::SyncInfo{});
    const uint16_t kept = r.cn0;
    const std::string name = first ? "after a completed window" : "in the first window";
    check(!first || (r.flags & csl::loopflag::kCn0Valid), "first window completed " + name);
    for (int i = 0; i < 5; ++i, ++n) r = model.process(cn0_dump(n, false), csl::SyncInfo{});
    check(model.state(0).win_count == 5, "count 5 before the apply " + name);

    model.process(cn0_marker(true, true, 1), csl::SyncInfo{});
    r = model.process(cn0_dump(n++, true), csl::SyncInfo{});
    check(model.state(0).win_count == 0, "window ended at the dump past K " + name);
    check(r.cn0 == kept && bool(r.flags & csl::loopflag::kCn0Valid) == bool(first),
          "CN0 and CN0_VALID kept at the dump past K " + name);
    r = model.process(cn0_dump(n++, true), csl::SyncInfo{});
    check(r.cn0 == kept && model.state(0).win_count == 1, "no estimate one dump later " + name);
    r = model.process(cn0_dump(n++, true), csl::SyncInfo{});

    // Reference: a channel started with K = 2 on the same two dumps
    csl::LoopModel fresh;
    fresh.process(cn0_marker(false, false, 1), csl::SyncInfo{});
    fresh.process(cn0_dump(n - 2, false), csl::SyncInfo{});
    const csl::LoopResult expected = fresh.process(cn0_dump(n - 1, false), csl::SyncInfo{});
    check((r.flags & csl::loopflag::kCn0Valid) && r.cn0 == expected.cn0 && r.cn0 != 0 &&
              r.cn0 != 0xFFFF,
          "estimate of the two dumps after the end " + name + ": got " + std::to_string(r.cn0) +
              ", expected " + std::to_string(expected.cn0));
  }
}

}  // namespace

int main() {
  test_corners();
  test_random();
  test_marker();
  test_filter_step();
  test_cn0();
  test_cn0_lowered();
  std::printf("%d checks, %d failed\n", checks, failures);
  return failures ? 1 : 0;
}
