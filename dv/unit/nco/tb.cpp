// Unit test of the NCO stage against the reference NCO of the numerics page
#include <cstdint>
#include <cstdio>
#include <deque>
#include <random>
#include <vector>

#include "csl_coverage.h"
#include "Vtb_nco.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#include "nco_model.h"

namespace {

constexpr int kLatency = 5;
constexpr int kChannels = 12;
constexpr uint32_t kRateMax = 0x60000000u;
constexpr uint64_t kCycleTop = uint64_t(1) << 40;

enum State { STOPPED = 0, ARMED = 1, WAIT_EPOCH = 2, RUNNING = 3, STOPPING = 4 };

struct Channel {
  nco_model::Words words;
  int state = STOPPED;
  uint32_t tag = 0;
};

struct Expect {
  int channel;
  int state;
  bool active;
  bool strobe_valid;
  nco_model::Words in;
  nco_model::Block block;
  uint32_t tag;
};

std::mt19937_64 rng(12345);
uint64_t rand_bits(int bits) { return bits >= 64 ? rng() : rng() & ((uint64_t(1) << bits) - 1); }
bool chance(int one_in) { return rng() % one_in == 0; }

Vtb_nco* top;
uint64_t cycle = 0;
long errors = 0;
long checked_slots = 0;

// Coverage of the corner cases the test must reach
long cover_epoch_sample[16];
long cover_boundary_after_rate_change = 0;
long cover_strobe_on_epoch = 0;
long cover_cycles_wrap_up = 0;
long cover_cycles_wrap_down = 0;
long cover_len_min = 0;
long cover_len_max = 0;
long cover_passthrough = 0;
long cover_arm = 0;

template <typename W>
uint32_t bits_of(const W& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= uint64_t((wide[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return uint32_t(value);
}

void fail(const Expect& e, const char* what, uint64_t got, uint64_t want) {
  if (errors < 30) {
    std::printf("MISMATCH cycle %llu channel %d state %d %s: got 0x%llx want 0x%llx\n",
                (unsigned long long)cycle, e.channel, e.state, what, (unsigned long long)got,
                (unsigned long long)want);
  }
  errors++;
}

#define CHECK(what, got, want)                                           \
  do {                                                                   \
    uint64_t got_value = (got), want_value = (want);                     \
    if (got_value != want_value) fail(e, what, got_value, want_value);   \
  } while (0)

void check_output(const Expect& e) {
  checked_slots++;
  CHECK("channel", top->out_channel, e.channel);
  CHECK("state", top->out_state, e.state);
  CHECK("start_phase passthrough", top->out_start_phase, e.tag);
  CHECK("code_len passthrough", top->out_code_len, e.in.len);
  CHECK("carr_freq passthrough", top->out_carr_freq, e.in.freq);
  CHECK("code_rate passthrough", top->out_code_rate, e.in.rate);

  if (!e.active) {
    cover_passthrough++;
    for (int k = 0; k < 16; k++) {
      CHECK("carr_index zero", bits_of(top->out_carr_index, 5 * k, 5), 0);
      CHECK("code_pos zero", bits_of(top->out_code_pos, 8 * k, 8), 0);
    }
    CHECK("epoch_valid zero", top->out_epoch_valid, 0);
    CHECK("epoch_sample zero", top->out_epoch_sample, 0);
    CHECK("epoch_phase zero", top->out_epoch_phase, 0);
    CHECK("meas_carr_phase zero", top->out_meas_carr_phase, 0);
    CHECK("meas_carr_cycles zero", top->out_meas_carr_cycles, 0);
    CHECK("meas_code_frac zero", top->out_meas_code_frac, 0);
    CHECK("meas_code_chip zero", top->out_meas_code_chip, 0);
    CHECK("meas_epoch_count zero", top->out_meas_epoch_count, 0);
    CHECK("carr_phase kept", top->out_carr_phase, e.in.phase);
    CHECK("carr_cycles kept", top->out_carr_cycles, e.in.cycles);
    CHECK("code_frac kept", top->out_code_frac, e.in.frac);
    CHECK("code_chip kept", top->out_code_chip, e.in.chip);
    CHECK("epoch_count kept", top->out_epoch_count, e.in.epoch_count);
    CHECK("epoch_at_first kept", top->out_epoch_at_first, e.in.epoch_at_first);
    return;
  }

  const nco_model::Block& b = e.block;
  for (int k = 0; k < 16; k++) {
    CHECK("carr_index", bits_of(top->out_carr_index, 5 * k, 5), b.phase[k] >> 27);
    uint64_t rel = (b.position[k] >> 32) - e.in.chip;
    CHECK("rel_chip", bits_of(top->out_code_pos, 8 * k + 5, 3), rel);
    CHECK("frac_top", bits_of(top->out_code_pos, 8 * k, 5), (b.position[k] >> 27) & 31);
  }
  CHECK("epoch_valid", top->out_epoch_valid, b.epoch_valid);
  if (b.epoch_valid) {
    CHECK("epoch_sample", top->out_epoch_sample, b.epoch_sample);
    CHECK("epoch_phase", top->out_epoch_phase, b.epoch_phase);
  }
  if (e.strobe_valid) {
    CHECK("meas_carr_phase", top->out_meas_carr_phase, b.meas_phase);
    CHECK("meas_carr_cycles", top->out_meas_carr_cycles, b.meas_cycles);
    CHECK("meas_code_frac", top->out_meas_code_frac, b.meas_frac);
    CHECK("meas_code_chip", top->out_meas_code_chip, b.meas_chip);
    CHECK("meas_epoch_count", top->out_meas_epoch_count, b.meas_epoch_count);
  }
  CHECK("next carr_phase", top->out_carr_phase, b.next.phase);
  CHECK("next carr_cycles", top->out_carr_cycles, b.next.cycles);
  CHECK("next code_frac", top->out_code_frac, b.next.frac);
  CHECK("next code_chip", top->out_code_chip, b.next.chip);
  CHECK("next epoch_count", top->out_epoch_count, b.next.epoch_count);
  CHECK("next epoch_at_first", top->out_epoch_at_first, b.next.epoch_at_first);
}

std::deque<std::pair<uint64_t, Expect>> pending;

void tick() {
  top->clk = 0;
  top->eval();
  top->clk = 1;
  top->eval();
  cycle++;
  if (top->out_valid) {
    if (pending.empty() || pending.front().first != cycle) {
      std::printf("ERROR cycle %llu: unexpected output slot\n", (unsigned long long)cycle);
      errors++;
    } else {
      check_output(pending.front().second);
      pending.pop_front();
    }
  } else if (!pending.empty() && pending.front().first == cycle) {
    std::printf("ERROR cycle %llu: missing output slot\n", (unsigned long long)cycle);
    errors++;
    pending.pop_front();
  }
}

uint32_t pick_len() {
  switch (rng() % 8) {
    case 0: cover_len_min++; return 16;
    case 1: return 17;
    case 2: cover_len_max++; return (1u << 20) - 1;
    case 3: return 1023;
    case 4: return 10230;
    case 5: return 20 + uint32_t(rng() % 100);
    default: return 16 + uint32_t(rng() % ((1u << 20) - 16));
  }
}

uint32_t pick_rate() {
  switch (rng() % 6) {
    case 0: return kRateMax;
    case 1: return uint32_t(rng() % 0x1000);
    default: return uint32_t(rng() % (uint64_t(kRateMax) + 1));
  }
}

uint64_t pick_cycles(uint32_t freq) {
  switch (rng() % 4) {
    case 0: return (int32_t(freq) >= 0) ? kCycleTop - 1 - rng() % 4 : rng() % 4;
    case 1: return rng() % 4;
    case 2: return kCycleTop - 1 - rng() % 4;
    default: return rand_bits(40);
  }
}

void start_channel(Channel& ch, int directed_sample) {
  nco_model::Words& w = ch.words;
  w.len = pick_len();
  w.freq = uint32_t(rng());
  w.phase = uint32_t(rng());
  w.cycles = pick_cycles(w.freq);
  w.rate = pick_rate();
  w.chip = uint32_t(rng() % w.len);
  w.frac = uint32_t(rng());
  if (chance(4)) w.chip = w.len - 1 - uint32_t(rng() % 3);
  if (directed_sample >= 1) {
    // Put the crossing on the named sample
    w.rate = 0x20000000u;
    w.chip = w.len - 1;
    w.frac = uint32_t((uint64_t(1) << 32) - uint64_t(directed_sample) * w.rate);
  } else if (directed_sample == 0) {
    w.rate = 0x30000000u;
    w.chip = 0;
    w.frac = uint32_t(rng() % w.rate);
  }
  w.epoch_count = 0;
  w.epoch_at_first = w.chip == 0 && w.frac < w.rate;
  ch.state = WAIT_EPOCH;
  ch.tag = uint32_t(rng());
}

void drive(int channel, const Channel& ch, bool strobe_valid, int strobe_sample) {
  top->in_valid = 1;
  top->in_channel = channel;
  top->in_state = ch.state;
  top->in_strobe_valid = strobe_valid;
  top->in_strobe_sample = strobe_sample;
  top->in_carr_phase = ch.words.phase;
  top->in_carr_freq = ch.words.freq;
  top->in_carr_cycles = ch.words.cycles;
  top->in_code_frac = ch.words.frac;
  top->in_code_chip = ch.words.chip;
  top->in_code_rate = ch.words.rate;
  top->in_epoch_count = ch.words.epoch_count;
  top->in_epoch_at_first = ch.words.epoch_at_first;
  top->in_code_len = ch.words.len;
  top->in_start_phase = ch.tag;
}

void idle() {
  top->in_valid = 0;
  top->in_state = rng() % 5;  // must not matter
  top->in_carr_phase = uint32_t(rng());
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  top = new Vtb_nco;
  int blocks = 6000;
  for (int i = 1; i < argc; i++) {
    if (std::sscanf(argv[i], "+blocks=%d", &blocks) == 1) continue;
  }

  top->rst_n = 0;
  idle();
  for (int i = 0; i < 3; i++) tick();
  top->rst_n = 1;
  tick();

  std::vector<Channel> channels(kChannels);
  for (int c = 0; c < kChannels; c++) {
    start_channel(channels[c], c < 2 ? -1 : (c - 2) % 16);
    if (c == 10) channels[c].state = STOPPED;
    if (c == 11) channels[c].state = ARMED;
  }
  int directed_next = 10;

  for (int blk = 0; blk < blocks; blk++) {
    bool strobe_valid = chance(3);
    int strobe_sample = int(rng() % 16);

    for (int c = 0; c < kChannels; c++) {
      Channel& ch = channels[c];
      bool active = ch.state == WAIT_EPOCH || ch.state == RUNNING || ch.state == STOPPING;
      bool counting = ch.state != WAIT_EPOCH;

      Expect e;
      e.channel = c;
      e.state = ch.state;
      e.active = active;
      e.strobe_valid = strobe_valid;
      e.in = ch.words;
      e.tag = ch.tag;
      e.block = nco_model::run(ch.words, counting, strobe_valid, strobe_sample);

      while (chance(4)) {
        idle();
        tick();
      }
      drive(c, ch, strobe_valid, strobe_sample);
      pending.emplace_back(cycle + kLatency, e);
      tick();

      if (!active) {
        // Stopped and armed channels wake up now and then
        if (chance(20)) start_channel(ch, -1);
        continue;
      }

      const nco_model::Block& b = e.block;
      if (b.epoch_valid) {
        cover_epoch_sample[b.epoch_sample]++;
        if (strobe_valid && strobe_sample == b.epoch_sample) cover_strobe_on_epoch++;
      }
      uint64_t raw = ch.words.cycles;
      if (int32_t(ch.words.freq) >= 0 && b.next.cycles < raw) cover_cycles_wrap_up++;
      if (int32_t(ch.words.freq) < 0 && b.next.cycles > raw) cover_cycles_wrap_down++;

      ch.words = b.next;
      if (ch.state == WAIT_EPOCH && b.epoch_valid) {
        ch.state = RUNNING;
        cover_arm++;
      }

      // Commits and loop updates land at the block boundary
      if (chance(30)) {
        ch.words.rate = pick_rate();
        if (ch.words.epoch_at_first) cover_boundary_after_rate_change++;
      }
      if (ch.words.epoch_at_first && chance(3)) {
        ch.words.rate = pick_rate();
        cover_boundary_after_rate_change++;
      }
      if (chance(30)) ch.words.freq = uint32_t(rng());
      if (ch.state == RUNNING && chance(200)) ch.state = STOPPING;
      if (chance(300)) {
        ch.state = chance(2) ? STOPPED : ARMED;
      } else if (chance(150)) {
        start_channel(ch, directed_next);
        directed_next = (directed_next + 1) % 16;
      }
    }
  }
  idle();
  for (int i = 0; i < kLatency + 2; i++) tick();
  if (!pending.empty()) {
    std::printf("ERROR: %zu slots never came out\n", pending.size());
    errors++;
  }

  std::printf("slots checked %ld, errors %ld\n", checked_slots, errors);
  std::printf("coverage: epoch per sample");
  bool covered = true;
  for (int k = 0; k < 16; k++) {
    std::printf(" %ld", cover_epoch_sample[k]);
    covered = covered && cover_epoch_sample[k] > 0;
  }
  std::printf("\ncoverage: arm %ld, boundary epoch after rate change %ld, strobe on epoch %ld\n",
              cover_arm, cover_boundary_after_rate_change, cover_strobe_on_epoch);
  std::printf("coverage: cycle wrap up %ld down %ld, len 16 %ld, len 2^20-1 %ld, passthrough %ld\n",
              cover_cycles_wrap_up, cover_cycles_wrap_down, cover_len_min, cover_len_max,
              cover_passthrough);
  covered = covered && cover_arm && cover_boundary_after_rate_change && cover_strobe_on_epoch &&
            cover_cycles_wrap_up && cover_cycles_wrap_down && cover_len_min && cover_len_max &&
            cover_passthrough;
  if (!covered) {
    std::printf("FAIL: a corner case was not reached\n");
    errors++;
  }
  top->final();
#if VM_COVERAGE
  csl_coverage_write();
#endif
  delete top;
  std::printf(errors == 0 ? "PASS\n" : "FAIL\n");
  return errors == 0 ? 0 : 1;
}
