// Unit test of the correlator slice, dump queue and measurement buffer
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "csl_coverage.h"
#include "Vcsl_corr_unit_tb.h"
#include "verilated.h"

namespace {

constexpr int kChannels = 96;
constexpr int kSamples = 16;
constexpr int kCorrelators = 6;
constexpr int kTaps = 8;
constexpr int kFields = 15;
constexpr int kFieldCarrFreq = 0;
constexpr int kFieldInterval = 3;
constexpr int kFieldInputMode = 4;
constexpr int kFieldShape = 14;
constexpr int kEarly = 1;
constexpr int kPrompt = 2;
// With FIRST = -8 and STEP = 4 tap 2 sits at 0 and tap 4 at +8, the early
// offset d1 of these channels, so those taps take P's and E's replica
constexpr int kMirrorFirst = -8;
constexpr int kMirrorStep = 4;
constexpr int kTapAtPrompt = 2;
constexpr int kTapAtEarly = 4;
constexpr int kLatency = 9;
constexpr size_t kQueuePlaces = 96;
constexpr int kAccBits = 24;
constexpr int32_t kAccMax = (1 << (kAccBits - 1)) - 1;
constexpr int32_t kAccMin = -(1 << (kAccBits - 1));

enum State { STOPPED = 0, ARMED = 1, WAIT_EPOCH = 2, RUNNING = 3, STOPPING = 4 };

// Bit access on the simulator's wide words
template <std::size_t N>
void set_bits(VlWide<N>& word, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1) {
      word[bit / 32] |= mask;
    } else {
      word[bit / 32] &= ~mask;
    }
  }
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& word, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; b++) {
    int bit = lsb + b;
    value |= uint64_t((word[bit / 32] >> (bit % 32)) & 1) << b;
  }
  return value;
}

int32_t sign_extend(uint64_t value, int width) {
  uint64_t sign = 1ull << (width - 1);
  return int32_t(int64_t((value ^ sign)) - int64_t(sign));
}

// Carrier table from its definition
int table_cos[32];
int table_sin[32];

void build_table() {
  const double pi = std::acos(-1.0);
  for (int i = 0; i < 32; i++) {
    double angle = 2.0 * pi * (i + 0.5) / 32.0;
    table_cos[i] = int(std::lround(7.0 * std::cos(angle)));
    table_sin[i] = int(std::lround(7.0 * std::sin(angle)));
  }
  const int listed_cos[8] = {7, 7, 6, 5, 4, 3, 2, 1};
  const int listed_sin[8] = {1, 2, 3, 4, 5, 6, 7, 7};
  for (int i = 0; i < 8; i++) {
    if (table_cos[i] != listed_cos[i] || table_sin[i] != listed_sin[i]) {
      std::printf("FAIL carrier table entry %d differs from the listed values\n", i);
      std::exit(1);
    }
  }
}

struct Slot {
  bool valid = false;
  int channel = 0;
  int state = STOPPED;
  int generation = 0;
  bool start_apply = false;
  bool commit_apply = false;
  uint16_t commit_mask = 0;
  uint64_t block = 0;
  uint16_t sign_i = 0, mag_i = 0, sign_q = 0, mag_q = 0, blank = 0;
  int carr_index[kSamples] = {};
  int replica[kCorrelators][kSamples] = {};
  int tap_replica[kTaps][kSamples] = {};
  bool shape_enable = false;
  int shape_first = 0;
  int shape_step = 0;
  bool mirror = false;
  bool epoch_valid = false;
  int epoch_sample = 0;
  uint32_t epoch_phase = 0;
  int sum_shift = 0;
  int interval_epochs = 1;
  bool one_bit = false;
  int align = 0;
  bool aligned = false;
  bool align_pending = false;
  int32_t acc[kCorrelators][2] = {};
  int32_t tap_acc[kTaps][2] = {};
  uint8_t tap_saturated = 0;
  bool tap_partial = false;
  int interval_count = 0;
  bool first_interval = false;
  bool freq_committed = false;
  bool saturated = false;
  bool boundary_seen = false;
  uint32_t start_phase = 0;
  bool setup_version = false;
  uint32_t carr_freq = 0;
  uint32_t code_rate = 0;
  uint32_t carr_phase = 0;   // next block, as the NCO stage leaves it
  uint32_t block_phase = 0;  // first sample of this block, known to the test only
  bool strobe_valid = false;
  int strobe_sample = 0;
  uint32_t strobe_index = 0;
  uint32_t meas_carr_phase = 0;
  uint64_t meas_carr_cycles = 0;
  uint32_t meas_code_frac = 0;
  uint32_t meas_code_chip = 0;
  uint32_t meas_epoch_count = 0;
};

struct Dump {
  bool start_marker = false;
  bool apply_marker = false;
  bool shape = false;
  int channel = 0;
  int generation = 0;
  bool setup_version = false;
  bool last = false;
  bool first = false;
  bool saturated = false;
  bool freq_committed = false;
  uint64_t boundary = 0;
  int32_t sums[kCorrelators][2] = {};
  uint32_t start_phase = 0;
  uint32_t carr_freq = 0;
  uint32_t code_rate = 0;
};

// Shape entry that goes with a dump carrying SHAPE
struct Shape {
  int channel = 0;
  int generation = 0;
  uint32_t boundary_tag = 0;
  bool setup_version = false;
  bool partial = false;
  uint8_t saturated = 0;
  int first = 0;
  int step = 0;
  int32_t sums[kTaps][2] = {};
};

struct Result {
  bool valid = false;
  bool closed = false;
  bool aligned = false;
  bool align_pending = false;
  int32_t acc[kCorrelators][2] = {};
  int32_t tap_acc[kTaps][2] = {};
  uint8_t tap_saturated = 0;
  bool tap_partial = false;
  bool mirror = false;
  int interval_count = 0;
  bool first_interval = false;
  bool freq_committed = false;
  bool saturated = false;
  bool boundary_seen = false;
  uint32_t start_phase = 0;
  bool push = false;
  Dump dump;
  Shape shape;
  int channel = 0;
  uint64_t block = 0;
};

struct Meas {
  int channel = 0;
  int generation = 0;
  int state = 0;
  uint32_t code_frac = 0, code_chip = 0, epoch_count = 0, code_rate = 0, carr_phase = 0,
           carr_freq = 0;
  uint64_t carr_cycles = 0;
  uint64_t strobe_sample = 0;
  uint32_t strobe_index = 0;
};

// Coverage of the cases the test must reach
std::map<std::string, long> coverage;

void cover(const std::string& name) { coverage[name]++; }

// Rounding half to even as written in the fixed-point definitions
int32_t round_shift(int32_t sum, int shift, const std::string& tag = "") {
  if (shift == 0) return sum;
  int32_t divisor = 1 << shift;
  int32_t truncated = sum >= 0 ? sum / divisor : -((-sum + divisor - 1) / divisor);
  int32_t remainder = sum - truncated * divisor;
  int32_t half = 1 << (shift - 1);
  bool odd = (truncated % 2) != 0;
  if (remainder == half) {
    cover(tag + "tie_shift" + char('0' + shift) + (odd ? "_odd" : "_even"));
  }
  if (remainder > half || (remainder == half && odd)) return truncated + 1;
  return truncated;
}

int32_t saturate(int64_t value, bool& clipped, const std::string& tag = "") {
  if (value > kAccMax) {
    clipped = true;
    cover(tag + "clip_high");
    return kAccMax;
  }
  if (value < kAccMin) {
    clipped = true;
    cover(tag + "clip_low");
    return kAccMin;
  }
  return int32_t(value);
}

int sign_of(int value) { return value < 0 ? -1 : 1; }

// Shape taps of one slot after its block, from the tap rules of the fixed-point
// definitions: a block with the taps off leaves zeros, a boundary opens the new
// interval whole, and a commit naming the tap setup makes the open one partial
void reference_taps(const Slot& slot, bool tracking, bool boundary,
                    const int32_t added[kTaps][2], const int32_t opened[kTaps][2],
                    uint8_t clipped, Result& out) {
  if (!slot.shape_enable) {
    std::memset(out.tap_acc, 0, sizeof(out.tap_acc));
    out.tap_saturated = 0;
    out.tap_partial = false;
    bool held = slot.tap_saturated || slot.tap_partial;
    for (int t = 0; t < kTaps; t++) held = held || slot.tap_acc[t][0] || slot.tap_acc[t][1];
    if (held) cover("taps_off_clears");
    return;
  }
  if (boundary) {
    std::memcpy(out.tap_acc, opened, sizeof(out.tap_acc));
    out.tap_saturated = 0;
    out.tap_partial = false;
    return;
  }
  if (tracking) {
    std::memcpy(out.tap_acc, added, sizeof(out.tap_acc));
    out.tap_saturated = uint8_t(slot.tap_saturated | clipped);
  }
  if (slot.commit_apply && ((slot.commit_mask >> kFieldShape) & 1)) {
    out.tap_partial = true;
    cover("apply_shape_partial");
  } else if ((slot.commit_mask >> kFieldShape) & 1) {
    cover("shape_mask_without_apply");
  }
}

// Reference of the slice for one slot
Result reference(const Slot& slot) {
  Result out;
  out.valid = slot.valid;
  out.channel = slot.channel;
  out.block = slot.block;
  out.mirror = slot.mirror;
  std::memcpy(out.acc, slot.acc, sizeof(out.acc));
  std::memcpy(out.tap_acc, slot.tap_acc, sizeof(out.tap_acc));
  out.tap_saturated = slot.tap_saturated;
  out.tap_partial = slot.tap_partial;
  out.interval_count = slot.interval_count;
  out.first_interval = slot.first_interval;
  out.freq_committed = slot.freq_committed;
  out.saturated = slot.saturated;
  out.boundary_seen = slot.boundary_seen;
  out.start_phase = slot.start_phase;
  out.aligned = slot.aligned;
  out.align_pending = slot.align_pending;
  if (!slot.valid) return out;

  // Markers carry the field mask in bits 8 up of the last I sum, and the test
  // leaves the loop and sync words at 0. A start names every field.
  if (slot.start_apply || slot.commit_apply) {
    out.push = true;
    out.dump.start_marker = slot.start_apply;
    out.dump.apply_marker = !slot.start_apply;
    out.dump.channel = slot.channel;
    out.dump.generation = slot.generation;
    out.dump.setup_version = slot.setup_version;
    out.dump.boundary = slot.block * kSamples;
    out.dump.start_phase = slot.block_phase;
    out.dump.carr_freq = slot.carr_freq;
    out.dump.code_rate = slot.code_rate;
    int mask = slot.start_apply ? (1 << kFields) - 1 : slot.commit_mask;
    out.dump.sums[kCorrelators - 1][0] = mask << 8;
    cover(slot.start_apply ? "start_marker" : "apply_marker");
  }

  bool waiting = slot.state == WAIT_EPOCH;
  bool tracking = slot.state == RUNNING || slot.state == STOPPING;
  if (!waiting && !tracking) {
    int32_t none[kTaps][2] = {};
    reference_taps(slot, false, false, none, none, 0, out);
    return out;
  }

  // Wiped samples
  int wiped[2][kSamples];
  for (int k = 0; k < kSamples; k++) {
    int scale_i = ((slot.mag_i >> k) & 1) && !slot.one_bit ? 3 : 1;
    int scale_q = ((slot.mag_q >> k) & 1) && !slot.one_bit ? 3 : 1;
    int v_i = ((slot.sign_i >> k) & 1) ? -scale_i : scale_i;
    int v_q = ((slot.sign_q >> k) & 1) ? -scale_q : scale_q;
    int c = table_cos[slot.carr_index[k]];
    int s = table_sin[slot.carr_index[k]];
    if (slot.one_bit) {
      c = sign_of(c);
      s = sign_of(s);
    }
    wiped[0][k] = v_i * c + v_q * s;
    wiped[1][k] = v_q * c - v_i * s;
  }

  const bool one_epoch = slot.align != 0 && !slot.aligned;
  bool closing = tracking && slot.epoch_valid &&
                 (one_epoch || slot.interval_count + 1 >= slot.interval_epochs);
  bool arming = waiting && slot.epoch_valid;
  bool split = closing || arming;
  bool stopping_close = closing && slot.state == STOPPING;

  // Segment sums of the correlators and the taps
  int32_t old_sum[kCorrelators][2] = {};
  int32_t new_sum[kCorrelators][2] = {};
  int32_t tap_old[kTaps][2] = {};
  int32_t tap_new[kTaps][2] = {};
  for (int k = 0; k < kSamples; k++) {
    if ((slot.blank >> k) & 1) continue;
    bool in_new = split && k >= slot.epoch_sample;
    for (int iq = 0; iq < 2; iq++) {
      for (int c = 0; c < kCorrelators; c++) {
        int term = wiped[iq][k] * slot.replica[c][k];
        (in_new ? new_sum : old_sum)[c][iq] += term;
      }
      for (int t = 0; t < kTaps; t++) {
        int term = wiped[iq][k] * slot.tap_replica[t][k];
        (in_new ? tap_new : tap_old)[t][iq] += term;
      }
    }
  }

  bool clipped = false;
  int32_t added[kCorrelators][2];
  int32_t opened[kCorrelators][2];
  for (int c = 0; c < kCorrelators; c++) {
    for (int iq = 0; iq < 2; iq++) {
      added[c][iq] =
          saturate(int64_t(slot.acc[c][iq]) + round_shift(old_sum[c][iq], slot.sum_shift), clipped);
      opened[c][iq] = stopping_close ? 0 : round_shift(new_sum[c][iq], slot.sum_shift);
    }
  }

  uint8_t tap_clipped = 0;
  int32_t tap_added[kTaps][2] = {};
  int32_t tap_opened[kTaps][2] = {};
  if (slot.shape_enable) {
    for (int t = 0; t < kTaps; t++) {
      for (int iq = 0; iq < 2; iq++) {
        bool tap_clip = false;
        tap_added[t][iq] = saturate(
            int64_t(slot.tap_acc[t][iq]) + round_shift(tap_old[t][iq], slot.sum_shift, "tap_"),
            tap_clip, "tap_");
        tap_opened[t][iq] =
            stopping_close ? 0 : round_shift(tap_new[t][iq], slot.sum_shift, "tap_");
        if (tap_clip) tap_clipped |= uint8_t(1u << t);
      }
    }
    if (tap_clipped && !clipped && !slot.saturated) cover("tap_clip_alone");
    if (slot.blank) cover("tap_blank_bits");
    cover(std::string("tap_shift_") + char('0' + slot.sum_shift));
    if (split) cover(slot.epoch_sample == 0 ? "tap_split_sample_0" : "tap_split_inside");
  }
  reference_taps(slot, tracking, split, tap_added, tap_opened, tap_clipped, out);

  if (slot.epoch_valid) {
    int j = slot.epoch_sample;
    cover(j == 0    ? "epoch_sample_0"
          : j == 1  ? "epoch_sample_1"
          : j == 15 ? "epoch_sample_15"
                    : "epoch_sample_other");
  } else {
    cover("epoch_none");
  }
  if (slot.blank) cover("blank_bits");
  cover(std::string("shift_") + char('0' + slot.sum_shift) + (slot.one_bit ? "_1bit" : "_2bit"));

  if (closing) {
    out.closed = true;
    out.push = true;
    out.dump = Dump();
    out.dump.channel = slot.channel;
    out.dump.generation = slot.generation;
    out.dump.setup_version = slot.setup_version;
    out.dump.last = slot.state == STOPPING;
    out.dump.first = slot.first_interval;
    out.dump.saturated = slot.saturated || clipped;
    out.dump.freq_committed = slot.freq_committed;
    out.dump.boundary = slot.block * kSamples + slot.epoch_sample;
    std::memcpy(out.dump.sums, added, sizeof(added));
    out.dump.start_phase = slot.start_phase;
    out.dump.carr_freq = slot.carr_freq;
    out.dump.code_rate = slot.code_rate;
    out.dump.shape = slot.shape_enable;
    if (slot.shape_enable) {
      out.shape.channel = slot.channel;
      out.shape.generation = slot.generation;
      out.shape.boundary_tag = uint32_t(out.dump.boundary & 0xFFFF);
      out.shape.setup_version = slot.setup_version;
      out.shape.partial = slot.tap_partial;
      out.shape.saturated = uint8_t(slot.tap_saturated | tap_clipped);
      out.shape.first = slot.shape_first;
      out.shape.step = slot.shape_step;
      std::memcpy(out.shape.sums, tap_added, sizeof(tap_added));
      cover(slot.tap_partial ? "shape_dump_partial" : "shape_dump_whole");
      if (out.shape.saturated) cover("shape_dump_tap_saturated");
      if (out.shape.saturated && !out.dump.saturated) cover("shape_dump_tap_sat_only");
      if (slot.epoch_sample == 0) cover("shape_dump_sample_0");
      if (slot.mirror) cover("shape_dump_mirror");
    } else {
      cover("dump_without_shape");
    }
    std::memcpy(out.acc, opened, sizeof(opened));
    out.interval_count = 0;
    out.start_phase = slot.epoch_phase;
    out.first_interval = false;
    out.freq_committed = false;
    out.saturated = false;
    out.boundary_seen = true;
    if (slot.align_pending) {
      out.aligned = true;
      out.align_pending = false;
      cover("close_align_lands");
    }
    if (one_epoch && slot.interval_epochs > 1) cover("close_unaligned_one_epoch");
    cover("close_epochs_" + std::to_string(slot.interval_epochs));
    if (slot.epoch_sample == 0) cover("close_sample_0");
    if (slot.epoch_sample == 15) cover("close_sample_15");
    if (out.dump.last) cover("close_last");
    if (out.dump.saturated) cover("dump_saturated");
    if (out.dump.first) cover("dump_first");
    if (out.dump.freq_committed) cover("dump_freq_committed");
  } else if (arming) {
    std::memcpy(out.acc, opened, sizeof(opened));
    out.interval_count = 0;
    out.start_phase = slot.epoch_phase;
    out.boundary_seen = true;
    cover("arm_epoch");
    if (slot.epoch_sample == 0) cover("arm_sample_0");
    if (slot.start_apply) cover("arm_in_start_block");
  } else if (tracking) {
    std::memcpy(out.acc, added, sizeof(added));
    out.saturated = slot.saturated || clipped;
    out.boundary_seen = false;
    if (slot.epoch_valid) out.interval_count = slot.interval_count + 1;
  } else {
    out.boundary_seen = false;
  }
  return out;
}

Meas measure(const Slot& slot) {
  Meas m;
  m.channel = slot.channel;
  m.generation = slot.generation;
  m.state = slot.state;
  if (slot.state == WAIT_EPOCH || slot.state == RUNNING || slot.state == STOPPING) {
    m.code_frac = slot.meas_code_frac;
    m.code_chip = slot.meas_code_chip;
    m.epoch_count = slot.meas_epoch_count;
    m.code_rate = slot.code_rate;
    m.carr_phase = slot.meas_carr_phase;
    m.carr_freq = slot.carr_freq;
    m.carr_cycles = slot.meas_carr_cycles;
  }
  m.strobe_sample = slot.block * kSamples + slot.strobe_sample;
  m.strobe_index = slot.strobe_index;
  return m;
}

// Channel as the scheduler and the NCO stage would present it
struct Channel {
  int state = STOPPED;
  int generation = 0;
  uint64_t start_block = 0;
  int interval_epochs = 1;
  int sum_shift = 0;
  bool one_bit = false;
  bool shape_enable = false;
  int shape_first = 0;
  int shape_step = 0;
  bool mirror = false;
  int32_t acc[kCorrelators][2] = {};
  int32_t tap_acc[kTaps][2] = {};
  uint8_t tap_saturated = 0;
  bool tap_partial = false;
  int interval_count = 0;
  bool first_interval = false;
  bool freq_committed = false;
  bool saturated = false;
  bool boundary_seen = false;
  uint32_t start_phase = 0;
  bool setup_version = false;
  uint32_t phase = 0;
  uint32_t freq = 0;
  uint32_t rate = 0;
  uint64_t next_epoch = 0;
  int period = 64;
};

class Test {
 public:
  Test(uint32_t seed, int argc, char** argv) : rng_(seed), argc_(argc), argv_(argv) {}

  int run(long blocks);
  int overflow_check();

 private:
  uint32_t rand32() { return uint32_t(rng_()); }
  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  Slot channel_slot(Channel& ch, int channel, uint64_t block, bool& probe);
  Slot probe_slot(int channel, uint64_t block);
  void fill_block_data(Slot& slot);
  void draw_shape(bool& enable, int& first, int& step);
  void mirror_taps(Slot& slot);
  void apply(const Slot& slot);
  void update_channel(Channel& ch, const Slot& slot, const Result& res);
  void step(const Slot& slot, const Result& res);
  void check_outputs();
  void check_dump(const char* where, const Dump& want, const Dump& got);
  void check_shape(const char* where, const Shape& want, const Shape& got);
  void fail(const std::string& message);

  std::mt19937_64 rng_;
  int argc_;
  char** argv_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcsl_corr_unit_tb> dut_;
  Channel channels_[kChannels];
  std::deque<Result> pipe_;
  std::deque<Dump> queue_;

  // Entries of one kind waiting in the queue
  size_t queued(bool markers) const {
    size_t count = 0;
    for (const Dump& entry : queue_) {
      count += (entry.start_marker || entry.apply_marker) == markers ? 1 : 0;
    }
    return count;
  }
  std::deque<Meas> meas_;
  long cycle_ = 0;
  long errors_ = 0;
  long checked_slots_ = 0;
  long popped_dumps_ = 0;
  long popped_meas_ = 0;
  long shape_pushes_ = 0;
  long shape_pops_ = 0;
  // Shape entries of admitted dumps, and those whose dump has left the queue
  std::deque<Shape> shapes_;
  long shape_owed_ = 0;
  long mirror_checks_ = 0;
  size_t max_queue_ = 0;
  int queue_mode_ = 0;
  int meas_mode_ = 0;
  bool strobe_active_ = false;
  bool draining_ = false;
  uint32_t strobe_count_ = 0;
  long strobes_done_ = 0;
  double probe_rate_ = 0.0;
};

void Test::fail(const std::string& message) {
  errors_++;
  if (errors_ <= 20) std::printf("FAIL cycle %ld: %s\n", cycle_, message.c_str());
}

void Test::fill_block_data(Slot& slot) {
  slot.sign_i = uint16_t(rand32());
  slot.mag_i = uint16_t(rand32());
  slot.sign_q = uint16_t(rand32());
  slot.mag_q = uint16_t(rand32());
  slot.blank = chance(0.15) ? uint16_t(rand32() & rand32()) : 0;
  for (int c = 0; c < kCorrelators; c++) {
    for (int k = 0; k < kSamples; k++) {
      int r = uniform(0, 9);
      slot.replica[c][k] = r == 0 ? 0 : (r <= 5 ? 1 : -1);
    }
  }
  for (int t = 0; t < kTaps; t++) {
    for (int k = 0; k < kSamples; k++) {
      int r = uniform(0, 9);
      slot.tap_replica[t][k] = r == 0 ? 0 : (r <= 5 ? 1 : -1);
    }
  }
  slot.commit_mask = uint16_t(rand32() & ((1u << kFields) - 1));
  slot.meas_carr_phase = rand32();
  slot.meas_carr_cycles = (uint64_t(rand32()) << 32 | rand32()) & ((1ull << 40) - 1);
  slot.meas_code_frac = rand32();
  slot.meas_code_chip = rand32() & 0xFFFFF;
  slot.meas_epoch_count = rand32();
}

// A tap setup within the command checks' limits when enabled, and anything
// when not, because a disabled setup is not checked
void Test::draw_shape(bool& enable, int& first, int& step) {
  enable = chance(0.6);
  if (enable) {
    step = uniform(1, 13);
    first = uniform(-48, 48 - 7 * step);
  } else {
    step = uniform(0, 63);
    first = uniform(-128, 127);
  }
}

// Taps at 0 and +d1 read P's and E's replica, as the code generator makes them
void Test::mirror_taps(Slot& slot) {
  slot.mirror = true;
  slot.shape_enable = true;
  slot.shape_first = kMirrorFirst;
  slot.shape_step = kMirrorStep;
  for (int k = 0; k < kSamples; k++) {
    slot.tap_replica[kTapAtPrompt][k] = slot.replica[kPrompt][k];
    slot.tap_replica[kTapAtEarly][k] = slot.replica[kEarly][k];
  }
}

// A slot with every context field drawn at random, checked but not fed back
Slot Test::probe_slot(int channel, uint64_t block) {
  Slot s;
  s.valid = true;
  s.channel = channel;
  s.block = block;
  s.state = uniform(0, 4);
  s.generation = uniform(0, 3);
  s.start_apply = s.state == WAIT_EPOCH && chance(0.3);
  fill_block_data(s);
  draw_shape(s.shape_enable, s.shape_first, s.shape_step);
  s.carr_freq = rand32();
  s.code_rate = rand32();
  s.block_phase = rand32();
  s.carr_phase = s.block_phase + (s.carr_freq << 4);
  for (int k = 0; k < kSamples; k++) s.carr_index[k] = uniform(0, 31);
  s.epoch_valid = (s.state >= WAIT_EPOCH) && chance(0.7);
  if (s.epoch_valid) {
    int pick = uniform(0, 5);
    s.epoch_sample = pick == 0 ? 0 : pick == 1 ? 1 : pick == 2 ? 15 : uniform(0, 15);
    s.epoch_phase = rand32();
  }
  // An apply follows a boundary block, so its block holds no epoch
  s.commit_apply = !s.start_apply && !s.epoch_valid && chance(0.3);
  if (s.commit_apply && chance(0.5)) s.commit_mask |= uint16_t(1u << kFieldShape);
  s.sum_shift = uniform(0, 2);
  s.interval_epochs = uniform(1, 20);
  s.align = chance(0.5) ? 0 : uniform(1, 2);
  s.aligned = chance(0.5);
  s.align_pending = chance(0.3);
  s.one_bit = chance(0.3);
  for (int c = 0; c < kCorrelators; c++) {
    for (int iq = 0; iq < 2; iq++) {
      int pick = uniform(0, 3);
      if (pick == 0) {
        s.acc[c][iq] = kAccMax - uniform(0, 300);
      } else if (pick == 1) {
        s.acc[c][iq] = kAccMin + uniform(0, 300);
      } else {
        s.acc[c][iq] = sign_extend(rand32() & 0xFFFFFF, kAccBits);
      }
    }
  }
  for (int t = 0; t < kTaps; t++) {
    for (int iq = 0; iq < 2; iq++) {
      int pick = uniform(0, 7);
      if (pick == 0) {
        s.tap_acc[t][iq] = kAccMax - uniform(0, 300);
      } else if (pick == 1) {
        s.tap_acc[t][iq] = kAccMin + uniform(0, 300);
      } else {
        s.tap_acc[t][iq] = sign_extend(rand32() & 0xFFFFFF, kAccBits);
      }
    }
  }
  s.tap_saturated = uint8_t(chance(0.3) ? rand32() : 0);
  s.tap_partial = chance(0.3);
  if (chance(0.2)) {
    mirror_taps(s);
    std::memcpy(s.tap_acc[kTapAtPrompt], s.acc[kPrompt], sizeof(s.tap_acc[0]));
    std::memcpy(s.tap_acc[kTapAtEarly], s.acc[kEarly], sizeof(s.tap_acc[0]));
  }
  s.interval_count = chance(0.5) ? s.interval_epochs - 1 : uniform(0, s.interval_epochs - 1);
  s.first_interval = chance(0.5);
  s.freq_committed = chance(0.5);
  s.saturated = chance(0.2);
  s.boundary_seen = chance(0.2);
  s.start_phase = rand32();
  s.setup_version = chance(0.5);
  return s;
}

Slot Test::channel_slot(Channel& ch, int channel, uint64_t block, bool& probe) {
  // A probe takes the channel's slot, and a commit waiting for the block after
  // a boundary then lands in a block that may hold an epoch, so none is applied
  probe = chance(probe_rate_);
  if (probe) {
    ch.boundary_seen = false;
    return probe_slot(channel, block);
  }

  Slot s;
  s.valid = true;
  s.channel = channel;
  s.block = block;

  // Lifecycle as stage one would see it
  if (ch.state == STOPPED && chance(0.03)) {
    ch.state = ARMED;
    ch.generation = (ch.generation + 1) & 3;
    ch.start_block = block + uniform(1, 3);
    ch.interval_epochs = uniform(1, 20);
    ch.sum_shift = uniform(0, 2);
    ch.one_bit = chance(0.3);
    ch.mirror = chance(0.25);
    if (ch.mirror) {
      ch.shape_enable = true;
      ch.shape_first = kMirrorFirst;
      ch.shape_step = kMirrorStep;
    } else {
      draw_shape(ch.shape_enable, ch.shape_first, ch.shape_step);
    }
    std::memset(ch.acc, 0, sizeof(ch.acc));
    std::memset(ch.tap_acc, 0, sizeof(ch.tap_acc));
    ch.tap_saturated = 0;
    ch.tap_partial = false;
    ch.interval_count = 0;
    ch.first_interval = true;
    ch.freq_committed = false;
    ch.saturated = false;
    ch.boundary_seen = false;
    ch.start_phase = 0;
    ch.setup_version = false;
    ch.phase = rand32();
    ch.freq = rand32();
    ch.rate = rand32();
    ch.period = chance(0.3) ? 16 * uniform(2, 6) : uniform(17, 400);
    ch.next_epoch = ch.start_block * kSamples + (chance(0.2) ? 0 : uniform(0, ch.period - 1));
  }
  bool start = false;
  if (ch.state == ARMED && block >= ch.start_block) {
    ch.state = WAIT_EPOCH;
    start = true;
  }
  if (ch.state != STOPPED && !start && chance(0.003)) {
    ch.state = STOPPED;
    cover("abort");
  }
  if (ch.state == RUNNING && chance(0.01)) ch.state = STOPPING;

  // Commit applied in the block after a boundary, which holds no epoch when
  // the code period is longer than two blocks. Mirrored channels keep their
  // taps, so that tap and correlator sums stay comparable.
  bool commit =
      ch.boundary_seen && ch.state != STOPPED && ch.period > 2 * kSamples && chance(0.3);
  uint16_t commit_mask = 0;
  if (commit) {
    commit_mask = uint16_t((1u << kFieldInterval) | (1u << kFieldInputMode));
    if (chance(0.3)) commit_mask |= uint16_t(rand32() & 0x3FE6);
    ch.interval_epochs = uniform(1, 20);
    ch.sum_shift = uniform(0, 2);
    ch.one_bit = chance(0.3);
    if (chance(0.5)) {
      ch.freq = rand32();
      ch.freq_committed = true;
      commit_mask |= uint16_t(1u << kFieldCarrFreq);
    }
    if (!ch.mirror && chance(0.4)) {
      bool was_enabled = ch.shape_enable;
      draw_shape(ch.shape_enable, ch.shape_first, ch.shape_step);
      commit_mask |= uint16_t(1u << kFieldShape);
      cover(!was_enabled && ch.shape_enable   ? "commit_shape_enable"
            : was_enabled && !ch.shape_enable ? "commit_shape_disable"
            : was_enabled                     ? "commit_shape_change"
                                              : "commit_shape_off");
    }
    ch.setup_version = !ch.setup_version;
    cover("commit");
  }
  ch.boundary_seen = false;

  s.state = ch.state;
  s.generation = ch.generation;
  s.start_apply = start;
  fill_block_data(s);
  s.commit_apply = commit;
  if (commit) s.commit_mask = commit_mask;
  s.shape_enable = ch.shape_enable;
  s.shape_first = ch.shape_first;
  s.shape_step = ch.shape_step;
  if (ch.mirror) mirror_taps(s);
  std::memcpy(s.tap_acc, ch.tap_acc, sizeof(ch.tap_acc));
  s.tap_saturated = ch.tap_saturated;
  s.tap_partial = ch.tap_partial;
  s.sum_shift = ch.sum_shift;
  s.interval_epochs = ch.interval_epochs;
  s.one_bit = ch.one_bit;
  std::memcpy(s.acc, ch.acc, sizeof(ch.acc));
  s.interval_count = ch.interval_count;
  s.first_interval = ch.first_interval;
  s.freq_committed = ch.freq_committed;
  s.saturated = ch.saturated;
  s.boundary_seen = false;
  s.start_phase = ch.start_phase;
  s.setup_version = ch.setup_version;
  s.carr_freq = ch.freq;
  s.code_rate = ch.rate;
  s.block_phase = ch.phase;
  s.carr_phase = ch.phase;

  // NCO results for a running channel
  if (ch.state == WAIT_EPOCH || ch.state == RUNNING || ch.state == STOPPING) {
    for (int k = 0; k < kSamples; k++) {
      s.carr_index[k] = int((ch.phase + uint32_t(k) * ch.freq) >> 27);
    }
    uint64_t first = block * kSamples;
    while (ch.next_epoch < first) ch.next_epoch += ch.period;
    if (ch.next_epoch >= first && ch.next_epoch < first + kSamples) {
      s.epoch_valid = true;
      s.epoch_sample = int(ch.next_epoch - first);
      s.epoch_phase = ch.phase + uint32_t(s.epoch_sample) * ch.freq;
      ch.next_epoch += ch.period;
    }
    ch.phase += ch.freq << 4;
    s.carr_phase = ch.phase;
  } else {
    s.meas_carr_phase = 0;
  }
  return s;
}

void Test::update_channel(Channel& ch, const Slot& slot, const Result& res) {
  std::memcpy(ch.tap_acc, res.tap_acc, sizeof(ch.tap_acc));
  ch.tap_saturated = res.tap_saturated;
  ch.tap_partial = res.tap_partial;
  if (slot.state == WAIT_EPOCH || slot.state == RUNNING || slot.state == STOPPING) {
    std::memcpy(ch.acc, res.acc, sizeof(ch.acc));
    ch.interval_count = res.interval_count;
    ch.first_interval = res.first_interval;
    ch.freq_committed = res.freq_committed;
    ch.saturated = res.saturated;
    ch.boundary_seen = res.boundary_seen;
    ch.start_phase = res.start_phase;
  }
  if (slot.state == WAIT_EPOCH && slot.epoch_valid) ch.state = RUNNING;
  if (slot.state == STOPPING && res.closed) ch.state = STOPPED;
}

void Test::apply(const Slot& s) {
  Vcsl_corr_unit_tb& d = *dut_;
  int noise_words = int(sizeof(d.in_noise) / sizeof(d.in_noise[0]));
  for (int w = 0; w < noise_words; w++) d.in_noise[w] = rand32();
  d.in_valid = s.valid;
  d.in_channel = s.channel;
  d.in_state = s.state;
  d.in_generation = s.generation;
  d.in_start_apply = s.start_apply;
  d.in_commit_apply = s.commit_apply;
  d.in_commit_mask = s.commit_mask;
  d.in_block_index = s.block;
  d.in_sign_i = s.sign_i;
  d.in_mag_i = s.mag_i;
  d.in_sign_q = s.sign_q;
  d.in_mag_q = s.mag_q;
  d.in_blank = s.blank;
  for (int k = 0; k < kSamples; k++) set_bits(d.in_carr_index, 5 * k, 5, s.carr_index[k]);
  for (int c = 0; c < kCorrelators; c++) {
    for (int k = 0; k < kSamples; k++) {
      set_bits(d.in_replica, 2 * (kSamples * c + k), 2, uint64_t(s.replica[c][k]) & 3);
    }
  }
  for (int t = 0; t < kTaps; t++) {
    for (int k = 0; k < kSamples; k++) {
      set_bits(d.in_tap_replica, 2 * (kSamples * t + k), 2, uint64_t(s.tap_replica[t][k]) & 3);
    }
  }
  d.in_shape_enable = s.shape_enable;
  d.in_shape_first = uint32_t(s.shape_first) & 0xFF;
  d.in_shape_step = uint32_t(s.shape_step) & 0x3F;
  d.in_epoch_valid = s.epoch_valid;
  d.in_epoch_sample = s.epoch_sample;
  d.in_epoch_phase = s.epoch_phase;
  d.in_sum_shift = s.sum_shift;
  d.in_interval_epochs = s.interval_epochs;
  d.in_one_bit = s.one_bit;
  d.in_align = s.align;
  d.in_aligned = s.aligned;
  d.in_align_pending = s.align_pending;
  for (int c = 0; c < kCorrelators; c++) {
    set_bits(d.in_acc, 48 * c + 24, 24, uint32_t(s.acc[c][0]) & 0xFFFFFF);
    set_bits(d.in_acc, 48 * c, 24, uint32_t(s.acc[c][1]) & 0xFFFFFF);
  }
  for (int t = 0; t < kTaps; t++) {
    set_bits(d.in_tap_acc, 48 * t + 24, 24, uint32_t(s.tap_acc[t][0]) & 0xFFFFFF);
    set_bits(d.in_tap_acc, 48 * t, 24, uint32_t(s.tap_acc[t][1]) & 0xFFFFFF);
  }
  d.in_tap_saturated = s.tap_saturated;
  d.in_tap_partial = s.tap_partial;
  d.in_interval_count = s.interval_count;
  d.in_first_interval = s.first_interval;
  d.in_freq_committed = s.freq_committed;
  d.in_saturated = s.saturated;
  d.in_boundary_seen = s.boundary_seen;
  d.in_start_phase = s.start_phase;
  d.in_setup_version = s.setup_version;
  d.in_carr_freq = s.carr_freq;
  d.in_code_rate = s.code_rate;
  d.in_carr_phase = s.carr_phase;
  d.in_strobe_valid = s.strobe_valid;
  d.in_strobe_sample = s.strobe_sample;
  d.in_strobe_index = s.strobe_index;
  d.in_meas_carr_phase = s.meas_carr_phase;
  d.in_meas_carr_cycles = s.meas_carr_cycles;
  d.in_meas_code_frac = s.meas_code_frac;
  d.in_meas_code_chip = s.meas_code_chip;
  d.in_meas_epoch_count = s.meas_epoch_count;
}

void Test::check_dump(const char* where, const Dump& want, const Dump& got) {
  char text[256];
  auto field = [&](const char* name, uint64_t a, uint64_t b) {
    if (a != b) {
      std::snprintf(text, sizeof(text),
                    "%s %s expected 0x%llx got 0x%llx (channel %d boundary %llu)",
                    where, name, (unsigned long long)a, (unsigned long long)b, want.channel,
                    (unsigned long long)want.boundary);
      fail(text);
    }
  };
  field("start_marker", want.start_marker, got.start_marker);
  field("apply_marker", want.apply_marker, got.apply_marker);
  field("shape", want.shape, got.shape);
  field("channel", want.channel, got.channel);
  field("generation", want.generation, got.generation);
  field("setup_version", want.setup_version, got.setup_version);
  field("last", want.last, got.last);
  field("first", want.first, got.first);
  field("saturated", want.saturated, got.saturated);
  field("freq_committed", want.freq_committed, got.freq_committed);
  field("boundary", want.boundary, got.boundary);
  for (int c = 0; c < kCorrelators; c++) {
    for (int iq = 0; iq < 2; iq++) {
      field(iq ? "sum_q" : "sum_i", uint32_t(want.sums[c][iq]), uint32_t(got.sums[c][iq]));
    }
  }
  field("start_phase", want.start_phase, got.start_phase);
  field("carr_freq", want.carr_freq, got.carr_freq);
  field("code_rate", want.code_rate, got.code_rate);
}

template <typename Word>
void read_sums(const Word& word, int32_t sums[][2], int count = kCorrelators) {
  for (int c = 0; c < count; c++) {
    sums[c][0] = sign_extend(get_bits(word, 48 * c + 24, 24), kAccBits);
    sums[c][1] = sign_extend(get_bits(word, 48 * c, 24), kAccBits);
  }
}

// Shape entry of a push or of the shape FIFO's head
void Test::check_shape(const char* where, const Shape& want, const Shape& got) {
  char text[200];
  auto field = [&](const char* name, int64_t a, int64_t b) {
    if (a != b) {
      std::snprintf(text, sizeof(text), "%s %s expected %lld got %lld (channel %d tag 0x%x)", where,
                    name, (long long)a, (long long)b, want.channel, want.boundary_tag);
      fail(text);
    }
  };
  field("channel", want.channel, got.channel);
  field("generation", want.generation, got.generation);
  field("boundary_tag", want.boundary_tag, got.boundary_tag);
  field("setup_version", want.setup_version, got.setup_version);
  field("partial", want.partial, got.partial);
  field("saturated", want.saturated, got.saturated);
  field("first", want.first, got.first);
  field("step", want.step, got.step);
  for (int t = 0; t < kTaps; t++) {
    field(("sum_i of tap " + std::to_string(t)).c_str(), want.sums[t][0], got.sums[t][0]);
    field(("sum_q of tap " + std::to_string(t)).c_str(), want.sums[t][1], got.sums[t][1]);
  }
}

// Slot out and queue push, compared at the slice latency
void Test::check_outputs() {
  Vcsl_corr_unit_tb& d = *dut_;
  if (pipe_.size() < kLatency) return;
  Result want = pipe_.front();
  pipe_.pop_front();
  if (bool(d.out_valid) != want.valid) {
    fail("slot_out valid mismatch");
    return;
  }
  if (!want.valid) {
    if (d.push) fail("push without a slot");
    return;
  }
  checked_slots_++;
  char text[200];
  if (!d.out_passthru_ok) fail("slot fields outside the integration changed");
  if (bool(d.out_interval_closed) != want.closed) fail("interval_closed mismatch");
  int32_t acc[kCorrelators][2];
  read_sums(d.out_acc, acc);
  for (int c = 0; c < kCorrelators; c++) {
    for (int iq = 0; iq < 2; iq++) {
      if (acc[c][iq] != want.acc[c][iq]) {
        std::snprintf(text, sizeof(text), "acc[%d][%d] expected %d got %d (channel %d block %llu)",
                      c, iq, want.acc[c][iq], acc[c][iq], want.channel,
                      (unsigned long long)want.block);
        fail(text);
      }
    }
  }
  int32_t tap_acc[kTaps][2];
  read_sums(d.out_tap_acc, tap_acc, kTaps);
  for (int t = 0; t < kTaps; t++) {
    for (int iq = 0; iq < 2; iq++) {
      if (tap_acc[t][iq] != want.tap_acc[t][iq]) {
        std::snprintf(text, sizeof(text),
                      "tap_acc[%d][%d] expected %d got %d (channel %d block %llu)", t, iq,
                      want.tap_acc[t][iq], tap_acc[t][iq], want.channel,
                      (unsigned long long)want.block);
        fail(text);
      }
    }
  }
  if (uint8_t(d.out_tap_saturated) != want.tap_saturated) fail("tap_saturated mismatch");
  if (bool(d.out_tap_partial) != want.tap_partial) fail("tap_partial mismatch");

  // A tap at 0 sums as P does and one at +d1 as E does
  if (want.mirror) {
    mirror_checks_++;
    if (std::memcmp(tap_acc[kTapAtPrompt], acc[kPrompt], sizeof(acc[0])) ||
        std::memcmp(tap_acc[kTapAtEarly], acc[kEarly], sizeof(acc[0]))) {
      fail("mirrored taps differ from P and E in channel " + std::to_string(want.channel));
    }
  }
  if (int(d.out_interval_count) != want.interval_count) fail("interval_count mismatch");
  if (bool(d.out_first_interval) != want.first_interval) fail("first_interval mismatch");
  if (bool(d.out_freq_committed) != want.freq_committed) fail("freq_committed mismatch");
  if (bool(d.out_saturated) != want.saturated) fail("saturated mismatch");
  if (bool(d.out_boundary_seen) != want.boundary_seen) fail("boundary_seen mismatch");
  if (bool(d.out_aligned) != want.aligned) fail("aligned mismatch");
  if (bool(d.out_align_pending) != want.align_pending) fail("align_pending mismatch");
  if (uint32_t(d.out_start_phase) != want.start_phase) fail("start_phase mismatch");
  if (bool(d.push) != want.push) {
    fail("push mismatch");
    return;
  }
  if (want.push) {
    Dump got;
    got.start_marker = d.push_start_marker;
    got.channel = d.push_channel;
    got.generation = d.push_generation;
    got.setup_version = d.push_setup_version;
    got.last = d.push_last;
    got.first = d.push_first;
    got.saturated = d.push_saturated;
    got.freq_committed = d.push_freq_committed;
    got.boundary = d.push_boundary;
    read_sums(d.push_sums, got.sums);
    got.start_phase = d.push_start_phase;
    got.carr_freq = d.push_carr_freq;
    got.code_rate = d.push_code_rate;
    got.apply_marker = d.push_apply_marker;
    got.shape = d.push_shape;
    check_dump("push", want.dump, got);
    if (want.dump.shape && got.shape) {
      Shape shape;
      shape.channel = d.shape_channel;
      shape.generation = d.shape_generation;
      shape.boundary_tag = d.shape_boundary_tag;
      shape.setup_version = d.shape_setup_version;
      shape.partial = d.shape_partial;
      shape.saturated = d.shape_saturated;
      shape.first = sign_extend(d.shape_first, 8);
      shape.step = d.shape_step;
      read_sums(d.shape_sums, shape.sums, kTaps);
      shape_pushes_++;
      check_shape("push shape", want.shape, shape);
      if (want.mirror) {
        int32_t sums[kTaps][2];
        read_sums(d.shape_sums, sums, kTaps);
        if (std::memcmp(sums[kTapAtPrompt], got.sums[kPrompt], sizeof(sums[0])) ||
            std::memcmp(sums[kTapAtEarly], got.sums[kEarly], sizeof(sums[0]))) {
          fail("mirrored tap sums differ from the dump's P and E");
        }
      }
    }
  }
}

// One clock with host handshakes sampled before the edge
void Test::step(const Slot& slot, const Result& res) {
  Vcsl_corr_unit_tb& d = *dut_;
  apply(slot);

  // Host readiness patterns
  if (cycle_ % 1500 == 0) queue_mode_ = draining_ ? 0 : uniform(0, 4);
  if (cycle_ % 1100 == 0) meas_mode_ = draining_ ? 0 : uniform(0, 3);
  double queue_p[5] = {1.0, 0.5, 0.1, 0.0, 0.9};
  double meas_p[4] = {1.0, 0.4, 0.05, 0.0};
  d.q_ready = chance(queue_p[queue_mode_]);
  d.m_ready = chance(meas_p[meas_mode_]);
  d.qs_pop = 0;

  d.clk = 0;
  d.eval();

  // The builder pops a shape entry once its dump has left, one a cycle
  if (shape_owed_ > 0 && d.qs_valid) {
    d.qs_pop = 1;
    if (shapes_.empty()) {
      fail("shape FIFO pop with nothing expected");
    } else {
      Shape got;
      got.channel = d.qs_channel;
      got.generation = d.qs_generation;
      got.boundary_tag = d.qs_boundary_tag;
      got.setup_version = d.qs_setup_version;
      got.partial = d.qs_partial;
      got.saturated = d.qs_saturated;
      got.first = sign_extend(d.qs_first, 8);
      got.step = d.qs_step;
      read_sums(d.qs_sums, got.sums, kTaps);
      check_shape("shape FIFO", shapes_.front(), got);
      shapes_.pop_front();
      shape_pops_++;
    }
    shape_owed_--;
  }

  if (d.q_valid && d.q_ready) {
    if (queue_.empty()) {
      fail("queue pop with nothing expected");
    } else {
      Dump got;
      got.start_marker = d.q_start_marker;
      got.channel = d.q_channel;
      got.generation = d.q_generation;
      got.setup_version = d.q_setup_version;
      got.last = d.q_last;
      got.first = d.q_first;
      got.saturated = d.q_saturated;
      got.freq_committed = d.q_freq_committed;
      got.boundary = d.q_boundary;
      read_sums(d.q_sums, got.sums);
      got.start_phase = d.q_start_phase;
      got.carr_freq = d.q_carr_freq;
      got.code_rate = d.q_code_rate;
      got.apply_marker = d.q_apply_marker;
      got.shape = d.q_shape;
      check_dump("queue", queue_.front(), got);
      if (queue_.front().shape) shape_owed_++;
      queue_.pop_front();
      popped_dumps_++;
    }
  }
  if (d.m_valid && d.m_ready) {
    if (meas_.empty()) {
      fail("measurement pop with nothing expected");
    } else {
      const Meas& want = meas_.front();
      bool same = int(d.m_channel) == want.channel && int(d.m_generation) == want.generation &&
                  int(d.m_state) == want.state && uint32_t(d.m_code_frac) == want.code_frac &&
                  uint32_t(d.m_code_chip) == want.code_chip &&
                  uint32_t(d.m_epoch_count) == want.epoch_count &&
                  uint32_t(d.m_code_rate) == want.code_rate &&
                  uint32_t(d.m_carr_phase) == want.carr_phase &&
                  uint32_t(d.m_carr_freq) == want.carr_freq &&
                  uint64_t(d.m_carr_cycles) == want.carr_cycles && d.m_loop_fields == 0 &&
                  uint64_t(d.m_strobe_sample) == want.strobe_sample &&
                  uint32_t(d.m_strobe_index) == want.strobe_index;
      if (!same) fail("measurement record of channel " + std::to_string(want.channel) + " differs");
      meas_.pop_front();
      popped_meas_++;
      if (meas_.empty() && !strobe_active_) strobes_done_++;
    }
  }

  d.clk = 1;
  d.eval();
  context_->timeInc(1);
  cycle_++;

  pipe_.push_back(res);
  check_outputs();
  if (queued(false) > max_queue_) max_queue_ = queued(false);
}

int Test::run(long blocks) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc_, argv_);
  context_->fatalOnError(false);
  dut_ = std::make_unique<Vcsl_corr_unit_tb>(context_.get());
  Slot idle;

  // Reset
  dut_->rst_n = 0;
  for (int i = 0; i < 5; i++) {
    apply(idle);
    dut_->q_ready = 0;
    dut_->m_ready = 0;
    dut_->qs_pop = 0;
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
  }
  dut_->rst_n = 1;

  for (long b = 0; b < blocks; b++) {
    uint64_t block = 1000 + uint64_t(b);
    probe_rate_ = (b / 200) % 2 ? 0.3 : 0.02;

    bool strobe = meas_.empty() && chance(0.08);
    int strobe_sample = uniform(0, 15);
    if (strobe) {
      strobe_active_ = true;
      cover("strobe");
    }

    for (int c = 0; c < kChannels; c++) {
      bool probe = false;
      Slot slot = channel_slot(channels_[c], c, block, probe);
      if (strobe) {
        slot.strobe_valid = true;
        slot.strobe_sample = strobe_sample;
        slot.strobe_index = strobe_count_;
      }
      Result res = reference(slot);

      // The queue has no backpressure and drops a dump that finds 96 dumps
      // waiting, while the lifecycle keeps markers within their own 96 places.
      // The test holds slots back instead, and the tracking test covers the
      // drops and the reservations.
      bool marker = res.dump.start_marker || res.dump.apply_marker;
      while (res.push && queued(marker) >= kQueuePlaces) {
        cover("queue_held_full");
        step(idle, Result());
      }
      if (res.push) queue_.push_back(res.dump);
      if (res.push && res.dump.shape) shapes_.push_back(res.shape);
      if (strobe) meas_.push_back(measure(slot));
      if (!probe) update_channel(channels_[c], slot, res);
      step(slot, res);
    }
    if (strobe) {
      strobe_active_ = false;
      strobe_count_++;
    }
    int gap = chance(0.3) ? 0 : uniform(1, 64);
    for (int i = 0; i < gap; i++) step(idle, Result());
    if (errors_ > 20) break;
  }

  // Drain
  queue_mode_ = 0;
  meas_mode_ = 0;
  draining_ = true;
  for (int i = 0; i < 2000 && (!queue_.empty() || !meas_.empty() || !shapes_.empty()); i++) {
    step(idle, Result());
  }
  for (int i = 0; i < kLatency + 4; i++) step(idle, Result());
  if (!queue_.empty()) fail(std::to_string(queue_.size()) + " dumps never left the queue");
  if (!meas_.empty()) fail(std::to_string(meas_.size()) + " measurements never left the buffer");
  if (!shapes_.empty()) fail(std::to_string(shapes_.size()) + " shape entries never left the FIFO");
  if (dut_->qs_valid) fail("shape FIFO shows an entry after draining");
  if (dut_->q_valid) fail("queue shows an entry after draining");
  if (dut_->m_valid) fail("measurement buffer shows an entry after draining");
  if (context_->gotError()) fail("an assertion failed");

  // Coverage
  std::vector<std::string> needed = {
      "epoch_sample_0", "epoch_sample_1", "epoch_sample_15", "epoch_sample_other", "epoch_none",
      "tie_shift1_even", "tie_shift1_odd", "tie_shift2_even", "tie_shift2_odd", "clip_high",
      "clip_low", "dump_saturated", "arm_epoch", "arm_in_start_block", "close_last",
      "start_marker", "commit", "abort", "blank_bits", "dump_first", "dump_freq_committed",
      "shift_0_2bit", "shift_1_2bit", "shift_2_2bit", "shift_0_1bit", "shift_1_1bit",
      "shift_2_1bit", "strobe", "queue_held_full", "close_sample_0", "close_sample_15",
      "arm_sample_0", "apply_marker", "tap_tie_shift1_even", "tap_tie_shift1_odd",
      "tap_tie_shift2_even", "tap_tie_shift2_odd", "tap_clip_high", "tap_clip_low",
      "tap_clip_alone", "tap_blank_bits", "tap_shift_0", "tap_shift_1", "tap_shift_2",
      "tap_split_sample_0", "tap_split_inside", "taps_off_clears", "apply_shape_partial",
      "shape_mask_without_apply", "shape_dump_partial", "shape_dump_whole",
      "shape_dump_tap_saturated", "shape_dump_tap_sat_only", "shape_dump_sample_0",
      "shape_dump_mirror", "dump_without_shape", "commit_shape_enable", "commit_shape_disable",
      "commit_shape_change", "commit_shape_off"};
  for (int n = 1; n <= 20; n++) needed.push_back("close_epochs_" + std::to_string(n));
  for (const auto& name : needed) {
    if (coverage[name] == 0) fail("coverage point not reached: " + name);
  }
  if (max_queue_ < kQueuePlaces) fail("queue never reached its dump limit");
  if (strobes_done_ < 3) fail("fewer than three strobes drained");
  if (mirror_checks_ == 0) fail("no mirrored tap was compared");

#if VM_COVERAGE
  csl_coverage_write(context_.get());
#endif
  std::printf("cycles %ld, slots checked %ld, dumps popped %ld, measurements popped %ld, "
              "strobes %ld, deepest queue %zu, shape entries %ld pushed and %ld popped, "
              "mirrored slots %ld\n",
              cycle_, checked_slots_, popped_dumps_, popped_meas_, strobes_done_, max_queue_,
              shape_pushes_, shape_pops_, mirror_checks_);
  for (const auto& entry : coverage) {
    std::printf("  %-22s %ld\n", entry.first.c_str(), entry.second);
  }
  if (errors_) {
    std::printf("FAILED with %ld errors\n", errors_);
    return 1;
  }
  std::printf("PASSED\n");
  return 0;
}

// A full marker part takes nothing from the dumps: with 96 markers waiting,
// 96 dumps still enter and the 97th is dropped and reported, with no
// assertion firing
int Test::overflow_check() {
  // The model goes before its context, which the coverage build checks
  dut_.reset();
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc_, argv_);
  context_->fatalOnError(false);
  dut_ = std::make_unique<Vcsl_corr_unit_tb>(context_.get());
  Slot idle;
  int drops = 0;
  int drop_channel = -1;
  auto clock = [&](const Slot& slot) {
    apply(slot);
    dut_->q_ready = 0;
    dut_->m_ready = 0;
    dut_->qs_pop = 0;
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    if (dut_->q_drop_valid) {
      drops++;
      drop_channel = dut_->q_drop_channel;
    }
  };

  dut_->rst_n = 0;
  for (int i = 0; i < 5; i++) clock(idle);
  dut_->rst_n = 1;

  // Markers first
  for (size_t n = 0; n < kQueuePlaces; n++) {
    Slot s;
    s.valid = true;
    s.channel = int(n % kChannels);
    s.block = 5000;
    s.state = WAIT_EPOCH;
    s.start_apply = true;
    clock(s);
  }

  // Then one dump more than the dump places
  for (size_t n = 0; n <= kQueuePlaces; n++) {
    Slot s;
    s.valid = true;
    s.channel = int(n % kChannels);
    s.block = 5001 + uint64_t(n / kChannels);
    s.state = RUNNING;
    s.epoch_valid = true;
    s.epoch_sample = 3;
    clock(s);
  }
  for (int i = 0; i < kLatency + 2; i++) clock(idle);

  const int last_channel = int(kQueuePlaces % kChannels);
  if (drops != 1 || drop_channel != last_channel) {
    std::printf("FAIL %d drops reported (channel %d), one expected for channel %d\n", drops,
                drop_channel, last_channel);
    return 1;
  }
  if (context_->gotError()) {
    std::printf("FAIL an assertion fired on the full queue\n");
    return 1;
  }
  std::printf("overflow check PASSED\n");
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  long blocks = 4000;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = uint32_t(std::stoul(arg.substr(6)));
    if (arg.rfind("+blocks=", 0) == 0) blocks = std::stol(arg.substr(8));
  }
  build_table();
  Test test(seed, argc, argv);
  if (test.run(blocks) != 0) return 1;
  return test.overflow_check();
}
