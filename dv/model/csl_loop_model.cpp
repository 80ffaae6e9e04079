// Reference model of the loop unit
#include "csl_loop_model.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>

namespace csl {

namespace {

constexpr int kSumBits = 24;
constexpr int64_t kAmplitudeMax = (int64_t(1) << 23) - 1;
constexpr int64_t kRateLimit = 0x60000000;

int64_t sign_extend(uint64_t value, int bits) {
  const uint64_t sign = uint64_t(1) << (bits - 1);
  value &= (sign << 1) - 1;
  return int64_t(value ^ sign) - int64_t(sign);
}

int32_t s32(int64_t value) { return int32_t(uint32_t(uint64_t(value))); }
int16_t s16(int64_t value) { return int16_t(uint16_t(uint64_t(value))); }

// Arithmetic shift right of a signed value (floor)
int64_t asr(int64_t value, int shift) { return value >> shift; }

// Coefficient term T(e, c) = (e * m) << s, wrapping at 64 bits
uint64_t term(int64_t error, uint16_t coefficient) {
  const uint64_t mantissa = coefficient & 0x3FF;
  const int shift = coefficient >> 10;
  return (uint64_t(error) * mantissa) << shift;
}

// Bits 63:32 of a 64-bit sum plus 2^31
uint32_t round_high(uint64_t value) { return uint32_t((value + (uint64_t(1) << 31)) >> 32); }

// log2 in 2^-8 units from the leading one and the six bits below it
int64_t lg(uint64_t z) {
  static const std::array<int64_t, 64> kLog = [] {
    std::array<int64_t, 64> table{};
    for (int j = 0; j < 64; ++j) table[size_t(j)] = std::lround(256.0 * std::log2(1.0 + j / 64.0));
    return table;
  }();
  int k = 63;
  while (k > 0 && !((z >> k) & 1)) --k;
  const uint64_t j = k >= 6 ? (z >> (k - 6)) & 63 : (z << (6 - k)) & 63;
  return 256 * int64_t(k) + kLog[size_t(j)];
}

}  // namespace

bool LoopUpdate::operator==(const LoopUpdate &o) const {
  return target_block == o.target_block && generation == o.generation &&
         setup_version == o.setup_version && carr_freq_valid == o.carr_freq_valid &&
         code_rate_valid == o.code_rate_valid && cycle_step_valid == o.cycle_step_valid &&
         status_valid == o.status_valid && carr_freq == o.carr_freq && code_rate == o.code_rate &&
         cycle_step == o.cycle_step && phase_step == o.phase_step &&
         status.cn0 == o.status.cn0 && status.flags == o.status.flags &&
         status.residual_phase == o.status.residual_phase &&
         status.residual_rate == o.status.residual_rate;
}

// Marker layout in the 288 bits of sums: loop words from bit 0, then the
// sync word, the mask and two pad bits
void encode_marker(DumpEntry &entry, const Marker &marker) {
  std::array<uint64_t, 5> bits{};
  auto put = [&](int lsb, int width, uint64_t value) {
    for (int b = 0; b < width; ++b) {
      if ((value >> b) & 1) bits[size_t((lsb + b) / 64)] |= uint64_t(1) << ((lsb + b) % 64);
    }
  };
  for (int w = 0; w < kLoopWords; ++w) put(32 * w, 32, marker.loop_cfg[size_t(w)]);
  put(256, 16, marker.sync_cfg);
  put(272, kLoopFields, marker.mask);
  auto get = [&](int lsb, int width) {
    uint64_t value = 0;
    for (int b = 0; b < width; ++b) {
      value |= ((bits[size_t((lsb + b) / 64)] >> ((lsb + b) % 64)) & 1) << b;
    }
    return value;
  };
  for (int c = 0; c < kLoopCorrelators; ++c) {
    entry.sums[size_t(c)].q = int32_t(sign_extend(get(48 * c, kSumBits), kSumBits));
    entry.sums[size_t(c)].i = int32_t(sign_extend(get(48 * c + 24, kSumBits), kSumBits));
  }
}

Marker decode_marker(const DumpEntry &entry) {
  std::array<uint64_t, 5> bits{};
  auto put = [&](int lsb, int width, uint64_t value) {
    for (int b = 0; b < width; ++b) {
      if ((value >> b) & 1) bits[size_t((lsb + b) / 64)] |= uint64_t(1) << ((lsb + b) % 64);
    }
  };
  for (int c = 0; c < kLoopCorrelators; ++c) {
    put(48 * c, kSumBits, uint32_t(entry.sums[size_t(c)].q));
    put(48 * c + 24, kSumBits, uint32_t(entry.sums[size_t(c)].i));
  }
  auto get = [&](int lsb, int width) {
    uint64_t value = 0;
    for (int b = 0; b < width; ++b) {
      value |= ((bits[size_t((lsb + b) / 64)] >> ((lsb + b) % 64)) & 1) << b;
    }
    return value;
  };
  Marker marker;
  for (int w = 0; w < kLoopWords; ++w) marker.loop_cfg[size_t(w)] = uint32_t(get(32 * w, 32));
  marker.sync_cfg = uint16_t(get(256, 16));
  marker.mask = uint16_t(get(272, kLoopFields));
  return marker;
}

LoopSetup decode_loop_setup(const std::array<uint32_t, kLoopWords> &w) {
  LoopSetup e;
  e.carr_en = w[0] & 1;
  e.code_en = (w[0] >> 1) & 1;
  e.third = (w[0] >> 2) & 1;
  e.fll_en = (w[0] >> 3) & 1;
  e.carr_disc = uint8_t((w[0] >> 4) & 3);
  e.carr_data = (w[0] >> 6) & 1;
  e.fll_data = (w[0] >> 7) & 1;
  e.dll_wide = (w[0] >> 8) & 1;
  e.pcpc = (w[0] >> 9) & 1;
  e.aid_en = (w[0] >> 10) & 1;
  e.cn0_log2 = uint8_t((w[0] >> 12) & 15);
  e.pli_shift = uint8_t((w[0] >> 16) & 15);
  e.lock_thr = uint8_t((w[0] >> 20) & 63);
  e.jump_thr = uint8_t((w[0] >> 26) & 63);
  e.kp = uint16_t(w[1]);
  e.kf = uint16_t(w[1] >> 16);
  e.ka = uint16_t(w[2]);
  e.kff = uint16_t(w[2] >> 16);
  e.kfa = uint16_t(w[3]);
  e.kdp = uint16_t(w[3] >> 16);
  e.kdi = uint16_t(w[4]);
  e.cn0_offset = int16_t(uint16_t(w[4] >> 16));
  e.ratio = w[5] & 0xFFFFFF;
  e.h2_shift = uint8_t((w[5] >> 24) & 15);
  e.k1 = uint16_t(w[6]);
  e.k2 = uint16_t(w[6] >> 16);
  return e;
}

// Discriminators

namespace {

constexpr uint32_t kCordicAngle[20] = {
    536870912, 316933406, 167458907, 85004756, 42667331, 21354465, 10679838,
    5340245,   2670163,   1335087,   667544,   333772,   166886,   83443,
    41722,     20861,     10430,     5215,     2608,     1304};
constexpr int64_t kGainInverse = 39797;

int bitlen(uint64_t value) {
  int bits = 0;
  while (value) {
    ++bits;
    value >>= 1;
  }
  return bits;
}

struct Normalised {
  int64_t x = 0, y = 0;
  int shift = 0;
  bool zero = false;
};

Normalised normalise(int32_t u, int32_t v) {
  Normalised n;
  const uint32_t mu = uint32_t(u < 0 ? -int64_t(u) : int64_t(u));
  const uint32_t mv = uint32_t(v < 0 ? -int64_t(v) : int64_t(v));
  const int b = bitlen(mu | mv);
  n.zero = b == 0;
  n.shift = 28 - b;
  if (b <= 28) {
    n.x = int64_t(u) * (int64_t(1) << n.shift);
    n.y = int64_t(v) * (int64_t(1) << n.shift);
  } else {
    n.x = int64_t(u) >> (b - 28);
    n.y = int64_t(v) >> (b - 28);
  }
  return n;
}

void cordic(int64_t &x, int64_t &y, uint32_t &z, bool vectoring) {
  for (int i = 0; i < 20; ++i) {
    const bool d = vectoring ? y >= 0 : int32_t(z) < 0;
    const int64_t dx = y >> i, dy = x >> i;
    if (d) {
      x += dx;
      y -= dy;
      z += kCordicAngle[i];
    } else {
      x -= dx;
      y += dy;
      z -= kCordicAngle[i];
    }
  }
}

int16_t round16(uint32_t z) { return int16_t(uint16_t((z >> 16) + ((z >> 15) & 1))); }
int16_t fold(int16_t p) { return int16_t(((int32_t(p) + (1 << 14)) & 0x7FFF) - (1 << 14)); }

uint32_t divide(uint64_t n, uint64_t d) {
  if (d == 0) return 0;
  const int k = std::max(0, bitlen(d) - 24);
  return uint32_t(((n >> k) << 16) / (d >> k));
}

uint64_t power(const LoopSum &sum) {
  return uint64_t(int64_t(sum.i) * sum.i) + uint64_t(int64_t(sum.q) * sum.q);
}

int32_t compensate(int64_t value, int shift) {
  const int64_t w = (value * kGainInverse) >> (9 + shift - 1);
  return int32_t((w + 1) >> 1);
}

}  // namespace

DiscAnswer discriminate(const DiscRequest &r) {
  DiscAnswer out;
  const LoopSum &prompt = r.sums[r.carr_data ? 5 : 2];
  const uint32_t angle = uint32_t(0) - r.rotate;

  // Rotation of the selected prompt
  const Normalised cur = normalise(prompt.i, prompt.q);
  int64_t xr = cur.x, yr = cur.y;
  {
    const uint32_t q = ((angle >> 30) + ((angle >> 29) & 1)) & 3;
    uint32_t z = uint32_t(sign_extend(angle & 0x3FFFFFFF, 30));
    const int64_t x0 = xr, y0 = yr;
    if (q == 1) {
      xr = -y0;
      yr = x0;
    } else if (q == 2) {
      xr = -x0;
      yr = -y0;
    } else if (q == 3) {
      xr = y0;
      yr = -x0;
    }
    cordic(xr, yr, z, false);
  }

  // Angles of the rotated and the previous prompt
  uint32_t zc = angle;
  {
    int64_t x = cur.x, y = cur.y;
    if (x < 0) {
      x = -x;
      y = -y;
      zc += 0x80000000u;
    }
    cordic(x, y, zc, true);
  }
  const Normalised prev = normalise(r.prev_i, r.prev_q);
  uint32_t zp = 0;
  {
    int64_t x = prev.x, y = prev.y;
    if (x < 0) {
      x = -x;
      y = -y;
      zp = 0x80000000u;
    }
    cordic(x, y, zp, true);
  }

  // Carrier
  if (!cur.zero) {
    if (r.carr_disc == kCarrDiscCostas) {
      out.phase_err = fold(round16(zc));
    } else if (r.carr_disc == kCarrDiscNbdpd) {
      const uint64_t a = uint64_t(xr < 0 ? -xr : xr), b = uint64_t(yr < 0 ? -yr : yr);
      const uint64_t n = xr >= 0 ? b : 2 * a + b;
      const uint32_t q = divide(n, 2 * (a + b));
      const int32_t t = int32_t((q + 1) >> 1);
      out.phase_err = int16_t(uint16_t(yr >= 0 ? t : -t));
    } else {
      out.phase_err = round16(zc);
    }
    out.prompt_i = compensate(xr, cur.shift);
    out.prompt_q = compensate(yr, cur.shift);
  }

  // FLL
  if (r.prev_valid && !prev.zero && !cur.zero) {
    const int16_t f = round16(zc - zp);
    out.freq_err = r.fll_data ? fold(f) : f;
  }

  // Powers, DLL and BOC check
  out.prompt_power = power(prompt) >> 16;
  const uint64_t e = power(r.sums[r.dll_wide ? 0 : 1]);
  const uint64_t l = power(r.sums[r.dll_wide ? 4 : 3]);
  const int k = std::max(0, bitlen(e | l) - 23);
  const uint64_t e1 = e >> k, l1 = l >> k;
  const uint64_t d = e1 + l1;
  if (d != 0) {
    const uint32_t q = divide(e1 >= l1 ? e1 - l1 : l1 - e1, d);
    const int32_t t = std::min<int32_t>(int32_t((q + 1) >> 1), 32767);
    out.code_err = int16_t(e1 >= l1 ? t : -t);
  }
  const uint64_t p_prompt = power(r.sums[2]);
  out.boc_false_lock = power(r.sums[0]) > p_prompt || power(r.sums[4]) > p_prompt;
  return out;
}

LoopModel::LoopModel() { reset(); }

void LoopModel::reset() { channels_ = {}; }

void LoopModel::restart_windows(State &s) {
  s.cn0 = 0;
  s.cn0_valid = false;
  s.win_count = 0;
  s.sum_i = 0;
  s.sum_q = 0;
  s.sum_p = 0;
  s.pli = 0x7FFF;
  s.locked = false;
  s.prev_valid = false;
}

LoopResult LoopModel::process(const DumpEntry &dump, const SyncInfo &sync) {
  LoopResult result;
  State &s = channels_[dump.channel % kLoopChannels];

  // Markers
  if (dump.start_marker) {
    const Marker marker = decode_marker(dump);
    s = State{};
    s.valid = true;
    s.generation = dump.generation;
    s.buffer[0] = marker.loop_cfg;
    s.v = uint64_t(dump.carr_freq) << 32;
    s.vc = uint64_t(dump.code_rate) << 32;
    s.f_ref = dump.carr_freq;
    s.r_ref = dump.code_rate;
    s.epochs = dump.interval_epochs;
    s.one_bit = dump.one_bit;
    s.pcpc_on = decode_loop_setup(s.buffer[0]).pcpc;
    return result;
  }
  if (dump.apply_marker) {
    if (!s.valid || s.generation != dump.generation) return result;
    const Marker marker = decode_marker(dump);
    s.buffer[dump.setup_version ? 1 : 0] = marker.loop_cfg;
    if (marker.mask & ((1u << 3) | (1u << 4))) restart_windows(s);
    if (marker.mask & (1u << 1)) s.r_ref = dump.code_rate;
    return result;
  }
  if (!s.valid || s.generation != dump.generation) return result;

  const LoopSetup e = decode_loop_setup(s.buffer[dump.setup_version ? 1 : 0]);
  const int32_t f_dump = int32_t(dump.carr_freq);

  // Window restart on a new interval length or input mode
  if (dump.interval_epochs != s.epochs || dump.one_bit != s.one_bit) {
    restart_windows(s);
    s.epochs = dump.interval_epochs;
    s.one_bit = dump.one_bit;
  }

  // Carrier mode
  const bool pcpc = e.pcpc;
  const bool entry = pcpc && !s.pcpc_on;
  const bool exit = !pcpc && s.pcpc_on;
  const uint64_t target = (dump.boundary >> 4) + kUpdateLatencyBlocks;
  if (entry) {
    s.theta = 0;
    s.omega = 0;
    s.g = 0;
    s.raw_valid = false;
    s.step_valid = false;
    s.a = 0;
    s.v = uint64_t(dump.carr_freq) << 32;

    // The residual outside PCPC was 0, so the entry's cycle count continues from it
    s.res_phase = 0;
    s.res_rate = 0;
    s.res_target = target;
    s.res_valid = true;
  }

  // History across a dropped dump
  if (dump.gap) {
    s.prev_valid = false;
    s.raw_valid = false;
    s.step_valid = false;
    s.bound_valid = false;
  }
  const bool prev_valid = s.prev_valid;

  // Discriminators
  DiscRequest request;
  request.sums = dump.sums;
  request.prev_i = s.prev_i;
  request.prev_q = s.prev_q;
  request.prev_valid = s.prev_valid;
  request.rotate = ((pcpc && !entry) || exit) ? s.theta : 0;
  request.carr_disc = e.carr_disc;
  request.carr_data = e.carr_data;
  request.fll_data = e.fll_data;
  request.dll_wide = e.dll_wide;
  const DiscAnswer d = discriminate(request);
  const int16_t e_p = d.phase_err;
  const int16_t e_f = e.fll_en ? d.freq_err : 0;
  const int16_t e_c = d.code_err;

  // Carrier loop
  uint32_t f_new = dump.carr_freq;
  bool carr_posted = false;
  LoopUpdate update;
  update.target_block = target;
  uint32_t residual_phase = 0, residual_rate = 0;

  if (pcpc) {
    // Interval length and its reciprocal
    const int64_t n = s.bound_valid ? int64_t(dump.boundary - s.bound_prev) : 0;
    const bool n_valid = s.bound_valid && n > (int64_t(1) << 15) && n < (int64_t(1) << 20);
    const int64_t recip = n_valid ? (int64_t(1) << 31) / n : 0;

    // Step correction of the previous update's carrier step
    uint32_t corr = 0;
    if (n_valid && s.step_valid) {
      const int64_t d_step = 2048 - int64_t(s.bound_prev % 16);
      const int64_t q = (n << 11) - (d_step << 12) + ((d_step * d_step * recip) >> 20);
      corr = uint32_t(uint64_t(asr(int64_t(int32_t(s.step)) * q, 12)));
    }

    // H1 to H4
    const uint32_t raw = s.theta + (uint32_t(uint16_t(e_p)) << 16);
    const int32_t dh1 = s.raw_valid ? s32(int64_t(raw) - int64_t(s.raw_prev) + int64_t(corr)) : 0;
    const int64_t diff = int64_t(dh1) - int64_t(int32_t(s.g));
    if (s.raw_valid) s.g = uint32_t(int32_t(s.g) + int32_t(asr(diff, e.h2_shift)));
    s.omega = uint32_t(s32(int64_t(int32_t(s.omega)) + asr(int64_t(term(e_p, e.k2)), 32)));
    s.theta = uint32_t(int64_t(s.theta) + int64_t(int32_t(s.omega)) + asr(int64_t(term(e_p, e.k1)), 32));
    s.raw_prev = raw;
    s.raw_valid = true;

    if (dump.freq_committed || !e.carr_en) {
      s.v = uint64_t(dump.carr_freq) << 32;
      s.a = 0;
      f_new = dump.carr_freq;
      if (dump.freq_committed) {
        s.f_ref = dump.carr_freq;
        s.vc = uint64_t(dump.code_rate) << 32;
      }
    } else {
      const int64_t estimate = asr(int32_t(s.g), 16);
      s.a += term(estimate, e.kfa);
      s.v += s.a + term(estimate, e.kff);
      f_new = round_high(s.v);
      carr_posted = true;
    }

    // Residual at the target block
    const int32_t rate = int32_t(asr(int64_t(int32_t(s.omega)) * recip, 31));
    const int64_t l = (n >> 1) - (16 * int64_t(target) - int64_t(dump.boundary));
    const uint32_t phase = uint32_t(int64_t(s.theta) - int64_t(rate) * l);
    int16_t cycle_step = 0;
    if (s.res_valid && target - s.res_target < (uint64_t(1) << 16)) {
      const int64_t x = int64_t(s.res_phase) + int64_t(int32_t(s.res_rate)) * 16 * int64_t(target - s.res_target);
      const int32_t delta = s32(int64_t(phase) - x);
      cycle_step = s16(asr(x + delta, 32));
    }
    update.cycle_step = cycle_step;
    update.cycle_step_valid = cycle_step != 0;
    update.phase_step = 0;
    residual_phase = phase;
    residual_rate = uint32_t(rate);
    s.res_phase = phase;
    s.res_rate = uint32_t(rate);
    s.res_target = target;
    s.res_valid = true;
  } else if (exit) {
    s.v = uint64_t(dump.carr_freq) << 32;
    s.a = 0;
    f_new = dump.carr_freq;
    carr_posted = e.carr_en;
    if (dump.freq_committed) {
      s.f_ref = dump.carr_freq;
      s.vc = uint64_t(dump.code_rate) << 32;
      carr_posted = false;
    }
    if (s.res_valid && target - s.res_target < (uint64_t(1) << 16)) {
      const int64_t x = int64_t(s.res_phase) + int64_t(int32_t(s.res_rate)) * 16 * int64_t(target - s.res_target);
      update.phase_step = uint32_t(uint64_t(x));
      update.cycle_step = s16(asr(x, 32));
      update.cycle_step_valid = true;
    }
    s.res_valid = false;
  } else if (dump.freq_committed || !e.carr_en) {
    s.v = uint64_t(dump.carr_freq) << 32;
    s.a = 0;
    f_new = dump.carr_freq;
    if (dump.freq_committed) {
      s.f_ref = dump.carr_freq;
      s.vc = uint64_t(dump.code_rate) << 32;
    }
  } else {
    if (e.third) {
      s.a += term(e_p, e.ka) + term(e_f, e.kfa);
      s.v += s.a + term(e_p, e.kf) + term(e_f, e.kff);
    } else {
      s.a = 0;
      s.v += term(e_p, e.kf) + term(e_f, e.kff);
    }
    f_new = round_high(s.v + term(e_p, e.kp));
    carr_posted = true;
  }

  // Code loop
  uint32_t r_new = dump.code_rate;
  bool code_posted = false;
  if (dump.freq_committed || !e.code_en) {
    s.vc = uint64_t(dump.code_rate) << 32;
    s.f_ref = f_new;
  } else {
    s.vc += term(e_c, e.kdi);
    const int64_t aid =
        e.aid_en ? asr(int64_t(e.ratio) * int64_t(s32(int64_t(f_new) - int64_t(s.f_ref))), 28) : 0;
    const int64_t base = asr(int64_t(s.vc + term(e_c, e.kdp) + (uint64_t(1) << 31)), 32);
    const int64_t r_max = std::min(int64_t(s.r_ref) + int64_t(s.r_ref >> 4), kRateLimit);
    r_new = uint32_t(std::min(std::max(base + aid, int64_t(0)), r_max));
    code_posted = true;
  }

  // C/N0
  {
    const int64_t pi = d.prompt_i, pq = d.prompt_q;
    const int64_t w = pi < 0 ? -pq : pq;
    const int64_t u = std::min<int64_t>(std::llabs(pi) >> 7, kAmplitudeMax);
    const int64_t v = std::min(std::max(asr(w, 7), -kAmplitudeMax), kAmplitudeMax);
    s.sum_i += u;
    s.sum_q += v;
    s.sum_p = (s.sum_p + d.prompt_power) & ((uint64_t(1) << 40) - 1);
    s.win_count += 1;
    const uint8_t log2k = std::min<uint8_t>(std::max<uint8_t>(e.cn0_log2, 1), 8);
    // A commit that lowered CN0_LOG2 below the open count ends the window
    // without an estimate, because its sums cover more than K dumps
    if (s.win_count > (1u << log2k)) {
      s.win_count = 0;
      s.sum_i = 0;
      s.sum_q = 0;
      s.sum_p = 0;
    } else if (s.win_count == (1u << log2k)) {
      const unsigned __int128 nb128 =
          (unsigned __int128)(s.sum_i * s.sum_i) + (unsigned __int128)(s.sum_q * s.sum_q);
      const int64_t nb = int64_t(uint64_t(nb128 >> 16));
      const int64_t wb = int64_t(s.sum_p);
      const int64_t x = nb - wb;
      const int64_t y = (wb << log2k) - nb;
      if (x <= 0) {
        s.cn0 = 0;
      } else if (y <= 0) {
        s.cn0 = 0xFFFF;
      } else {
        const int64_t value = asr((lg(uint64_t(x)) - lg(uint64_t(y))) * 12330, 12) + e.cn0_offset;
        s.cn0 = uint16_t(std::min<int64_t>(std::max<int64_t>(value, 0), 0xFFFF));
      }
      s.cn0_valid = true;
      s.win_count = 0;
      s.sum_i = 0;
      s.sum_q = 0;
      s.sum_p = 0;
    }
  }

  // Lock indicator and slips
  const bool was = s.locked;
  const int32_t magnitude = std::min<int32_t>(std::abs(int32_t(e_p)), 0x7FFF);
  s.pli = uint16_t(int32_t(s.pli) + int32_t(asr(int64_t(magnitude) - int64_t(s.pli), e.pli_shift)));
  s.locked = s.pli < (uint32_t(e.lock_thr) << 7);
  const bool jump = was && prev_valid && e.jump_thr != 0 &&
                    std::abs(int32_t(s16(int32_t(e_p) - int32_t(s.e_prev)))) > (int32_t(e.jump_thr) << 9);
  const bool half = was && e.carr_disc == kCarrDiscAtan2 && std::abs(int32_t(e_p)) >= 0x4000;
  const bool lock_loss = was && !s.locked;
  if (jump || half) s.slips = uint8_t((s.slips + 1) & 15);

  uint16_t flags = 0;
  if (s.locked) flags |= loopflag::kLock;
  if (s.cn0_valid) flags |= loopflag::kCn0Valid;
  if (lock_loss) flags |= loopflag::kLockLoss;
  if (jump) flags |= loopflag::kPhaseJump;
  if (half) flags |= loopflag::kHalfCycle;
  if (d.boc_false_lock) flags |= loopflag::kBocFalseLock;
  if (pcpc) flags |= loopflag::kPcpc;
  if (e.carr_en || e.code_en) flags |= loopflag::kClosed;
  if (sync.bit_sync) flags |= 1u << 8;
  if (sync.sec_sync) flags |= 1u << 9;
  if (sync.sync_fail) flags |= 1u << 10;
  flags |= uint16_t(s.slips) << 12;

  // Update and record
  update.generation = dump.generation;
  update.setup_version = dump.setup_version;
  update.carr_freq_valid = carr_posted;
  update.carr_freq = carr_posted ? f_new : 0;
  update.code_rate_valid = code_posted;
  update.code_rate = code_posted ? r_new : 0;
  update.status_valid = true;
  update.status.cn0 = s.cn0;
  update.status.flags = flags;
  update.status.residual_phase = residual_phase;
  update.status.residual_rate = residual_rate;
  if (!update.cycle_step_valid) {
    update.cycle_step = 0;
    update.phase_step = 0;
  }
  result.phase_err = uint16_t(e_p);
  result.code_err = uint16_t(e_c);
  result.cn0 = s.cn0;
  result.flags = flags;
  result.has_update = !dump.last;
  if (result.has_update) result.update = update;

  // State for the next dump
  s.prev_i = d.prompt_i;
  s.prev_q = d.prompt_q;
  s.prev_valid = true;
  s.e_prev = e_p;
  s.bound_prev = dump.boundary;
  s.bound_valid = true;
  s.pcpc_on = pcpc;
  s.step = uint32_t(int64_t(f_new) - int64_t(f_dump));
  s.step_valid = carr_posted;
  return result;
}

}  // namespace csl
