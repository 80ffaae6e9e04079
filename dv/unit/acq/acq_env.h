// Jobs and signals shared by the acquisition testbench and the model self-tests
#pragma once

#include <cmath>
#include <cstdint>
#include <vector>

#include "../../model/csl_acq_model.h"
#include "../../siggen/codes.h"
#include "../../siggen/siggen.h"

namespace csl {
namespace acqenv {

constexpr double kSampleRate = 38.4e6;
constexpr double kCaChipRate = 1.023e6;
constexpr double kL1 = 1575.42e6;
constexpr double kTwo32 = 4294967296.0;

inline uint32_t rate_word(double chips_per_second) {
  return uint32_t(std::llround(chips_per_second / kSampleRate * kTwo32));
}

// Snapshot rate of a job in Hz
inline double snapshot_rate(const AcqJob &job) {
  return kSampleRate * double(job.entry_rate() << 1) / kTwo32;
}

// Hz to 2^-32 cycle per snapshot sample, and per input sample
inline uint32_t bin_word(const AcqJob &job, double hz) {
  return uint32_t(int64_t(std::llround(hz / snapshot_rate(job) * kTwo32)));
}
inline uint32_t track_word(double hz) {
  return uint32_t(int64_t(std::llround(hz / kSampleRate * kTwo32)));
}

// Code fields of a job from the code library's channel setup
inline void set_code(AcqJob &job, const codes::CodeSetup &code, bool boc) {
  const Setup &s = code.setup;
  for (int g = 0; g < 2; ++g) {
    job.lfsr[g].taps = s.lfsr[g].taps;
    job.lfsr[g].init = s.lfsr[g].init;
    job.lfsr[g].mask_pilot = s.lfsr[g].mask_pilot;
    job.lfsr[g].mask_data = s.lfsr[g].mask_data;
    job.lfsr[g].short_len = s.lfsr[g].short_len;
    job.lfsr[g].stages = s.lfsr[g].stages;
    job.lfsr[g].galois = s.lfsr[g].galois;
    job.lfsr[g].epoch_reset = s.lfsr[g].epoch_reset;
  }
  job.pilot_mem = s.pilot_mem;
  job.data_mem = s.data_mem;
  job.mux = s.mux;
  job.mem_base_pilot = s.mem_base_pilot;
  job.mem_base_data = s.mem_base_data;
  job.code_len = s.code_len;
  job.boc = boc;
}

// A search of a C/A code over bins of `step_hz` around `centre_hz`
inline AcqJob ca_job(int prn, double code_doppler_hz, double centre_hz, double step_hz, int bins,
                     int noncoherent) {
  AcqJob job;
  set_code(job, codes::gps_ca(prn), false);
  job.rate = rate_word(kCaChipRate + code_doppler_hz);
  job.bins = uint32_t(bins);
  job.coherent = 1;
  job.noncoherent = uint32_t(noncoherent);
  job.shift = 1;
  job.freq = bin_word(job, centre_hz);
  job.freq_step = bin_word(job, step_hz);
  job.ho_freq = track_word(centre_hz);
  job.ho_freq_step = track_word(step_hz);
  job.new_snapshot = true;
  // A third of a standard deviation of a snapshot sum for the generator's
  // noise (sigma 1 at scale 2, so 512 in conditioned units) over about 18.8
  // inputs, the best step of the 4-bit snapshot
  job.thresh = 40;
  job.detect_threshold = 768;
  return job;
}

// Register writes that stage a job (offsets inside the window)
inline std::vector<std::pair<uint16_t, uint32_t>> job_writes(const AcqJob &job) {
  using namespace acq;
  std::vector<std::pair<uint16_t, uint32_t>> writes;
  writes.push_back({kGenCtrl, (job.pilot_mem ? 1u : 0) | (job.data_mem ? 2u : 0) |
                                  (job.mux ? 4u : 0) | (job.boc ? 16u : 0)});
  writes.push_back({kMemBase, job.mem_base_pilot | (job.mem_base_data << 16)});
  for (int g = 0; g < 2; ++g) {
    const AcqLfsr &lfsr = job.lfsr[g];
    uint16_t base = uint16_t(kLfsrTaps + kLfsrStride * g);
    writes.push_back({base, lfsr.taps});
    writes.push_back({uint16_t(base + 4), lfsr.init});
    writes.push_back({uint16_t(base + 8), lfsr.mask_pilot});
    writes.push_back({uint16_t(base + 12), lfsr.mask_data});
    writes.push_back({uint16_t(base + 16), lfsr.stages | (lfsr.galois ? 1u << 8 : 0) |
                                               (lfsr.epoch_reset ? 1u << 9 : 0) |
                                               (lfsr.short_len << 12)});
  }
  writes.push_back({kCodeLen, job.code_len});
  writes.push_back({kRate, job.rate});
  writes.push_back({kFreq, job.freq});
  writes.push_back({kFreqStep, job.freq_step});
  writes.push_back({kSearch, job.bins | (job.coherent << 8) | (job.noncoherent << 16) |
                                 (job.shift << 24)});
  writes.push_back({kSnap, job.thresh | (job.new_snapshot ? 1u << 16 : 0)});
  writes.push_back({kDetect, job.detect_threshold | (job.separation_hypotheses << 16) |
                                 (job.separation_bins << 20)});
  writes.push_back({kHandover, job.channel | (job.handover ? 1u << 8 : 0) | (job.period << 16)});
  writes.push_back({kHoFreq, job.ho_freq});
  writes.push_back({kHoFreqStep, job.ho_freq_step});
  return writes;
}

// Where a satellite's peak must be: hypothesis (half code units, may be
// fractional) at the snapshot start, and its Doppler
struct Truth {
  double hypothesis = 0.0;
  double doppler = 0.0;
};

inline Truth truth(const AcqJob &job, const siggen::Generator &generator,
                   const siggen::Satellite &satellite, uint64_t snap_start) {
  Truth t;
  double chips = generator.code_position(satellite, snap_start);
  double period = double(job.code_len);
  chips = std::fmod(chips, period);
  if (chips < 0) chips += period;
  t.hypothesis = chips * double(2 << job.unit_log2());
  t.doppler = satellite.doppler;
  return t;
}

// Circular distance in chips between a found hypothesis and the truth
inline double code_error_chips(const AcqJob &job, uint32_t hypothesis, const Truth &t) {
  const double hypotheses = double(job.hypotheses());
  double difference = std::fmod(double(hypothesis) - t.hypothesis, hypotheses);
  if (difference > hypotheses / 2) difference -= hypotheses;
  if (difference < -hypotheses / 2) difference += hypotheses;
  return std::fabs(difference) / double(2 << job.unit_log2());
}

// Doppler of bin b in Hz
inline double bin_hz(const AcqJob &job, uint32_t bin, double centre_hz, double step_hz) {
  return centre_hz + (int(bin) - int(job.bins >> 1)) * step_hz;
}

}  // namespace acqenv
}  // namespace csl
