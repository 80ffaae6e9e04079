// The loop unit under test, with its ports packed as csl_pkg lays them out
#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "csl_loop_model.h"

namespace loopbench {

// Bit vector for packed struct ports
struct Bits {
  explicit Bits(int width) : width(width), words(size_t((width + 31) / 32), 0) {}
  void set(int lsb, int count, uint64_t value);
  uint64_t get(int lsb, int count) const;
  int width;
  std::vector<uint32_t> words;
};

// csl_dump_t: the dump side's align, aligned, sec_code, sec_len and sec_index
// take the 146 bits below one_bit
constexpr int kDumpLow = 146;
constexpr int kDumpBits = 618;
constexpr int kSyncBits = 13;
constexpr int kResBits = 64;
constexpr int kUpdateBits = 275;

Bits pack_dump(const csl::DumpEntry &entry, bool gap = false);
csl::DumpEntry unpack_dump(const Bits &bits);
uint32_t pack_sync(const csl::SyncInfo &sync);
csl::LoopUpdate unpack_update(const Bits &bits);
uint64_t pack_result(const csl::LoopResult &result);

// The model's dump entry may not have the gap flag yet, so the testbench
// keeps the flags beside the entries and hands them on where the field exists
template <typename T>
auto set_model_gap(T &entry, bool gap, int) -> decltype(entry.gap = gap, void()) {
  entry.gap = gap;
}
template <typename T>
void set_model_gap(T &, bool, long) {}

struct Posted {
  int channel = 0;
  csl::LoopUpdate update;
};

// What the unit produced for a batch of entries
struct Outcome {
  std::vector<csl::DumpEntry> dumps;      // passed on to the host, in order
  std::vector<std::vector<uint32_t>> dump_words;
  std::vector<uint64_t> results;
  std::vector<uint32_t> win_counts;       // WIN_COUNT after each record's dump
  std::vector<Posted> updates;            // posted, in order
  int late = 0;
  int events = 0;
  uint64_t cycles = 0;
  bool timed_out = false;
};

class LoopUnit {
 public:
  virtual ~LoopUnit() = default;
  // Feeds the entries of one block after a front block pulse for `block`.
  // With block_cycles > 0 the following blocks are pulsed every block_cycles
  // cycles until every entry has come out.
  virtual Outcome run(int64_t block, const std::vector<csl::DumpEntry> &entries,
                      const std::vector<csl::SyncInfo> &syncs, const std::vector<uint8_t> &gaps,
                      int block_cycles) = 0;
  // One register window access; returns false if no done pulse came
  virtual bool window(bool write, uint16_t addr, uint32_t data, bool &error, uint32_t &rdata) = 0;
  virtual bool assertion_failed() const = 0;
  // Share of cycles in which host_loop_ready is high (1 by default)
  virtual void host_ready(double share) { (void)share; }
  virtual std::string name() const = 0;
};

std::unique_ptr<LoopUnit> make_rtl_unit(int argc, char **argv);
std::unique_ptr<LoopUnit> make_model_unit();

}  // namespace loopbench
