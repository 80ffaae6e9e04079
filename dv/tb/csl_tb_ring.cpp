// Ring readers: walk each ring, move RD_PTR and check every record against the model
#include <cinttypes>

#include "csl_tb.h"
#include "csl_tb_regs.h"

namespace csl_tb {

namespace {

uint32_t le32(const uint8_t *p) {
  return static_cast<uint32_t>(p[0]) | static_cast<uint32_t>(p[1]) << 8 | static_cast<uint32_t>(p[2]) << 16 |
         static_cast<uint32_t>(p[3]) << 24;
}

uint64_t le64(const uint8_t *p) { return le32(p) | static_cast<uint64_t>(le32(p + 4)) << 32; }

const char *dump_field(int byte) {
  if (byte == 0) return "TYPE";
  if (byte == 1) return "CHANNEL";
  if (byte == 2) return "FLAGS";
  if (byte < 8) return byte == 3 ? "SYNC_FLAGS" : "SEQ";
  if (byte < 16) return "BOUNDARY";
  if (byte < 52) return "SUMS";
  if (byte < 56) return "START_PHASE";
  return "loop fields";
}

const char *shape_field(int byte) {
  if (byte == 0) return "TYPE";
  if (byte == 1) return "CHANNEL";
  if (byte == 2) return "FLAGS";
  if (byte == 3) return "TAP_SAT";
  if (byte < 8) return "SEQ";
  if (byte == 8) return "FIRST";
  if (byte == 9) return "STEP";
  if (byte < 16) return "reserved";
  return "TAP_SUMS";
}

const char *dump_ring_field(const uint8_t *bytes, int byte) {
  return bytes[0] == csl::kShapeRecordType ? shape_field(byte) : dump_field(byte);
}

bool has_shape(const uint8_t *bytes) { return bytes[0] == 0x01 && (bytes[3] & 0x02) != 0; }

const char *meas_field(int byte) {
  static const struct {
    int end;
    const char *name;
  } fields[] = {{1, "TYPE"},       {2, "CHANNEL"},     {3, "FLAGS"},     {4, "reserved"},    {8, "SEQ"},
                {16, "STROBE"},    {20, "CODE_FRAC"},  {24, "CODE_CHIP"}, {28, "EPOCH"},      {32, "CODE_RATE"},
                {36, "CARR_PHASE"}, {40, "CARR_FREQ"}, {45, "CARR_CYCLES"}, {48, "reserved"}, {56, "loop fields"},
                {60, "STROBE_INDEX"}, {64, "reserved"}};
  for (const auto &f : fields) {
    if (byte < f.end) return f.name;
  }
  return "?";
}

std::string hex(const uint8_t *bytes) {
  std::string text;
  char part[4];
  for (int n = 0; n < 64; ++n) {
    std::snprintf(part, sizeof part, "%02x", bytes[n]);
    text += part;
    if (n % 8 == 7 && n != 63) text += ' ';
  }
  return text;
}

}  // namespace

void RingReader::take_front(std::deque<csl::Record> &queue) {
  if (keep_expected) expected.push_back(queue.front());
  queue.pop_front();
}

std::deque<csl::Record> &RingReader::model_records() {
  return ring_ == 0 ? h_.model.dump_records : h_.model.meas_records;
}

void RingReader::configure(uint64_t ring_base, int ring_size_log2) {
  base = ring_base;
  size_log2 = ring_size_log2;
  h_.write(reg(reg::RING_BASE_LO), static_cast<uint32_t>(ring_base));
  h_.write(reg(reg::RING_BASE_HI), static_cast<uint32_t>(ring_base >> 32) & 0xFF);
  h_.write(reg(reg::RING_SIZE_LOG2), static_cast<uint32_t>(ring_size_log2));
  h_.mem.set_window(ring_, ring_base, 64ull << ring_size_log2);
}

void RingReader::enable() {
  h_.write(reg(reg::RING_CTRL), RING_ENABLE);
  active = true;
}

void RingReader::mark_epoch() {
  stale_ = model_records().size();
  rd_ptr = 0;
  wr_ptr = 0;
  last_seq_ = -1;
  pair_open_ = false;
  epoch_stamp_ = h_.cycle();
  last_stamp_ = 0;
  next_poll_ = h_.cycle() + poll_interval;
}

void RingReader::after_reset() {
  if (active || base != 0) {
    h_.model.advance(h_.position_at(h_.cycle()));
    sweep_written();
  }
  active = false;
  in_flight_ = false;
  stale_ = 0;
  rd_ptr = 0;
  wr_ptr = 0;
  last_seq_ = -1;
  pair_open_ = false;
  gaps = 0;
  drop_count = 0;
}

void RingReader::quiet_for_timing() {
  paused = true;
  h_.wait_until([&] { return !in_flight_; }, 20000, "the ring reader to finish its poll");
}

void RingReader::tick() {
  if (!active || paused || in_flight_ || h_.cycle() < next_poll_) return;
  poll();
}

void RingReader::poll() {
  in_flight_ = true;
  auto wr = std::make_shared<AxilTxn>();
  wr->addr = reg(reg::RING_WR_PTR);
  wr->on_done = [this](AxilTxn &txn) {
    if (txn.resp != RESP_OKAY) {
      h_.fail("ring %d: WR_PTR read answered %d", ring_, txn.resp);
      in_flight_ = false;
      return;
    }
    h_.model.advance(h_.position_at(h_.cycle()));
    consume(txn.rdata);

    auto rd = std::make_shared<AxilTxn>();
    rd->write = true;
    rd->addr = reg(reg::RING_RD_PTR);
    rd->data = rd_ptr;
    h_.submit(rd);

    auto drops = std::make_shared<AxilTxn>();
    drops->addr = reg(reg::RING_DROP_COUNT);
    drops->on_done = [this](AxilTxn &d) {
      drop_count = d.rdata;
      h_.check(gaps <= drop_count, "ring %d: %llu records missing but DROP_COUNT is %u", ring_,
               static_cast<unsigned long long>(gaps), drop_count);
      in_flight_ = false;
      next_poll_ = h_.cycle() + poll_interval;
    };
    h_.submit(drops);
  };
  h_.submit(wr);
}

void RingReader::consume(uint32_t new_wr) {
  const uint32_t span = 1u << (size_log2 + 1);
  const uint32_t size = 1u << size_log2;
  h_.check(new_wr < span, "ring %d: WR_PTR 0x%x beyond the pointer range", ring_, new_wr);
  new_wr &= span - 1;
  const uint32_t fill = (new_wr - rd_ptr) & (span - 1);
  if (!h_.check(fill <= size, "ring %d: WR_PTR %u RD_PTR %u holds %u of %u", ring_, new_wr, rd_ptr, fill, size)) {
    wr_ptr = new_wr;
    rd_ptr = new_wr;
    return;
  }
  if (fill > max_fill) max_fill = fill;

  while (rd_ptr != new_wr) {
    const uint64_t addr = base + 64ull * (rd_ptr & (size - 1));
    csl::Record record{};
    h_.mem.read_record(addr, record.bytes);
    match(record);
    last_stamp_ = h_.mem.written_at(addr);
    rd_ptr = (rd_ptr + 1) & (span - 1);
    if ((rd_ptr & (size - 1)) == 0) ++wraps;
  }
  wr_ptr = new_wr;
  if (ring_ == 0 && pair_open_) {
    h_.fail("ring 0: WR_PTR %u stops between the dump of seq %lld and its shape record", new_wr,
            static_cast<long long>(last_seq_));
    pair_open_ = false;
  }
}

// A dump with SHAPE and its shape record are adjacent in the ring, with
// consecutive sequence numbers
void RingReader::check_pair(const csl::Record &got) {
  const uint32_t seq = le32(got.bytes + 4);
  const bool shape_record = got.bytes[0] == csl::kShapeRecordType;
  if (pair_open_) {
    h_.check(shape_record && seq == pair_seq_ + 1 && got.bytes[1] == pair_head_[1] &&
                 (got.bytes[2] & 0x07) == (pair_head_[2] & 0x07),
             "ring 0: the dump of channel %u seq %u with SHAPE is followed by type 0x%02x channel %u seq %u",
             pair_head_[1] & 0x7F, pair_seq_, got.bytes[0], got.bytes[1] & 0x7F, seq);
  } else {
    h_.check(!shape_record, "ring 0: shape record of channel %u seq %u follows no dump with SHAPE",
             got.bytes[1] & 0x7F, seq);
  }
  pair_open_ = has_shape(got.bytes);
  if (pair_open_) {
    pair_seq_ = seq;
    std::copy(got.bytes, got.bytes + 4, pair_head_);
  }
  if (shape_record) ++shape_records;
}

void RingReader::sweep_written() {
  const uint32_t span = 1u << (size_log2 + 1);
  const uint32_t size = 1u << size_log2;
  for (uint32_t n = 0; n < size; ++n) {
    const uint64_t addr = base + 64ull * (rd_ptr & (size - 1));
    const uint64_t stamp = h_.mem.written_at(addr);
    if (stamp == 0 || stamp <= last_stamp_ || stamp <= epoch_stamp_) break;
    csl::Record record{};
    h_.mem.read_record(addr, record.bytes);
    match(record);
    last_stamp_ = stamp;
    rd_ptr = (rd_ptr + 1) & (span - 1);
  }
}

bool RingReader::match(const csl::Record &got) {
  auto &queue = model_records();
  // Records of an earlier enable, or made while the ring was off, were dropped
  while (!queue.empty() && (stale_ > 0 || !queue.front().ring_enabled)) {
    take_front(queue);
    if (stale_ > 0) --stale_;
    ++gaps;
  }

  const uint8_t type = ring_ == 0 ? 0x01 : 0x02;
  const uint32_t seq = le32(got.bytes + 4);
  const bool shape_record = ring_ == 0 && got.bytes[0] == csl::kShapeRecordType;
  h_.check(got.bytes[0] == type || shape_record, "ring %d: record type 0x%02x at seq %u", ring_, got.bytes[0],
           seq);
  if (!h_.check(static_cast<int64_t>(seq) > last_seq_, "ring %d: seq %u after seq %lld", ring_, seq,
                static_cast<long long>(last_seq_))) {
    return false;
  }
  if (ring_ == 0) check_pair(got);

  if (queue_lossy && ring_ == 0) {
    h_.check(last_seq_ < 0 || static_cast<int64_t>(seq) == last_seq_ + 1,
             "ring %d: seq %u after %lld, but a queue drop takes no sequence number", ring_, seq,
             static_cast<long long>(last_seq_));
    last_seq_ = seq;
    ++records;
    seen.push_back(got);
    return match_lossy(got);
  }
  while (!queue.empty() && le32(queue.front().bytes + 4) < seq) {
    take_front(queue);
    ++gaps;
  }
  last_seq_ = seq;
  ++records;
  seen.push_back(got);

  if (queue.empty() || le32(queue.front().bytes + 4) != seq) {
    h_.fail("ring %d: record seq %u channel %u has no model record (model next %s)", ring_, seq, got.bytes[1] & 0x7F,
            queue.empty() ? "none" : std::to_string(le32(queue.front().bytes + 4)).c_str());
    if (++mismatches_ <= 3) std::printf("  got   %s\n", hex(got.bytes).c_str());
    return false;
  }

  const csl::Record &want = queue.front();
  int first = -1;
  for (int n = 0; n < 64; ++n) {
    if (got.bytes[n] != want.bytes[n]) {
      first = n;
      break;
    }
  }
  if (first >= 0) {
    h_.fail("ring %d: record seq %u channel %u differs from the model first at byte %d (%s)", ring_, seq,
            got.bytes[1] & 0x7F, first, ring_ == 0 ? dump_ring_field(want.bytes, first) : meas_field(first));
    if (++mismatches_ <= 3) {
      std::printf("  got   %s\n", hex(got.bytes).c_str());
      std::printf("  model %s\n", hex(want.bytes).c_str());
    }
  }
  take_front(queue);
  return first < 0;
}

bool RingReader::match_lossy(const csl::Record &got) {
  auto &queue = model_records();
  const int channel = got.bytes[1] & 0x7F;

  // A shape record goes with the dump matched just before it
  if (got.bytes[0] == csl::kShapeRecordType) {
    if (queue.empty() || queue.front().bytes[0] != csl::kShapeRecordType ||
        (queue.front().bytes[1] & 0x7F) != channel) {
      if (skip_unmatched && diverged_[channel]) return true;
      h_.fail("ring %d: shape record of channel %d has no model shape record after its dump", ring_, channel);
      return false;
    }
    const csl::Record &want = queue.front();
    int first = -1;
    for (int n = 0; n < 64 && first < 0; ++n) {
      if (n >= 4 && n < 8) continue;
      if (diverged_[channel] && n >= diverge_from) continue;
      const uint8_t mask = n == 2 ? 0x7B : 0xFF;
      if ((got.bytes[n] ^ want.bytes[n]) & mask) first = n;
    }
    if (first >= 0) {
      h_.fail("ring %d: shape record of channel %d differs from the model first at byte %d (%s)", ring_, channel,
              first, shape_field(first));
      if (++mismatches_ <= 3) {
        std::printf("  got   %s\n", hex(got.bytes).c_str());
        std::printf("  model %s\n", hex(want.bytes).c_str());
      }
    }
    take_front(queue);
    return first < 0;
  }

  const uint64_t boundary = le64(got.bytes + 8);
  size_t at = 0;
  while (at < queue.size() &&
         !(queue[at].bytes[0] != csl::kShapeRecordType && (queue[at].bytes[1] & 0x7F) == channel &&
           le64(queue[at].bytes + 8) == boundary)) {
    ++at;
  }
  if (at == queue.size()) {
    if (skip_unmatched && diverged_[channel]) return true;
    h_.fail("ring %d: no model record for channel %d boundary %llu", ring_, channel,
            static_cast<unsigned long long>(boundary));
    return false;
  }

  // The model's records before it were dropped at the queue, shape records
  // with their dumps
  for (size_t n = 0; n < at; ++n) {
    if (queue.front().bytes[0] == csl::kShapeRecordType) {
      take_front(queue);
      continue;
    }
    const int lost = queue.front().bytes[1] & 0x7F;
    if (first_drop_channel < 0) first_drop_channel = lost;
    lost_dumps.emplace_back(lost, le64(queue.front().bytes + 8));
    gap_due_[lost] = true;
    diverged_[lost] = true;
    ++queue_drops;
    take_front(queue);
  }

  const csl::Record &want = queue.front();
  const bool gap = (got.bytes[2] & 0x80) != 0;
  h_.check(gap == gap_due_[channel], "ring %d: channel %d boundary %llu GAP %d, expected %d", ring_, channel,
           static_cast<unsigned long long>(boundary), gap, gap_due_[channel]);
  int first = -1;
  for (int n = 0; n < 64 && first < 0; ++n) {
    if (n >= 4 && n < 8) continue;
    if (diverged_[channel] && n >= diverge_from) continue;
    const uint8_t mask = n == 2 ? 0x7B : 0xFF;
    if ((got.bytes[n] ^ want.bytes[n]) & mask) first = n;
  }
  if (first >= 0) {
    h_.fail("ring %d: channel %d boundary %llu differs from the model first at byte %d (%s)", ring_, channel,
            static_cast<unsigned long long>(boundary), first, dump_field(first));
    if (++mismatches_ <= 3) {
      std::printf("  got   %s\n", hex(got.bytes).c_str());
      std::printf("  model %s\n", hex(want.bytes).c_str());
    }
  }
  gap_due_[channel] = false;
  take_front(queue);
  return first < 0;
}

void RingReader::disable_and_wait() {
  active = false;
  h_.wait_until([&] { return !in_flight_; }, 20000, "the ring reader to finish its poll");
  h_.write(reg(reg::RING_CTRL), 0);
  const uint64_t end = h_.cycle() + 200000;
  while (h_.read(reg(reg::RING_CTRL)) & RING_BUSY) {
    if (h_.cycle() > end) {
      h_.fail("ring %d: BUSY still set 200,000 cycles after the disable", ring_);
      throw TestAbort{"ring quiesce"};
    }
    h_.run(50);
  }
  sweep_written();

  // With the ring off the measurement buffer frees at once
  if (ring_ == 1) h_.model.meas_done(h_.position_at(h_.cycle()));
}

void RingReader::drain(uint64_t quiet_cycles) {
  paused = false;
  uint32_t last = wr_ptr;
  uint64_t stable_since = h_.cycle();
  h_.wait_until(
      [&] {
        if (wr_ptr != last) {
          last = wr_ptr;
          stable_since = h_.cycle();
        }
        return h_.mem.outstanding() == 0 && h_.cycle() - stable_since > quiet_cycles;
      },
      2000000, "the ring to drain");

  active = false;
  h_.wait_until([&] { return !in_flight_; }, 20000, "the ring reader to finish its poll");
  h_.model.advance(h_.position_at(h_.cycle()));
  consume(h_.read(reg(reg::RING_WR_PTR)));
  h_.write(reg(reg::RING_RD_PTR), rd_ptr);
  drop_count = h_.read(reg(reg::RING_DROP_COUNT));

  auto &queue = model_records();
  uint64_t trailing = queue.size();
  // With queue drops allowed, dumps the design never wrote while the ring
  // dropped nothing were dropped at the queue
  if (queue_lossy && ring_ == 0 && gaps == drop_count) {
    for (const auto &record : queue) {
      if (record.bytes[0] == csl::kShapeRecordType) continue;
      if (first_drop_channel < 0) first_drop_channel = record.bytes[1] & 0x7F;
      lost_dumps.emplace_back(record.bytes[1] & 0x7F, le64(record.bytes + 8));
      ++queue_drops;
    }
    trailing = 0;
  }
  h_.check(gaps + trailing == drop_count,
           "ring %d: %llu records read, %llu skipped and %llu never written, but DROP_COUNT is %u", ring_,
           static_cast<unsigned long long>(records), static_cast<unsigned long long>(gaps),
           static_cast<unsigned long long>(trailing), drop_count);
  gaps += trailing;
  stale_ = 0;
  while (!queue.empty()) take_front(queue);
  active = true;
  next_poll_ = h_.cycle() + poll_interval;
}

}  // namespace csl_tb
