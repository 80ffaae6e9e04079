// Shape taps: setup checks, tap sums, shape records and their pairing with dumps
#include <algorithm>

#include "csl_test_acq_job.h"

namespace csl_tb {
namespace {

using csl::AcqJob;
using csl::AcqResult;
namespace acq = csl::acq;

// 0.375 chip per sample: a C/A epoch lasts 2,728 samples (27,280 cycles)
constexpr uint32_t kFastRate = 0x60000000;
constexpr uint64_t kEpochCycles = 2728ull * kSampleCycles;
constexpr uint64_t kCodeSpan = 1023ull << 32;

constexpr int kVe = 0;
constexpr int kVl = 4;

uint32_t shape_word(bool enable, int first, int step) {
  return (enable ? 1u : 0u) | (static_cast<uint32_t>(static_cast<uint8_t>(first)) << 8) |
         ((static_cast<uint32_t>(step) & 0x3F) << 16);
}

uint32_t corr_word(int early, int very_early) {
  return static_cast<uint32_t>(early) | (static_cast<uint32_t>(very_early) << 8);
}

Component fast_ca(Harness &h, int prn, double amplitude, double doppler_hz) {
  Component signal;
  signal.chips = ca_chips(prn);
  signal.code_rate = kFastRate;
  signal.code_pos0 = h.rng() % kCodeSpan;
  signal.carr_freq = freq_word(doppler_hz);
  signal.carr_phase0 = h.random32();
  signal.amplitude = amplitude;
  return signal;
}

// Puts the component's code position at `position` on the first sample of `block`
void place(Component &signal, uint64_t position, uint64_t block) {
  const uint64_t travel = static_cast<uint64_t>((static_cast<unsigned __int128>(16 * block) * signal.code_rate) %
                                                kCodeSpan);
  signal.code_pos0 = (position + kCodeSpan - travel) % kCodeSpan;
}

// A dump read from the ring and the shape record after it, if any
struct Pair {
  csl::DumpFields dump{};
  bool has_taps = false;
  csl::ShapeFields taps{};
};

// The records the checks read: the design's, then the model's
const std::vector<csl::Record> *view = nullptr;

std::vector<Pair> pairs_of(const Harness &h, int channel) {
  std::vector<Pair> pairs;
  const auto &seen = view ? *view : h.dump.seen;
  for (size_t n = 0; n < seen.size(); ++n) {
    if (seen[n].bytes[0] != 0x01 || (seen[n].bytes[1] & 0x7F) != channel) continue;
    Pair pair;
    pair.dump = seen[n].dump();
    if (n + 1 < seen.size() && seen[n + 1].bytes[0] == csl::kShapeRecordType) {
      pair.has_taps = true;
      pair.taps = seen[n + 1].shape();
    }
    pairs.push_back(pair);
  }
  return pairs;
}

// Runs a test's record checks on the design's records and again on the
// model's, so a check that the model fails shows a fault of the test or the
// model rather than of the design
template <typename Checks>
void judge(Harness &h, Checks checks) {
  h.note("record checks on the design's records");
  view = &h.dump.seen;
  checks();
  h.note("record checks on the model's records");
  view = &h.dump.expected;
  checks();
  view = nullptr;
}

void bring_up_shape(Harness &h, const BenchSetup &setup = BenchSetup()) {
  h.dump.keep_expected = true;
  bring_up(h, setup);
}

// Every dump of the channel carries SHAPE with this tap setup, and its shape
// record matches it
void expect_taps(Harness &h, int channel, int first, int step, size_t at_least) {
  const auto pairs = pairs_of(h, channel);
  h.check(pairs.size() >= at_least, "channel %d: %zu dumps, at least %zu expected", channel, pairs.size(), at_least);
  for (const Pair &pair : pairs) {
    if (!h.check(pair.dump.shape && pair.has_taps, "channel %d seq %u: SHAPE %d, shape record %d", channel,
                 pair.dump.seq, pair.dump.shape, pair.has_taps)) {
      continue;
    }
    h.check(pair.taps.seq == pair.dump.seq + 1, "channel %d: shape record seq %u after dump seq %u", channel,
            pair.taps.seq, pair.dump.seq);
    h.check(pair.taps.first == first && pair.taps.step == step, "channel %d seq %u: FIRST %d STEP %u, expected %d %d",
            channel, pair.taps.seq, pair.taps.first, pair.taps.step, first, step);
    h.check(pair.taps.generation == pair.dump.generation && pair.taps.setup_version == pair.dump.setup_version,
            "channel %d seq %u: generation or setup version differs from its dump", channel, pair.taps.seq);
  }
}

void expect_no_taps(Harness &h, int channel, size_t at_least) {
  const auto pairs = pairs_of(h, channel);
  h.check(pairs.size() >= at_least, "channel %d: %zu dumps, at least %zu expected", channel, pairs.size(), at_least);
  for (const Pair &pair : pairs) {
    h.check(!pair.dump.shape && !pair.has_taps, "channel %d seq %u: SHAPE %d, shape record %d with the taps off",
            channel, pair.dump.seq, pair.dump.shape, pair.has_taps);
  }
}

// Stages the image and commits the fields it names
int commit(Harness &h, int channel, Image image, uint32_t mask) {
  image.mask = mask;
  h.stage(image);
  return h.command(channel, OP_COMMIT);
}

int partial_count(const Harness &h, int channel) {
  int count = 0;
  for (const Pair &pair : pairs_of(h, channel)) count += pair.has_taps && pair.taps.partial;
  return count;
}

}  // namespace

// Field corners of ST_SHAPE at a start and at a commit, and taps run to the
// edge of the span
CSL_TEST(shape_corners, 450000) {
  bring_up_shape(h);
  h.read(reg::VERSION);
  h.read(reg::CONFIG);
  h.write(reg::ST_SHAPE, 0xFFFFFFFF);
  h.read(reg::ST_SHAPE);
  h.write(reg::ST_MASK, 0xFFFFFFFF);
  h.read(reg::ST_MASK);
  h.write(reg::ST_MASK, 0);

  Composite signal(h.options.seed ^ 0x5A, 2.0);
  Component sat = fast_ca(h, 3, 2.5, 1500.0);
  signal.add(sat);
  h.source = signal.source();

  const uint64_t start = block_ahead(h, 80);
  Image image = ca_image(3, sat, start);
  image.interval = 1;

  // Refused starts; FIRST -100 reads +28 if only seven bits are kept
  const struct {
    const char *what;
    uint32_t word;
  } refused[] = {
      {"FIRST +48", shape_word(true, 48, 1)},         {"FIRST +48 STEP 0", shape_word(true, 48, 0)},
      {"STEP 32", shape_word(true, -48, 32)},         {"STEP 14", shape_word(true, -48, 14)},
      {"FIRST -42 STEP 13", shape_word(true, -42, 13)}, {"FIRST -49", shape_word(true, -49, 1)},
      {"FIRST -100", shape_word(true, -100, 1)},      {"STEP 0", shape_word(true, 0, 0)},
      {"STEP 33", shape_word(true, -48, 33)},         {"FIRST +42 STEP 1", shape_word(true, 42, 1)},
  };
  for (const auto &test : refused) {
    image.shape = test.word;
    const int result = start_channel(h, 0, image, -1);
    h.check(result == RESULT_BAD_FIELD, "start with %s (ST_SHAPE 0x%08x): result %d, BAD_FIELD expected", test.what,
            test.word, result);
  }
  h.read(reg::REFUSE_COUNT);
  h.read(reg::ERR_STATUS);

  // Accepted starts
  const struct {
    int channel;
    uint32_t word;
  } accepted[] = {
      {1, shape_word(true, -48, 1)},  {2, shape_word(true, -43, 13)}, {3, shape_word(true, -3, 1)},
      {4, shape_word(false, 127, 0)}, {5, shape_word(true, 41, 1)},   {6, shape_word(true, -48, 13)},
      {7, shape_word(false, -128, 63)},
  };
  for (const auto &test : accepted) {
    image.shape = test.word;
    image.corr = corr_word(1 + test.channel, 16 - test.channel);
    start_channel(h, test.channel, image);
  }
  h.check(h.current_block() < start, "the starts ran past the start block");
  wait_state(h, 1, STATE_RUNNING, 100000);

  // Commits: refused when the named field is illegal, accepted when an
  // illegal ST_SHAPE is not named
  h.run(kEpochCycles);
  Image change = image;
  change.shape = shape_word(true, -42, 13);
  h.check(commit(h, 1, change, MASK_SHAPE) == RESULT_BAD_FIELD, "commit of FIRST -42 STEP 13 not refused");
  change.shape = shape_word(true, 0, 0);
  h.check(commit(h, 2, change, MASK_SHAPE) == RESULT_BAD_FIELD, "commit of STEP 0 with the taps on not refused");
  change.carr_freq = image.carr_freq;
  h.check(commit(h, 5, change, MASK_CARR_FREQ) == RESULT_ACCEPTED,
          "commit of the carrier with an illegal ST_SHAPE staged but not named refused");
  change.shape = shape_word(false, 0, 0);
  h.check(commit(h, 3, change, MASK_SHAPE) == RESULT_ACCEPTED, "commit of STEP 0 with the taps off refused");
  h.read(reg::REFUSE_COUNT);

  h.run(5 * kEpochCycles);
  finish(h);

  judge(h, [&] {
    expect_taps(h, 1, -48, 1, 5);
    expect_taps(h, 2, -43, 13, 5);
    expect_taps(h, 5, 41, 1, 5);
    expect_taps(h, 6, -48, 13, 5);
    expect_no_taps(h, 4, 5);
    expect_no_taps(h, 7, 5);
    const auto three = pairs_of(h, 3);
    h.check(!three.empty() && three.front().has_taps && !three.back().has_taps,
            "channel 3: the taps did not run from the start and stop after the commit");
  });
}

// Taps on the offsets of VL, L, P, E and VE sum exactly as those correlators
CSL_TEST(shape_tap_match, 400000) {
  bring_up_shape(h);
  Composite signal(h.options.seed ^ 0x7E, 2.0);
  Component sat = fast_ca(h, 11, 3.0, -2200.0);
  signal.add(sat);
  h.source = signal.source();

  // Early offset, very early offset, tap step and the ST_INTERVAL mode bits
  const struct {
    int early;
    int very_early;
    int step;
    uint32_t mode;
  } cases[] = {
      {8, 16, 8, 0},
      {5, 10, 5, (1u << 12) | (1u << 16)},
      {1, 2, 1, 2u << 12},
      {16, 16, 8, 0},
  };
  const uint64_t start = block_ahead(h, 40);
  for (int channel = 0; channel < 4; ++channel) {
    const auto &test = cases[channel];
    Image image = ca_image(11, sat, start);
    image.carr_phase += static_cast<uint32_t>(channel) * 0x20000000u;
    image.corr = corr_word(test.early, test.very_early);
    image.interval = 2 | test.mode;
    image.shape = shape_word(true, -2 * test.step, test.step);
    start_channel(h, channel, image);
  }
  h.run(9 * kEpochCycles);
  finish(h);

  judge(h, [&] {
    for (int channel = 0; channel < 4; ++channel) {
      const auto &test = cases[channel];
      const int offsets[5] = {test.very_early, test.early, 0, -test.early, -test.very_early};
      const auto pairs = pairs_of(h, channel);
      h.check(pairs.size() >= 3, "channel %d: %zu dumps", channel, pairs.size());
      for (const Pair &pair : pairs) {
        if (!h.check(pair.has_taps, "channel %d seq %u has no shape record", channel, pair.dump.seq)) continue;
        for (int tap = 0; tap < csl::kShapeTaps; ++tap) {
          const int offset = -2 * test.step + tap * test.step;
          for (int c = kVe; c <= kVl; ++c) {
            if (offset != offsets[c]) continue;
            for (int part = 0; part < 2; ++part) {
              h.check(pair.taps.sums[tap][part] == pair.dump.sums[c][part],
                      "channel %d seq %u: tap %d %c sum %d, correlator %d sum %d", channel, pair.dump.seq, tap,
                      part ? 'Q' : 'I', pair.taps.sums[tap][part], c, pair.dump.sums[c][part]);
            }
          }
        }
        h.check(pair.taps.tap_saturated == 0 && !pair.taps.partial, "channel %d seq %u: TAP_SAT 0x%02x PARTIAL %d",
                channel, pair.dump.seq, pair.taps.tap_saturated, pair.taps.partial);
      }
    }
  });
}

// BOC(1,1) memory code, the L2C multiplexed pilot and L5 with taps
CSL_TEST(shape_codes, 450000) {
  BenchSetup setup;
  setup.meas_ring = false;
  bring_up_shape(h, setup);
  LibrarySource library(h.options.seed ^ 0xB0C);
  auto &generator = library.generator;
  generator.sigma = 1.0;
  generator.scale = 2.0;
  generator.mid_rise = true;
  const double chip_rate = kSampleRate * 0.375;
  const auto boc = csl::codes::boc_memory(h.options.seed, 4092, 1, true, 0x100);
  csl::siggen::Satellite sat;
  sat.pilot_chips = csl::codes::chip_sequence(boc, false, 4092);
  sat.data_chips = csl::codes::chip_sequence(boc, true, 4092);
  sat.pilot_weight = 0.5;
  sat.data_weight = 0.5;
  sat.pilot_phase = 0.25;
  sat.boc_log2 = 1;
  sat.code_rate = chip_rate;
  // Chip 4,032.5 at the start block, so the BOC channels arm within 60 chips
  const uint64_t start = block_ahead(h, 40);
  sat.code_phase = 4032.5 - std::fmod(0.375 * 16.0 * static_cast<double>(start), 4092.0);
  sat.doppler = 900.0;
  sat.cn0_dbhz = 55.0;
  generator.add(sat);
  h.source = library.source();
  load_code_memory(h, boc);

  // The L2C epoch is cut to 2,046 chips so that it closes within the test
  const auto l5 = csl::codes::gps_l5(csl::codes::l5_xb_state(100), csl::codes::l5_xb_state(5000));
  const auto l2c = csl::codes::gps_l2c(0x0ABCDEF, 0x1234567);

  const uint32_t taps[6] = {shape_word(true, -24, 7), shape_word(true, -43, 13), shape_word(true, -48, 1),
                            shape_word(true, -7, 2),  shape_word(true, -48, 13), shape_word(true, 20, 4)};
  for (int channel = 0; channel < 6; ++channel) {
    Image image;
    if (channel < 2) {
      image = aligned_to(image_from(boc), generator, sat, start);
    } else if (channel < 4) {
      image = image_from(l2c);
      image.code_len = 2046;
      image.code_rate = kFastRate;
      set_position(image, static_cast<uint64_t>(2046 - 300 - 101 * channel) << 32);
      image.start_block = start;
    } else {
      image = image_from(l5);
      image.code_rate = kFastRate;
      image.carr_freq = freq_word(-700.0 * channel);
      set_position(image, static_cast<uint64_t>(image.code_len - 400 - 37 * channel) << 32);
      image.start_block = start;
    }
    image.interval = (image.interval & ~0x1Fu) | 1u;
    image.shape = taps[channel];
    start_channel(h, channel, image);
  }
  h.run(300000);
  finish(h);

  judge(h, [&] {
    const size_t least[6] = {2, 2, 4, 4, 1, 1};
    for (int channel = 0; channel < 6; ++channel) {
      const csl::ShapeSetup shape = csl::ShapeSetup::decode(taps[channel]);
      expect_taps(h, channel, shape.first, shape.step, least[channel]);
    }
  });
}

// Epochs inside a block and on sample 0, where the closing segment is empty
CSL_TEST(shape_epoch_split, 350000) {
  bring_up_shape(h);
  Composite signal(h.options.seed ^ 0xE9, 2.0);
  const int first_samples[4] = {0, 5, 15, 1};
  const uint64_t start = block_ahead(h, 40);
  std::vector<Image> images;
  for (int channel = 0; channel < 4; ++channel) {
    Component sat = fast_ca(h, 20 + channel, 1.5, 800.0 * channel - 1200.0);
    const uint64_t position = position_for_epoch(1023, kFastRate, first_samples[channel], channel);
    place(sat, position, start);
    signal.add(sat);
    Image image = ca_image(20 + channel, sat, start);
    image.interval = 1 | (channel == 3 ? 2u << 12 : 0u);
    image.shape = shape_word(true, -48 + 5 * channel, 13 - channel);
    images.push_back(image);
  }
  h.source = signal.source();
  for (int channel = 0; channel < 4; ++channel) start_channel(h, channel, images[channel]);
  h.run(6 * kEpochCycles);
  finish(h);

  judge(h, [&] {
    for (int channel = 0; channel < 4; ++channel) {
      const auto pairs = pairs_of(h, channel);
      const csl::ShapeSetup shape = csl::ShapeSetup::decode(images[channel].shape);
      expect_taps(h, channel, shape.first, shape.step, 5);
      // 2,728 samples an epoch, so the epoch sample alternates by 8
      for (const Pair &pair : pairs) {
        const int sample = static_cast<int>(pair.dump.boundary % 16);
        h.check(sample % 8 == first_samples[channel] % 8, "channel %d: boundary on sample %d, expected %d or %d",
                channel, sample, first_samples[channel] % 8, first_samples[channel] % 8 + 8);
      }
    }
  });
}

// Pre-shift at 1 and 7 epochs with every sum_shift on a strong signal
CSL_TEST(shape_preshift, 400000) {
  BenchSetup setup;
  setup.meas_ring = false;
  bring_up_shape(h, setup);
  Composite signal(h.options.seed ^ 0x9F, 1.0);
  Component sat = fast_ca(h, 30, 6.0, 350.0);
  signal.add(sat);
  h.source = signal.source();

  const uint64_t start = block_ahead(h, 40);
  const struct {
    uint32_t epochs;
    uint32_t shift;
  } cases[] = {{1, 0}, {1, 2}, {7, 0}, {7, 1}, {7, 2}};
  for (int channel = 0; channel < 5; ++channel) {
    Image image = ca_image(30, sat, start);
    image.interval = interval_word(cases[channel].epochs, ALIGN_CODE, cases[channel].shift);
    image.shape = shape_word(true, -21, 6);
    start_channel(h, channel, image);
  }
  h.run(8 * kEpochCycles + 20000);
  finish(h);

  judge(h, [&] {
    for (int channel = 0; channel < 5; ++channel) expect_taps(h, channel, -21, 6, cases[channel].epochs == 1 ? 7 : 1);
  });
}

// Taps enabled, changed and disabled by commits, with PARTIAL on the
// interval that each commit splits
CSL_TEST(shape_commit, 550000) {
  bring_up_shape(h);
  Composite signal(h.options.seed ^ 0xC0, 2.0);
  Component sat = fast_ca(h, 14, 2.5, 2500.0);
  signal.add(sat);
  h.source = signal.source();

  const uint64_t start = block_ahead(h, 40);
  Image image = ca_image(14, sat, start);
  image.interval = 1;
  start_channel(h, 0, image);
  Image longer = image;
  longer.interval = 3;
  longer.shape = shape_word(true, -10, 3);
  start_channel(h, 1, longer);
  wait_state(h, 0, STATE_RUNNING, 100000);
  h.run(kEpochCycles);

  // Each commit lands in the next interval of channel 0
  image.shape = shape_word(true, -16, 4);
  h.check(commit(h, 0, image, MASK_SHAPE) == RESULT_ACCEPTED, "enabling commit refused");
  h.run(2 * kEpochCycles);
  image.shape = shape_word(true, -40, 11);
  h.check(commit(h, 0, image, MASK_SHAPE) == RESULT_ACCEPTED, "changing commit refused");
  longer.shape = shape_word(true, 12, 5);
  h.check(commit(h, 1, longer, MASK_SHAPE) == RESULT_ACCEPTED, "commit on the 3-epoch channel refused");
  h.run(2 * kEpochCycles);
  image.carr_freq += freq_word(20.0);
  h.check(commit(h, 0, image, MASK_CARR_FREQ) == RESULT_ACCEPTED, "frequency commit refused");
  h.run(2 * kEpochCycles);
  image.shape = shape_word(false, -40, 11);
  h.check(commit(h, 0, image, MASK_SHAPE) == RESULT_ACCEPTED, "disabling commit refused");
  longer.shape = shape_word(false, 12, 5);
  h.check(commit(h, 1, longer, MASK_SHAPE) == RESULT_ACCEPTED, "disabling commit on the 3-epoch channel refused");
  h.run(2 * kEpochCycles);
  image.shape = shape_word(true, 3, 2);
  image.carr_freq -= freq_word(20.0);
  h.check(commit(h, 0, image, MASK_SHAPE | MASK_CARR_FREQ) == RESULT_ACCEPTED, "joint commit refused");
  h.run(3 * kEpochCycles);
  finish(h);

  judge(h, [&] {
    // Channel 0: off, enabled (PARTIAL), changed (PARTIAL), frequency, off, enabled with the frequency (PARTIAL)
    const auto pairs = pairs_of(h, 0);
    int partials = 0;
    int off_after_on = 0;
    bool seen_on = false;
    for (const Pair &pair : pairs) {
      if (pair.has_taps) {
        seen_on = true;
        partials += pair.taps.partial;
        h.check(pair.dump.shape, "channel 0 seq %u: shape record after a dump without SHAPE", pair.dump.seq);
      } else if (seen_on) {
        ++off_after_on;
      }
    }
    h.check(!pairs.empty() && !pairs.front().has_taps, "channel 0: the first dump has a shape record");
    h.check(partials == 3, "channel 0: %d shape records with PARTIAL, 3 expected", partials);
    h.check(off_after_on >= 1, "channel 0: no dump without SHAPE after the disabling commit");
    h.check(!pairs.empty() && pairs.back().has_taps && pairs.back().taps.first == 3 && pairs.back().taps.step == 2,
            "channel 0: the last dump does not carry the last tap setup");
    h.check(partial_count(h, 1) == 1, "channel 1: %d shape records with PARTIAL, 1 expected", partial_count(h, 1));
  });
}

// Start, stop and abort with the taps on, and the LAST dump's shape record
CSL_TEST(shape_lifecycle, 450000) {
  bring_up_shape(h);
  Composite signal(h.options.seed ^ 0x1F, 2.0);
  Component sat = fast_ca(h, 5, 2.0, -900.0);
  signal.add(sat);
  h.source = signal.source();

  const uint64_t start = block_ahead(h, 40);
  Image image = ca_image(5, sat, start);
  image.interval = 1;
  image.shape = shape_word(true, -48, 13);
  for (int channel = 0; channel < 3; ++channel) start_channel(h, channel, image);
  // Channel 3 is aborted while armed
  Image later = image;
  later.start_block = start + 400;
  start_channel(h, 3, later);
  h.check(h.command(3, OP_ABORT) == RESULT_ACCEPTED, "abort of the armed channel 3 refused");
  wait_state(h, 0, STATE_RUNNING, 100000);
  h.run(2 * kEpochCycles + 9000);

  // Stop channel 0 (LAST with SHAPE) and abort channel 1 mid-interval
  h.check(h.command(0, OP_STOP) == RESULT_ACCEPTED, "stop refused");
  h.check(h.command(1, OP_ABORT) == RESULT_ACCEPTED, "abort refused");
  wait_state(h, 0, STATE_STOPPED, 100000);
  wait_state(h, 1, STATE_STOPPED, 100000);

  // Channel 1 again with other taps, and channel 0 with the taps off
  Image again = ca_image(5, sat, block_ahead(h, 40));
  again.interval = 1;
  again.shape = shape_word(true, 0, 6);
  start_channel(h, 1, again);
  again.shape = 0;
  start_channel(h, 0, again);
  h.run(3 * kEpochCycles);
  h.check(h.command(2, OP_STOP) == RESULT_ACCEPTED, "stop of channel 2 refused");
  h.run(kEpochCycles);
  finish(h);

  judge(h, [&] {
    const auto zero = pairs_of(h, 0);
    int last_with_taps = 0;
    for (const Pair &pair : zero) last_with_taps += pair.dump.last && pair.has_taps;
    h.check(last_with_taps == 1, "channel 0: %d LAST dumps with a shape record, 1 expected", last_with_taps);
    h.check(!zero.empty() && !zero.back().has_taps, "channel 0: the restart without taps still has shape records");
    const auto one = pairs_of(h, 1);
    int new_setup = 0;
    for (const Pair &pair : one) {
      h.check(pair.has_taps, "channel 1 seq %u without a shape record", pair.dump.seq);
      new_setup += pair.has_taps && pair.taps.first == 0 && pair.taps.step == 6;
    }
    h.check(new_setup >= 2, "channel 1: %d shape records of the restart", new_setup);
    const auto two = pairs_of(h, 2);
    h.check(!two.empty() && two.back().dump.last && two.back().has_taps, "channel 2: the stop gave no LAST pair");
    h.check(pairs_of(h, 3).empty(), "channel 3 dumped after its abort");
  });
}

// All 96 channels with taps on, every context compared through its pairs
CSL_TEST(shape_96, 500000) {
  BenchSetup setup;
  setup.dump_log2 = 12;
  setup.meas_ring = false;
  bring_up_shape(h, setup);
  Composite signal(h.options.seed ^ 0x96, 2.0);
  std::vector<Component> sats;
  for (int prn = 1; prn <= 6; ++prn) {
    sats.push_back(fast_ca(h, prn, 1.2, -2500.0 + 900.0 * prn));
    signal.add(sats.back());
  }
  h.source = signal.source();

  std::vector<uint32_t> words(kChannels);
  for (int channel = 0; channel < kChannels; ++channel) {
    const int step = 1 + channel % 13;
    const int first = -48 + (channel * 7) % (97 - 7 * step);
    words[channel] = shape_word(true, first, step);
    const int prn = 1 + channel % 6;
    Image image = ca_image(prn, sats[prn - 1], block_ahead(h, 12));
    image.interval = interval_word(1 + channel % 2, ALIGN_CODE, channel % 3);
    image.corr = corr_word(1 + channel % 16, 1 + (channel * 5) % 16);
    if (channel % 4 == 3) image.interval |= 1u << 16;
    image.shape = words[channel];
    start_channel(h, channel, image);
  }
  h.run(5 * kEpochCycles);
  finish(h);

  h.check(h.dump.drop_count == 0, "%u dump ring records dropped", h.dump.drop_count);
  h.read(reg::ERR_STATUS);
  judge(h, [&] {
    for (int channel = 0; channel < kChannels; ++channel) {
      const csl::ShapeSetup shape = csl::ShapeSetup::decode(words[channel]);
      expect_taps(h, channel, shape.first, shape.step, 2);
    }
    h.note("%llu shape records", static_cast<unsigned long long>(h.dump.shape_records));
  });
}

namespace {

// One search with handover, its result from the acquisition model and its
// start handed to the top-level model
class Handover {
 public:
  explicit Handover(Harness &h) : h_(h) {}

  void start(const SampleSource &source) {
    h_.model.on_conditioned = [this](uint64_t n, int32_t i, int32_t q, bool blank) {
      if (n >= conditioned_.size()) conditioned_.resize(n + 1);
      conditioned_[n] = csl::AcqSample{i, q, blank};
    };
    h_.source = source;
    bring_up(h_);
  }

  AcqResult run(const AcqJob &job) {
    const uint32_t gen = (job.boc ? 16u : 0);
    h_.write(window(acq::kGenCtrl), gen);
    h_.write(window(acq::kMemBase), 0);
    for (int g = 0; g < 2; ++g) {
      const csl::AcqLfsr &lfsr = job.lfsr[g];
      const uint16_t base = static_cast<uint16_t>(acq::kLfsrTaps + acq::kLfsrStride * g);
      h_.write(window(base), lfsr.taps);
      h_.write(window(static_cast<uint16_t>(base + 4)), lfsr.init);
      h_.write(window(static_cast<uint16_t>(base + 8)), lfsr.mask_pilot);
      h_.write(window(static_cast<uint16_t>(base + 12)), lfsr.mask_data);
      h_.write(window(static_cast<uint16_t>(base + 16)), lfsr.stages);
    }
    h_.write(window(acq::kCodeLen), job.code_len);
    h_.write(window(acq::kRate), job.rate);
    h_.write(window(acq::kFreq), job.freq);
    h_.write(window(acq::kFreqStep), job.freq_step);
    h_.write(window(acq::kSearch), job.bins | (job.coherent << 8) | (job.noncoherent << 16) | (job.shift << 24));
    h_.write(window(acq::kSnap), job.thresh | (job.new_snapshot ? 1u << 16 : 0));
    h_.write(window(acq::kDetect), job.detect_threshold);
    h_.write(window(acq::kHandover), job.channel | (job.handover ? 1u << 8 : 0) | (job.period << 16));
    h_.write(window(acq::kHoFreq), job.ho_freq);
    h_.write(window(acq::kHoFreqStep), job.ho_freq_step);
    h_.write(window(acq::kCmd), 1);
    h_.check((h_.read(window(acq::kCmd)) & 3) == acq::kPushAccepted, "acquisition push refused");
    h_.acq_window.model.take();

    const uint64_t end = h_.cycle() + 400000;
    while (!(raw(reg::IRQ_STATUS) & IRQ_ACQ_DONE)) {
      if (h_.cycle() > end) {
        h_.fail("no ACQ_DONE within 400,000 cycles");
        throw TestAbort{"acquisition result"};
      }
      h_.run(500);
    }
    h_.model.acq_done(h_.position_at(h_.cycle()));
    h_.write(reg::IRQ_STATUS, IRQ_ACQ_DONE);

    uint64_t s0 = 0;
    if (job.new_snapshot) {
      s0 = raw(window(acq::kResSnapLo)) | (static_cast<uint64_t>(raw(window(acq::kResSnapHi))) << 32);
    }
    auto samples = [this](uint64_t n) {
      if (n >= conditioned_.size()) throw TestAbort{"acquisition input"};
      return conditioned_[n];
    };
    auto memory = [](uint32_t) { return 0u; };
    AcqResult result = h_.acq_window.model.search(job, s0, samples, memory);
    handover(job, result);
    h_.acq_window.model.post(result);
    h_.read(window(acq::kResStatus));
    h_.write(window(acq::kCmd), 4);
    return result;
  }

 private:
  uint32_t raw(uint16_t addr) {
    auto txn = std::make_shared<AxilTxn>();
    txn->addr = addr;
    txn->check_model = false;
    h_.access(txn);
    return txn->rdata;
  }

  void handover(const AcqJob &job, AcqResult &result) {
    if (!result.detected || result.job_status != acq::kJobSearched) return;
    const uint64_t block =
        raw(window(acq::kResHoBlockLo)) | (static_cast<uint64_t>(raw(window(acq::kResHoBlockHi))) << 32);
    csl::AcqStart start;
    bool found = false;
    const uint64_t now = h_.current_block();
    for (uint64_t back = 0; back <= std::min<uint64_t>(now, 2000) && !found; ++back) {
      found = h_.acq_window.model.handover_start(job, result, now - back, start) && start.block == block;
    }
    if (!found) {
      h_.fail("handover: start block %llu is not the model's", static_cast<unsigned long long>(block));
      throw TestAbort{"handover block"};
    }

    // The job's code and the template, taps included
    csl::Setup setup;
    for (int g = 0; g < 2; ++g) {
      setup.lfsr[g].taps = job.lfsr[g].taps;
      setup.lfsr[g].init = job.lfsr[g].init;
      setup.lfsr[g].mask_pilot = job.lfsr[g].mask_pilot;
      setup.lfsr[g].mask_data = job.lfsr[g].mask_data;
      setup.lfsr[g].stages = static_cast<uint8_t>(job.lfsr[g].stages);
    }
    setup.code_len = job.code_len;
    const csl::AcqTemplate &t = start.templ;
    setup.offset_early = static_cast<uint8_t>(t.corr & 0x1F);
    setup.offset_very_early = static_cast<uint8_t>((t.corr >> 8) & 0x1F);
    setup.interval_epochs = static_cast<uint8_t>(t.interval & 0x1F);
    setup.align = static_cast<uint8_t>((t.interval >> 8) & 3);
    setup.sum_shift = static_cast<uint8_t>((t.interval >> 12) & 3);
    setup.one_bit = (t.interval >> 16) & 1;
    setup.sec_pilot = t.sec_pilot;
    setup.sec_data = t.sec_data;
    setup.sec_pilot_len = static_cast<uint8_t>(t.sec_ctrl & 0xFF);
    setup.sec_pilot_init = static_cast<uint8_t>((t.sec_ctrl >> 8) & 0x7F);
    setup.sec_data_len = static_cast<uint8_t>((t.sec_ctrl >> 16) & 0xFF);
    setup.sec_data_init = static_cast<uint8_t>((t.sec_ctrl >> 24) & 0x7F);
    for (size_t w = 0; w < setup.loop_cfg.size() && w < t.loop.size(); ++w) setup.loop_cfg[w] = t.loop[w];
    setup.sync_cfg = static_cast<uint16_t>(t.sync);
    setup.shape = csl::ShapeSetup::decode(t.shape);
    const csl::Result outcome =
        h_.model.acq_start(static_cast<int>(job.channel), setup, start.block, start.carr_phase, start.carr_freq,
                           start.code_rate, start.code_chip, start.code_frac, h_.position_at(h_.cycle()));
    switch (outcome) {
      case csl::Result::Accepted: result.handover = acq::kHandoverAccepted; break;
      case csl::Result::Busy: result.handover = acq::kHandoverBusy; break;
      case csl::Result::Late: result.handover = acq::kHandoverLate; break;
      default: result.handover = acq::kHandoverRefused; break;
    }
    result.posted = true;
    result.start = start;
  }

  Harness &h_;
  std::vector<csl::AcqSample> conditioned_;
};

}  // namespace

// Acquisition handover starts with the template's taps: refused for an
// illegal HO_SHAPE, then started with taps other than the host's ST_SHAPE,
// and changed by a commit on the handed-over channel
CSL_TEST(shape_handover, 1200000) {
  Handover bench(h);
  h.dump.keep_expected = true;
  Composite composite(h.options.seed, 2.0);
  Component signal = fast_ca(h, 7, 1.0, kBinHz);
  composite.add(signal);
  bench.start(composite.source());

  Image host;
  host.shape = shape_word(true, -20, 5);
  host.interval = 1;
  h.stage(host, true);
  h.write(window(acq::kHoShape), 0xFFFFFFFF);
  h.read(window(acq::kHoShape));

  AcqJob job = ca_job(7, kFastRate, 0.0, 3);
  job.handover = true;
  job.channel = 6;
  h.write(window(acq::kHoShape), shape_word(true, -42, 13));
  AcqResult result = bench.run(job);
  h.check(result.handover == acq::kHandoverRefused, "handover with a tap at +49: outcome %d, refused expected",
          result.handover);
  h.read(window(acq::kResStatus));

  job.channel = 5;
  job.new_snapshot = false;
  h.write(window(acq::kHoShape), shape_word(true, -48, 13));
  result = bench.run(job);
  h.check(result.handover == acq::kHandoverAccepted, "handover outcome %d, the model expects it accepted",
          result.handover);
  wait_state(h, 5, STATE_RUNNING, 200000);
  h.run(2 * kEpochCycles);

  host.shape = shape_word(true, -32, 9);
  h.check(commit(h, 5, host, MASK_SHAPE) == RESULT_ACCEPTED, "tap commit on the handed-over channel refused");
  h.run(4 * kEpochCycles);
  finish(h);

  judge(h, [&] {
    const auto pairs = pairs_of(h, 5);
    h.check(pairs.size() >= 4, "%zu dumps of the handed-over channel", pairs.size());
    h.check(!pairs.empty() && pairs.front().has_taps && pairs.front().taps.first == -48 &&
                pairs.front().taps.step == 13,
            "the handover did not start the template's taps");
    h.check(!pairs.empty() && pairs.back().has_taps && pairs.back().taps.first == -32,
            "the commit did not change the taps");
    h.check(partial_count(h, 5) == 1, "%d shape records with PARTIAL, 1 expected", partial_count(h, 5));
    h.check(pairs_of(h, 6).empty(), "the refused handover channel dumped");
  });
}

// 20 ms of records with the taps on, bit for bit with the model: C/A at the
// nominal rate with every firmware pre-shift, a channel whose taps saturate,
// and L5 and L2C channels
CSL_TEST(shape_20ms, 9500000) {
  BenchSetup setup;
  setup.meas_ring = false;
  setup.input = false;
  bring_up_shape(h, setup);
  const uint64_t start = 4;

  // Hard-limited C/A carrier, so the 20 ms sums at sum_shift 0 clip near the prompt
  Component sat;
  sat.chips = ca_chips(9);
  sat.code_rate = rate_word(1.023e6);
  sat.carr_freq = freq_word(1871.3);
  sat.carr_phase0 = 0x12345678;
  place(sat, (1021ull << 32) + 0x40000000u, start);
  h.source = [&sat](uint64_t n, int &i, int &q) {
    const int chip = sat.chips[(sat.position(n) >> 32) % sat.chips.size()];
    const uint32_t phase = sat.phase(n);
    const double angle = 2.0 * M_PI * (static_cast<double>(phase) / 4294967296.0);
    i = std::cos(angle) * chip > 0 ? 7 : -7;
    q = std::sin(angle) * chip > 0 ? 7 : -7;
  };

  const struct {
    uint32_t epochs;
    uint32_t shift;
    uint32_t shape;
  } cases[] = {
      {1, 0, shape_word(true, -21, 6)},  {7, 0, shape_word(true, -48, 13)}, {14, 1, shape_word(true, -8, 2)},
      {20, 2, shape_word(true, -43, 13)}, {20, 0, shape_word(true, -44, 12)},
  };
  for (int channel = 0; channel < 5; ++channel) {
    Image image = ca_image(9, sat, start);
    image.interval = interval_word(cases[channel].epochs, ALIGN_CODE, cases[channel].shift);
    image.shape = cases[channel].shape;
    start_channel(h, channel, image);
  }
  const auto l5 = csl::codes::gps_l5(csl::codes::l5_xb_state(321), csl::codes::l5_xb_state(4321));
  const auto l2c = csl::codes::gps_l2c(0x0ABCDEF, 0x1234567);
  for (int channel = 5; channel < 9; ++channel) {
    Image image = image_from(channel < 7 ? l5 : l2c);
    image.code_rate = channel < 7 ? rate_word(10.23e6) : rate_word(1.023e6);
    image.carr_freq = freq_word(300.0 * channel);
    image.interval = interval_word(1, ALIGN_CODE, 0);
    set_position(image, static_cast<uint64_t>(image.code_len - (channel < 7 ? 200 : 20) * channel) << 32);
    image.start_block = start;
    image.shape = shape_word(true, -48 + 3 * channel, 10);
    start_channel(h, channel, image);
  }
  h.set_input(true);

  // 20 ms and the boundary of the longest intervals
  h.run(21ull * 384000);
  finish(h);
  h.read(reg::ERR_STATUS);

  judge(h, [&] {
    for (int channel = 0; channel < 9; ++channel) {
      const csl::ShapeSetup shape = csl::ShapeSetup::decode(channel < 5 ? cases[channel].shape
                                                                        : shape_word(true, -48 + 3 * channel, 10));
      expect_taps(h, channel, shape.first, shape.step, 1);
    }
    const auto clipped = pairs_of(h, 4);
    bool near_saturated = false;
    bool far_clear = false;
    for (const Pair &pair : clipped) {
      // Taps at -44 to +40: tap 4 (+4) sits on the prompt's peak, taps 0 and 7 over a chip off
      near_saturated = near_saturated || ((pair.taps.tap_saturated >> 3) & 3) != 0;
      far_clear = far_clear || (pair.taps.tap_saturated & 0x81) == 0;
    }
    h.check(near_saturated, "channel 4: no tap near the prompt saturated at sum_shift 0 over 20 ms");
    h.check(far_clear, "channel 4: taps over a chip from the prompt saturated");
    h.note("%llu shape records", static_cast<unsigned long long>(h.dump.shape_records));
  });
}

}  // namespace csl_tb
