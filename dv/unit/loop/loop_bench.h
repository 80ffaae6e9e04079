// Closed-loop stimulus for the loop unit: the channel model's dumps and its NCOs
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "codes.h"
#include "csl_loop_model.h"
#include "csl_model.h"
#include "siggen.h"

namespace loopbench {

constexpr double kFs = csl::siggen::kSampleRate;
constexpr double kL1 = 1575.42e6;
constexpr double kCaRate = 1.023e6;

// One satellite as a channel sees it
struct Signal {
  int prn = 1;
  double doppler = 1250.3;     // Hz
  double doppler_rate = 0.0;   // Hz/s
  double carrier_phase = 0.1;  // cycles at sample 0
  double code_phase = 300.25;  // chips at sample 0
  double cn0_dbhz = 45.0;
  std::vector<int8_t> data_bits;  // one per 20 ms, repeated; empty for none
  double bit_offset = 0.0;        // chips
};

// How the channel starts against its signal
struct Start {
  uint64_t block = 20;
  double freq_offset = 0.0;   // Hz, NCO minus signal
  double phase_offset = 0.0;  // cycles
  double code_offset = 0.0;   // chips
  uint8_t interval_epochs = 1;
  bool one_bit = false;
  std::array<uint32_t, 8> loop_cfg{};
  uint16_t sync_cfg = 0;
};

// One block's entries for the loop unit, in dump-queue order
struct BlockEntries {
  int64_t block = 0;
  std::vector<csl::DumpEntry> entries;
};

// Phase and code error of a channel, averaged over an interval
struct Tracking {
  uint64_t boundary = 0;
  double phase_error = 0.0;  // cycles, signal minus NCO and residual as measured
  double phase_error_unwrapped = 0.0;  // the same with the bench's own extrapolation of the residual
  double code_error = 0.0;   // chips, signal minus NCO
  double freq_error = 0.0;   // Hz at the boundary
};

class Bench {
 public:
  explicit Bench(uint64_t seed, double sigma = 1.0);

  // Adds a satellite and starts a channel on it; returns false if refused
  bool add(int channel, const Signal &signal, const Start &start);

  // Sweeps the next block and returns its start markers, apply markers and
  // dumps. Due updates are merged before their channel's slot.
  BlockEntries run_block();
  int64_t next_block() const { return block_; }

  // The pending update file: one entry per channel
  void post(int channel, const csl::LoopUpdate &update);
  uint64_t updates_applied = 0;
  uint64_t updates_discarded = 0;
  uint64_t updates_missed = 0;
  uint64_t cycle_steps = 0;
  // Frequencies that an applied commit kept from being overwritten
  uint64_t updates_held = 0;

  // Host commits, applied at the channel's next boundary with an apply marker.
  // Loop words are given as a mask of ST_LOOP words (bit w for word w).
  void commit_carrier(int channel, uint32_t carr_freq);
  void commit_code_rate(int channel, uint32_t code_rate);
  void commit_loop(int channel, uint8_t word_mask, const std::array<uint32_t, 8> &words);
  void commit_input_mode(int channel, bool one_bit);
  void commit_interval(int channel, uint8_t epochs);
  void stop(int channel);
  // Restarts a stopped channel on a new signal
  bool restart(int channel, const Signal &signal, const Start &start);

  // Errors of the intervals closed so far, one entry per dump
  const std::deque<Tracking> &tracking(int channel) const { return channels_[channel].history; }
  double signal_doppler(int channel, uint64_t sample) const;
  csl::siggen::Satellite &satellite(int channel);
  const csl::Channel &context(int channel) const { return model.channel(channel); }
  uint32_t threshold() const { return model.threshold(); }
  // True when the signal generator models a mid-rise converter
  bool mid_rise() const { return mid_rise_; }
  std::array<uint32_t, 8> loop_cfg(int channel) const { return channels_[channel].loop_cfg; }

  csl::Model model;
  csl::siggen::Generator generator;

 private:
  struct Tracked {
    bool active = false;
    int satellite = -1;
    uint32_t code_len = 1023;
    std::array<uint32_t, 8> loop_cfg{};
    uint16_t sync_cfg = 0;
    uint16_t commit_mask = 0;
    std::array<uint32_t, 8> commit_loop{};
    bool loop_commit_pending = false;
    bool wrote_carr = false;
    bool wrote_rate = false;
    bool pending_valid = false;
    csl::LoopUpdate pending;
    bool version = false;
    bool status_valid = false;
    csl::LoopStatus status;
    uint64_t status_target = 0;
    uint8_t generation = 0;
    double base_cycles = 0.0;
    double error_sum = 0.0;
    double unwrapped_sum = 0.0;
    double code_sum = 0.0;
    int error_count = 0;
    std::deque<Tracking> history;
  };

  void feed_block();
  void before_slot(int channel);
  void after_slot(int channel, BlockEntries &out, size_t dumps_before, size_t markers_before);
  void measure(int channel, uint64_t sample);
  double nco_cycles(int channel, uint64_t sample) const;
  double residual_cycles(int channel, uint64_t sample, bool as_measured) const;
  csl::Position position(int64_t block, int slot) const;

  std::array<Tracked, csl::kChannels> channels_;
  bool mid_rise_ = false;
  int64_t block_ = 0;
  uint64_t fed_ = 0;
  size_t dumps_seen_ = 0;
  size_t markers_seen_ = 0;
};

}  // namespace loopbench
