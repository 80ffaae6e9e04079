// Unit test of csl_sync against a reference written from doc/sync.rst
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "csl_coverage.h"
#include "Vcsl_sync_unit_tb.h"
#include "verilated.h"

namespace {

constexpr int kChannels = 96;
constexpr int kBins = 20;
constexpr int kEpochSamples = 38400;
constexpr int kFieldInterval = 3;
constexpr int kFieldLoop0 = 5;
constexpr int kFieldSync = 13;

enum Align { kCode = 0, kBit = 1, kSecondary = 2 };

struct Code {
  uint32_t word[4] = {};
  int len = 0;
  bool bit(int index) const { return (word[index >> 5] >> (index & 31)) & 1; }
};

struct Entry {
  bool start = false, apply = false, gap = false;
  int channel = 0, generation = 0;
  bool last = false, first = false, aligned = false;
  int align = kCode;
  uint64_t boundary = 0;
  bool negative_p = false, negative_dp = false;
  Code code;
  int sec_index = 0;
  int cfg = 0, mask = 0;
};

struct Info {
  bool bit = false, sec = false, fail = false, event = false, post = false, post_sec = false;
  int bits() const {
    return (bit << 5) | (sec << 4) | (fail << 3) | (event << 2) | (post << 1) | int(post_sec);
  }
};

struct Post {
  int channel = 0, generation = 0, version = 0;
  uint64_t target = 0;
  bool sec = false;
};

struct Settings {
  int bit_count = 16, bit_margin = 10, sec_errors = 1, sec_hits = 3, timeout = 2000;
};

// Dump-side reference, one channel
struct RefChannel {
  bool trusted = false;
  int generation = 0, cfg = 0, version = 0;
  bool bit_sync = false, sec_sync = false, fail = false, posted = false, post_seen = false;
  int dumps = 0;
  bool sign = false;
  int position = 0, edge = 0;
  int bins[kBins] = {};
  std::vector<bool> signs;  // newest first
  int signs_count = 0, hits = 0, since_hit = 0, code_index = 0;

  // New search, keeping the generation, the setup and the alignment version
  void clear_run() {
    const RefChannel keep = *this;
    *this = RefChannel();
    trusted = true;
    generation = keep.generation;
    cfg = keep.cfg;
    version = keep.version;
  }
};

// floor(log2(floor(n / k))), the hits that a secondary run needs beyond
// SEC_HITS after n sync dumps
int periods_log(int n, int k) {
  int periods = n / k, log = 0;
  while (periods >= 2) {
    periods /= 2;
    log++;
  }
  return log;
}

class Reference {
 public:
  Settings settings;
  RefChannel ch[kChannels];

  Info process(const Entry& e, bool& post, Post& out) {
    Info info;
    post = false;
    RefChannel& c = ch[e.channel];
    if (e.start) {
      c = RefChannel();
      c.trusted = true;
      c.generation = e.generation;
      c.cfg = e.cfg;
      return info;
    }
    const bool matched = c.trusted && c.generation == e.generation;
    if (e.apply) {
      if (matched) {
        if ((e.mask >> kFieldInterval & 1) || (e.mask >> kFieldSync & 1)) {
          c.clear_run();
          c.version ^= 1;
        }
        c.cfg = e.cfg;
      }
      return info;
    }
    if (!matched) return info;

    const bool sync_dump = !e.last && e.align != kCode && !e.aligned;
    bool bit_event = false, sec_event = false, fail_event = false;
    if (sync_dump && e.gap) c.clear_run();
    if (sync_dump) {
      int len = c.cfg & 31;
      if (len == 0 || len > kBins) len = kBins;
      const bool sign = (c.cfg >> 5 & 1) ? e.negative_dp : e.negative_p;
      const int p = c.position;
      const bool searching = !c.bit_sync && !c.sec_sync && !c.fail;
      if (e.align == kBit && searching && c.dumps > 0 && sign != c.sign) {
        c.bins[p] = std::min(255, c.bins[p] + 1);
      }
      c.sign = sign;
      c.position = (p + 1) % len;
      c.dumps = std::min(65535, c.dumps + 1);

      const int k = e.code.len;
      const int rep = (e.sec_index == 0 ? k - 1 : e.sec_index - 1) & 127;
      const bool raw = sign ^ e.code.bit(rep);
      c.signs.insert(c.signs.begin(), raw);
      if (c.signs.size() > 128) c.signs.pop_back();
      c.signs_count = std::min(255, c.signs_count + 1);

      if (e.align == kBit && searching) {
        int top = -1, index = 0, sum = 0;
        for (int b = 0; b < kBins; b++) {
          sum += c.bins[b];
          if (c.bins[b] > top) {
            top = c.bins[b];
            index = b;
          }
        }
        const long lead = long(8 * len + settings.bit_margin) * top;
        if (top >= settings.bit_count && lead >= long(8 + settings.bit_margin) * sum) {
          c.bit_sync = true;
          c.edge = index;
          bit_event = true;
        }
      }

      if (e.align == kSecondary && searching) {
        int mismatches = 0;
        for (int j = 0; j < k && j < int(c.signs.size()); j++) {
          if (c.signs[j] != e.code.bit(k - 1 - j)) mismatches++;
        }
        const int errors = std::min(mismatches, k - mismatches);
        const bool hit = k >= 2 && c.signs_count >= k && errors <= settings.sec_errors;
        const int gap = std::min(255, c.since_hit + 1);
        if (c.hits != 0 && gap < k) {
          c.since_hit = gap;
        } else if (hit) {
          c.hits = std::min(31, c.hits + 1);
          c.since_hit = 0;
          if (c.hits >= settings.sec_hits + periods_log(c.dumps, k)) {
            c.sec_sync = true;
            c.code_index = k - 1;
            sec_event = true;
          }
        } else {
          c.hits = 0;
          c.since_hit = gap;
        }
      }

      if (searching && !bit_event && !sec_event && settings.timeout != 0 &&
          c.dumps >= settings.timeout) {
        c.fail = true;
        fail_event = true;
      }

      if (e.align == kSecondary && c.sec_sync && !sec_event) {
        c.code_index = (c.code_index + 1 >= k) ? 0 : c.code_index + 1;
      }

      if (c.posted) {
        if (c.post_seen) {
          c.posted = false;
          c.post_seen = false;
        } else {
          c.post_seen = true;
        }
      }

      bool at_edge;
      if (e.align == kBit) {
        at_edge = c.bit_sync && (p + 2) % len == c.edge;
      } else {
        at_edge = c.sec_sync && c.code_index + 2 == k;
      }
      if (!c.posted && at_edge) {
        c.posted = true;
        post = true;
        out.channel = e.channel;
        out.generation = e.generation;
        out.version = c.version;
        out.target = (e.boundary >> 4) + 128;
        out.sec = e.align == kSecondary;
      }
    }
    info.bit = c.bit_sync;
    info.sec = c.sec_sync;
    info.fail = c.fail;
    info.event = bit_event || sec_event || fail_event;
    info.post = post;
    info.post_sec = post && e.align == kSecondary;
    return info;
  }
};

// A channel's signal and the tracking side as the dump side sees them
struct Signal {
  bool active = false;
  int generation = 0;
  int align = kCode;
  int interval = 1;
  int cfg = 0;
  int bit_len = 20;
  bool use_data = false;
  bool noise = false;
  double error_rate = 0.0;
  int bit_phase = 0;
  Code code;
  int code_phase = 0;
  int sec_init = 0;
  bool data_symbols = false;
  uint64_t seed = 0;
  int epoch = 0;
  uint64_t base = 0;
  int aligned_from = -1;
  int restart_epoch = -1;
  int next_dump = 0;
  bool check_edge = true;
  bool weak = false;
  bool gap = false;
  bool searching = false;
  int search_from = 0;
};

// Secondary index of the replica in epoch n, restarted at 0 by an alignment
int replica_index(const Signal& s, int n) {
  const int k = s.code.len;
  if (s.restart_epoch >= 0 && n >= s.restart_epoch) return (n - s.restart_epoch) % k;
  return (n + s.sec_init) % k;
}

uint64_t mix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return x;
}

// NH10, NH20 and a 25-chip code, bit i is chip i
const char* kNh10 = "0000110101";
const char* kNh20 = "00000100110101001110";
const char* kCs25 = "0011100000001010110110010";

Code make_code(const char* chips) {
  Code code;
  code.len = 0;
  for (const char* c = chips; *c; c++, code.len++) {
    if (*c == '1') code.word[code.len >> 5] |= 1u << (code.len & 31);
  }
  return code;
}

// Prompt sign error rate of a 1 ms sum at a C/N0 in dB-Hz, Q(sqrt(2 C/N0 T))
double sign_error(double cn0_dbhz) {
  return 0.5 * std::erfc(std::sqrt(std::pow(10.0, cn0_dbhz / 10.0) * 1e-3));
}

constexpr double kWeakCn0 = 30.0;
constexpr int kNoiseChannels = 32;

// Random traffic with loose settings, the specified cases at the reset
// settings, or noise alone at the longest time-out on a bit or an NH10 search
enum Mode { kRandom, kSpec, kNoise, kNoiseSecondary };

class Test {
 public:
  Test(uint32_t seed, Mode mode) : rng_(seed), mode_(mode) {
    dut_ = std::make_unique<Vcsl_sync_unit_tb>();
  }

  ~Test() { csl_coverage_write(); }

  int run(int rounds);

 private:
  std::mt19937 rng_;
  Mode mode_;
  std::unique_ptr<Vcsl_sync_unit_tb> dut_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  Reference ref_;
  Signal sig_[kChannels];
  std::deque<Entry> in_;
  std::deque<std::pair<Entry, Info>> expect_;
  std::deque<Post> posts_;

  // The pending update file's alignment entry of each channel, as the
  // testbench expects it
  struct FileEntry {
    bool pending = false;
    int entry_version = 0, version = 0;
  };
  FileEntry file_[kChannels];
  std::vector<int> posted_now_;
  std::vector<int> commit_after_post_;
  std::vector<std::pair<int, int>> applies_late_;
  bool hold_input_ = false;
  long slot_reads_ = 0, slot_merged_ = 0, stale_dropped_ = 0, kept_over_commit_ = 0;
  long events_expected_ = 0, events_seen_ = 0;
  long declared_bit_ = 0, declared_sec_ = 0, failed_ = 0, aligned_edges_ = 0;
  long restarts_ = 0, mismatched_ = 0, applies_ = 0, research_ = 0, noise_declared_ = 0;
  long dropped_posts_ = 0;
  long sync_commits_ = 0, finished_searches_ = 0, weak_declared_ = 0, weak_epochs_ = 0;
  long weak_sec_declared_ = 0, weak_sec_epochs_ = 0;
  long short_bits_ = 0, gaps_ = 0, gap_restarts_ = 0;
  int longest_burst_ = 0, largest_burst_ = 0;

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

  void fail(const std::string& text) {
    if (errors_ < 30) std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle_, text.c_str());
    errors_++;
  }

  void tick();
  void drive();
  void window(bool write, int addr, uint32_t wdata, uint32_t& rdata);
  void start(int channel);
  void choose_random(Signal& s, int channel);
  void choose_spec(Signal& s, int channel);
  void commit(int channel);
  void push(const Entry& e);
  void epoch(int channel);
  void check_searches();
  void start_pulse(int channel);
  void slot_read(int channel, bool apply, int mask);
};

void Test::tick() {
  Vcsl_sync_unit_tb& d = *dut_;
  // Sample outputs before the edge
  if (d.out_valid && d.out_ready) {
    if (expect_.empty()) {
      fail("entry out with none expected");
    } else {
      const Entry& e = expect_.front().first;
      const Info& want = expect_.front().second;
      if (int(d.out_channel) != e.channel || uint64_t(d.out_boundary) != e.boundary ||
          bool(d.out_marker) != (e.start || e.apply)) {
        fail("entry order: channel " + std::to_string(int(d.out_channel)) + " expected " +
             std::to_string(e.channel));
      } else if (int(d.out_info) != want.bits()) {
        char text[160];
        std::snprintf(text, sizeof(text), "info of channel %d boundary %llu: got %02x want %02x",
                      e.channel, (unsigned long long)e.boundary, int(d.out_info), want.bits());
        fail(text);
      }
      expect_.pop_front();
    }
  }
  if (d.post_valid) {
    if (posts_.empty()) {
      fail("post with none expected");
    } else {
      const Post& p = posts_.front();
      if (int(d.post_channel) != p.channel || uint64_t(d.post_target) != p.target ||
          int(d.post_generation) != p.generation || bool(d.post_sec_valid) != p.sec ||
          int(d.post_align_version) != p.version ||
          d.post_sec_index != 0) {
        fail("post of channel " + std::to_string(int(d.post_channel)) + " differs");
      }
      file_[p.channel].pending = true;
      file_[p.channel].entry_version = p.version;
      posts_.pop_front();
    }
  }
  if (d.event_pulse) events_seen_++;
  const bool took = d.in_valid && d.in_ready;
  d.clk = 1;
  d.eval();
  d.clk = 0;
  d.eval();
  cycle_++;
  if (took) in_.pop_front();
}

void Test::drive() {
  Vcsl_sync_unit_tb& d = *dut_;
  d.in_valid = !in_.empty() && !hold_input_;
  if (!in_.empty()) {
    const Entry& e = in_.front();
    d.in_start_marker = e.start;
    d.in_apply_marker = e.apply;
    d.in_gap = e.gap;
    d.in_channel = e.channel;
    d.in_generation = e.generation;
    d.in_last = e.last;
    d.in_first = e.first;
    d.in_aligned = e.aligned;
    d.in_align = e.align;
    d.in_boundary = e.boundary;
    d.in_negative_p = e.negative_p;
    d.in_negative_dp = e.negative_dp;
    for (int w = 0; w < 4; w++) d.in_sec_code[w] = e.code.word[w];
    d.in_sec_len = e.code.len;
    d.in_sec_index = e.sec_index;
    d.in_marker_cfg = e.cfg;
    d.in_marker_mask = e.mask;
  }
  d.out_ready = chance(0.9);
  d.eval();
}

void Test::window(bool write, int addr, uint32_t wdata, uint32_t& rdata) {
  Vcsl_sync_unit_tb& d = *dut_;
  d.win_valid = 1;
  d.win_write = write;
  d.win_addr = addr;
  d.win_wdata = wdata;
  drive();
  tick();
  d.win_valid = 0;
  drive();
  if (!d.win_done) fail("window request not answered in the next cycle");
  rdata = d.win_rdata;
  tick();
}

void Test::push(const Entry& e) {
  bool post = false;
  Post p;
  const Info info = ref_.process(e, post, p);
  in_.push_back(e);
  expect_.push_back({e, info});
  if (post) posts_.push_back(p);
  if (info.event) events_expected_++;
}

void Test::start(int channel) {
  Signal& s = sig_[channel];
  const int generation = (s.generation + 1) & 3;
  const uint64_t base = s.base + uint64_t(s.epoch + 40) * kEpochSamples;
  s = Signal();
  s.active = true;
  s.generation = generation;
  s.base = base + uint64_t(uniform(0, 2399)) * 16;
  s.seed = (uint64_t(channel) << 32) ^ rng_();
  if (mode_ == kRandom) {
    choose_random(s, channel);
  } else {
    choose_spec(s, channel);
  }
  s.searching = s.align != kCode;
  s.search_from = 0;
  s.bit_phase = uniform(0, s.bit_len - 1);
  s.code_phase = s.code.len ? uniform(0, s.code.len - 1) : 0;
  s.sec_init = s.code.len ? uniform(0, s.code.len - 1) : 0;
  Entry e;
  e.start = true;
  e.channel = channel;
  e.generation = s.generation;
  e.boundary = s.base - uint64_t(uniform(1, 100)) * 16;
  e.cfg = s.cfg;
  push(e);
  start_pulse(channel);
}

// A start clears the channel's alignment entry and version on the tracking side
void Test::start_pulse(int channel) {
  Vcsl_sync_unit_tb& d = *dut_;
  hold_input_ = true;
  d.start_valid = 1;
  d.start_channel = channel;
  drive();
  tick();
  d.start_valid = 0;
  hold_input_ = false;
  file_[channel] = FileEntry();
}

// One slot read of the update file, with a commit applied in it or not, and
// stage 1's clear of an entry that is due. Only run while no post is on its way.
void Test::slot_read(int channel, bool apply, int mask) {
  Vcsl_sync_unit_tb& d = *dut_;
  FileEntry& f = file_[channel];
  const bool restart = apply && (mask & ((1 << kFieldInterval) | (1 << kFieldSync)));
  const int version = f.version ^ int(restart);
  const bool expect = f.pending && f.entry_version == version;
  hold_input_ = true;
  d.slot_valid = 1;
  d.slot_channel = channel;
  d.slot_apply = apply;
  d.slot_mask = mask;
  drive();
  if (bool(d.slot_align_valid) != expect) {
    fail("slot read of channel " + std::to_string(channel) + ": entry " +
         (expect ? "missing" : "not discarded"));
  }
  if (f.pending && !expect) stale_dropped_++;
  if (expect && apply && !restart) kept_over_commit_++;
  slot_reads_++;
  tick();

  d.slot_valid = 0;
  d.slot_apply = 0;
  d.slot_mask = 0;
  d.slot_clear = expect;
  d.slot_clear_channel = channel;
  drive();
  if (expect && int(d.slot_align_version) != f.entry_version) {
    fail("slot read of channel " + std::to_string(channel) + ": entry version");
  }
  tick();
  d.slot_clear = 0;
  hold_input_ = false;
  if (expect) slot_merged_++;
  f.pending = false;
  f.version = version;
}

void Test::choose_random(Signal& s, int channel) {
  const int kind = channel % 8;
  if (kind <= 1) {
    s.align = kBit;
    s.bit_len = 20;
    s.interval = 20;
    s.cfg = chance(0.5) ? 0 : 20;
    s.error_rate = 0.005;
  } else if (kind == 2 && chance(0.25)) {
    s.align = kBit;
    s.bit_len = 1;
    s.interval = uniform(1, 4);
    s.cfg = 1;
    s.error_rate = 0.03;
  } else if (kind == 2) {
    s.align = kBit;
    s.bit_len = 10;
    s.interval = 5;
    s.cfg = 10;
    s.error_rate = 0.03;
  } else if (kind == 3) {
    s.align = kSecondary;
    s.code = make_code(kNh20);
    s.interval = 20;
    s.cfg = 0;
    s.error_rate = 0.005;
  } else if (kind == 4) {
    s.align = kSecondary;
    s.code = make_code(kNh10);
    s.interval = 10;
    s.use_data = true;
    s.cfg = 1 << 5;
    s.data_symbols = true;
    s.error_rate = 0.005;
  } else if (kind == 5) {
    s.align = chance(0.5) ? kBit : kSecondary;
    s.code = make_code(kCs25);
    s.interval = 4;
    s.noise = true;
    s.check_edge = false;
  } else if (kind == 6) {
    s.align = kSecondary;
    s.code = make_code(kCs25);
    s.interval = 5;
    s.cfg = 0;
    s.error_rate = 0.0;
  } else {
    s.align = kCode;
    s.interval = 1 + uniform(0, 3);
  }
}

// Weak C/A at 30 dB-Hz, a bit length of 1, noise, and NH10 on the pilot or
// the data at 30 dB-Hz
void Test::choose_spec(Signal& s, int channel) {
  s.align = kBit;
  s.interval = 20;
  if (mode_ == kNoiseSecondary) {
    s.align = kSecondary;
    s.code = make_code(kNh10);
    s.interval = 10;
    s.noise = true;
    s.check_edge = false;
  } else if (channel >= 48) {
    s.align = kSecondary;
    s.code = make_code(kNh10);
    s.interval = 10;
    s.weak = true;
    s.error_rate = sign_error(kWeakCn0);
    if (channel >= 56) {
      s.use_data = true;
      s.cfg = 1 << 5;
      s.data_symbols = true;
    }
  } else if (mode_ == kNoise || channel >= 40) {
    s.noise = true;
    s.check_edge = false;
  } else if (channel >= 32) {
    s.bit_len = 1;
    s.interval = uniform(1, 4);
    s.cfg = 1;
    s.error_rate = sign_error(kWeakCn0);
  } else {
    s.weak = true;
    s.error_rate = sign_error(kWeakCn0);
  }
}

// A commit that names ST_INTERVAL or ST_SYNC restarts the search, and the
// tracking side returns the channel to 1-epoch intervals from the next epoch
void Test::commit(int channel) {
  Signal& s = sig_[channel];
  Entry e;
  e.apply = true;
  e.channel = channel;
  e.generation = s.generation;
  e.boundary = s.base + uint64_t(s.epoch) * kEpochSamples + 16;
  e.cfg = s.cfg;
  const int pick = uniform(0, 3);
  const int masks[4] = {1 << kFieldLoop0, 1 << kFieldInterval, 1 << kFieldSync,
                        (1 << kFieldSync) | (1 << kFieldLoop0)};
  e.mask = masks[pick];
  if (pick != 0) {
    s.aligned_from = -1;
    s.searching = s.align != kCode;
    s.search_from = s.epoch;
    research_++;
    if (pick >= 2) sync_commits_++;
  }
  push(e);
  applies_++;

  // The apply reaches the update file before or after the posts of this round
  if (chance(0.5)) {
    slot_read(channel, true, e.mask);
  } else {
    applies_late_.push_back({channel, e.mask});
  }
}

// Every search that was started or restarted has ended by its time-out
void Test::check_searches() {
  for (int c = 0; c < kChannels; c++) {
    const Signal& s = sig_[c];
    if (s.active && s.searching && s.epoch - s.search_from > ref_.settings.timeout + 1) {
      fail("search of channel " + std::to_string(c) + " from epoch " +
           std::to_string(s.search_from) + " never ended");
    }
  }
}

void Test::epoch(int channel) {
  Signal& s = sig_[channel];
  const int n = s.epoch++;
  const bool aligned = s.aligned_from >= 0 && n >= s.aligned_from;
  if (aligned && n < s.next_dump) return;
  if (aligned) s.next_dump = n + s.interval;

  // Received sign of epoch n: data or secondary bit, the replica's secondary
  // bit, and a few errors
  bool value;
  if (s.noise) {
    value = mix(s.seed + n) & 1;
  } else if (s.align == kSecondary) {
    const int k = s.code.len;
    const int index = (n + s.code_phase) % k;
    value = s.code.bit(index);
    if (s.data_symbols) value ^= mix(s.seed + (n + s.code_phase) / k) & 1;
    value ^= s.code.bit(replica_index(s, n));
  } else {
    value = mix(s.seed + (n + s.bit_phase) / s.bit_len) & 1;
  }
  if (chance(s.error_rate)) value = !value;

  Entry e;
  e.channel = channel;
  e.generation = s.generation;
  e.first = n == 0;
  e.aligned = aligned;
  e.align = s.align;
  e.boundary = s.base + uint64_t(n + 1) * kEpochSamples;
  e.negative_p = s.use_data ? (rng_() & 1) : value;
  e.negative_dp = s.use_data ? value : (rng_() & 1);
  e.code = s.code;
  e.sec_index = s.code.len ? replica_index(s, n + 1) : 0;

  // Now and then a dump lost at a full queue, and the next one marked
  e.gap = s.gap;
  s.gap = false;
  if (mode_ == kRandom && chance(0.0005)) {
    s.gap = true;
    gaps_++;
    return;
  }
  if (e.gap && !e.aligned && s.align != kCode) {
    gap_restarts_++;
    s.searching = true;
    s.search_from = n;
  }

  // Now and then a dump of an older run, which must change nothing
  if (chance(0.002)) {
    Entry stale = e;
    stale.generation = (s.generation + 3) & 3;
    push(stale);
    mismatched_++;
  }

  struct {
    bool bit_sync, sec_sync, fail;
  } before = {ref_.ch[channel].bit_sync, ref_.ch[channel].sec_sync, ref_.ch[channel].fail};
  const long posts_before = long(posts_.size());
  push(e);
  const RefChannel& after = ref_.ch[channel];
  if (after.bit_sync && !before.bit_sync) declared_bit_++;
  if (after.sec_sync && !before.sec_sync) declared_sec_++;
  if (s.noise && ((after.bit_sync && !before.bit_sync) || (after.sec_sync && !before.sec_sync))) {
    noise_declared_++;
  }
  if (after.fail && !before.fail) failed_++;
  const bool found = (after.bit_sync && !before.bit_sync) || (after.sec_sync && !before.sec_sync);
  if (s.searching && (found || (after.fail && !before.fail))) {
    s.searching = false;
    finished_searches_++;
    if (s.weak && found && s.align == kSecondary) {
      weak_sec_declared_++;
      weak_sec_epochs_ += n + 1 - s.search_from;
    } else if (s.weak && found) {
      weak_declared_++;
      weak_epochs_ += n + 1 - s.search_from;
    }
    if (s.bit_len == 1 && found) short_bits_++;
  }

  // The tracking side aligns from the epoch after next, unless the entry is
  // dropped, in which case the dump side must post again
  if (long(posts_.size()) > posts_before && chance(0.15)) {
    dropped_posts_++;
  } else if (long(posts_.size()) > posts_before) {
    posted_now_.push_back(channel);
    if (mode_ == kRandom && chance(0.2)) commit_after_post_.push_back(channel);
    const int edge = n + 2;
    s.aligned_from = edge;
    s.next_dump = edge + s.interval - 1;
    if (s.align == kSecondary) s.restart_epoch = edge;
    if (s.check_edge) {
      const bool on_edge = s.align == kBit ? (edge + s.bit_phase) % s.bit_len == 0
                                           : (edge + s.code_phase) % s.code.len == 0;
      if (!on_edge) fail("channel " + std::to_string(channel) + " aligned off its edge");
      aligned_edges_++;
    }
  }
}

int Test::run(int rounds) {
  Vcsl_sync_unit_tb& d = *dut_;
  d.clk = 0;
  d.rst_n = 0;
  d.win_valid = 0;
  drive();
  for (int i = 0; i < 4; i++) tick();
  d.rst_n = 1;
  drive();
  tick();

  // Reset values, then the test's settings
  const uint32_t resets[4] = {0x00000A10, 0x00000301, 0x000007D0, 0};
  for (int r = 0; r < 4; r++) {
    uint32_t value = 0;
    window(false, 4 * r, 0, value);
    if (value != resets[r]) fail("register " + std::to_string(4 * r) + " reset value");
  }
  uint32_t value = 0;
  int channels = 64;
  if (mode_ == kRandom) {
    ref_.settings.bit_count = 8;
    ref_.settings.bit_margin = 5;
    ref_.settings.sec_errors = 1;
    ref_.settings.sec_hits = 2;
    ref_.settings.timeout = 700;
    window(true, 0x0, 0x0508, value);
    window(true, 0x4, 0x0201, value);
    window(true, 0x8, 700, value);
    window(false, 0x4, 0, value);
    if (value != 0x0201) fail("SYNC_SEC read back");
  } else if (mode_ == kSpec) {
    channels = 64;
  } else {
    channels = kNoiseChannels;
    ref_.settings.timeout = 65535;
    window(true, 0x8, 65535, value);
  }

  for (int c = 0; c < channels; c++) start(c);
  for (int round = 0; round < rounds; round++) {
    // Second half: the lead binds instead of the count. The pipeline is
    // empty between rounds, so the write reaches no entry in flight.
    if (mode_ == kRandom && round == rounds / 2) {
      ref_.settings.bit_count = 6;
      ref_.settings.bit_margin = 12;
      window(true, 0x0, 0x0C06, value);
      for (int c = 0; c < 64; c++) start(c);
    }
    // One epoch of every channel, as a burst from one block
    for (int c = 0; c < kChannels; c++) {
      if (!sig_[c].active) continue;
      epoch(c);
    }
    // Restarts on another phase, and commits
    if (mode_ == kRandom && round % 300 == 150) {
      const int c = uniform(0, 63);
      start(c);
      restarts_++;
    }
    if (mode_ == kRandom && round % 100 == 50) commit(uniform(0, 63));
    // Commits right after a post, which a restarting one must make stale
    for (int c : commit_after_post_) commit(c);
    commit_after_post_.clear();
    int cycles = 0;
    largest_burst_ = std::max(largest_burst_, int(in_.size()));
    while (!in_.empty()) {
      drive();
      tick();
      cycles++;
      if (cycles > 20000) {
        fail("dump side stalled");
        return 1;
      }
    }
    longest_burst_ = std::max(longest_burst_, cycles);
    for (int i = 0; i < 8; i++) {
      drive();
      tick();
    }

    // Late applies, then the target slots of this round's posts
    for (const auto& apply : applies_late_) slot_read(apply.first, true, apply.second);
    applies_late_.clear();
    for (int c : posted_now_) slot_read(c, false, 0);
    posted_now_.clear();
  }
  for (int i = 0; i < 200 && !expect_.empty(); i++) {
    d.out_ready = 1;
    drive();
    d.out_ready = 1;
    d.eval();
    tick();
  }
  if (!expect_.empty()) fail(std::to_string(expect_.size()) + " entries never came out");
  if (!posts_.empty()) fail(std::to_string(posts_.size()) + " posts never came");
  if (events_seen_ != events_expected_) {
    fail("events " + std::to_string(events_seen_) + " expected " + std::to_string(events_expected_));
  }
  uint32_t counts = 0;
  window(false, 0xC, 0, counts);
  if (int(counts & 0xFF) != int(declared_bit_ & 0xFF) ||
      int((counts >> 8) & 0xFF) != int(declared_sec_ & 0xFF) ||
      int((counts >> 16) & 0xFF) != int(failed_ & 0xFF)) {
    fail("SYNC_COUNT differs");
  }

  std::printf("cover\n");
  std::printf("  bit_sync_declared      %ld\n", declared_bit_);
  std::printf("  sec_sync_declared      %ld\n", declared_sec_);
  std::printf("  sync_failed            %ld\n", failed_);
  std::printf("  aligned_on_edge        %ld\n", aligned_edges_);
  std::printf("  restarts               %ld\n", restarts_);
  std::printf("  stale_generation_dumps %ld\n", mismatched_);
  std::printf("  apply_markers          %ld\n", applies_);
  std::printf("  interval_commits       %ld\n", research_);
  std::printf("  declared_on_noise      %ld\n", noise_declared_);
  std::printf("  dropped_posts          %ld\n", dropped_posts_);
  std::printf("  sync_commits           %ld\n", sync_commits_);
  std::printf("  finished_searches      %ld\n", finished_searches_);
  std::printf("  bit_len_1_declared     %ld\n", short_bits_);
  std::printf("  dropped_dumps          %ld\n", gaps_);
  std::printf("  slot_reads             %ld\n", slot_reads_);
  std::printf("  entries_merged         %ld\n", slot_merged_);
  std::printf("  stale_entries_dropped  %ld\n", stale_dropped_);
  std::printf("  kept_over_commit       %ld\n", kept_over_commit_);
  std::printf("  gap_restarts           %ld\n", gap_restarts_);
  std::printf("  largest_burst_entries  %d\n", largest_burst_);
  std::printf("  longest_burst_cycles   %d\n", longest_burst_);
  check_searches();
  if (mode_ == kRandom && (declared_bit_ == 0 || declared_sec_ == 0 || failed_ == 0 ||
                           aligned_edges_ == 0 || dropped_posts_ == 0 || sync_commits_ == 0 ||
                           short_bits_ == 0 || gap_restarts_ == 0 || stale_dropped_ == 0 ||
                           kept_over_commit_ == 0)) {
    fail("a sync outcome was never reached");
  }
  if (mode_ != kRandom && noise_declared_ != 0) {
    fail(std::to_string(noise_declared_) + " declarations on noise");
  }
  if ((mode_ == kNoise || mode_ == kNoiseSecondary) && failed_ != kNoiseChannels) {
    fail(std::to_string(failed_) + " of the noise searches failed at the time-out");
  }
  if (mode_ == kSpec) {
    std::printf("  weak_declared          %ld of 32, mean %.0f epochs\n", weak_declared_,
                weak_declared_ ? double(weak_epochs_) / weak_declared_ : 0.0);
    if (weak_declared_ != 32) fail("a channel at 30 dB-Hz missed bit sync within the time-out");
    std::printf("  weak_sec_declared      %ld of 16, mean %.0f epochs\n", weak_sec_declared_,
                weak_sec_declared_ ? double(weak_sec_epochs_) / weak_sec_declared_ : 0.0);
    if (weak_sec_declared_ != 16) {
      fail("an NH10 channel at 30 dB-Hz missed secondary sync within the time-out");
    }
    if (short_bits_ != 8) fail("a channel with a bit length of 1 missed bit sync");
  }
  if (errors_) {
    std::printf("FAILED with %d errors\n", errors_);
    return 1;
  }
  std::printf("PASSED after %llu cycles\n", (unsigned long long)cycle_);
  return 0;
}

}  // namespace

// Model study of the bit-sync rule at the reset settings, run on the test's
// reference with no design. Noise runs to the longest time-out, so it gets a
// tenth of the searches.
int study(int runs, uint32_t seed) {
  struct Case {
    const char* name;
    double error;
    int timeout;
    int runs;
  };
  const Case cases[] = {{"noise", 0.5, 65535, runs / 10},
                        {"30 dB-Hz", sign_error(30.0), 2000, runs},
                        {"35 dB-Hz", sign_error(35.0), 2000, runs}};
  std::mt19937 rng(seed);
  std::uniform_real_distribution<double> uniform(0, 1);
  std::printf("study of the bit-sync rule, L = 20, reset settings\n");
  std::printf("  %-9s %8s %8s %8s %8s %12s %12s\n", "case", "sign err", "searches", "declared",
              "wrong", "mean epochs", "99% epochs");
  for (const Case& c : cases) {
    long declared = 0, wrong = 0;
    std::vector<int> epochs;
    for (int r = 0; r < c.runs; r++) {
      Reference ref;
      ref.settings.timeout = c.timeout;
      bool post = false;
      Post out;
      Entry start;
      start.start = true;
      ref.process(start, post, out);
      const int phase = int(rng() % kBins);
      const int edge = (kBins - phase) % kBins;
      const uint64_t bits = (uint64_t(rng()) << 32) | rng();
      for (int n = 0; n < c.timeout; n++) {
        Entry e;
        e.align = kBit;
        e.boundary = uint64_t(n + 1) * kEpochSamples;
        if (c.error >= 0.5) {
          e.negative_p = (rng() & 1) != 0;
        } else {
          e.negative_p = ((mix(bits + (n + phase) / kBins) & 1) != 0) ^ (uniform(rng) < c.error);
        }
        const Info info = ref.process(e, post, out);
        if (!info.event) continue;
        if (info.bit) {
          declared++;
          if (c.error >= 0.5 || ref.ch[0].edge != edge) {
            wrong++;
          } else {
            epochs.push_back(n + 1);
          }
        }
        break;
      }
    }
    std::sort(epochs.begin(), epochs.end());
    double mean = 0;
    for (int value : epochs) mean += value;
    if (!epochs.empty()) mean /= double(epochs.size());
    const int high = epochs.empty() ? 0 : epochs[epochs.size() * 99 / 100];
    std::printf("  %-9s %8.4f %8d %8ld %8ld %12.0f %12d\n", c.name, c.error, c.runs, declared,
                wrong, mean, high);
  }
  return 0;
}

// Chance that a secondary search on noise declares within a time-out, with
// windows taken as independent: a run of h hits ending at dump n has about
// p^h (1 - p), summed over every dump that can end one
double noise_estimate(int k, int errors, int hits, int timeout, bool rising) {
  double p = 0;
  for (int d = 0; d <= k; d++) {
    if (std::min(d, k - d) <= errors) {
      p += std::exp(std::lgamma(k + 1.0) - std::lgamma(d + 1.0) - std::lgamma(k - d + 1.0) -
                    k * std::log(2.0));
    }
  }
  double sum = 0;
  for (int n = k; n <= timeout; n++) {
    const int need = hits + (rising ? periods_log(n, k) : 0);
    if (n >= need * k) sum += std::pow(p, need) * (1 - p);
  }
  return 1 - std::exp(-sum);
}

// Model study of the secondary-sync rule on the test's reference, SEC_HITS 3
int secondary_study(int runs, uint32_t seed) {
  struct Case {
    const char* name;
    const char* chips;
    bool data;
    int errors;
    double error;
    int timeout;
    int runs;
  };
  const Case cases[] = {{"NH10 noise", kNh10, false, 1, 0.5, 65535, runs / 10},
                        {"NH10 30 dB-Hz", kNh10, false, 1, sign_error(30.0), 2000, runs},
                        {"NH10 data 30", kNh10, true, 1, sign_error(30.0), 2000, runs},
                        {"NH20 30 dB-Hz", kNh20, false, 3, sign_error(30.0), 2000, runs},
                        {"NH20 35 dB-Hz", kNh20, false, 1, sign_error(35.0), 2000, runs},
                        {"CS25 35 dB-Hz", kCs25, false, 1, sign_error(35.0), 2000, runs},
                        {"NH20 30 dB-Hz", kNh20, false, 1, sign_error(30.0), 2000, runs}};
  std::mt19937 rng(seed);
  std::uniform_real_distribution<double> uniform(0, 1);
  std::printf("study of the secondary-sync rule, SEC_HITS 3\n");
  std::printf("  %-14s %6s %8s %8s %8s %8s %12s %12s\n", "case", "errors", "sign err",
              "searches", "declared", "wrong", "mean epochs", "99% epochs");
  for (const Case& c : cases) {
    const Code code = make_code(c.chips);
    const int k = code.len;
    long declared = 0, wrong = 0;
    std::vector<int> epochs;
    for (int r = 0; r < c.runs; r++) {
      Reference ref;
      ref.settings.timeout = c.timeout;
      ref.settings.sec_errors = c.errors;
      bool post = false;
      Post out;
      Entry start;
      start.start = true;
      start.cfg = c.data ? 1 << 5 : 0;
      ref.process(start, post, out);
      const int phase = int(rng() % k);
      const int init = int(rng() % k);
      const uint64_t bits = (uint64_t(rng()) << 32) | rng();
      for (int n = 0; n < c.timeout; n++) {
        Entry e;
        e.align = kSecondary;
        e.code = code;
        e.boundary = uint64_t(n + 1) * kEpochSamples;
        e.sec_index = (n + 1 + init) % k;
        bool value;
        if (c.error >= 0.5) {
          value = (rng() & 1) != 0;
        } else {
          value = code.bit((n + phase) % k) ^ code.bit((n + init) % k) ^ (uniform(rng) < c.error);
          if (c.data) value ^= (mix(bits + (n + phase) / k) & 1) != 0;
        }
        e.negative_p = c.data ? false : value;
        e.negative_dp = c.data ? value : false;
        const Info info = ref.process(e, post, out);
        if (!info.event) continue;
        if (info.sec) {
          declared++;
          if (c.error >= 0.5 || (n + phase) % k != k - 1) {
            wrong++;
          } else {
            epochs.push_back(n + 1);
          }
        }
        break;
      }
    }
    std::sort(epochs.begin(), epochs.end());
    double mean = 0;
    for (int value : epochs) mean += value;
    if (!epochs.empty()) mean /= double(epochs.size());
    const int high = epochs.empty() ? 0 : epochs[epochs.size() * 99 / 100];
    std::printf("  %-14s %6d %8.4f %8d %8ld %8ld %12.0f %12d\n", c.name, c.errors, c.error, c.runs,
                declared, wrong, mean, high);
  }

  std::printf("estimated chance of a declaration on noise, SEC_HITS 3\n");
  std::printf("  %-5s %6s %14s %14s %14s %14s\n", "code", "errors", "fixed 2,000",
              "fixed 65,535", "rising 2,000", "rising 65,535");
  const struct {
    const char* name;
    int k, errors;
  } codes[] = {{"NH10", 10, 1}, {"NH10", 10, 2}, {"NH20", 20, 1}, {"NH20", 20, 2},
               {"NH20", 20, 3}, {"CS25", 25, 1}, {"CS25", 25, 3}, {"NH10", 10, 3}};
  for (const auto& code : codes) {
    std::printf("  %-5s %6d %14.2g %14.2g %14.2g %14.2g\n", code.name, code.errors,
                noise_estimate(code.k, code.errors, 3, 2000, false),
                noise_estimate(code.k, code.errors, 3, 65535, false),
                noise_estimate(code.k, code.errors, 3, 2000, true),
                noise_estimate(code.k, code.errors, 3, 65535, true));
  }
  return 0;
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  int rounds = 1500;
  bool noise = false;
  bool secondary = false;
  int study_runs = 0;
  int secondary_runs = 0;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = uint32_t(std::stoul(arg.substr(6)));
    if (arg.rfind("+rounds=", 0) == 0) rounds = std::stoi(arg.substr(8));
    if (arg == "+noise") noise = true;
    if (arg == "+secondary") secondary = true;
    if (arg.rfind("+study=", 0) == 0) study_runs = std::stoi(arg.substr(7));
    if (arg.rfind("+secondary_study=", 0) == 0) secondary_runs = std::stoi(arg.substr(17));
  }
  if (study_runs > 0) return study(study_runs, seed);
  if (secondary_runs > 0) return secondary_study(secondary_runs, seed);
  if (noise) {
    std::printf("noise at the longest time-out, %s search, seed %u\n",
                secondary ? "NH10" : "bit", seed);
    return Test(seed, secondary ? kNoiseSecondary : kNoise).run(65536 + 4);
  }
  std::printf("random traffic, seed %u\n", seed);
  int status = Test(seed, kRandom).run(rounds);
  std::printf("cases at the reset settings, seed %u\n", seed);
  status |= Test(seed, kSpec).run(2004);
  return status;
}
