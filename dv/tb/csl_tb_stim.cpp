// Test stimulus: composite front-end signals and channel images
#include "csl_tb_stim.h"

#include <algorithm>
#include <cmath>

namespace csl_tb {

uint32_t rate_word(double chips_per_second) {
  return static_cast<uint32_t>(std::llround(chips_per_second / kSampleRate * 4294967296.0));
}

uint32_t freq_word(double hertz) {
  return static_cast<uint32_t>(static_cast<int64_t>(std::llround(hertz / kSampleRate * 4294967296.0)));
}

// GPS C/A code from the two ten-stage generators, G2 output from the PRN's two phase taps
std::vector<int8_t> ca_chips(int prn) {
  static const int taps[32][2] = {{2, 6},  {3, 7},  {4, 8},  {5, 9},  {1, 9},  {2, 10}, {1, 8},  {2, 9},
                                  {3, 10}, {2, 3},  {3, 4},  {5, 6},  {6, 7},  {7, 8},  {8, 9},  {9, 10},
                                  {1, 4},  {2, 5},  {3, 6},  {4, 7},  {5, 8},  {6, 9},  {1, 3},  {4, 6},
                                  {5, 7},  {6, 8},  {7, 9},  {8, 10}, {1, 6},  {2, 7},  {3, 8},  {4, 9}};
  int g1[11];
  int g2[11];
  for (int s = 1; s <= 10; ++s) g1[s] = g2[s] = 1;
  const int a = taps[(prn - 1) % 32][0];
  const int b = taps[(prn - 1) % 32][1];
  std::vector<int8_t> chips(1023);
  for (int n = 0; n < 1023; ++n) {
    const int bit = g1[10] ^ g2[a] ^ g2[b];
    chips[n] = static_cast<int8_t>(bit ? -1 : 1);
    const int f1 = g1[3] ^ g1[10];
    const int f2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
    for (int s = 10; s > 1; --s) {
      g1[s] = g1[s - 1];
      g2[s] = g2[s - 1];
    }
    g1[1] = f1;
    g2[1] = f2;
  }
  return chips;
}

uint64_t Component::position(uint64_t sample) const {
  const uint64_t span = static_cast<uint64_t>(chips.size()) << 32;
  const unsigned __int128 pos = static_cast<unsigned __int128>(code_pos0) +
                                static_cast<unsigned __int128>(sample) * code_rate;
  return static_cast<uint64_t>(pos % span);
}

void Composite::sample(uint64_t n, int &i, int &q) {
  double si = noise_ * gauss_(rng_);
  double sq = noise_ * gauss_(rng_);
  for (const Component &c : parts) {
    if (c.chips.empty()) continue;
    const unsigned __int128 pos = static_cast<unsigned __int128>(c.code_pos0) +
                                  static_cast<unsigned __int128>(n) * c.code_rate;
    const uint64_t chip_total = static_cast<uint64_t>(pos >> 32);
    const uint64_t epoch = chip_total / c.chips.size();
    double value = c.chips[chip_total % c.chips.size()] * c.amplitude;
    if (c.bit_epochs > 0) {
      const uint64_t bit = epoch / static_cast<uint64_t>(c.bit_epochs);
      const uint64_t mix = (bit + c.bit_seed) * 0x9E3779B97F4A7C15ull;
      if ((mix >> 63) != 0) value = -value;
    }
    if (n >= c.flip_from) value = -value;
    const double angle = 2.0 * M_PI * static_cast<double>(c.phase(n)) / 4294967296.0;
    si += value * std::cos(angle);
    sq += value * std::sin(angle);
  }
  if (mid_rise) {
    i = std::clamp(static_cast<int>(std::floor(si)), -8, 7);
    q = std::clamp(static_cast<int>(std::floor(sq)), -8, 7);
    return;
  }
  i = std::clamp(static_cast<int>(std::lround(si)), -8, 7);
  q = std::clamp(static_cast<int>(std::lround(sq)), -8, 7);
}

void set_position(Image &image, uint64_t position) {
  image.code_chip = static_cast<uint32_t>(position >> 32);
  image.code_frac = static_cast<uint32_t>(position);
}

uint64_t position_for_epoch(uint32_t code_len, uint32_t code_rate, int sample_index, int blocks_ahead) {
  const uint64_t span = static_cast<uint64_t>(code_len) << 32;
  const uint64_t samples = 16ull * static_cast<uint64_t>(blocks_ahead) + static_cast<uint64_t>(sample_index);
  if (samples == 0) return 0;
  const unsigned __int128 travel = static_cast<unsigned __int128>(samples) * code_rate;
  return static_cast<uint64_t>((static_cast<unsigned __int128>(span) * 64 - travel) % span);
}

Image aligned(Image image, const Component &signal, uint64_t start_block) {
  const uint64_t first = 16 * start_block;
  image.carr_freq = signal.carr_freq;
  image.carr_phase = signal.phase(first);
  image.code_rate = signal.code_rate;
  set_position(image, signal.position(first));
  image.start_block = start_block;
  return image;
}

Image ca_image(int prn, const Component &signal, uint64_t start_block) {
  static const int taps[32][2] = {{2, 6},  {3, 7},  {4, 8},  {5, 9},  {1, 9},  {2, 10}, {1, 8},  {2, 9},
                                  {3, 10}, {2, 3},  {3, 4},  {5, 6},  {6, 7},  {7, 8},  {8, 9},  {9, 10},
                                  {1, 4},  {2, 5},  {3, 6},  {4, 7},  {5, 8},  {6, 9},  {1, 3},  {4, 6},
                                  {5, 7},  {6, 8},  {7, 9},  {8, 10}, {1, 6},  {2, 7},  {3, 8},  {4, 9}};
  Image image;
  image.code_len = 1023;

  // Stage j of a generator is state bit 10 - j, so stage 10 is the output
  image.lfsr_taps[0] = (1u << 7) | (1u << 0);
  image.lfsr_init[0] = 0x3FF;
  image.lfsr_mask_pilot[0] = 1;
  image.lfsr_mask_data[0] = 1;
  image.lfsr_mode[0] = 10;
  image.lfsr_taps[1] = (1u << 8) | (1u << 7) | (1u << 4) | (1u << 2) | (1u << 1) | (1u << 0);
  image.lfsr_init[1] = 0x3FF;
  const uint32_t g2 = (1u << (10 - taps[(prn - 1) % 32][0])) | (1u << (10 - taps[(prn - 1) % 32][1]));
  image.lfsr_mask_pilot[1] = g2;
  image.lfsr_mask_data[1] = g2;
  image.lfsr_mode[1] = 10;
  return aligned(image, signal, start_block);
}

Image short_code_image(uint32_t code_len, uint32_t code_rate, uint64_t start_block, uint64_t position) {
  Image image;
  image.code_len = code_len;
  image.code_rate = code_rate;
  image.start_block = start_block;
  image.lfsr_taps[0] = (1u << 7) | (1u << 0);
  image.lfsr_init[0] = 0x3FF;
  image.lfsr_mask_pilot[0] = 1;
  image.lfsr_mask_data[0] = 1u << 3;
  image.lfsr_mode[0] = 10 | (1u << 9);
  set_position(image, position);
  return image;
}

Image image_from(const csl::codes::CodeSetup &code) {
  Image image;
  for (const auto &[addr, value] : csl::codes::staging_writes(code.setup)) {
    const int lfsr = (addr >= 0x0230 && addr < 0x0270) ? (addr - 0x0230) / 0x20 : 0;
    const uint16_t field = static_cast<uint16_t>(addr - 0x20 * lfsr);
    if (addr == 0x0214) image.code_len = value;
    else if (addr == 0x0220) image.gen_ctrl = value;
    else if (addr == 0x0224) image.mem_base = value;
    else if (addr >= 0x0230 && addr < 0x0270 && field == 0x0230) image.lfsr_taps[lfsr] = value;
    else if (addr >= 0x0230 && addr < 0x0270 && field == 0x0234) image.lfsr_init[lfsr] = value;
    else if (addr >= 0x0230 && addr < 0x0270 && field == 0x0238) image.lfsr_mask_pilot[lfsr] = value;
    else if (addr >= 0x0230 && addr < 0x0270 && field == 0x023C) image.lfsr_mask_data[lfsr] = value;
    else if (addr >= 0x0230 && addr < 0x0270 && field == 0x0240) image.lfsr_short[lfsr] = value;
    else if (addr >= 0x0230 && addr < 0x0270 && field == 0x0244) image.lfsr_mode[lfsr] = value;
    else if (addr == 0x0270) image.sec_ctrl = value;
    else if (addr >= 0x0280 && addr < 0x0290) image.sec_pilot[(addr - 0x0280) / 4] = value;
    else if (addr >= 0x0290 && addr < 0x02A0) image.sec_data[(addr - 0x0290) / 4] = value;
    else if (addr == 0x02A0) image.corr = value;
    else if (addr == 0x02A4) image.interval = value;
  }
  return image;
}

void load_code_memory(Harness &h, const csl::codes::CodeSetup &code) {
  for (const auto &[addr, value] : csl::codes::memory_writes(code)) h.write(addr, value);
}

void LibrarySource::sample(uint64_t n, int &i, int &q) {
  if (n < base_) {
    i = 0;
    q = 0;
    return;
  }
  while (n >= base_ + i_.size()) {
    base_ += i_.size();
    generator.generate(4096, i_, q_);
  }
  i = i_[n - base_];
  q = q_[n - base_];
}

Image aligned_to(Image image, const csl::siggen::Generator &generator, const csl::siggen::Satellite &satellite,
                 uint64_t start_block) {
  const uint64_t first = 16 * start_block;
  const double chips = generator.code_position(satellite, first);
  const double length = static_cast<double>(image.code_len);
  const double wrapped = chips - std::floor(chips / length) * length;
  const double cycles = generator.carrier_cycles(satellite, first);
  image.code_rate = rate_word(satellite.code_rate);
  image.carr_freq = freq_word(satellite.doppler);
  image.carr_phase = static_cast<uint32_t>(static_cast<uint64_t>(std::llround((cycles - std::floor(cycles)) * 4294967296.0)));
  const uint64_t position = static_cast<uint64_t>(std::llround(wrapped * 4294967296.0)) % (static_cast<uint64_t>(image.code_len) << 32);
  set_position(image, position);
  image.start_block = start_block;
  return image;
}

}  // namespace csl_tb
