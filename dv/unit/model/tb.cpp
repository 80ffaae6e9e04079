// Self-tests of the reference model, the code library and the generator
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "../../siggen/codes.h"
#include "../../model/csl_model.h"
#include "../../siggen/siggen.h"

void test_sync_model(int &checks, int &failures);
void test_conditioning_model(int &checks, int &failures);
void test_input_chain(int &checks, int &failures);
void test_shape_model(int &checks, int &failures);

using csl::ChannelState;
using csl::Model;
using csl::Position;
using csl::Record;
using csl::Resp;
namespace reg = csl::reg;

namespace {

int failures = 0;
int checks = 0;

void check(bool condition, const std::string &what) {
  ++checks;
  if (!condition) {
    ++failures;
    std::printf("FAIL %s\n", what.c_str());
  }
}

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

// Model with a sample source and simple positions
struct Bench {
  Bench() { model.dump_rate_check = false; }
  Model model;
  std::function<void(uint64_t, int &, int &)> source = [](uint64_t, int &i, int &q) {
    i = 0;
    q = 0;
  };
  uint64_t fed = 0;

  void feed_to(uint64_t samples) {
    while (fed < samples) {
      int i, q;
      source(fed, i, q);
      model.sample(i, q);
      ++fed;
    }
  }
  // The sweep of `block` has started and `slot` of its slots have been read
  Position at(int64_t block, int slot) {
    feed_to(uint64_t(block + 1) * 16);
    Position when{fed, block, slot};
    model.advance(when);
    return when;
  }
  Position before(int64_t block) { return at(block - 1, csl::kChannels); }

  Resp write(uint16_t addr, uint32_t data, Position when) {
    return model.write(addr, data, when);
  }
  uint32_t read(uint16_t addr, Position when) {
    uint32_t data = 0;
    model.read(addr, data, when);
    return data;
  }
  void staging(const csl::Setup &setup, Position when) {
    for (auto &w : csl::codes::staging_writes(setup)) write(w.first, w.second, when);
  }
  // Stage NCO words and a start block, then issue a start
  uint32_t start(int channel, uint64_t block, uint32_t phase, uint32_t freq, uint32_t rate,
                 uint32_t chip, uint32_t frac, Position when) {
    write(reg::kStCarrPhase, phase, when);
    write(reg::kStCarrFreq, freq, when);
    write(reg::kStCodeRate, rate, when);
    write(reg::kStCodeChip, chip, when);
    write(reg::kStCodeFrac, frac, when);
    write(reg::kStStartLo, uint32_t(block), when);
    write(reg::kStStartHi, uint32_t(block >> 32), when);
    write(reg::kCmd, uint32_t(channel) | (1u << 8), when);
    return read(reg::kCmd, when) & 7;
  }
  uint32_t command(int channel, csl::Op op, Position when) {
    write(reg::kCmd, uint32_t(channel) | (uint32_t(op) << 8), when);
    return read(reg::kCmd, when) & 7;
  }
};

csl::Setup plain_setup(uint32_t length) {
  csl::Setup s;
  s.code_len = length;
  s.pilot_mem = true;
  s.data_mem = true;
  s.mem_base_pilot = 0x100;
  s.mem_base_data = 0x100;
  return s;
}

// Round half to even

void test_round_half_even() {
  for (int shift = 0; shift <= 2; ++shift) {
    for (int64_t q = -300; q <= 300; ++q) {
      double exact = double(q) / double(1 << shift);
      double lower = std::floor(exact);
      double diff = exact - lower;
      double expected = diff > 0.5 ? lower + 1 : diff < 0.5 ? lower
                        : (std::fmod(lower, 2.0) == 0.0 ? lower : lower + 1);
      check_eq("round_shift(" + std::to_string(q) + ", " + std::to_string(shift) + ")",
               Model::round_shift(q, shift), int64_t(expected));
    }
  }
  // Hand values
  check_eq("round 322>>2", Model::round_shift(322, 2), 80);
  check_eq("round 46>>2", Model::round_shift(46, 2), 12);
  check_eq("round -6>>2", Model::round_shift(-6, 2), -2);
  check_eq("round -2>>2", Model::round_shift(-2, 2), 0);
  check_eq("round -3>>1", Model::round_shift(-3, 1), -2);
}

// Carrier table against cos and sin

void test_carrier_table() {
  for (int i = 0; i < 32; ++i) {
    int c, s;
    Model::carrier_replica(uint32_t(i) << 27, false, c, s);
    double angle = 2.0 * M_PI * (i + 0.5) / 32.0;
    check_eq("cos[" + std::to_string(i) + "]", c, int(std::lround(7 * std::cos(angle))));
    check_eq("sin[" + std::to_string(i) + "]", s, int(std::lround(7 * std::sin(angle))));
    int c1, s1;
    Model::carrier_replica(uint32_t(i) << 27, true, c1, s1);
    check_eq("cos sign", c1, c < 0 ? -1 : 1);
    check_eq("sin sign", s1, s < 0 ? -1 : 1);
  }
}

// NCOs against a direct big-integer evaluation

__extension__ typedef unsigned __int128 u128;
__extension__ typedef __int128 i128;

struct Direct {
  u128 phi;  // modulo 2^72
  i128 position;
  i128 before_start;  // position one sample before the start block
  int64_t freq;
  uint64_t rate;
  uint64_t period;
  uint64_t sample;

  void step_to(uint64_t n) {
    u128 steps = n - sample;
    phi = (phi + steps * u128(i128(freq) & ((i128(1) << 72) - 1))) & ((u128(1) << 72) - 1);
    position += i128(steps) * i128(rate);
    sample = n;
  }
  int64_t epochs_through(uint64_t n) const {
    // Epochs on samples up to n, counted from the start block
    Direct copy = *this;
    copy.step_to(n);
    auto floor_div = [](i128 a, i128 b) {
      i128 q = a / b;
      if ((a % b != 0) && ((a < 0) != (b < 0))) --q;
      return q;
    };
    i128 lp = i128(period) << 32;
    return int64_t(floor_div(copy.position, lp) - floor_div(before_start, lp));
  }
};

void test_nco_big_integer() {
  Bench bench;
  std::mt19937_64 random(7);
  const int kRuns = 24;
  const uint64_t start_block = 2;
  std::vector<Direct> direct(kRuns);
  auto p0 = bench.before(1);
  for (int c = 0; c < kRuns; ++c) {
    uint32_t length = 16 + uint32_t(random() % 3000);
    if (c == 0) length = 16;
    if (c == 1) length = (1u << 20) - 1;
    csl::Setup setup = plain_setup(length);
    setup.interval_epochs = 1;
    bench.staging(setup, p0);
    uint32_t freq = uint32_t(random());
    uint32_t phase = uint32_t(random());
    uint32_t rate = uint32_t(random() % (uint64_t(csl::kRateMax) + 1));
    if (c == 2) rate = csl::kRateMax;
    if (c == 3) rate = 0x40000000;
    uint32_t chip = uint32_t(random() % length);
    uint32_t frac = uint32_t(random());
    if (c == 3) {
      chip = 0;
      frac = 0x3FFFFFFF;
    }
    check_eq("nco start accepted", bench.start(c, start_block, phase, freq, rate, chip, frac, p0), 0);
    Direct &d = direct[c];
    d.phi = phase;
    d.position = (i128(chip) << 32) | frac;
    d.before_start = d.position - rate;
    d.freq = int32_t(freq);
    d.rate = rate;
    d.period = length;
    d.sample = start_block * 16;
  }

  // Channel 4 gets a commit of F and R once running
  const int commit_channel = 4;
  const uint32_t new_freq = 0x87654321;
  const uint32_t new_rate = 0x12345678;
  bool committed = false;
  int64_t apply_block = -1;

  for (int64_t block = start_block; block < 400; ++block) {
    Position p = bench.at(block, csl::kChannels);
    for (int c = 0; c < kRuns; ++c) {
      Direct &d = direct[c];
      const csl::Channel &ch = bench.model.channel(c);
      uint64_t next = uint64_t(block + 1) * 16;
      Direct at_end = d;
      at_end.step_to(next);
      u128 phi = at_end.phi;
      check_eq("P ch" + std::to_string(c) + " block " + std::to_string(block), ch.carr_phase,
               uint32_t(phi));
      check_eq("C ch" + std::to_string(c) + " block " + std::to_string(block), ch.carr_cycles,
               uint64_t(phi >> 32) & csl::kCyclesMask);
      i128 lp = i128(d.period) << 32;
      i128 reduced = at_end.position % lp;
      check_eq("chip ch" + std::to_string(c) + " block " + std::to_string(block), ch.code_chip,
               uint32_t(reduced >> 32));
      check_eq("frac ch" + std::to_string(c) + " block " + std::to_string(block), ch.code_frac,
               uint32_t(reduced));
      int64_t epochs = d.epochs_through(next - 1);
      if (epochs >= 1) {
        check_eq("epoch count ch" + std::to_string(c) + " block " + std::to_string(block),
                 ch.epoch_count, uint32_t(epochs - 1));
        check(ch.state == ChannelState::Running,
              "running after arm epoch ch" + std::to_string(c));
      } else {
        check(ch.state == ChannelState::WaitEpoch,
              "waiting before arm epoch ch" + std::to_string(c));
      }
      bool flag = d.epochs_through(next) > epochs;
      check_eq("epoch flag ch" + std::to_string(c) + " block " + std::to_string(block),
               ch.epoch_at_first, flag);
      if (failures > 40) return;
    }

    // Commit once channel 4 runs; its apply block follows the first block at or
    // after the commit that holds an epoch (every epoch closes an interval here)
    Direct &d4 = direct[commit_channel];
    if (!committed && bench.model.channel(commit_channel).state == ChannelState::Running &&
        block > 40) {
      bench.write(reg::kStCarrFreq, new_freq, p);
      bench.write(reg::kStCodeRate, new_rate, p);
      bench.write(reg::kStMask, 0x3, p);
      check_eq("commit accepted", bench.command(commit_channel, csl::Op::Commit, p), 0);
      committed = true;
      // The boundary block may be this one: its slot already read the entry
      // before the commit, so the search starts at the next block.
      for (int64_t b = block + 1;; ++b) {
        uint64_t first = uint64_t(b) * 16;
        if (d4.epochs_through(first + 15) > d4.epochs_through(first - 1)) {
          apply_block = b + 1;
          break;
        }
      }
    }
    if (committed && block + 1 == apply_block) {
      d4.step_to(uint64_t(apply_block) * 16);
      d4.freq = int32_t(new_freq);
      d4.rate = new_rate;
    }
  }
  check(apply_block > 0, "commit apply block found");
  check_eq("setup version after commit", bench.model.channel(commit_channel).setup_version, true);
}

// Epoch rules at the start and across blocks

int flags_of(const csl::DumpFields &f) {
  return f.generation | (f.setup_version << 2) | (f.last << 3) | (f.saturated << 4) |
         (f.freq_commit << 5) | (f.first << 6);
}

std::vector<csl::DumpFields> dumps_of(const Model &model, int channel) {
  std::vector<csl::DumpFields> out;
  for (const Record &r : model.dump_records) {
    csl::DumpFields f = r.dump();
    if (f.channel == channel) out.push_back(f);
  }
  return out;
}

void test_epoch_rules() {
  Bench bench;
  Position p = bench.before(1);
  for (int w = 0; w < 4; ++w) bench.write(uint16_t(reg::kCodeMem + 4 * (0x100 + w)), 0, p);
  csl::Setup setup = plain_setup(16);
  bench.staging(setup, p);
  const uint32_t quarter = 0x40000000;
  const uint64_t b = 4;

  // frac < R on chip 0: arm epoch on sample 16B
  check_eq("start a", bench.start(0, b, 0, 0, quarter, 0, quarter - 1, p), 0);
  // frac == R on chip 0: the next crossing, a full code later
  check_eq("start b", bench.start(1, b, 0, 0, quarter, 0, quarter, p), 0);
  // a_16 lands exactly on L: epoch on sample 0 of block B + 1
  check_eq("start c", bench.start(2, b, 0, 0, quarter, 12, 0, p), 0);
  // Crossing inside the block: a_3 = 15.75, a_4 = 16.0
  check_eq("start d", bench.start(3, b, 0, 0, quarter, 15, 0, p), 0);

  // Strobe on sample 16 (B + 1) + 64 = 144, an epoch sample of channel 2
  bench.write(reg::kStbCmpLo, 144, p);
  bench.write(reg::kStbCtrl, 1, p);

  // Snapshot of channel 2 before its second epoch on sample 0 of block 9:
  // the values of that sample, chip 0 and the new count
  Position snap = bench.at(8, csl::kChannels);
  check(bench.write(reg::kCtxSel, 2, snap) == Resp::Okay, "CTX_SEL write");
  check_eq("CTX_CODE_CHIP at the epoch", bench.read(reg::kCtxCodeChip, snap), 0);
  check_eq("CTX_CODE_FRAC at the epoch", bench.read(reg::kCtxCodeFrac, snap), 0);
  check_eq("CTX_EPOCH at the epoch", bench.read(reg::kCtxEpoch, snap), 1);
  check(bench.model.last_read_exact(), "snapshot exact with the input paused");

  bench.at(30, csl::kChannels);
  auto a = dumps_of(bench.model, 0);
  auto bb = dumps_of(bench.model, 1);
  auto c = dumps_of(bench.model, 2);
  auto d = dumps_of(bench.model, 3);
  check(a.size() >= 2 && bb.size() >= 1 && c.size() >= 2 && d.size() >= 2, "epoch dumps present");
  if (a.size() < 2 || bb.size() < 1 || c.size() < 2 || d.size() < 2) return;
  // a: arm at 64, position 0.25 - 2^-32 + k/4 reaches 16 at k = 64
  check_eq("a first boundary", a[0].boundary, 64 + 64);
  check(a[0].first && !a[1].first, "a FIRST only on the first dump");
  // b: position 0.25 + k/4 reaches 16 at k = 63, then every 64 samples
  check_eq("b first boundary", bb[0].boundary, 64 + 63 + 64);
  check_eq("c first boundary", c[0].boundary, 80 + 64);
  check_eq("c second boundary", c[1].boundary, 80 + 128);
  check_eq("d first boundary", d[0].boundary, 68 + 64);

  // Measurement on channel 2's epoch sample: chip 0, the new count
  int found = 0;
  for (const Record &r : bench.model.meas_records) {
    csl::MeasFields m = r.meas();
    if (m.channel == 2) {
      ++found;
      check_eq("meas strobe sample", m.strobe, 144);
      check_eq("meas chip on epoch", m.code_chip, 0);
      check_eq("meas frac on epoch", m.code_frac, 0);
      check_eq("meas epoch count on epoch", m.epoch, 1);
      check_eq("meas state running", m.state, 3);
    }
    if (m.channel == 1) {
      // b arms at 127: at 144 it has run 17 samples past chip 0
      check_eq("meas b chip", m.code_chip, 4);
      check_eq("meas b frac", m.code_frac, 0x40000000);
      check_eq("meas b epoch", m.epoch, 0);
    }
  }
  check_eq("one meas record for channel 2", found, 1);
  check_eq("96 meas records", bench.model.meas_records.size(), 96);
}

// C/A code

void test_ca_codes() {
  // First ten chips in octal, IS-GPS-200, table "Code Phase Assignments"
  // (table 3-Ia), PRN 1 to 32
  static const unsigned kFirstTen[32] = {
      01440, 01620, 01710, 01744, 01133, 01455, 01131, 01454, 01626, 01504, 01642,
      01750, 01764, 01772, 01775, 01776, 01156, 01467, 01633, 01715, 01746, 01763,
      01063, 01706, 01743, 01761, 01770, 01774, 01127, 01453, 01625, 01712};
  Model model;
  std::vector<std::vector<int8_t>> codes(33);
  for (int prn = 1; prn <= 32; ++prn) {
    csl::codes::CodeSetup code = csl::codes::gps_ca(prn);
    std::vector<int8_t> chips = csl::codes::chip_sequence(code, false, 2046);
    unsigned first = 0;
    for (int i = 0; i < 10; ++i) first = (first << 1) | (chips[size_t(i)] < 0);
    check_eq("C/A PRN " + std::to_string(prn) + " first ten chips", first, kFirstTen[prn - 1]);

    // Textbook G1/G2 registers, stages 1 to 10, output stage 10
    auto taps = csl::codes::gps_ca_taps(prn);
    int g1[11], g2[11];
    for (int s = 1; s <= 10; ++s) g1[s] = g2[s] = 1;
    bool same = true;
    int ones = 0;
    for (int i = 0; i < 1023; ++i) {
      int bit = g1[10] ^ g2[taps.first] ^ g2[taps.second];
      ones += bit;
      if ((bit ? -1 : 1) != chips[size_t(i)]) same = false;
      int f1 = g1[3] ^ g1[10];
      int f2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
      for (int s = 10; s > 1; --s) {
        g1[s] = g1[s - 1];
        g2[s] = g2[s - 1];
      }
      g1[1] = f1;
      g2[1] = f2;
    }
    check(same, "C/A PRN " + std::to_string(prn) + " matches the G1/G2 registers");
    check_eq("C/A PRN " + std::to_string(prn) + " ones per period", ones, 512);
    bool periodic = true;
    for (int i = 0; i < 1023; ++i) periodic &= chips[size_t(i)] == chips[size_t(i + 1023)];
    check(periodic, "C/A PRN " + std::to_string(prn) + " period 1023");

    // Staging values through the model's generator
    std::vector<int8_t> generated = model.generator_chips(code.setup, false, 2046);
    check(generated == chips, "C/A PRN " + std::to_string(prn) + " model generator");
    std::vector<int8_t> data = model.generator_chips(code.setup, true, 1023);
    check(std::equal(data.begin(), data.end(), chips.begin()), "C/A data stream");
    codes[size_t(prn)] = chips;
  }

  // Gold code correlation values
  auto correlation = [&](int x, int y, int lag) {
    int sum = 0;
    for (int i = 0; i < 1023; ++i) sum += codes[size_t(x)][size_t(i)] * codes[size_t(y)][size_t((i + lag) % 1023)];
    return sum;
  };
  bool three_valued = true;
  for (int x = 1; x <= 32; x += 5) {
    for (int y = 1; y <= 32; y += 3) {
      for (int lag = 0; lag < 1023; lag += 7) {
        if (x == y && lag == 0) continue;
        int v = correlation(x, y, lag);
        if (v != -1 && v != -65 && v != 63) three_valued = false;
      }
    }
  }
  check(three_valued, "C/A correlations take -65, -1 or 63");
  check_eq("C/A autocorrelation peak", correlation(7, 7, 0), 1023);
}

// L5, L2C and memory codes: structure only

void test_l5_codes() {
  // Two arbitrary XB starting points: only structure is checked, since no
  // published L5 chip figure is typed in
  const uint32_t i5_state = csl::codes::l5_xb_state(266);
  const uint32_t q5_state = csl::codes::l5_xb_state(1701);
  csl::codes::CodeSetup code = csl::codes::gps_l5(i5_state, q5_state);
  Model model;
  const int64_t count = 3 * 10230;
  auto i5 = csl::codes::chip_sequence(code, true, count);
  auto q5 = csl::codes::chip_sequence(code, false, count);
  check(model.generator_chips(code.setup, true, count) == i5, "L5 I5 model generator");
  check(model.generator_chips(code.setup, false, count) == q5, "L5 Q5 model generator");

  // Textbook XA and XB registers, stages 1 to 13, output stage 13
  auto run = [](uint32_t state_bits, std::initializer_list<int> taps, int short_cycle,
                int count_chips) {
    int reg13[14];
    for (int s = 1; s <= 13; ++s) reg13[s] = (state_bits >> (13 - s)) & 1;
    int initial[14];
    for (int s = 1; s <= 13; ++s) initial[s] = reg13[s];
    std::vector<int> out;
    for (int i = 0; i < count_chips; ++i) {
      out.push_back(reg13[13]);
      if (short_cycle && (i + 1) % short_cycle == 0) {
        for (int s = 1; s <= 13; ++s) reg13[s] = initial[s];
        continue;
      }
      int f = 0;
      for (int t : taps) f ^= reg13[t];
      for (int s = 13; s > 1; --s) reg13[s] = reg13[s - 1];
      reg13[1] = f;
    }
    return out;
  };
  auto xa = run(0x1FFF, {9, 10, 12, 13}, 8190, 10230);
  auto xb_i = run(i5_state, {1, 3, 4, 6, 7, 8, 12, 13}, 0, 10230);
  auto xb_q = run(q5_state, {1, 3, 4, 6, 7, 8, 12, 13}, 0, 10230);
  // NH10 and NH20, IS-GPS-705, L5 code structure (Neuman-Hofman codes)
  const char *nh10 = "0000110101";
  const char *nh20 = "00000100110101001110";
  bool i5_ok = true, q5_ok = true;
  for (int64_t m = 0; m < count; ++m) {
    int64_t e = m / 10230;
    int64_t i = m % 10230;
    int bit_i = xa[size_t(i)] ^ xb_i[size_t(i)] ^ (nh10[e % 10] - '0');
    int bit_q = xa[size_t(i)] ^ xb_q[size_t(i)] ^ (nh20[e % 20] - '0');
    i5_ok &= (bit_i ? -1 : 1) == i5[size_t(m)];
    q5_ok &= (bit_q ? -1 : 1) == q5[size_t(m)];
  }
  check(i5_ok, "L5 I5 equals XA ^ XB(I5 state) ^ NH10");
  check(q5_ok, "L5 Q5 equals XA ^ XB(Q5 state) ^ NH20 through the delay mask");
  check_eq("XA short cycle repeats", xa[8190], xa[0]);
}

void test_l2c_codes() {
  csl::codes::CodeSetup code = csl::codes::gps_l2c(0x1234567, 0x2345678);
  Model model;
  const int64_t count = 3 * 20460;
  auto cm = csl::codes::chip_sequence(code, true, count);
  auto cl = csl::codes::chip_sequence(code, false, count);
  check(model.generator_chips(code.setup, true, count) == cm, "L2C CM model generator");
  check(model.generator_chips(code.setup, false, count) == cl, "L2C CL model generator");
  bool mux_ok = true, cm_period = true, cl_moves = false;
  for (int64_t m = 0; m < count; ++m) {
    bool even = (m % 20460) % 2 == 0;
    mux_ok &= even ? (cl[size_t(m)] == 0 && cm[size_t(m)] != 0)
                   : (cm[size_t(m)] == 0 && cl[size_t(m)] != 0);
    if (m >= 20460) {
      cm_period &= cm[size_t(m)] == cm[size_t(m - 20460)];
      cl_moves |= cl[size_t(m)] != cl[size_t(m - 20460)];
    }
  }
  check(mux_ok, "L2C chips alternate CM, CL");
  check(cm_period, "L2C CM repeats every 10,230 CM chips");
  check(cl_moves, "L2C CL continues across CM epochs");
}

void test_memory_codes() {
  csl::codes::CodeSetup code = csl::codes::boc_memory(11, 4092, 1, true, 0xFF0);
  Bench bench;
  Position p = bench.before(1);
  for (auto &w : csl::codes::memory_writes(code)) {
    check(bench.write(w.first, w.second, p) == Resp::Okay, "code SRAM write");
  }
  auto pilot = csl::codes::chip_sequence(code, false, 3 * 4092);
  auto data = csl::codes::chip_sequence(code, true, 3 * 4092);
  check(bench.model.generator_chips(code.setup, false, 3 * 4092) == pilot, "memory pilot");
  check(bench.model.generator_chips(code.setup, true, 3 * 4092) == data, "memory data");
  check_eq("memory word wraps", bench.read(uint16_t(reg::kCodeMem + 4 * 2), p), code.memory[18]);

  csl::codes::CodeSetup single = csl::codes::boc_memory(12, 1000, 0, false, 7);
  for (auto &w : csl::codes::memory_writes(single)) bench.write(w.first, w.second, p);
  auto chips = csl::codes::chip_sequence(single, false, 2000);
  check(bench.model.generator_chips(single.setup, false, 2000) == chips, "memory pilot only");
  int balance = 0;
  for (int i = 0; i < 1000; ++i) balance += chips[size_t(i)];
  check(std::abs(balance) < 120, "memory code roughly balanced");
}

// Generator levels, noise and data bits

void test_siggen() {
  // Noise only: quantized variance near (scale * sigma)^2 + 1/12
  csl::siggen::Generator noise(5);
  noise.sigma = 1.0;
  noise.scale = 2.0;
  std::vector<int> gi, gq;
  noise.generate(200000, gi, gq);
  double sum_i = 0, sum_q = 0, power_i = 0, power_q = 0, cross = 0;
  for (size_t k = 0; k < gi.size(); ++k) {
    sum_i += gi[k];
    sum_q += gq[k];
    power_i += double(gi[k]) * gi[k];
    power_q += double(gq[k]) * gq[k];
    cross += double(gi[k]) * gq[k];
  }
  double n = double(gi.size());
  check(std::fabs(power_i / n - (4.0 + 1.0 / 12)) < 0.1, "noise variance of I");
  check(std::fabs(power_q / n - (4.0 + 1.0 / 12)) < 0.1, "noise variance of Q");
  check(std::fabs(sum_i / n) < 0.03 && std::fabs(sum_q / n) < 0.03, "noise mean");
  check(std::fabs(cross / n) < 0.05, "I and Q independent");
  int low = 8, high = -9;
  for (int v : gi) {
    low = std::min(low, v);
    high = std::max(high, v);
  }
  check(low >= -8 && high <= 7, "samples within -8 to 7");

  // Amplitude from C/N0 = A^2 fs / (2 sigma^2): 50 dB-Hz at sigma 1
  csl::siggen::Generator level(1);
  csl::siggen::Satellite sat;
  sat.cn0_dbhz = 50.0;
  double expected = std::sqrt(2.0 * 1e5 / csl::siggen::kSampleRate);
  check(std::fabs(level.amplitude(sat) - expected) < 1e-12, "amplitude from C/N0");

  // Data bit flip in the middle of chip 1,500 with a one-chip code
  csl::siggen::Generator bits(1);
  bits.sigma = 0.0;
  sat.data_chips = {1};
  sat.amplitude = 1.0;
  sat.data_bits = {0, 1};
  sat.chips_per_bit = 1000.0;
  sat.bit_offset = 500.0;
  sat.code_phase = 0.0;
  sat.code_rate = 1.023e6;
  sat.doppler = 0.0;
  sat.carrier_phase = 0.0;
  bits.add(sat);
  double before_i, before_q, after_i, after_q;
  uint64_t flip = uint64_t(std::ceil(1500.0 / 1.023e6 * csl::siggen::kSampleRate));
  bits.signal(flip - 1, before_i, before_q);
  bits.signal(flip, after_i, after_q);
  check(before_i > 0.99 && after_i < -0.99, "data bit flips at its chip");
  bits.signal(uint64_t(std::ceil(499.9 / 1.023e6 * csl::siggen::kSampleRate)), before_i, before_q);
  check(before_i < -0.99, "bit before the offset is the last of the sequence");
}

// Fixed memory code case file

const char kCaseName[] = "boc11_seed21_1023.hex";

csl::codes::CodeSetup case_code() { return csl::codes::boc_memory(21, 1023, 1, false, 0x200); }

std::string cases_dir() {
  if (const char *dir = std::getenv("CSL_CASES_DIR")) return dir;
  std::string source = __FILE__;
  size_t slash = source.find_last_of('/');
  std::string here = slash == std::string::npos ? "." : source.substr(0, slash);
  return here + "/../../tests/cases";
}

void test_case_file() {
  csl::codes::CodeSetup stored;
  std::string path = cases_dir() + "/" + kCaseName;
  bool loaded = csl::codes::load_memory(path, stored);
  check(loaded, "case file " + path + " readable");
  if (!loaded) return;
  check(stored.memory == case_code().memory, "case file matches the code library");
}

// Correlator against a floating-point correlation

struct CorrelationSetup {
  csl::codes::CodeSetup code;
  double chip_rate = 1.023e6;
  int sequence_epochs = 1;  // the generator's chip vectors cover this many epochs
  double pilot_weight = 1.0;
  double data_weight = 0.0;
  double pilot_phase = 0.0;
  std::vector<int> offsets;  // channel code offsets in 1/8 chip
  double amplitude = 2.6;
  double sigma = 0.0;
  double cn0_dbhz = 0.0;  // used with noise instead of the amplitude
  double scale = 1.0;
  double epochs = 3.2;
  uint64_t seed = 3;
  // Data bits, with bit_offset in chips from the arm epoch
  std::vector<int8_t> data_bits;
  double chips_per_bit = 20460.0;
  double bit_offset = 0.0;
};

struct CorrelationRun {
  std::vector<std::vector<csl::DumpFields>> dumps;  // per channel
  std::vector<double> magnitude, angle;              // prompt of the second dump
  double float_angle = 0.0;                          // aligned channel, floating point
};

std::vector<int> all_offsets() {
  std::vector<int> offsets;
  for (int o = -8; o <= 8; ++o) offsets.push_back(o);
  return offsets;
}

// A signal with 1,234.5 Hz Doppler and a 0.3-cycle phase whose chip 0 arrives
// 100 samples after the start block. Channel c starts offsets[c]/8 chip off
// the signal with NCO words that match its rate, Doppler and phase exactly.
CorrelationRun correlate_signal(const CorrelationSetup &config) {
  const csl::codes::CodeSetup &code = config.code;
  const double fs = csl::siggen::kSampleRate;
  const double length = code.setup.code_len;
  const int64_t sequence = int64_t(code.setup.code_len) * config.sequence_epochs;
  csl::siggen::Generator generator(config.seed);
  generator.sigma = config.sigma;
  generator.scale = config.scale;
  csl::siggen::Satellite sat;
  sat.pilot_chips = csl::codes::chip_sequence(code, false, sequence);
  sat.data_chips = csl::codes::chip_sequence(code, true, sequence);
  sat.pilot_weight = config.pilot_weight;
  sat.data_weight = config.data_weight;
  sat.pilot_phase = config.pilot_phase;
  sat.boc_log2 = code.setup.boc_log2;
  sat.amplitude = config.cn0_dbhz > 0.0 ? 0.0 : config.amplitude;
  sat.data_bits = config.data_bits;
  sat.chips_per_bit = config.chips_per_bit;
  sat.bit_offset = 5.0 * double(sequence) + config.bit_offset;
  sat.cn0_dbhz = config.cn0_dbhz;

  const uint32_t rate = uint32_t(std::llround(config.chip_rate / fs * 4294967296.0));
  const double chip_rate = double(rate) / 4294967296.0 * fs;
  const uint32_t freq = uint32_t(int32_t(std::llround(1234.5 / fs * 4294967296.0)));
  const uint64_t b = 10;
  const uint64_t start = 16 * b;
  sat.code_rate = chip_rate;
  sat.code_phase = -(double(start) * chip_rate / fs) + 5.0 * double(sequence) -
                   100.0 * chip_rate / fs;
  sat.doppler = double(int32_t(freq)) / 4294967296.0 * fs;
  sat.carrier_phase = 0.3;
  generator.add(sat);

  Bench bench;
  std::vector<int> gi, gq;
  bench.source = [&](uint64_t n, int &i, int &q) {
    if (gi.size() <= n) {
      std::vector<int> ni, nq;
      generator.generate(size_t(n + 1 - gi.size() + 4096), ni, nq);
      gi.insert(gi.end(), ni.begin(), ni.end());
      gq.insert(gq.end(), nq.begin(), nq.end());
    }
    i = gi[size_t(n)];
    q = gq[size_t(n)];
  };
  Position p = bench.before(1);
  // No DC removal without noise, so the samples go straight through
  if (config.sigma == 0.0) bench.write(reg::kIcCtrl, 0, p);
  for (auto &w : csl::codes::memory_writes(code)) bench.write(w.first, w.second, p);
  csl::Setup setup = code.setup;
  setup.interval_epochs = 1;
  setup.sum_shift = 0;
  bench.staging(setup, p);

  const double gen_position = std::fmod(generator.code_position(sat, start), length);
  const double carrier_start = generator.carrier_cycles(sat, start);
  const uint32_t phase = uint32_t(std::llround(std::fmod(carrier_start, 1.0) * 4294967296.0));
  const int channels = int(config.offsets.size());
  for (int c = 0; c < channels; ++c) {
    double position = std::fmod(gen_position + config.offsets[size_t(c)] / 8.0 + length, length);
    uint64_t fixed = uint64_t(std::llround(position * 4294967296.0));
    uint32_t chip = uint32_t(fixed >> 32) % uint32_t(length);
    check_eq("correlator start", bench.start(c, b, phase, freq, rate, chip, uint32_t(fixed), p), 0);
  }
  const double samples_per_epoch = length / chip_rate * fs;
  bench.at(int64_t(b + uint64_t(config.epochs * samples_per_epoch / 16)), csl::kChannels);

  CorrelationRun run;
  int aligned = -1;
  for (int c = 0; c < channels; ++c) {
    run.dumps.push_back(dumps_of(bench.model, c));
    const auto &dumps = run.dumps.back();
    check(dumps.size() >= 2, "correlator dumps for channel " + std::to_string(c));
    if (dumps.size() < 2) return CorrelationRun{};
    double pi_sum = dumps[1].sums[2][0], pq_sum = dumps[1].sums[2][1];
    run.magnitude.push_back(std::hypot(pi_sum, pq_sum));
    run.angle.push_back(std::atan2(pq_sum, pi_sum));
    if (config.offsets[size_t(c)] == 0) aligned = c;
  }
  if (aligned < 0) return run;

  // Floating-point correlation of the aligned channel's second interval
  const auto &dumps = run.dumps[size_t(aligned)];
  double float_i = 0.0, float_q = 0.0;
  for (uint64_t n = dumps[0].boundary; n < dumps[1].boundary; ++n) {
    double cycles = double(phase) / 4294967296.0 +
                    double(n - start) * double(int32_t(freq)) / 4294967296.0;
    double code_position = generator.code_position(sat, n);
    int64_t index = int64_t(std::floor(code_position)) % sequence;
    double chip = sat.pilot_chips[size_t(index)];
    if (sat.boc_log2) {
      double fraction = code_position - std::floor(code_position);
      if (int64_t(std::floor(fraction * double(1 << sat.boc_log2))) & 1) chip = -chip;
    }
    double re = gi[size_t(n)], im = gq[size_t(n)];
    double c = std::cos(2 * M_PI * cycles), s = std::sin(2 * M_PI * cycles);
    float_i += chip * (re * c + im * s);
    float_q += chip * (im * c - re * s);
  }
  run.float_angle = std::atan2(float_q, float_i);
  return run;
}

void test_correlator() {
  CorrelationSetup config;
  config.code = csl::codes::gps_ca(5);
  config.offsets = all_offsets();
  CorrelationRun run = correlate_signal(config);
  if (run.magnitude.size() != config.offsets.size()) return;
  const auto &m = run.magnitude;
  for (size_t c = 0; c < m.size(); ++c) {
    std::printf("C/A offset %+d/8 chip: prompt magnitude %.0f, phase %.2f deg\n",
                config.offsets[c], m[c], run.angle[c] * 180.0 / M_PI);
  }
  size_t best = 0;
  for (size_t c = 1; c < m.size(); ++c) {
    if (m[c] > m[best]) best = c;
  }
  check_eq("prompt peak at the signal's code phase", best, 8);
  check(m[0] < 0.1 * m[8] && m[16] < 0.1 * m[8], "prompt one chip off is small");
  check(std::fabs(m[4] / m[8] - 0.5) < 0.05, "prompt half a chip early");
  check(std::fabs(m[12] / m[8] - 0.5) < 0.05, "prompt half a chip late");
  const csl::DumpFields &aligned = run.dumps[8][1];
  double early = std::hypot(aligned.sums[1][0], aligned.sums[1][1]);
  double late = std::hypot(aligned.sums[3][0], aligned.sums[3][1]);
  check(std::fabs(early - late) < 0.03 * m[8], "early and late balance");
  double degrees = 180.0 / M_PI;
  check(std::fabs(run.angle[8]) * degrees < 3.0,
        "prompt phase within 3 degrees of the generated phase (got " +
            std::to_string(run.angle[8] * degrees) + ")");
  check(std::fabs(run.float_angle - run.angle[8]) * degrees < 3.0,
        "prompt phase matches the floating-point correlation");
}

void test_boc_correlator() {
  CorrelationSetup config;
  config.code = case_code();
  config.offsets = all_offsets();
  CorrelationRun run = correlate_signal(config);
  if (run.magnitude.size() != config.offsets.size()) return;
  // Project each prompt on the aligned prompt: BOC(1,1) gives 1 - 3|tau|
  const csl::DumpFields &aligned = run.dumps[8][1];
  double ai = aligned.sums[2][0], aq = aligned.sums[2][1];
  double norm = ai * ai + aq * aq;
  std::vector<double> shape;
  for (const auto &dumps : run.dumps) {
    shape.push_back((dumps[1].sums[2][0] * ai + dumps[1].sums[2][1] * aq) / norm);
  }
  for (size_t c = 0; c < shape.size(); ++c) {
    std::printf("BOC(1,1) offset %+d/8 chip: normalised prompt %.3f\n", config.offsets[c],
                shape[c]);
  }
  check(std::fabs(shape[4] + 0.5) < 0.08, "BOC side peak half a chip early");
  check(std::fabs(shape[12] + 0.5) < 0.08, "BOC side peak half a chip late");
  check(std::fabs(shape[6] - 0.25) < 0.08, "BOC quarter chip early");
  check(std::fabs(shape[10] - 0.25) < 0.08, "BOC quarter chip late");
  check(std::fabs(run.float_angle - run.angle[8]) * 180.0 / M_PI < 3.0,
        "BOC prompt phase matches the floating-point correlation");
}

// L5 with I5 and NH10 on I and Q5 with NH20 on Q, through the model
void test_l5_correlator() {
  CorrelationSetup config;
  config.code = csl::codes::gps_l5(csl::codes::l5_xb_state(266), csl::codes::l5_xb_state(1701));
  config.chip_rate = 10.23e6;
  config.sequence_epochs = 20;
  config.data_weight = 1.0;
  config.pilot_weight = 1.0;
  config.pilot_phase = 0.25;
  config.offsets = {-8, 0, 8};
  config.epochs = 12.2;
  CorrelationRun run = correlate_signal(config);
  if (run.dumps.size() != 3) return;
  double degrees = 180.0 / M_PI;
  // Every dump after the first: pilot prompt at +90 degrees, data prompt at 0
  bool pilot_ok = true, data_ok = true;
  for (size_t k = 1; k < run.dumps[1].size(); ++k) {
    const csl::DumpFields &d = run.dumps[1][k];
    double pilot = std::atan2(d.sums[2][1], d.sums[2][0]) * degrees;
    double data = std::atan2(d.sums[5][1], d.sums[5][0]) * degrees;
    double ratio = std::hypot(d.sums[5][0], d.sums[5][1]) / std::hypot(d.sums[2][0], d.sums[2][1]);
    pilot_ok &= std::fabs(pilot - 90.0) < 3.0;
    data_ok &= std::fabs(data) < 3.0 && std::fabs(ratio - 1.0) < 0.05;
  }
  check(run.dumps[1].size() >= 11, "L5 dumps over 11 epochs");
  check(pilot_ok, "L5 Q5 prompt at +90 degrees in every epoch (NH20 wiped)");
  check(data_ok, "L5 I5 prompt at 0 degrees in every epoch (NH10 wiped)");
  check(run.magnitude[0] < 0.1 * run.magnitude[1] && run.magnitude[2] < 0.1 * run.magnitude[1],
        "L5 one chip off is small");
}

// L2C: CM on even chips, CL on odd chips, through the model
void test_l2c_correlator() {
  CorrelationSetup config;
  config.code = csl::codes::gps_l2c(0x1234567, 0x2345678);
  config.sequence_epochs = 4;
  config.data_weight = 1.0;
  config.pilot_weight = 1.0;
  config.offsets = {-8, 0, 8};
  config.epochs = 2.2;
  CorrelationRun run = correlate_signal(config);
  if (run.dumps.size() != 3) return;
  const csl::DumpFields &d = run.dumps[1][1];
  double degrees = 180.0 / M_PI;
  double pilot = std::atan2(d.sums[2][1], d.sums[2][0]) * degrees;
  double data = std::atan2(d.sums[5][1], d.sums[5][0]) * degrees;
  double ratio = std::hypot(d.sums[5][0], d.sums[5][1]) / std::hypot(d.sums[2][0], d.sums[2][1]);
  check(std::fabs(pilot) < 3.0, "L2C CL prompt phase");
  check(std::fabs(data) < 3.0, "L2C CM prompt phase");
  check(std::fabs(ratio - 1.0) < 0.05, "L2C CM and CL prompts equal");
  check(run.magnitude[0] < 0.1 * run.magnitude[1] && run.magnitude[2] < 0.1 * run.magnitude[1],
        "L2C one chip off is small");
}

// A data bit flip in the middle of the second interval
void test_data_bit_flip() {
  CorrelationSetup config;
  config.code = csl::codes::gps_ca(12);
  config.pilot_weight = 0.0;
  config.data_weight = 1.0;
  config.offsets = {0};
  config.epochs = 4.2;
  config.data_bits = {0, 1};
  config.chips_per_bit = 1.0e6;
  config.bit_offset = 1023.0 + 511.5;
  CorrelationRun run = correlate_signal(config);
  if (run.dumps.size() != 1 || run.dumps[0].size() < 3) {
    check(false, "data bit dumps");
    return;
  }
  const auto &d = run.dumps[0];
  auto prompt = [&](size_t k) { return std::hypot(d[k].sums[2][0], d[k].sums[2][1]); };
  double dot = double(d[0].sums[2][0]) * d[2].sums[2][0] + double(d[0].sums[2][1]) * d[2].sums[2][1];
  check(prompt(1) < 0.05 * prompt(2), "prompt cancels over the flip");
  check(dot < -0.95 * prompt(0) * prompt(2), "prompt turns by 180 degrees across the flip");
  check(d[1].sums[5][0] == d[1].sums[2][0] && d[1].sums[5][1] == d[1].sums[2][1],
        "data prompt equals prompt for C/A");
}

// C/N0 estimated from noisy dumps against the generator's setting
void test_cn0() {
  CorrelationSetup config;
  config.code = csl::codes::gps_ca(9);
  config.offsets = {0, 300 * 8};
  config.sigma = 1.0;
  config.scale = 2.0;
  config.cn0_dbhz = 45.0;
  config.epochs = 41.5;
  config.seed = 17;
  CorrelationRun run = correlate_signal(config);
  if (run.dumps.size() != 2) return;
  // Signal power from the mean prompt, noise from its scatter: the NCO
  // matches the signal exactly, so the prompt only moves with the noise
  const auto &dumps = run.dumps[0];
  size_t count = dumps.size() - 1;
  double mean_i = 0.0, mean_q = 0.0;
  for (size_t k = 1; k < dumps.size(); ++k) {
    mean_i += dumps[k].sums[2][0];
    mean_q += dumps[k].sums[2][1];
  }
  mean_i /= double(count);
  mean_q /= double(count);
  double noise = 0.0;
  for (size_t k = 1; k < dumps.size(); ++k) {
    double di = dumps[k].sums[2][0] - mean_i, dq = dumps[k].sums[2][1] - mean_q;
    noise += di * di + dq * dq;
  }
  noise /= double(count - 1);
  double signal = mean_i * mean_i + mean_q * mean_q - noise / double(count);
  double period = 1023.0 / 1.023e6;
  double estimate = 10.0 * std::log10(signal / noise / period);
  std::printf("C/N0 set 45.0 dB-Hz, estimated %.2f dB-Hz from %zu dumps\n", estimate, count);
  // Two-bit requantization costs about 0.5 to 1 dB, and 40 dumps leave
  // about 0.7 dB of scatter
  check(estimate > 42.5 && estimate < 46.0, "C/N0 estimate near the generator's setting");
}

// Dumps against a per-sample evaluation, random setups

struct DirectDump {
  uint64_t boundary;
  int64_t sums[csl::kCorrelators][2];
  uint32_t start_phase;
  bool saturated;
};

// Every sample is evaluated on its own from the unreduced code position, so
// blocks, context words and the chip window play no part.
std::vector<DirectDump> direct_dumps(const csl::codes::CodeSetup &code, uint64_t start_block,
                                     uint32_t phase, uint32_t freq, uint32_t rate,
                                     uint32_t chip, uint32_t frac,
                                     const std::vector<int> &in_i, const std::vector<int> &in_q) {
  const csl::Setup &s = code.setup;
  const i128 period = i128(s.code_len) << 32;
  const i128 start_position = (i128(chip) << 32) | frac;
  auto floor_div = [](i128 a, i128 b) {
    i128 q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) --q;
    return q;
  };
  const i128 before = floor_div(start_position - rate, period);
  const i128 arm_chip = (before + 1) * i128(s.code_len);
  const uint64_t first = start_block * 16;
  const uint64_t total = in_i.size();
  std::vector<int8_t> pilot = csl::codes::chip_sequence(code, false, int64_t(total) + 64);
  std::vector<int8_t> data = csl::codes::chip_sequence(code, true, int64_t(total) + 64);
  const int64_t offsets[csl::kCorrelators] = {s.offset_very_early, s.offset_early, 0,
                                               -int64_t(s.offset_early),
                                               -int64_t(s.offset_very_early), 0};

  std::vector<DirectDump> dumps;
  bool armed = false;
  int epochs_in_interval = 0;
  int64_t block_sums[csl::kCorrelators][2] = {};
  DirectDump open{};
  uint64_t segment_block = 0;
  auto round_even = [&](int64_t q) {
    return int64_t(std::nearbyint(std::ldexp(double(q), -s.sum_shift)));
  };
  auto flush_segment = [&]() {
    for (int c = 0; c < csl::kCorrelators; ++c) {
      for (int part = 0; part < 2; ++part) {
        int64_t value = open.sums[c][part] + round_even(block_sums[c][part]);
        if (value > (1 << 23) - 1) {
          value = (1 << 23) - 1;
          open.saturated = true;
        } else if (value < -(1 << 23)) {
          value = -(1 << 23);
          open.saturated = true;
        }
        open.sums[c][part] = value;
        block_sums[c][part] = 0;
      }
    }
  };

  for (uint64_t n = first; n < total; ++n) {
    const uint64_t rel = n - first;
    const i128 position = start_position + i128(rel) * rate;
    const bool epoch = floor_div(position, period) > floor_div(position - rate, period);
    const uint32_t carrier = uint32_t(uint64_t(phase) + uint64_t(rel) * uint64_t(int64_t(int32_t(freq))));
    const uint64_t block = n / 16;

    if (armed && block != segment_block) {
      flush_segment();
      segment_block = block;
    }
    if (epoch) {
      if (armed && ++epochs_in_interval == s.interval_epochs) {
        flush_segment();
        open.boundary = n;
        dumps.push_back(open);
        epochs_in_interval = 0;
        open = DirectDump{};
        open.start_phase = carrier;
      } else if (!armed) {
        armed = true;
        open.start_phase = carrier;
      }
      segment_block = block;
    }
    if (!armed) continue;

    int v_i = (in_i[n] < 0 ? -1 : 1) * ((in_i[n] != 0 && !s.one_bit) ? 3 : 1);
    int v_q = (in_q[n] < 0 ? -1 : 1) * ((in_q[n] != 0 && !s.one_bit) ? 3 : 1);
    double angle = 2.0 * M_PI * (double(carrier >> 27) + 0.5) / 32.0;
    int c = int(std::lround(7 * std::cos(angle)));
    int sn = int(std::lround(7 * std::sin(angle)));
    if (s.one_bit) {
      c = c < 0 ? -1 : 1;
      sn = sn < 0 ? -1 : 1;
    }
    int w_i = v_i * c + v_q * sn;
    int w_q = v_q * c - v_i * sn;
    for (int o = 0; o < csl::kCorrelators; ++o) {
      i128 x = position + i128(offsets[o]) * (i128(1) << 27);
      i128 m = floor_div(x, i128(1) << 32) - arm_chip;
      int r = 0;
      if (m >= 0) r = (o == csl::kCorrelators - 1 ? data : pilot)[size_t(m)];
      if (s.boc_log2 && ((uint64_t(x) >> (32 - s.boc_log2)) & 1)) r = -r;
      block_sums[o][0] += w_i * r;
      block_sums[o][1] += w_q * r;
    }
  }
  return dumps;
}

void test_random_against_direct() {
  std::mt19937_64 random(2024);
  const uint64_t kSamples = 3000 * 16;
  std::vector<int> in_i(kSamples), in_q(kSamples);
  for (uint64_t n = 0; n < kSamples; ++n) {
    in_i[n] = int(random() % 16) - 8;
    in_q[n] = int(random() % 16) - 8;
  }
  Bench bench;
  bench.source = [&](uint64_t n, int &i, int &q) {
    i = in_i[n];
    q = in_q[n];
  };
  Position p = bench.before(1);
  bench.write(reg::kIcCtrl, 0, p);  // T = 0xC0: every non-zero sample has its magnitude bit

  // One SRAM image shared by every memory code
  csl::codes::CodeSetup memory;
  memory.memory.resize(csl::kCodeMemWords);
  for (uint32_t &word : memory.memory) word = uint32_t(random());
  for (auto &w : csl::codes::memory_writes(memory)) bench.write(w.first, w.second, p);

  struct Run {
    csl::codes::CodeSetup code;
    uint64_t block;
    uint32_t phase, freq, rate, chip, frac;
  };
  std::vector<Run> runs;
  const int kChannels = 40;
  for (int c = 0; c < kChannels; ++c) {
    Run run;
    run.code.memory = memory.memory;
    csl::Setup &s = run.code.setup;
    s.code_len = 16 + uint32_t(random() % 300);
    for (auto &lfsr : s.lfsr) {
      lfsr.stages = uint8_t(1 + random() % 27);
      lfsr.taps = uint32_t(random()) & 0x7FFFFFF;
      lfsr.init = uint32_t(random()) & 0x7FFFFFF;
      lfsr.mask_pilot = uint32_t(random()) & 0x7FFFFFF;
      lfsr.mask_data = uint32_t(random()) & 0x7FFFFFF;
      lfsr.short_len = (random() % 3 == 0) ? uint32_t(1 + random() % 700) : 0;
      lfsr.galois = random() & 1;
      lfsr.epoch_reset = random() & 1;
    }
    s.pilot_mem = random() % 3 == 0;
    s.data_mem = random() % 3 == 0;
    s.mux = random() % 3 == 0;
    if (s.mux) {
      // Under multiplexing each LFSR may feed only its own stream
      s.lfsr[0].mask_data = 0;
      s.lfsr[1].mask_pilot = 0;
    }
    s.boc_log2 = uint8_t(random() % 5);
    s.mem_base_pilot = uint16_t(random() % 4096);
    s.mem_base_data = uint16_t(random() % 4096);
    for (int w = 0; w < 4; ++w) {
      s.sec_pilot[size_t(w)] = uint32_t(random());
      s.sec_data[size_t(w)] = uint32_t(random());
    }
    s.sec_pilot_len = uint8_t(random() % 129);
    s.sec_pilot_init = s.sec_pilot_len ? uint8_t(random() % s.sec_pilot_len) : 0;
    s.sec_data_len = uint8_t(random() % 129);
    s.sec_data_init = s.sec_data_len ? uint8_t(random() % s.sec_data_len) : 0;
    s.offset_early = uint8_t(1 + random() % 16);
    s.offset_very_early = uint8_t(1 + random() % 16);
    s.interval_epochs = uint8_t(1 + random() % 4);
    s.sum_shift = uint8_t(random() % 3);
    s.one_bit = random() % 4 == 0;
    run.block = 2 + random() % 50;
    run.phase = uint32_t(random());
    run.freq = uint32_t(random());
    run.rate = uint32_t(0x10000000 + random() % (uint64_t(csl::kRateMax) - 0x10000000 + 1));
    run.chip = uint32_t(random() % s.code_len);
    run.frac = uint32_t(random());
    if (c % 8 == 0) {
      // Arm epoch on the start block's first sample
      run.chip = 0;
      run.frac = uint32_t(random() % run.rate);
    }
    bench.staging(s, p);
    check_eq("random start " + std::to_string(c),
             bench.start(c, run.block, run.phase, run.freq, run.rate, run.chip, run.frac, p), 0);
    runs.push_back(run);
  }
  bench.at(int64_t(kSamples / 16) - 1, csl::kChannels);

  int compared = 0;
  for (int c = 0; c < kChannels; ++c) {
    const Run &run = runs[size_t(c)];
    auto expected = direct_dumps(run.code, run.block, run.phase, run.freq, run.rate, run.chip,
                                 run.frac, in_i, in_q);
    auto actual = dumps_of(bench.model, c);
    check_eq("random dumps count ch" + std::to_string(c), actual.size(), expected.size());
    size_t count = std::min(actual.size(), expected.size());
    bool same = true;
    for (size_t k = 0; k < count; ++k) {
      const DirectDump &e = expected[k];
      const csl::DumpFields &a = actual[k];
      same &= a.boundary == e.boundary && a.start_phase == e.start_phase &&
              a.saturated == e.saturated && a.first == (k == 0);
      for (int o = 0; o < csl::kCorrelators; ++o) {
        same &= a.sums[o][0] == e.sums[o][0] && a.sums[o][1] == e.sums[o][1];
      }
      if (!same) {
        std::printf("channel %d dump %zu differs (boundary %llu/%llu)\n", c, k,
                    (unsigned long long)a.boundary, (unsigned long long)e.boundary);
        break;
      }
      ++compared;
    }
    check(same, "random dumps match the direct evaluation ch" + std::to_string(c));
  }
  std::printf("random setups: %d dumps compared with the direct evaluation\n", compared);
}

// Random commands on every channel: the model must not stop, and the record
// streams must stay ordered

void test_command_fuzz() {
  std::mt19937_64 random(99);
  Bench bench;
  bench.source = [&](uint64_t, int &i, int &q) {
    i = int(random() % 16) - 8;
    q = int(random() % 16) - 8;
  };
  Position p = bench.before(1);
  for (uint32_t w = 0; w < csl::kCodeMemWords; ++w) {
    bench.write(uint16_t(reg::kCodeMem + 4 * w), uint32_t(random()), p);
  }
  bench.write(reg::kStbCmpLo, 200, p);
  bench.write(reg::kStbPeriod, 16 * 37, p);
  bench.write(reg::kStbCtrl, 3, p);
  const int64_t kBlocks = 3000;
  std::string error;
  try {
    for (int64_t block = 1; block < kBlocks; ++block) {
      for (int action = int(random() % 4); action > 0; --action) {
        Position when = bench.at(block, int(random() % (csl::kChannels + 1)));
        int channel = int(random() % csl::kChannels);
        switch (random() % 6) {
          case 0: {
            csl::codes::CodeSetup code = csl::codes::gps_ca(int(1 + random() % 32));
            code.setup.code_len = 16 + uint32_t(random() % 1100);
            code.setup.interval_epochs = uint8_t(1 + random() % 3);
            code.setup.sum_shift = uint8_t(random() % 3);
            code.setup.boc_log2 = uint8_t(random() % 5);
            code.setup.mux = random() & 1;
            if (code.setup.mux) {
              code.setup.lfsr[0].mask_data = 0;
              code.setup.lfsr[1].mask_pilot = 0;
            }
            code.setup.pilot_mem = random() & 1;
            bench.staging(code.setup, when);
            bench.start(channel, uint64_t(block + 1 + int64_t(random() % 20)), uint32_t(random()),
                        uint32_t(random()), uint32_t(random() % (uint64_t(csl::kRateMax) + 1)),
                        uint32_t(random() % 16), uint32_t(random()), when);
            break;
          }
          case 1:
            bench.write(reg::kStCarrFreq, uint32_t(random()), when);
            bench.write(reg::kStCodeRate, uint32_t(random() % (uint64_t(csl::kRateMax) + 1)), when);
            bench.write(reg::kStInterval, uint32_t(1 + random() % 20) | uint32_t(random() % 3) << 12, when);
            bench.write(reg::kStCorr, uint32_t(1 + random() % 16) | uint32_t(1 + random() % 16) << 8, when);
            bench.write(reg::kStMask, uint32_t(random() % 32), when);
            bench.command(channel, csl::Op::Commit, when);
            break;
          case 2: bench.command(channel, csl::Op::Stop, when); break;
          case 3: bench.command(channel, csl::Op::Abort, when); break;
          case 4: {
            uint32_t data = 0;
            bench.model.read(uint16_t(random() % 0x8000) & 0xFFFC, data, when);
            break;
          }
          default: bench.model.meas_done(when); break;
        }
      }
    }
    bench.at(kBlocks, csl::kChannels);
  } catch (const std::exception &e) {
    error = e.what();
  }
  check(error.empty(), "command fuzz runs without an exception " + error);

  bool dump_order = true;
  std::vector<uint64_t> last_boundary(csl::kChannels, 0);
  for (size_t k = 0; k < bench.model.dump_records.size(); ++k) {
    csl::DumpFields f = bench.model.dump_records[k].dump();
    dump_order &= f.seq == k && f.type == 1 && f.boundary > last_boundary[f.channel];
    last_boundary[f.channel] = f.boundary;
  }
  bool meas_order = bench.model.meas_records.size() % csl::kChannels == 0;
  for (size_t k = 0; k < bench.model.meas_records.size(); ++k) {
    csl::MeasFields f = bench.model.meas_records[k].meas();
    meas_order &= f.seq == k && f.channel == k % csl::kChannels &&
                  f.strobe_index == k / csl::kChannels;
  }
  std::printf("command fuzz: %zu dumps, %zu measurement records, %u refusals\n",
              bench.model.dump_records.size(), bench.model.meas_records.size(),
              bench.model.refuse_count());
  check(!bench.model.dump_records.empty(), "command fuzz produced dumps");
  check(dump_order, "dump sequence and per-channel boundaries increase");
  check(meas_order, "measurement records in channel order, one index per strobe");
}

// Start, dumps, strobe and stop with hand-computed values

void test_start_dump_scenario() {
  Bench bench;
  bench.source = [](uint64_t, int &i, int &q) {
    i = 1;
    q = 0;
  };
  Position p = bench.before(1);
  bench.write(reg::kIcCtrl, 0, p);  // DC removal off, T stays 0xC0
  bench.write(uint16_t(reg::kCodeMem + 4 * 0x100), 0, p);
  csl::Setup setup = plain_setup(16);
  setup.interval_epochs = 1;
  setup.sum_shift = 2;
  setup.offset_early = 8;
  setup.offset_very_early = 16;
  bench.staging(setup, p);
  check_eq("start accepted", bench.start(5, 4, 1u << 27, 0, 0x40000000, 15, 0x80000000, p), 0);
  // Channel 6 in one-bit mode without a shift: w = (1 + 1, 1 - 1) = (2, 0)
  csl::Setup one_bit = setup;
  one_bit.one_bit = true;
  one_bit.sum_shift = 0;
  bench.staging(one_bit, p);
  check_eq("one-bit start", bench.start(6, 4, 1u << 27, 0, 0x40000000, 15, 0x80000000, p), 0);
  check_eq("CH_STATUS armed, generation 1", bench.read(uint16_t(reg::kChStatus + 20), p),
           0x1 | (1 << 4));

  // Strobe at sample 100 (block 6, index 4)
  bench.write(reg::kStbCmpLo, 100, p);
  bench.write(reg::kStbCtrl, 1, p);
  check_eq("strobe armed", bench.read(reg::kStbCtrl, p), 1);

  // Snapshot after block 6: block 7 starts at 11.5 chips
  Position p6 = bench.at(6, csl::kChannels);
  bench.write(reg::kCtxSel, 5, p6);
  check_eq("CTX_CARR_PHASE", bench.read(reg::kCtxCarrPhase, p6), 1u << 27);
  check_eq("CTX_CARR_FREQ", bench.read(reg::kCtxCarrFreq, p6), 0);
  check_eq("CTX_CYCLES_LO", bench.read(reg::kCtxCyclesLo, p6), 0);
  check_eq("CTX_CODE_CHIP", bench.read(reg::kCtxCodeChip, p6), 11);
  check_eq("CTX_CODE_FRAC", bench.read(reg::kCtxCodeFrac, p6), 0x80000000u);
  check_eq("CTX_CODE_RATE", bench.read(reg::kCtxCodeRate, p6), 0x40000000u);
  check_eq("CTX_EPOCH", bench.read(reg::kCtxEpoch, p6), 0);

  // Commit of F (same value) after the second boundary, applied in block 13
  Position p10 = bench.at(10, 0);
  bench.write(reg::kStMask, 0x1, p10);
  check_eq("commit accepted", bench.command(5, csl::Op::Commit, p10), 0);
  check_eq("commit pending", (bench.read(uint16_t(reg::kChStatus + 20), p10) >> 8) & 1, 1);
  Position p13 = bench.at(13, 0);
  check_eq("stop accepted", bench.command(5, csl::Op::Stop, p13), 0);
  check_eq("CH_STATUS stopping, version 0 before the apply",
           bench.read(uint16_t(reg::kChStatus + 20), p13) & 0x7FF, 0x4 | (1 << 4) | (1 << 8));
  check_eq("CH_STATUS stopping, version 1 after slot 5 of block 13",
           bench.read(uint16_t(reg::kChStatus + 20), bench.at(13, 6)) & 0x7FF,
           0x4 | (1 << 4) | (1 << 10));
  bench.at(20, csl::kChannels);

  auto dumps = dumps_of(bench.model, 5);
  check_eq("three dumps", dumps.size(), 3);
  if (dumps.size() != 3) return;

  // Interval 1: samples 66 to 129. w = (23, 1) per sample, segments of 14,
  // 16, 16, 16 and 2 samples shifted by 2 with half to even.
  // I: 80 + 92 * 3 + 12 = 368, Q: 4 + 4 * 3 + 0 = 16.
  // Late misses sample 66 (13-sample first segment, I 75, Q 3) and very late
  // samples 66 and 67 (12 samples, I 69, Q 3).
  const int expected_first[6][2] = {{368, 16}, {368, 16}, {368, 16},
                                    {363, 15}, {357, 15}, {368, 16}};
  const csl::DumpFields &d0 = dumps[0];
  check_eq("dump 0 type", d0.type, 1);
  check_eq("dump 0 seq", d0.seq, 0);
  check_eq("dump 0 boundary", d0.boundary, 130);
  check_eq("dump 0 flags", flags_of(d0), 0x41);
  check_eq("dump 0 start phase", d0.start_phase, 1u << 27);
  for (int c = 0; c < 6; ++c) {
    check_eq("dump 0 sum " + std::to_string(c) + " I", d0.sums[c][0], expected_first[c][0]);
    check_eq("dump 0 sum " + std::to_string(c) + " Q", d0.sums[c][1], expected_first[c][1]);
  }
  const csl::DumpFields &d1 = dumps[1];
  check_eq("dump 1 boundary", d1.boundary, 194);
  check_eq("dump 1 flags", flags_of(d1), 0x01);
  for (int c = 0; c < 6; ++c) {
    check_eq("dump 1 sum I", d1.sums[c][0], 368);
    check_eq("dump 1 sum Q", d1.sums[c][1], 16);
  }
  // Last dump: version 1, LAST, FREQ_COMMIT
  const csl::DumpFields &d2 = dumps[2];
  check_eq("dump 2 boundary", d2.boundary, 258);
  check_eq("dump 2 flags", flags_of(d2), 0x2D);
  // Channel 6's dumps interleave: 5, 6, 5, 6, 5
  check_eq("dump 2 seq", d2.seq, 4);
  check_eq("dump 2 P I", d2.sums[2][0], 368);
  const Record &raw = bench.model.dump_records[4];
  check_eq("raw record is channel 5's last", raw.bytes[1], 5);
  check_eq("raw flags byte", raw.bytes[2], 0x2D);
  for (int k = 56; k < 64; ++k) check_eq("dump reserved byte", raw.bytes[k], 0);
  check_eq("dump byte 3", raw.bytes[3], 0);

  auto one_bit_dumps = dumps_of(bench.model, 6);
  check(!one_bit_dumps.empty(), "one-bit dump");
  if (!one_bit_dumps.empty()) {
    check_eq("one-bit P I", one_bit_dumps[0].sums[2][0], 128);
    check_eq("one-bit P Q", one_bit_dumps[0].sums[2][1], 0);
    check_eq("one-bit L I", one_bit_dumps[0].sums[3][0], 126);
    check_eq("one-bit VL I", one_bit_dumps[0].sums[4][0], 124);
  }

  Position end = bench.at(21, 0);
  check_eq("stopped after LAST", bench.read(uint16_t(reg::kChStatus + 20), end) & 7, 0);

  // Measurement: 96 records, channel 5 at sample 100 = block 6 index 4,
  // a = 7.5 + 1.0 = 8.5 chips
  check_eq("meas records", bench.model.meas_records.size(), 96);
  for (const Record &r : bench.model.meas_records) {
    csl::MeasFields m = r.meas();
    check_eq("meas type", m.type, 2);
    check_eq("meas strobe", m.strobe, 100);
    check_eq("meas index", m.strobe_index, 0);
    check_eq("meas seq", m.seq, m.channel);
    if (m.channel == 5) {
      check_eq("meas flags", r.bytes[2], 0x0D);
      check_eq("meas chip", m.code_chip, 8);
      check_eq("meas frac", m.code_frac, 0x80000000u);
      check_eq("meas epoch", m.epoch, 0);
      check_eq("meas rate", m.code_rate, 0x40000000u);
      check_eq("meas phase", m.carr_phase, 1u << 27);
      check_eq("meas freq", m.carr_freq, 0);
      check_eq("meas cycles", m.carr_cycles, 0);
    } else if (m.channel != 6) {
      check_eq("meas stopped flags", r.bytes[2], 0);
      check_eq("meas stopped chip", m.code_chip, 0);
      check_eq("meas stopped rate", m.code_rate, 0);
    }
  }
  check_eq("STB_COUNT", bench.read(reg::kStbCount, end), 1);
  check_eq("STB_LAST_LO", bench.read(reg::kStbLastLo, end), 100);
  check_eq("strobe disarmed", bench.read(reg::kStbCtrl, end), 0);
  check_eq("IRQ strobe bit", bench.read(reg::kIrqStatus, end) & csl::irq::kStrobe, csl::irq::kStrobe);

  // Restart takes generation 2
  check_eq("restart", bench.start(5, 40, 0, 0, 0x40000000, 0, 0, end), 0);
  check_eq("generation 2", (bench.read(uint16_t(reg::kChStatus + 20), end) >> 4) & 3, 2);
}

// Meeting points of commands and slots

void test_meeting_points() {
  Bench bench;
  bench.source = [](uint64_t, int &i, int &q) {
    i = 1;
    q = 0;
  };
  Position p = bench.before(1);
  bench.write(uint16_t(reg::kCodeMem + 4 * 0x100), 0, p);
  csl::Setup setup = plain_setup(16);
  bench.staging(setup, p);
  // Boundaries on samples 66, 130, 194, 258: blocks 4, 8, 12 and 16
  for (int c = 10; c <= 13; ++c) {
    check_eq("meeting start", bench.start(c, 4, 0, 0, 0x40000000, 15, 0x80000000, p), 0);
  }
  bench.write(reg::kStMask, 0x1, p);
  bench.write(reg::kStCarrFreq, 0, p);
  // Commit before channel 10's slot read in block 5: applied there
  check_eq("commit 10", bench.command(10, csl::Op::Commit, bench.at(5, 10)), 0);
  // Commit after channel 11's slot read in block 5: waits for block 9
  check_eq("commit 11", bench.command(11, csl::Op::Commit, bench.at(5, 12)), 0);
  // Stop before channel 12's read in boundary block 8: that dump is last
  check_eq("stop 12", bench.command(12, csl::Op::Stop, bench.at(8, 12)), 0);
  // Stop after channel 13's read in block 8: the next dump is last
  check_eq("stop 13", bench.command(13, csl::Op::Stop, bench.at(8, 14)), 0);
  bench.at(20, csl::kChannels);

  auto d10 = dumps_of(bench.model, 10);
  auto d11 = dumps_of(bench.model, 11);
  auto d12 = dumps_of(bench.model, 12);
  auto d13 = dumps_of(bench.model, 13);
  check(d10.size() >= 2 && d11.size() >= 2, "commit dumps");
  if (d10.size() < 2 || d11.size() < 2) return;
  check(d10[0].setup_version && d10[0].freq_commit, "commit 10 applied before dump 130");
  check(!d10[1].freq_commit, "FREQ_COMMIT only once");
  check(!d11[0].setup_version && !d11[0].freq_commit, "commit 11 not applied before dump 130");
  check(d11[1].setup_version && d11[1].freq_commit, "commit 11 applied before dump 194");
  check_eq("stop 12 dumps", d12.size(), 1);
  check_eq("stop 13 dumps", d13.size(), 2);
  if (d12.size() == 1) check(d12[0].last && d12[0].boundary == 130, "stop 12 last at 130");
  if (d13.size() == 2) check(d13[1].last && d13[1].boundary == 194, "stop 13 last at 194");
}

// Commit of the interval fields, with hand-computed sums

void test_interval_commit() {
  Bench bench;
  bench.source = [](uint64_t, int &i, int &q) {
    i = 1;
    q = 0;
  };
  Position p = bench.before(1);
  bench.write(reg::kIcCtrl, 0, p);
  bench.write(uint16_t(reg::kCodeMem + 4 * 0x100), 0, p);
  csl::Setup setup = plain_setup(16);
  setup.interval_epochs = 1;
  setup.sum_shift = 0;
  bench.staging(setup, p);
  // Epochs on samples 66, 130, 194, 258, 322 with w = (23, 1)
  check_eq("interval start", bench.start(7, 4, 1u << 27, 0, 0x40000000, 15, 0x80000000, p), 0);
  // Block 8 holds the boundary at 130, so a commit before channel 7's slot
  // read in block 9 applies there
  Position p9 = bench.at(9, 0);
  bench.write(reg::kStInterval, 2 | (2 << 12), p9);
  bench.write(reg::kStMask, 0x8, p9);
  check_eq("interval commit", bench.command(7, csl::Op::Commit, p9), 0);
  bench.at(30, csl::kChannels);
  auto dumps = dumps_of(bench.model, 7);
  check_eq("interval commit dumps", dumps.size(), 3);
  if (dumps.size() < 3) return;
  check_eq("dump before the apply", dumps[0].boundary, 130);
  check(!dumps[0].setup_version, "old version at 130");
  // The interval from 130 keeps shift 0 for its first segment (14 samples:
  // 322, 14), then shift 2: blocks 9 to 11 (92, 4 each), block 12 in one
  // piece because 194 no longer closes (92, 4), blocks 13 to 15 (92, 4
  // each), samples 256 and 257 (46 -> 12, 2 -> 0).
  const csl::DumpFields &d = dumps[1];
  check_eq("two-epoch interval boundary", d.boundary, 258);
  check_eq("two-epoch interval flags", flags_of(d), 0x05);
  check_eq("two-epoch P I", d.sums[2][0], 322 + 92 * 7 + 12);
  check_eq("two-epoch P Q", d.sums[2][1], 14 + 4 * 7 + 0);
  check_eq("two-epoch DP I", d.sums[5][0], 322 + 92 * 7 + 12);
  check_eq("next boundary", dumps[2].boundary, 386);
  // A whole interval under shift 2: 80 + 92 * 7 + 12
  check_eq("shift 2 interval P I", dumps[2].sums[2][0], 80 + 92 * 7 + 12);
}

// Accumulator saturation

void test_saturation() {
  Bench bench;
  bench.source = [](uint64_t, int &i, int &q) {
    i = 7;
    q = 7;
  };
  Position p = bench.before(1);
  bench.write(reg::kIcCtrl, 0, p);
  bench.write(uint16_t(reg::kCodeMem + 4 * 0x100), 0, p);
  csl::Setup setup = plain_setup(16);
  bench.staging(setup, p);
  // Index 3: cos 5, sin 4, so w = (3*5 + 3*4, 3*5 - 3*4) = (27, 3).
  // 16 chips at R = 214748 take 320,001 samples, and 27 * 320,001 > 2^23.
  check_eq("saturation start", bench.start(20, 2, 3u << 27, 0, 214748, 0, 0, p), 0);
  bench.at(20100, csl::kChannels);
  auto dumps = dumps_of(bench.model, 20);
  check_eq("saturation dumps", dumps.size(), 1);
  if (dumps.empty()) return;
  const csl::DumpFields &d = dumps[0];
  uint64_t samples = d.boundary - 32;
  check_eq("saturation interval", samples, 320001);
  check(d.saturated, "SAT flag");
  check_eq("P I clamps", d.sums[2][0], (1 << 23) - 1);
  check_eq("P Q exact", d.sums[2][1], int32_t(3 * samples));
}

// Strobes: busy buffer, periodic and on PPS

void test_strobes() {
  Bench bench;
  Position p = bench.before(1);
  bench.write(reg::kMeasRing + reg::kRingCtrl, 1, p);
  bench.write(reg::kStbCmpLo, 100, p);
  bench.write(reg::kStbCtrl, 1, p);
  Position after_first = bench.at(7, 0);
  check_eq("first strobe taken", bench.read(reg::kStbCount, after_first), 1);
  check(bench.model.meas_busy(), "buffer busy");
  bench.write(reg::kStbCmpLo, 200, after_first);
  bench.write(reg::kStbCtrl, 1, after_first);
  Position after_second = bench.at(13, 0);
  check_eq("second strobe refused", bench.read(reg::kStbCount, after_second), 1);
  check_eq("STROBE_REFUSED", bench.read(reg::kErrStatus, after_second) & csl::err::kStrobeRefused,
           csl::err::kStrobeRefused);
  check_eq("refusal counted", bench.read(reg::kRefuseCount, after_second), 1);
  bench.model.meas_done(after_second);
  bench.write(reg::kStbCmpLo, 400, after_second);
  bench.write(reg::kStbCtrl, 1, after_second);
  Position after_third = bench.at(26, 0);
  check_eq("third strobe taken", bench.read(reg::kStbCount, after_third), 2);
  check_eq("records", bench.model.meas_records.size(), 192);
  if (bench.model.meas_records.size() == 192) {
    csl::MeasFields last = bench.model.meas_records.back().meas();
    check_eq("third strobe index", last.strobe_index, 1);
    check_eq("third strobe seq", last.seq, 191);
    check(bench.model.meas_records.back().ring_enabled, "ring enabled on the record");
  }

  // Periodic with the ring disabled: the buffer frees at once
  Bench periodic;
  Position q = periodic.before(1);
  periodic.write(reg::kStbCmpLo, 100, q);
  periodic.write(reg::kStbPeriod, 50, q);
  periodic.write(reg::kStbCtrl, 3, q);
  Position r = periodic.at(20, 0);
  // 100, 150, 200, 250, 300
  check_eq("periodic strobes", periodic.read(reg::kStbCount, r), 5);
  check_eq("STB_LAST", periodic.read(reg::kStbLastLo, r), 300);
  check_eq("MEAS_DROP", periodic.read(reg::kErrStatus, r) & csl::err::kMeasDrop,
           csl::err::kMeasDrop);

  // On PPS
  Bench on_pps;
  Position s = on_pps.before(1);
  on_pps.write(reg::kPpsCmpLo, 300, s);
  on_pps.write(reg::kPpsPeriod, 160, s);
  on_pps.write(reg::kPpsCtrl, 3, s);
  on_pps.write(reg::kStbCtrl, 5, s);
  Position t = on_pps.at(40, 0);
  // PPS at 300 and 460 (block 28), 620 is in block 38
  check_eq("strobes on PPS", on_pps.read(reg::kStbCount, t), 3);
  check_eq("STB_LAST on PPS", on_pps.read(reg::kStbLastLo, t), 620);
}

// Command results, refusals and registers

// Dump rate check of starts and commits (TOO_FAST). At the rate limit of
// 0.375 chip per sample the shortest legal interval of 2,176 samples holds 816
// chips.
void test_dump_rate_check() {
  Bench bench;
  bench.model.dump_rate_check = true;
  Position p = bench.before(1);
  const uint32_t too_fast = uint32_t(csl::Result::TooFast);
  const uint32_t bad_field = uint32_t(csl::Result::BadField);
  const uint32_t fastest = csl::kRateMax;

  auto try_start = [&](int channel, uint32_t length, uint32_t epochs, uint32_t align, uint32_t rate) {
    csl::Setup setup = plain_setup(length);
    setup.interval_epochs = uint8_t(epochs);
    setup.align = uint8_t(align);
    setup.sec_pilot_len = align == 2 ? 4 : 0;
    bench.staging(setup, p);
    return bench.start(channel, 40, 0, 0, rate, 0, 0, p);
  };
  const uint32_t refused_before = bench.read(reg::kRefuseCount, p);
  check_eq("C/A at its own rate", try_start(0, 1023, 1, 0, 0x06D1EB85), 0);
  check_eq("64 chips at 0x02000000", try_start(1, 64, 1, 0, 0x02000000), 0);
  check_eq("16 chips at the rate limit, 20 epochs", try_start(2, 16, 20, 0, fastest), too_fast);
  check_eq("816 chips on the bound", try_start(3, 816, 1, 0, fastest), 0);
  check_eq("815 chips", try_start(4, 815, 1, 0, fastest), too_fast);
  check_eq("408 chips in two epochs, code aligned", try_start(5, 408, 2, 0, fastest), 0);
  check_eq("408 chips in two epochs, bit aligned", try_start(6, 408, 2, 1, fastest), bad_field);
  check_eq("816 chips secondary aligned", try_start(7, 816, 20, 2, fastest), 0);
  check_eq("code rate 0", try_start(8, 16, 1, 0, 0), 0);
  check_eq("TOO_FAST sets CMD_REFUSED", bench.read(reg::kErrStatus, p) & csl::err::kCmdRefused, csl::err::kCmdRefused);
  check_eq("refusals counted", bench.read(reg::kRefuseCount, p) - refused_before, 3);

  // A bad field is reported before the rate, and the rate before a late start
  csl::Setup bad = plain_setup(16);
  bad.interval_epochs = 21;
  bench.staging(bad, p);
  check_eq("bad field before the rate", bench.start(9, 40, 0, 0, fastest, 0, 0, p), uint32_t(csl::Result::BadField));
  bench.staging(plain_setup(16), p);
  check_eq("rate before late", bench.start(9, 0, 0, 0, fastest, 0, 0, p), too_fast);

  // Commits on channel 10: 408 chips in two epochs at 0x30000001, one step past
  // the 1-epoch bound, where the 2-epoch bound is the rate limit itself
  csl::Setup commits = plain_setup(408);
  commits.interval_epochs = 2;
  bench.staging(commits, p);
  check_eq("408 chips, two epochs", bench.start(10, 40, 0, 0, 0x30000001, 0, 0, p), 0);
  auto commit = [&](uint32_t mask, uint32_t epochs, uint32_t align, uint32_t rate) {
    bench.write(reg::kStInterval, epochs | (align << 8), p);
    bench.write(reg::kStCodeRate, rate, p);
    bench.write(reg::kStMask, mask, p);
    return bench.command(10, csl::Op::Commit, p);
  };
  p = bench.before(30);
  const uint16_t both = csl::field::kInterval | csl::field::kCodeRate;
  check_eq("commit of one epoch", commit(csl::field::kInterval, 1, 0, 0), too_fast);
  check_eq("commit of bit alignment", commit(csl::field::kInterval, 4, 1, 0), bad_field);
  check_eq("commit of loop words alone", commit(csl::field::kLoop, 1, 0, 0), 0);
  check_eq("commit of ST_SYNC alone", commit(csl::field::kSync, 1, 0, 0), 0);
  check_eq("commit of the rate limit", commit(csl::field::kCodeRate, 1, 0, fastest), 0);
  check_eq("one epoch at the rate limit", commit(csl::field::kInterval, 1, 0, 0), too_fast);
  check_eq("commit of four epochs", commit(csl::field::kInterval, 4, 0, 0), 0);
  check_eq("the rate limit with four epochs", commit(csl::field::kCodeRate, 1, 0, fastest), 0);
  check_eq("one epoch a step past the bound", commit(both, 1, 0, 0x30000001), too_fast);
  check_eq("one epoch at half the limit", commit(both, 1, 0, 0x30000000), 0);
  check_eq("the pending one epoch counts", commit(csl::field::kCodeRate, 1, 0, 0x30000001), too_fast);
  check_eq("commit of code rate 0", commit(csl::field::kCodeRate, 1, 0, 0), 0);
}

// Joint field rules of aligned channels: the epoch bound at the loop's
// clamp with its cap, and the lengths of the followed secondary code
void test_field_rules() {
  using csl::Model;
  check_eq("773 chips at 0x5A5A5A5A", Model::epoch_too_short(1, 773, 0x5A5A5A5A), 1);
  check_eq("774 chips at 0x5A5A5A5A", Model::epoch_too_short(1, 774, 0x5A5A5A5A), 0);
  check_eq("774 chips at 0x60000000, capped clamp", Model::epoch_too_short(2, 774, 0x60000000), 0);
  check_eq("773 chips at 0x60000000", Model::epoch_too_short(2, 773, 0x60000000), 1);
  check_eq("700 chips at 0x51B6EC81", Model::epoch_too_short(1, 700, 0x51B6EC81), 0);
  check_eq("700 chips at 0x51B6EC82", Model::epoch_too_short(1, 700, 0x51B6EC82), 1);
  check_eq("16 chips with code alignment", Model::epoch_too_short(0, 16, 0x60000000), 0);
  check_eq("rate 0", Model::epoch_too_short(1, 16, 0), 0);

  check_eq("L5 on the pilot", Model::secondary_unmatched(2, false, 20, 10), 0);
  check_eq("L5 on the data", Model::secondary_unmatched(2, true, 20, 10), 1);
  check_eq("data 20, pilot 10", Model::secondary_unmatched(2, true, 10, 20), 0);
  check_eq("equal lengths", Model::secondary_unmatched(2, true, 10, 10), 0);
  check_eq("no data code on the data", Model::secondary_unmatched(2, true, 10, 0), 1);
  check_eq("no pilot code on the data", Model::secondary_unmatched(2, true, 0, 10), 0);
  check_eq("no pilot code on the pilot", Model::secondary_unmatched(2, false, 0, 10), 1);
  check_eq("E5a on the data", Model::secondary_unmatched(2, true, 100, 20), 1);
  check_eq("B2a on the pilot", Model::secondary_unmatched(2, false, 100, 5), 0);
  check_eq("bit alignment", Model::secondary_unmatched(1, true, 20, 10), 0);
}

void test_commands_and_registers() {
  Bench bench;
  Position p = bench.before(1);
  check_eq("ID", bench.read(reg::kId, p), 0x43534C42);
  check_eq("VERSION", bench.read(reg::kVersion, p), 0x00010000);
  check_eq("CONFIG", bench.read(reg::kConfig, p), 0x660);
  check_eq("IC_CTRL reset", bench.read(reg::kIcCtrl, p), 0xA02);
  check_eq("IC_THRESH reset", bench.read(reg::kIcThresh, p), 0xC0);
  check_eq("IC_TARGET reset", bench.read(reg::kIcTarget, p), 0x2A4);
  check_eq("PPS_PERIOD reset", bench.read(reg::kPpsPeriod, p), 38400000);
  check_eq("PPS_WIDTH reset", bench.read(reg::kPpsWidth, p), 38400);
  check_eq("STB_PERIOD reset", bench.read(reg::kStbPeriod, p), 38400);
  check_eq("ST_CORR reset", bench.read(reg::kStCorr, p), 0x808);
  check_eq("ST_INTERVAL reset", bench.read(reg::kStInterval, p), 1);
  check_eq("SIZE_LOG2 reset", bench.read(reg::kDumpRing + reg::kRingSizeLog2, p), 6);

  uint32_t data = 0;
  check(bench.model.read(0x0018, data, p) == Resp::SlvErr, "unlisted read");
  check(bench.model.write(reg::kId, 1, p) == Resp::SlvErr, "read-only write");
  check(bench.model.write(reg::kControl, 1, p, 0x7) == Resp::SlvErr, "partial strobe");
  check(bench.model.write(reg::kCtxSel, 96, p) == Resp::SlvErr, "CTX_SEL above 95");
  check(bench.model.write(0x0248, 1, p) == Resp::SlvErr, "gap between LFSR groups");
  check(bench.model.write(0x0122, 1, p) == Resp::SlvErr, "unaligned");
  check(bench.model.write(0x0800, 1, p) == Resp::SlvErr, "acquisition reserve");
  bench.write(reg::kDumpRing + reg::kRingCtrl, 1, p);
  check(bench.model.write(reg::kDumpRing + reg::kRingBaseLo, 0x1000, p) == Resp::SlvErr,
        "BASE write on an enabled ring");
  check_eq("CTX_SEL reads 0", bench.read(reg::kCtxSel, p), 0);

  csl::Setup setup = plain_setup(16);
  bench.staging(setup, p);
  uint32_t refusals = 0;
  check_eq("bad channel", bench.command(100, csl::Op::Abort, p), 1);
  check_eq("CMD read channel", (bench.read(reg::kCmd, p) >> 8) & 0x7F, 100);
  ++refusals;
  check_eq("commit stopped", bench.command(3, csl::Op::Commit, p), 4);
  ++refusals;
  check_eq("stop stopped", bench.command(3, csl::Op::Stop, p), 4);
  ++refusals;
  check_eq("abort stopped", bench.command(3, csl::Op::Abort, p), 6);
  ++refusals;
  check_eq("ERR CMD_REFUSED", bench.read(reg::kErrStatus, p) & csl::err::kCmdRefused,
           csl::err::kCmdRefused);

  // Late start: the sweep of block 0 has started
  check_eq("late start", bench.start(3, 0, 0, 0, 0x1000, 0, 0, p), 3);
  ++refusals;
  check_eq("ERR START_LATE", bench.read(reg::kErrStatus, p) & csl::err::kStartLate,
           csl::err::kStartLate);
  bench.write(reg::kStCodeLen, 8, p);
  check_eq("bad field", bench.start(3, 50, 0, 0, 0x1000, 0, 0, p), 5);
  ++refusals;
  bench.write(reg::kStCodeLen, 16, p);
  check_eq("rate too high", bench.start(3, 50, 0, 0, 0x60000001, 0, 0, p), 5);
  ++refusals;
  check_eq("start ok", bench.start(3, 50, 0, 0, 0x1000, 0, 0, p), 0);
  check_eq("busy start", bench.start(3, 60, 0, 0, 0x1000, 0, 0, p), 2);
  ++refusals;
  check_eq("ERR START_BUSY", bench.read(reg::kErrStatus, p) & csl::err::kStartBusy,
           csl::err::kStartBusy);
  check_eq("stop armed", bench.command(3, csl::Op::Stop, p), 4);
  ++refusals;
  bench.write(reg::kStInterval, 21, p);
  bench.write(reg::kStMask, 0x8, p);
  check_eq("commit bad interval", bench.command(3, csl::Op::Commit, p), 5);
  ++refusals;
  bench.write(reg::kStMask, 0x1, p);
  check_eq("commit other field", bench.command(3, csl::Op::Commit, p), 0);
  check_eq("REFUSE_COUNT", bench.read(reg::kRefuseCount, p), refusals);
  check_eq("CH_STATUS last result", bench.read(uint16_t(reg::kChStatus + 12), p),
           0x1 | (1 << 4) | (1 << 8));

  // Abort of an armed channel acts at its next slot read
  check_eq("abort armed", bench.command(3, csl::Op::Abort, p), 0);
  check_eq("abort pending", (bench.read(uint16_t(reg::kChStatus + 12), p) >> 9) & 1, 1);
  check_eq("busy while abort pending", bench.start(3, 60, 0, 0, 0x1000, 0, 0, p), 2);
  Position q = bench.at(1, 3);
  check_eq("not yet stopped", bench.read(uint16_t(reg::kChStatus + 12), q) & 7, 1);
  Position r = bench.at(1, 4);
  check_eq("stopped after slot read", bench.read(uint16_t(reg::kChStatus + 12), r) & 0x3FF, 1 << 4);

  // Compare refusals
  bench.write(reg::kStbCmpLo, 16, r);
  bench.write(reg::kStbCtrl, 1, r);
  check_eq("strobe arm late refused", bench.read(reg::kStbCtrl, r) & 1, 0);
  check_eq("COMPARE_REFUSED", bench.read(reg::kErrStatus, r) & csl::err::kCompareRefused,
           csl::err::kCompareRefused);
  bench.write(reg::kStbCmpLo, 1000, r);
  bench.write(reg::kStbPeriod, 15, r);
  bench.write(reg::kStbCtrl, 3, r);
  check_eq("periodic strobe with short period refused", bench.read(reg::kStbCtrl, r) & 1, 0);
  bench.write(reg::kPpsCmpLo, 5, r);
  bench.write(reg::kPpsCtrl, 1, r);
  check_eq("PPS arm in the past refused", bench.read(reg::kPpsCtrl, r) & 1, 0);
  bench.write(reg::kErrStatus, csl::err::kCompareRefused, r);
  check_eq("W1C", bench.read(reg::kErrStatus, r) & csl::err::kCompareRefused, 0);

  // Periodic PPS
  bench.write(reg::kPpsCmpLo, 100, r);
  bench.write(reg::kPpsPeriod, 50, r);
  bench.write(reg::kPpsCtrl, 3, r);
  bench.at(12, 0);
  // Pulses at 100, 150 and 200 within the first 208 samples
  check_eq("PPS pulses", bench.model.pps_samples.size(), 3);
  check_eq("PPS_CMP as written", bench.read(reg::kPpsCmpLo, bench.at(12, 0)), 100);
  check_eq("PPS still armed", bench.read(reg::kPpsCtrl, bench.at(12, 0)), 3);
}

void test_input_conditioning() {
  Bench bench;
  bench.source = [](uint64_t, int &i, int &q) {
    i = 1;
    q = 0;
  };
  // DC removal on its reset setting, hand values of the first steps
  bench.feed_to(2);
  check_eq("dc acc after two samples", bench.model.dc_acc(false), 127);
  bench.feed_to(3);
  check_eq("dc acc after three samples", bench.model.dc_acc(false), 190);
  check_eq("IC_DC_I", bench.read(reg::kIcDcI, Position{3, -1, 0}), 0);

  Bench servo;
  servo.source = bench.source;
  servo.write(reg::kIcCtrl, 0x4, Position{0, -1, 0});  // servo on, DC off
  servo.feed_to(2048);
  Position end{2048, -1, 0};
  check_eq("IC_OCC", servo.read(reg::kIcOcc, end), 1024);
  check_eq("servo threshold", servo.read(reg::kIcThresh, end), 0xC0 + 8);
  check_eq("hist I bin 1", servo.read(uint16_t(reg::kIcHistI + 4), end), 1024);
  check_eq("hist Q bin 0", servo.read(reg::kIcHistQ, end), 1024);
  servo.write(reg::kIcThresh, 0x300, end);
  servo.feed_to(3072);
  check_eq("occupancy above threshold 0x300", servo.read(reg::kIcOcc, Position{3072, -1, 0}), 0);
  check_eq("servo steps down", servo.read(reg::kIcThresh, Position{3072, -1, 0}), 0x300 - 4);
  servo.model.protocol_error();
  check_eq("IC_PROTO_ERR", servo.read(reg::kIcProtoErr, end), 1);
}

}  // namespace

int main(int argc, char **argv) {
  // Regenerates the fixed case files under dv/tests/cases
  if (argc == 3 && std::string(argv[1]) == "--write-cases") {
    std::string path = std::string(argv[2]) + "/" + kCaseName;
    bool written = csl::codes::save_memory(path, case_code());
    std::printf("%s %s\n", written ? "wrote" : "could not write", path.c_str());
    return written ? 0 : 1;
  }
  test_round_half_even();
  test_carrier_table();
  test_nco_big_integer();
  test_epoch_rules();
  test_ca_codes();
  test_l5_codes();
  test_l2c_codes();
  test_memory_codes();
  test_case_file();
  test_siggen();
  test_correlator();
  test_boc_correlator();
  test_l5_correlator();
  test_l2c_correlator();
  test_data_bit_flip();
  test_cn0();
  test_random_against_direct();
  test_command_fuzz();
  test_start_dump_scenario();
  test_meeting_points();
  test_interval_commit();
  test_saturation();
  test_strobes();
  test_commands_and_registers();
  test_dump_rate_check();
  test_field_rules();
  test_input_conditioning();
  test_sync_model(checks, failures);
  test_conditioning_model(checks, failures);
  test_input_chain(checks, failures);
  test_shape_model(checks, failures);
  std::printf("%d checks, %d failures\n", checks, failures);
  return failures == 0 ? 0 : 1;
}
