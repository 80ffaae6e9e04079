// Self-tests of the dump-side model and the alignment it drives in the channel model
#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "../../model/csl_model.h"
#include "../../model/csl_sync_model.h"
#include "../../siggen/codes.h"

namespace {

int sync_checks = 0;
int sync_failures = 0;

void expect(bool condition, const std::string &what) {
  ++sync_checks;
  if (!condition) {
    ++sync_failures;
    std::printf("FAIL %s\n", what.c_str());
  }
}

// A 1-epoch sync dump of one channel with a chosen prompt sign
csl::QueueEntry sync_dump(int channel, uint64_t block, bool negative, uint8_t align) {
  csl::QueueEntry entry;
  entry.channel = channel;
  entry.block = block;
  entry.boundary = 16 * block;
  entry.sums[2][0] = negative ? -100 : 100;
  entry.sums[5][0] = negative ? 50 : -50;
  entry.align = align;
  entry.interval_epochs = 1;
  return entry;
}

csl::QueueEntry start_marker(int channel, uint16_t sync_cfg) {
  csl::QueueEntry entry;
  entry.start_marker = true;
  entry.channel = channel;
  entry.sync_cfg = sync_cfg;
  entry.mask = csl::field::kAll;
  return entry;
}

// Bit edges at position 1 of 4: declared when bin 1 reaches the count with
// the margin, posted when (p + 2) mod 4 == 1
void test_bit_histogram() {
  csl::SyncModel sync;
  sync.bit_count = 3;
  sync.bit_margin = 2;
  bool post = false;
  csl::Alignment align;
  sync.process(start_marker(4, 4), post, align);

  // Signs + then bits of four epochs starting at n = 1
  int declared_at = -1;
  int posted_at = -1;
  int first_post = -1;
  for (int n = 0; n < 30; ++n) {
    const bool negative = n >= 1 && ((n - 1) / 4) % 2 == 0;
    const csl::SyncResult result = sync.process(sync_dump(4, 100 + n, negative, 1), post, align);
    if (result.sync_event && declared_at < 0) declared_at = n;
    if (post) {
      // Dumps that stay unaligned show that the entry was dropped: the
      // unit posts again four dumps later, at the same bit position
      if (posted_at >= 0) {
        expect(n == posted_at + 4, "repost on dump " + std::to_string(n) + " after " + std::to_string(posted_at));
        posted_at = n;
        continue;
      }
      posted_at = n;
      first_post = n;
      expect(align.valid && !align.sec_valid && align.sec_index == 0, "bit alignment fields");
      expect(result.align.valid, "the post travels with its dump");
    }
    if (declared_at >= 0 && n >= declared_at) expect(result.bit_sync, "bit sync flag stays set");
  }
  // Changes at n = 1, 5, 9: bin 1 reaches 3 at n = 9
  expect(declared_at == 9, "bit sync declared on dump " + std::to_string(declared_at) + ", expected 9");
  expect(sync.channel(4).edge == 1, "bit edge position");
  expect(first_post == 11, "alignment posted from dump " + std::to_string(first_post) + ", expected 11");
  expect(posted_at == 27, "last repost on dump " + std::to_string(posted_at) + ", expected 27");
  expect(sync.count_bit == 1, "SYNC_COUNT.BIT");

  // A sign change on every dump fills all bins alike, and the best bin never
  // leads the mean of the others by 6/8 (3 against 2 at most); two bins taking
  // turns lead it 3 to 2/3
  for (bool every : {true, false}) {
    csl::SyncModel tie;
    tie.bit_count = 3;
    tie.bit_margin = 6;
    tie.process(start_marker(0, 4), post, align);
    bool any = false;
    for (int n = 0; n < 40; ++n) {
      const bool negative = every ? n % 2 == 1 : (n / 2) % 2 == 1;
      any |= tie.process(sync_dump(0, 10 + n, negative, 1), post, align).bit_sync;
    }
    expect(any != every, every ? "changes in every bin declared" : "two bins taking turns declared nothing");
  }
}

// Secondary code 0b0010 of length 4: a hit needs four raw signs, and with
// SEC_HITS 2 the run declares once it holds two hits more than the doublings
// of the code periods seen
void test_secondary_search() {
  csl::SyncModel sync;
  sync.sec_errors = 0;
  sync.sec_hits = 2;
  bool post = false;
  csl::Alignment align;
  sync.process(start_marker(7, 0), post, align);

  const uint32_t code = 0x2;
  const uint32_t length = 4;
  const uint32_t offset = 3;  // epoch 0 of the run carries code bit 3
  int declared_at = -1;
  int posted_at = -1;
  for (int n = 0; n < 20; ++n) {
    csl::QueueEntry entry = sync_dump(7, 200 + n, false, 2);
    entry.sec_code = {code, 0, 0, 0};
    entry.sec_len = length;
    entry.sec_index = uint8_t((n + 1) % length);
    // Received bit XOR replica bit, the replica starting at index 0
    const bool received = (code >> ((offset + n) % length)) & 1;
    const bool replica = (code >> (n % length)) & 1;
    entry.sums[2][0] = (received != replica) ? -100 : 100;
    const csl::SyncResult result = sync.process(entry, post, align);
    if (result.sync_event && declared_at < 0) declared_at = n;
    if (post && posted_at < 0) {
      posted_at = n;
      expect(align.valid && align.sec_valid && align.sec_index == 0, "secondary alignment fields");
    }
  }
  // Epoch n carries index (3 + n) mod 4, so index 3 at n = 0, 4, 8, 12: the
  // first hit needs four signs (n = 4). At n = 8 the run holds two hits with
  // N = 9 (one doubling, three needed), at n = 12 three with N = 13
  expect(declared_at == 12, "secondary sync declared on dump " + std::to_string(declared_at) + ", expected 12");
  // Post where (q + 2) mod 4 == 0, with q = 3 at n = 12: q = 2 at n = 15
  expect(posted_at == 15, "secondary post from dump " + std::to_string(posted_at) + ", expected 15");
}

// A constant sign never syncs and times out on the dump that reaches the count
void test_failure_and_markers() {
  csl::SyncModel sync;
  sync.timeout = 5;
  bool post = false;
  csl::Alignment align;
  sync.process(start_marker(9, 4), post, align);
  int failed_at = -1;
  for (int n = 0; n < 10; ++n) {
    const csl::SyncResult result = sync.process(sync_dump(9, 300 + n, false, 1), post, align);
    if (result.sync_event) failed_at = n;
    if (n >= 4) expect(result.sync_fail, "failure flag stays set");
  }
  expect(failed_at == 4, "failure on dump " + std::to_string(failed_at) + ", expected 4");
  expect(sync.count_fail == 1, "SYNC_COUNT.FAIL");

  // Another generation and a code-aligned channel pass with zero results
  csl::QueueEntry other = sync_dump(9, 400, true, 1);
  other.generation = 1;
  const csl::SyncResult zero = sync.process(other, post, align);
  expect(!zero.sync_fail && !post, "a dump of another generation gets a zero result");

  // An apply marker naming ST_SYNC restarts the search
  csl::QueueEntry apply;
  apply.apply_marker = true;
  apply.channel = 9;
  apply.mask = csl::field::kSync;
  apply.sync_cfg = 4;
  sync.process(apply, post, align);
  expect(!sync.channel(9).sync_fail && sync.channel(9).dumps == 0, "an ST_SYNC commit restarts the search");
}

// A fast C/A channel with 4-epoch data bits: 1-epoch intervals, then
// intervals of four epochs opening on bit edges, every sample in one interval
void test_alignment_in_channel() {
  csl::Model model;
  csl::SyncModel sync;
  model.units.plumbing = true;
  model.units.sync = true;
  model.dump_side = &sync;
  model.keep_chain = true;
  model.dump_rate_check = false;
  model.reset();

  const uint32_t rate = 0x60000000;
  const uint64_t span = uint64_t(1023) << 32;
  const uint64_t start_block = 4;
  const uint64_t pos0 = (uint64_t(5) << 32) + 123456789;  // channel position at sample 16B
  const uint64_t epoch0 = 6;                              // signal epoch at sample 16B
  const std::vector<int8_t> chips = csl::codes::chip_sequence(csl::codes::gps_ca(4), false, 1023);
  uint64_t fed = 0;
  auto feed_to = [&](uint64_t samples) {
    while (fed < samples) {
      const unsigned __int128 pos = (unsigned __int128)(epoch0 * span + pos0) +
                                    (unsigned __int128)(fed >= 16 * start_block ? fed - 16 * start_block : 0) * rate;
      const uint64_t chip = uint64_t(pos >> 32);
      const uint64_t epoch = chip / 1023;
      int value = chips[chip % 1023] * ((epoch / 4) % 3 == 1 ? -1 : 1);
      model.sample(3 * value, 0);
      ++fed;
    }
  };
  auto at = [&](int64_t block) {
    feed_to(uint64_t(block + 1) * 16);
    csl::Position when{fed, block, csl::kChannels};
    model.advance(when);
    return when;
  };

  csl::Position p = at(0);
  model.write(csl::reg::kSyncWindow + csl::sync_reg::kBit, 2 | (1u << 8), p);
  for (const auto &w : csl::codes::staging_writes(csl::codes::gps_ca(4).setup)) model.write(w.first, w.second, p);
  model.write(csl::reg::kStInterval, 4 | (1u << 8), p);
  model.write(csl::reg::kStSync, 4, p);
  model.write(csl::reg::kStCodeRate, rate, p);
  model.write(csl::reg::kStCodeChip, uint32_t(pos0 >> 32), p);
  model.write(csl::reg::kStCodeFrac, uint32_t(pos0), p);
  model.write(csl::reg::kStStartLo, uint32_t(start_block), p);
  model.write(csl::reg::kCmd, 12 | (1u << 8), p);
  at(int64_t(start_block) + 60 * 2728 / 16);

  // The first epoch after sample 16B is signal epoch 7; bit edges where
  // (epoch / 4) changes, so edges at signal epochs 8, 12, 16 ...
  const uint32_t edge = uint32_t((4 - 7 % 4) % 4);
  expect(sync.channel(12).bit_sync, "channel model declares bit sync");
  expect(sync.channel(12).edge == edge, "edge position " + std::to_string(sync.channel(12).edge) + ", expected " +
                                            std::to_string(edge));

  // Boundaries and tiling
  const uint64_t arm_sample = 16 * start_block + (span - pos0 + rate - 1) / rate;
  uint64_t previous = arm_sample;
  int aligned = 0;
  for (const auto &link : model.chain) {
    const csl::QueueEntry &e = link.entry;
    if (e.marker() || e.channel != 12) continue;
    expect(e.opened == previous, "interval opens at the previous boundary");
    expect(e.samples == e.boundary - e.opened, "interval integrates its span once");
    const uint64_t length = (e.boundary - e.opened + 1364) / 2728;
    const uint64_t opening_epoch = 7 + (e.opened - arm_sample + 1364) / 2728;
    if (e.aligned) {
      ++aligned;
      expect(length == 4, "aligned interval holds four epochs");
      expect(opening_epoch % 4 == 0, "aligned interval opens on a bit edge");
    } else {
      expect(length == 1, "interval before alignment holds one epoch");
    }
    previous = e.boundary;
  }
  expect(aligned >= 5, "aligned intervals: " + std::to_string(aligned));
}

// Random commits of ST_INTERVAL and ST_SYNC on six channels: every dump
// integrates exactly the samples since the previous boundary of its run
void test_alignment_soak() {
  csl::Model model;
  csl::SyncModel sync;
  model.units.plumbing = true;
  model.units.sync = true;
  model.dump_side = &sync;
  model.keep_chain = true;
  model.dump_rate_check = false;
  model.reset();

  const uint32_t rate = 0x60000000;
  const int channels = 6;
  std::vector<std::vector<int8_t>> chips;
  for (int n = 0; n < channels; ++n) {
    chips.push_back(csl::codes::chip_sequence(csl::codes::gps_ca(n + 1), false, 1023));
  }
  uint64_t fed = 0;
  uint32_t random = 12345;
  auto next = [&](uint32_t range) {
    random = random * 1103515245u + 12345u;
    return (random >> 8) % range;
  };
  auto feed_to = [&](uint64_t samples) {
    while (fed < samples) {
      int value = 0;
      for (int n = 0; n < channels; ++n) {
        const uint64_t chip = (uint64_t(n) * 97 * (uint64_t(1) << 32) + fed * rate) >> 32;
        const uint64_t epoch = chip / 1023 + uint64_t(n);
        value += chips[size_t(n)][chip % 1023] * (((epoch / 4) * 2654435761u >> 7) & 1 ? -1 : 1);
      }
      model.sample(std::max(-8, std::min(7, value)), 0);
      ++fed;
    }
  };
  auto at = [&](int64_t block) {
    feed_to(uint64_t(block + 1) * 16);
    csl::Position when{fed, block, csl::kChannels};
    model.advance(when);
    return when;
  };

  csl::Position p = at(0);
  model.write(csl::reg::kSyncWindow + csl::sync_reg::kBit, 2 | (1u << 8), p);
  model.write(csl::reg::kSyncWindow + csl::sync_reg::kTimeout, 30, p);
  for (int n = 0; n < channels; ++n) {
    for (const auto &w : csl::codes::staging_writes(csl::codes::gps_ca(n + 1).setup)) model.write(w.first, w.second, p);
    const uint64_t start = 4;
    const uint64_t position = (uint64_t(n) * 97 * (uint64_t(1) << 32) + 16 * start * uint64_t(rate)) %
                              (uint64_t(1023) << 32);
    model.write(csl::reg::kStInterval, (1 + next(6)) | (next(3) << 8), p);
    model.write(csl::reg::kStSync, next(7), p);
    model.write(csl::reg::kStCodeRate, rate, p);
    model.write(csl::reg::kStCodeChip, uint32_t(position >> 32), p);
    model.write(csl::reg::kStCodeFrac, uint32_t(position), p);
    model.write(csl::reg::kStStartLo, uint32_t(start), p);
    model.write(csl::reg::kCmd, uint32_t(n) | (1u << 8), p);
  }

  int commits = 0;
  for (int64_t block = 1; block < 200 * 2728 / 16; block += 500 + int64_t(next(3000))) {
    p = at(block);
    const int channel = int(next(channels));
    model.write(csl::reg::kStInterval, (1 + next(8)) | (next(3) << 8), p);
    model.write(csl::reg::kStSync, next(7), p);
    model.write(csl::reg::kStMask, (next(2) ? csl::field::kInterval : 0) | (next(2) ? csl::field::kSync : 0), p);
    model.write(csl::reg::kCmd, uint32_t(channel), p);
    ++commits;
  }
  at(200 * 2728 / 16 + 10);

  std::vector<uint64_t> previous(channels, 0);
  std::vector<bool> seen(channels, false);
  int dumps = 0;
  int aligned = 0;
  for (const auto &link : model.chain) {
    const csl::QueueEntry &e = link.entry;
    if (e.marker()) continue;
    ++dumps;
    aligned += e.aligned;
    expect(e.samples == e.boundary - e.opened, "soak: a dump integrates its span once");
    if (seen[size_t(e.channel)]) expect(e.opened == previous[size_t(e.channel)], "soak: intervals tile");
    seen[size_t(e.channel)] = true;
    previous[size_t(e.channel)] = e.boundary;
  }
  std::printf("alignment soak: %d commits, %d dumps, %d aligned\n", commits, dumps, aligned);
  expect(dumps > 300 && aligned > 0, "soak ran aligned and unaligned intervals");
}

}  // namespace

void test_sync_model(int &checks, int &failures) {
  test_bit_histogram();
  test_secondary_search();
  test_failure_and_markers();
  test_alignment_in_channel();
  test_alignment_soak();
  checks += sync_checks;
  failures += sync_failures;
}
