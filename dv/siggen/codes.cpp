#include "codes.h"

#include <cstdio>
#include <initializer_list>
#include <random>
#include <stdexcept>

namespace csl {
namespace codes {

namespace {

// Stage s of an n-stage register sits at bit n - s, so stage n is the output
uint32_t stage_bit(int stages, int stage) { return 1u << (stages - stage); }

uint32_t stage_mask(int stages, std::initializer_list<int> list) {
  uint32_t mask = 0;
  for (int stage : list) mask |= stage_bit(stages, stage);
  return mask;
}

uint32_t parity(uint32_t value) { return uint32_t(__builtin_parity(value)); }

uint32_t fibonacci_step(uint32_t state, uint32_t taps, int stages) {
  uint32_t feedback = parity(state & taps);
  return (state >> 1) | (feedback << (stages - 1));
}

uint32_t pack_bits(const char *bits) {
  uint32_t value = 0;
  for (int i = 0; bits[i]; ++i) {
    if (bits[i] == '1') value |= 1u << i;
  }
  return value;
}

}  // namespace

// IS-GPS-705, L5 code structure (Neuman-Hofman codes)
const uint32_t kNh10 = pack_bits("0000110101");
const uint32_t kNh20 = pack_bits("00000100110101001110");

// Staging register image

std::vector<RegisterWrite> staging_writes(const Setup &s) {
  std::vector<RegisterWrite> writes;
  uint32_t gen_ctrl = uint32_t(s.pilot_mem) | (uint32_t(s.data_mem) << 1) |
                      (uint32_t(s.mux) << 2) | (uint32_t(s.boc_log2 & 7) << 4);
  writes.emplace_back(reg::kStGenCtrl, gen_ctrl);
  writes.emplace_back(reg::kStMemBase,
                      uint32_t(s.mem_base_pilot) | (uint32_t(s.mem_base_data) << 16));
  writes.emplace_back(reg::kStCodeLen, s.code_len);
  for (int g = 0; g < 2; ++g) {
    const LfsrSetup &lfsr = s.lfsr[g];
    uint16_t base = uint16_t(0x20 * g);
    writes.emplace_back(reg::kStLfsrTaps + base, lfsr.taps);
    writes.emplace_back(reg::kStLfsrInit + base, lfsr.init);
    writes.emplace_back(reg::kStLfsrMaskP + base, lfsr.mask_pilot);
    writes.emplace_back(reg::kStLfsrMaskD + base, lfsr.mask_data);
    writes.emplace_back(reg::kStLfsrShort + base, lfsr.short_len);
    writes.emplace_back(reg::kStLfsrMode + base, uint32_t(lfsr.stages) |
                                                     (uint32_t(lfsr.galois) << 8) |
                                                     (uint32_t(lfsr.epoch_reset) << 9));
  }
  writes.emplace_back(reg::kStSecCtrl,
                      uint32_t(s.sec_pilot_len) | (uint32_t(s.sec_pilot_init) << 8) |
                          (uint32_t(s.sec_data_len) << 16) |
                          (uint32_t(s.sec_data_init) << 24));
  for (int w = 0; w < 4; ++w) {
    writes.emplace_back(uint16_t(reg::kStSecPilot + 4 * w), s.sec_pilot[w]);
    writes.emplace_back(uint16_t(reg::kStSecData + 4 * w), s.sec_data[w]);
  }
  writes.emplace_back(reg::kStCorr, uint32_t(s.offset_early) |
                                        (uint32_t(s.offset_very_early) << 8));
  writes.emplace_back(reg::kStInterval,
                      uint32_t(s.interval_epochs) | (uint32_t(s.align) << 8) |
                          (uint32_t(s.sum_shift) << 12) | (uint32_t(s.one_bit) << 16));
  return writes;
}

std::vector<RegisterWrite> memory_writes(const CodeSetup &code) {
  std::vector<RegisterWrite> writes;
  for (size_t w = 0; w < code.memory.size(); ++w) {
    uint32_t word = (code.memory_base + w) % kCodeMemWords;
    writes.emplace_back(uint16_t(reg::kCodeMem + 4 * word), code.memory[w]);
  }
  return writes;
}

// GPS C/A

std::pair<int, int> gps_ca_taps(int prn) {
  // G2 phase-select stages, IS-GPS-200, table of code phase assignments
  static const int kTaps[32][2] = {
      {2, 6},  {3, 7}, {4, 8}, {5, 9}, {1, 9}, {2, 10}, {1, 8}, {2, 9},
      {3, 10}, {2, 3}, {3, 4}, {5, 6}, {6, 7}, {7, 8},  {8, 9}, {9, 10},
      {1, 4},  {2, 5}, {3, 6}, {4, 7}, {5, 8}, {6, 9},  {1, 3}, {4, 6},
      {5, 7},  {6, 8}, {7, 9}, {8, 10}, {1, 6}, {2, 7}, {3, 8}, {4, 9}};
  if (prn < 1 || prn > 32) throw std::invalid_argument("C/A PRN out of range");
  return {kTaps[prn - 1][0], kTaps[prn - 1][1]};
}

CodeSetup gps_ca(int prn) {
  auto taps = gps_ca_taps(prn);
  CodeSetup code;
  Setup &s = code.setup;
  s.code_len = 1023;

  LfsrSetup &g1 = s.lfsr[0];
  g1.stages = 10;
  g1.taps = stage_mask(10, {3, 10});
  g1.init = 0x3FF;
  g1.mask_pilot = stage_bit(10, 10);
  g1.mask_data = g1.mask_pilot;
  g1.epoch_reset = true;

  LfsrSetup &g2 = s.lfsr[1];
  g2.stages = 10;
  g2.taps = stage_mask(10, {2, 3, 6, 8, 9, 10});
  g2.init = 0x3FF;
  g2.mask_pilot = stage_mask(10, {taps.first, taps.second});
  g2.mask_data = g2.mask_pilot;
  g2.epoch_reset = true;
  return code;
}

// GPS L5

uint32_t l5_xb_state(int advance) {
  const uint32_t taps = stage_mask(13, {1, 3, 4, 6, 7, 8, 12, 13});
  uint32_t state = 0x1FFF;
  for (int i = 0; i < advance; ++i) state = fibonacci_step(state, taps, 13);
  return state;
}

uint32_t lfsr_advance_mask(uint32_t taps, int stages, int advance) {
  // Output functional e0 * A^advance of a Fibonacci register
  uint32_t mask = 1;
  const uint32_t top = 1u << (stages - 1);
  for (int i = 0; i < advance; ++i) {
    uint32_t shifted = (mask & (top - 1)) << 1;
    mask = (mask & top) ? (shifted ^ taps) : shifted;
  }
  return mask;
}

CodeSetup gps_l5(uint32_t xb_i5_state, uint32_t xb_q5_state) {
  CodeSetup code;
  Setup &s = code.setup;
  s.code_len = 10230;

  LfsrSetup &xa = s.lfsr[0];
  xa.stages = 13;
  xa.taps = stage_mask(13, {9, 10, 12, 13});
  xa.init = 0x1FFF;
  xa.short_len = 8190;
  xa.mask_pilot = 1;
  xa.mask_data = 1;
  xa.epoch_reset = true;

  // Q5 reads XB ahead by the distance between its state and the I5 state
  LfsrSetup &xb = s.lfsr[1];
  xb.stages = 13;
  xb.taps = stage_mask(13, {1, 3, 4, 6, 7, 8, 12, 13});
  xb.init = xb_i5_state & 0x1FFF;
  xb.mask_data = 1;
  xb.epoch_reset = true;
  uint32_t state = xb.init;
  int distance = -1;
  for (int d = 0; d < 8191; ++d) {
    if (state == (xb_q5_state & 0x1FFF)) {
      distance = d;
      break;
    }
    state = fibonacci_step(state, xb.taps, 13);
  }
  if (distance < 0) throw std::invalid_argument("L5 XB states not on one sequence");
  xb.mask_pilot = lfsr_advance_mask(xb.taps, 13, distance);

  s.sec_data[0] = kNh10;
  s.sec_data_len = 10;
  s.sec_pilot[0] = kNh20;
  s.sec_pilot_len = 20;
  return code;
}

// GPS L2C

uint32_t l2c_taps() {
  // x^27 + x^24 + x^21 + x^19 + x^16 + x^13 + x^11 + x^9 + x^6 + x^5 + x^4 + x^3 + 1,
  // coefficient of x^k at bit 26 - k for a right-shifting Galois register
  static const int kPowers[] = {0, 3, 4, 5, 6, 9, 11, 13, 16, 19, 21, 24};
  uint32_t taps = 0;
  for (int k : kPowers) taps |= 1u << (26 - k);
  return taps;
}

CodeSetup gps_l2c(uint32_t cm_init, uint32_t cl_init) {
  CodeSetup code;
  Setup &s = code.setup;
  s.mux = true;
  s.code_len = 2 * 10230;

  // CL runs over 75 CM epochs, so it keeps its state across epochs and
  // reloads from its own 767,250-chip short cycle
  LfsrSetup &cl = s.lfsr[0];
  cl.stages = 27;
  cl.galois = true;
  cl.taps = l2c_taps();
  cl.init = cl_init & 0x7FFFFFF;
  cl.short_len = 767250;
  cl.mask_pilot = 1;

  LfsrSetup &cm = s.lfsr[1];
  cm.stages = 27;
  cm.galois = true;
  cm.taps = l2c_taps();
  cm.init = cm_init & 0x7FFFFFF;
  cm.mask_data = 1;
  cm.epoch_reset = true;
  return code;
}

// Memory codes

CodeSetup boc_memory(uint64_t seed, uint32_t length, int boc_log2, bool with_data,
                     uint16_t memory_base) {
  CodeSetup code;
  Setup &s = code.setup;
  s.code_len = length;
  s.boc_log2 = uint8_t(boc_log2);
  s.pilot_mem = true;
  s.data_mem = with_data;
  s.mem_base_pilot = memory_base;
  s.mem_base_data = memory_base;
  code.memory_base = memory_base;

  std::mt19937_64 random(seed);
  const uint32_t chips_per_word = with_data ? 16 : 32;
  const uint32_t words = (length + chips_per_word - 1) / chips_per_word;
  code.memory.resize(words);
  for (uint32_t &word : code.memory) word = uint32_t(random());
  return code;
}

// Chip sequences from the generator definitions

std::vector<int8_t> chip_sequence(const CodeSetup &code, bool data, int64_t count) {
  const Setup &s = code.setup;
  const int64_t length = s.code_len;
  std::vector<int8_t> chips(size_t(count > 0 ? count : 0));
  uint32_t state[2] = {0, 0};
  uint32_t steps[2] = {0, 0};

  auto memory_bit = [&](int64_t own, bool want_data) -> uint32_t {
    const bool both = s.pilot_mem && s.data_mem;
    uint32_t word_index;
    uint32_t bit;
    if (both) {
      word_index = uint32_t(s.mem_base_pilot + own / 16);
      bit = uint32_t(own % 16) + (want_data ? 16 : 0);
    } else {
      word_index = uint32_t((want_data ? s.mem_base_data : s.mem_base_pilot) + own / 32);
      bit = uint32_t(own % 32);
    }
    int64_t offset = (int64_t(word_index % kCodeMemWords) - code.memory_base +
                      kCodeMemWords) % kCodeMemWords;
    if (offset >= int64_t(code.memory.size())) return 0;
    return (code.memory[size_t(offset)] >> bit) & 1;
  };

  for (int64_t m = 0; m < count; ++m) {
    const int64_t epoch = m / length;
    const int64_t index = m % length;
    const bool data_chip = !s.mux || index % 2 == 0;
    const bool pilot_chip = !s.mux || index % 2 == 1;
    const int64_t own = s.mux ? index / 2 : index;
    const bool mine[2] = {pilot_chip, data_chip};

    for (int r = 0; r < 2; ++r) {
      const LfsrSetup &g = s.lfsr[r];
      const uint32_t used = g.stages >= 32 ? ~0u : ((1u << g.stages) - 1);
      const bool first_own = mine[r] && own == 0;
      if (m == 0 || (first_own && g.epoch_reset)) {
        state[r] = g.init & used;
        steps[r] = 0;
      }
    }

    uint32_t bit = 0;
    const bool from_memory = data ? s.data_mem : s.pilot_mem;
    if (from_memory) {
      bit = memory_bit(own, data);
    } else {
      for (int r = 0; r < 2; ++r) {
        const LfsrSetup &g = s.lfsr[r];
        const uint32_t used = g.stages >= 32 ? ~0u : ((1u << g.stages) - 1);
        bit ^= parity(state[r] & (data ? g.mask_data : g.mask_pilot) & used);
      }
    }
    const uint8_t sec_len = data ? s.sec_data_len : s.sec_pilot_len;
    if (sec_len) {
      const uint8_t sec_init = data ? s.sec_data_init : s.sec_pilot_init;
      const auto &sec = data ? s.sec_data : s.sec_pilot;
      int64_t position = (epoch + sec_init) % sec_len;
      bit ^= (sec[size_t(position / 32)] >> (position % 32)) & 1;
    }
    const bool present = data ? data_chip : pilot_chip;
    chips[size_t(m)] = present ? (bit ? -1 : 1) : 0;

    for (int r = 0; r < 2; ++r) {
      if (!mine[r]) continue;
      const LfsrSetup &g = s.lfsr[r];
      const uint32_t used = g.stages >= 32 ? ~0u : ((1u << g.stages) - 1);
      if (g.short_len && steps[r] + 1 == g.short_len) {
        state[r] = g.init & used;
        steps[r] = 0;
        continue;
      }
      const uint32_t taps = g.taps & used;
      if (g.stages == 0) {
        state[r] = 0;
      } else if (g.galois) {
        state[r] = ((state[r] >> 1) ^ ((state[r] & 1) ? taps : 0)) & used;
      } else {
        state[r] = fibonacci_step(state[r], taps, g.stages) & used;
      }
      steps[r] += 1;
    }
  }
  return chips;
}

// Test case files

bool save_memory(const std::string &path, const CodeSetup &code) {
  FILE *file = std::fopen(path.c_str(), "w");
  if (!file) return false;
  std::fprintf(file,
               "# Generated by dv/unit/model/tb.cpp --write-cases from the code library\n");
  std::fprintf(file, "# memory code, base %u, %zu words, code_len %u, boc_log2 %u\n",
               unsigned(code.memory_base), code.memory.size(),
               unsigned(code.setup.code_len), unsigned(code.setup.boc_log2));
  for (uint32_t word : code.memory) std::fprintf(file, "%08x\n", word);
  return std::fclose(file) == 0;
}

bool load_memory(const std::string &path, CodeSetup &code) {
  FILE *file = std::fopen(path.c_str(), "r");
  if (!file) return false;
  code.memory.clear();
  char line[128];
  while (std::fgets(line, sizeof line, file)) {
    if (line[0] == '#' || line[0] == '\n') continue;
    unsigned word = 0;
    if (std::sscanf(line, "%x", &word) != 1) {
      std::fclose(file);
      return false;
    }
    code.memory.push_back(word);
  }
  std::fclose(file);
  return true;
}

}  // namespace codes
}  // namespace csl
