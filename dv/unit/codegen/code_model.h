// Reference code streams, written from the numerics page
#pragma once
#include <cstdint>
#include <vector>

namespace code_model {

struct Lfsr {
  uint32_t taps = 0;
  uint32_t init = 0;
  uint32_t mask_pilot = 0;
  uint32_t mask_data = 0;
  uint32_t short_len = 0;
  uint32_t stages = 1;
  bool galois = false;
  bool epoch_reset = false;
};

struct Setup {
  Lfsr lfsr[2];
  bool pilot_mem = false;
  bool data_mem = false;
  bool mux = false;
  uint32_t boc_log2 = 0;
  uint32_t mem_base_pilot = 0;
  uint32_t mem_base_data = 0;
  uint32_t code_len = 1023;
  uint32_t sec_pilot[4] = {0, 0, 0, 0};
  uint32_t sec_pilot_len = 0;
  uint32_t sec_pilot_init = 0;
  uint32_t sec_data[4] = {0, 0, 0, 0};
  uint32_t sec_data_len = 0;
  uint32_t sec_data_init = 0;
  uint32_t offset_early = 8;
  uint32_t offset_very_early = 8;
  // Shape taps: tap k at shape_first + k x shape_step (1/32 chip)
  bool shape_enable = false;
  int shape_first = 0;
  uint32_t shape_step = 0;
};

constexpr int kTaps = 8;

inline int tap_offset(const Setup& s, int tap) { return s.shape_first + tap * int(s.shape_step); }

inline int parity(uint32_t value) { return __builtin_popcount(value) & 1; }
inline uint32_t low_mask(uint32_t stages) { return stages >= 32 ? ~0u : (1u << stages) - 1; }

// One register, stepped only on its own chips
struct Register {
  const Lfsr* setup = nullptr;
  uint32_t state = 0;
  uint32_t steps = 0;  // since the last load
  bool reload_due = false;

  void load() {
    state = setup->init & low_mask(setup->stages);
    steps = 0;
    reload_due = false;
  }

  void step() {
    const uint32_t mask = low_mask(setup->stages);
    steps++;
    if (setup->short_len != 0 && steps == setup->short_len) {
      load();
      return;
    }
    if (setup->galois) {
      state = (state >> 1) ^ ((state & 1) ? (setup->taps & mask) : 0);
    } else {
      uint32_t feedback = parity(state & setup->taps & mask);
      state = (state >> 1) | (feedback << (setup->stages - 1));
    }
    state &= mask;
  }

  int out(uint32_t mask) const { return parity(state & mask & low_mask(setup->stages)); }
};

// Both streams from the arm epoch on, chip m = e * L + i
class Stream {
 public:
  Stream(const Setup& setup, const std::vector<uint32_t>& memory) : s_(setup), memory_(memory) {
    for (int g = 0; g < 2; g++) {
      reg_[g].setup = &s_.lfsr[g];
      reg_[g].load();
    }
  }

  // -1, 0 or +1; every chip before the arm epoch is 0
  int chip(bool pilot, int64_t m) {
    if (m < 0) return 0;
    while (int64_t(pilot_.size()) <= m) generate();
    return pilot ? pilot_[m] : data_[m];
  }

  const Setup& setup() const { return s_; }

  // Both secondary codes take index `index` in epoch `epoch` and step from there
  void restart_secondary(uint64_t epoch, uint32_t index) { restarts_.push_back({epoch, index}); }

  // Chips generated so far, all of them fixed
  int64_t generated() const { return int64_t(pilot_.size()); }

 private:
  // Restarts in epoch order, each (epoch, index)
  std::vector<std::pair<uint64_t, uint32_t>> restarts_;

  int sec_bit(const uint32_t* code, uint32_t len, uint32_t init, uint64_t epoch) const {
    if (len == 0) return 0;
    uint32_t index = uint32_t((epoch + init) % len);
    for (const auto& restart : restarts_) {
      if (epoch >= restart.first) index = uint32_t((restart.second + (epoch - restart.first)) % len);
    }
    return (code[index / 32] >> (index % 32)) & 1;
  }

  int memory_bit(bool pilot, uint32_t number) const {
    if (s_.pilot_mem && s_.data_mem) {
      uint32_t word = memory_[(s_.mem_base_pilot + (number >> 4)) % 4096];
      return (word >> ((pilot ? 0 : 16) + number % 16)) & 1;
    }
    uint32_t base = pilot ? s_.mem_base_pilot : s_.mem_base_data;
    uint32_t word = memory_[(base + (number >> 5)) % 4096];
    return (word >> (number % 32)) & 1;
  }

  void generate() {
    if (index_ == 0 && epoch_ > 0) {
      for (int g = 0; g < 2; g++) {
        if (s_.lfsr[g].epoch_reset) reg_[g].reload_due = true;
      }
    }

    // LFSR 0 owns the odd chips and LFSR 1 the even ones under multiplexing
    bool own[2] = {!s_.mux || (index_ & 1) != 0, !s_.mux || (index_ & 1) == 0};
    for (int g = 0; g < 2; g++) {
      if (own[g] && reg_[g].reload_due) reg_[g].load();
    }

    uint32_t number = s_.mux ? index_ >> 1 : index_;
    int pilot_bit = s_.pilot_mem ? memory_bit(true, number)
                                 : (reg_[0].out(s_.lfsr[0].mask_pilot) ^
                                    reg_[1].out(s_.lfsr[1].mask_pilot));
    int data_bit = s_.data_mem ? memory_bit(false, number)
                               : (reg_[0].out(s_.lfsr[0].mask_data) ^
                                  reg_[1].out(s_.lfsr[1].mask_data));
    pilot_bit ^= sec_bit(s_.sec_pilot, s_.sec_pilot_len, s_.sec_pilot_init, epoch_);
    data_bit ^= sec_bit(s_.sec_data, s_.sec_data_len, s_.sec_data_init, epoch_);

    bool pilot_here = !s_.mux || (index_ & 1) != 0;
    bool data_here = !s_.mux || (index_ & 1) == 0;
    pilot_.push_back(pilot_here ? (pilot_bit ? -1 : 1) : 0);
    data_.push_back(data_here ? (data_bit ? -1 : 1) : 0);

    for (int g = 0; g < 2; g++) {
      if (own[g]) reg_[g].step();
    }
    index_++;
    if (index_ == s_.code_len) {
      index_ = 0;
      epoch_++;
    }
  }

  Setup s_;
  const std::vector<uint32_t>& memory_;
  Register reg_[2];
  uint64_t epoch_ = 0;
  uint32_t index_ = 0;
  std::vector<int8_t> pilot_;
  std::vector<int8_t> data_;
};

// Replica at position x in 2^-32 chip from the arm epoch: the stream's chip
// at floor(x / 2^32) times the BOC sign at x
inline int replica(Stream& stream, bool pilot, __int128 x) {
  const int chip = stream.chip(pilot, int64_t(x >> 32));
  const uint32_t b = stream.setup().boc_log2;
  const int negative = (b >= 1 && b <= 4) ? int((uint64_t(x) >> (32 - b)) & 1) : 0;
  return negative ? -chip : chip;
}

}  // namespace code_model
