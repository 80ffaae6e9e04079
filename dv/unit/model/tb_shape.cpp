// Shape taps of the channel model against a direct sum, against its own
// correlators, and the shape record rules
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "../../model/csl_model.h"
#include "../../siggen/codes.h"

namespace {

namespace reg = csl::reg;

constexpr uint32_t kFastRate = 0x60000000;

int *g_checks = nullptr;
int *g_failures = nullptr;

void expect(bool condition, const std::string &what) {
  ++*g_checks;
  if (!condition) {
    ++*g_failures;
    std::printf("FAIL %s\n", what.c_str());
  }
}

uint32_t shape_word(bool enable, int first, int step) {
  return (enable ? 1u : 0u) | (uint32_t(uint8_t(first)) << 8) | ((uint32_t(step) & 0x3F) << 16);
}

// A model fed with noise and a C/A signal at the fast rate, sample by sample
struct Run {
  csl::Model model;
  uint64_t fed = 0;
  std::mt19937_64 rng{7};
  std::vector<int8_t> chips = csl::codes::chip_sequence(csl::codes::gps_ca(5), false, 1023);
  std::vector<int32_t> y_i, y_q;
  std::vector<bool> blank;

  Run() {
    model.units.shape = true;
    model.on_conditioned = [this](uint64_t n, int32_t i, int32_t q, bool b) {
      if (y_i.size() <= n) {
        y_i.resize(n + 1);
        y_q.resize(n + 1);
        blank.resize(n + 1);
      }
      y_i[n] = i;
      y_q[n] = q;
      blank[n] = b;
    };
  }

  void feed_to(uint64_t samples) {
    while (fed < samples) {
      const uint64_t chip = (fed * 3 / 8 + 100) % 1023;
      const double angle = 2.0 * M_PI * 0.0007 * double(fed);
      const int noise_i = int(rng() % 5) - 2;
      const int noise_q = int(rng() % 5) - 2;
      int i = int(std::lround(3.0 * chips[chip] * std::cos(angle))) + noise_i;
      int q = int(std::lround(3.0 * chips[chip] * std::sin(angle))) + noise_q;
      model.sample(std::max(-8, std::min(7, i)), std::max(-8, std::min(7, q)));
      ++fed;
    }
  }
  csl::Position at(int64_t block) {
    feed_to(uint64_t(block + 1) * 16);
    csl::Position when{fed, block, csl::kChannels};
    model.advance(when);
    return when;
  }
  void write(uint16_t addr, uint32_t data, csl::Position when) { model.write(addr, data, when); }
  uint32_t command(int channel, int op, csl::Position when) {
    model.write(reg::kCmd, uint32_t(channel) | (uint32_t(op) << 8), when);
    uint32_t data = 0;
    model.read(reg::kCmd, data, when);
    return data & 7;
  }
  void stage(const csl::Setup &setup, csl::Position when) {
    for (const auto &w : csl::codes::staging_writes(setup)) write(w.first, w.second, when);
  }
  uint32_t start(int channel, uint64_t block, uint32_t phase, uint32_t freq, uint64_t position, csl::Position when) {
    write(reg::kStCarrPhase, phase, when);
    write(reg::kStCarrFreq, freq, when);
    write(reg::kStCodeRate, kFastRate, when);
    write(reg::kStCodeChip, uint32_t(position >> 32), when);
    write(reg::kStCodeFrac, uint32_t(position), when);
    write(reg::kStStartLo, uint32_t(block), when);
    write(reg::kStStartHi, 0, when);
    return command(channel, 1, when);
  }
};

struct Pair {
  csl::DumpFields dump{};
  bool has_taps = false;
  csl::ShapeFields taps{};
};

std::vector<Pair> pairs_of(const csl::Model &model, int channel) {
  std::vector<Pair> pairs;
  const auto &records = model.dump_records;
  for (size_t n = 0; n < records.size(); ++n) {
    if (records[n].bytes[0] != 0x01 || (records[n].bytes[1] & 0x7F) != channel) continue;
    Pair pair;
    pair.dump = records[n].dump();
    if (n + 1 < records.size() && records[n + 1].bytes[0] == csl::kShapeRecordType) {
      pair.has_taps = true;
      pair.taps = records[n + 1].shape();
    }
    pairs.push_back(pair);
  }
  return pairs;
}

void test_field_rules() {
  const struct {
    int first, step;
    bool legal;
  } cases[] = {{-48, 1, true},  {-43, 13, true}, {41, 1, true},   {-21, 6, true},  {-48, 13, true},
               {48, 1, false},  {48, 0, false},  {-48, 32, false}, {-48, 14, false}, {-42, 13, false},
               {-49, 1, false}, {-100, 1, false}, {0, 0, false},   {42, 1, false},   {-128, 1, false}};
  for (const auto &test : cases) {
    const csl::ShapeSetup setup = csl::ShapeSetup::decode(shape_word(true, test.first, test.step));
    expect(setup.legal() == test.legal, "ST_SHAPE FIRST " + std::to_string(test.first) + " STEP " +
                                            std::to_string(test.step) + " legal " + std::to_string(test.legal));
    expect(setup.encode() == shape_word(true, test.first, test.step), "ST_SHAPE encodes back");
  }
  expect(csl::ShapeSetup::decode(shape_word(false, 100, 0)).legal(), "disabled taps are not checked");
}

// Direct sum of a tap over one interval, in 1-bit mode at sum_shift 0, where
// the interval sum is the plain sum of its samples
struct Direct {
  uint64_t position0 = 0;  // unwrapped code position at sample 16 B
  uint64_t first_sample = 0;
  uint32_t phase0 = 0;
  uint32_t freq = 0;
  uint32_t length = 1023;
  const std::vector<int8_t> *chips = nullptr;
  int boc = 0;

  int replica(uint32_t phase, bool sine) const {
    const int i = int(phase >> 27);
    const double value = 7.0 * (sine ? std::sin(2.0 * M_PI * (i + 0.5) / 32.0) : std::cos(2.0 * M_PI * (i + 0.5) / 32.0));
    return value < 0 ? -1 : 1;
  }

  void sum(const Run &run, uint64_t from, uint64_t to, int offset, int64_t &sum_i, int64_t &sum_q) const {
    sum_i = 0;
    sum_q = 0;
    const unsigned __int128 arm = (unsigned __int128)length << 32;
    for (uint64_t n = from; n < to; ++n) {
      if (run.blank[n]) continue;
      const int v_i = run.y_i[n] < 0 ? -1 : 1;
      const int v_q = run.y_q[n] < 0 ? -1 : 1;
      const uint32_t phase = phase0 + uint32_t(n - first_sample) * freq;
      const int c = replica(phase, false);
      const int s = replica(phase, true);
      const __int128 x = (__int128)position0 + (__int128)(n - first_sample) * kFastRate + (__int128)offset * (1 << 27);
      const __int128 m = (x >> 32) - (__int128)(arm >> 32);
      int r = 0;
      if (m >= 0) r = (*chips)[size_t(m % length)];
      if (boc && ((uint64_t(x) >> (32 - boc)) & 1)) r = -r;
      sum_i += int64_t(v_i * c + v_q * s) * r;
      sum_q += int64_t(v_q * c - v_i * s) * r;
    }
  }
};

void test_direct_sums() {
  Run run;
  run.model.keep_chain = true;
  csl::Position p = run.at(0);
  const auto code = csl::codes::gps_ca(5);
  csl::Setup setup = code.setup;
  setup.interval_epochs = 1;
  setup.one_bit = true;
  run.stage(setup, p);
  const uint32_t words[3] = {shape_word(true, -48, 13), shape_word(true, -43, 13), shape_word(true, 41, 1)};
  const uint64_t block = 4;
  const uint32_t freq = 0x00012345;
  std::vector<Direct> directs;
  for (int channel = 0; channel < 3; ++channel) {
    run.write(reg::kStShape, words[channel], p);
    const uint64_t position = (uint64_t(1023 - 50 - 7 * channel) << 32) + 0x1234567u * uint64_t(channel + 1);
    const uint32_t phase = 0x40000000u * uint32_t(channel);
    expect(run.start(channel, block, phase, freq, position, p) == 0, "start with taps accepted");
    Direct direct;
    direct.position0 = position;
    direct.first_sample = 16 * block;
    direct.phase0 = phase;
    direct.freq = freq;
    direct.chips = &run.chips;
    directs.push_back(direct);
  }
  run.at(int64_t(block) + 6 * 2728 / 16);

  for (int channel = 0; channel < 3; ++channel) {
    const csl::ShapeSetup shape = csl::ShapeSetup::decode(words[channel]);
    int compared = 0;
    for (size_t n = 0; n < run.model.dump_records.size(); ++n) {
      const csl::Record &record = run.model.dump_records[n];
      if (record.bytes[0] != csl::kShapeRecordType || (record.bytes[1] & 0x7F) != channel) continue;
      const csl::ShapeFields taps = record.shape();
      // The interval's span from the chain
      const csl::DumpFields dump = run.model.dump_records[n - 1].dump();
      uint64_t opened = 0;
      for (const auto &link : run.model.chain) {
        if (!link.entry.marker() && link.entry.channel == channel && link.entry.boundary == dump.boundary) {
          opened = link.entry.opened;
        }
      }
      for (int tap = 0; tap < csl::kShapeTaps; ++tap) {
        int64_t sum_i = 0, sum_q = 0;
        directs[size_t(channel)].sum(run, opened, dump.boundary, shape.offset(tap), sum_i, sum_q);
        expect(taps.sums[tap][0] == sum_i && taps.sums[tap][1] == sum_q,
               "channel " + std::to_string(channel) + " boundary " + std::to_string(dump.boundary) + " tap " +
                   std::to_string(tap) + " at " + std::to_string(shape.offset(tap)) + ": model " +
                   std::to_string(taps.sums[tap][0]) + "/" + std::to_string(taps.sums[tap][1]) + ", direct " +
                   std::to_string(sum_i) + "/" + std::to_string(sum_q));
      }
      ++compared;
    }
    expect(compared >= 5, "channel " + std::to_string(channel) + ": " + std::to_string(compared) + " shape records");
  }
}

// Taps on the correlators' offsets sum as those correlators, whatever the code
void test_tap_equals_correlator() {
  Run run;
  csl::Position p = run.at(0);
  const auto boc = csl::codes::boc_memory(3, 4092, 1, true, 0x100);
  for (const auto &w : csl::codes::memory_writes(boc)) run.write(w.first, w.second, p);
  const csl::codes::CodeSetup codes[4] = {csl::codes::gps_ca(9), boc, csl::codes::gps_l2c(0x0ABCDEF, 0x1234567),
                                          csl::codes::gps_l5(csl::codes::l5_xb_state(100), csl::codes::l5_xb_state(5000))};
  const int early[4] = {8, 5, 1, 16};
  for (int channel = 0; channel < 4; ++channel) {
    csl::Setup setup = codes[channel].setup;
    if (channel == 2) setup.code_len = 2046;
    setup.interval_epochs = 1;
    setup.sum_shift = uint8_t(channel % 3);
    setup.offset_early = uint8_t(early[channel]);
    setup.offset_very_early = uint8_t(2 * early[channel] > 16 ? 16 : 2 * early[channel]);
    run.stage(setup, p);
    const int step = std::min(early[channel], 8);
    run.write(reg::kStShape, shape_word(true, -2 * step, step), p);
    const uint64_t position = uint64_t(setup.code_len - 40 - 3 * channel) << 32;
    const uint32_t result = run.start(channel, 4, 0x10000000u * uint32_t(channel), 0x00023456, position, p);
    expect(result == 0, "start of code " + std::to_string(channel) + ": result " + std::to_string(result));
  }
  run.at(4 + 3 * 10912 / 16);
  for (int channel = 0; channel < 4; ++channel) {
    const csl::Setup &setup = run.model.channel(channel).setup;
    const int offsets[5] = {setup.offset_very_early, setup.offset_early, 0, -setup.offset_early,
                            -setup.offset_very_early};
    int matched = 0;
    int compared = 0;
    for (const Pair &pair : pairs_of(run.model, channel)) {
      expect(pair.dump.shape && pair.has_taps, "SHAPE dump with its record");
      if (!pair.has_taps) continue;
      for (int tap = 0; tap < csl::kShapeTaps; ++tap) {
        for (int c = 0; c < 5; ++c) {
          if (setup.shape.offset(tap) != offsets[c]) continue;
          ++matched;
          for (int part = 0; part < 2; ++part) {
            expect(pair.taps.sums[tap][part] == pair.dump.sums[c][part],
                   "code " + std::to_string(channel) + " tap " + std::to_string(tap) + " equals correlator " +
                       std::to_string(c));
          }
        }
      }
      expect(pair.taps.seq == pair.dump.seq + 1, "shape record takes the next SEQ");
      ++compared;
    }
    expect(compared >= 1 && matched >= 3 * compared,
           "code " + std::to_string(channel) + ": " + std::to_string(compared) + " shape records, " +
               std::to_string(matched) + " taps on correlator offsets");
  }
}

// PARTIAL, disabling, and a dropped dump's pair
void test_record_rules() {
  Run run;
  csl::Position p = run.at(0);
  csl::Setup setup = csl::codes::gps_ca(5).setup;
  setup.interval_epochs = 1;
  run.stage(setup, p);
  run.write(reg::kStShape, shape_word(true, 60, 1), p);
  expect(run.start(0, 4, 0, 0, 0, p) == 5, "start with a tap at +67 refused");
  run.write(reg::kStShape, 0, p);
  expect(run.start(0, 4, 0, 0, uint64_t(1000) << 32, p) == 0, "start with the taps off");
  p = run.at(4 + 2 * 2728 / 16);

  run.write(reg::kStShape, shape_word(true, -42, 13), p);
  run.write(reg::kStMask, csl::field::kShape, p);
  expect(run.command(0, 0, p) == 5, "commit of a tap at +49 refused");
  run.write(reg::kStMask, csl::field::kCarrFreq, p);
  expect(run.command(0, 0, p) == 0, "commit not naming ST_SHAPE accepted");
  run.write(reg::kStShape, shape_word(true, -20, 5), p);
  run.write(reg::kStMask, csl::field::kShape, p);
  expect(run.command(0, 0, p) == 0, "enabling commit");
  p = run.at(4 + 5 * 2728 / 16);
  run.write(reg::kStShape, shape_word(false, -20, 5), p);
  expect(run.command(0, 0, p) == 0, "disabling commit");
  p = run.at(4 + 7 * 2728 / 16);
  expect(run.model.channel(0).tap_acc[3][0] == 0 && run.model.channel(0).tap_saturated == 0,
         "tap accumulators held at 0 with the taps off");

  const auto pairs = pairs_of(run.model, 0);
  int partial = 0, full = 0, after_off = 0;
  bool on = false;
  for (const Pair &pair : pairs) {
    if (pair.has_taps) {
      on = true;
      partial += pair.taps.partial;
      full += !pair.taps.partial;
    } else if (on) {
      ++after_off;
    }
  }
  expect(partial == 1 && full >= 1 && after_off >= 1,
         "PARTIAL once, then whole intervals, then no records: " + std::to_string(partial) + " " +
             std::to_string(full) + " " + std::to_string(after_off));

  // A dump dropped at the queue takes its shape record and no SEQ. The
  // channel arms 23 chips after sample 64 and closes every 2,728 samples.
  const uint64_t arm = 64 + ((uint64_t(23) << 32) + kFastRate - 1) / kFastRate;
  Run dropped;
  dropped.model.queue_drops.insert({0, arm + 2 * 2728});
  p = dropped.at(0);
  dropped.stage(setup, p);
  dropped.write(reg::kStShape, shape_word(true, -8, 2), p);
  expect(dropped.start(0, 4, 0, 0, uint64_t(1000) << 32, p) == 0, "start for the drop");
  dropped.at(4 + 4 * 2728 / 16);
  expect(dropped.model.queue_dropped == 1, "the named dump was dropped");
  const auto later = pairs_of(dropped.model, 0);
  bool gap = false;
  for (size_t n = 0; n < dropped.model.dump_records.size(); ++n) {
    const uint32_t seq = uint32_t(dropped.model.dump_records[n].word(0) >> 32);
    expect(seq == n, "SEQ runs on across a dropped pair");
  }
  for (const Pair &pair : later) gap = gap || (pair.dump.gap && pair.has_taps);
  expect(gap, "the dump after the dropped pair carries GAP and its own shape record");
}

}  // namespace

void test_shape_model(int &checks, int &failures) {
  g_checks = &checks;
  g_failures = &failures;
  test_field_rules();
  test_direct_sums();
  test_tap_equals_correlator();
  test_record_rules();
}
