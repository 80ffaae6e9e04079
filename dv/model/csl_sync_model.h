// Model of the dump side: bit sync, secondary-code sync and alignment posts
#pragma once

#include <array>
#include <cstdint>

#include "csl_model.h"

namespace csl {

namespace sync_reg {
constexpr uint16_t kBit = 0x00;
constexpr uint16_t kSec = 0x04;
constexpr uint16_t kTimeout = 0x08;
constexpr uint16_t kCount = 0x0C;
}  // namespace sync_reg

// ST_SYNC fields
constexpr uint16_t kSyncBitLenMask = 0x1F;
constexpr uint16_t kSyncCfgMask = 0x3F;

class SyncModel : public DumpSide {
 public:
  SyncModel() { reset(); }
  void reset() override;
  SyncResult process(const QueueEntry &entry, bool &post, Alignment &align) override;
  Resp write_reg(uint16_t offset, uint32_t data) override;
  Resp read_reg(uint16_t offset, uint32_t &data, uint32_t &mask) override;

  struct ChannelState {
    bool valid = false;
    uint8_t generation = 0;
    uint16_t sync_cfg = 0;
    bool align_version = false;

    uint32_t dumps = 0;  // sync dumps since the start or restart, n
    uint32_t timeout_count = 0;
    bool last_sign = false;
    uint32_t bit_position = 0;
    std::array<uint32_t, 20> bins{};

    std::array<uint32_t, 4> raw{};  // raw signs, newest in bit 0
    uint32_t raw_count = 0;
    uint32_t run = 0;       // hits of the followed code phase
    uint32_t distance = 0;  // sync dumps since the run's last hit

    bool bit_sync = false;
    bool sec_sync = false;
    bool sync_fail = false;
    uint32_t edge = 0;
    uint32_t code_index = 0;
    bool posted = false;
    uint32_t after_post = 0;  // sync dumps since the post
  };

  const ChannelState &channel(int index) const { return channels_[index]; }

  uint32_t bit_count = 0x10;
  uint32_t bit_margin = 0x0A;
  uint32_t sec_errors = 1;
  uint32_t sec_hits = 3;
  uint32_t timeout = 2000;
  uint32_t count_bit = 0;
  uint32_t count_sec = 0;
  uint32_t count_fail = 0;

 private:
  void restart(ChannelState &state);
  SyncResult flags(const ChannelState &state) const;

  std::array<ChannelState, kChannels> channels_;
};

}  // namespace csl
