// Test stimulus: composite front-end signals and channel images
#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "codes.h"
#include "csl_tb.h"
#include "siggen.h"

namespace csl_tb {

constexpr double kSampleRate = 38.4e6;

uint32_t rate_word(double chips_per_second);
uint32_t freq_word(double hertz);
std::vector<int8_t> ca_chips(int prn);

// One signal in the composite, aligned to a channel by integer NCO words
struct Component {
  std::vector<int8_t> chips;
  uint32_t code_rate = 0;
  uint64_t code_pos0 = 0;
  uint32_t carr_freq = 0;
  uint32_t carr_phase0 = 0;
  double amplitude = 1.0;
  int bit_epochs = 0;
  uint32_t bit_seed = 1;
  uint64_t flip_from = UINT64_MAX;

  uint64_t position(uint64_t sample) const;
  uint32_t phase(uint64_t sample) const { return carr_phase0 + static_cast<uint32_t>(sample) * carr_freq; }
};

class Composite {
 public:
  explicit Composite(uint64_t seed, double noise = 2.0) : rng_(seed), noise_(noise) {}
  void add(const Component &component) { parts.push_back(component); }
  void sample(uint64_t n, int &i, int &q);
  SampleSource source() {
    return [this](uint64_t n, int &i, int &q) { sample(n, i, q); };
  }
  std::vector<Component> parts;
  // Mid-rise converter (code c stands for c + 1/2 LSB) instead of rounding
  bool mid_rise = false;

 private:
  std::mt19937_64 rng_;
  std::normal_distribution<double> gauss_{0.0, 1.0};
  double noise_;
};

// Channel images
Image ca_image(int prn, const Component &signal, uint64_t start_block);
Image aligned(Image image, const Component &signal, uint64_t start_block);
Image short_code_image(uint32_t code_len, uint32_t code_rate, uint64_t start_block, uint64_t position);

// Code fields of an image from the code library
Image image_from(const csl::codes::CodeSetup &code);
void load_code_memory(Harness &h, const csl::codes::CodeSetup &code);

// Library generator served sample by sample
class LibrarySource {
 public:
  explicit LibrarySource(uint64_t seed) : generator(seed) {}
  void sample(uint64_t n, int &i, int &q);
  SampleSource source() {
    return [this](uint64_t n, int &i, int &q) { sample(n, i, q); };
  }
  csl::siggen::Generator generator;

 private:
  uint64_t base_ = 0;
  std::vector<int> i_;
  std::vector<int> q_;
};

// NCO words of a library satellite at the first sample of a block
Image aligned_to(Image image, const csl::siggen::Generator &generator, const csl::siggen::Satellite &satellite,
                 uint64_t start_block);

// Start position that puts the first epoch of an image on a chosen sample index
uint64_t position_for_epoch(uint32_t code_len, uint32_t code_rate, int sample_index, int blocks_ahead);
void set_position(Image &image, uint64_t position);

}  // namespace csl_tb
