#include "csl_model.h"

#include <algorithm>
#include <cstdlib>
#include <stdexcept>
#include <string>

namespace csl {

namespace {

uint32_t parity(uint32_t value) {
  return static_cast<uint32_t>(__builtin_parity(value));
}

uint32_t low_mask(int bits) {
  return bits >= 32 ? 0xFFFFFFFFu : ((1u << bits) - 1u);
}

void put(uint8_t *bytes, int offset, uint64_t value, int count) {
  for (int i = 0; i < count; ++i) bytes[offset + i] = uint8_t(value >> (8 * i));
}

uint64_t get(const uint8_t *bytes, int offset, int count) {
  uint64_t value = 0;
  for (int i = 0; i < count; ++i) value |= uint64_t(bytes[offset + i]) << (8 * i);
  return value;
}

int32_t saturate(int64_t value, bool &clipped) {
  constexpr int64_t kMax = (1 << 23) - 1;
  constexpr int64_t kMin = -(1 << 23);
  if (value > kMax) {
    clipped = true;
    return int32_t(kMax);
  }
  if (value < kMin) {
    clipped = true;
    return int32_t(kMin);
  }
  return int32_t(value);
}

}  // namespace

// Records

uint64_t Record::word(int index) const { return get(bytes, 8 * index, 8); }

DumpFields Record::dump() const { return decode_dump(*this); }

MeasFields Record::meas() const { return decode_meas(*this); }

ShapeFields Record::shape() const { return decode_shape(*this); }

DumpFields decode_dump(const Record &record) {
  const uint8_t *b = record.bytes;
  DumpFields f{};
  f.type = b[0];
  f.channel = b[1] & 0x7F;
  f.generation = b[2] & 3;
  f.setup_version = (b[2] >> 2) & 1;
  f.last = (b[2] >> 3) & 1;
  f.saturated = (b[2] >> 4) & 1;
  f.freq_commit = (b[2] >> 5) & 1;
  f.first = (b[2] >> 6) & 1;
  f.gap = (b[2] >> 7) & 1;
  f.aligned = b[3] & 1;
  f.shape = (b[3] >> 1) & 1;
  f.seq = uint32_t(get(b, 4, 4));
  f.boundary = get(b, 8, 8);
  for (int c = 0; c < kCorrelators; ++c) {
    for (int part = 0; part < 2; ++part) {
      uint32_t raw = uint32_t(get(b, 16 + 6 * c + 3 * part, 3));
      f.sums[c][part] = int32_t(raw << 8) >> 8;
    }
  }
  f.start_phase = uint32_t(get(b, 52, 4));
  f.phase_err = uint16_t(get(b, 56, 2));
  f.code_err = uint16_t(get(b, 58, 2));
  f.cn0 = uint16_t(get(b, 60, 2));
  f.lock = uint16_t(get(b, 62, 2));
  return f;
}

ShapeFields decode_shape(const Record &record) {
  const uint8_t *b = record.bytes;
  ShapeFields f{};
  f.type = b[0];
  f.channel = b[1] & 0x7F;
  f.generation = b[2] & 3;
  f.setup_version = (b[2] >> 2) & 1;
  f.partial = (b[2] >> 3) & 1;
  f.tap_saturated = b[3];
  f.seq = uint32_t(get(b, 4, 4));
  f.first = int8_t(b[8]);
  f.step = b[9] & 0x3F;
  for (int t = 0; t < kShapeTaps; ++t) {
    for (int part = 0; part < 2; ++part) {
      uint32_t raw = uint32_t(get(b, 16 + 6 * t + 3 * part, 3));
      f.sums[t][part] = int32_t(raw << 8) >> 8;
    }
  }
  return f;
}

ShapeSetup ShapeSetup::decode(uint32_t word) {
  ShapeSetup setup;
  setup.enable = word & 1;
  setup.first = int8_t(uint8_t(word >> 8));
  setup.step = uint8_t((word >> 16) & 0x3F);
  return setup;
}

uint32_t ShapeSetup::encode() const {
  return uint32_t(enable) | (uint32_t(uint8_t(first)) << 8) | (uint32_t(step & 0x3F) << 16);
}

bool ShapeSetup::legal() const {
  if (!enable) return true;
  return step >= 1 && step <= 32 && first >= -48 && first + 7 * int(step) <= 48;
}

MeasFields decode_meas(const Record &record) {
  const uint8_t *b = record.bytes;
  MeasFields f{};
  f.type = b[0];
  f.channel = b[1] & 0x7F;
  f.generation = b[2] & 3;
  f.state = (b[2] >> 2) & 7;
  f.seq = uint32_t(get(b, 4, 4));
  f.strobe = get(b, 8, 8);
  f.code_frac = uint32_t(get(b, 16, 4));
  f.code_chip = uint32_t(get(b, 20, 4)) & 0xFFFFF;
  f.epoch = uint32_t(get(b, 24, 4));
  f.code_rate = uint32_t(get(b, 28, 4));
  f.carr_phase = uint32_t(get(b, 32, 4));
  f.carr_freq = uint32_t(get(b, 36, 4));
  f.carr_cycles = get(b, 40, 5);
  f.cn0 = uint16_t(get(b, 48, 2));
  f.status = uint16_t(get(b, 50, 2));
  f.residual = uint32_t(get(b, 52, 4));
  f.strobe_index = uint32_t(get(b, 56, 4));
  return f;
}

// Fixed-point helpers

void Model::carrier_replica(uint32_t phase, bool one_bit, int &cos_value,
                            int &sin_value) {
  static const int kCos[8] = {7, 7, 6, 5, 4, 3, 2, 1};
  static const int kSin[8] = {1, 2, 3, 4, 5, 6, 7, 7};
  int index = int(phase >> 27);
  int base = index & 7;
  int c = kCos[base];
  int s = kSin[base];

  // cos(i + 8) = -sin(i), sin(i + 8) = cos(i)
  for (int quadrant = 0; quadrant < (index >> 3); ++quadrant) {
    int rotated_cos = -s;
    s = c;
    c = rotated_cos;
  }
  if (one_bit) {
    c = c < 0 ? -1 : 1;
    s = s < 0 ? -1 : 1;
  }
  cos_value = c;
  sin_value = s;
}

int64_t Model::round_shift(int64_t sum, int shift) {
  if (shift == 0) return sum;
  int64_t truncated = sum >> shift;
  int64_t remainder = sum - truncated * (int64_t(1) << shift);
  int64_t half = int64_t(1) << (shift - 1);
  if (remainder > half || (remainder == half && (truncated & 1))) return truncated + 1;
  return truncated;
}

// Construction and reset

Model::Model() { reset(); }

void Model::reset() {
  channels_ = {};
  queue_dropped = 0;
  staging_ = Staging{};
  code_mem_.assign(kCodeMemWords, 0);
  code_mem_written_.assign(kCodeMemWords, false);
  sample_count_ = 0;
  control_ = 0;
  ic_ctrl_ = 0xA02;
  threshold_ = 0xC0;
  ic_target_ = 0x2A4;
  ic_step_ = 4;
  occupancy_ = 0;
  occupancy_window_ = 0;
  proto_errors_ = 0;
  ic_i_ = IcPath{};
  ic_q_ = IcPath{};
  notch_ = {};
  notch_power_in = 0.0;
  notch_power_out = 0.0;
  blank_ctrl_ = 0;
  blank_thresh_ = 0x7FFF;
  blank_hold_ = 0;
  blank_count_ = 0;
  blocks_.clear();
  filling_ = ConditionedBlock{};
  next_block_ = 0;
  next_slot_ = 0;
  irq_status_ = 0;
  irq_unknown_ = 0;
  event_due_ = {};
  irq_enable_ = 0;
  err_status_ = 0;
  refuse_count_ = 0;
  cmd_result_ = 0;
  time_hi_ = 0;
  pps_ = Compare{};
  pps_.period = 38400000;
  stb_ = Compare{};
  stb_.period = 38400;
  pps_width_ = 38400;
  strobe_count_ = 0;
  strobe_last_ = 0;
  strobe_ = Strobe{};
  meas_busy_ = false;
  pps_pending_.clear();
  ctx_view_ = {};
  ctx_exact_ = true;
  dump_ring_ = Ring{};
  meas_ring_ = Ring{};
  dump_records.clear();
  meas_records.clear();
  chain.clear();
  if (dump_side) dump_side->reset();
  if (loop_unit) loop_unit->reset();
  if (acq_window) acq_window->reset();
  pps_samples.clear();
  last_read_mask = 0;
  last_resp_exact = true;
}

// Input conditioning

void Model::sample(int i4, int q4) { condition(i4, q4); }

void Model::protocol_error() {
  ++proto_errors_;
  err_status_ |= err::kInputProtocol;
}

void Model::condition(int i4, int q4) {
  const uint64_t n = sample_count_;
  const bool one_bit = ic_ctrl_ & 1;
  const bool dc_enable = (ic_ctrl_ >> 1) & 1;
  const bool servo_enable = (ic_ctrl_ >> 2) & 1;
  const int dc_shift = int((ic_ctrl_ >> 8) & 0xF);
  const int index = int(n % kBlockSamples);

  IcPath *paths[2] = {&ic_i_, &ic_q_};
  const int inputs[2] = {i4, q4};
  int32_t value[2];
  for (int p = 0; p < 2; ++p) {
    IcPath &path = *paths[p];
    int x = inputs[p];
    if (dc_enable) {
      // The estimate is subtracted on the half-LSB grid, so y stays on the levels
      int32_t d = path.acc >> 8;
      value[p] = 256 * x - ((d + 64) >> 7) * 128;
      int32_t next = path.acc + ((65536 * x - path.acc) >> dc_shift);
      // 24-bit two's complement register
      path.acc = int32_t(uint32_t(next) << 8) >> 8;
    } else {
      path.acc = 0;
      value[p] = 256 * x;
    }
    path.hist_window[uint32_t(x) & 0xF] += 1;
  }

  // Notches in series, then the blanker
  notch_power_in += double(value[0]) * value[0] + double(value[1]) * value[1];
  run_notch(notch_[0], value[0], value[1]);
  run_notch(notch_[1], value[0], value[1]);
  notch_power_out += double(value[0]) * value[0] + double(value[1]) * value[1];
  bool blank = false;
  if (blank_ctrl_ & 1) {
    const uint32_t level = uint32_t(std::abs(value[0]) + std::abs(value[1]));
    if (level >= blank_thresh_) {
      blank = true;
      blank_hold_ = (blank_ctrl_ >> 8) & 0xFF;
    } else if (blank_hold_ > 0) {
      blank = true;
      blank_hold_ -= 1;
    }
  } else {
    blank_hold_ = 0;
  }
  if (blank) {
    value[0] = 0;
    value[1] = 0;
    blank_count_ += 1;
  }
  if (on_conditioned) on_conditioned(n, value[0], value[1], blank);

  uint8_t sign[2];
  uint8_t mag[2];
  for (int p = 0; p < 2; ++p) {
    const int32_t y = value[p];
    sign[p] = y < 0;
    int32_t magnitude = y < 0 ? -y : y;
    mag[p] = (!one_bit && magnitude >= int32_t(threshold_)) ? 1 : 0;
    occupancy_window_ += mag[p];
  }

  filling_.index = n / kBlockSamples;
  filling_.sign_i[index] = sign[0];
  filling_.mag_i[index] = mag[0];
  filling_.sign_q[index] = sign[1];
  filling_.mag_q[index] = mag[1];
  filling_.blank[index] = blank;
  if (index == kBlockSamples - 1) {
    blocks_.push_back(filling_);
    filling_ = ConditionedBlock{};
  }

  // Servo window end
  if (n % 1024 == 1023) {
    if (servo_enable && !one_bit) {
      if (occupancy_window_ > ic_target_) {
        threshold_ = std::min<uint32_t>(threshold_ + ic_step_, 4095);
      } else if (occupancy_window_ < ic_target_) {
        threshold_ = threshold_ >= ic_step_ ? threshold_ - ic_step_ : 0;
      }
    }
    occupancy_ = occupancy_window_;
    occupancy_window_ = 0;
    for (IcPath *path : paths) {
      path->hist = path->hist_window;
      path->hist_window = {};
    }
  }

  // PPS compare
  if (pps_.armed && pps_.armed_compare == n) {
    irq_status_ |= irq::kPps;
    pps_samples.push_back(n);
    pps_pending_.push_back(n);
    if (pps_.periodic) {
      pps_.armed_compare += pps_.armed_period;
    } else {
      pps_.armed = false;
    }
  }

  ++sample_count_;
}

namespace {

int32_t clamp_bits(int64_t value, int bits) {
  const int64_t high = (int64_t(1) << (bits - 1)) - 1;
  return int32_t(std::min(std::max(value, -high - 1), high));
}

}  // namespace

void Model::run_notch(Notch &notch, int32_t &value_i, int32_t &value_q) {
  const bool enable = notch.ctrl & 1;
  const bool freeze = (notch.ctrl >> 1) & 1;
  const int pole = int((notch.ctrl >> 4) & 7);
  const int step = int((notch.ctrl >> 8) & 0xF);
  if (!enable) {
    notch.z_r = notch.z_i = 0;
    notch.a_i = notch.a_q = 0;
    return;
  }

  // Prediction from the previous sample's state
  const int64_t w_i = (int64_t(notch.z_r) * notch.a_i - int64_t(notch.z_i) * notch.a_q) >> 14;
  const int64_t w_q = (int64_t(notch.z_r) * notch.a_q + int64_t(notch.z_i) * notch.a_i) >> 14;
  const int32_t out_i = clamp_bits(value_i - (w_i >> pole), 14);
  const int32_t out_q = clamp_bits(value_q - (w_q >> pole), 14);
  const int s_i = notch.a_i >= 0 ? 1 : -1;
  const int s_q = notch.a_q >= 0 ? 1 : -1;
  notch.a_i = clamp_bits(value_i + w_i - (w_i >> pole), 20);
  notch.a_q = clamp_bits(value_q + w_q - (w_q >> pole), 20);
  if (!freeze) {
    const int64_t t_r = int64_t(out_i) * s_i + int64_t(out_q) * s_q;
    const int64_t t_i = int64_t(out_q) * s_i - int64_t(out_i) * s_q;
    notch.z_r = clamp_bits(notch.z_r + (t_r >> step), 16);
    notch.z_i = clamp_bits(notch.z_i + (t_i >> step), 16);
  }
  value_i = out_i;
  value_q = out_q;
}

// Schedule

const ConditionedBlock &Model::block_at(int64_t block) const {
  for (const ConditionedBlock &b : blocks_) {
    if (int64_t(b.index) == block) return b;
  }
  throw std::runtime_error("csl::Model: sweep of block " + std::to_string(block) +
                           " before its 16 samples arrived");
}

void Model::advance(Position when) {
  const int slot = std::min(std::max(when.sweep_slot, 0), kChannels);
  while (next_block_ < when.sweep_block ||
         (next_block_ == when.sweep_block && next_slot_ < slot)) {
    process_slot(next_block_, next_slot_);
    if (++next_slot_ == kChannels) {
      next_slot_ = 0;
      while (!blocks_.empty() && int64_t(blocks_.front().index) <= next_block_) {
        blocks_.pop_front();
      }
      ++next_block_;
    }
  }
}

void Model::meas_done(Position when) {
  advance(when);
  meas_busy_ = false;
}

void Model::sweep_start(int64_t block) {
  strobe_ = Strobe{};
  bool candidate = false;
  uint64_t sample = 0;

  while (!pps_pending_.empty() && int64_t(pps_pending_.front() / kBlockSamples) < block) {
    pps_pending_.pop_front();
  }
  if (stb_.armed) {
    if (stb_.on_pps) {
      if (!pps_pending_.empty() &&
          int64_t(pps_pending_.front() / kBlockSamples) == block) {
        candidate = true;
        sample = pps_pending_.front();
        pps_pending_.pop_front();
      }
    } else if (int64_t(stb_.armed_compare / kBlockSamples) == block) {
      candidate = true;
      sample = stb_.armed_compare;
    }
  }
  if (!candidate) return;

  if (meas_busy_) {
    refuse(err::kStrobeRefused);
  } else {
    strobe_.valid = true;
    strobe_.sample = sample;
    strobe_.index = strobe_count_++;
    strobe_last_ = sample;
    irq_status_ |= irq::kStrobe;
    if (meas_ring_.enable) {
      meas_busy_ = true;
    } else {
      err_status_ |= err::kMeasDrop;
    }
  }
  if (!stb_.on_pps) {
    if (stb_.periodic) {
      stb_.armed_compare += stb_.armed_period;
    } else {
      stb_.armed = false;
    }
  }
}

uint32_t Model::status_word(const Channel &ch) const {
  return uint32_t(ch.state) | (uint32_t(ch.generation) << 4) |
         (uint32_t(ch.commit.pending) << 8) | (uint32_t(ch.abort_pending) << 9) |
         (uint32_t(ch.setup_version) << 10) | (uint32_t(ch.last_result) << 12);
}

bool Model::slot_visible(const Channel &ch, Position when, int64_t delay) const {
  if (when.sweep_cycle < 0 || when.sweep_block > ch.slot_block) return true;
  return when.sweep_block == ch.slot_block && when.sweep_cycle >= ch.slot_index + delay;
}

void Model::finish_change(Channel &ch) {
  if (!ch.change_pending) return;
  ch.change_pending = false;
  // Stopping ends an abort that is still pending
  if (ch.state == ChannelState::Stopped) ch.abort_pending = false;
}

void Model::settle(Channel &ch, Position when) {
  if (slot_visible(ch, when, kWritebackVisible)) finish_change(ch);
}

ChannelState Model::host_state(const Channel &ch, Position when) const {
  if (ch.change_pending && !slot_visible(ch, when, kWritebackVisible)) return ch.change_from;
  return ch.state;
}

void Model::process_slot(int64_t block, int slot) {
  if (slot == 0) sweep_start(block);
  Channel &ch = channels_[slot];
  const bool strobe = strobe_.valid;
  // The previous block's writeback has landed by this read
  finish_change(ch);
  ch.slot_block = block;
  ch.slot_index = slot;
  ch.status_before = status_word(ch);
  ch.armed_in_slot = false;

  if (ch.state == ChannelState::Stopped) {
    if (strobe) emit_meas(ch, slot, ch.state, false, nullptr, nullptr, nullptr, 0);
    return;
  }

  // Abort acts at the slot read
  if (ch.abort_pending) {
    ch.state = ChannelState::Stopped;
    ch.abort_pending = false;
    ch.commit = CommitEntry{};
    ch.update_post.valid = false;
    ch.align_post.valid = false;
    if (strobe) emit_meas(ch, slot, ch.state, false, nullptr, nullptr, nullptr, 0);
    return;
  }

  if (ch.state == ChannelState::Armed) {
    if (uint64_t(block) < ch.start_block) {
      if (strobe) emit_meas(ch, slot, ch.state, false, nullptr, nullptr, nullptr, 0);
      return;
    }
    ch.state = ChannelState::WaitEpoch;
    ch.armed_in_slot = true;
    ch.epoch_at_first = ch.code_chip == 0 && ch.code_frac < ch.code_rate;
    ch.epoch_index = -1;
    QueueEntry marker;
    marker.start_marker = true;
    marker.block = uint64_t(block);
    marker.start_phase = ch.carr_phase;
    marker.mask = mask_bits();
    push_entry(ch, marker, nullptr);
  }

  // Pending commit, one block after an interval boundary
  bool applied = false;
  uint16_t applied_mask = 0;
  if (ch.boundary_seen) {
    ch.boundary_seen = false;
    if (ch.commit.pending) {
      const CommitEntry &entry = ch.commit;
      if (entry.mask & 0x01) ch.carr_freq = entry.carr_freq;
      if (entry.mask & 0x02) ch.code_rate = entry.code_rate;
      if (entry.mask & 0x04) {
        ch.setup.offset_early = entry.offset_early;
        ch.setup.offset_very_early = entry.offset_very_early;
      }
      if (entry.mask & 0x08) {
        ch.setup.interval_epochs = entry.interval_epochs;
        ch.setup.align = entry.align;
        ch.setup.sum_shift = entry.sum_shift;
      }
      if (entry.mask & 0x10) ch.setup.one_bit = entry.one_bit;
      for (int w = 0; w < kLoopSetupWords; ++w) {
        if (entry.mask & (1u << (field::kLoopShift + w))) ch.setup.loop_cfg[w] = entry.loop_cfg[w];
      }
      if (entry.mask & field::kSync) ch.setup.sync_cfg = entry.sync_cfg;
      // The open interval ran its first samples under the old tap setup
      if (entry.mask & field::kShape) {
        ch.setup.shape = entry.shape;
        ch.tap_partial = true;
      }
      if (entry.mask & 0x03) ch.freq_committed = true;
      if (entry.mask & (field::kInterval | field::kSync)) {
        ch.aligned = false;
        ch.align_pending = false;
        ch.align_version = !ch.align_version;
      }
      ch.commit_wrote_carr = entry.mask & field::kCarrFreq;
      ch.commit_wrote_rate = entry.mask & field::kCodeRate;
      ch.setup_version = !ch.setup_version;
      applied_mask = entry.mask;
      applied = true;
      ch.commit = CommitEntry{};
    }
  }

  // The apply marker carries the words after the commit and any update merged
  // in the same slot
  apply_posts(ch, block);
  if (applied) {
    QueueEntry marker;
    marker.apply_marker = true;
    marker.block = uint64_t(block);
    marker.mask = applied_mask;
    push_entry(ch, marker, nullptr);
  }

  run_channel(ch, slot, block_at(block), ch.state);
}

// Sweep of one channel over one block

void Model::run_channel(Channel &ch, int index, const ConditionedBlock &block,
                        ChannelState slot_state) {
  const uint64_t length = ch.setup.code_len;
  const uint64_t period = length << 32;

  uint64_t position[kBlockSamples + 1];
  uint32_t phase[kBlockSamples];
  uint64_t cycles[kBlockSamples];
  const uint64_t start = (uint64_t(ch.code_chip) << 32) | ch.code_frac;
  for (int k = 0; k <= kBlockSamples; ++k) position[k] = start + uint64_t(k) * ch.code_rate;
  const int64_t freq = int32_t(ch.carr_freq);
  for (int k = 0; k < kBlockSamples; ++k) {
    int64_t sum = int64_t(ch.carr_phase) + k * freq;
    phase[k] = uint32_t(sum);
    cycles[k] = (ch.carr_cycles + uint64_t(sum >> 32)) & kCyclesMask;
  }

  // Epoch sample
  int epoch = -1;
  if (ch.epoch_at_first) {
    epoch = 0;
  } else {
    for (int k = 1; k < kBlockSamples; ++k) {
      if (position[k - 1] < period && period <= position[k]) {
        epoch = k;
        break;
      }
    }
  }

  const bool running = ch.state == ChannelState::Running ||
                       ch.state == ChannelState::Stopping;
  const uint32_t old_epoch_count = ch.epoch_count;
  uint32_t new_epoch_count = old_epoch_count;
  std::array<std::array<int64_t, 2>, kCorrelators> sums{};
  std::array<std::array<int64_t, 2>, kShapeTaps> tap_sums{};
  const uint64_t first_sample = block.index * kBlockSamples;

  if (ch.state == ChannelState::WaitEpoch) {
    if (epoch >= 0) {
      // Arm epoch
      ch.change_pending = true;
      ch.change_from = ChannelState::WaitEpoch;
      ch.state = ChannelState::Running;
      ch.epoch_count = 0;
      ch.interval_count = 0;
      ch.first_interval = true;
      ch.saturated = false;
      ch.start_phase = phase[epoch];
      ch.boundary_seen = true;
      ch.chips = ChipStream{};
      ch.epoch_index = 0;
      ch.interval_start = first_sample + uint64_t(epoch);
      ch.interval_samples = uint64_t(kBlockSamples - epoch);
      int64_t epoch_chip = epoch == 0 ? 0 : -int64_t(length);
      correlate(ch, block, position, phase, epoch, kBlockSamples, epoch_chip, sums, tap_sums);
      accumulate(ch, sums, tap_sums, true);
    }
  } else if (running) {
    const int64_t first_epoch = ch.epoch_index + (epoch == 0 ? 1 : 0);
    const int64_t epoch_chip = first_epoch * int64_t(length);
    bool closes = false;
    bool aligns = false;
    if (epoch >= 0) {
      new_epoch_count = old_epoch_count + 1;
      ch.interval_count += 1;
      // Before alignment a bit- or secondary-aligned channel runs 1-epoch
      // intervals for the dump side
      const bool searching = units.sync && ch.setup.align != 0 && !ch.aligned;
      closes = searching || ch.interval_count >= ch.setup.interval_epochs;
      aligns = units.sync && ch.align_pending &&
               (uint64_t(block.index) > ch.align_block || epoch > 0);
    }
    const int split = closes ? epoch : kBlockSamples;

    // Closing or only segment
    correlate(ch, block, position, phase, 0, split, epoch_chip, sums, tap_sums);
    ch.interval_samples += uint64_t(split);
    accumulate(ch, sums, tap_sums, false);
    ch.epoch_count = new_epoch_count;

    if (closes) {
      const bool last = ch.state == ChannelState::Stopping;
      emit_dump(ch, index, first_sample + uint64_t(epoch), last, first_epoch + (epoch > 0 ? 1 : 0));
      ch.interval_count = 0;
      ch.first_interval = false;
      ch.freq_committed = false;
      ch.saturated = false;
      if (last) {
        ch.change_pending = true;
        ch.change_from = ChannelState::Stopping;
        ch.state = ChannelState::Stopped;
      } else {
        if (aligns) {
          ch.aligned = true;
          ch.align_pending = false;
        }
        ch.boundary_seen = true;
        ch.start_phase = phase[epoch];
        ch.interval_start = first_sample + uint64_t(epoch);
        ch.interval_samples = uint64_t(kBlockSamples - epoch);
        sums = {};
        tap_sums = {};
        correlate(ch, block, position, phase, epoch, kBlockSamples, epoch_chip, sums, tap_sums);
        accumulate(ch, sums, tap_sums, true);
      }
    }
    ch.epoch_index = first_epoch + ((epoch > 0) ? 1 : 0);
  }

  // Measurement at the strobe sample
  if (strobe_.valid) {
    int k = int(strobe_.sample % kBlockSamples);
    uint32_t count = 0;
    if (running && epoch >= 0 && k >= epoch) {
      count = new_epoch_count;
    } else if (running) {
      count = old_epoch_count;
    }
    emit_meas(ch, index, slot_state, true, &position[k], &phase[k], &cycles[k], count);
  }

  // Context for the next block
  uint64_t next = position[kBlockSamples];
  ch.epoch_at_first = position[kBlockSamples - 1] < period && period <= next;
  if (next >= period) next -= period;
  ch.code_chip = uint32_t(next >> 32);
  ch.code_frac = uint32_t(next);
  int64_t sum = int64_t(ch.carr_phase) + kBlockSamples * freq;
  ch.carr_phase = uint32_t(sum);
  ch.carr_cycles = (ch.carr_cycles + uint64_t(sum >> 32)) & kCyclesMask;
}

void Model::correlate(Channel &ch, const ConditionedBlock &block,
                      const uint64_t *position, const uint32_t *phase, int first,
                      int end, int64_t epoch_chip,
                      std::array<std::array<int64_t, 2>, kCorrelators> &sums,
                      std::array<std::array<int64_t, 2>, kShapeTaps> &tap_sums) {
  const Setup &setup = ch.setup;
  const int64_t offsets[kCorrelators] = {
      int64_t(setup.offset_very_early), int64_t(setup.offset_early), 0,
      -int64_t(setup.offset_early), -int64_t(setup.offset_very_early), 0};
  const int boc = setup.boc_log2;
  const bool taps = setup.shape.enable;

  for (int k = first; k < end; ++k) {
    if (block.blank[k]) continue;
    int v_i = (block.sign_i[k] ? -1 : 1) * ((block.mag_i[k] && !setup.one_bit) ? 3 : 1);
    int v_q = (block.sign_q[k] ? -1 : 1) * ((block.mag_q[k] && !setup.one_bit) ? 3 : 1);
    int c, s;
    carrier_replica(phase[k], setup.one_bit, c, s);
    int w_i = v_i * c + v_q * s;
    int w_q = v_q * c - v_i * s;

    for (int o = 0; o < kCorrelators; ++o) {
      int64_t x = int64_t(position[k]) + offsets[o] * (int64_t(1) << 27);
      int64_t chip = epoch_chip + (x >> 32);
      int r = chip_value(ch, chip, o == kCorrelators - 1);
      if (boc > 0 && ((uint64_t(x) >> (32 - boc)) & 1)) r = -r;
      sums[o][0] += int64_t(w_i) * r;
      sums[o][1] += int64_t(w_q) * r;
    }

    // Shape taps on the pilot
    if (!taps) continue;
    for (int t = 0; t < kShapeTaps; ++t) {
      int64_t x = int64_t(position[k]) + int64_t(setup.shape.offset(t)) * (int64_t(1) << 27);
      int64_t chip = epoch_chip + (x >> 32);
      int r = chip_value(ch, chip, false);
      if (boc > 0 && ((uint64_t(x) >> (32 - boc)) & 1)) r = -r;
      tap_sums[t][0] += int64_t(w_i) * r;
      tap_sums[t][1] += int64_t(w_q) * r;
    }
  }
}

// Shifted segment sums into the accumulators. A block with the taps off leaves
// the tap accumulators and flags at 0.
void Model::accumulate(Channel &ch, const std::array<std::array<int64_t, 2>, kCorrelators> &sums,
                       const std::array<std::array<int64_t, 2>, kShapeTaps> &tap_sums, bool opens) {
  const int shift = ch.setup.sum_shift;
  for (int c = 0; c < kCorrelators; ++c) {
    for (int part = 0; part < 2; ++part) {
      bool clipped = false;
      const int64_t base = opens ? 0 : ch.acc[c][part];
      ch.acc[c][part] = saturate(base + round_shift(sums[c][part], shift), clipped);
      ch.saturated |= clipped;
    }
  }

  if (opens) {
    ch.tap_saturated = 0;
    ch.tap_partial = false;
  }
  if (!ch.setup.shape.enable) {
    ch.tap_acc = {};
    ch.tap_saturated = 0;
    return;
  }
  for (int t = 0; t < kShapeTaps; ++t) {
    for (int part = 0; part < 2; ++part) {
      bool clipped = false;
      const int64_t base = opens ? 0 : ch.tap_acc[t][part];
      ch.tap_acc[t][part] = saturate(base + round_shift(tap_sums[t][part], shift), clipped);
      if (clipped) ch.tap_saturated |= uint8_t(1u << t);
    }
  }
}

// Code streams

int Model::chip_value(Channel &ch, int64_t chip, bool data) {
  if (chip < 0) return 0;
  ChipStream &stream = ch.chips;
  while (stream.next_chip <= chip) produce_chip(ch);
  if (chip < stream.next_chip - ChipStream::kWindow) {
    throw std::runtime_error("csl::Model: chip window passed");
  }
  int slot = int(chip % ChipStream::kWindow);
  int value = data ? stream.data[slot] : stream.pilot[slot];

  // Secondary code of the chip's epoch
  const Setup &setup = ch.setup;
  const uint32_t length = data ? setup.sec_data_len : setup.sec_pilot_len;
  if (length == 0 || value == 0) return value;
  const uint32_t bit = secondary_index(ch, chip / int64_t(setup.code_len), data);
  const std::array<uint32_t, 4> &code = data ? setup.sec_data : setup.sec_pilot;
  return ((code[bit / 32] >> (bit % 32)) & 1) ? -value : value;
}

void Model::produce_chip(Channel &ch) {
  const Setup &setup = ch.setup;
  ChipStream &stream = ch.chips;
  const int64_t m = stream.next_chip;
  const int64_t length = setup.code_len;
  const int64_t i = m % length;
  const bool odd = i & 1;

  // LFSR 0 owns odd chips and LFSR 1 even chips under multiplexing
  bool owns[2] = {!setup.mux || odd, !setup.mux || !odd};
  const int64_t own_chip = setup.mux ? (i >> 1) : i;
  for (int r = 0; r < 2; ++r) {
    const LfsrSetup &lfsr = setup.lfsr[r];
    uint32_t mask = low_mask(lfsr.stages);
    bool load = m == 0 || (owns[r] && own_chip == 0 && lfsr.epoch_reset);
    if (load) {
      stream.state[r] = lfsr.init & mask;
      stream.count[r] = 0;
    }
  }

  uint32_t pilot_bit = 0;
  uint32_t data_bit = 0;
  for (int r = 0; r < 2; ++r) {
    const LfsrSetup &lfsr = setup.lfsr[r];
    uint32_t mask = low_mask(lfsr.stages);
    pilot_bit ^= parity(stream.state[r] & lfsr.mask_pilot & mask);
    data_bit ^= parity(stream.state[r] & lfsr.mask_data & mask);
  }

  // Memory codes
  const uint64_t g = uint64_t(own_chip);
  if (setup.pilot_mem && setup.data_mem) {
    uint32_t word = code_mem_[(setup.mem_base_pilot + (g >> 4)) % kCodeMemWords];
    pilot_bit = (word >> (g % 16)) & 1;
    data_bit = (word >> (16 + g % 16)) & 1;
  } else if (setup.pilot_mem) {
    uint32_t word = code_mem_[(setup.mem_base_pilot + (g >> 5)) % kCodeMemWords];
    pilot_bit = (word >> (g % 32)) & 1;
  } else if (setup.data_mem) {
    uint32_t word = code_mem_[(setup.mem_base_data + (g >> 5)) % kCodeMemWords];
    data_bit = (word >> (g % 32)) & 1;
  }

  int slot = int(m % ChipStream::kWindow);
  stream.pilot[slot] = (setup.mux && !odd) ? 0 : (pilot_bit ? -1 : 1);
  stream.data[slot] = (setup.mux && odd) ? 0 : (data_bit ? -1 : 1);

  // Step the owners
  for (int r = 0; r < 2; ++r) {
    if (!owns[r]) continue;
    const LfsrSetup &lfsr = setup.lfsr[r];
    const int n = lfsr.stages;
    uint32_t mask = low_mask(n);
    uint32_t taps = lfsr.taps & mask;
    uint32_t s = stream.state[r];
    if (lfsr.short_len != 0 && stream.count[r] + 1 == lfsr.short_len) {
      stream.state[r] = lfsr.init & mask;
      stream.count[r] = 0;
      continue;
    }
    if (n == 0) {
      s = 0;
    } else if (lfsr.galois) {
      s = (s >> 1) ^ ((s & 1) ? taps : 0);
    } else {
      s = (s >> 1) | (parity(s & taps) << (n - 1));
    }
    stream.state[r] = s & mask;
    stream.count[r] += 1;
  }
  stream.next_chip = m + 1;
}

std::vector<int8_t> Model::generator_chips(const Setup &setup, bool data,
                                           int64_t count) {
  Channel scratch;
  scratch.setup = setup;
  std::vector<int8_t> chips;
  chips.reserve(size_t(count));
  for (int64_t m = 0; m < count; ++m) chips.push_back(int8_t(chip_value(scratch, m, data)));
  return chips;
}

// Ring records

Record Model::ring_record(Ring &ring) {
  Record record{};
  record.ring_enabled = ring.enable;
  record.ring_session = ring.session;
  put(record.bytes, 4, ring.seq, 4);
  ring.seq += 1;
  if (!ring.enable) ring.dropped += 1;
  return record;
}

// Dump chain

void Model::raise_event(uint32_t bit, uint64_t block) {
  irq_status_ |= bit;
  const int slot = bit == irq::kAcqDone ? 0 : bit == irq::kLoopEvent ? 1 : 2;
  event_due_[slot] = std::max(event_due_[slot], block + kUpdateDelay);
}

void Model::push_entry(Channel &ch, QueueEntry &entry, Record *record) {
  entry.channel = int(&ch - channels_.data());
  entry.generation = ch.generation;
  entry.setup_version = ch.setup_version;
  if (entry.marker()) {
    entry.loop_cfg = ch.setup.loop_cfg;
    entry.sync_cfg = ch.setup.sync_cfg;
    entry.boundary = kBlockSamples * entry.block;
    entry.carr_freq = ch.carr_freq;
    entry.code_rate = ch.code_rate;
    entry.start_phase = ch.carr_phase;
  }

  // Dump side, then the loops; markers and last dumps post nothing
  bool align_post = false;
  Alignment align;
  SyncResult sync;
  if (units.sync && dump_side) sync = dump_side->process(entry, align_post, align);
  bool update_post = false;
  PostedUpdate update;
  LoopOutput loop;
  if (units.loop && loop_unit) loop = loop_unit->process(entry, sync, update_post, update);
  // A later post replaces an earlier one of the same kind
  const bool may_post = !entry.marker() && !entry.last;
  PendingPost post;
  post.valid = true;
  post.target_block = entry.block + kUpdateDelay;
  post.generation = entry.generation;
  post.setup_version = entry.setup_version;
  post.align = align;
  post.update = update;
  if (may_post && align_post) ch.align_post = post;
  if (may_post && update_post) ch.update_post = post;
  if (!entry.marker()) {
    if (sync.sync_event) raise_event(irq::kSyncEvent, entry.block);
    if (loop.event) raise_event(irq::kLoopEvent, entry.block);
  }

  if (record) {
    put(record->bytes, 56, loop.phase_err, 2);
    put(record->bytes, 58, loop.code_err, 2);
    put(record->bytes, 60, loop.cn0, 2);
    put(record->bytes, 62, loop.flags, 2);
  }
  if (keep_chain) chain.push_back(ChainRecord{entry, sync, loop});
}

// Posts due in this block act at its first sample, after a commit applied in
// the same slot
void Model::apply_posts(Channel &ch, int64_t block) {
  for (PendingPost *entry : {&ch.update_post, &ch.align_post}) {
    if (!entry->valid || int64_t(entry->target_block) > block) continue;
    const PendingPost post = *entry;
    entry->valid = false;
    if (post.generation != ch.generation) continue;
    // An alignment from before a commit of ST_INTERVAL or ST_SYNC is stale
    if (entry == &ch.align_post && post.align.version != ch.align_version) continue;
    if (int64_t(post.target_block) < block) {
      err_status_ |= err::kUpdateMissed;
      continue;
    }
    if (entry == &ch.update_post) {
      const PostedUpdate &update = post.update;
      const bool stale = post.setup_version != ch.setup_version;
      const bool keep_carr = !(stale && ch.commit_wrote_carr);
      const bool keep_rate = !(stale && ch.commit_wrote_rate);
      if (update.carr_freq_valid && keep_carr) ch.carr_freq = update.carr_freq;
      // The step moves the 72-bit phase, its low word carrying into the cycles
      if (update.cycle_step_valid && keep_carr) {
        const uint64_t low = uint64_t(ch.carr_phase) + update.phase_step;
        ch.carr_phase = uint32_t(low);
        ch.carr_cycles =
            (ch.carr_cycles + uint64_t(int64_t(update.cycle_step)) + (low >> 32)) & kCyclesMask;
      }
      if (update.code_rate_valid && keep_rate) ch.code_rate = update.code_rate;
      if (update.status_valid) {
        ch.status_previous = ch.loop_status;
        ch.loop_status = update.status;
        ch.status_block = post.target_block;
      }
    }
    // An alignment for a channel that is not running or stopping is dropped
    const bool running = ch.state == ChannelState::Running || ch.state == ChannelState::Stopping;
    if (entry == &ch.align_post && post.align.valid && running) {
      ch.align_pending = true;
      ch.align_block = post.target_block;
      ch.pending_align = post.align;
      // The secondary codes restart with the first epoch after the block's
      // first sample, whichever block reads its chips
      if (units.sync && post.align.sec_valid) {
        ch.chips.restart = true;
        ch.chips.restart_epoch = ch.epoch_index + 1 + (ch.epoch_at_first ? 1 : 0);
        ch.chips.restart_index = post.align.sec_index;
      }
    }
  }
}

uint32_t Model::secondary_index(const Channel &ch, int64_t epoch, bool data) {
  const Setup &setup = ch.setup;
  const uint32_t length = data ? setup.sec_data_len : setup.sec_pilot_len;
  if (length == 0) return 0;
  const ChipStream &stream = ch.chips;
  if (stream.restart && epoch >= stream.restart_epoch) {
    return uint32_t((stream.restart_index + uint64_t(epoch - stream.restart_epoch)) % length);
  }
  return uint32_t(uint64_t(epoch + (data ? setup.sec_data_init : setup.sec_pilot_init)) % length);
}

void Model::emit_dump(Channel &ch, int index, uint64_t boundary, bool last, int64_t next_epoch) {
  // Dropped whole at the queue: no record, no sequence number, no chain entry
  if (queue_drops.count({index, boundary})) {
    ch.queue_gap = true;
    ++queue_dropped;
    return;
  }

  Record record = ring_record(dump_ring_);
  uint8_t *b = record.bytes;
  b[0] = 0x01;
  b[1] = uint8_t(index);
  b[2] = uint8_t((ch.generation & 3) | (ch.setup_version << 2) | (last << 3) |
                 (ch.saturated << 4) | (ch.freq_committed << 5) |
                 (ch.first_interval << 6) | (ch.queue_gap << 7));
  const bool shape = ch.setup.shape.enable;
  b[3] = uint8_t((ch.setup.align != 0 && ch.aligned) | (shape << 1));
  put(b, 8, boundary, 8);
  for (int c = 0; c < kCorrelators; ++c) {
    put(b, 16 + 6 * c, uint32_t(ch.acc[c][0]) & 0xFFFFFF, 3);
    put(b, 19 + 6 * c, uint32_t(ch.acc[c][1]) & 0xFFFFFF, 3);
  }
  put(b, 52, ch.start_phase, 4);

  QueueEntry entry;
  entry.block = boundary / kBlockSamples;
  entry.boundary = boundary;
  entry.samples = ch.interval_samples;
  entry.opened = ch.interval_start;
  entry.last = last;
  entry.first = ch.first_interval;
  entry.saturated = ch.saturated;
  entry.freq_committed = ch.freq_committed;
  for (int c = 0; c < kCorrelators; ++c) {
    entry.sums[c][0] = ch.acc[c][0];
    entry.sums[c][1] = ch.acc[c][1];
  }
  entry.start_phase = ch.start_phase;
  entry.carr_freq = ch.carr_freq;
  entry.code_rate = ch.code_rate;
  entry.interval_epochs = ch.setup.interval_epochs;
  entry.one_bit = ch.setup.one_bit;
  entry.align = ch.setup.align;
  entry.aligned = ch.aligned;
  const bool use_data = ch.setup.sync_cfg & (1u << 5);
  entry.sec_code = use_data ? ch.setup.sec_data : ch.setup.sec_pilot;
  entry.sec_len = use_data ? ch.setup.sec_data_len : ch.setup.sec_pilot_len;
  entry.sec_index = uint8_t(secondary_index(ch, next_epoch, use_data));
  entry.gap = ch.queue_gap;
  entry.shape = shape;
  ch.queue_gap = false;
  push_entry(ch, entry, &record);
  dump_records.push_back(record);
  if (!shape) return;

  // Shape record, the second of the pair
  Record taps = ring_record(dump_ring_);
  uint8_t *t = taps.bytes;
  t[0] = 0x03;
  t[1] = uint8_t(index);
  t[2] = uint8_t((ch.generation & 3) | (ch.setup_version << 2) | (ch.tap_partial << 3));
  t[3] = ch.tap_saturated;
  t[8] = uint8_t(ch.setup.shape.first);
  t[9] = uint8_t(ch.setup.shape.step & 0x3F);
  for (int k = 0; k < kShapeTaps; ++k) {
    put(t, 16 + 6 * k, uint32_t(ch.tap_acc[k][0]) & 0xFFFFFF, 3);
    put(t, 19 + 6 * k, uint32_t(ch.tap_acc[k][1]) & 0xFFFFFF, 3);
  }
  dump_records.push_back(taps);
}

MeasuredCarrier measured_carrier(uint32_t residual_phase, uint32_t residual_rate, uint64_t since,
                                 uint64_t nco_cycles) {
  const uint32_t elapsed = uint32_t(since);
  const int64_t residual = int64_t(residual_phase) + int64_t(int32_t(residual_rate)) * int64_t(elapsed);
  MeasuredCarrier out;
  out.residual = uint32_t(residual);
  out.cycles = (nco_cycles + uint64_t(residual >> 32)) & kCyclesMask;
  return out;
}

void Model::emit_meas(const Channel &ch, int index, ChannelState state, bool full,
                      const uint64_t *position, const uint32_t *phase,
                      const uint64_t *cycles, uint32_t epoch_count) {
  Record record = ring_record(meas_ring_);
  uint8_t *b = record.bytes;
  b[0] = 0x02;
  b[1] = uint8_t(index);
  b[2] = uint8_t((ch.generation & 3) | (uint8_t(state) << 2));
  put(b, 8, strobe_.sample, 8);
  put(b, 56, strobe_.index, 4);
  const bool values = full && (state == ChannelState::WaitEpoch ||
                               state == ChannelState::Running ||
                               state == ChannelState::Stopping);
  if (values) {
    uint64_t length = ch.setup.code_len;
    uint64_t chip = *position >> 32;
    if (chip >= length) chip -= length;
    put(b, 16, uint32_t(*position), 4);
    put(b, 20, chip, 4);
    put(b, 24, epoch_count, 4);
    put(b, 28, ch.code_rate, 4);
    put(b, 32, *phase, 4);
    put(b, 36, ch.carr_freq, 4);
    const LoopStatusWord &status = ch.loop_status;
    const uint64_t since = strobe_.sample - kBlockSamples * ch.status_block;
    const MeasuredCarrier carrier = measured_carrier(status.residual_phase, status.residual_rate, since, *cycles);
    put(b, 40, carrier.cycles, 5);
    put(b, 48, status.cn0, 2);
    put(b, 50, status.flags, 2);
    put(b, 52, carrier.residual, 4);
  }
  meas_records.push_back(record);
}

// Commands

void Model::refuse(uint32_t err_bit) {
  err_status_ |= err_bit;
  refuse_count_ += 1;
}

Setup Model::staged_setup() const {
  const Staging &s = staging_;
  Setup setup;
  for (int g = 0; g < 2; ++g) {
    LfsrSetup &lfsr = setup.lfsr[g];
    lfsr.taps = s.taps[g];
    lfsr.init = s.init[g];
    lfsr.mask_pilot = s.mask_p[g];
    lfsr.mask_data = s.mask_d[g];
    lfsr.short_len = s.short_len[g];
    lfsr.stages = uint8_t(s.mode[g] & 0x1F);
    lfsr.galois = (s.mode[g] >> 8) & 1;
    lfsr.epoch_reset = (s.mode[g] >> 9) & 1;
  }
  setup.pilot_mem = s.gen_ctrl & 1;
  setup.data_mem = (s.gen_ctrl >> 1) & 1;
  setup.mux = (s.gen_ctrl >> 2) & 1;
  setup.boc_log2 = uint8_t((s.gen_ctrl >> 4) & 7);
  setup.mem_base_pilot = uint16_t(s.mem_base & 0xFFF);
  setup.mem_base_data = uint16_t((s.mem_base >> 16) & 0xFFF);
  setup.code_len = s.code_len;
  setup.sec_pilot = s.sec_pilot;
  setup.sec_pilot_len = uint8_t(s.sec_ctrl & 0xFF);
  setup.sec_pilot_init = uint8_t((s.sec_ctrl >> 8) & 0x7F);
  setup.sec_data = s.sec_data;
  setup.sec_data_len = uint8_t((s.sec_ctrl >> 16) & 0xFF);
  setup.sec_data_init = uint8_t((s.sec_ctrl >> 24) & 0x7F);
  setup.offset_early = uint8_t(s.corr & 0x1F);
  setup.offset_very_early = uint8_t((s.corr >> 8) & 0x1F);
  setup.interval_epochs = uint8_t(s.interval & 0x1F);
  setup.align = uint8_t((s.interval >> 8) & 3);
  setup.sum_shift = uint8_t((s.interval >> 12) & 3);
  setup.one_bit = (s.interval >> 16) & 1;
  setup.loop_cfg = s.loop;
  setup.sync_cfg = uint16_t(s.sync);
  if (units.shape) setup.shape = ShapeSetup::decode(s.shape);
  return setup;
}

bool Model::start_fields_legal(const Setup &setup) const {
  const Staging &s = staging_;
  if (s.code_rate > kRateMax) return false;
  if (setup.code_len < 16) return false;
  if (s.code_chip >= setup.code_len) return false;
  if (setup.interval_epochs < 1 || setup.interval_epochs > 20) return false;
  if (setup.sum_shift > 2 || setup.align > 2) return false;
  if (setup.offset_early < 1 || setup.offset_early > 16) return false;
  if (setup.offset_very_early < 1 || setup.offset_very_early > 16) return false;
  if (setup.boc_log2 > 4) return false;
  auto secondary_legal = [](uint8_t len, uint8_t init) {
    if (len == 0) return init == 0;
    return len <= 128 && init < len;
  };
  if (!secondary_legal(setup.sec_pilot_len, setup.sec_pilot_init)) return false;
  if (!secondary_legal(setup.sec_data_len, setup.sec_data_init)) return false;
  for (const LfsrSetup &lfsr : setup.lfsr) {
    bool used = lfsr.mask_pilot != 0 || lfsr.mask_data != 0;
    if (used && (lfsr.stages < 1 || lfsr.stages > 27)) return false;
  }
  // Under multiplexing each LFSR feeds only its own stream
  if (setup.mux && (setup.lfsr[0].mask_data != 0 || setup.lfsr[1].mask_pilot != 0)) return false;
  if (!setup.shape.legal()) return false;
  return true;
}

bool Model::too_fast(uint32_t epochs, uint8_t align, uint32_t code_len, uint32_t code_rate) {
  const uint64_t shortest = align == 0 ? epochs : 1;
  const unsigned __int128 interval = (unsigned __int128)(shortest * code_len) << 32;
  return interval < (unsigned __int128)2176 * code_rate;
}

bool Model::epoch_too_short(uint8_t align, uint32_t code_len, uint32_t code_rate) {
  if (align != 1 && align != 2) return false;
  const unsigned __int128 period = (unsigned __int128)code_len << 32;
  const uint64_t clamped = std::min<uint64_t>(uint64_t(code_rate) + (code_rate >> 4), kRateMax);
  return period < (unsigned __int128)2064 * clamped;
}

bool Model::secondary_unmatched(uint8_t align, bool use_data, uint8_t pilot_len, uint8_t data_len) {
  if (align != 2) return false;
  const uint8_t followed = use_data ? data_len : pilot_len;
  const uint8_t other = use_data ? pilot_len : data_len;
  return followed == 0 || (other != 0 && followed % other != 0);
}

bool Model::commit_fields_legal(uint16_t mask) const {
  const Staging &s = staging_;
  if ((mask & 0x02) && s.code_rate > kRateMax) return false;
  if (mask & 0x04) {
    uint32_t early = s.corr & 0x1F;
    uint32_t very_early = (s.corr >> 8) & 0x1F;
    if (early < 1 || early > 16 || very_early < 1 || very_early > 16) return false;
  }
  if (mask & 0x08) {
    uint32_t epochs = s.interval & 0x1F;
    uint32_t align = (s.interval >> 8) & 3;
    uint32_t shift = (s.interval >> 12) & 3;
    if (epochs < 1 || epochs > 20 || align > 2 || shift > 2) return false;
  }
  if ((mask & field::kShape) && !ShapeSetup::decode(s.shape).legal()) return false;
  return true;
}

// Acquisition hooks

void Model::acq_done(Position when) {
  advance(when);
  irq_status_ |= irq::kAcqDone;
}

Result Model::acq_start(int channel, const Setup &setup, uint64_t start_block, uint32_t carr_phase,
                        uint32_t carr_freq, uint32_t code_rate, uint32_t code_chip,
                        uint32_t code_frac, Position when) {
  if (channel < 0 || channel >= kChannels) return Result::BadChannel;
  advance(when);

  // The start runs through the host's start path on its own staging image, so
  // both keep the same checks. The host's staging and CMD result are restored.
  const Staging saved = staging_;
  const uint32_t saved_result = cmd_result_;
  Staging &s = staging_;
  s.carr_phase = carr_phase;
  s.carr_freq = carr_freq;
  s.code_rate = code_rate;
  s.code_frac = code_frac;
  s.code_chip = code_chip;
  s.code_len = setup.code_len;
  s.start_lo = uint32_t(start_block);
  s.start_hi = uint32_t(start_block >> 32);
  s.gen_ctrl = (setup.pilot_mem ? 1u : 0) | (setup.data_mem ? 2u : 0) | (setup.mux ? 4u : 0) |
               (uint32_t(setup.boc_log2) << 4);
  s.mem_base = setup.mem_base_pilot | (uint32_t(setup.mem_base_data) << 16);
  for (int g = 0; g < 2; ++g) {
    const LfsrSetup &lfsr = setup.lfsr[g];
    s.taps[g] = lfsr.taps;
    s.init[g] = lfsr.init;
    s.mask_p[g] = lfsr.mask_pilot;
    s.mask_d[g] = lfsr.mask_data;
    s.short_len[g] = lfsr.short_len;
    s.mode[g] = lfsr.stages | (lfsr.galois ? 1u << 8 : 0) | (lfsr.epoch_reset ? 1u << 9 : 0);
  }
  s.sec_ctrl = setup.sec_pilot_len | (uint32_t(setup.sec_pilot_init) << 8) |
               (uint32_t(setup.sec_data_len) << 16) | (uint32_t(setup.sec_data_init) << 24);
  s.sec_pilot = setup.sec_pilot;
  s.sec_data = setup.sec_data;
  s.corr = setup.offset_early | (uint32_t(setup.offset_very_early) << 8);
  s.interval = setup.interval_epochs | (uint32_t(setup.align) << 8) |
               (uint32_t(setup.sum_shift) << 12) | (setup.one_bit ? 1u << 16 : 0);
  s.loop = setup.loop_cfg;
  s.sync = setup.sync_cfg;
  s.shape = setup.shape.encode();

  command(uint32_t(channel & 0x7F) | (uint32_t(Op::Start) << 8), when);
  const Result result = channels_[channel].last_result;
  staging_ = saved;
  cmd_result_ = saved_result;
  return result;
}

void Model::command(uint32_t data, Position when) {
  const uint32_t index = data & 0x7F;
  const uint32_t op = (data >> 8) & 7;
  Result result = Result::Accepted;
  uint32_t err_bit = err::kCmdRefused;

  if (index >= uint32_t(kChannels)) {
    result = Result::BadChannel;
  } else {
    Channel &ch = channels_[index];
    settle(ch, when);
    const ChannelState state = host_state(ch, when);
    switch (op) {
      case uint32_t(Op::Start): {
        Setup setup = staged_setup();
        uint64_t start_block =
            (uint64_t(staging_.start_hi & 0xFFFFFFF) << 32) | staging_.start_lo;
        if (state != ChannelState::Stopped || ch.abort_pending) {
          result = Result::Busy;
          err_bit = err::kStartBusy;
        } else if (!start_fields_legal(setup) ||
                   secondary_unmatched(setup.align, setup.sync_cfg & kSyncUseData, setup.sec_pilot_len,
                                    setup.sec_data_len) ||
                   (dump_rate_check && epoch_too_short(setup.align, setup.code_len, staging_.code_rate))) {
          result = Result::BadField;
        } else if (dump_rate_check && too_fast(setup.interval_epochs, setup.align, setup.code_len, staging_.code_rate)) {
          result = Result::TooFast;
        } else if (when.sweep_block >= 0 && uint64_t(when.sweep_block) >= start_block) {
          result = Result::Late;
          err_bit = err::kStartLate;
        } else {
          ch.setup = setup;
          ch.context_written = true;
          ch.start_block = start_block;
          ch.carr_phase = staging_.carr_phase;
          ch.carr_freq = staging_.carr_freq;
          ch.carr_cycles = 0;
          ch.code_rate = staging_.code_rate;
          ch.code_frac = staging_.code_frac;
          ch.code_chip = staging_.code_chip;
          ch.epoch_count = 0;
          ch.epoch_at_first = false;
          ch.epoch_index = -1;
          ch.interval_count = 0;
          ch.boundary_seen = false;
          ch.first_interval = false;
          ch.freq_committed = false;
          ch.saturated = false;
          ch.start_phase = 0;
          ch.acc = {};
          ch.tap_acc = {};
          ch.tap_saturated = 0;
          ch.tap_partial = false;
          ch.generation = uint8_t((ch.generation + 1) & 3);
          ch.setup_version = false;
          ch.commit = CommitEntry{};
          ch.update_post.valid = false;
          ch.align_post.valid = false;
          ch.loop_status = LoopStatusWord{};
          ch.status_block = 0;
          ch.status_previous = LoopStatusWord{};
          ch.align_pending = false;
          ch.aligned = false;
          ch.commit_wrote_carr = false;
          ch.commit_wrote_rate = false;
          ch.align_version = false;
          ch.checked_rate = staging_.code_rate;
          ch.checked_epochs = setup.interval_epochs;
          ch.checked_align = setup.align;
          ch.checked_use_data = setup.sync_cfg & kSyncUseData;
          ch.state = ChannelState::Armed;
        }
        break;
      }
      case uint32_t(Op::Commit): {
        const uint16_t mask = uint16_t(staging_.mask & mask_bits());
        const bool names_rate = mask & field::kCodeRate;
        const bool names_interval = mask & field::kInterval;
        const uint32_t rate = names_rate ? staging_.code_rate : ch.checked_rate;
        const uint8_t epochs = names_interval ? uint8_t(staging_.interval & 0x1F) : ch.checked_epochs;
        const uint8_t align = names_interval ? uint8_t((staging_.interval >> 8) & 3) : ch.checked_align;
        const bool names_sync = mask & field::kSync;
        const bool use_data = names_sync ? (staging_.sync & kSyncUseData) != 0 : ch.checked_use_data;
        // Joint rules on the named values and the channel's own, with the
        // secondary lengths and code length of the start
        const bool joint_checked = names_rate || names_interval || names_sync;
        const bool joint_bad =
            joint_checked &&
            (secondary_unmatched(align, use_data, ch.setup.sec_pilot_len, ch.setup.sec_data_len) ||
             (dump_rate_check && epoch_too_short(align, ch.setup.code_len, rate)));
        if (state != ChannelState::Armed && state != ChannelState::WaitEpoch &&
            state != ChannelState::Running) {
          result = Result::NotRunning;
        } else if (!commit_fields_legal(mask) || joint_bad) {
          result = Result::BadField;
        } else if (dump_rate_check && (names_rate || names_interval) && too_fast(epochs, align, ch.setup.code_len, rate)) {
          result = Result::TooFast;
        } else if (mask != 0) {
          ch.checked_rate = rate;
          ch.checked_epochs = epochs;
          ch.checked_align = align;
          ch.checked_use_data = use_data;
          // A commit that names no field changes nothing
          CommitEntry &entry = ch.commit;
          entry.pending = true;
          entry.mask |= mask;
          if (mask & 0x01) entry.carr_freq = staging_.carr_freq;
          if (mask & 0x02) entry.code_rate = staging_.code_rate;
          if (mask & 0x04) {
            entry.offset_early = uint8_t(staging_.corr & 0x1F);
            entry.offset_very_early = uint8_t((staging_.corr >> 8) & 0x1F);
          }
          if (mask & 0x08) {
            entry.interval_epochs = uint8_t(staging_.interval & 0x1F);
            entry.align = uint8_t((staging_.interval >> 8) & 3);
            entry.sum_shift = uint8_t((staging_.interval >> 12) & 3);
          }
          if (mask & 0x10) entry.one_bit = (staging_.interval >> 16) & 1;
          for (int w = 0; w < kLoopSetupWords; ++w) {
            if (mask & (1u << (field::kLoopShift + w))) entry.loop_cfg[w] = staging_.loop[w];
          }
          if (mask & field::kSync) entry.sync_cfg = uint16_t(staging_.sync);
          if (mask & field::kShape) entry.shape = ShapeSetup::decode(staging_.shape);
        }
        break;
      }
      case uint32_t(Op::Stop):
        if (state == ChannelState::Running) {
          ch.state = ChannelState::Stopping;
        } else {
          result = Result::NotRunning;
        }
        break;
      case uint32_t(Op::Abort):
        if (state != ChannelState::Stopped) {
          ch.abort_pending = true;
        } else {
          result = Result::Stopped;
        }
        break;
      default:
        // Operations 4 to 7 are not defined; the model refuses them
        result = Result::BadField;
        break;
    }
    ch.last_result = result;
  }

  if (result != Result::Accepted) refuse(err_bit);
  cmd_result_ = uint32_t(result) | (index << 8);
}

// Time base compares

void Model::arm_pps(uint32_t data, Position when) {
  pps_.periodic = (data >> 1) & 1;
  if (!(data & 1)) {
    pps_.armed = false;
    return;
  }
  if (pps_.compare < when.samples) {
    pps_.armed = false;
    refuse(err::kCompareRefused);
    return;
  }
  pps_.armed = true;
  pps_.armed_compare = pps_.compare;
  pps_.armed_period = pps_.period;
}

void Model::arm_strobe(uint32_t data, Position when) {
  stb_.periodic = (data >> 1) & 1;
  stb_.on_pps = (data >> 2) & 1;
  if (!(data & 1)) {
    stb_.armed = false;
    return;
  }
  bool refused = stb_.periodic && stb_.period < 16;
  if (!stb_.on_pps && when.sweep_block >= 0 &&
      uint64_t(when.sweep_block) >= stb_.compare / kBlockSamples) {
    refused = true;
  }
  if (refused) {
    stb_.armed = false;
    refuse(err::kCompareRefused);
    return;
  }
  stb_.armed = true;
  stb_.armed_compare = stb_.compare;
  stb_.armed_period = stb_.period;
}

// Context snapshot

void Model::snapshot(int index) {
  const Channel &ch = channels_[index];
  uint32_t epoch = ch.epoch_count;
  bool running = ch.state == ChannelState::Running || ch.state == ChannelState::Stopping;
  if (running && ch.epoch_at_first) epoch += 1;
  ctx_view_ = {ch.carr_phase,
               ch.carr_freq,
               uint32_t(ch.carr_cycles),
               uint32_t(ch.carr_cycles >> 32) & 0xFF,
               ch.code_frac,
               ch.code_chip,
               ch.code_rate,
               epoch,
               0};
}

// Register map

// A unit's register window answers SLVERR until the unit exists. Returns
// whether the address lies in a window, and whether that window's unit is built.
bool Model::window_present(uint16_t addr, bool &inside) const {
  inside = true;
  if (addr >= reg::kCondWindow && addr < reg::kCondWindow + 0x20) return units.conditioning;
  if (addr >= reg::kSyncWindow && addr < reg::kSyncWindow + 0x40) return units.sync;
  // The loop unit has no global registers
  if (addr >= reg::kLoopWindow && addr < reg::kLoopWindow + 0x40) return false;
  if (addr >= reg::kAcqWindow && addr < reg::kAcqWindow + 0x100) return units.acquisition;
  inside = false;
  return false;
}

uint32_t Model::irq_write_mask() const {
  return units.plumbing ? 0x7001Fu : 0x1Fu;
}

uint32_t Model::err_write_mask() const {
  return (units.plumbing ? 0xFFFu : 0x7FFu) | err::kQueueDrop | (units.shape ? err::kShapePair : 0u);
}

bool Model::listed(uint16_t addr) const {
  if (addr & 3) return false;
  if (units.shape && addr == reg::kStShape) return true;
  if (units.plumbing) {
    if (addr >= reg::kStLoop && addr <= reg::kStSync) return true;
    if (addr >= reg::kChLoop && addr < reg::kChLoop + 4 * kChannels) return true;
  }
  if (addr >= reg::kCodeMem) return addr <= 0x7FFC;
  if (addr <= 0x0014 || (addr >= 0x0020 && addr <= 0x0034)) return true;
  if (addr >= 0x0040 && addr <= 0x0050) return true;
  if (addr >= 0x0060 && addr <= 0x0078) return true;
  if (addr >= 0x0100 && addr <= 0x011C) return true;
  if (addr >= 0x0140 && addr <= 0x01BC) return true;
  if (addr >= 0x0200 && addr <= 0x0224) return true;
  if (addr >= 0x0230 && addr <= 0x0264) {
    uint16_t offset = (addr - 0x0230) % 0x20;
    return offset <= 0x14;
  }
  if (addr == 0x0270) return true;
  if (addr >= 0x0280 && addr <= 0x029C) return true;
  if (addr == 0x02A0 || addr == 0x02A4 || addr == 0x02A8 || addr == 0x02B0) return true;
  if (addr >= 0x0400 && addr < 0x0400 + 4 * kChannels) return true;
  if (addr >= 0x0600 && addr <= 0x0620) return true;
  if (addr >= 0x0700 && addr <= 0x072C) return true;
  if (addr >= 0x0740 && addr <= 0x076C) return true;
  return false;
}

Resp Model::write(uint16_t addr, uint32_t data, Position when, uint8_t wstrb) {
  advance(when);
  last_resp_exact = true;
  bool window = false;
  const bool present = window_present(addr, window);
  if (window) {
    if (!present || wstrb != 0xF || (addr & 3)) return Resp::SlvErr;
    if (addr >= reg::kSyncWindow && addr < reg::kSyncWindow + 0x40 && dump_side) {
      return dump_side->write_reg(addr - reg::kSyncWindow, data);
    }
    if (addr >= reg::kAcqWindow && addr < reg::kAcqWindow + 0x100 && acq_window) {
      return acq_window->write(uint16_t(addr - reg::kAcqWindow), data);
    }
    switch (addr) {
      case reg::kIcNotch1Ctrl: notch_[0].ctrl = data & 0xF73; return Resp::Okay;
      case reg::kIcNotch2Ctrl: notch_[1].ctrl = data & 0xF73; return Resp::Okay;
      case reg::kIcBlankCtrl: blank_ctrl_ = data & 0xFF01; return Resp::Okay;
      case reg::kIcBlankThresh: blank_thresh_ = data & 0x7FFF; return Resp::Okay;
      default: break;
    }
    return Resp::SlvErr;
  }
  if (!listed(addr) || wstrb != 0xF) return Resp::SlvErr;

  if (addr >= reg::kCodeMem) {
    uint32_t word = (addr - reg::kCodeMem) / 4;
    code_mem_[word] = data;
    code_mem_written_[word] = true;
    return Resp::Okay;
  }
  if (addr >= reg::kDumpRing && addr < reg::kMeasRing) {
    return ring_write(dump_ring_, addr - reg::kDumpRing, data);
  }
  if (addr >= reg::kMeasRing && addr < reg::kMeasRing + 0x40) {
    return ring_write(meas_ring_, addr - reg::kMeasRing, data);
  }
  if (addr >= reg::kIcHistI && addr <= 0x01BC) return Resp::SlvErr;
  if (addr >= reg::kChStatus && addr < reg::kChStatus + 4 * kChannels) return Resp::SlvErr;
  if (addr >= reg::kChLoop && addr < reg::kChLoop + 4 * kChannels) return Resp::SlvErr;
  if (addr >= reg::kStLoop && addr < reg::kStSync) {
    staging_.loop[(addr - reg::kStLoop) / 4] = data;
    return Resp::Okay;
  }
  if (addr == reg::kStSync) {
    staging_.sync = data & 0xFFFF;
    return Resp::Okay;
  }
  if (addr == reg::kStShape) {
    staging_.shape = data & 0x003FFF01;
    return Resp::Okay;
  }
  if (addr >= 0x0230 && addr <= 0x0264) {
    int g = (addr - 0x0230) / 0x20;
    switch ((addr - 0x0230) % 0x20) {
      case 0x00: staging_.taps[g] = data & 0x7FFFFFF; break;
      case 0x04: staging_.init[g] = data & 0x7FFFFFF; break;
      case 0x08: staging_.mask_p[g] = data & 0x7FFFFFF; break;
      case 0x0C: staging_.mask_d[g] = data & 0x7FFFFFF; break;
      case 0x10: staging_.short_len[g] = data & 0xFFFFF; break;
      default: staging_.mode[g] = data & 0x31F; break;
    }
    return Resp::Okay;
  }
  if (addr >= reg::kStSecPilot && addr < reg::kStSecPilot + 16) {
    staging_.sec_pilot[(addr - reg::kStSecPilot) / 4] = data;
    return Resp::Okay;
  }
  if (addr >= reg::kStSecData && addr < reg::kStSecData + 16) {
    staging_.sec_data[(addr - reg::kStSecData) / 4] = data;
    return Resp::Okay;
  }

  switch (addr) {
    case reg::kControl: control_ = data & 1; return Resp::Okay;
    case reg::kIrqStatus: {
      const uint32_t cleared = data & irq_write_mask();
      irq_status_ &= ~cleared;
      // An event still in flight may land before or after the clear
      const uint32_t events[3] = {irq::kAcqDone, irq::kLoopEvent, irq::kSyncEvent};
      for (int e = 0; e < 3; ++e) {
        if (!(cleared & events[e])) continue;
        if (when.sweep_block < int64_t(event_due_[e])) {
          irq_unknown_ |= events[e];
        } else {
          irq_unknown_ &= ~events[e];
        }
      }
      return Resp::Okay;
    }
    case reg::kIrqEnable:
      irq_enable_ = data & (irq_write_mask() | irq::kError);
      return Resp::Okay;
    case reg::kErrStatus: err_status_ &= ~(data & err_write_mask()); return Resp::Okay;
    case reg::kPpsCmpLo:
      pps_.compare = (pps_.compare & ~uint64_t(0xFFFFFFFF)) | data;
      return Resp::Okay;
    case reg::kPpsCmpHi:
      pps_.compare = (pps_.compare & 0xFFFFFFFF) | (uint64_t(data) << 32);
      return Resp::Okay;
    case reg::kPpsPeriod: pps_.period = data; return Resp::Okay;
    case reg::kPpsCtrl: arm_pps(data, when); return Resp::Okay;
    case reg::kPpsWidth: pps_width_ = data & 0xFFFFFF; return Resp::Okay;
    case reg::kStbCmpLo:
      stb_.compare = (stb_.compare & ~uint64_t(0xFFFFFFFF)) | data;
      return Resp::Okay;
    case reg::kStbCmpHi:
      stb_.compare = (stb_.compare & 0xFFFFFFFF) | (uint64_t(data) << 32);
      return Resp::Okay;
    case reg::kStbPeriod: stb_.period = data; return Resp::Okay;
    case reg::kStbCtrl: arm_strobe(data, when); return Resp::Okay;
    case reg::kIcCtrl: ic_ctrl_ = data & 0xF07; return Resp::Okay;
    case reg::kIcThresh: threshold_ = data & 0xFFF; return Resp::Okay;
    case reg::kIcTarget: ic_target_ = data & 0xFFF; return Resp::Okay;
    case reg::kIcStep: ic_step_ = data & 0xFF; return Resp::Okay;
    case reg::kStCarrPhase: staging_.carr_phase = data; return Resp::Okay;
    case reg::kStCarrFreq: staging_.carr_freq = data; return Resp::Okay;
    case reg::kStCodeRate: staging_.code_rate = data; return Resp::Okay;
    case reg::kStCodeFrac: staging_.code_frac = data; return Resp::Okay;
    case reg::kStCodeChip: staging_.code_chip = data & 0xFFFFF; return Resp::Okay;
    case reg::kStCodeLen: staging_.code_len = data & 0xFFFFF; return Resp::Okay;
    case reg::kStStartLo: staging_.start_lo = data; return Resp::Okay;
    case reg::kStStartHi: staging_.start_hi = data & 0xFFFFFFF; return Resp::Okay;
    case reg::kStGenCtrl: staging_.gen_ctrl = data & 0x77; return Resp::Okay;
    case reg::kStMemBase: staging_.mem_base = data & 0x0FFF0FFF; return Resp::Okay;
    case reg::kStSecCtrl: staging_.sec_ctrl = data & 0x7FFF7FFF; return Resp::Okay;
    case reg::kStCorr: staging_.corr = data & 0x1F1F; return Resp::Okay;
    case reg::kStInterval: staging_.interval = data & 0x1331F; return Resp::Okay;
    case reg::kStMask: staging_.mask = data & mask_bits(); return Resp::Okay;
    case reg::kCmd: command(data, when); return Resp::Okay;
    case reg::kCtxSel:
      if ((data & 0x7F) >= uint32_t(kChannels)) return Resp::SlvErr;
      snapshot(int(data & 0x7F));
      ctx_exact_ = when.sweep_slot == kChannels &&
                   when.samples < uint64_t(when.sweep_block + 2) * kBlockSamples &&
                   channels_[data & 0x7F].context_written;
      return Resp::Okay;
    default:
      // Read-only registers
      return Resp::SlvErr;
  }
}

Resp Model::ring_write(Ring &ring, uint16_t offset, uint32_t data) {
  switch (offset) {
    case reg::kRingBaseLo:
    case reg::kRingBaseHi:
    case reg::kRingSizeLog2:
      if (ring.enable) return Resp::SlvErr;
      // A quiesce may still be running after a disable
      if (ring.ever_disabled) last_resp_exact = false;
      if (offset == reg::kRingBaseLo) ring.base_lo = data & 0xFFFFF000;
      if (offset == reg::kRingBaseHi) ring.base_hi = data & 0xFF;
      if (offset == reg::kRingSizeLog2) ring.size_log2 = data & 0x1F;
      return Resp::Okay;
    case reg::kRingCtrl: {
      bool enable = data & 1;
      if (enable && !ring.enable) {
        ring.rd_ptr = 0;
        ring.seq = 0;
        ring.session += 1;
      }
      if (!enable && ring.enable) ring.ever_disabled = true;
      ring.enable = enable;
      return Resp::Okay;
    }
    case reg::kRingRdPtr: ring.rd_ptr = data & 0x1FFFF; return Resp::Okay;
    // The measurement ring has no watermark or timeout: its registers read 0
    case reg::kRingWatermark:
      if (&ring == &dump_ring_) ring.watermark = data & 0x1FFFF;
      return Resp::Okay;
    case reg::kRingTimeout:
      if (&ring == &dump_ring_) ring.timeout = data & 0xFFFFFF;
      return Resp::Okay;
    default: return Resp::SlvErr;
  }
}

Resp Model::ring_read(const Ring &ring, uint16_t offset, uint32_t &data) {
  last_read_mask = 0xFFFFFFFF;
  switch (offset) {
    case reg::kRingBaseLo: data = ring.base_lo; break;
    case reg::kRingBaseHi: data = ring.base_hi; break;
    case reg::kRingSizeLog2:
      data = ring.size_log2;
      // Whether an out-of-range value reads back clamped is not specified
      if (ring.size_log2 < 6 || ring.size_log2 > 16) last_read_mask = 0;
      break;
    case reg::kRingCtrl: data = ring.enable; last_read_mask = 0x1; break;
    case reg::kRingRdPtr:
      data = ring.rd_ptr;
      if (!ring.enable) last_read_mask = 0;
      break;
    case reg::kRingWatermark: data = ring.watermark; break;
    case reg::kRingTimeout: data = ring.timeout; break;
    default:
      // Write pointer, drop count, error address and sequence follow the bus
      data = 0;
      last_read_mask = 0;
      break;
  }
  return Resp::Okay;
}

Resp Model::read(uint16_t addr, uint32_t &data, Position when) {
  advance(when);
  data = 0;
  last_read_mask = 0xFFFFFFFF;
  last_resp_exact = true;
  bool window = false;
  const bool present = window_present(addr, window);
  if (window) {
    if (!present || (addr & 3)) return Resp::SlvErr;
    auto estimate = [](const Notch &notch) {
      return (uint32_t(notch.z_r) & 0xFFFF) | (uint32_t(notch.z_i) << 16);
    };
    switch (addr) {
      case reg::kIcNotch1Ctrl: data = notch_[0].ctrl; return Resp::Okay;
      case reg::kIcNotch1Est: data = estimate(notch_[0]); return Resp::Okay;
      case reg::kIcNotch2Ctrl: data = notch_[1].ctrl; return Resp::Okay;
      case reg::kIcNotch2Est: data = estimate(notch_[1]); return Resp::Okay;
      case reg::kIcBlankCtrl: data = blank_ctrl_; return Resp::Okay;
      case reg::kIcBlankThresh: data = blank_thresh_; return Resp::Okay;
      case reg::kIcBlankCount: data = blank_count_; return Resp::Okay;
      default: break;
    }
    if (addr >= reg::kAcqWindow && addr < reg::kAcqWindow + 0x100 && acq_window) {
      return acq_window->read(uint16_t(addr - reg::kAcqWindow), data, last_read_mask);
    }
    if (addr >= reg::kSyncWindow && addr < reg::kSyncWindow + 0x40 && dump_side) {
      const Resp resp = dump_side->read_reg(addr - reg::kSyncWindow, data, last_read_mask);
      // The declaration counters move when the dump side takes the dump
      if (addr == reg::kSyncWindow + 0x0C && event_due_[2] && when.sweep_block < int64_t(event_due_[2])) {
        last_read_mask = 0;
      }
      return resp;
    }
    return Resp::SlvErr;
  }
  if (!listed(addr)) return Resp::SlvErr;

  if (addr >= reg::kStLoop && addr < reg::kStSync) {
    data = staging_.loop[(addr - reg::kStLoop) / 4];
    return Resp::Okay;
  }
  if (addr == reg::kStSync) {
    // Bits above the defined fields are not specified
    data = staging_.sync;
    last_read_mask = 0x3F;
    return Resp::Okay;
  }
  if (addr == reg::kStShape) {
    data = staging_.shape;
    return Resp::Okay;
  }
  if (addr >= reg::kChLoop && addr < reg::kChLoop + 4 * kChannels) {
    const Channel &ch = channels_[(addr - reg::kChLoop) / 4];
    // A merged status shows three cycles after the slot read
    const bool held = ch.status_block != 0 && when.sweep_block == int64_t(ch.status_block) &&
                      when.sweep_cycle >= 0 && when.sweep_cycle < ch.slot_index + 3;
    const LoopStatusWord &status = held ? ch.status_previous : ch.loop_status;
    data = uint32_t(status.cn0) | (uint32_t(status.flags) << 16);
    if (when.sweep_cycle < 0 && ch.status_block != 0 && when.sweep_block == int64_t(ch.status_block)) {
      last_read_mask = 0;
    }
    return Resp::Okay;
  }

  if (addr >= reg::kCodeMem) {
    uint32_t word = (addr - reg::kCodeMem) / 4;
    data = code_mem_[word];
    if (!code_mem_written_[word]) last_read_mask = 0;
    return Resp::Okay;
  }
  if (addr >= reg::kDumpRing && addr < reg::kMeasRing) {
    return ring_read(dump_ring_, addr - reg::kDumpRing, data);
  }
  if (addr >= reg::kMeasRing && addr < reg::kMeasRing + 0x40) {
    return ring_read(meas_ring_, addr - reg::kMeasRing, data);
  }
  if (addr >= reg::kIcHistI && addr < reg::kIcHistI + 64) {
    data = ic_i_.hist[(addr - reg::kIcHistI) / 4];
    return Resp::Okay;
  }
  if (addr >= reg::kIcHistQ && addr < reg::kIcHistQ + 64) {
    data = ic_q_.hist[(addr - reg::kIcHistQ) / 4];
    return Resp::Okay;
  }
  if (addr >= reg::kChStatus && addr < reg::kChStatus + 4 * kChannels) {
    Channel &ch = channels_[(addr - reg::kChStatus) / 4];
    settle(ch, when);
    if (!slot_visible(ch, when, 1)) {
      // A read in the cycle of the slot read sees the flops before it
      data = ch.status_before;
    } else {
      data = status_word(ch);
      data = (data & ~7u) | uint32_t(host_state(ch, when));
      if (ch.armed_in_slot && !slot_visible(ch, when, kArmVisible)) {
        data = (data & ~7u) | uint32_t(ChannelState::Armed);
      }
    }
    return Resp::Okay;
  }
  if (addr >= 0x0230 && addr <= 0x0264) {
    int g = (addr - 0x0230) / 0x20;
    switch ((addr - 0x0230) % 0x20) {
      case 0x00: data = staging_.taps[g]; break;
      case 0x04: data = staging_.init[g]; break;
      case 0x08: data = staging_.mask_p[g]; break;
      case 0x0C: data = staging_.mask_d[g]; break;
      case 0x10: data = staging_.short_len[g]; break;
      default: data = staging_.mode[g]; break;
    }
    return Resp::Okay;
  }
  if (addr >= reg::kStSecPilot && addr < reg::kStSecPilot + 16) {
    data = staging_.sec_pilot[(addr - reg::kStSecPilot) / 4];
    return Resp::Okay;
  }
  if (addr >= reg::kStSecData && addr < reg::kStSecData + 16) {
    data = staging_.sec_data[(addr - reg::kStSecData) / 4];
    return Resp::Okay;
  }
  if (addr >= reg::kCtxCarrPhase && addr <= reg::kCtxEpoch) {
    data = ctx_view_[(addr - reg::kCtxCarrPhase) / 4];
    if (!ctx_exact_) last_read_mask = 0;
    return Resp::Okay;
  }

  switch (addr) {
    case reg::kId: data = 0x43534C42; break;
    case reg::kVersion: data = units.shape ? 0x00010100 : 0x00010000; break;
    case reg::kConfig: data = units.shape ? 0x00008660 : 0x00000660; break;
    case reg::kControl: data = control_; break;
    case reg::kTimeLo:
      data = uint32_t(when.samples);
      time_hi_ = uint32_t(when.samples >> 32);
      // The counter moves every ten cycles while the input runs
      last_read_mask = 0;
      break;
    case reg::kTimeHi: data = time_hi_; break;
    case reg::kIrqStatus: {
      const uint32_t unknown_errors = 0xFu | (units.loop ? err::kLoopLate : 0u);
      const uint32_t known_errors = err_status_ & ~unknown_errors;
      data = (irq_status_ & irq_write_mask()) | (err_status_ ? irq::kError : 0);
      last_read_mask = irq::kPps | irq::kStrobe | (irq_write_mask() & ~0x1Fu);
      if (known_errors) last_read_mask |= irq::kError;
      const uint32_t events[3] = {irq::kAcqDone, irq::kLoopEvent, irq::kSyncEvent};
      for (int e = 0; e < 3; ++e) {
        if ((irq_unknown_ & events[e]) || (event_due_[e] && when.sweep_block < int64_t(event_due_[e]))) {
          last_read_mask &= ~events[e];
        }
      }
      break;
    }
    case reg::kIrqEnable: data = irq_enable_; break;
    case reg::kErrStatus:
      data = err_status_;
      last_read_mask = ~0xFu & ~(units.loop ? err::kLoopLate : 0u) & ~err::kQueueDrop;
      break;
    case reg::kRefuseCount: data = refuse_count_; break;
    // Queue drops depend on the loop unit's pace, which the model does not see
    case reg::kQueueDropCount:
    case reg::kQueueDropChan:
      data = 0;
      last_read_mask = 0;
      break;
    case reg::kPpsCmpLo: data = uint32_t(pps_.compare); break;
    case reg::kPpsCmpHi: data = uint32_t(pps_.compare >> 32); break;
    case reg::kPpsPeriod: data = pps_.period; break;
    case reg::kPpsCtrl: data = uint32_t(pps_.armed) | (uint32_t(pps_.periodic) << 1); break;
    case reg::kPpsWidth: data = pps_width_; break;
    case reg::kStbCmpLo: data = uint32_t(stb_.compare); break;
    case reg::kStbCmpHi: data = uint32_t(stb_.compare >> 32); break;
    case reg::kStbPeriod: data = stb_.period; break;
    case reg::kStbCtrl:
      data = uint32_t(stb_.armed) | (uint32_t(stb_.periodic) << 1) |
             (uint32_t(stb_.on_pps) << 2);
      break;
    case reg::kStbCount: data = strobe_count_; break;
    case reg::kStbLastLo: data = uint32_t(strobe_last_); break;
    case reg::kStbLastHi: data = uint32_t(strobe_last_ >> 32); break;
    case reg::kIcCtrl: data = ic_ctrl_; break;
    case reg::kIcThresh: data = threshold_; break;
    case reg::kIcTarget: data = ic_target_; break;
    case reg::kIcStep: data = ic_step_; break;
    case reg::kIcOcc: data = occupancy_; break;
    case reg::kIcDcI: data = uint32_t(ic_i_.acc >> 8); break;
    case reg::kIcDcQ: data = uint32_t(ic_q_.acc >> 8); break;
    case reg::kIcProtoErr: data = proto_errors_; break;
    case reg::kStCarrPhase: data = staging_.carr_phase; break;
    case reg::kStCarrFreq: data = staging_.carr_freq; break;
    case reg::kStCodeRate: data = staging_.code_rate; break;
    case reg::kStCodeFrac: data = staging_.code_frac; break;
    case reg::kStCodeChip: data = staging_.code_chip; break;
    case reg::kStCodeLen: data = staging_.code_len; break;
    case reg::kStStartLo: data = staging_.start_lo; break;
    case reg::kStStartHi: data = staging_.start_hi; break;
    case reg::kStGenCtrl: data = staging_.gen_ctrl; break;
    case reg::kStMemBase: data = staging_.mem_base; break;
    case reg::kStSecCtrl: data = staging_.sec_ctrl; break;
    case reg::kStCorr: data = staging_.corr; break;
    case reg::kStInterval: data = staging_.interval; break;
    case reg::kStMask: data = staging_.mask; break;
    case reg::kCmd: data = cmd_result_; break;
    case reg::kCtxSel: data = 0; break;
    default: data = 0; break;
  }
  return Resp::Okay;
}

}  // namespace csl
