// Dump queue overflow and codes at the dump rate bound
#include <algorithm>
#include <functional>
#include <map>
#include <set>
#include <utility>

#include "csl_test_util.h"

namespace csl_tb {
namespace {

constexpr uint32_t kFastRate = 0x60000000;
// 816 chips at the fastest code clock close one epoch in exactly 2,176 samples
// (136 blocks), the shortest interval the dump rate check admits
constexpr uint32_t kBoundCode = 816;
constexpr uint64_t kBoundBlocks = 136;
constexpr int kGroup = 48;

using DropList = std::vector<std::pair<int, uint64_t>>;

// Loop words of the drop tests: both loops closed, a second-order PLL with FLL
// assist and small gains, and no code loop gain. The code rate stays put, so
// every channel keeps its 2,176-sample interval, while every posted carrier
// word moves the channel's start phase and so shows a missed update.
void stage_drop_loop(Image &image) {
  image.loop[0] = 0x3u | (1u << 3) | (1u << 4) | (3u << 12) | (4u << 16) | (8u << 20);
  image.loop[1] = (16u << 10 | 800u) | ((8u << 10 | 800u) << 16);
  image.loop[2] = (12u << 10 | 800u) << 16;
  image.loop[4] = 0x1E00u << 16;
}

// Samples that depend on the sample count only, so both runs see the same input
void fixed_noise(Harness &h) {
  h.source = [](uint64_t n, int &i, int &q) {
    uint64_t x = (n + 1) * 0x9E3779B97F4A7C15ull;
    x ^= x >> 31;
    x *= 0xBF58476D1CE4E5B9ull;
    x ^= x >> 29;
    i = static_cast<int>(x & 15) - 8;
    q = static_cast<int>((x >> 4) & 15) - 8;
  };
}

struct DropReadout {
  uint32_t count = 0;
  uint32_t channel = 0;
  uint32_t errors = 0;
  uint32_t irq_status = 0;
  bool irq = false;
};

DropReadout read_drop_registers(Harness &h) {
  DropReadout out;
  out.count = h.read(reg::QUEUE_DROP_COUNT);
  out.channel = h.read(reg::QUEUE_DROP_CHAN) & 0x7F;
  out.errors = h.read(reg::ERR_STATUS);
  out.irq_status = h.read(reg::IRQ_STATUS);
  out.irq = h.dut_irq();
  return out;
}

// The model cannot know when the queue is full, so a test that may see drops
// runs its stimulus twice from reset. The first run matches records by
// channel and boundary and learns which dumps never came. The second run
// gives that list to the model, which then leaves those dumps out, numbers
// the records as the design does and sets GAP on each channel's next dump, so
// every record and the loop's handling of each gap are compared bit for bit.
// A run without drops is compared in full the second time as well.
template <typename Body>
DropList run_twice(Harness &h, const BenchSetup &setup, Body body, DropReadout &first, DropReadout &second) {
  h.dump.queue_lossy = true;
  h.dump.diverge_from = 16;
  h.dump.skip_unmatched = true;
  bring_up(h, setup);
  h.write(reg::IRQ_ENABLE, IRQ_ERROR);
  body(h, false);
  finish(h);
  first = read_drop_registers(h);
  const DropList lost = h.dump.lost_dumps;
  h.note("first run: %zu dumps dropped at the queue, QUEUE_DROP_COUNT %u, QUEUE_DROP_CHAN %u", lost.size(),
         first.count, first.channel);
  h.check(first.count == lost.size(), "first run: QUEUE_DROP_COUNT %u, %zu records missing", first.count,
          lost.size());

  h.dump.queue_lossy = false;
  h.dump.skip_unmatched = false;
  h.dump.lost_dumps.clear();
  h.dump.queue_drops = 0;
  h.dump.first_drop_channel = -1;
  h.dump.records = 0;
  h.dump.seen.clear();
  bring_up(h, setup);
  h.model.queue_drops = std::set<std::pair<int, uint64_t>>(lost.begin(), lost.end());
  h.write(reg::IRQ_ENABLE, IRQ_ERROR);
  body(h, true);
  finish(h);
  second = read_drop_registers(h);
  h.check(h.model.queue_dropped == lost.size(), "the model met %llu of the %zu dropped dumps",
          static_cast<unsigned long long>(h.model.queue_dropped), lost.size());
  return lost;
}

// Checks shared by the drop tests on the second run. `named` is the channel
// that QUEUE_DROP_CHAN must hold at the end, the first drop since the last
// clear of QUEUE_DROP. Drops are allowed here, not required.
void check_drops(Harness &h, const DropList &lost, const DropReadout &got, int named) {
  h.check(h.dump.drop_count == 0, "the ring dropped %u records", h.dump.drop_count);
  h.check((got.errors & (ERR_LOOP_LATE | ERR_UPDATE_MISSED | ERR_DUMP_DROP)) == 0,
          "ERR_STATUS 0x%08x: late or missed update, or a ring drop", got.errors);
  if (lost.empty()) {
    h.check(got.count == 0, "QUEUE_DROP_COUNT %u with every dump in the ring", got.count);
    h.check((got.errors & ERR_QUEUE_DROP) == 0, "ERR_STATUS.QUEUE_DROP set with every dump in the ring");
    int gaps = 0;
    for (const auto &record : h.dump.seen) gaps += (record.bytes[2] & 0x80) != 0;
    h.check(gaps == 0, "%d records carry GAP without a drop", gaps);
    return;
  }
  h.check(got.count == lost.size(), "QUEUE_DROP_COUNT %u, %zu dumps dropped in the first run", got.count,
          lost.size());
  h.check(static_cast<int>(got.channel) == named, "QUEUE_DROP_CHAN %u, first dropped channel %d", got.channel,
          named);
  h.check((got.errors & ERR_QUEUE_DROP) != 0, "ERR_STATUS.QUEUE_DROP not set (0x%08x)", got.errors);
  h.check((got.irq_status & IRQ_ERROR) != 0 && got.irq, "error interrupt not raised by the drops");

  // GAP on the next record of every dropped channel, and nowhere else
  std::array<bool, kChannels> due{};
  std::array<uint64_t, kChannels> last{};
  int gaps = 0;
  int wrong = 0;
  std::vector<const csl::Record *> by_boundary;
  for (const auto &record : h.dump.seen) by_boundary.push_back(&record);
  std::stable_sort(by_boundary.begin(), by_boundary.end(),
                   [](const csl::Record *a, const csl::Record *b) { return a->dump().boundary < b->dump().boundary; });
  for (const csl::Record *record : by_boundary) {
    const int channel = record->bytes[1] & 0x7F;
    const uint64_t boundary = record->dump().boundary;
    for (const auto &[lost_channel, lost_boundary] : lost) {
      if (lost_channel == channel && lost_boundary > last[channel] && lost_boundary < boundary) due[channel] = true;
    }
    const bool gap = (record->bytes[2] & 0x80) != 0;
    if (gap) ++gaps;
    if (gap != due[channel]) ++wrong;
    due[channel] = false;
    last[channel] = boundary;
  }
  h.note("%d records carry GAP", gaps);
  h.check(gaps > 0, "no record carries GAP");
  h.check(wrong == 0, "%d records with GAP where no drop went before, or without it after a drop", wrong);
}

// Two groups of 48 channels at the bound, one block apart. Channels 0 to 47
// close in block b and apply their commits in block b + 1, in the slots ahead
// of the dumps that channels 48 to 95 push in that block. Markers have their
// own places in the queue, so the burst of 48 dumps finds at most 48 dumps
// waiting however many markers went ahead of it, and nothing is dropped. At
// most 48 apply markers are reserved at once, far below the 96 that hold an
// apply back. A round of 96 dumps and 48 markers needs the loop unit's
// measured pace of about 110 cycles an entry to clear within the 21,760
// cycles of an interval. At its worst case of 208 cycles it would fall behind.
struct Stagger {
  uint64_t start = 0;
  int sync_channel = -1;
  int max_rounds = 0;
  // Commits of the first group in a round, or -1 to end the run
  std::function<int(Harness &, int)> commits;
};

void run_stagger(Harness &h, const Stagger &plan, Image image) {
  stage_drop_loop(image);
  for (int channel = 0; channel < kChannels; ++channel) {
    if (channel == plan.sync_channel) continue;
    image.start_block = plan.start + (channel < kGroup ? 0 : 1);
    image.carr_freq = static_cast<uint32_t>(channel) * 0x00123457u;
    image.carr_phase = static_cast<uint32_t>(channel) * 0x02000000u;
    start_channel(h, channel, image);
  }
  h.check(h.current_block() < plan.start, "the starts ran past the start block");

  // Commits of loop word 0 with its own value, half an interval ahead of each
  // apply of the first group
  image.mask = MASK_LOOP_WORD0;
  int round = 0;
  for (; round < plan.max_rounds; ++round) {
    const uint64_t boundary = plan.start + kBoundBlocks * static_cast<uint64_t>(round + 1);
    while (h.current_block() < boundary - kBoundBlocks / 2) h.run(160);
    const int commits = plan.commits(h, round);
    if (commits < 0) break;
    h.stage(image);
    for (int channel = 0; channel < commits; ++channel) {
      h.check(h.command(channel, OP_COMMIT) == RESULT_ACCEPTED, "commit on channel %d refused", channel);
    }
    h.check(h.current_block() + 4 < boundary, "round %d: the commits ran past the boundary", round);
  }
  const uint64_t end = plan.start + kBoundBlocks * static_cast<uint64_t>(round + 1) + 8;
  while (h.current_block() < end) h.run(160);
}

// Code, carrier and data bits of a signal that a channel started in block
// `start` on the short code meets with its epoch on sample 16 start
Component bound_signal(Harness &h, const Image &image, uint64_t start, double doppler, uint32_t bit_seed) {
  h.stage(image);
  Component sat;
  sat.chips = h.model.generator_chips(h.model.staged_setup(), false, image.code_len);
  sat.code_rate = image.code_rate;
  const uint64_t span = static_cast<uint64_t>(image.code_len) << 32;
  const uint64_t travel = static_cast<uint64_t>(
      (static_cast<unsigned __int128>(16 * start) * image.code_rate) % span);
  sat.code_pos0 = (span - travel) % span;
  sat.carr_freq = freq_word(doppler);
  sat.carr_phase0 = bit_seed * 0x9E3779B9u;
  sat.amplitude = 3.0;
  sat.bit_epochs = 4;
  sat.bit_seed = bit_seed;
  return sat;
}

bool bit_sync_flag(const csl::Record &record) { return (record.bytes[63] & 0x01) != 0; }
bool aligned_flag(const csl::Record &record) { return (record.bytes[3] & 0x01) != 0; }

}  // namespace

// Apply markers just ahead of a burst of dumps take no dump's place: with 0
// to 48 commits a round, every dump of the burst reaches the ring and nothing
// is counted as dropped
CSL_TEST(queue_drop_markers, 1000000) {
  BenchSetup setup;
  setup.dump_log2 = 12;
  setup.meas_ring = false;
  bring_up(h, setup);
  h.write(reg::IRQ_ENABLE, IRQ_ERROR);
  fixed_noise(h);

  const std::vector<int> schedule = {0, 8, 16, 24, 32, 40, 48, 0, 48};
  Stagger plan;
  plan.start = block_ahead(h, 120);
  plan.max_rounds = static_cast<int>(schedule.size());
  plan.commits = [&](Harness &r, int round) {
    if (round > 0) {
      const uint32_t errors = r.read(reg::ERR_STATUS);
      r.check((errors & ERR_QUEUE_DROP) == 0, "QUEUE_DROP set after round %d", round - 1);
    }
    return schedule[static_cast<size_t>(round)];
  };
  run_stagger(h, plan, short_code_image(kBoundCode, kFastRate, plan.start, 0));
  for (int channel = 0; channel < kChannels; ++channel) {
    clear_of_slot(h, channel);
    h.read(static_cast<uint16_t>(reg::CH_LOOP + 4 * channel));
  }
  finish(h);

  const DropReadout got = read_drop_registers(h);
  int gaps = 0;
  for (const auto &record : h.dump.seen) gaps += (record.bytes[2] & 0x80) != 0;
  h.note("%llu records, QUEUE_DROP_COUNT %u, ERR_STATUS 0x%08x", static_cast<unsigned long long>(h.dump.records),
         got.count, got.errors);
  h.check(got.count == 0, "QUEUE_DROP_COUNT %u: dumps dropped behind the markers", got.count);
  h.check((got.errors & ERR_QUEUE_DROP) == 0, "ERR_STATUS.QUEUE_DROP set");
  h.check((got.errors & (ERR_LOOP_LATE | ERR_UPDATE_MISSED | ERR_DUMP_DROP)) == 0,
          "ERR_STATUS 0x%08x: late or missed update, or a ring drop", got.errors);
  h.check((got.irq_status & IRQ_ERROR) == 0 && !got.irq, "error interrupt raised");
  h.check(h.dump.drop_count == 0 && h.dump.gaps == 0, "the ring lost records (DROP_COUNT %u, %llu skipped)",
          h.dump.drop_count, static_cast<unsigned long long>(h.dump.gaps));
  h.check(gaps == 0, "%d records carry GAP", gaps);
  const uint64_t expected = static_cast<uint64_t>(kChannels) * schedule.size();
  h.check(h.dump.records >= expected, "%llu dump records, at least %llu expected",
          static_cast<unsigned long long>(h.dump.records), static_cast<unsigned long long>(expected));
}

// Commits of a loop word on 94 channels at every interval of the shortest
// legal length, with all 96 channels closing in the same block, so that each
// interval brings 96 dumps and 94 apply markers. The loop unit may fall behind
// and the queue may then drop dumps. Every dump must reach the ring bit for
// bit or be counted as dropped, with its channel, GAP and the error interrupt.
// Channels 94 and 95 make no commits: with 95 marker reservations an apply is
// held for a later boundary, which the model does not predict.
CSL_TEST(queue_drop, 3600000) {
  BenchSetup setup;
  setup.dump_log2 = 10;
  setup.meas_ring = false;
  constexpr int kCommitting = kChannels - 2;
  int commits = 0;
  DropReadout first, second;
  const DropList lost = run_twice(
      h, setup,
      [&](Harness &run, bool replay) {
        fixed_noise(run);
        const uint64_t start = block_ahead(run, 400);
        for (int channel = 0; channel < kChannels; ++channel) {
          Image image = short_code_image(kBoundCode, kFastRate, start, 0);
          image.carr_freq = static_cast<uint32_t>(channel) * 0x01234567u;
          start_channel(run, channel, image);
        }
        run.check(run.current_block() < start, "the 96 starts ran past the start block");

        // The first commits wait until the start markers have left, so that
        // their reservations cannot hold an apply
        while (run.current_block() < start + 100) run.run(160);
        run.check((run.read(reg::ERR_STATUS) & ERR_QUEUE_DROP) == 0, "QUEUE_DROP before the commits");

        // Both loops closed with all gains 0, so the loop unit runs its filters
        // on every dump but posts the words the channel already has
        commits = 0;
        const uint64_t end = run.cycle() + 700000;
        while (run.cycle() < end) {
          for (int channel = 0; channel < kCommitting && run.cycle() < end; ++channel) {
            run.write(reg::ST_LOOP, 0x3u | (1u << 4) | (3u << 12));
            run.write(reg::ST_MASK, MASK_LOOP_WORD0);
            if (run.command(channel, OP_COMMIT) == RESULT_ACCEPTED) ++commits;
          }
        }
        run.run(60000);
        if (replay) run.read(reg::QUEUE_DROP_CHAN);
      },
      first, second);

  h.note("%d commits in the second run, %zu dumps dropped", commits, lost.size());
  check_drops(h, lost, second, lost.empty() ? -1 : lost.front().first);
  h.check(first.count == second.count, "the two runs differ: QUEUE_DROP_COUNT %u and %u", first.count,
          second.count);
  if (!lost.empty()) {
    h.write(reg::ERR_STATUS, ERR_QUEUE_DROP);
    h.check((h.read(reg::ERR_STATUS) & ERR_QUEUE_DROP) == 0, "QUEUE_DROP not cleared by writing one");
  }
}

// Commits on the first group in the round after a bit sync declaration,
// while the sync channel searches and aligns. A sync dump dropped after the
// declaration would restart the search: the channel's records would read
// bit_sync clear from the gap dump until the restarted search declares, and
// only then align. Drops are allowed here, not required, so without one the
// channel must simply declare and align, and every record is compared.
CSL_TEST(queue_drop_sync, 6000000) {
  BenchSetup setup;
  setup.dump_log2 = 12;
  setup.meas_ring = false;
  const int channel = kChannels - 1;
  int drop_round = -1;
  uint64_t start = 0;
  uint64_t declared_at = 0;
  DropReadout first, second;
  const DropList lost = run_twice(
      h, setup,
      [&](Harness &run, bool replay) {
        run.write(reg::SYNC_BIT, 2u | (3u << 8));
        run.write(reg::SYNC_TIMEOUT, 0);
        Stagger plan;
        plan.start = block_ahead(run, 120);
        plan.sync_channel = channel;
        plan.max_rounds = 120;
        start = plan.start;

        Image image = short_code_image(kBoundCode, kFastRate, plan.start + 1, 0);
        image.interval = interval_word(4, ALIGN_BIT, 0);
        image.sync = 4;
        auto signal = std::make_shared<Composite>(7, 1.0);
        const Component sat = bound_signal(run, image, plan.start + 1, 1500.0, 11);
        signal->add(sat);
        run.source = [signal](uint64_t n, int &i, int &q) { signal->sample(n, i, q); };
        image.carr_freq = sat.carr_freq;
        image.carr_phase = sat.phase(16 * (plan.start + 1));
        start_channel(run, channel, image);

        // The round after the declaration commits on the whole first group.
        // The second run goes on until two aligned records follow it.
        plan.commits = [&](Harness &r, int round) {
          if (!replay && drop_round < 0) {
            const auto &state = r.sync_model.channel(channel);
            if (!state.bit_sync) return 0;
            drop_round = round;
            declared_at = 16 * r.current_block();
            return kGroup;
          }
          if (round < drop_round) return 0;
          if (round == drop_round) return kGroup;
          if (!replay) return round > drop_round + 2 ? -1 : 0;
          int aligned = 0;
          for (const auto &record : r.dump.seen) {
            if ((record.bytes[1] & 0x7F) == channel && record.dump().boundary > declared_at && aligned_flag(record)) {
              ++aligned;
            }
          }
          return aligned >= 2 ? -1 : 0;
        };
        run_stagger(run, plan, short_code_image(kBoundCode, kFastRate, plan.start, 0));
        if (replay) run.read(reg::SYNC_COUNT);
      },
      first, second);

  h.note("bit sync declared in round %d, %zu dumps dropped", drop_round, lost.size());
  check_drops(h, lost, second, lost.empty() ? -1 : lost.front().first);
  h.check(first.count == second.count, "the two runs differ: QUEUE_DROP_COUNT %u and %u", first.count,
          second.count);
  if (!h.check(drop_round >= 0, "bit sync never declared")) return;
  uint64_t dropped_at = 0;
  for (const auto &[lost_channel, boundary] : lost) {
    if (lost_channel == channel && dropped_at == 0) dropped_at = boundary;
  }
  h.note(dropped_at != 0 ? "a sync channel dump was dropped" : "no sync channel dump was dropped");

  // Before a drop: declared. From the gap dump: clear and unaligned until a
  // new declaration, then aligned intervals again. Without a drop the
  // channel stays declared and aligns.
  bool declared_before = false;
  bool gap_seen = dropped_at == 0;
  bool cleared = true;
  bool declared_again = dropped_at == 0;
  int aligned_after = 0;
  for (const auto &record : h.dump.seen) {
    if ((record.bytes[1] & 0x7F) != channel) continue;
    const uint64_t boundary = record.dump().boundary;
    if (dropped_at == 0 || boundary < dropped_at) {
      declared_before |= bit_sync_flag(record);
      if (aligned_flag(record)) ++aligned_after;
      continue;
    }
    if (!gap_seen) {
      gap_seen = true;
      h.check((record.bytes[2] & 0x80) != 0, "the dump after the drop carries no GAP");
      cleared = !bit_sync_flag(record) && !aligned_flag(record);
      aligned_after = 0;
      continue;
    }
    if (!declared_again && bit_sync_flag(record)) declared_again = true;
    if (!declared_again && aligned_flag(record)) cleared = false;
    if (aligned_flag(record)) ++aligned_after;
  }
  h.check(declared_before, "no record of the channel showed bit sync");
  h.check(gap_seen && cleared, "bit_sync or ALIGNED not clear after the gap until the new declaration");
  h.check(declared_again && aligned_after >= 2, "the channel did not declare and align (%d aligned)",
          aligned_after);
  h.check(h.sync_model.channel(channel).bit_sync, "the model's search did not declare");
}

// Codes whose epoch lies at or just above the shortest admitted interval of
// 2,176 samples, with bit alignment, so that every aligned post and interval
// change runs about 2,048 samples from its epoch. Records and measurements are
// compared with the model.
CSL_TEST(sync_epoch_bound, 2600000) {
  bring_up(h);
  h.model.keep_chain = true;
  h.write(reg::SYNC_BIT, 2u | (3u << 8));
  h.write(reg::SYNC_TIMEOUT, 0);
  const uint32_t lengths[] = {816, 817, 820, 832};
  const int count = 4;

  Composite signal(h.options.seed, 1.0);
  std::vector<Image> images;
  const uint64_t start = block_ahead(h, 60);
  for (int n = 0; n < count; ++n) {
    Image image = short_code_image(lengths[n], kFastRate, start + 3 * n, 0);
    image.lfsr_init[0] = 0x3FFu - 0x51u * static_cast<uint32_t>(n);
    image.interval = interval_word(4, ALIGN_BIT, 0);
    image.sync = 4;
    Component sat = bound_signal(h, image, start + 3 * n, 900.0 + 350.0 * n, 21 + n);
    sat.amplitude = 1.5;
    image.carr_freq = sat.carr_freq;
    image.carr_phase = sat.phase(16 * (start + 3 * n));
    signal.add(sat);
    images.push_back(image);
  }
  h.source = signal.source();
  for (int n = 0; n < count; ++n) start_channel(h, 10 + 20 * n, images[static_cast<size_t>(n)]);

  h.write(reg::STB_CMP_LO, static_cast<uint32_t>(16 * start + 5000));
  h.write(reg::STB_CMP_HI, 0);
  h.write(reg::STB_PERIOD, 10000);
  h.write(reg::STB_CTRL, CMP_ARM | CMP_PERIODIC);

  h.wait_until(
      [&] {
        for (int n = 0; n < count; ++n) {
          if (aligned_dumps(h, 10 + 20 * n) < 3) return false;
        }
        return true;
      },
      2200000, "three aligned intervals on every channel");
  h.write(reg::STB_CTRL, 0);
  h.check((h.read(reg::SYNC_COUNT) & 0xFF) == static_cast<uint32_t>(count), "SYNC_COUNT.BIT is not %d", count);
  h.check((h.read(reg::ERR_STATUS) & (ERR_UPDATE_MISSED | ERR_LOOP_LATE | ERR_QUEUE_DROP)) == 0,
          "late, missed or dropped entries near the rate bound");
  finish(h);

  for (int n = 0; n < count; ++n) {
    const int channel = 10 + 20 * n;
    const auto &state = h.sync_model.channel(channel);
    h.check(state.bit_sync, "channel %d: the model did not declare bit sync", channel);
    int aligned = 0;
    for (const auto &record : h.dump.seen) {
      if ((record.bytes[1] & 0x7F) == channel && aligned_flag(record)) ++aligned;
    }
    h.check(aligned >= 3, "channel %d: %d aligned records", channel, aligned);
  }
  h.check(h.meas.records >= 96 * 4, "only %llu measurement records", static_cast<unsigned long long>(h.meas.records));
}


}  // namespace csl_tb
