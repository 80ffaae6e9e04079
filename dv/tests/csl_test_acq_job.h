// Acquisition jobs shared by the top-level tests
#pragma once

#include <cmath>

#include "csl_test_util.h"

namespace csl_tb {

// At the fastest legal rate a code period of 1,023 chips is 2,728 input
// samples, so a one-period capture and a three-bin search stay short
constexpr uint32_t kFastPeriodBlocks = 170;
// Step near a third of a snapshot sum's deviation for the composite's noise
// of 2 LSB and about 1.3 input samples per snapshot sample
constexpr uint32_t kStep = 150;
constexpr uint32_t kShift = 4;
// One code period at the fast rate lasts 71 us, so bins are 7 kHz apart
constexpr double kBinHz = 7000.0;

inline uint16_t window(uint16_t offset) { return static_cast<uint16_t>(reg::ACQ_WINDOW + offset); }

// A C/A job on the LFSRs, searched over `bins` bins around `centre_hz`
inline csl::AcqJob ca_job(int prn, uint32_t rate, double centre_hz, uint32_t bins) {
  Component reference;
  reference.chips = ca_chips(prn);
  reference.code_rate = rate;
  const Image code = ca_image(prn, reference, 0);
  csl::AcqJob job;
  for (int g = 0; g < 2; ++g) {
    job.lfsr[g].taps = code.lfsr_taps[g];
    job.lfsr[g].init = code.lfsr_init[g];
    job.lfsr[g].mask_pilot = code.lfsr_mask_pilot[g];
    job.lfsr[g].mask_data = code.lfsr_mask_data[g];
    job.lfsr[g].stages = code.lfsr_mode[g] & 0x1F;
  }
  job.code_len = 1023;
  job.rate = rate;
  const double snapshot_rate = kSampleRate * 2.0 * double(rate) / 4294967296.0;
  job.freq = static_cast<uint32_t>(static_cast<int64_t>(std::llround(centre_hz / snapshot_rate * 4294967296.0)));
  job.freq_step = static_cast<uint32_t>(std::llround(kBinHz / snapshot_rate * 4294967296.0));
  job.ho_freq = freq_word(centre_hz);
  job.ho_freq_step = freq_word(kBinHz);
  job.bins = bins;
  job.coherent = 1;
  job.noncoherent = 1;
  job.shift = kShift;
  job.thresh = kStep;
  job.new_snapshot = true;
  job.detect_threshold = 16 * 256;
  job.period = kFastPeriodBlocks;
  return job;
}

}  // namespace csl_tb
