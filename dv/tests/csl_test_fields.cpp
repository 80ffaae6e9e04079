// Joint field rules: the data-code secondary search and the aligned epoch bound
#include <algorithm>
#include <cmath>
#include <memory>
#include <random>

#include "csl_test_util.h"

namespace csl_tb {
namespace {

constexpr uint32_t kFastRate = 0x60000000;

// 774 chips at this rate close one epoch in 2,193 samples. The loop's clamp
// is R + (R >> 4) = 0x5FFFFFFF, where the epoch is 2,064.0000013 samples, so
// 774 chips sit exactly on the epoch bound and 773 fall below it. Faster
// rates meet the clamp's cap of 0x60000000, where the bound is the same.
constexpr uint32_t kEdgeRate = 0x5A5A5A5A;
constexpr uint32_t kEdgeCode = 774;

// 700 chips at this rate meet the bound exactly, one step faster falls
// below it
constexpr uint32_t kRatedRate = 0x51B6EC81;
constexpr uint32_t kRatedCode = 700;

// Secondary codes of five bits. No cyclic shift of the data code equals the
// code or its inverse, so a clean search finds one phase only.
constexpr uint32_t kPilotCode = 0x05;
constexpr uint32_t kDataCode = 0x03;
constexpr uint32_t kCodeBits = 5;

uint32_t sec_word(uint32_t pilot_len, uint32_t data_len) { return pilot_len | (data_len << 16); }

// A refusal with BAD_FIELD in CMD and CH_STATUS, counted and flagged, and the
// channel left in its state
void expect_refused(Harness &h, int channel, int op, int state, const char *what) {
  const uint32_t refused = h.read(reg::REFUSE_COUNT);
  const int result = h.command(channel, op);
  h.check(result == RESULT_BAD_FIELD, "%s: result %d, the test expects BAD_FIELD", what, result);
  const uint32_t status = channel_status(h, channel);
  h.check(status_result(status) == RESULT_BAD_FIELD, "%s: CH_STATUS result %d", what, status_result(status));
  h.check(status_state(status) == state, "%s: channel %d left in state %d, it was %d", what, channel,
          status_state(status), state);
  h.check(h.read(reg::REFUSE_COUNT) == refused + 1, "%s: REFUSE_COUNT did not count the refusal", what);
  h.check((h.read(reg::ERR_STATUS) & ERR_CMD_REFUSED) != 0, "%s: ERR_STATUS.CMD_REFUSED not set", what);
  h.write(reg::ERR_STATUS, ERR_CMD_REFUSED);
}

void expect_accepted(Harness &h, int channel, int op, const char *what) {
  const int result = h.command(channel, op);
  h.check(result == RESULT_ACCEPTED, "%s: result %d, the test expects it accepted", what, result);
}

int model_applies(Harness &h, int channel) {
  int applies = 0;
  for (const auto &link : h.model.chain) {
    if (link.entry.channel == channel && link.entry.apply_marker) ++applies;
  }
  return applies;
}

bool record_version(const csl::Record &record) { return (record.bytes[2] & 0x04) != 0; }

}  // namespace

// A secondary search must follow a code with a length, and the other code's
// length, when not 0, must divide it. Starts and commits that break the rule
// are refused, and the setups at its edges are accepted.
CSL_TEST(use_data_refused, 900000) {
  bring_up(h);
  h.model.keep_chain = true;
  h.write(reg::SYNC_TIMEOUT, 0);

  Image base = short_code_image(1023, kFastRate, block_ahead(h, 30), 0);
  base.sec_pilot[0] = 0x9C3A5;
  base.sec_data[0] = 0x2B5;

  // Refused starts: the data code followed with a longer pilot code (L5 on
  // the data), a data search without a data code, and a pilot search whose
  // data code is longer than the pilot code
  struct Setup {
    int channel;
    uint32_t align;
    uint32_t sync;
    uint32_t pilot_len;
    uint32_t data_len;
    const char *what;
  };
  const Setup refused[] = {
      {30, ALIGN_SECONDARY, SYNC_USE_DATA, 20, 10, "data search on a 20-bit pilot and a 10-bit data code"},
      {30, ALIGN_SECONDARY, SYNC_USE_DATA, 10, 0, "data search without a data code"},
      {30, ALIGN_SECONDARY, 0, 10, 20, "pilot search on a 10-bit pilot and a 20-bit data code"},
      {30, ALIGN_SECONDARY, 0, 0, 10, "pilot search without a pilot code"},
  };
  for (const Setup &setup : refused) {
    Image image = base;
    image.interval = interval_word(2, setup.align, 0);
    image.sync = setup.sync;
    image.sec_ctrl = sec_word(setup.pilot_len, setup.data_len);
    h.stage(image);
    expect_refused(h, setup.channel, OP_START, STATE_STOPPED, setup.what);
  }

  // Accepted at the edges: equal lengths, no pilot code, a data code that a
  // shorter pilot code divides, L5 on the pilot, and bit alignment
  const Setup accepted[] = {
      {31, ALIGN_SECONDARY, SYNC_USE_DATA, 10, 10, "data search on 10 and 10 bits"},
      {32, ALIGN_SECONDARY, SYNC_USE_DATA, 0, 20, "data search without a pilot code"},
      {33, ALIGN_SECONDARY, SYNC_USE_DATA, 10, 20, "data search on a 10-bit pilot and a 20-bit data code"},
      {34, ALIGN_BIT, SYNC_USE_DATA | 2, 20, 10, "bit alignment on the data with 20 and 10 bits"},
      {35, ALIGN_SECONDARY, 0, 20, 10, "pilot search on a 20-bit pilot and a 10-bit data code"},
  };
  for (const Setup &setup : accepted) {
    Image image = base;
    image.start_block = block_ahead(h, 20);
    image.interval = interval_word(2, setup.align, 0);
    image.sync = setup.sync;
    image.sec_ctrl = sec_word(setup.pilot_len, setup.data_len);
    h.stage(image);
    expect_accepted(h, setup.channel, OP_START, setup.what);
  }
  for (int channel = 31; channel <= 35; ++channel) wait_state(h, channel, STATE_RUNNING, 200000);
  h.run(6000);

  // Refused commits: USE_DATA named on the L5-like pilot search, and
  // secondary alignment named on the bit-aligned channel that syncs on the
  // data, with that channel's own USE_DATA
  const int applies_31 = model_applies(h, 31);
  const int applies_34 = model_applies(h, 34);
  const int applies_35 = model_applies(h, 35);
  Image change = base;
  change.interval = interval_word(2, ALIGN_SECONDARY, 0);
  change.sync = SYNC_USE_DATA;
  change.mask = MASK_SYNC;
  h.stage(change);
  expect_refused(h, 35, OP_COMMIT, STATE_RUNNING, "commit of USE_DATA on a pilot search");
  change.sync = SYNC_USE_DATA | 2;
  change.mask = MASK_INTERVAL;
  h.stage(change);
  expect_refused(h, 34, OP_COMMIT, STATE_RUNNING, "commit of secondary alignment with the channel's USE_DATA");

  // Commits that pass: secondary alignment and a pilot search named
  // together on the same channel, and a code rate checked with the
  // channel's own values
  change.sync = 2;
  change.mask = MASK_INTERVAL | MASK_SYNC;
  h.stage(change);
  expect_accepted(h, 34, OP_COMMIT, "secondary alignment and a pilot search named together");
  change.code_rate = kFastRate - 0x100;
  change.mask = MASK_CODE_RATE;
  h.stage(change);
  expect_accepted(h, 31, OP_COMMIT, "code rate commit on the data search");

  // The refused commit left channel 35 on its setup: no apply, and the
  // setup version of its records never flips
  h.run(8 * 2728 * kSampleCycles);
  finish(h);
  h.check(model_applies(h, 35) == applies_35, "channel 35 applied a commit after its refusal");
  h.check(model_applies(h, 34) == applies_34 + 1, "channel 34 applied %d commits, one expected",
          model_applies(h, 34) - applies_34);
  h.check(model_applies(h, 31) == applies_31 + 1, "channel 31 applied %d commits, one expected",
          model_applies(h, 31) - applies_31);
  int records_35 = 0;
  int flipped_35 = 0;
  for (const auto &record : h.dump.seen) {
    if ((record.bytes[1] & 0x7F) != 35) continue;
    ++records_35;
    if (record_version(record)) ++flipped_35;
  }
  h.check(records_35 >= 6 && flipped_35 == 0, "channel 35: %d records, %d with the setup version flipped",
          records_35, flipped_35);
  for (const auto &link : h.model.chain) {
    if (link.entry.channel == 35 && link.entry.marker()) {
      h.check((link.entry.sync_cfg & SYNC_USE_DATA) == 0, "channel 35 carries USE_DATA on a marker");
    }
  }
}

// Secondary sync on the data code with pilot and data codes of five bits: the
// search follows the data code and restarts both codes on its edge, so the
// aligned pilot intervals are coherent as well
CSL_TEST(sync_sec_data, 1300000) {
  bring_up(h);
  h.model.keep_chain = true;
  h.write(reg::SYNC_SEC, 0u | (1u << 8));
  h.write(reg::SYNC_TIMEOUT, 0);

  // Primary chips of both streams from the channel's own generator
  const uint32_t length = 832;
  const uint64_t start = block_ahead(h, 30);
  Image image = short_code_image(length, kFastRate, start, 0);
  h.stage(image);
  const std::vector<int8_t> pilot_primary = h.model.generator_chips(h.model.staged_setup(), false, length);
  const std::vector<int8_t> data_primary = h.model.generator_chips(h.model.staged_setup(), true, length);

  Component pilot;
  Component data;
  for (uint32_t e = 0; e < kCodeBits; ++e) {
    const int pilot_sign = ((kPilotCode >> e) & 1) ? -1 : 1;
    const int data_sign = ((kDataCode >> e) & 1) ? -1 : 1;
    for (uint32_t c = 0; c < length; ++c) {
      pilot.chips.push_back(static_cast<int8_t>(pilot_primary[c] * pilot_sign));
      data.chips.push_back(static_cast<int8_t>(data_primary[c] * data_sign));
    }
  }
  const uint64_t span = static_cast<uint64_t>(length) << 32;
  pilot.code_rate = kFastRate;
  pilot.code_pos0 = h.rng() % (kCodeBits * span);
  pilot.carr_freq = freq_word(650.0);
  pilot.carr_phase0 = h.random32();
  pilot.amplitude = 2.0;
  data.code_rate = pilot.code_rate;
  data.code_pos0 = pilot.code_pos0;
  data.carr_freq = pilot.carr_freq;
  data.carr_phase0 = pilot.carr_phase0;
  data.amplitude = 2.0;
  Composite signal(h.options.seed, 1.0);
  signal.add(pilot);
  signal.add(data);
  h.source = signal.source();

  image.carr_freq = pilot.carr_freq;
  image.carr_phase = pilot.phase(16 * start);
  set_position(image, pilot.position(16 * start) % span);
  image.sec_ctrl = sec_word(kCodeBits, kCodeBits);
  image.sec_pilot[0] = kPilotCode;
  image.sec_data[0] = kDataCode;
  image.interval = interval_word(kCodeBits, ALIGN_SECONDARY, 0);
  image.sync = SYNC_USE_DATA;
  const int channel = 52;
  start_channel(h, channel, image);

  h.wait_until([&] { return aligned_dumps(h, channel) >= 3; }, 1100000, "three aligned intervals");
  h.check(((h.read(reg::SYNC_COUNT) >> 8) & 0xFF) == 1, "SYNC_COUNT.SEC is not 1");
  finish(h);
  h.check(h.sync_model.channel(channel).sec_sync, "the model did not declare secondary sync");

  // One-epoch intervals, then five-epoch intervals opening on code edges
  // with coherent sums on both prompts
  double pilot_one = 0.0;
  double data_one = 0.0;
  int one = 0;
  int aligned = 0;
  uint64_t previous = 0;
  for (const auto &record : h.dump.seen) {
    if ((record.bytes[1] & 0x7F) != channel) continue;
    const uint64_t boundary = record.dump().boundary;
    const uint64_t epoch = static_cast<uint64_t>(
        (static_cast<unsigned __int128>(pilot.code_pos0) + static_cast<unsigned __int128>(boundary) * kFastRate) /
        span);
    if ((record.bytes[3] & 0x01) == 0) {
      pilot_one += dump_power(record, 2);
      data_one += dump_power(record, 5);
      ++one;
      previous = epoch;
      continue;
    }
    ++aligned;
    h.check(epoch % kCodeBits == 0, "aligned interval closes at signal epoch %llu, not on a code edge",
            static_cast<unsigned long long>(epoch));
    if (aligned > 1) {
      h.check(epoch - previous == kCodeBits, "aligned interval of %llu epochs",
              static_cast<unsigned long long>(epoch - previous));
    }
    previous = epoch;
    if (one > 0) {
      const double gain = kCodeBits * kCodeBits * 0.5;
      h.check(dump_power(record, 2) > gain * pilot_one / one, "aligned pilot power %.3g is not coherent (%.3g)",
              dump_power(record, 2), pilot_one / one);
      h.check(dump_power(record, 5) > gain * data_one / one, "aligned data power %.3g is not coherent (%.3g)",
              dump_power(record, 5), data_one / one);
    }
  }
  h.check(aligned >= 3, "only %d aligned records", aligned);
}

// Starts and commits around the epoch bound of aligned channels
CSL_TEST(epoch_bound_refused, 900000) {
  bring_up(h);
  h.model.keep_chain = true;

  // Code length at a fixed rate: one chip short of the bound, then on it.
  // At the fastest rate the clamp's cap keeps the bound at 774 chips, so 774
  // chips meet it and fail the dump rate instead, and 816 chips pass both.
  Image image = short_code_image(kEdgeCode - 1, kEdgeRate, block_ahead(h, 30), 0);
  image.interval = interval_word(2, ALIGN_BIT, 0);
  image.sync = 2;
  h.stage(image);
  expect_refused(h, 40, OP_START, STATE_STOPPED, "bit alignment on 773 chips at 0x5A5A5A5A");
  image.interval = interval_word(2, ALIGN_SECONDARY, 0);
  image.sec_ctrl = kCodeBits;
  image.sec_pilot[0] = kPilotCode;
  h.stage(image);
  expect_refused(h, 40, OP_START, STATE_STOPPED, "secondary alignment on 773 chips at 0x5A5A5A5A");
  image.code_rate = kFastRate;
  image.interval = interval_word(2, ALIGN_BIT, 0);
  h.stage(image);
  expect_refused(h, 40, OP_START, STATE_STOPPED, "bit alignment on 773 chips at 0x60000000");
  image.code_len = kEdgeCode;
  h.stage(image);
  start_channel(h, 40, image, RESULT_TOO_FAST);
  image.code_len = 816;
  image.start_block = block_ahead(h, 20);
  h.stage(image);
  expect_accepted(h, 40, OP_START, "bit alignment on 816 chips at 0x60000000");
  image.code_len = kEdgeCode;
  image.code_rate = kEdgeRate;
  image.start_block = block_ahead(h, 20);
  h.stage(image);
  expect_accepted(h, 41, OP_START, "bit alignment on 774 chips at 0x5A5A5A5A");

  // Code rate at a fixed length: 700 chips pass up to 0x51B6EC81
  Image rated = short_code_image(kRatedCode, kRatedRate + 1, block_ahead(h, 30), 0);
  rated.interval = interval_word(2, ALIGN_BIT, 0);
  rated.sync = 2;
  h.stage(rated);
  expect_refused(h, 43, OP_START, STATE_STOPPED, "bit alignment on 700 chips at 0x51B6EC82");
  rated.code_rate = kRatedRate;
  rated.start_block = block_ahead(h, 20);
  h.stage(rated);
  expect_accepted(h, 43, OP_START, "bit alignment on 700 chips at 0x51B6EC81");

  // The same code at a rate past the bound but within the dump rate runs
  // with code alignment
  Image code = rated;
  code.code_rate = 0x52000000;
  code.interval = interval_word(1, ALIGN_CODE, 0);
  code.start_block = block_ahead(h, 20);
  h.stage(code);
  expect_accepted(h, 42, OP_START, "code alignment on 700 chips at 0x52000000");
  wait_state(h, 42, STATE_RUNNING, 200000);
  wait_state(h, 43, STATE_RUNNING, 200000);

  // Commits: a code rate one step past the bound on the bit-aligned
  // channel, and bit alignment on the code-aligned channel at its own rate
  Image change = rated;
  change.code_rate = kRatedRate + 1;
  change.mask = MASK_CODE_RATE;
  h.stage(change);
  expect_refused(h, 43, OP_COMMIT, STATE_RUNNING, "code rate 0x51B6EC82 on bit alignment");
  change.code_rate = kRatedRate - 0x1000;
  h.stage(change);
  expect_accepted(h, 43, OP_COMMIT, "code rate 0x51B6DC81 on bit alignment");
  change.interval = interval_word(2, ALIGN_BIT, 0);
  change.mask = MASK_INTERVAL;
  h.stage(change);
  expect_refused(h, 42, OP_COMMIT, STATE_RUNNING, "bit alignment at 0x52000000");
  change.mask = MASK_SYNC;
  change.sync = 4;
  h.stage(change);
  expect_accepted(h, 42, OP_COMMIT, "ST_SYNC alone on code alignment");

  // Alignment and a rate on the bound named together pass on that channel
  change.mask = MASK_INTERVAL | MASK_CODE_RATE;
  change.code_rate = kRatedRate;
  h.stage(change);
  expect_accepted(h, 42, OP_COMMIT, "bit alignment with a rate on the bound");

  // A rate of 0 always passes
  change.mask = MASK_CODE_RATE;
  change.code_rate = 0;
  h.stage(change);
  expect_accepted(h, 43, OP_COMMIT, "code rate 0 on bit alignment");
  h.run(4 * 2200 * kSampleCycles);
  h.command(43, OP_ABORT);
  finish(h);
}

// A bit-aligned channel whose code loop sits at the clamp, where one epoch of
// the 774-chip code lasts 2,064 samples. The signal stays half a chip ahead
// of the replica, so every dump sees a positive code error, and the DLL's
// gain puts every posted rate on the clamp. The signal follows the replica's
// rate: the start rate until the first update's target block, the clamp from
// there on, which the model gives from the channel's first dump.
CSL_TEST(sync_clamp_bit, 1400000) {
  bring_up(h);
  h.model.keep_chain = true;
  h.write(reg::SYNC_BIT, 2u | (3u << 8));
  h.write(reg::SYNC_TIMEOUT, 0);

  const int channel = 63;
  const uint32_t clamp = kEdgeRate + (kEdgeRate >> 4);
  const uint64_t start = block_ahead(h, 30);
  Image image = short_code_image(kEdgeCode, kEdgeRate, start, 100ull << 32);
  image.interval = interval_word(2, ALIGN_BIT, 0);
  image.sync = 2;
  image.corr = 16 | (16u << 8);
  image.carr_freq = freq_word(-1250.0);
  image.carr_phase = 0x1234567u;
  image.loop[0] = 0x2u | (3u << 12) | (4u << 16) | (16u << 20);
  image.loop[3] = static_cast<uint32_t>((35u << 10) | 1023u) << 16;
  h.stage(image);
  const std::vector<int8_t> chips = h.model.generator_chips(h.model.staged_setup(), false, kEdgeCode);

  struct Signal {
    std::vector<int8_t> chips;
    std::mt19937_64 rng{17};
    std::normal_distribution<double> gauss{0.0, 1.0};
    uint64_t begin = 0;
    __int128 position = 0;
    uint64_t change = UINT64_MAX;
    uint32_t freq = 0;
    uint32_t phase = 0;

    // Position at sample n, whole code periods added so that it stays positive
    __int128 at(uint64_t n, uint32_t slow_rate, uint32_t fast_rate, __int128 span) const {
      const int64_t slow = static_cast<int64_t>(std::min(n, change)) - static_cast<int64_t>(begin);
      const int64_t fast = n > change ? static_cast<int64_t>(n - change) : 0;
      return position + static_cast<__int128>(slow) * slow_rate + static_cast<__int128>(fast) * fast_rate +
             span * 1024;
    }
  };
  auto signal = std::make_shared<Signal>();
  signal->chips = chips;
  signal->begin = 16 * start;
  signal->position = (static_cast<__int128>(100) << 32) + (static_cast<__int128>(1) << 31);
  signal->freq = image.carr_freq;
  signal->phase = image.carr_phase - static_cast<uint32_t>(16 * start) * image.carr_freq;
  const __int128 span = static_cast<__int128>(kEdgeCode) << 32;

  h.source = [&h, signal, span, clamp, channel](uint64_t n, int &i, int &q) {
    // The first dump's update takes effect 128 blocks after its block
    if (signal->change == UINT64_MAX) {
      for (const auto &link : h.model.chain) {
        if (link.entry.channel == channel && !link.entry.marker()) {
          signal->change = 16 * (link.entry.block + csl::kUpdateDelay);
          break;
        }
      }
    }
    const __int128 pos = signal->at(n, kEdgeRate, clamp, span);
    const uint64_t chip = static_cast<uint64_t>((pos >> 32) % kEdgeCode);
    const uint64_t bit = static_cast<uint64_t>(pos / span) / 2;
    double value = 3.0 * signal->chips[chip];
    if ((((bit + 5) * 0x9E3779B97F4A7C15ull) >> 63) != 0) value = -value;
    const double angle = 2.0 * M_PI * static_cast<uint32_t>(signal->phase + static_cast<uint32_t>(n) * signal->freq) /
                         4294967296.0;
    const double si = value * std::cos(angle) + signal->gauss(signal->rng);
    const double sq = value * std::sin(angle) + signal->gauss(signal->rng);
    i = std::clamp(static_cast<int>(std::lround(si)), -8, 7);
    q = std::clamp(static_cast<int>(std::lround(sq)), -8, 7);
  };
  start_channel(h, channel, image);

  h.wait_until([&] { return aligned_dumps(h, channel) >= 6; }, 1200000, "six aligned intervals at the clamp");
  h.check((h.read(reg::SYNC_COUNT) & 0xFF) == 1, "SYNC_COUNT.BIT is not 1");
  h.check((h.read(reg::ERR_STATUS) & (ERR_UPDATE_MISSED | ERR_LOOP_LATE)) == 0, "late or missed update");
  finish(h);

  // Aligned intervals close on the signal's bit edges
  int off_edge = 0;
  for (const auto &record : h.dump.seen) {
    if ((record.bytes[1] & 0x7F) != channel || (record.bytes[3] & 0x01) == 0) continue;
    const __int128 pos = signal->at(record.dump().boundary, kEdgeRate, clamp, span);
    if (static_cast<uint64_t>(pos / span) % 2 != 0) ++off_edge;
  }
  h.check(off_edge == 0, "%d aligned intervals close off a bit edge", off_edge);

  // Every dump from the first update's target block on ran at the clamp
  int at_clamp = 0;
  int off_clamp = 0;
  int aligned_at_clamp = 0;
  for (const auto &link : h.model.chain) {
    const csl::QueueEntry &entry = link.entry;
    if (entry.channel != channel || entry.marker() || entry.block < signal->change / 16 + 1) continue;
    if (entry.code_rate == clamp) {
      ++at_clamp;
      if (entry.aligned) ++aligned_at_clamp;
    } else {
      ++off_clamp;
    }
  }
  h.note("%d dumps at the clamp, %d of them aligned, %d off it", at_clamp, aligned_at_clamp, off_clamp);
  h.check(off_clamp == 0 && aligned_at_clamp >= 6, "the code rate left the clamp (%d dumps) or too few aligned "
          "dumps at it (%d)", off_clamp, aligned_at_clamp);
  h.check(h.sync_model.channel(channel).bit_sync, "the model did not declare bit sync");
}

}  // namespace csl_tb
