#include "csl_sync_model.h"

#include <algorithm>

namespace csl {

namespace {

bool code_bit(const std::array<uint32_t, 4> &code, uint32_t index) {
  return (code[(index >> 5) & 3] >> (index & 31)) & 1;
}

}  // namespace

void SyncModel::reset() {
  channels_ = {};
  bit_count = 0x10;
  bit_margin = 0x0A;
  sec_errors = 1;
  sec_hits = 3;
  timeout = 2000;
  count_bit = 0;
  count_sec = 0;
  count_fail = 0;
}

void SyncModel::restart(ChannelState &state) {
  ChannelState fresh;
  fresh.valid = state.valid;
  fresh.generation = state.generation;
  fresh.sync_cfg = state.sync_cfg;
  fresh.align_version = state.align_version;
  state = fresh;
}

SyncResult SyncModel::flags(const ChannelState &state) const {
  SyncResult result;
  result.bit_sync = state.bit_sync;
  result.sec_sync = state.sec_sync;
  result.sync_fail = state.sync_fail;
  return result;
}

SyncResult SyncModel::process(const QueueEntry &entry, bool &post, Alignment &align) {
  post = false;
  align = Alignment{};
  ChannelState &state = channels_[entry.channel];

  // Markers
  if (entry.start_marker) {
    state = ChannelState{};
    state.valid = true;
    state.generation = entry.generation;
    state.sync_cfg = entry.sync_cfg;
    return SyncResult{};
  }
  if (!state.valid || state.generation != entry.generation) return SyncResult{};
  if (entry.apply_marker) {
    state.sync_cfg = entry.sync_cfg;
    if (entry.mask & (field::kInterval | field::kSync)) {
      restart(state);
      state.align_version = !state.align_version;
    }
    return SyncResult{};
  }

  const bool sync_dump = !entry.last && entry.align != 0 && !entry.aligned;
  if (!sync_dump) return flags(state);

  // A dropped dump breaks the numbering, so the search starts again here
  if (entry.gap) restart(state);

  const bool use_data = state.sync_cfg & kSyncUseData;
  const bool sign = entry.sums[use_data ? 5 : 2][0] < 0;
  const uint32_t field_len = state.sync_cfg & kSyncBitLenMask;
  const uint32_t bit_len = (field_len == 0 || field_len > 20) ? 20 : field_len;
  const uint32_t code_len = entry.sec_len;
  bool declared = false;

  const bool searching = !state.bit_sync && !state.sec_sync && !state.sync_fail;

  if (entry.align == 1) {
    // Bit sync
    if (searching) {
      uint32_t &bin = state.bins[state.bit_position];
      if (state.dumps > 0 && sign != state.last_sign) bin = std::min<uint32_t>(bin + 1, 255);
      uint32_t best = 0;
      uint64_t total = 0;
      for (uint32_t p = 0; p < bit_len; ++p) {
        if (state.bins[p] > state.bins[best]) best = p;
        total += state.bins[p];
      }
      // The best bin leads the mean of the others by BIT_MARGIN eighths
      const uint64_t top = state.bins[best];
      const bool leads = (8 * uint64_t(bit_len) + bit_margin) * top >= (8 + uint64_t(bit_margin)) * total;
      if (top >= bit_count && leads) {
        state.bit_sync = true;
        state.edge = best;
        declared = true;
        count_bit = (count_bit + 1) & 0xFF;
      }
    }
  } else if (entry.align == 2) {
    // Secondary-code sync
    if (searching && code_len > 0) {
      // The replica's index in the dump's own epoch
      const uint32_t opening = entry.sec_index % code_len;
      const bool replica = code_bit(entry.sec_code, opening == 0 ? code_len - 1 : opening - 1);
      const bool raw = sign != replica;
      for (int w = 3; w > 0; --w) state.raw[w] = (state.raw[w] << 1) | (state.raw[w - 1] >> 31);
      state.raw[0] = (state.raw[0] << 1) | uint32_t(raw);
      state.raw_count = std::min<uint32_t>(state.raw_count + 1, 255);

      bool hit = false;
      if (code_len >= 2 && state.raw_count >= code_len) {
        uint32_t mismatches = 0;
        for (uint32_t k = 0; k < code_len; ++k) {
          if (code_bit(state.raw, k) != code_bit(entry.sec_code, code_len - 1 - k)) ++mismatches;
        }
        hit = std::min(mismatches, code_len - mismatches) <= sec_errors;
      }

      // One code phase is followed at a time, and a hit at another phase is
      // ignored while its run is alive
      const uint32_t gap = std::min<uint32_t>(state.distance + 1, 255);
      bool counted = false;
      if (state.run == 0) {
        counted = hit;
        state.run = hit ? 1 : 0;
        state.distance = hit ? 0 : gap;
      } else if (gap < code_len) {
        state.distance = gap;
      } else {
        counted = hit;
        state.run = hit ? std::min<uint32_t>(state.run + 1, 31) : 0;
        state.distance = hit ? 0 : gap;
      }

      // One more hit for each doubling of the code periods seen, with N the
      // epoch counter after this dump
      const uint32_t seen = std::min<uint32_t>(state.timeout_count + 1, 0xFFFF);
      uint32_t doublings = 0;
      for (uint32_t j = 1; j <= 15; ++j) {
        if ((seen >> j) >= code_len) ++doublings;
      }
      if (counted && state.run >= sec_hits + doublings) {
        state.sec_sync = true;
        state.code_index = code_len - 1;
        declared = true;
        count_sec = (count_sec + 1) & 0xFF;
      }
    }
  }

  // Failure
  if (searching) {
    state.timeout_count = std::min<uint32_t>(state.timeout_count + 1, 0xFFFF);
    if (!declared && timeout != 0 && state.timeout_count >= timeout) {
      state.sync_fail = true;
      declared = true;
      count_fail = (count_fail + 1) & 0xFF;
    }
  }

  // A post that took effect leaves one more sync dump. A second one means the
  // entry was dropped, and the rule is tried again from that dump.
  if (state.posted && ++state.after_post >= 2) state.posted = false;

  // Alignment post two epochs before an edge
  if (!state.posted && !state.sync_fail) {
    bool due = false;
    if (entry.align == 1 && state.bit_sync) due = (state.bit_position + 2) % bit_len == state.edge;
    if (entry.align == 2 && state.sec_sync) due = (state.code_index + 2) % code_len == 0;
    if (due) {
      post = true;
      align.valid = true;
      align.sec_valid = entry.align == 2;
      align.sec_index = 0;
      align.version = state.align_version;
      state.posted = true;
      state.after_post = 0;
    }
  }

  // Positions of the next sync dump
  state.last_sign = sign;
  state.dumps += 1;
  state.bit_position = (state.bit_position + 1) % bit_len;
  if (code_len > 0 && state.sec_sync) state.code_index = (state.code_index + 1) % code_len;

  SyncResult result = flags(state);
  result.sync_event = declared;
  if (post) result.align = align;
  return result;
}

Resp SyncModel::write_reg(uint16_t offset, uint32_t data) {
  switch (offset) {
    case sync_reg::kBit:
      bit_count = data & 0xFF;
      bit_margin = (data >> 8) & 0xFF;
      break;
    case sync_reg::kSec:
      sec_errors = data & 0xFF;
      sec_hits = (data >> 8) & 0xF;
      break;
    case sync_reg::kTimeout: timeout = data & 0xFFFF; break;
    default: return Resp::SlvErr;
  }
  return Resp::Okay;
}

Resp SyncModel::read_reg(uint16_t offset, uint32_t &data, uint32_t &mask) {
  mask = 0xFFFFFFFF;
  switch (offset) {
    case sync_reg::kBit: data = bit_count | (bit_margin << 8); break;
    case sync_reg::kSec: data = sec_errors | (sec_hits << 8); break;
    case sync_reg::kTimeout: data = timeout; break;
    case sync_reg::kCount: data = count_bit | (count_sec << 8) | (count_fail << 16); break;
    default: data = 0; return Resp::SlvErr;
  }
  return Resp::Okay;
}

}  // namespace csl
