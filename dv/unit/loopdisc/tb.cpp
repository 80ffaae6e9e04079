// Unit test of the discriminator datapath
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <vector>

#include "csl_coverage.h"
#include "Vcsl_loop_disc.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr int kLatency = 49;
constexpr int kTagBits = 16;
constexpr int32_t kSumMax = (1 << 23) - 1;
constexpr int32_t kSumMin = -(1 << 23);
constexpr double kPi = 3.14159265358979323846;

enum Corr { VERY_EARLY = 0, EARLY = 1, PROMPT = 2, LATE = 3, VERY_LATE = 4, DATA = 5 };
enum CarrDisc { ATAN2 = 0, COSTAS = 1, NBDPD = 2 };

struct Request {
  int32_t sum_i[6];
  int32_t sum_q[6];
  int32_t prev_i = 0;
  int32_t prev_q = 0;
  bool prev_valid = false;
  uint32_t rotate = 0;
  int carr_disc = ATAN2;
  bool carr_data = false;
  bool fll_data = false;
  bool dll_wide = false;
  uint32_t tag = 0;
};

struct Result {
  int16_t phase_err = 0;
  int16_t freq_err = 0;
  int16_t code_err = 0;
  bool boc_false_lock = false;
  int32_t prompt_i = 0;
  int32_t prompt_q = 0;
  uint32_t prompt_power = 0;
};

// ---------------------------------------------------------------------------
// Integer model of the arithmetic in the discriminator document

namespace exact {

const uint32_t kAngle[20] = {536870912, 316933406, 167458907, 85004756, 42667331,
                             21354465,  10679838,  5340245,   2670163,  1335087,
                             667544,    333772,    166886,    83443,    41722,
                             20861,     10430,     5215,      2608,     1304};
constexpr int64_t kGainInverse = 39797;

int bitlen(uint64_t value) {
  int length = 0;
  while (value) {
    length++;
    value >>= 1;
  }
  return length;
}

struct Norm {
  int32_t u;
  int32_t v;
  int shift;
  bool zero;
};

Norm normalise(int32_t u, int32_t v) {
  uint32_t mag_u = u < 0 ? uint32_t(-int64_t(u)) : uint32_t(u);
  uint32_t mag_v = v < 0 ? uint32_t(-int64_t(v)) : uint32_t(v);
  int b = bitlen(mag_u | mag_v);
  Norm n;
  n.zero = b == 0;
  n.shift = 28 - b;
  if (b <= 28) {
    n.u = int32_t(uint32_t(u) << (28 - b));
    n.v = int32_t(uint32_t(v) << (28 - b));
  } else {
    n.u = u >> (b - 28);
    n.v = v >> (b - 28);
  }
  return n;
}

struct Vec {
  int32_t x;
  int32_t y;
  uint32_t z;
};

Vec iterate(Vec vec, bool rotate) {
  for (int i = 0; i < 20; i++) {
    bool clockwise = rotate ? int32_t(vec.z) < 0 : vec.y >= 0;
    int32_t x_step = vec.x >> i;
    int32_t y_step = vec.y >> i;
    if (clockwise) {
      vec = Vec{vec.x + y_step, vec.y - x_step, vec.z + kAngle[i]};
    } else {
      vec = Vec{vec.x - y_step, vec.y + x_step, vec.z - kAngle[i]};
    }
  }
  return vec;
}

Vec rotate_op(const Norm& n, uint32_t angle) {
  int quadrant = int(((angle >> 30) + ((angle >> 29) & 1)) & 3);
  int32_t residual = int32_t(angle << 2) >> 2;
  Vec vec{n.u, n.v, uint32_t(residual)};
  if (quadrant == 1) vec = Vec{-n.v, n.u, vec.z};
  if (quadrant == 2) vec = Vec{-n.u, -n.v, vec.z};
  if (quadrant == 3) vec = Vec{n.v, -n.u, vec.z};
  return iterate(vec, true);
}

uint32_t vector_op(const Norm& n, uint32_t start) {
  Vec vec{n.u, n.v, start};
  if (n.u < 0) vec = Vec{-n.u, -n.v, start + 0x80000000u};
  return iterate(vec, false).z;
}

int16_t round16(uint32_t angle) { return int16_t(uint16_t((angle >> 16) + ((angle >> 15) & 1))); }

int16_t fold(int16_t angle) {
  int low = angle & 0x7FFF;
  return int16_t(low >= 0x4000 ? low - 0x8000 : low);
}

uint32_t divide(uint64_t num, uint64_t den) {
  if (den == 0) return 0;
  int k = std::max(0, bitlen(den) - 24);
  num >>= k;
  den >>= k;
  return uint32_t((num << 16) / den);
}

// (q + 1) >> 1 with the sign applied, in 16 bits
int16_t signed_half(uint32_t quotient, bool negative) {
  int32_t t = int32_t((quotient + 1) >> 1);
  return int16_t(uint16_t(negative ? -t : t));
}

uint64_t power(int32_t i, int32_t q) { return uint64_t(int64_t(i) * i + int64_t(q) * q); }

Result run(const Request& r) {
  Result out;
  int sel = r.carr_data ? DATA : PROMPT;
  uint32_t neg_rotate = 0u - r.rotate;
  Norm cur = normalise(r.sum_i[sel], r.sum_q[sel]);
  Norm prev = normalise(r.prev_i, r.prev_q);

  // Rotated prompt
  Vec rot = rotate_op(cur, neg_rotate);
  int sh = 9 + cur.shift;
  int64_t w_i = (int64_t(rot.x) * kGainInverse) >> (sh - 1);
  int64_t w_q = (int64_t(rot.y) * kGainInverse) >> (sh - 1);
  out.prompt_i = int32_t((w_i + 1) >> 1);
  out.prompt_q = int32_t((w_q + 1) >> 1);

  // Carrier
  uint32_t zc = vector_op(cur, neg_rotate);
  int16_t atan = round16(zc);
  uint64_t a = uint64_t(std::llabs(rot.x));
  uint64_t b = uint64_t(std::llabs(rot.y));
  uint64_t n = rot.x >= 0 ? b : 2 * a + b;
  int16_t nb = signed_half(divide(n, 2 * (a + b)), rot.y < 0);
  if (r.carr_disc == COSTAS) {
    out.phase_err = fold(atan);
  } else if (r.carr_disc == NBDPD) {
    out.phase_err = nb;
  } else {
    out.phase_err = atan;
  }
  if (cur.zero) out.phase_err = 0;

  // FLL
  uint32_t zp = vector_op(prev, 0);
  int16_t f = round16(zc - zp);
  out.freq_err = r.fll_data ? fold(f) : f;
  if (!r.prev_valid || cur.zero || prev.zero) out.freq_err = 0;

  // Powers
  out.prompt_power = uint32_t(power(r.sum_i[sel], r.sum_q[sel]) >> 16);
  int early = r.dll_wide ? VERY_EARLY : EARLY;
  int late = r.dll_wide ? VERY_LATE : LATE;
  uint64_t e = power(r.sum_i[early], r.sum_q[early]);
  uint64_t l = power(r.sum_i[late], r.sum_q[late]);
  int k = std::max(0, bitlen(e | l) - 23);
  uint64_t e_n = e >> k;
  uint64_t l_n = l >> k;
  uint64_t num = e_n >= l_n ? e_n - l_n : l_n - e_n;
  uint32_t q = divide(num, e_n + l_n);
  if (q >= 65535) q = 65534;
  out.code_err = signed_half(q, e_n < l_n);
  uint64_t p = power(r.sum_i[PROMPT], r.sum_q[PROMPT]);
  out.boc_false_lock = power(r.sum_i[VERY_EARLY], r.sum_q[VERY_EARLY]) > p ||
                       power(r.sum_i[VERY_LATE], r.sum_q[VERY_LATE]) > p;
  return out;
}

}  // namespace exact

// ---------------------------------------------------------------------------
// Double-precision discriminators, written from their textbook definitions

namespace ideal {

struct Values {
  double phase_cycles;  // wanted carrier output, cycles
  double phase_period;  // 1 for four-quadrant, 0.5 for two-quadrant results
  double freq_cycles;
  double freq_period;
  double code;          // 2^-15 units
  double prompt_i;      // 2^-7 sum LSB
  double prompt_q;
  bool cur_zero;
  bool freq_zero;
};

Values run(const Request& r) {
  Values v;
  int sel = r.carr_data ? DATA : PROMPT;
  double i = r.sum_i[sel];
  double q = r.sum_q[sel];
  double phi = -2.0 * kPi * double(r.rotate) / 4294967296.0;
  double ir = i * std::cos(phi) - q * std::sin(phi);
  double qr = i * std::sin(phi) + q * std::cos(phi);
  v.cur_zero = i == 0 && q == 0;
  v.prompt_i = ir * 128.0;
  v.prompt_q = qr * 128.0;

  if (r.carr_disc == NBDPD) {
    double sign = qr >= 0 ? 1.0 : -1.0;
    double denom = std::fabs(ir) + std::fabs(qr);
    v.phase_cycles = denom == 0 ? 0 : 0.25 * sign * (1.0 - ir / denom);
    v.phase_period = 1.0;
  } else if (r.carr_disc == COSTAS) {
    v.phase_cycles = ir == 0 ? 0.25 : std::atan(qr / ir) / (2 * kPi);
    v.phase_period = 0.5;
  } else {
    v.phase_cycles = std::atan2(qr, ir) / (2 * kPi);
    v.phase_period = 1.0;
  }

  double ip = r.prev_i;
  double qp = r.prev_q;
  double cross = ip * qr - qp * ir;
  double dot = ip * ir + qp * qr;
  v.freq_zero = !r.prev_valid || v.cur_zero || (ip == 0 && qp == 0);
  if (r.fll_data) {
    v.freq_cycles = dot == 0 ? 0.25 : std::atan(cross / dot) / (2 * kPi);
    v.freq_period = 0.5;
  } else {
    v.freq_cycles = std::atan2(cross, dot) / (2 * kPi);
    v.freq_period = 1.0;
  }

  int early = r.dll_wide ? VERY_EARLY : EARLY;
  int late = r.dll_wide ? VERY_LATE : LATE;
  double e = double(r.sum_i[early]) * r.sum_i[early] + double(r.sum_q[early]) * r.sum_q[early];
  double l = double(r.sum_i[late]) * r.sum_i[late] + double(r.sum_q[late]) * r.sum_q[late];
  v.code = e + l == 0 ? 0 : std::clamp(32768.0 * (e - l) / (e + l), -32767.0, 32767.0);
  return v;
}

// Distance of a 16-bit result from an angle in cycles, on a circle of the given period
double circle_distance(int16_t result, double cycles, double period) {
  double span = period * 65536.0;
  double diff = std::fmod(double(result) - cycles * 65536.0, span);
  if (diff < -span / 2) diff += span;
  if (diff > span / 2) diff -= span;
  return std::fabs(diff);
}

}  // namespace ideal

// ---------------------------------------------------------------------------
// Driver

Vcsl_loop_disc* top;
uint64_t cycle = 0;
long errors = 0;
long checked = 0;
double worst_phase[3] = {0, 0, 0};
double worst_freq = 0;
double worst_code = 0;
double worst_prompt = 0;

struct Expect {
  Request request;
  uint64_t due;
  Result* store;
};

std::deque<Expect> expected;
std::mt19937_64 rng(20261220);

uint64_t rand_bits(int bits) { return bits >= 64 ? rng() : rng() & ((uint64_t(1) << bits) - 1); }
bool chance(int one_in) { return rng() % one_in == 0; }

template <std::size_t N>
void set_bits(VlWide<N>& word, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1) {
      word[bit / 32] |= mask;
    } else {
      word[bit / 32] &= ~mask;
    }
  }
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& word, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    value |= uint64_t((word[bit / 32] >> (bit % 32)) & 1) << b;
  }
  return value;
}

// csl_disc_in_t from its last field up
void drive(const Request& r) {
  auto& w = top->core_disc_in;
  set_bits(w, 0, 1, r.dll_wide);
  set_bits(w, 1, 1, r.fll_data);
  set_bits(w, 2, 1, r.carr_data);
  set_bits(w, 3, 2, uint64_t(r.carr_disc));
  set_bits(w, 5, 32, r.rotate);
  set_bits(w, 37, 1, r.prev_valid);
  set_bits(w, 38, 32, uint32_t(r.prev_q));
  set_bits(w, 70, 32, uint32_t(r.prev_i));
  for (int c = 0; c < 6; c++) {
    set_bits(w, 102 + 48 * c, 24, uint32_t(r.sum_q[c]) & 0xFFFFFF);
    set_bits(w, 102 + 48 * c + 24, 24, uint32_t(r.sum_i[c]) & 0xFFFFFF);
  }
  top->core_disc_tag = r.tag;
}

Result sample_output() {
  const auto& w = top->disc_core_out;
  Result out;
  out.prompt_power = uint32_t(get_bits(w, 0, 32));
  out.prompt_q = int32_t(get_bits(w, 32, 32));
  out.prompt_i = int32_t(get_bits(w, 64, 32));
  out.boc_false_lock = get_bits(w, 96, 1);
  out.code_err = int16_t(get_bits(w, 97, 16));
  out.freq_err = int16_t(get_bits(w, 113, 16));
  out.phase_err = int16_t(get_bits(w, 129, 16));
  return out;
}

void report(const Request& r, const char* what, long got, long want) {
  if (errors < 30) {
    std::printf("ERROR cycle %llu tag %u: %s is %ld, expected %ld (I %d Q %d rotate 0x%08x "
                "disc %d data %d prev %d,%d valid %d fll_data %d)\n",
                (unsigned long long)cycle, r.tag, what, got, want, r.sum_i[r.carr_data ? 5 : 2],
                r.sum_q[r.carr_data ? 5 : 2], r.rotate, r.carr_disc, r.carr_data, r.prev_i,
                r.prev_q, r.prev_valid, r.fll_data);
  }
  errors++;
}

void check(const Request& r, const Result& got) {
  checked++;
  Result want = exact::run(r);
  if (got.phase_err != want.phase_err) report(r, "phase_err", got.phase_err, want.phase_err);
  if (got.freq_err != want.freq_err) report(r, "freq_err", got.freq_err, want.freq_err);
  if (got.code_err != want.code_err) report(r, "code_err", got.code_err, want.code_err);
  if (got.boc_false_lock != want.boc_false_lock) {
    report(r, "boc_false_lock", got.boc_false_lock, want.boc_false_lock);
  }
  if (got.prompt_i != want.prompt_i) report(r, "prompt_i", got.prompt_i, want.prompt_i);
  if (got.prompt_q != want.prompt_q) report(r, "prompt_q", got.prompt_q, want.prompt_q);
  if (got.prompt_power != want.prompt_power) {
    report(r, "prompt_power", got.prompt_power, want.prompt_power);
  }

  // Against double precision
  ideal::Values v = ideal::run(r);
  if (v.cur_zero) {
    if (got.phase_err != 0) report(r, "phase_err at I = Q = 0", got.phase_err, 0);
  } else {
    double d = ideal::circle_distance(got.phase_err, v.phase_cycles, v.phase_period);
    const int mode = r.carr_disc == 3 ? ATAN2 : r.carr_disc;
    worst_phase[mode] = std::max(worst_phase[mode], d);
    if (d > 1.0) report(r, "phase_err LSB from double", long(d * 1000), 1000);
  }
  if (v.freq_zero) {
    if (got.freq_err != 0) report(r, "freq_err without a previous prompt", got.freq_err, 0);
  } else {
    double d = ideal::circle_distance(got.freq_err, v.freq_cycles, v.freq_period);
    worst_freq = std::max(worst_freq, d);
    if (d > 1.0) report(r, "freq_err LSB from double", long(d * 1000), 1000);
  }
  double code_distance = std::fabs(got.code_err - v.code);
  worst_code = std::max(worst_code, code_distance);
  if (code_distance > 1.0) report(r, "code_err LSB from double", long(code_distance * 1000), 1000);
  double magnitude = std::hypot(v.prompt_i, v.prompt_q);
  double prompt_distance =
      std::max(std::fabs(got.prompt_i - v.prompt_i), std::fabs(got.prompt_q - v.prompt_q));
  double prompt_bound = 5e-6 * magnitude + 2.0;
  worst_prompt = std::max(worst_prompt, prompt_distance / prompt_bound);
  if (prompt_distance > prompt_bound) {
    report(r, "prompt LSB from double", long(prompt_distance), long(prompt_bound));
  }
}

void tick() {
  top->clk = 0;
  top->eval();
  top->clk = 1;
  top->eval();
  cycle++;
  if (top->disc_core_valid) {
    if (expected.empty()) {
      std::printf("ERROR cycle %llu: result without a request\n", (unsigned long long)cycle);
      errors++;
      return;
    }
    Expect e = expected.front();
    expected.pop_front();
    if (e.due != cycle) {
      std::printf("ERROR cycle %llu: result due in cycle %llu\n", (unsigned long long)cycle,
                  (unsigned long long)e.due);
      errors++;
    }
    if (top->disc_core_tag != e.request.tag) {
      report(e.request, "tag", top->disc_core_tag, e.request.tag);
    }
    Result got = sample_output();
    check(e.request, got);
    if (e.store) *e.store = got;
  } else if (!expected.empty() && expected.front().due <= cycle) {
    std::printf("ERROR cycle %llu: missing result due in cycle %llu\n", (unsigned long long)cycle,
                (unsigned long long)expected.front().due);
    errors++;
    expected.pop_front();
  }
}

uint32_t next_tag = 1;
long max_wait = 0;

// Holds the request until it is taken, with random idle cycles before it
void send(Request r, Result* store = nullptr, int idle_max = 0) {
  top->core_disc_valid = 0;
  int idle = idle_max > 0 ? int(rng() % (idle_max + 1)) : 0;
  for (int k = 0; k < idle; k++) tick();
  r.tag = next_tag++ & ((1u << kTagBits) - 1);
  drive(r);
  top->core_disc_valid = 1;
  long waited = 0;
  while (true) {
    top->eval();
    bool taken = top->disc_core_ready;
    if (taken) {
      expected.push_back(Expect{r, cycle + kLatency, store});
      tick();
      break;
    }
    tick();
    waited++;
  }
  max_wait = std::max(max_wait, waited);
  top->core_disc_valid = 0;
  // Scramble the held inputs so that nothing relies on them after acceptance
  Request noise;
  for (int c = 0; c < 6; c++) {
    noise.sum_i[c] = int32_t(rand_bits(24)) - (1 << 23);
    noise.sum_q[c] = int32_t(rand_bits(24)) - (1 << 23);
  }
  noise.rotate = uint32_t(rng());
  noise.tag = uint32_t(rng());
  drive(noise);
}

void drain() {
  top->core_disc_valid = 0;
  for (int k = 0; k < kLatency + 40 && !expected.empty(); k++) tick();
  if (!expected.empty()) {
    std::printf("ERROR: %zu results never came\n", expected.size());
    errors++;
    expected.clear();
  }
}

Request blank_request() {
  Request r;
  for (int c = 0; c < 6; c++) {
    r.sum_i[c] = 0;
    r.sum_q[c] = 0;
  }
  return r;
}

int32_t random_sum() {
  switch (rng() % 6) {
    case 0: return int32_t(rng() % 21) - 10;
    case 1: return int32_t(rng() % 4001) - 2000;
    case 2: return chance(2) ? kSumMin : kSumMax;
    default: return int32_t(rand_bits(24)) - (1 << 23);
  }
}

int32_t random_prev() {
  switch (rng() % 5) {
    case 0: return int32_t(rng() % 21) - 10;
    case 1: return chance(3) ? INT32_MIN : (chance(2) ? INT32_MAX : -INT32_MAX);
    case 2: return int32_t(rand_bits(24)) - (1 << 23);
    default: return int32_t(uint32_t(rng()));
  }
}

Request random_request() {
  Request r;
  for (int c = 0; c < 6; c++) {
    r.sum_i[c] = random_sum();
    r.sum_q[c] = random_sum();
  }
  r.prev_i = random_prev();
  r.prev_q = random_prev();
  r.prev_valid = !chance(8);
  r.rotate = chance(4) ? 0 : uint32_t(rng());
  // Code 3 is unused and reads as ATAN2
  r.carr_disc = chance(50) ? 3 : int(rng() % 3);
  r.carr_data = chance(2);
  r.fll_data = chance(2);
  r.dll_wide = chance(2);
  return r;
}

// ---------------------------------------------------------------------------
// Tests

// Every pair of corner values as the selected prompt, in every mode
void corner_sweep() {
  const int32_t values[] = {0,    1,     -1,      2,       -2,      3,        1000,    -1000,
                            4095, -4096, kSumMax, -kSumMax, kSumMin, 1 << 22, -(1 << 22)};
  const uint32_t rotations[] = {0u, 0x40000000u, 0x80000000u, 0xC0000000u, 0x20000000u,
                                0xE0000000u, 0x1FFFFFFFu, 0x60000001u};
  for (int32_t i : values) {
    for (int32_t q : values) {
      for (int mode = 0; mode < 3; mode++) {
        Request r = random_request();
        r.carr_data = chance(2);
        int sel = r.carr_data ? DATA : PROMPT;
        r.sum_i[sel] = i;
        r.sum_q[sel] = q;
        r.carr_disc = mode;
        r.rotate = rotations[rng() % 8];
        r.prev_i = values[rng() % 15];
        r.prev_q = values[rng() % 15];
        r.prev_valid = true;
        // DLL and BOC corners on the same values
        r.sum_i[EARLY] = values[rng() % 15];
        r.sum_q[EARLY] = values[rng() % 15];
        r.sum_i[LATE] = values[rng() % 15];
        r.sum_q[LATE] = values[rng() % 15];
        send(r, nullptr, chance(3) ? 40 : 0);
      }
    }
  }
  drain();
}

// The defined outputs of the document's corner table, with rotate = 0
void corner_table() {
  struct Row {
    int32_t i, q;
    int16_t atan2, costas, nbdpd;
  };
  const int32_t a = 12345;
  const Row rows[] = {{0, 0, 0, 0, 0},
                      {a, 0, 0, 0, 0},
                      {-a, 0, -32768, 0, -32768},
                      {0, a, 16384, -16384, 16384},
                      {0, -a, -16384, -16384, -16384},
                      {a, a, 8192, 8192, 8192},
                      {-a, a, 24576, -8192, 24576},
                      {-a, -a, -24576, 8192, -24576},
                      {a, -a, -8192, -8192, -8192},
                      {kSumMin, 0, -32768, 0, -32768},
                      {kSumMin, kSumMin, -24576, 8192, -24576},
                      {kSumMax, kSumMax, 8192, 8192, 8192},
                      {0, kSumMin, -16384, -16384, -16384}};
  for (const Row& row : rows) {
    Result results[3];
    for (int mode = 0; mode < 3; mode++) {
      Request r = blank_request();
      r.sum_i[PROMPT] = row.i;
      r.sum_q[PROMPT] = row.q;
      r.carr_disc = mode;
      r.prev_i = row.i;
      r.prev_q = row.q;
      r.prev_valid = true;
      send(r, &results[mode]);
    }
    drain();
    const int16_t want[3] = {row.atan2, row.costas, row.nbdpd};
    for (int mode = 0; mode < 3; mode++) {
      if (results[mode].phase_err != want[mode]) {
        std::printf("ERROR corner (%d, %d) mode %d: phase_err %d, expected %d\n", row.i, row.q,
                    mode, results[mode].phase_err, want[mode]);
        errors++;
      }
      // The previous prompt equals the current one, so the FLL reads 0
      if (results[mode].freq_err != 0) {
        std::printf("ERROR corner (%d, %d): freq_err %d, expected 0\n", row.i, row.q,
                    results[mode].freq_err);
        errors++;
      }
    }
  }

  // DLL and BOC corners
  struct DllRow {
    int32_t e, l;
    int16_t code;
  };
  const DllRow dll_rows[] = {{0, 0, 0}, {5, 0, 32767}, {0, 5, -32767}, {7, 7, 0},
                             {kSumMin, kSumMin, 0}, {kSumMin, 0, 32767}, {1, kSumMin, -32767}};
  for (const DllRow& row : dll_rows) {
    Result result;
    Request r = blank_request();
    r.sum_i[EARLY] = row.e;
    r.sum_q[LATE] = row.l;
    send(r, &result);
    drain();
    if (result.code_err != row.code) {
      std::printf("ERROR DLL (%d, %d): code_err %d, expected %d\n", row.e, row.l, result.code_err,
                  row.code);
      errors++;
    }
  }
  const int32_t boc_cases[][3] = {{5, 5, 5}, {6, 5, 5}, {5, 5, 6}, {0, 0, 0}, {kSumMin, kSumMin, 0}};
  const bool boc_want[] = {false, true, true, false, false};
  for (int k = 0; k < 5; k++) {
    Result result;
    Request r = blank_request();
    r.sum_i[VERY_EARLY] = boc_cases[k][0];
    r.sum_q[PROMPT] = boc_cases[k][1];
    r.sum_i[VERY_LATE] = boc_cases[k][2];
    send(r, &result);
    drain();
    if (result.boc_false_lock != boc_want[k]) {
      std::printf("ERROR BOC case %d: flag %d, expected %d\n", k, result.boc_false_lock,
                  boc_want[k]);
      errors++;
    }
  }
}

// Back to back requests and random spacing
void random_traffic(int count) {
  for (int n = 0; n < count; n++) send(random_request(), nullptr, chance(2) ? 0 : 80);
  drain();
}

// Reset with two requests in flight, then a request in the first cycle after reset
void reset_in_flight() {
  send(random_request());
  send(random_request());
  for (int k = 0; k < 20; k++) tick();
  top->rst_n = 0;
  tick();
  tick();
  expected.clear();
  top->rst_n = 1;
  top->eval();
  if (!top->disc_core_ready) {
    std::printf("ERROR: not ready after reset\n");
    errors++;
  }
  send(random_request());
  drain();
  for (int k = 0; k < 3 * kLatency; k++) tick();
}

// NB-DPD experiment of the thesis: 1-bit samples of sin(w n + theta) in noise
// at -20 dB SNR, correlated with square-wave local carriers over 4332 x 16
// samples. Printed without a pass mark.
void nbdpd_experiment(int trials) {
  const int samples = 4332 * 16;
  const double snr = std::pow(10.0, -20.0 / 10.0);
  const double sigma = std::sqrt(0.5 / snr);
  const double if_cycles = 0.2523504;
  const double thetas[] = {17.0, 73.0, 90.0};
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  std::mt19937_64 noise_rng(4332);
  std::printf("NB-DPD experiment: 1-bit input, SNR -20 dB, N = 4332 x 16, %d trials each\n",
              trials);
  std::printf("  theta   NB-DPD mean   NB-DPD rms   atan2 mean   atan2 rms   (degrees)\n");
  for (double theta_deg : thetas) {
    double theta = theta_deg * kPi / 180.0;
    std::vector<Result> nb(trials);
    std::vector<Result> at(trials);
    for (int t = 0; t < trials; t++) {
      int32_t sum_i = 0;
      int32_t sum_q = 0;
      double start = uniform(noise_rng);
      for (int n = 0; n < samples; n++) {
        double carrier = 2 * kPi * (if_cycles * n + start);
        double s = std::sin(carrier + theta);
        // P(sgn(s + u) = +1) for Gaussian u
        double p_one = 0.5 * std::erfc(-s / (sigma * std::sqrt(2.0)));
        int y = uniform(noise_rng) < p_one ? 1 : -1;
        sum_i += y * (std::sin(carrier) >= 0 ? 1 : -1);
        sum_q += y * (std::cos(carrier) >= 0 ? 1 : -1);
      }
      Request r = blank_request();
      r.sum_i[PROMPT] = sum_i;
      r.sum_q[PROMPT] = sum_q;
      r.carr_disc = NBDPD;
      send(r, &nb[t]);
      r.carr_disc = ATAN2;
      send(r, &at[t]);
    }
    drain();
    double nb_sum = 0, nb_sq = 0, at_sum = 0, at_sq = 0;
    for (int t = 0; t < trials; t++) {
      double nb_err = nb[t].phase_err * 360.0 / 65536.0 - theta_deg;
      double at_err = at[t].phase_err * 360.0 / 65536.0 - theta_deg;
      nb_sum += nb_err;
      nb_sq += nb_err * nb_err;
      at_sum += at_err;
      at_sq += at_err * at_err;
    }
    std::printf("  %5.1f   %11.3f   %10.3f   %10.3f   %9.3f\n", theta_deg,
                theta_deg + nb_sum / trials, std::sqrt(nb_sq / trials),
                theta_deg + at_sum / trials, std::sqrt(at_sq / trials));
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  top = new Vcsl_loop_disc;
  int random_count = 20000;
  int trials = 400;
  for (int i = 1; i < argc; i++) {
    if (std::sscanf(argv[i], "+random=%d", &random_count) == 1) continue;
    if (std::sscanf(argv[i], "+trials=%d", &trials) == 1) continue;
  }

  top->rst_n = 0;
  top->core_disc_valid = 0;
  for (int k = 0; k < 3; k++) tick();
  top->rst_n = 1;

  corner_table();
  corner_sweep();
  random_traffic(random_count);
  reset_in_flight();
  random_traffic(200);
  const long checked_before_experiment = checked;
  nbdpd_experiment(trials);

  std::printf("results checked %ld (%ld in the experiment), errors %ld\n", checked,
              checked - checked_before_experiment, errors);
  std::printf("largest distance from double precision in LSB: atan2 %.3f, costas %.3f, "
              "nb-dpd %.3f, fll %.3f, dll %.3f; prompt %.3f of its bound\n",
              worst_phase[ATAN2], worst_phase[COSTAS], worst_phase[NBDPD], worst_freq,
              worst_code, worst_prompt);
  std::printf("longest wait for ready %ld cycles\n", max_wait);
  top->final();
#if VM_COVERAGE
  csl_coverage_write();
#endif
  delete top;
  std::printf(errors == 0 ? "PASS\n" : "FAIL\n");
  return errors == 0 ? 0 : 1;
}
