// Closed-loop stimulus for the loop unit
#include "loop_bench.h"

#include <cmath>
#include <stdexcept>

namespace loopbench {

namespace reg = csl::reg;

namespace {

constexpr double kTwo32 = 4294967296.0;

uint32_t freq_word(double hz) { return uint32_t(int32_t(std::llround(hz / kFs * kTwo32))); }

double wrap(double value, double period) {
  value = std::fmod(value, period);
  if (value > period / 2) value -= period;
  if (value <= -period / 2) value += period;
  return value;
}

}  // namespace

// A real 4-bit converter is mid-rise. Generators that cannot model one keep
// the mid-tread input, which needs DC removal off.
template <typename T>
auto use_mid_rise(T &generator, int) -> decltype(generator.mid_rise = true, true) {
  generator.mid_rise = true;
  return true;
}
template <typename T>
bool use_mid_rise(T &, long) {
  return false;
}

Bench::Bench(uint64_t seed, double sigma) : generator(seed) {
  generator.sigma = sigma;
  mid_rise_ = use_mid_rise(generator, 0);
  model.reset();
  model.keep_chain = true;
  // The servo is off, so the quantization loss has a closed form, and the
  // threshold is held at 512, between the converter levels at 1.5 and 2.5 LSB
  // for sigma 2 LSB, where the servo's occupancy target of 676 of 2,048 puts
  // it. DC removal runs at its reset shift on mid-rise input.
  model.write(reg::kIcCtrl, mid_rise_ ? 0xA02 : 0, position(-1, csl::kChannels));
  model.write(reg::kIcThresh, 512, position(-1, csl::kChannels));
}

csl::Position Bench::position(int64_t block, int slot) const {
  return csl::Position{fed_, block, slot};
}

csl::siggen::Satellite &Bench::satellite(int channel) {
  return generator.satellites()[size_t(channels_[channel].satellite)];
}

double Bench::signal_doppler(int channel, uint64_t sample) const {
  const auto &sat = const_cast<Bench *>(this)->satellite(channel);
  return sat.doppler + sat.doppler_rate * double(sample) / kFs;
}

bool Bench::add(int channel, const Signal &signal, const Start &start) {
  const csl::codes::CodeSetup code = csl::codes::gps_ca(signal.prn);
  const uint32_t length = code.setup.code_len;

  csl::siggen::Satellite sat;
  sat.pilot_chips = csl::codes::chip_sequence(code, false, length);
  sat.data_chips = csl::codes::chip_sequence(code, true, length);
  sat.pilot_weight = 0.0;
  sat.data_weight = 1.0;
  sat.code_phase = signal.code_phase;
  sat.code_rate = kCaRate * (1.0 + signal.doppler / kL1);
  sat.code_rate_change = kCaRate * signal.doppler_rate / kL1;
  sat.carrier_phase = signal.carrier_phase;
  sat.doppler = signal.doppler;
  sat.doppler_rate = signal.doppler_rate;
  sat.data_bits = signal.data_bits;
  sat.chips_per_bit = 20.0 * length;
  sat.bit_offset = signal.bit_offset;
  sat.cn0_dbhz = signal.cn0_dbhz;

  Tracked &t = channels_[channel];
  if (t.satellite < 0) {
    t.satellite = int(generator.satellites().size());
    generator.add(sat);
  } else {
    generator.satellites()[size_t(t.satellite)] = sat;
  }

  // NCO words from the signal at the start block's first sample
  const uint64_t first = 16 * start.block;
  const double t0 = double(first) / kFs;
  double code_position = std::fmod(generator.code_position(sat, first) + start.code_offset, length);
  if (code_position < 0) code_position += length;
  const uint64_t fixed = uint64_t(std::llround(code_position * kTwo32));
  const uint32_t chip = uint32_t(fixed >> 32) % length;
  const double rate_now = sat.code_rate + sat.code_rate_change * t0;
  const uint32_t rate = uint32_t(std::llround(rate_now / kFs * kTwo32));
  const double carrier = generator.carrier_cycles(sat, first) + start.phase_offset;
  const uint32_t phase = uint32_t(uint64_t(std::llround((carrier - std::floor(carrier)) * kTwo32)));
  const uint32_t freq = freq_word(sat.doppler + sat.doppler_rate * t0 + start.freq_offset);

  csl::Setup setup = code.setup;
  setup.interval_epochs = start.interval_epochs;
  setup.one_bit = start.one_bit;
  setup.sum_shift = 0;

  const csl::Position when = position(block_ - 1, csl::kChannels);
  for (auto &w : csl::codes::staging_writes(setup)) model.write(w.first, w.second, when);
  model.write(reg::kStCarrPhase, phase, when);
  model.write(reg::kStCarrFreq, freq, when);
  model.write(reg::kStCodeRate, rate, when);
  model.write(reg::kStCodeChip, chip, when);
  model.write(reg::kStCodeFrac, uint32_t(fixed), when);
  model.write(reg::kStStartLo, uint32_t(start.block), when);
  model.write(reg::kStStartHi, uint32_t(start.block >> 32), when);
  model.write(reg::kCmd, uint32_t(channel) | (uint32_t(csl::Op::Start) << 8), when);
  uint32_t result = 0;
  model.read(reg::kCmd, result, when);
  if ((result & 7) != 0) return false;

  t.active = true;
  t.code_len = length;
  t.loop_cfg = start.loop_cfg;
  t.sync_cfg = start.sync_cfg;
  t.commit_mask = 0;
  t.loop_commit_pending = false;
  t.wrote_carr = false;
  t.wrote_rate = false;
  t.version = false;
  t.generation = model.channel(channel).generation;
  t.error_sum = 0.0;
  t.unwrapped_sum = 0.0;
  t.code_sum = 0.0;
  t.error_count = 0;
  t.history.clear();
  t.status_valid = false;
  t.base_cycles = std::floor(carrier);
  return true;
}

bool Bench::restart(int channel, const Signal &signal, const Start &start) {
  if (model.channel(channel).state != csl::ChannelState::Stopped) return false;
  return add(channel, signal, start);
}

void Bench::stop(int channel) {
  const csl::Position when = position(block_ - 1, csl::kChannels);
  model.write(reg::kCmd, uint32_t(channel) | (uint32_t(csl::Op::Stop) << 8), when);
}

void Bench::post(int channel, const csl::LoopUpdate &update) {
  Tracked &t = channels_[channel];
  t.pending_valid = true;
  t.pending = update;
}

void Bench::commit_carrier(int channel, uint32_t carr_freq) {
  csl::Channel &ch = model.channel_context(channel);
  ch.commit.pending = true;
  ch.commit.mask |= 0x01;
  ch.commit.carr_freq = carr_freq;
  channels_[channel].commit_mask |= 0x01;
}

void Bench::commit_code_rate(int channel, uint32_t code_rate) {
  csl::Channel &ch = model.channel_context(channel);
  ch.commit.pending = true;
  ch.commit.mask |= 0x02;
  ch.commit.code_rate = code_rate;
  channels_[channel].commit_mask |= 0x02;
}

void Bench::commit_loop(int channel, uint8_t word_mask, const std::array<uint32_t, 8> &words) {
  csl::Channel &ch = model.channel_context(channel);
  Tracked &t = channels_[channel];
  ch.commit.pending = true;
  for (int w = 0; w < 8; ++w) {
    if ((word_mask >> w) & 1) t.commit_loop[size_t(w)] = words[size_t(w)];
  }
  t.commit_mask |= uint16_t(word_mask) << csl::kLoopFieldFirst;
}

void Bench::commit_input_mode(int channel, bool one_bit) {
  csl::Channel &ch = model.channel_context(channel);
  ch.commit.pending = true;
  ch.commit.mask |= 0x10;
  ch.commit.one_bit = one_bit;
  channels_[channel].commit_mask |= 0x10;
}

void Bench::commit_interval(int channel, uint8_t epochs) {
  csl::Channel &ch = model.channel_context(channel);
  ch.commit.pending = true;
  ch.commit.mask |= 0x08;
  ch.commit.interval_epochs = epochs;
  channels_[channel].commit_mask |= 0x08;
}

void Bench::feed_block() {
  std::vector<int> samples_i, samples_q;
  generator.generate(csl::kBlockSamples, samples_i, samples_q);
  for (int k = 0; k < csl::kBlockSamples; ++k) model.sample(samples_i[size_t(k)], samples_q[size_t(k)]);
  fed_ += csl::kBlockSamples;
}

// Pending update merge in the slot of its target block
void Bench::before_slot(int channel) {
  Tracked &t = channels_[channel];
  if (!t.pending_valid) return;
  csl::Channel &ch = model.channel_context(channel);
  const csl::LoopUpdate &u = t.pending;
  if (u.generation != ch.generation) {
    t.pending_valid = false;
    ++updates_discarded;
    return;
  }
  if (u.target_block > uint64_t(block_)) return;
  t.pending_valid = false;
  if (u.target_block < uint64_t(block_)) {
    ++updates_missed;
    return;
  }
  const bool match = u.setup_version == ch.setup_version;
  const bool keep_carr = match || !t.wrote_carr;
  const bool keep_rate = match || !t.wrote_rate;
  if (u.carr_freq_valid && keep_carr) ch.carr_freq = u.carr_freq;
  if (u.code_rate_valid && keep_rate) ch.code_rate = u.code_rate;
  if ((u.carr_freq_valid && !keep_carr) || (u.code_rate_valid && !keep_rate)) ++updates_held;
  if (u.status_valid) {
    t.status_valid = true;
    t.status = u.status;
    t.status_target = u.target_block;
  }
  if (u.cycle_step_valid && keep_carr) {
    ++cycle_steps;
    __int128 phi = (__int128(ch.carr_cycles) << 32) | ch.carr_phase;
    phi += (__int128(u.cycle_step) << 32) + __int128(u.phase_step);
    ch.carr_phase = uint32_t(phi);
    ch.carr_cycles = uint64_t(phi >> 32) & csl::kCyclesMask;
  }
  ++updates_applied;
}

double Bench::nco_cycles(int channel, uint64_t sample) const {
  const csl::Channel &ch = model.channel(channel);
  // The context holds the next block's first sample
  const uint64_t first = 16 * uint64_t(block_ + 1);
  int64_t cycles = int64_t(ch.carr_cycles << 24) >> 24;
  double value = double(cycles) + double(ch.carr_phase) / kTwo32;
  value -= double(int64_t(first) - int64_t(sample)) * double(int32_t(ch.carr_freq)) / kTwo32;
  return value;
}

// PCPC residual in effect at a sample, either as the measurement record
// carries it (cycles moved into CARR_CYCLES plus RESIDUAL) or extrapolated here
double Bench::residual_cycles(int channel, uint64_t sample, bool as_measured) const {
  const Tracked &t = channels_[channel];
  if (!t.status_valid) return 0.0;
  const int64_t elapsed = int64_t(sample) - 16 * int64_t(t.status_target);
  if (as_measured) {
    const csl::MeasuredCarrier c = csl::measured_carrier(t.status.residual_phase, t.status.residual_rate, uint64_t(elapsed), 0);
    const int64_t whole = int64_t(c.cycles << 24) >> 24;
    return double(whole) + double(c.residual) / kTwo32;
  }
  const int64_t phase = int64_t(t.status.residual_phase) + int64_t(int32_t(t.status.residual_rate)) * elapsed;
  return double(phase) / kTwo32;
}

void Bench::measure(int channel, uint64_t sample) {
  Tracked &t = channels_[channel];
  const auto &sat = satellite(channel);
  const csl::Channel &ch = model.channel(channel);
  const double signal = generator.carrier_cycles(sat, sample) - t.base_cycles - nco_cycles(channel, sample);
  const double phase = signal - residual_cycles(channel, sample, true);
  t.unwrapped_sum += signal - residual_cycles(channel, sample, false);
  const double nco_code = double(ch.code_chip) + double(ch.code_frac) / kTwo32;
  const double code = wrap(generator.code_position(sat, sample) - nco_code, double(t.code_len));
  t.error_sum += phase;
  t.code_sum += code;
  t.error_count += 1;
}

void Bench::after_slot(int channel, BlockEntries &out, size_t dumps_before, size_t markers_before) {
  Tracked &t = channels_[channel];
  const csl::Channel &ch = model.channel(channel);

  // Start marker
  const csl::QueueEntry *start = nullptr;
  for (size_t k = markers_before; k < model.chain.size(); ++k) {
    if (model.chain[k].entry.start_marker) start = &model.chain[k].entry;
  }
  if (start) {
    const csl::QueueEntry &m = *start;
    csl::DumpEntry e;
    e.start_marker = true;
    e.channel = uint8_t(channel);
    e.generation = m.generation;
    e.boundary = 16 * m.block;
    e.start_phase = m.start_phase;
    e.carr_freq = m.carr_freq;
    e.code_rate = m.code_rate;
    e.interval_epochs = ch.setup.interval_epochs;
    e.one_bit = ch.setup.one_bit;
    csl::Marker marker;
    marker.mask = uint16_t((1u << csl::kLoopFields) - 1);
    marker.sync_cfg = t.sync_cfg;
    marker.loop_cfg = t.loop_cfg;
    csl::encode_marker(e, marker);
    out.entries.push_back(e);
    t.generation = m.generation;
    t.version = false;
    t.wrote_carr = false;
    t.wrote_rate = false;
    t.commit_mask = 0;
  } else if (t.active && ch.setup_version != t.version) {
    // Apply marker of a commit applied in this slot
    for (int w = 0; w < 8; ++w) {
      if ((t.commit_mask >> (csl::kLoopFieldFirst + w)) & 1) t.loop_cfg[size_t(w)] = t.commit_loop[size_t(w)];
    }
    csl::DumpEntry e;
    e.apply_marker = true;
    e.channel = uint8_t(channel);
    e.generation = ch.generation;
    e.setup_version = ch.setup_version;
    e.boundary = 16 * uint64_t(block_);
    e.carr_freq = ch.carr_freq;
    e.code_rate = ch.code_rate;
    e.interval_epochs = ch.setup.interval_epochs;
    e.one_bit = ch.setup.one_bit;
    csl::Marker marker;
    marker.mask = t.commit_mask;
    marker.sync_cfg = t.sync_cfg;
    marker.loop_cfg = t.loop_cfg;
    csl::encode_marker(e, marker);
    out.entries.push_back(e);
    t.version = ch.setup_version;
    t.wrote_carr = (t.commit_mask & 0x01) != 0;
    t.wrote_rate = (t.commit_mask & 0x02) != 0;
    t.commit_mask = 0;
  }

  // Dump
  if (model.dump_records.size() > dumps_before) {
    const csl::DumpFields f = model.dump_records.back().dump();
    csl::DumpEntry e;
    e.channel = f.channel;
    e.generation = f.generation;
    e.setup_version = f.setup_version;
    e.last = f.last;
    e.first = f.first;
    e.saturated = f.saturated;
    e.freq_committed = f.freq_commit;
    e.boundary = f.boundary;
    for (int c = 0; c < csl::kCorrelators; ++c) {
      e.sums[size_t(c)].i = f.sums[c][0];
      e.sums[size_t(c)].q = f.sums[c][1];
    }
    e.start_phase = f.start_phase;
    e.carr_freq = ch.carr_freq;
    e.code_rate = ch.code_rate;
    e.interval_epochs = ch.setup.interval_epochs;
    e.one_bit = ch.setup.one_bit;
    out.entries.push_back(e);

    if (t.active && t.error_count > 0) {
      Tracking tr;
      tr.boundary = f.boundary;
      tr.phase_error = t.error_sum / t.error_count;
      tr.phase_error_unwrapped = t.unwrapped_sum / t.error_count;
      tr.code_error = t.code_sum / t.error_count;
      tr.freq_error = signal_doppler(channel, f.boundary) - double(int32_t(ch.carr_freq)) / kTwo32 * kFs;
      t.history.push_back(tr);
    }
    t.error_sum = 0.0;
    t.unwrapped_sum = 0.0;
    t.code_sum = 0.0;
    t.error_count = 0;
  }

  if (t.active && (ch.state == csl::ChannelState::Running || ch.state == csl::ChannelState::Stopping)) {
    measure(channel, 16 * uint64_t(block_ + 1));
  }
  if (ch.state == csl::ChannelState::Stopped) t.active = false;
}

BlockEntries Bench::run_block() {
  feed_block();
  BlockEntries out;
  out.block = block_;
  // Channels the bench never started are swept in passing
  for (int c = 0; c < csl::kChannels; ++c) {
    if (channels_[c].satellite < 0) continue;
    before_slot(c);
    const size_t dumps = model.dump_records.size();
    const size_t markers = model.chain.size();
    model.advance(position(block_, c + 1));
    after_slot(c, out, dumps, markers);
  }
  model.advance(position(block_, csl::kChannels));
  // Keep the model's record lists short
  model.dump_records.clear();
  model.chain.clear();
  block_ += 1;
  return out;
}

}  // namespace loopbench
