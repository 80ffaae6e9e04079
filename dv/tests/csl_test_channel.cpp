// Channel lifecycle: dumps, start timing, stop, abort, commits and epochs
#include <map>
#include <set>

#include "csl_test_util.h"

namespace csl_tb {
namespace {

constexpr uint32_t kFastRate = 0x60000000;  // 0.375 chip per sample, C/A epoch in 2,728 samples

// C/A signal on a fast code clock so that epochs come every 27,280 cycles
Component fast_ca(int prn, uint64_t seed, double doppler, uint64_t run_seed) {
  // Seed 1 keeps the positions the known cases were found with
  seed += 7919 * (run_seed - 1);
  Component c;
  c.chips = ca_chips(prn);
  c.code_rate = kFastRate;
  c.code_pos0 = (seed * 0x9E3779B97F4A7C15ull) % (1023ull << 32);
  c.carr_freq = freq_word(doppler);
  c.carr_phase0 = static_cast<uint32_t>(seed * 2654435761u);
  c.amplitude = 2.5;
  return c;
}

// First sample at or after sample 16B where the position reaches e code lengths
uint64_t epoch_sample(const Image &image, uint64_t e) {
  const unsigned __int128 a0 = (static_cast<unsigned __int128>(image.code_chip) << 32) | image.code_frac;
  const unsigned __int128 target = static_cast<unsigned __int128>(e) * (static_cast<uint64_t>(image.code_len) << 32);
  const unsigned __int128 travel = target > a0 ? target - a0 : 0;
  const uint64_t steps = static_cast<uint64_t>((travel + image.code_rate - 1) / image.code_rate);
  return 16 * image.start_block + steps;
}

uint64_t le64(const uint8_t *p) {
  uint64_t value = 0;
  for (int n = 7; n >= 0; --n) value = value << 8 | p[n];
  return value;
}

uint32_t le32(const uint8_t *p) { return static_cast<uint32_t>(le64(p) & 0xFFFFFFFF); }

// Carrier NCO of a channel with its loops open: the start words and the
// frequency words of the applied commits, each from the first sample of its
// apply block
struct CarrierPath {
  uint64_t first = 0;
  uint32_t phase = 0;
  uint32_t freq = 0;
  std::map<uint64_t, uint32_t> changes;

  // C * 2^32 + P at sample n, 72 bits
  unsigned __int128 at(uint64_t n) const {
    unsigned __int128 phi = phase;
    uint64_t from = first;
    uint32_t word = freq;
    auto advance = [&](uint64_t to) {
      phi += static_cast<unsigned __int128>(static_cast<__int128>(static_cast<int32_t>(word)) *
                                            static_cast<__int128>(to - from));
      from = to;
    };
    for (const auto &[sample, next] : changes) {
      if (sample > n) break;
      advance(sample);
      word = next;
    }
    advance(n);
    return phi & ((static_cast<unsigned __int128>(1) << 72) - 1);
  }

  uint32_t freq_at(uint64_t n) const {
    uint32_t word = freq;
    for (const auto &[sample, next] : changes) {
      if (sample <= n) word = next;
    }
    return word;
  }
};

}  // namespace

CSL_TEST(ca_dump, 2500000) {
  bring_up(h);
  Composite signal(h.options.seed ^ 0xCA, 2.0);
  const uint64_t start = block_ahead(h, 40);
  Component sat;
  sat.chips = ca_chips(7);
  sat.code_rate = rate_word(1.023e6 + 1.5);
  sat.carr_freq = freq_word(1234.0);
  sat.carr_phase0 = 0x40000000;
  sat.amplitude = 1.5;
  sat.bit_epochs = 20;
  const uint64_t span = 1023ull << 32;
  const uint64_t at_start = (990ull << 32) + 0x12345678;
  sat.code_pos0 = (at_start + span * 1024 - (16 * start * static_cast<uint64_t>(sat.code_rate)) % span) % span;
  signal.add(sat);
  h.source = signal.source();

  Image image = ca_image(7, sat, start);
  image.corr = 0x1008;
  start_channel(h, 3, image);
  h.check(status_state(channel_status(h, 3)) == STATE_ARMED, "channel 3 not armed after its start");

  // Arm epoch in about 1,240 samples, then one dump per millisecond
  h.run(2 * 384000 + 40000);
  h.check(status_state(channel_status(h, 3)) == STATE_RUNNING, "channel 3 not running");
  finish(h);

  int dumps = 0;
  for (const auto &record : h.dump.seen) {
    if ((record.bytes[1] & 0x7F) != 3) continue;
    ++dumps;
    const double prompt = dump_power(record, 2);
    const double very_early = dump_power(record, 0);
    const double late = dump_power(record, 3);
    h.check(prompt > 2.0 * very_early && prompt > late,
            "dump seq %u: prompt power %.3g not above VE %.3g and L %.3g, the code is not tracked", le32(record.bytes + 4),
            prompt, very_early, late);
    const uint64_t boundary = le64(record.bytes + 8);
    h.check(boundary > 16 * start, "dump boundary %llu before the start block",
            static_cast<unsigned long long>(boundary));
  }
  h.check(dumps >= 2, "only %d dumps from channel 3", dumps);
  if (!h.dump.seen.empty()) {
    h.check((h.dump.seen.front().bytes[2] & 0x40) != 0, "first dump after the start lacks FIRST");
  }
}

CSL_TEST(start_timing, 900000) {
  bring_up(h, BenchSetup{10, 9, true, false, true});
  Composite signal(h.options.seed, 2.0);
  signal.add(fast_ca(3, 11, 500.0, h.options.seed));
  h.source = signal.source();
  h.run(2000);

  Image image = ca_image(3, signal.parts[0], 0);
  image.code_rate = kFastRate;

  // A block whose sweep is long past
  image = aligned(image, signal.parts[0], h.current_block() - 2);
  start_channel(h, 1, image, RESULT_LATE);
  h.check((h.read(reg::ERR_STATUS) & ERR_START_LATE) != 0, "START_LATE not set by a late start");
  h.check(status_state(channel_status(h, 1)) == STATE_STOPPED, "late start left channel 1 active");

  // The block now being filled, and the next one
  image = aligned(image, signal.parts[0], h.current_block() + 1);
  h.stage(image);
  image.start_block = h.current_block();
  h.write(reg::ST_START_LO, static_cast<uint32_t>(image.start_block));
  h.command(2, OP_START);
  image.start_block = h.current_block() + 1;
  h.stage(image);
  h.command(4, OP_START);

  // A start on a busy channel
  start_channel(h, 4, aligned(image, signal.parts[0], h.current_block() + 10), RESULT_BUSY);
  h.check((h.read(reg::ERR_STATUS) & ERR_START_BUSY) != 0, "START_BUSY not set");

  // Illegal fields
  Image bad = aligned(image, signal.parts[0], h.current_block() + 10);
  bad.code_rate = 0x60000001;
  start_channel(h, 5, bad, RESULT_BAD_FIELD);
  bad = aligned(image, signal.parts[0], h.current_block() + 10);
  bad.code_len = 15;
  bad.code_chip = 3;
  start_channel(h, 5, bad, RESULT_BAD_FIELD);
  bad = aligned(image, signal.parts[0], h.current_block() + 10);
  bad.interval = 21;
  start_channel(h, 5, bad, RESULT_BAD_FIELD);
  bad = aligned(image, signal.parts[0], h.current_block() + 10);
  bad.corr = 0x1100;
  start_channel(h, 5, bad, RESULT_BAD_FIELD);
  bad = aligned(image, signal.parts[0], h.current_block() + 10);
  bad.sec_ctrl = 5 | (5u << 8);
  start_channel(h, 5, bad, RESULT_BAD_FIELD);
  bad = aligned(image, signal.parts[0], h.current_block() + 10);
  bad.lfsr_mode[1] = 0;
  start_channel(h, 5, bad, RESULT_BAD_FIELD);
  bad = aligned(image, signal.parts[0], h.current_block() + 10);
  bad.gen_ctrl = 5u << 4;
  start_channel(h, 5, bad, RESULT_BAD_FIELD);

  // The start's effect placed on cycles around the sweep start of its block
  h.dump.quiet_for_timing();
  const int64_t latency = write_latency(h);
  std::set<int64_t> reached;
  for (int attempt = 0; attempt < 24 && reached.size() < 6; ++attempt) {
    const int64_t want = -3 + static_cast<int64_t>(attempt % 6);
    const int channel = 10 + attempt;
    const uint64_t block = h.current_block() + 6;
    h.stage(aligned(image, signal.parts[0], block));
    const int64_t sweep = h.predict_sweep(static_cast<int64_t>(block));
    const int64_t offset =
        write_at(h, reg::CMD, cmd_word(channel, OP_START), sweep + want, latency) + want;
    const int result = static_cast<int>(h.read(reg::CMD) & 7);
    reached.insert(offset);
    const int expect = offset >= 0 ? RESULT_LATE : RESULT_ACCEPTED;
    h.check(result == expect, "start effect %lld cycles from the sweep of block %llu: result %d, spec %d",
            static_cast<long long>(offset), static_cast<unsigned long long>(block), result, expect);
    if (result == RESULT_ACCEPTED) h.command(channel, OP_ABORT);
  }
  h.check(reached.size() >= 6, "only %zu of the offsets -3 to +2 were reached", reached.size());
  h.dump.paused = false;

  h.run(60000);
  finish(h);
}

CSL_TEST(stop_start, 900000) {
  bring_up(h);
  Composite signal(h.options.seed, 2.0);
  signal.add(fast_ca(9, 3, -700.0, h.options.seed));
  h.source = signal.source();

  Image image = ca_image(9, signal.parts[0], 0);
  image.interval = 2;
  start_channel(h, 5, aligned(image, signal.parts[0], block_ahead(h, 20)));
  h.check(h.command(5, OP_STOP) == RESULT_NOT_RUNNING, "stop of an armed channel accepted");
  wait_state(h, 5, STATE_RUNNING, 200000);
  h.run(30000);

  h.check(h.command(5, OP_STOP) == RESULT_ACCEPTED, "stop of a running channel refused");
  h.check(status_state(channel_status(h, 5)) == STATE_STOPPING, "channel 5 not stopping after the stop");
  h.check(h.command(5, OP_START) == RESULT_BUSY, "start of a stopping channel not refused as busy");
  wait_state(h, 5, STATE_STOPPED, 200000);
  const int generation = status_generation(channel_status(h, 5));

  // Start again with other NCO words
  Image again = aligned(image, signal.parts[0], block_ahead(h, 20));
  again.interval = 1;
  start_channel(h, 5, again);
  h.check(status_generation(channel_status(h, 5)) == ((generation + 1) & 3), "generation did not move on");
  wait_state(h, 5, STATE_RUNNING, 200000);
  h.run(90000);

  // Stop again
  h.command(5, OP_STOP);
  wait_state(h, 5, STATE_STOPPED, 200000);
  finish(h);

  int lasts = 0;
  int firsts = 0;
  for (const auto &record : h.dump.seen) {
    if (record.bytes[2] & 0x08) ++lasts;
    if (record.bytes[2] & 0x40) ++firsts;
  }
  h.check(lasts == 2, "%d dumps marked LAST, two stops were made", lasts);
  h.check(firsts == 2, "%d dumps marked FIRST, two starts were made", firsts);
}

CSL_TEST(abort_cases, 700000) {
  bring_up(h);
  Composite signal(h.options.seed, 2.0);
  signal.add(fast_ca(12, 5, 300.0, h.options.seed));
  h.source = signal.source();
  Image image = ca_image(12, signal.parts[0], 0);

  // Armed for a far block
  start_channel(h, 20, aligned(image, signal.parts[0], block_ahead(h, 100000)));
  h.run(3000);
  h.check(status_state(channel_status(h, 20)) == STATE_ARMED, "far start not armed");
  h.check(h.command(20, OP_ABORT) == RESULT_ACCEPTED, "abort of an armed channel refused");
  h.command(20, OP_START);
  h.run(400);
  h.check(status_state(channel_status(h, 20)) == STATE_STOPPED, "aborted channel 20 not stopped");
  h.check(h.command(20, OP_ABORT) == RESULT_STOPPED, "abort of a stopped channel not refused");

  // Waiting for an epoch that never comes
  Image frozen = aligned(image, signal.parts[0], block_ahead(h, 10));
  frozen.code_rate = 0;
  start_channel(h, 21, frozen);
  h.run(20000);
  h.check(status_state(channel_status(h, 21)) == STATE_WAIT_EPOCH, "rate-0 channel not waiting");
  h.check(h.command(21, OP_ABORT) == RESULT_ACCEPTED, "abort of a waiting channel refused");
  h.run(400);
  h.check(status_state(channel_status(h, 21)) == STATE_STOPPED, "aborted channel 21 not stopped");

  // Running, then given rate 0 by a commit, then aborted mid-interval
  Image running = aligned(image, signal.parts[0], block_ahead(h, 10));
  running.interval = 3;
  start_channel(h, 22, running);
  wait_state(h, 22, STATE_RUNNING, 200000);
  h.run(30000);
  h.write(reg::ST_CODE_RATE, 0);
  h.write(reg::ST_MASK, 1u << 1);
  h.check(h.command(22, OP_COMMIT) == RESULT_ACCEPTED, "rate-0 commit refused");
  h.run(60000);
  h.check(status_state(channel_status(h, 22)) == STATE_RUNNING, "rate-0 channel left running");
  h.check(h.command(22, OP_ABORT) == RESULT_ACCEPTED, "abort of a running channel refused");
  h.run(400);
  h.check(status_state(channel_status(h, 22)) == STATE_STOPPED, "aborted channel 22 not stopped");

  // Start again on an aborted channel
  start_channel(h, 22, aligned(image, signal.parts[0], block_ahead(h, 10)));
  h.run(60000);
  h.write(reg::ST_MASK, 0);

  // Context read-back with the input paused, where it is exact
  h.set_input(false);
  h.run(600);
  for (int channel : {20, 21, 22}) {
    h.write(reg::CTX_SEL, static_cast<uint32_t>(channel));
    for (uint16_t addr = reg::CTX_CARR_PHASE; addr <= reg::CTX_EPOCH; addr = static_cast<uint16_t>(addr + 4)) {
      h.read(addr);
    }
  }
  h.set_input(true);
  finish(h);
}

CSL_TEST(commit_race, 1200000) {
  bring_up(h);
  Composite signal(h.options.seed, 2.0);
  signal.add(fast_ca(4, 17, 1500.0, h.options.seed));
  h.source = signal.source();

  const int channel = 37;
  Image image = aligned(ca_image(4, signal.parts[0], 0), signal.parts[0], block_ahead(h, 20));
  start_channel(h, channel, image);
  wait_state(h, channel, STATE_RUNNING, 200000);

  // Where each accepted frequency commit lands, by the apply rule alone: at
  // the first boundary whose apply read comes after the commit's effect
  CarrierPath path{16 * image.start_block, image.carr_phase, image.carr_freq, {}};
  std::set<uint64_t> applied_at;
  auto apply_read = [&](uint64_t e) {
    return h.sweep_start(static_cast<int64_t>(epoch_sample(image, e) / 16 + 1)) + channel;
  };
  auto land = [&](int64_t effect, uint32_t word) {
    uint64_t e = 1;
    while (epoch_sample(image, e) / 16 + 400 < h.current_block()) ++e;
    while (apply_read(e) <= effect) ++e;
    path.changes[16 * (epoch_sample(image, e) / 16 + 1)] = word;
    applied_at.insert(e);
    return e;
  };

  h.dump.quiet_for_timing();
  const int64_t latency = write_latency(h);
  std::set<int64_t> reached;
  uint64_t epoch = 2;
  while (epoch_sample(image, epoch) < h.samples() + 200) ++epoch;

  for (int attempt = 0; attempt < 20 && reached.size() < 9; ++attempt, ++epoch) {
    // The apply read is the channel's slot in the block after the boundary block
    const uint64_t boundary = epoch_sample(image, epoch);
    const int64_t apply = h.predict_sweep(static_cast<int64_t>(boundary / 16 + 1)) + channel;
    int64_t want = -4;
    while (reached.count(want) && want < 4) ++want;
    const uint32_t freq = freq_word(1500.0 + 10.0 * attempt);
    h.write(reg::ST_CARR_FREQ, freq);
    h.write(reg::ST_MASK, 1u << 0);
    const int64_t offset = write_at(h, reg::CMD, cmd_word(channel, OP_COMMIT), apply + want, latency) + want;
    reached.insert(offset);
    land(apply + offset, freq);

    // Independent view: a commit decided at or after the apply read stays pending
    while (static_cast<int64_t>(h.cycle()) < apply + 40) h.step();
    const bool pending = (channel_status(h, channel) >> 8) & 1;
    h.check(pending == (offset >= 0), "commit effect %lld cycles from the apply read: pending %d",
            static_cast<long long>(offset), pending);
  }
  h.check(reached.size() >= 9, "only %zu of the offsets -4 to +4 were reached", reached.size());

  // Commits in the channel's slot read of the boundary block, the cycle in
  // which its interval closes and the dump leaves the slot. A whole sweep
  // remains before the apply read, so each is applied at this boundary.
  std::set<int64_t> at_dump;
  for (int attempt = 0; attempt < 8 && (at_dump.size() < 3 || !at_dump.count(0)); ++attempt, ++epoch) {
    const uint64_t boundary = epoch_sample(image, epoch);
    const int64_t slot = h.predict_sweep(static_cast<int64_t>(boundary / 16)) + channel;
    int64_t want = -1;
    while (at_dump.count(want) && want < 1) ++want;
    const uint32_t freq = freq_word(1450.0 - 10.0 * attempt);
    h.write(reg::ST_CARR_FREQ, freq);
    h.write(reg::ST_MASK, 1u << 0);
    const int64_t offset = write_at(h, reg::CMD, cmd_word(channel, OP_COMMIT), slot + want, latency) + want;
    at_dump.insert(offset);
    const uint64_t landed = land(slot + offset, freq);
    h.note("commit %lld cycles from the dump slot of boundary %llu, applied at epoch %llu of %llu",
           static_cast<long long>(offset), static_cast<unsigned long long>(boundary),
           static_cast<unsigned long long>(landed), static_cast<unsigned long long>(epoch));

    const int64_t apply = h.predict_sweep(static_cast<int64_t>(boundary / 16 + 1)) + channel;
    while (static_cast<int64_t>(h.cycle()) < apply + 40) h.step();
    const bool pending = (channel_status(h, channel) >> 8) & 1;
    h.check(!pending && landed == epoch, "commit %lld cycles from the dump slot: pending %d after the apply read",
            static_cast<long long>(offset), pending);
  }
  h.check(at_dump.count(0) == 1, "no commit took effect in the cycle of the dump slot (offsets reached: %zu)",
          at_dump.size());
  h.dump.paused = false;

  // Two commits before one apply merge field by field
  auto commit_now = [&]() {
    auto txn = std::make_shared<AxilTxn>();
    txn->write = true;
    txn->addr = reg::CMD;
    txn->data = cmd_word(channel, OP_COMMIT);
    h.access(txn);
    return txn->accept_cycle + 2;
  };
  h.write(reg::ST_CARR_FREQ, freq_word(1400.0));
  h.write(reg::ST_MASK, 1u << 0);
  const int64_t merged = commit_now();
  h.check((h.read(reg::CMD) & 7) == RESULT_ACCEPTED, "commit of 1,400 Hz refused");
  land(merged, freq_word(1400.0));
  h.write(reg::ST_CORR, 0x0C04);
  h.write(reg::ST_MASK, 1u << 2);
  h.command(channel, OP_COMMIT);
  h.write(reg::ST_INTERVAL, 21);
  h.write(reg::ST_MASK, 1u << 3);
  h.check(h.command(channel, OP_COMMIT) == RESULT_BAD_FIELD, "commit of interval 21 accepted");
  h.check(h.command(channel + 1, OP_COMMIT) == RESULT_NOT_RUNNING, "commit to a stopped channel accepted");

  // A strobe well after the last apply, for the 40-bit cycle count
  const uint64_t strobe = h.samples() + 4000;
  h.write(reg::STB_CMP_LO, static_cast<uint32_t>(strobe));
  h.write(reg::STB_CMP_HI, static_cast<uint32_t>(strobe >> 32));
  h.write(reg::STB_CTRL, CMP_ARM);
  h.run(80000);
  finish(h);

  // Start phase of every interval and the strobe's phase and cycle count
  // against the closed form over the frequency segments
  std::map<uint64_t, uint64_t> epoch_of;
  for (uint64_t e = 1; epoch_sample(image, e) <= h.samples(); ++e) epoch_of[epoch_sample(image, e)] = e;
  int dumps = 0;
  for (const auto &record : h.dump.seen) {
    if ((record.bytes[1] & 0x7F) != channel) continue;
    const uint64_t boundary = le64(record.bytes + 8);
    const auto found = epoch_of.find(boundary);
    if (!h.check(found != epoch_of.end() && found->second >= 2, "dump boundary %llu is not a closing epoch",
                 static_cast<unsigned long long>(boundary))) {
      continue;
    }
    ++dumps;
    const uint64_t e = found->second;
    const uint64_t opened = epoch_sample(image, e - 1);
    const uint32_t phase = static_cast<uint32_t>(path.at(opened));
    h.check(le32(record.bytes + 52) == phase, "dump at %llu: start phase 0x%08x at sample %llu, closed form 0x%08x",
            static_cast<unsigned long long>(boundary), le32(record.bytes + 52), static_cast<unsigned long long>(opened),
            phase);
    const bool flagged = (record.bytes[2] >> 5) & 1;
    h.check(flagged == (applied_at.count(e - 1) == 1), "dump at %llu: FREQ_COMMIT %d, a frequency commit was%s applied "
            "after the previous boundary", static_cast<unsigned long long>(boundary), flagged,
            applied_at.count(e - 1) ? "" : " not");
  }
  int closed = 0;
  for (uint64_t e = 2; 16 * (epoch_sample(image, e) / 16 + 1) <= h.samples(); ++e) ++closed;
  h.check(dumps == closed && closed >= 12, "%d dumps of channel %d checked, %d boundary blocks were swept", dumps,
          channel, closed);

  int strobes = 0;
  for (const auto &record : h.meas.seen) {
    if ((record.bytes[1] & 0x7F) != channel || le64(record.bytes + 8) != strobe) continue;
    ++strobes;
    const unsigned __int128 phi = path.at(strobe);
    const uint32_t phase = static_cast<uint32_t>(phi);
    const uint64_t cycles = static_cast<uint64_t>(phi >> 32);
    const uint64_t seen_cycles = le64(record.bytes + 40) & ((1ull << 40) - 1);
    h.check(le32(record.bytes + 32) == phase, "strobe at %llu: carrier phase 0x%08x, closed form 0x%08x",
            static_cast<unsigned long long>(strobe), le32(record.bytes + 32), phase);
    h.check(le32(record.bytes + 36) == path.freq_at(strobe), "strobe at %llu: carrier frequency 0x%08x, 0x%08x committed",
            static_cast<unsigned long long>(strobe), le32(record.bytes + 36), path.freq_at(strobe));
    h.check(seen_cycles == cycles, "strobe at %llu: cycle count 0x%010llx, closed form 0x%010llx",
            static_cast<unsigned long long>(strobe), static_cast<unsigned long long>(seen_cycles),
            static_cast<unsigned long long>(cycles));
  }
  h.check(strobes == 1, "%d measurement records of channel %d at the strobe", strobes, channel);
  h.note("%d dumps and %d strobe checked against %zu frequency changes, %zu offsets from the dump slot reached",
         dumps, strobes, path.changes.size(), at_dump.size());
}

CSL_TEST(epoch_edges, 900000) {
  bring_up(h);
  Composite signal(h.options.seed, 2.0);
  signal.add(fast_ca(1, 23, 0.0, h.options.seed));
  h.source = signal.source();
  Image base = ca_image(1, signal.parts[0], 0);
  base.code_rate = kFastRate;

  struct Case {
    int channel;
    int sample_index;
    int blocks;
  };
  const Case cases[] = {{40, 0, 5}, {41, 15, 5}, {42, 0, 0}, {43, 8, 3}};
  const uint64_t start = block_ahead(h, 60);
  std::vector<Image> images;
  for (const Case &c : cases) {
    Image image = base;
    image.start_block = start;
    set_position(image, position_for_epoch(1023, kFastRate, c.sample_index, c.blocks));
    images.push_back(image);
    start_channel(h, c.channel, image);
  }

  // Chip 0 with a fraction equal to the rate is just past an epoch
  Image past = base;
  past.start_block = start;
  past.code_chip = 0;
  past.code_frac = kFastRate;
  start_channel(h, 44, past);

  // Shortest code: twenty epochs in the shortest interval the dump rate check
  // allows (2,176 samples), an epoch every 6.8 blocks
  const uint32_t shortest_rate = static_cast<uint32_t>((static_cast<uint64_t>(16 * 20) << 32) / 2176);
  Image shortest = short_code_image(16, shortest_rate, start, 0);
  shortest.interval = 20;
  start_channel(h, 45, shortest);

  // Strobes on epoch samples of the first and second case
  const uint64_t strobe_first = epoch_sample(images[0], 3);
  const uint64_t strobe_last = epoch_sample(images[1], 5);
  h.check(strobe_first % 16 == 0 && strobe_last % 16 == 15, "epoch samples off their intended indices");
  h.write(reg::STB_CMP_LO, static_cast<uint32_t>(strobe_first));
  h.write(reg::STB_CMP_HI, 0);
  h.write(reg::STB_CTRL, CMP_ARM);
  h.wait_until([&] { return h.samples() > strobe_first + 64; }, 400000, "the first strobe");
  h.run(30000);
  h.write(reg::STB_CMP_LO, static_cast<uint32_t>(strobe_last));
  h.write(reg::STB_CTRL, CMP_ARM);
  h.wait_until([&] { return h.samples() > strobe_last + 64; }, 400000, "the second strobe");
  h.run(40000);
  finish(h);

  // Dump boundaries against the code NCO arithmetic
  for (size_t n = 0; n < 2; ++n) {
    std::set<uint64_t> epochs;
    for (uint64_t e = 1; e < 40; ++e) epochs.insert(epoch_sample(images[n], e));
    int dumps = 0;
    for (const auto &record : h.dump.seen) {
      if ((record.bytes[1] & 0x7F) != cases[n].channel) continue;
      ++dumps;
      const uint64_t boundary = le64(record.bytes + 8);
      h.check(epochs.count(boundary) == 1, "channel %d dump boundary %llu is not an epoch sample", cases[n].channel,
              static_cast<unsigned long long>(boundary));
    }
    h.check(dumps >= 4, "channel %d made only %d dumps", cases[n].channel, dumps);
  }

  // Measurement on the epoch samples: chip 0, fraction past the crossing
  int on_epoch = 0;
  for (const auto &record : h.meas.seen) {
    const int channel = record.bytes[1] & 0x7F;
    const uint64_t strobe = le64(record.bytes + 8);
    if (!((channel == 40 && strobe == strobe_first) || (channel == 41 && strobe == strobe_last))) continue;
    ++on_epoch;
    const Image &image = images[channel - 40];
    const uint64_t e = channel == 40 ? 3 : 5;
    const unsigned __int128 a0 = (static_cast<unsigned __int128>(image.code_chip) << 32) | image.code_frac;
    const unsigned __int128 pos = a0 + static_cast<unsigned __int128>(strobe - 16 * image.start_block) * kFastRate -
                                  static_cast<unsigned __int128>(e) * (1023ull << 32);
    h.check(le32(record.bytes + 20) == 0, "channel %d strobe on an epoch: chip %u", channel, le32(record.bytes + 20));
    h.check(le32(record.bytes + 16) == static_cast<uint32_t>(pos), "channel %d strobe on an epoch: fraction 0x%08x",
            channel, le32(record.bytes + 16));
    h.check(le32(record.bytes + 24) == e - 1, "channel %d strobe on epoch %llu: epoch count %u", channel,
            static_cast<unsigned long long>(e), le32(record.bytes + 24));
  }
  h.check(on_epoch == 2, "%d of the two measurement records on epoch samples were found", on_epoch);
}

CSL_TEST(data_flip, 900000) {
  bring_up(h);
  Composite signal(h.options.seed, 1.0);
  Component sat = fast_ca(5, 29, 250.0, h.options.seed);
  sat.amplitude = 3.0;
  signal.add(sat);
  h.source = signal.source();

  Image image = aligned(ca_image(5, sat, 0), sat, block_ahead(h, 20));
  image.interval = 2 | (1u << 12);
  start_channel(h, 50, image);

  // Flip the data sign inside the second interval, 5/8 of the way through
  const uint64_t arm = epoch_sample(image, 1);
  const uint64_t flip = arm + 2 * 2728 + 2728 + 682;
  signal.parts[0].flip_from = flip;
  h.wait_until([&] { return h.samples() > arm + 3 * 2 * 2728 + 200; }, 900000, "three intervals");
  finish(h);

  std::vector<double> powers;
  int flipped = -1;
  for (const auto &record : h.dump.seen) {
    if ((record.bytes[1] & 0x7F) != 50) continue;
    const uint64_t boundary = le64(record.bytes + 8);
    if (boundary > flip && boundary - flip < 2 * 2728) flipped = static_cast<int>(powers.size());
    powers.push_back(dump_power(record, 2));
  }
  h.check(powers.size() >= 3 && flipped > 0, "no interval holds the flip (%zu dumps)", powers.size());
  if (flipped > 0) {
    h.check(powers[flipped] < 0.5 * powers[flipped - 1], "prompt power %.3g across the flip, %.3g before",
            powers[flipped], powers[flipped - 1]);
  }
}

}  // namespace csl_tb

namespace csl_tb {

// CH_STATUS read on every cycle from 2 before to 60 after a channel's slot
// read, at its arm epoch and at the closing epoch after a stop
CSL_TEST(status_timing, 600000) {
  bring_up(h, BenchSetup{10, 9, true, false, true});
  Composite signal(h.options.seed, 2.0);
  h.source = signal.source();

  const uint32_t code_len = 1023;
  const uint64_t start = block_ahead(h, 40);
  Image image = short_code_image(code_len, 0x60000000, start, position_for_epoch(code_len, 0x60000000, 7, 6));
  h.stage(image);
  for (int k = 0; k < 32; ++k) h.command(3 * k, OP_START);

  h.dump.quiet_for_timing();
  auto probe = std::make_shared<AxilTxn>();
  probe->addr = reg::ID;
  h.access(probe);
  const int64_t latency = probe->accept_cycle - static_cast<int64_t>(probe->present_cycle);

  for (int round = 0; round < 2; ++round) {
    // Round 0 sees waiting turn to running, round 1 stopping turn to stopped
    const uint64_t epoch_block = round == 0 ? start + 6 : (16 * start + 16 * 6 + 7 + 2728) / 16;
    const int64_t sweep = h.predict_sweep(static_cast<int64_t>(epoch_block));
    std::vector<std::pair<int64_t, TxnPtr>> reads;
    for (int k = 0; k < 32; ++k) {
      const int channel = 3 * k;
      const int64_t slot = sweep + channel;
      auto txn = read_at(h, static_cast<uint16_t>(reg::CH_STATUS + 4 * channel), slot + 2 * k - 2, latency);
      reads.emplace_back(txn->accept_cycle + 2 - slot, txn);
    }
    h.run(200);
    std::string line;
    for (auto &[offset, txn] : reads) {
      line += " " + std::to_string(offset) + ":" + std::to_string(txn->rdata & 7) + "/" +
              std::to_string(txn->model_data & 7);
    }
    h.note("round %d, read offset from the slot read: design/model state%s", round, line.c_str());
    if (round == 0) {
      for (int k = 0; k < 32; ++k) h.command(3 * k, OP_STOP);
    }
  }
  h.dump.paused = false;
  finish(h);
}

}  // namespace csl_tb
