#include "csl_acq_model.h"

#include <algorithm>
#include <stdexcept>

namespace csl {

namespace {

using u128 = unsigned __int128;
using i128 = __int128;

uint32_t parity(uint32_t value) { return uint32_t(__builtin_parity(value)); }

uint32_t low_mask(uint32_t bits) { return bits >= 32 ? 0xFFFFFFFFu : (1u << bits) - 1u; }

// Coherent sum after the rounding shift and the 16-bit clip
int64_t reduce(int64_t sum, uint32_t shift, bool &clipped) {
  int64_t rounded = (sum + (shift > 0 ? int64_t(1) << (shift - 1) : 0)) >> shift;
  if (rounded > 32767) {
    clipped = true;
    return 32767;
  }
  if (rounded < -32768) {
    clipped = true;
    return -32768;
  }
  return rounded;
}

// Readable bits of each staging register
uint32_t rw_mask(uint16_t offset) {
  using namespace acq;
  if (offset >= kLfsrTaps && offset < kLfsrTaps + 2 * kLfsrStride) {
    uint16_t field = (offset - kLfsrTaps) % kLfsrStride;
    return field == kLfsrMode - kLfsrTaps ? 0xFFFFF31Fu : 0x07FFFFFFu;
  }
  if (offset >= kHoSecPilot && offset < kHoLoop + 32) return 0xFFFFFFFFu;
  switch (offset) {
    case kGenCtrl: return 0x17u;
    case kMemBase: return 0x0FFF0FFFu;
    case kCodeLen: return 0xFFFFFu;
    case kRate:
    case kFreq:
    case kFreqStep:
    case kHoFreq:
    case kHoFreqStep: return 0xFFFFFFFFu;
    case kSearch: return 0x077F1F7Fu;
    case kSnap: return 0x00011FFFu;
    case kDetect: return 0x003FFFFFu;
    case kHandover: return 0xFFFF017Fu;
    case kHoSecCtrl: return 0x7FFF7FFFu;
    case kHoCorr: return 0x1F1Fu;
    case kHoInterval: return 0x0001331Fu;
    case kHoSync: return 0xFFFFu;
    case kHoShape: return 0x003FFF01u;
    default: return 0;
  }
}

}  // namespace

AcqModel::AcqModel() { reset(); }

void AcqModel::reset() {
  queue_.clear();
  aborting_ = false;
  last_push_ = 0;
  gen_ctrl_ = mem_base_ = 0;
  taps_ = init_ = mask_p_ = mask_d_ = mode_ = {};
  code_len_ = rate_ = freq_ = freq_step_ = 0;
  search_ = acq::kSearchReset;
  snap_ = handover_ = 0;
  detect_ = acq::kDetectReset;
  ho_freq_ = ho_freq_step_ = 0;
  templ_ = AcqTemplate();
  snap_i_.clear();
  snap_q_.clear();
  snap_len_ = 0;
  snap_start_ = 0;
  captured_ = false;
  captured_rate_ = 0;
  captured_boc_ = false;
  powers_.clear();
  result_ = AcqResult();
  seq_ = 0;
  results_.clear();
  held_ = AcqResult();
  held_valid_ = false;
  last_read_mask = 0xFFFFFFFFu;
}

// Register window

bool AcqModel::write(uint16_t offset, uint32_t data) {
  using namespace acq;
  if (offset == kCmd) {
    if (data & 4) pop();
    if (data & 2) {
      abort(false);
    } else if (data & 1) {
      AcqJob job = staged_job();
      int code = aborting_ ? kPushAborting : push_check(job);
      if (code == kPushAccepted && int(queue_.size()) >= kQueueDepth) code = kPushFull;
      if (code == kPushAccepted) queue_.push_back(job);
      last_push_ = uint32_t(code);
    }
    return false;
  }
  uint32_t mask = rw_mask(offset);
  if (mask == 0) return true;
  data &= mask;
  if (offset >= kLfsrTaps && offset < kLfsrTaps + 2 * kLfsrStride) {
    int g = (offset - kLfsrTaps) / kLfsrStride;
    switch ((offset - kLfsrTaps) % kLfsrStride) {
      case 0x0: taps_[g] = data; break;
      case 0x4: init_[g] = data; break;
      case 0x8: mask_p_[g] = data; break;
      case 0xC: mask_d_[g] = data; break;
      default: mode_[g] = data; break;
    }
    return false;
  }
  if (offset >= kHoSecPilot && offset < kHoSecPilot + 16) {
    templ_.sec_pilot[(offset - kHoSecPilot) / 4] = data;
    return false;
  }
  if (offset >= kHoSecData && offset < kHoSecData + 16) {
    templ_.sec_data[(offset - kHoSecData) / 4] = data;
    return false;
  }
  if (offset >= kHoLoop && offset < kHoLoop + 32) {
    templ_.loop[(offset - kHoLoop) / 4] = data;
    return false;
  }
  switch (offset) {
    case kGenCtrl: gen_ctrl_ = data; break;
    case kMemBase: mem_base_ = data; break;
    case kCodeLen: code_len_ = data; break;
    case kRate: rate_ = data; break;
    case kFreq: freq_ = data; break;
    case kFreqStep: freq_step_ = data; break;
    case kSearch: search_ = data; break;
    case kSnap: snap_ = data; break;
    case kDetect: detect_ = data; break;
    case kHandover: handover_ = data; break;
    case kHoFreq: ho_freq_ = data; break;
    case kHoFreqStep: ho_freq_step_ = data; break;
    case kHoSecCtrl: templ_.sec_ctrl = data; break;
    case kHoCorr: templ_.corr = data; break;
    case kHoInterval: templ_.interval = data; break;
    case kHoSync: templ_.sync = data; break;
    case kHoShape: templ_.shape = data; break;
    default: return true;
  }
  return false;
}

bool AcqModel::read(uint16_t offset, uint32_t &data) {
  using namespace acq;
  data = 0;
  last_read_mask = 0xFFFFFFFFu;
  static const AcqResult kEmpty;
  const AcqResult &r = results_.empty() ? kEmpty : results_.front();
  if (offset == kCmd) {
    data = last_push_;
    return false;
  }
  if (offset == kStatus) {
    data = uint32_t(std::min<size_t>(queue_.size(), 31)) | (aborting_ ? 1u << 10 : 0) |
           (uint32_t(results_.size()) << 12) | (snap_len_ << 16);
    last_read_mask = 0xFFFF7000u;
    return false;
  }
  if (offset >= kResPeakCell && offset < kResPeakCell + 32) {
    const AcqPeak &peak = r.peaks[(offset - kResPeakCell) / 8];
    data = (offset - kResPeakCell) % 8 == 0 ? (peak.hypothesis & 0x7FFF) | (peak.bin << 16)
                                            : peak.power;
    return false;
  }
  switch (offset) {
    case kResStatus:
      data = (r.detected ? 1u : 0) | (r.saturated ? 2u : 0) | (r.short_snapshot ? 4u : 0) |
             (uint32_t(r.handover) << 4) | (uint32_t(r.job_status) << 8) | (r.sequence << 16);
      return false;
    case kResSnapLo: data = uint32_t(r.snap_start); return false;
    case kResSnapHi: data = uint32_t(r.snap_start >> 32); return false;
    case kResFloorLo: data = uint32_t(r.floor); return false;
    case kResFloorHi: data = uint32_t(r.floor >> 32) & 0xFFFFFF; return false;
    case kResCaptureCycles:
    case kResSearchCycles: last_read_mask = 0; return false;
    case kResHoBlockLo: data = r.posted ? uint32_t(r.start.block) : 0; return false;
    case kResHoBlockHi: data = r.posted ? uint32_t(r.start.block >> 32) & 0x0FFFFFFF : 0; return false;
    case kResHoChip: data = r.posted ? r.start.code_chip : 0; return false;
    case kResHoFrac: data = r.posted ? r.start.code_frac : 0; return false;
    default: break;
  }
  uint32_t mask = rw_mask(offset);
  if (mask == 0) return true;
  if (offset >= kLfsrTaps && offset < kLfsrTaps + 2 * kLfsrStride) {
    int g = (offset - kLfsrTaps) / kLfsrStride;
    const std::array<uint32_t, 2> *fields[5] = {&taps_, &init_, &mask_p_, &mask_d_, &mode_};
    data = (*fields[((offset - kLfsrTaps) % kLfsrStride) / 4])[g];
    return false;
  }
  if (offset >= kHoSecPilot && offset < kHoSecPilot + 16) {
    data = templ_.sec_pilot[(offset - kHoSecPilot) / 4];
  } else if (offset >= kHoSecData && offset < kHoSecData + 16) {
    data = templ_.sec_data[(offset - kHoSecData) / 4];
  } else if (offset >= kHoLoop && offset < kHoLoop + 32) {
    data = templ_.loop[(offset - kHoLoop) / 4];
  } else {
    switch (offset) {
      case kGenCtrl: data = gen_ctrl_; break;
      case kMemBase: data = mem_base_; break;
      case kCodeLen: data = code_len_; break;
      case kRate: data = rate_; break;
      case kFreq: data = freq_; break;
      case kFreqStep: data = freq_step_; break;
      case kSearch: data = search_; break;
      case kSnap: data = snap_; break;
      case kDetect: data = detect_; break;
      case kHandover: data = handover_; break;
      case kHoFreq: data = ho_freq_; break;
      case kHoFreqStep: data = ho_freq_step_; break;
      case kHoSecCtrl: data = templ_.sec_ctrl; break;
      case kHoCorr: data = templ_.corr; break;
      case kHoInterval: data = templ_.interval; break;
      case kHoSync: data = templ_.sync; break;
      case kHoShape: data = templ_.shape; break;
      default: return true;
    }
  }
  return false;
}

AcqJob AcqModel::staged_job() const {
  AcqJob job;
  job.pilot_mem = gen_ctrl_ & 1;
  job.data_mem = (gen_ctrl_ >> 1) & 1;
  job.mux = (gen_ctrl_ >> 2) & 1;
  job.boc = (gen_ctrl_ >> 4) & 1;
  job.mem_base_pilot = mem_base_ & 0xFFF;
  job.mem_base_data = (mem_base_ >> 16) & 0xFFF;
  for (int g = 0; g < 2; ++g) {
    AcqLfsr &lfsr = job.lfsr[g];
    lfsr.taps = taps_[g];
    lfsr.init = init_[g];
    lfsr.mask_pilot = mask_p_[g];
    lfsr.mask_data = mask_d_[g];
    lfsr.stages = mode_[g] & 0x1F;
    lfsr.galois = (mode_[g] >> 8) & 1;
    lfsr.epoch_reset = (mode_[g] >> 9) & 1;
    lfsr.short_len = mode_[g] >> 12;
  }
  job.code_len = code_len_;
  job.rate = rate_;
  job.freq = freq_;
  job.freq_step = freq_step_;
  job.bins = search_ & 0x7F;
  job.coherent = (search_ >> 8) & 0x1F;
  job.noncoherent = (search_ >> 16) & 0x7F;
  job.shift = (search_ >> 24) & 7;
  job.thresh = snap_ & 0x1FFF;
  job.new_snapshot = (snap_ >> 16) & 1;
  job.detect_threshold = detect_ & 0xFFFF;
  job.separation_hypotheses = (detect_ >> 16) & 0xF;
  job.separation_bins = (detect_ >> 20) & 0x3;
  job.channel = handover_ & 0x7F;
  job.handover = (handover_ >> 8) & 1;
  job.period = handover_ >> 16;
  job.ho_freq = ho_freq_;
  job.ho_freq_step = ho_freq_step_;
  return job;
}

int AcqModel::push_check(const AcqJob &job) {
  const uint32_t u = job.unit_log2();
  const uint64_t entries = job.entries();
  bool bad = entries < 512 || entries > 16384;
  bad |= job.rate < (1u << (24 - u)) || job.rate > 0x60000000u || job.rate >= (1u << (31 - u));
  bad |= job.mux;
  bad |= job.bins < 1 || job.bins > 64;
  bad |= job.coherent == 0;
  bad |= job.noncoherent < 1 || job.noncoherent > 64;
  bad |= job.handover && (job.channel > 95 || job.period == 0);
  return bad ? acq::kPushBadField : acq::kPushAccepted;
}

void AcqModel::take() {
  if (queue_.empty()) throw std::runtime_error("csl::AcqModel: take from an empty queue");
  queue_.pop_front();
}

void AcqModel::abort(bool during_capture) {
  queue_.clear();
  if (during_capture) {
    snap_len_ = 0;
    snap_i_.clear();
    snap_q_.clear();
  }
}

// Code buffer

std::vector<uint8_t> AcqModel::code_buffer(const AcqJob &job, const CodeMemory &memory) const {
  const uint32_t length = job.code_len;
  std::vector<uint8_t> chips(length);
  std::array<uint32_t, 2> state{};
  std::array<uint32_t, 2> steps{};
  for (int r = 0; r < 2; ++r) state[r] = job.lfsr[r].init & low_mask(job.lfsr[r].stages);

  for (uint32_t g = 0; g < length; ++g) {
    uint32_t bit = 0;
    if (job.pilot_mem) {
      uint32_t word;
      if (job.data_mem) {
        word = memory((job.mem_base_pilot + (g >> 4)) % 4096);
        bit = (word >> (g % 16)) & 1;
      } else {
        word = memory((job.mem_base_pilot + (g >> 5)) % 4096);
        bit = (word >> (g % 32)) & 1;
      }
    } else {
      for (int r = 0; r < 2; ++r) {
        const AcqLfsr &lfsr = job.lfsr[r];
        bit ^= parity(state[r] & lfsr.mask_pilot & low_mask(lfsr.stages));
      }
    }
    chips[g] = uint8_t(bit);

    for (int r = 0; r < 2; ++r) {
      const AcqLfsr &lfsr = job.lfsr[r];
      const uint32_t n = lfsr.stages;
      const uint32_t mask = low_mask(n);
      if (lfsr.short_len != 0 && steps[r] + 1 == lfsr.short_len) {
        state[r] = lfsr.init & mask;
        steps[r] = 0;
        continue;
      }
      uint32_t s = state[r];
      if (n == 0) {
        s = 0;
      } else if (lfsr.galois) {
        s = (s >> 1) ^ ((s & 1) ? (lfsr.taps & mask) : 0);
      } else {
        s = (s >> 1) | (parity(s & lfsr.taps & mask) << (n - 1));
      }
      state[r] = s & mask;
      steps[r] += 1;
    }
  }

  if (!job.boc) return chips;
  std::vector<uint8_t> entries(2 * size_t(length));
  for (uint32_t g = 0; g < length; ++g) {
    entries[2 * g] = chips[g];
    entries[2 * g + 1] = chips[g] ^ 1;
  }
  return entries;
}

// Resampler and snapshot

int AcqModel::requantize(int64_t sum, int64_t count, uint32_t step) {
  const int64_t magnitude = sum < 0 ? -sum : sum;
  int m = 0;
  for (int64_t j = 1; j <= 7; ++j) m += magnitude >= j * count * int64_t(step);
  return sum < 0 ? -(2 * m + 1) : 2 * m + 1;
}

void AcqModel::start_capture(const AcqJob &job) {
  captured_ = true;
  captured_rate_ = job.rate;
  captured_boc_ = job.boc;
  snap_len_ = 0;
  snap_i_.clear();
  snap_q_.clear();
}

bool AcqModel::reuse_refused(const AcqJob &job) const {
  if (job.new_snapshot) return false;
  const uint64_t window = captured_rate_ >> 16;
  const bool near = uint64_t(job.rate) + window >= captured_rate_ &&
                    uint64_t(job.rate) <= uint64_t(captured_rate_) + window;
  return !captured_ || job.boc != captured_boc_ || !near;
}

void AcqModel::capture(const AcqJob &job, uint64_t snap_start, const SampleSource &samples) {
  const uint64_t step = job.entry_rate() << 1;
  if (step < (uint64_t(1) << 25) || step > 0xFFFFFFFFu) {
    throw std::runtime_error("csl::AcqModel: resampler step out of range");
  }
  start_capture(job);
  const uint32_t length = uint32_t(std::min<uint64_t>(job.samples_needed(), acq::kSnapshotSamples));
  std::vector<int64_t> sum_i(length, 0), sum_q(length, 0), count(length, 0);
  for (uint64_t t = 0;; ++t) {
    uint64_t k = (u128(t) * step) >> 32;
    if (k >= length) break;
    AcqSample sample = samples(snap_start + t);
    if (!sample.blank) {
      sum_i[k] += sample.i;
      sum_q[k] += sample.q;
    }
    count[k] += 1;
  }

  snap_i_.assign(length, 0);
  snap_q_.assign(length, 0);
  for (uint32_t k = 0; k < length; ++k) {
    snap_i_[k] = int8_t(requantize(sum_i[k], count[k], job.thresh));
    snap_q_[k] = int8_t(requantize(sum_q[k], count[k], job.thresh));
  }
  snap_len_ = length;
  snap_start_ = snap_start;
}

void AcqModel::carrier_replica(uint32_t phase, int &cos_value, int &sin_value) {
  static const int kCos[8] = {7, 7, 6, 5, 4, 3, 2, 1};
  static const int kSin[8] = {1, 2, 3, 4, 5, 6, 7, 7};
  int index = int(phase >> 27);
  int c = kCos[index & 7];
  int s = kSin[index & 7];
  for (int quadrant = 0; quadrant < (index >> 3); ++quadrant) {
    int rotated = -s;
    s = c;
    c = rotated;
  }
  cos_value = c;
  sin_value = s;
}

// Search

AcqResult AcqModel::search(const AcqJob &job, uint64_t snap_start, const SampleSource &samples,
                           const CodeMemory &memory) {
  AcqResult result;
  if (reuse_refused(job)) {
    result.job_status = acq::kJobMismatch;
    return result;
  }
  std::vector<uint8_t> code = code_buffer(job, memory);
  if (job.new_snapshot) capture(job, snap_start, samples);
  result.snap_start = snap_start_;

  const int64_t hypotheses = int64_t(job.hypotheses());
  const int64_t passes = (hypotheses + acq::kHypothesesPerPass - 1) / acq::kHypothesesPerPass;
  const int64_t computed = passes * acq::kHypothesesPerPass;
  const int64_t interval = hypotheses * job.coherent;
  const int64_t needed = interval * job.noncoherent;
  result.short_snapshot = needed > int64_t(snap_len_);
  const int64_t available = std::min<int64_t>(needed, snap_len_);

  // Replica of each half entry, doubled so that k + h needs no wrap
  std::vector<int8_t> replica(static_cast<size_t>(2 * hypotheses));
  for (int64_t x = 0; x < 2 * hypotheses; ++x) {
    replica[size_t(x)] = code[size_t((x % hypotheses) >> 1)] ? -1 : 1;
  }

  powers_.assign(job.bins, std::vector<uint32_t>(size_t(hypotheses), 0));
  std::vector<int32_t> wiped_i(static_cast<size_t>(available));
  std::vector<int32_t> wiped_q(static_cast<size_t>(available));
  std::vector<uint64_t> noncoherent(static_cast<size_t>(computed));
  uint64_t floor = 0;
  const uint64_t count = uint64_t(hypotheses) * job.bins;

  for (uint32_t b = 0; b < job.bins; ++b) {
    const int64_t offset = int64_t(b) - int64_t(job.bins >> 1);
    const uint32_t frequency = uint32_t(int64_t(job.freq) + offset * int64_t(job.freq_step));
    for (int64_t k = 0; k < available; ++k) {
      int c, s;
      carrier_replica(uint32_t(uint64_t(k) * frequency), c, s);
      const int v_i = snap_i_[size_t(k)];
      const int v_q = snap_q_[size_t(k)];
      wiped_i[size_t(k)] = v_i * c + v_q * s;
      wiped_q[size_t(k)] = v_q * c - v_i * s;
    }

    std::fill(noncoherent.begin(), noncoherent.end(), 0);
    for (uint32_t m = 0; m < job.noncoherent; ++m) {
      const int64_t first = interval * m;
      const int64_t end = std::min<int64_t>(first + interval, available);
      for (int64_t h = 0; h < computed; ++h) {
        int64_t sum_i = 0, sum_q = 0;
        int64_t index = (first + h) % hypotheses;
        for (int64_t k = first; k < end; ++k) {
          const int r = replica[size_t(index)];
          sum_i += wiped_i[size_t(k)] * r;
          sum_q += wiped_q[size_t(k)] * r;
          if (++index == hypotheses) index = 0;
        }
        bool clipped = false;
        const int64_t r_i = reduce(sum_i, job.shift, clipped);
        const int64_t r_q = reduce(sum_q, job.shift, clipped);
        uint64_t total = noncoherent[size_t(h)] + uint64_t(r_i * r_i + r_q * r_q);
        if (total > 0xFFFFFFFFu) {
          total = 0xFFFFFFFFu;
          clipped = true;
        }
        noncoherent[size_t(h)] = total;
        result.saturated |= clipped;
      }
    }

    // Floor over the valid cells
    for (int64_t h = 0; h < hypotheses; ++h) {
      const uint32_t n = uint32_t(noncoherent[size_t(h)]);
      powers_[b][size_t(h)] = n;
      floor += n;
    }
  }

  result.peaks = distinct_peaks(job, powers_);
  result.floor = floor;
  const u128 left = u128(result.peaks[0].power) * count * 256;
  const u128 right = u128(job.detect_threshold) * floor;
  result.detected = left >= right && floor != 0;
  return result;
}

// Peaks

std::array<AcqPeak, acq::kPeaks> AcqModel::distinct_peaks(
    const AcqJob &job, const std::vector<std::vector<uint32_t>> &powers) {
  const int64_t hypotheses = int64_t(job.hypotheses());
  auto neighbours = [&](const AcqPeak &a, const AcqPeak &b) {
    const int64_t forward = ((int64_t(a.hypothesis) - int64_t(b.hypothesis)) % hypotheses +
                             hypotheses) % hypotheses;
    const int64_t distance = std::min(forward, hypotheses - forward);
    const int64_t bins = std::abs(int64_t(a.bin) - int64_t(b.bin));
    return distance <= int64_t(job.separation_hypotheses) && bins <= int64_t(job.separation_bins);
  };

  std::vector<AcqPeak> kept;
  for (uint32_t b = 0; b < powers.size(); ++b) {
    for (int64_t h = 0; h < hypotheses; ++h) {
      const AcqPeak cell{uint32_t(h), b, powers[b][size_t(h)]};

      // Stronger kept neighbour
      bool dropped = false;
      for (const AcqPeak &peak : kept) {
        dropped |= neighbours(peak, cell) && peak.power >= cell.power;
      }
      if (dropped) continue;

      // Weaker neighbours out, cell placed
      kept.erase(std::remove_if(kept.begin(), kept.end(),
                                [&](const AcqPeak &peak) { return neighbours(peak, cell); }),
                 kept.end());
      size_t place = 0;
      while (place < kept.size() && kept[place].power >= cell.power) ++place;
      kept.insert(kept.begin() + long(place), cell);
      if (kept.size() > size_t(acq::kPeakList)) kept.pop_back();
    }
  }

  std::array<AcqPeak, acq::kPeaks> peaks{};
  for (size_t p = 0; p < kept.size() && p < peaks.size(); ++p) peaks[p] = kept[p];
  return peaks;
}

// Handover

bool AcqModel::handover_start(const AcqJob &job, const AcqResult &result, uint64_t cur,
                              AcqStart &start) const {
  const uint32_t u = job.unit_log2();
  const int64_t entries = int64_t(job.entries());
  const int64_t entry_rate = int64_t(job.entry_rate());
  const int64_t period = job.period;
  const uint64_t s0 = result.snap_start;
  const uint64_t b0 = (s0 + 15) >> 4;
  const int64_t d = int64_t(16 * b0 - s0);
  const i128 delta = i128(16) * period * entry_rate - (i128(entries) << 32);
  const int64_t gap = int64_t(cur) + acq::kHandoverMargin - int64_t(b0);
  if (gap >= (int64_t(1) << 31)) return false;
  const int64_t n = gap <= 0 ? 0 : (gap + period - 1) / period;
  const uint64_t block = b0 + uint64_t(n * period);

  const i128 span = i128(entries) << 32;
  i128 x = (i128(result.peaks[0].hypothesis) << 31) + i128(d) * entry_rate + i128(n) * delta;
  if (x < 0) {
    x += span;
  } else if (x >= span) {
    x -= span;
  }
  if (x < 0 || x >= span) return false;
  const uint64_t y = uint64_t(x) >> u;

  const int64_t offset = int64_t(result.peaks[0].bin) - int64_t(job.bins >> 1);
  start = AcqStart();
  start.channel = job.channel;
  start.block = block;
  start.carr_phase = 0;
  start.carr_freq = uint32_t(int64_t(job.ho_freq) + offset * int64_t(job.ho_freq_step));
  start.code_rate = job.rate;
  start.code_chip = uint32_t(y >> 32);
  start.code_frac = uint32_t(y);
  start.job = job;
  start.templ = templ_;
  return true;
}

// Result queue

bool AcqModel::post(const AcqResult &result) {
  if (held_valid_) throw std::runtime_error("csl::AcqModel: post while a result is held");
  result_ = result;
  seq_ = (seq_ + 1) & 0xFFFF;
  result_.sequence = seq_;
  if (int(results_.size()) >= acq::kResultDepth) {
    held_ = result_;
    held_valid_ = true;
    return false;
  }
  results_.push_back(result_);
  return true;
}

void AcqModel::pop() {
  if (results_.empty()) return;
  results_.pop_front();
  if (held_valid_) {
    results_.push_back(held_);
    held_valid_ = false;
  }
}

}  // namespace csl
