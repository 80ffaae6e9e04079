// Spreading codes as channel staging values and as chip sequences
#pragma once

#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "../model/csl_model.h"

namespace csl {
namespace codes {

// Code part of a channel image, plus the code SRAM words it needs
struct CodeSetup {
  Setup setup;
  uint16_t memory_base = 0;
  std::vector<uint32_t> memory;
};

using RegisterWrite = std::pair<uint16_t, uint32_t>;

// Register writes for every code and correlator field of the staging image
// (ST_GEN_CTRL, ST_MEM_BASE, ST_CODE_LEN, both LFSRs, the secondary codes,
// ST_CORR and ST_INTERVAL)
std::vector<RegisterWrite> staging_writes(const Setup &setup);
// Code SRAM writes through the register window
std::vector<RegisterWrite> memory_writes(const CodeSetup &code);

// GPS C/A, PRN 1 to 32: G1 in LFSR 0, G2 in LFSR 1 with the PRN's two
// phase-select stages as its mask
CodeSetup gps_ca(int prn);
// G2 phase-select stages of a PRN
std::pair<int, int> gps_ca_taps(int prn);

// GPS L5 with XA (short cycle 8,190) in LFSR 0 and XB in LFSR 1. I5 is the
// data stream with NH10, Q5 the pilot stream with NH20. The XB states are
// given as register values with stage s at bit 13 - s.
CodeSetup gps_l5(uint32_t xb_i5_state, uint32_t xb_q5_state);
// The XB state reached after a number of steps from all ones
uint32_t l5_xb_state(int advance);
// Mask that reads a Fibonacci LFSR's output delayed by minus `advance` chips
uint32_t lfsr_advance_mask(uint32_t taps, int stages, int advance);

// GPS L2C, multiplexed: CM on even chips as data (LFSR 1), CL on odd chips as
// pilot (LFSR 0). Both registers are Galois with the 27-stage polynomial.
CodeSetup gps_l2c(uint32_t cm_init, uint32_t cl_init);
uint32_t l2c_taps();

// Pseudo-random memory code with a BOC subcarrier, made from a seed.
// Pilot only, or pilot and data packed into one word per 16 chips.
CodeSetup boc_memory(uint64_t seed, uint32_t length, int boc_log2, bool with_data,
                     uint16_t memory_base);

// Neuman-Hofman codes, first bit in bit 0
extern const uint32_t kNh10;
extern const uint32_t kNh20;

// Chip values (-1, 0, +1) of a stream for chips m = 0 to count - 1 from the
// arm epoch, built from the generator definitions and independent of the model.
// BOC is not applied here.
std::vector<int8_t> chip_sequence(const CodeSetup &code, bool data, int64_t count);

// Read and write a memory code as text (one hex word a line) for test cases
bool save_memory(const std::string &path, const CodeSetup &code);
bool load_memory(const std::string &path, CodeSetup &code);

}  // namespace codes
}  // namespace csl
