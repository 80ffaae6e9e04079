// Reference NCO of one block, written from the numerics page
#pragma once
#include <cstdint>

namespace nco_model {

struct Words {
  uint32_t phase = 0;
  uint32_t freq = 0;
  uint64_t cycles = 0;  // 40 bits
  uint32_t frac = 0;
  uint32_t chip = 0;
  uint32_t rate = 0;
  uint32_t epoch_count = 0;
  bool epoch_at_first = false;
  uint32_t len = 16;
};

struct Block {
  uint32_t phase[17];
  uint64_t cycles[17];
  uint64_t position[17];  // a_k = chip * 2^32 + frac + k * R
  bool epoch_valid = false;
  int epoch_sample = 0;
  uint32_t epoch_phase = 0;
  uint32_t meas_phase = 0;
  uint64_t meas_cycles = 0;
  uint32_t meas_frac = 0;
  uint32_t meas_chip = 0;
  uint32_t meas_epoch_count = 0;
  Words next;
};

constexpr uint64_t kCycleMask = (uint64_t(1) << 40) - 1;

// counting is false while waiting for the arm epoch
inline Block run(const Words& w, bool counting, bool strobe_valid, int strobe_sample) {
  Block b;
  using u128 = unsigned __int128;
  const u128 phi_mask = (u128(1) << 72) - 1;
  const u128 phi = (u128(w.cycles & kCycleMask) << 32) | w.phase;
  const __int128 freq = int32_t(w.freq);
  const uint64_t len_wide = uint64_t(w.len) << 32;

  for (int k = 0; k <= 16; k++) {
    u128 phi_k = (phi + u128(__int128(k) * freq)) & phi_mask;
    b.phase[k] = uint32_t(phi_k);
    b.cycles[k] = uint64_t(phi_k >> 32) & kCycleMask;
    b.position[k] = (uint64_t(w.chip) << 32) + w.frac + uint64_t(k) * w.rate;
  }

  if (w.epoch_at_first) {
    b.epoch_valid = true;
    b.epoch_sample = 0;
  } else {
    for (int k = 1; k <= 15; k++) {
      if (b.position[k - 1] < len_wide && len_wide <= b.position[k]) {
        b.epoch_valid = true;
        b.epoch_sample = k;
        break;
      }
    }
  }
  if (b.epoch_valid) b.epoch_phase = b.phase[b.epoch_sample];

  if (strobe_valid) {
    int k = strobe_sample;
    b.meas_phase = b.phase[k];
    b.meas_cycles = b.cycles[k];
    b.meas_frac = uint32_t(b.position[k]);
    uint64_t chip = b.position[k] >> 32;
    if (chip >= w.len) chip -= w.len;
    b.meas_chip = uint32_t(chip);
    b.meas_epoch_count = 0;
    if (counting) {
      b.meas_epoch_count = w.epoch_count;
      if (b.epoch_valid && b.epoch_sample <= k) b.meas_epoch_count++;
    }
  }

  b.next = w;
  b.next.phase = b.phase[16];
  b.next.cycles = b.cycles[16];
  uint64_t a16 = b.position[16];
  if (a16 >= len_wide) a16 -= len_wide;
  b.next.chip = uint32_t(a16 >> 32);
  b.next.frac = uint32_t(a16);
  b.next.epoch_at_first = b.position[15] < len_wide && len_wide <= b.position[16];
  b.next.epoch_count = 0;
  if (counting) b.next.epoch_count = w.epoch_count + (b.epoch_valid ? 1 : 0);
  return b;
}

}  // namespace nco_model
