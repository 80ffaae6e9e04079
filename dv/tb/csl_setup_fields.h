// Fields of csl_setup_t, most significant first, for benches that unpack it
#pragma once

#include <vector>

namespace csl {

struct SetupField {
  const char *name;
  int width;
};

// The slot part, then the loop and dump-side words
inline const std::vector<SetupField> &setup_fields() {
  static const std::vector<SetupField> fields = {
      {"shape.enable", 1},    {"shape.first", 8},        {"shape.step", 6},
      {"lfsr1.taps", 27},     {"lfsr1.init", 27},        {"lfsr1.mask_pilot", 27},
      {"lfsr1.mask_data", 27}, {"lfsr1.short_len", 20},  {"lfsr1.stages", 5},
      {"lfsr1.galois", 1},    {"lfsr1.epoch_reset", 1},  {"lfsr0.taps", 27},
      {"lfsr0.init", 27},     {"lfsr0.mask_pilot", 27},  {"lfsr0.mask_data", 27},
      {"lfsr0.short_len", 20}, {"lfsr0.stages", 5},      {"lfsr0.galois", 1},
      {"lfsr0.epoch_reset", 1}, {"pilot_mem", 1},        {"data_mem", 1},
      {"mux", 1},             {"boc_log2", 3},           {"mem_base_pilot", 12},
      {"mem_base_data", 12},  {"code_len", 20},          {"sec_pilot", 128},
      {"sec_pilot_len", 8},   {"sec_pilot_init", 7},     {"sec_data", 128},
      {"sec_data_len", 8},    {"sec_data_init", 7},      {"offset_early", 5},
      {"offset_very_early", 5}, {"interval_epochs", 5},  {"align", 2},
      {"sum_shift", 2},       {"one_bit", 1},            {"loop_cfg", 256},
      {"sync_cfg", 16}};
  return fields;
}

inline int setup_bits() {
  int total = 0;
  for (const SetupField &field : setup_fields()) total += field.width;
  return total;
}

}  // namespace csl
