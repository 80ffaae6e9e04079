// Reference model of the loop unit (discriminators, lock detection, loop filters, PCPC)
#pragma once

#include <array>
#include <cstddef>
#include <cstdint>

namespace csl {

constexpr int kLoopChannels = 96;
constexpr int kLoopCorrelators = 6;
constexpr int kLoopWords = 8;
constexpr int kLoopFields = 15;
constexpr int kLoopFieldFirst = 5;
constexpr int kSyncField = 13;

// carr_disc
constexpr uint8_t kCarrDiscAtan2 = 0;
constexpr uint8_t kCarrDiscCostas = 1;
constexpr uint8_t kCarrDiscNbdpd = 2;
constexpr uint64_t kUpdateLatencyBlocks = 128;

// csl_sum_t
struct LoopSum {
  int32_t i = 0;
  int32_t q = 0;
};

// csl_marker_t, carried in the sums of a start or apply marker
struct Marker {
  uint16_t mask = 0;
  uint16_t sync_cfg = 0;
  std::array<uint32_t, kLoopWords> loop_cfg{};
};

// csl_dump_t
struct DumpEntry {
  bool start_marker = false;
  bool apply_marker = false;
  uint8_t channel = 0;
  uint8_t generation = 0;
  bool setup_version = false;
  bool last = false;
  bool first = false;
  bool saturated = false;
  bool freq_committed = false;
  bool gap = false;  // the channel's previous dump was dropped at the queue
  uint64_t boundary = 0;
  std::array<LoopSum, kLoopCorrelators> sums{};  // VE, E, P, L, VL, DP
  uint32_t start_phase = 0;
  uint32_t carr_freq = 0;
  uint32_t code_rate = 0;
  uint8_t interval_epochs = 1;
  bool one_bit = false;
};

// A marker's setup packed into and read from the sums
void encode_marker(DumpEntry &entry, const Marker &marker);
Marker decode_marker(const DumpEntry &entry);

// csl_align_t and csl_sync_info_t
struct AlignInfo {
  bool valid = false;
  uint8_t interval_count = 0;
  bool sec_valid = false;
  uint8_t sec_index = 0;
  bool aligned = false;
};

struct SyncInfo {
  bool bit_sync = false;
  bool sec_sync = false;
  bool sync_fail = false;
  bool sync_event = false;
  AlignInfo align;
};

// csl_loop_status_t and csl_update_t
struct LoopStatus {
  uint16_t cn0 = 0;
  uint16_t flags = 0;
  uint32_t residual_phase = 0;
  uint32_t residual_rate = 0;
};

struct LoopUpdate {
  uint64_t target_block = 0;
  uint8_t generation = 0;
  bool setup_version = false;
  bool carr_freq_valid = false;
  bool code_rate_valid = false;
  bool cycle_step_valid = false;
  bool status_valid = false;
  uint32_t carr_freq = 0;
  uint32_t code_rate = 0;
  int16_t cycle_step = 0;
  uint32_t phase_step = 0;
  LoopStatus status;

  bool operator==(const LoopUpdate &other) const;
  bool operator!=(const LoopUpdate &other) const { return !(*this == other); }
};

// csl_loop_res_t, plus the update the dump posts
struct LoopResult {
  uint16_t phase_err = 0;
  uint16_t code_err = 0;
  uint16_t cn0 = 0;
  uint16_t flags = 0;
  bool has_update = false;
  LoopUpdate update;
};

}  // namespace csl

namespace csl {

// Loop setup words decoded
struct LoopSetup {
  bool carr_en = false;
  bool code_en = false;
  bool fll_en = false;
  bool third = false;
  bool aid_en = false;
  bool pcpc = false;
  uint8_t carr_disc = 0;
  bool carr_data = false;
  bool fll_data = false;
  bool dll_wide = false;
  uint16_t kp = 0, kf = 0, ka = 0, kff = 0, kfa = 0;
  uint16_t kdp = 0, kdi = 0;
  uint32_t ratio = 0;
  uint16_t k1 = 0, k2 = 0;
  uint8_t h2_shift = 0;
  uint8_t cn0_log2 = 1;
  int16_t cn0_offset = 0;
  uint8_t pli_shift = 0;
  uint8_t lock_thr = 0;
  uint8_t jump_thr = 0;
};

LoopSetup decode_loop_setup(const std::array<uint32_t, kLoopWords> &words);

// Discriminator request and answer
struct DiscRequest {
  std::array<LoopSum, kLoopCorrelators> sums{};
  int32_t prev_i = 0;
  int32_t prev_q = 0;
  bool prev_valid = false;
  uint32_t rotate = 0;
  uint8_t carr_disc = 0;
  bool carr_data = false;
  bool fll_data = false;
  bool dll_wide = false;
};

struct DiscAnswer {
  int16_t phase_err = 0;
  int16_t freq_err = 0;
  int16_t code_err = 0;
  int32_t prompt_i = 0;
  int32_t prompt_q = 0;
  uint64_t prompt_power = 0;
  bool boc_false_lock = false;
};

DiscAnswer discriminate(const DiscRequest &request);

// Status flag bits of the loop unit
namespace loopflag {
constexpr uint16_t kLock = 1u << 0;
constexpr uint16_t kCn0Valid = 1u << 1;
constexpr uint16_t kLockLoss = 1u << 2;
constexpr uint16_t kPhaseJump = 1u << 3;
constexpr uint16_t kHalfCycle = 1u << 4;
constexpr uint16_t kBocFalseLock = 1u << 5;
constexpr uint16_t kPcpc = 1u << 6;
constexpr uint16_t kClosed = 1u << 7;
}  // namespace loopflag

class LoopModel {
 public:
  LoopModel();
  void reset();
  LoopResult process(const DumpEntry &dump, const SyncInfo &sync);

  struct State {
    bool valid = false;
    uint8_t generation = 0;
    std::array<std::array<uint32_t, kLoopWords>, 2> buffer{};
    uint64_t v = 0, a = 0, vc = 0;
    uint32_t f_ref = 0;
    uint32_t r_ref = 0;  // code rate the dump rate check last saw
    int32_t prev_i = 0, prev_q = 0;
    bool prev_valid = false;
    int16_t e_prev = 0;
    uint16_t pli = 0x7FFF;
    bool locked = false;
    uint8_t slips = 0;
    uint16_t cn0 = 0;
    bool cn0_valid = false;
    uint32_t win_count = 0;
    int64_t sum_i = 0, sum_q = 0;
    uint64_t sum_p = 0;
    uint8_t epochs = 0;
    bool one_bit = false;
    bool pcpc_on = false;
    uint32_t theta = 0, omega = 0, g = 0;
    uint32_t raw_prev = 0;
    bool raw_valid = false;
    uint32_t step = 0;
    bool step_valid = false;
    uint64_t bound_prev = 0;
    bool bound_valid = false;
    uint32_t res_phase = 0, res_rate = 0;
    uint64_t res_target = 0;
    bool res_valid = false;
  };
  const State &state(int channel) const { return channels_[std::size_t(channel)]; }

 private:
  void restart_windows(State &s);
  std::array<State, kLoopChannels> channels_;
};

}  // namespace csl
