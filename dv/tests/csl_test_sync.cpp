// Dump side: bit sync, secondary-code sync, failure and interval alignment
#include <algorithm>
#include <map>
#include <set>

#include "codes.h"
#include "csl_test_util.h"

namespace csl_tb {
namespace {

constexpr uint32_t kFastRate = 0x60000000;  // C/A epoch in exactly 2,728 samples
constexpr uint64_t kCaLength = 1023;
constexpr uint64_t kCaSpan = kCaLength << 32;
constexpr uint64_t kFastEpoch = 2728;

bool dump_side_built(Harness &h) {
  if (h.model.units.plumbing && h.model.units.sync) return true;
  h.fail("the design has no dump side: run with +csl_units=plumbing,sync once it is merged");
  return false;
}

void sync_globals(Harness &h, uint32_t bit_count, uint32_t bit_margin, uint32_t sec_errors, uint32_t sec_hits,
                  uint32_t timeout) {
  h.write(reg::SYNC_BIT, bit_count | (bit_margin << 8));
  h.write(reg::SYNC_SEC, sec_errors | (sec_hits << 8));
  h.write(reg::SYNC_TIMEOUT, timeout);
}

// Signal epoch of a sample count, counted in primary code periods
uint64_t signal_epoch(const Component &sat, uint64_t primary_span, uint64_t sample) {
  const unsigned __int128 pos =
      static_cast<unsigned __int128>(sat.code_pos0) + static_cast<unsigned __int128>(sample) * sat.code_rate;
  return static_cast<uint64_t>(pos / primary_span);
}

// Signal epoch at which a channel started in block B arms
uint64_t arm_epoch(const Component &sat, uint64_t primary_span, uint64_t start_block) {
  const unsigned __int128 pos = static_cast<unsigned __int128>(sat.code_pos0) +
                                static_cast<unsigned __int128>(16 * start_block) * sat.code_rate;
  const uint64_t into = static_cast<uint64_t>(pos % primary_span);
  const uint64_t epoch = static_cast<uint64_t>(pos / primary_span);
  return into < sat.code_rate ? epoch : epoch + 1;
}

// First sample of a signal epoch
uint64_t epoch_start(const Component &sat, uint64_t primary_span, uint64_t epoch) {
  const unsigned __int128 target = static_cast<unsigned __int128>(epoch) * primary_span;
  if (target <= sat.code_pos0) return 0;
  return static_cast<uint64_t>((target - sat.code_pos0 + sat.code_rate - 1) / sat.code_rate);
}

// NCO words of a signal whose chip vector holds several primary periods
Image place(Image image, const Component &sat, uint64_t primary_span, uint64_t start_block) {
  const unsigned __int128 pos = static_cast<unsigned __int128>(sat.code_pos0) +
                                static_cast<unsigned __int128>(16 * start_block) * sat.code_rate;
  set_position(image, static_cast<uint64_t>(pos % primary_span));
  image.carr_freq = sat.carr_freq;
  image.carr_phase = sat.phase(16 * start_block);
  image.code_rate = sat.code_rate;
  image.start_block = start_block;
  return image;
}

// C/A on the fast code clock, with data bits of a given length in epochs
Component fast_ca(Harness &h, int prn, uint32_t bit_epochs) {
  Component sat;
  sat.chips = ca_chips(prn);
  sat.code_rate = kFastRate;
  sat.code_pos0 = (h.rng() % (64 * kCaSpan));
  sat.carr_freq = freq_word(-700.0 + 100.0 * prn);
  sat.carr_phase0 = h.random32();
  sat.amplitude = 3.0;
  sat.bit_epochs = static_cast<int>(bit_epochs);
  sat.bit_seed = h.random32();
  return sat;
}

// C/A primary with a secondary code spread over its chips
Component fast_ca_secondary(Harness &h, int prn, uint32_t code, uint32_t length) {
  Component sat = fast_ca(h, prn, 0);
  const std::vector<int8_t> primary = ca_chips(prn);
  sat.chips.clear();
  for (uint32_t e = 0; e < length; ++e) {
    const int sign = ((code >> e) & 1) ? -1 : 1;
    for (int8_t chip : primary) sat.chips.push_back(static_cast<int8_t>(chip * sign));
  }
  sat.code_pos0 = h.rng() % (static_cast<uint64_t>(length) * 8 * kCaSpan);
  return sat;
}

// A stop takes effect at the end of the open interval: its closing epoch
// comes at most `epochs` code periods after the stop, the block holding it is
// complete 16 samples later, and the channel reads stopped 40 + 95 + 32 cycles
// after that block. We add one status poll and its read to the bound.
void wait_stopped(Harness &h, int channel, uint32_t epochs, uint64_t code_len, uint32_t code_rate) {
  const unsigned __int128 span = static_cast<unsigned __int128>(epochs) * (code_len << 32);
  const uint64_t samples = static_cast<uint64_t>((span + code_rate - 1) / code_rate) + 16;
  const uint64_t bound = samples * kSampleCycles + 40 + 95 + 32;
  const uint64_t poll = 200 + 64;
  const uint64_t begin = h.cycle();
  while (status_state(channel_status(h, channel)) != STATE_STOPPED) {
    if (h.cycle() - begin > bound + poll) {
      h.fail("channel %d not stopped %llu cycles after its stop, the bound for %u epochs is %llu", channel,
             static_cast<unsigned long long>(h.cycle() - begin), epochs, static_cast<unsigned long long>(bound));
      throw TestAbort{"stop bound"};
    }
    h.run(200);
  }
  h.note("channel %d stopped %llu cycles after its stop (bound %llu)", channel,
         static_cast<unsigned long long>(h.cycle() - begin), static_cast<unsigned long long>(bound));
}

struct ChannelDumps {
  std::vector<uint64_t> boundaries;
  std::vector<double> prompt;
};

ChannelDumps dumps_of(Harness &h, int channel) {
  ChannelDumps out;
  for (const auto &record : h.dump.seen) {
    if ((record.bytes[1] & 0x7F) != channel) continue;
    const auto fields = record.dump();
    out.boundaries.push_back(fields.boundary);
    out.prompt.push_back(dump_power(record, 2));
  }
  return out;
}

// Intervals in epochs from consecutive dump boundaries of one run
std::vector<uint64_t> interval_epochs(const Component &sat, uint64_t span, const ChannelDumps &dumps,
                                      std::vector<uint64_t> &closing) {
  std::vector<uint64_t> lengths;
  closing.clear();
  for (size_t n = 0; n < dumps.boundaries.size(); ++n) {
    closing.push_back(signal_epoch(sat, span, dumps.boundaries[n]));
    if (n > 0) lengths.push_back(closing[n] - closing[n - 1]);
  }
  return lengths;
}

// Every dump of the model's chain covers the samples from the previous
// boundary of its run to its own, each sample once
void check_tiling(Harness &h) {
  std::map<int, uint64_t> last;
  uint64_t checked = 0;
  for (const auto &link : h.model.chain) {
    const csl::QueueEntry &entry = link.entry;
    if (entry.start_marker) {
      last.erase(entry.channel);
      continue;
    }
    if (entry.marker()) continue;
    h.check(entry.samples == entry.boundary - entry.opened,
            "channel %d dump at %llu integrated %llu samples over a span of %llu", entry.channel,
            static_cast<unsigned long long>(entry.boundary), static_cast<unsigned long long>(entry.samples),
            static_cast<unsigned long long>(entry.boundary - entry.opened));
    auto it = last.find(entry.channel);
    if (it != last.end()) {
      h.check(entry.opened == it->second, "channel %d interval opened at %llu, the previous closed at %llu",
              entry.channel, static_cast<unsigned long long>(entry.opened),
              static_cast<unsigned long long>(it->second));
    }
    last[entry.channel] = entry.boundary;
    ++checked;
  }
  h.note("tiling checked on %llu dumps", static_cast<unsigned long long>(checked));
}

// Bit sync on C/A at a random bit phase, optionally with a stray sign flip
// inside one epoch of the search
void bit_sync_run(Harness &h, bool stray_flip) {
  bring_up(h);
  if (!dump_side_built(h)) return;
  const uint32_t bit_len = 4;
  sync_globals(h, 4, 3, 1, 3, 0);
  h.write(reg::IRQ_ENABLE, IRQ_SYNC_EVENT);
  h.model.keep_chain = true;

  Composite signal(h.options.seed, 1.0);
  Component sat = fast_ca(h, 9, bit_len);
  signal.add(sat);
  h.source = signal.source();

  const int channel = 20;
  Image image = aligned(ca_image(9, sat, 0), sat, block_ahead(h, 20));
  image.interval = interval_word(bit_len, ALIGN_BIT, 0);
  image.sync = bit_len;
  start_channel(h, channel, image);
  const uint64_t arm = arm_epoch(sat, kCaSpan, image.start_block);
  const uint32_t edge = static_cast<uint32_t>((bit_len - arm % bit_len) % bit_len);
  h.note("arm at signal epoch %llu, bit edges open channel epochs at position %u",
         static_cast<unsigned long long>(arm), edge);

  // A flip 3/8 into the third epoch after the arm, which is no bit edge
  if (stray_flip) {
    uint64_t epoch = arm + 2;
    while (epoch % bit_len == 0 || (epoch + 1) % bit_len == 0) ++epoch;
    signal.parts[0].flip_from = epoch_start(sat, kCaSpan, epoch) + 3 * kFastEpoch / 8;
  }

  // Until three aligned intervals have closed
  h.wait_until([&] { return aligned_dumps(h, channel) >= 3; }, 2000000, "three aligned intervals");
  const uint32_t irq_status = h.read(reg::IRQ_STATUS);
  h.check((irq_status & IRQ_SYNC_EVENT) != 0, "IRQ_STATUS.SYNC_EVENT not set after bit sync");
  h.check(h.dut_irq(), "irq low with SYNC_EVENT enabled and set");
  h.write(reg::IRQ_STATUS, IRQ_SYNC_EVENT);
  h.check((h.read(reg::IRQ_STATUS) & IRQ_SYNC_EVENT) == 0, "SYNC_EVENT not cleared by writing one");
  h.check((h.read(reg::SYNC_COUNT) & 0xFF) == 1, "SYNC_COUNT.BIT is not 1");
  finish(h);

  const auto &state = h.sync_model.channel(channel);
  h.check(state.bit_sync && !state.sync_fail, "the model did not declare bit sync");
  h.check(state.edge == edge, "the model found the bit edge at position %u, the signal has it at %u", state.edge,
          edge);

  // 1-epoch intervals, then bit-length intervals opening on bit edges
  std::vector<uint64_t> closing;
  const auto lengths = interval_epochs(sat, kCaSpan, dumps_of(h, channel), closing);
  bool aligned_seen = false;
  int aligned_count = 0;
  for (size_t n = 0; n < lengths.size(); ++n) {
    const uint64_t opened = closing[n];
    if (lengths[n] == 1 && !aligned_seen) continue;
    aligned_seen = true;
    ++aligned_count;
    h.check(lengths[n] == bit_len, "interval closing at epoch %llu holds %llu epochs after alignment",
            static_cast<unsigned long long>(closing[n + 1]), static_cast<unsigned long long>(lengths[n]));
    h.check(opened % bit_len == 0, "aligned interval opens at signal epoch %llu, not on a bit edge",
            static_cast<unsigned long long>(opened));
  }
  h.check(aligned_count >= 3, "only %d aligned intervals in the ring", aligned_count);
  check_tiling(h);
}

// Secondary sync of a C/A-length primary with a secondary code on the pilot
void secondary_short_run(Harness &h) {
  bring_up(h);
  if (!dump_side_built(h)) return;
  const uint32_t length = 10;
  sync_globals(h, 16, 10, 1, 2, 0);
  h.write(reg::IRQ_ENABLE, IRQ_SYNC_EVENT);
  h.model.keep_chain = true;

  Composite signal(h.options.seed, 1.0);
  Component sat = fast_ca_secondary(h, 11, csl::codes::kNh10, length);
  signal.add(sat);
  h.source = signal.source();

  const int channel = 41;
  Image image = place(ca_image(11, sat, 0), sat, kCaSpan, block_ahead(h, 20));
  image.sec_ctrl = length;
  image.sec_pilot[0] = csl::codes::kNh10;
  image.interval = interval_word(length, ALIGN_SECONDARY, 0);
  start_channel(h, channel, image);

  h.wait_until([&] { return aligned_dumps(h, channel) >= 2; }, 3000000, "two aligned intervals");
  h.check((h.read(reg::IRQ_STATUS) & IRQ_SYNC_EVENT) != 0, "IRQ_STATUS.SYNC_EVENT not set after secondary sync");
  h.check(((h.read(reg::SYNC_COUNT) >> 8) & 0xFF) == 1, "SYNC_COUNT.SEC is not 1");
  finish(h);

  h.check(h.sync_model.channel(channel).sec_sync, "the model did not declare secondary sync");
  std::vector<uint64_t> closing;
  const ChannelDumps dumps = dumps_of(h, channel);
  const auto lengths = interval_epochs(sat, kCaSpan, dumps, closing);
  double one_epoch_power = 0.0;
  int one_epoch_count = 0;
  int aligned_count = 0;
  for (size_t n = 0; n < lengths.size(); ++n) {
    if (lengths[n] == 1 && aligned_count == 0) {
      one_epoch_power += dumps.prompt[n + 1];
      ++one_epoch_count;
      continue;
    }
    ++aligned_count;
    h.check(lengths[n] == length, "aligned interval holds %llu epochs", static_cast<unsigned long long>(lengths[n]));
    h.check(closing[n] % length == 0, "aligned interval opens at signal epoch %llu, not on a secondary edge",
            static_cast<unsigned long long>(closing[n]));
    // A coherent interval of K epochs has K^2 times the power of one epoch
    if (one_epoch_count > 0) {
      const double mean = one_epoch_power / one_epoch_count;
      h.check(dumps.prompt[n + 1] > 0.5 * length * length * mean,
              "aligned prompt power %.3g is not coherent (one epoch %.3g)", dumps.prompt[n + 1], mean);
    }
  }
  h.check(aligned_count >= 2, "only %d aligned intervals in the ring", aligned_count);
  check_tiling(h);
}

}  // namespace

CSL_TEST(sync_bit_ca, 2600000) { bit_sync_run(h, false); }

CSL_TEST(sync_bit_flip, 2600000) { bit_sync_run(h, true); }

CSL_TEST(sync_sec_short, 3400000) { secondary_short_run(h); }

// L5 with I5 on NH10 and Q5 on NH20, synchronised on the pilot, 20-epoch
// pilot intervals after alignment
CSL_TEST(sync_sec_l5, 24000000) {
  bring_up(h);
  if (!dump_side_built(h)) return;
  sync_globals(h, 16, 10, 2, 1, 0);
  h.write(reg::IRQ_ENABLE, IRQ_SYNC_EVENT);
  h.model.keep_chain = true;

  const auto code = csl::codes::gps_l5(csl::codes::l5_xb_state(321), csl::codes::l5_xb_state(4321));
  const uint64_t primary = code.setup.code_len;
  const uint64_t span = primary << 32;
  Composite signal(h.options.seed, 1.0);
  Component pilot;
  pilot.chips = csl::codes::chip_sequence(code, false, static_cast<int64_t>(20 * primary));
  pilot.code_rate = kFastRate;
  pilot.code_pos0 = h.rng() % (40 * span);
  pilot.carr_freq = freq_word(450.0);
  pilot.carr_phase0 = h.random32();
  pilot.amplitude = 2.0;
  Component data = pilot;
  data.chips = csl::codes::chip_sequence(code, true, static_cast<int64_t>(10 * primary));
  data.carr_phase0 = pilot.carr_phase0 + 0x40000000u;
  data.bit_epochs = 1;
  data.bit_seed = h.random32();
  signal.add(pilot);
  signal.add(data);
  h.source = signal.source();

  const int channel = 77;
  Image image = place(image_from(code), pilot, span, block_ahead(h, 20));
  image.sec_ctrl &= 0x00FF00FF;
  image.interval = interval_word(20, ALIGN_SECONDARY, 2);
  start_channel(h, channel, image);

  h.wait_until([&] { return aligned_dumps(h, channel) >= 1; }, 23000000, "an aligned pilot interval");
  h.check(((h.read(reg::SYNC_COUNT) >> 8) & 0xFF) == 1, "SYNC_COUNT.SEC is not 1");
  finish(h);

  std::vector<uint64_t> closing;
  const auto lengths = interval_epochs(pilot, span, dumps_of(h, channel), closing);
  int aligned_count = 0;
  for (size_t n = 0; n < lengths.size(); ++n) {
    if (lengths[n] == 1 && aligned_count == 0) continue;
    ++aligned_count;
    h.check(lengths[n] == 20 && closing[n] % 20 == 0, "aligned pilot interval of %llu epochs opens at epoch %llu",
            static_cast<unsigned long long>(lengths[n]), static_cast<unsigned long long>(closing[n]));
  }
  h.check(aligned_count >= 1, "no aligned pilot interval in the ring");
  check_tiling(h);
}

// A restart on another PRN begins with an empty histogram: with a count of 4
// and a margin of 3 the second run needs its own transitions
CSL_TEST(sync_restart_prn, 3000000) {
  bring_up(h);
  if (!dump_side_built(h)) return;
  const uint32_t bit_len = 4;
  sync_globals(h, 4, 3, 1, 3, 0);
  h.model.keep_chain = true;

  Composite signal(h.options.seed, 1.0);
  Component first = fast_ca(h, 3, bit_len);
  Component second = fast_ca(h, 17, bit_len);
  second.amplitude = 0.0;
  signal.add(first);
  signal.add(second);
  h.source = signal.source();

  const int channel = 8;
  Image image = aligned(ca_image(3, first, 0), first, block_ahead(h, 20));
  image.interval = interval_word(bit_len, ALIGN_BIT, 0);
  image.sync = bit_len;
  start_channel(h, channel, image);

  // Let the first run count a few transitions, then stop before its sync
  const uint64_t begin = 16 * image.start_block;
  h.wait_until([&] { return h.samples() > begin + 9 * kFastEpoch; }, 400000, "nine epochs of the first run");
  h.check(!h.sync_model.channel(channel).bit_sync, "first run synchronised too soon for the test");
  h.command(channel, OP_STOP);
  wait_stopped(h, channel, 1, kCaLength, kFastRate);

  signal.parts[0].amplitude = 0.0;
  signal.parts[1].amplitude = 3.0;
  Image other = aligned(ca_image(17, second, 0), second, block_ahead(h, 20));
  other.interval = image.interval;
  other.sync = image.sync;
  start_channel(h, channel, other);

  // The start marker exists only once the channel arms, and the model runs its
  // slots only when the host or a ring moves it on, so we wait two blocks past
  // the arm and advance the model before reading it. The first sync dump of
  // the new run is an epoch away.
  h.wait_until([&] { return h.samples() > 16 * other.start_block + 32; }, 20000, "the arm of the second run");
  h.model.advance(h.position_at(h.cycle()));
  const auto &state = h.sync_model.channel(channel);
  uint32_t total = 0;
  for (uint32_t bin : state.bins) total += bin;
  h.check(total == 0 && state.dumps == 0, "the model kept %u histogram counts across the restart", total);

  h.wait_until([&] { return h.sync_model.channel(channel).bit_sync; }, 2000000, "bit sync of the second run");
  const uint32_t edge = static_cast<uint32_t>(
      (bit_len - arm_epoch(second, kCaSpan, other.start_block) % bit_len) % bit_len);
  h.check(state.edge == edge, "second run found position %u, its signal has %u", state.edge, edge);
  h.run(6 * kFastEpoch * kSampleCycles);
  h.check((h.read(reg::SYNC_COUNT) & 0xFF) == 1, "SYNC_COUNT.BIT is not 1 after the second run");
  finish(h);
  check_tiling(h);
}

// Noise only: the search times out, and the channel keeps 1-epoch intervals
CSL_TEST(sync_fail_noise, 1200000) {
  bring_up(h);
  if (!dump_side_built(h)) return;
  sync_globals(h, 8, 4, 0, 3, 12);
  h.write(reg::IRQ_ENABLE, IRQ_SYNC_EVENT);
  h.model.keep_chain = true;

  Composite signal(h.options.seed, 2.0);
  Component ghost = fast_ca(h, 30, 0);
  h.source = signal.source();
  Image bit = aligned(ca_image(30, ghost, 0), ghost, block_ahead(h, 20));
  bit.interval = interval_word(4, ALIGN_BIT, 0);
  bit.sync = 4;
  start_channel(h, 60, bit);
  Image secondary = bit;
  secondary.sec_ctrl = 10;
  secondary.sec_pilot[0] = csl::codes::kNh10;
  secondary.interval = interval_word(10, ALIGN_SECONDARY, 0);
  start_channel(h, 61, secondary);

  h.wait_until([&] { return h.samples() > 16 * bit.start_block + 20 * kFastEpoch; }, 1000000, "twenty epochs");
  h.check((h.read(reg::IRQ_STATUS) & IRQ_SYNC_EVENT) != 0, "no SYNC_EVENT after the time-out");
  h.check(((h.read(reg::SYNC_COUNT) >> 16) & 0xFF) == 2, "SYNC_COUNT.FAIL is not 2");
  finish(h);

  for (int channel : {60, 61}) {
    const auto &state = h.sync_model.channel(channel);
    h.check(state.sync_fail && !state.bit_sync && !state.sec_sync, "channel %d: the model did not fail", channel);
    std::vector<uint64_t> closing;
    const auto lengths = interval_epochs(ghost, kCaSpan, dumps_of(h, channel), closing);
    for (uint64_t length : lengths) h.check(length == 1, "channel %d left 1-epoch intervals after a failure", channel);
    h.check(lengths.size() >= 15, "channel %d made only %zu dumps", channel, lengths.size() + 1);
  }
  check_tiling(h);
}

// Two channels on one C/A signal with a bit edge every four epochs, each
// edge a sign change. Channel 50 is aligned and then committed ST_SYNC alone,
// so its search restarts and must run to a new alignment. Channel 51 gets a
// commit of ST_INTERVAL timed so that it is applied after the dump that posts
// its alignment but before the post's target block: the post is stale and
// must be dropped, so no interval runs aligned until the restarted search has
// declared again.
CSL_TEST(sync_commit_restart, 2000000) {
  bring_up(h);
  if (!dump_side_built(h)) return;
  const uint32_t bit_len = 4;
  sync_globals(h, 2, 3, 1, 3, 0);
  h.model.keep_chain = true;

  Composite signal(h.options.seed, 1.0);
  Component sat = fast_ca(h, 14, 0);
  const std::vector<int8_t> primary = ca_chips(14);
  sat.chips.clear();
  for (uint32_t e = 0; e < 2 * bit_len; ++e) {
    for (int8_t chip : primary) sat.chips.push_back(static_cast<int8_t>(e < bit_len ? chip : -chip));
  }
  sat.code_pos0 = h.rng() % (2 * bit_len * kCaSpan);
  signal.add(sat);
  h.source = signal.source();

  const int restarted = 50;
  const int stale = 51;
  Image image = place(ca_image(14, sat, 0), sat, kCaSpan, block_ahead(h, 20));
  image.interval = interval_word(bit_len, ALIGN_BIT, 0);
  image.sync = bit_len;
  start_channel(h, restarted, image);
  start_channel(h, stale, image);

  auto catch_up = [&] { h.model.advance(h.position_at(h.cycle())); };
  auto last_event = [&](int channel) -> const csl::Model::ChainRecord * {
    const csl::Model::ChainRecord *found = nullptr;
    for (const auto &link : h.model.chain) {
      if (link.entry.channel == channel && !link.entry.marker() && link.sync.sync_event) found = &link;
    }
    return found;
  };
  auto aligned_after = [&](int channel, uint64_t boundary) {
    int count = 0;
    for (const auto &link : h.model.chain) {
      if (link.entry.channel == channel && !link.entry.marker() && link.entry.aligned &&
          link.entry.boundary > boundary) {
        ++count;
      }
    }
    return count;
  };

  // Channel 51: its post comes with the dump two epochs after the declaring
  // one, so the commit goes in during the epoch before that dump closes
  h.wait_until([&] { catch_up(); return last_event(stale) != nullptr; }, 600000, "bit sync of channel 51");
  const uint64_t declared = signal_epoch(sat, kCaSpan, last_event(stale)->entry.boundary);
  h.wait_until([&] { return h.samples() > epoch_start(sat, kCaSpan, declared + 1) + 600; }, 100000,
               "the epoch before the post");
  h.check(h.samples() + 600 < epoch_start(sat, kCaSpan, declared + 2), "too late for the commit before the post");
  Image change = image;
  change.mask = MASK_INTERVAL;
  h.stage(change);
  h.check(h.command(stale, OP_COMMIT) == RESULT_ACCEPTED, "commit of ST_INTERVAL on channel 51 refused");
  const uint64_t stale_commit = h.samples();

  // Channel 50: ST_SYNC alone once it runs aligned
  h.wait_until([&] { catch_up(); return aligned_after(restarted, 0) >= 1; }, 400000, "channel 50 aligned");
  change = image;
  change.mask = MASK_SYNC;
  h.stage(change);
  h.check(h.command(restarted, OP_COMMIT) == RESULT_ACCEPTED, "commit of ST_SYNC on channel 50 refused");
  const uint64_t sync_commit = h.samples();

  h.wait_until(
      [&] {
        catch_up();
        return aligned_after(restarted, sync_commit) >= 2 && aligned_after(stale, stale_commit) >= 2;
      },
      1200000, "both channels aligned again");
  finish(h);

  // The post of channel 51 was made, and no dump ran aligned before its new declaration
  bool posted = false;
  for (const auto &link : h.model.chain) {
    if (link.entry.channel == stale && !link.entry.marker() && link.sync.align.valid &&
        signal_epoch(sat, kCaSpan, link.entry.boundary) == declared + 2) {
      posted = true;
    }
  }
  h.check(posted, "channel 51 posted no alignment two epochs after its declaration");
  for (int channel : {restarted, stale}) {
    const uint64_t commit = channel == stale ? stale_commit : sync_commit;
    const auto *event = last_event(channel);
    h.check(event != nullptr && event->entry.boundary > commit, "channel %d declared no sync after its commit",
            channel);
    const uint64_t redeclared = event ? event->entry.boundary : UINT64_MAX;
    // The commit is applied after the first boundary that follows it
    const ChannelDumps dumps = dumps_of(h, channel);
    uint64_t applied = UINT64_MAX;
    for (uint64_t boundary : dumps.boundaries) {
      if (boundary > commit) {
        applied = boundary;
        break;
      }
    }
    int early = 0, aligned = 0;
    for (const auto &record : h.dump.seen) {
      if ((record.bytes[1] & 0x7F) != channel || !(record.bytes[3] & 1)) continue;
      const uint64_t boundary = record.dump().boundary;
      if (boundary <= applied) continue;
      if (boundary <= redeclared) ++early;
      ++aligned;
      const uint64_t opened = signal_epoch(sat, kCaSpan, boundary) - bit_len;
      h.check(opened % bit_len == 0, "channel %d: aligned interval opens at epoch %llu, off the bit edges", channel,
              static_cast<unsigned long long>(opened));
    }
    h.check(early == 0, "channel %d ran %d aligned intervals after its commit before it declared again", channel,
            early);
    h.check(aligned >= 2, "channel %d: %d aligned records after its commit", channel, aligned);
    h.note("channel %d: %zu dumps, %d aligned after the commit", channel, dumps.boundaries.size(), aligned);
  }
  h.check((h.read(reg::SYNC_COUNT) & 0xFF) == 4, "SYNC_COUNT.BIT is not 4 after two searches on two channels");
  check_tiling(h);
}

// Random alignment switches on eight channels: commits of ST_INTERVAL and
// ST_SYNC, stops and restarts, with the tiling checked on every dump
CSL_TEST(sync_soak, 4000000) {
  bring_up(h);
  if (!dump_side_built(h)) return;
  sync_globals(h, 3, 2, 1, 1, 40);
  h.model.keep_chain = true;

  Composite signal(h.options.seed, 1.5);
  std::vector<Component> sats;
  for (int n = 0; n < 8; ++n) {
    Component sat = (n % 3 == 2) ? fast_ca_secondary(h, 20 + n, csl::codes::kNh10, 10) : fast_ca(h, 20 + n, 4);
    sats.push_back(sat);
    signal.add(sat);
  }
  h.source = signal.source();

  auto image_for = [&](int n) {
    const Component &sat = sats[n];
    Image image = place(ca_image(20 + n, sat, 0), sat, kCaSpan, block_ahead(h, 12));
    const uint32_t align = static_cast<uint32_t>(h.between(0, 2));
    image.interval = interval_word(static_cast<uint32_t>(h.between(1, 6)), align, 0);
    // The data streams carry no secondary code, so a secondary search
    // follows the pilot
    const uint32_t bit_len = static_cast<uint32_t>(h.between(0, 6));
    const bool use_data = h.between(0, 1) && align != ALIGN_SECONDARY;
    image.sync = bit_len | (use_data ? SYNC_USE_DATA : 0);
    if (align == ALIGN_SECONDARY || h.between(0, 1)) {
      image.sec_ctrl = 10;
      image.sec_pilot[0] = csl::codes::kNh10;
    }
    return image;
  };
  // The longest interval each run may have open: its start's and every
  // accepted commit's interval_epochs
  std::vector<Image> images;
  std::vector<uint32_t> longest;
  for (int n = 0; n < 8; ++n) {
    images.push_back(image_for(n));
    longest.push_back(images.back().interval & 0x1F);
    start_channel(h, 10 * n + 3, images.back());
  }

  int commits = 0;
  int restarts = 0;
  const uint64_t end = h.samples() + 90 * kFastEpoch;
  while (h.samples() < end) {
    h.run(static_cast<uint64_t>(h.between(2000, 30000)));
    const int n = h.between(0, 7);
    const int channel = 10 * n + 3;
    if (h.between(0, 4) == 0) {
      if (h.command(channel, OP_STOP) == RESULT_ACCEPTED) {
        wait_stopped(h, channel, longest[n], kCaLength, kFastRate);
        images[n] = image_for(n);
        longest[n] = images[n].interval & 0x1F;
        start_channel(h, channel, images[n]);
        ++restarts;
      }
      continue;
    }
    Image change = images[n];
    change.interval = interval_word(static_cast<uint32_t>(h.between(1, 8)), static_cast<uint32_t>(h.between(0, 2)), 0);
    change.sync = static_cast<uint32_t>(h.between(0, 6));
    change.mask = (h.between(0, 1) ? MASK_INTERVAL : 0) | (h.between(0, 1) ? MASK_SYNC : 0);
    h.stage(change);
    if (h.command(channel, OP_COMMIT) == RESULT_ACCEPTED) {
      ++commits;
      if (change.mask & MASK_INTERVAL) longest[n] = std::max(longest[n], change.interval & 0x1F);
    }
  }
  finish(h);
  h.note("%d commits, %d restarts", commits, restarts);

  int aligned = 0;
  for (const auto &link : h.model.chain) {
    if (!link.entry.marker() && link.entry.aligned) ++aligned;
  }
  h.note("%d aligned dumps in the model", aligned);
  check_tiling(h);
}

}  // namespace csl_tb
