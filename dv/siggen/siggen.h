// Front-end sample generator: satellites, noise and 4-bit quantization
#pragma once

#include <cstddef>
#include <cstdint>
#include <random>
#include <vector>

namespace csl {
namespace siggen {

constexpr double kSampleRate = 38.4e6;

// A late copy of a satellite's signal with the same code, data bits,
// secondary code and BOC
struct Reflection {
  double delay = 0.0;      // chips behind the direct path, >= 0
  double amplitude = 0.0;  // relative to the direct path
  double phase = 0.0;      // carrier offset in cycles
  double doppler = 0.0;    // Hz
};

constexpr size_t kMaxReflections = 2;

struct Satellite {
  // Chip values (-1, 0, +1) from chip 0, repeated with the vector's length.
  // A sequence that covers the secondary code's period carries the secondary
  // code too. The data stream carries the data bits.
  std::vector<int8_t> pilot_chips;
  std::vector<int8_t> data_chips;
  double pilot_weight = 0.0;  // amplitude shares, normalised to total power A^2
  double data_weight = 1.0;
  double pilot_phase = 0.0;  // pilot carrier offset in cycles (0.25 puts it on Q)
  int boc_log2 = 0;

  // Code position in chips at sample 0, and its rate and rate change
  double code_phase = 0.0;
  double code_rate = 1.023e6;
  double code_rate_change = 0.0;  // chips/s^2

  // Carrier: phase in cycles at sample 0, Doppler and Doppler rate
  double carrier_phase = 0.0;
  double doppler = 0.0;
  double doppler_rate = 0.0;

  // Data bits on the data stream, bit b covering chips
  // [bit_offset + b * chips_per_bit, bit_offset + (b + 1) * chips_per_bit)
  std::vector<int8_t> data_bits;  // 0 or 1; empty for none; repeats
  double chips_per_bit = 20460.0;
  double bit_offset = 0.0;

  // Level: C/N0 in dB-Hz, or a fixed amplitude when amplitude > 0
  double cn0_dbhz = 45.0;
  double amplitude = 0.0;

  // Up to kMaxReflections paths added to the direct one
  std::vector<Reflection> reflections;
};

class Generator {
 public:
  explicit Generator(uint64_t seed = 1, double sample_rate = kSampleRate);

  void add(const Satellite &satellite) { satellites_.push_back(satellite); }
  std::vector<Satellite> &satellites() { return satellites_; }

  // Noise sigma per component before scaling; 0 for a noiseless signal
  double sigma = 1.0;
  // Quantizer input gain: sample = clamp(round(scale * x), -8, 7)
  double scale = 2.0;
  // Mid-rise converter: sample = clamp(floor(scale * x), -8, 7), so code c
  // stands for c + 1/2 LSB and no code sits at zero. The default mid-tread
  // quantizer puts a fifth of the samples on code 0 at a sigma of 2 LSB.
  bool mid_rise = false;

  // Next count samples
  void generate(size_t count, std::vector<int> &i_samples, std::vector<int> &q_samples);
  // Unquantized complex value of the sum of satellites at sample n
  void signal(uint64_t n, double &i_value, double &q_value) const;

  // Amplitude A of a satellite, from C/N0 = A^2 fs / (2 sigma^2)
  double amplitude(const Satellite &satellite) const;
  // Chip position and carrier phase (cycles) of a satellite at sample n
  double code_position(const Satellite &satellite, uint64_t n) const;
  double carrier_cycles(const Satellite &satellite, uint64_t n) const;

  uint64_t sample_index() const { return next_sample_; }

 private:
  std::vector<Satellite> satellites_;
  double sample_rate_;
  uint64_t next_sample_ = 0;
  double normal();
  void add_path(const Satellite &sat, double position, double theta, double a, double &i_value,
                double &q_value) const;
  void check_reflections() const;
  // Amplitude of each satellite's streams, before the weights
  std::vector<double> path_gains() const;
  void signal(uint64_t n, const std::vector<double> &gains, double &i_value, double &q_value) const;

  std::mt19937_64 random_;
  bool spare_valid_ = false;
  double spare_ = 0.0;
};

int quantize(double value, double scale, bool mid_rise = false);

}  // namespace siggen
}  // namespace csl
