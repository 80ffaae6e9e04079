// Dump and shape record pairs in the dump ring, and the no-loss bound with taps on
#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "csl_regs.h"
#include "csl_test_util.h"

namespace csl_tb {
namespace {

constexpr uint32_t kFastRate = 0x60000000;
// 816 chips at the fastest code clock close one epoch in 2,176 samples, the
// shortest interval the dump rate check admits
constexpr uint32_t kBoundCode = 816;
constexpr uint64_t kBoundSamples = 2176;
// 1,200 chips at 1/32 chip a sample close one epoch in exactly 1 ms
constexpr uint32_t kMsCode = 1200;
constexpr uint32_t kMsRate = 0x08000000;
constexpr uint64_t kMsBlocks = 2400;
constexpr uint64_t kMsCycles = 384000;

// Taps from -21 to +21 in 1/32 chip
constexpr uint32_t kTapsOn = CSL_REG_ST_SHAPE_ENABLE_MASK | (0xEBu << CSL_REG_ST_SHAPE_FIRST_SHIFT) |
                             (6u << CSL_REG_ST_SHAPE_STEP_SHIFT);
constexpr uint32_t kErrShapePair = ERR_SHAPE_PAIR;

constexpr uint8_t kTypeDump = 0x01;
constexpr uint8_t kTypeShape = 0x03;
constexpr uint8_t kSyncShape = CSL_DUMP_SYNC_FLAGS_SHAPE_MASK;
constexpr uint32_t kRecordFifo = 192;

constexpr uint64_t kPairBase = 0x12'3400'0000ull;
constexpr uint16_t kRing = reg::DUMP_RING;

uint32_t le32(const uint8_t *p) {
  return static_cast<uint32_t>(p[0]) | static_cast<uint32_t>(p[1]) << 8 | static_cast<uint32_t>(p[2]) << 16 |
         static_cast<uint32_t>(p[3]) << 24;
}

uint64_t le64(const uint8_t *p) { return le32(p) | static_cast<uint64_t>(le32(p + 4)) << 32; }

// Ring registers whose values depend on bus timing are read without the model
uint32_t peek(Harness &h, uint16_t addr) {
  auto txn = std::make_shared<AxilTxn>();
  txn->addr = addr;
  txn->check_model = false;
  h.access(txn);
  h.check(txn->resp == RESP_OKAY, "read 0x%04x answered %d", addr, txn->resp);
  return txn->rdata;
}

void poke(Harness &h, uint16_t addr, uint32_t data) {
  auto txn = std::make_shared<AxilTxn>();
  txn->write = true;
  txn->addr = addr;
  txn->data = data;
  txn->check_model = false;
  h.access(txn);
  h.check(txn->resp == RESP_OKAY, "write 0x%04x data 0x%08x answered %d", addr, data, txn->resp);
}

struct Entry {
  uint8_t type = 0;
  int channel = 0;
  uint8_t flags = 0;
  uint8_t sync = 0;
  uint32_t seq = 0;
  uint64_t boundary = 0;
  uint32_t slot = 0;
  bool shape() const { return type == kTypeDump && (sync & kSyncShape) != 0; }
};

Entry parse(const uint8_t *bytes, uint32_t slot) {
  Entry entry;
  entry.type = bytes[0];
  entry.channel = bytes[1] & 0x7F;
  entry.flags = bytes[2];
  entry.sync = bytes[3];
  entry.seq = le32(bytes + 4);
  entry.boundary = le64(bytes + 8);
  entry.slot = slot;
  return entry;
}

// Reads the dump ring and checks the pair rules on every record and at every
// WR_PTR it sees
class PairRing {
 public:
  PairRing(Harness &h, int size_log2) : h_(h), size_log2_(size_log2) {}

  uint32_t size() const { return 1u << size_log2_; }
  uint32_t span() const { return 2u << size_log2_; }
  uint64_t address(uint32_t pointer) const { return kPairBase + 64ull * (pointer & (size() - 1)); }

  // Enabled between sweeps so that the first record takes SEQ 0
  void open(uint32_t watermark = 0) {
    h_.dump.active = false;
    poke(h_, kRing + reg::RING_BASE_LO, static_cast<uint32_t>(kPairBase));
    poke(h_, kRing + reg::RING_BASE_HI, static_cast<uint32_t>(kPairBase >> 32));
    poke(h_, kRing + reg::RING_SIZE_LOG2, static_cast<uint32_t>(size_log2_));
    poke(h_, kRing + reg::RING_WATERMARK, watermark);
    h_.mem.set_window(0, kPairBase, 64ull << size_log2_);
    drops_at_open = peek(h_, kRing + reg::RING_DROP_COUNT);
    poke(h_, kRing + reg::RING_CTRL, RING_ENABLE);
    rd = 0;
    next_seq_ = 0;
  }

  uint32_t write_pointer() {
    const uint32_t wr = peek(h_, kRing + reg::RING_WR_PTR);
    h_.check(wr < span(), "WR_PTR 0x%x beyond the pointer range", wr);
    const uint32_t fill = (wr - rd) & (span() - 1);
    h_.check(fill <= size(), "WR_PTR %u RD_PTR %u holds %u of %u", wr, rd, fill, size());
    if (pairs_only) h_.check((fill & 1) == 0, "WR_PTR %u between the records of a pair (RD_PTR %u)", wr, rd);
    if (fill > max_fill) max_fill = fill;
    return wr & (span() - 1);
  }

  void poll(bool move_rd = true) {
    const uint32_t wr = write_pointer();
    if (compare_model) h_.model.advance(h_.position_at(h_.cycle()));
    while (rd != wr) {
      uint8_t bytes[64];
      h_.mem.read_record(address(rd), bytes);
      take(parse(bytes, rd));
      if (compare_model) compare(bytes);
      rd = (rd + 1) & (span() - 1);
    }
    h_.check(!awaiting_, "WR_PTR %u stops after dump record seq %u of channel %d, ahead of its shape record", wr,
             pending_.seq, pending_.channel);
    if (move_rd) poke(h_, kRing + reg::RING_RD_PTR, rd);
  }

  void run(uint64_t cycles, uint64_t every = 2000) {
    const uint64_t end = h_.cycle() + cycles;
    while (h_.cycle() < end) {
      h_.run(std::min<uint64_t>(every, end - h_.cycle()));
      poll();
    }
  }

  // Every response back and the ring read out
  void drain(uint64_t quiet = 4000) {
    uint32_t last = write_pointer();
    uint64_t still = h_.cycle();
    const uint64_t limit = h_.cycle() + 3000000;
    while (h_.mem.outstanding() != 0 || h_.cycle() - still <= quiet) {
      if (h_.cycle() > limit) {
        h_.fail("the dump ring did not drain within 3,000,000 cycles");
        throw TestAbort{"dump ring drain"};
      }
      h_.run(500);
      const uint32_t now = write_pointer();
      if (now != last) {
        last = now;
        still = h_.cycle();
      }
    }
    poll();
  }

  // DROP_COUNT against the sequence numbers taken and the records read
  void account() {
    const uint32_t seq = peek(h_, kRing + reg::RING_SEQ);
    const uint32_t drops = peek(h_, kRing + reg::RING_DROP_COUNT) - drops_at_open;
    h_.check(drops == seq - read, "DROP_COUNT rose by %u, but SEQ is %u with %llu records read", drops, seq,
             static_cast<unsigned long long>(read));
    if (pairs_only) h_.check((drops & 1) == 0, "DROP_COUNT rose by %u, an odd count of records", drops);
    h_.check((peek(h_, reg::ERR_STATUS) & kErrShapePair) == 0, "SHAPE_PAIR set");
    dropped = drops;
    h_.note("dump ring: %llu records read (%llu pairs, %llu compared with the model), %llu missing in %zu gaps, "
            "DROP_COUNT +%u, largest fill %u",
            static_cast<unsigned long long>(read), static_cast<unsigned long long>(pairs),
            static_cast<unsigned long long>(compared), static_cast<unsigned long long>(missing), gaps.size(), drops,
            max_fill);
  }

  bool seen_seq(uint32_t seq) const { return seqs.count(seq) != 0; }

  uint32_t rd = 0;
  uint32_t max_fill = 0;
  uint64_t read = 0;
  uint64_t pairs = 0;
  uint64_t missing = 0;
  uint32_t drops_at_open = 0;
  uint32_t dropped = 0;
  // Every dump record carries SHAPE, so drops come in pairs
  bool pairs_only = true;
  // Each record against the model's record of the same sequence number. A
  // test with dumps dropped at the queue turns it off, because the model
  // does not know which dumps the queue drops.
  bool compare_model = true;
  uint64_t compared = 0;
  // First missing sequence number and its run length
  std::vector<std::pair<uint32_t, uint32_t>> gaps;
  std::vector<Entry> dumps;
  std::set<uint32_t> seqs;
  // Sequence numbers in the order read
  std::vector<uint32_t> order;

 private:
  void compare(const uint8_t *bytes) {
    auto &queue = h_.model.dump_records;
    const uint32_t seq = le32(bytes + 4);
    while (!queue.empty() && (!queue.front().ring_enabled || le32(queue.front().bytes + 4) < seq)) {
      queue.pop_front();
    }
    if (queue.empty() || le32(queue.front().bytes + 4) != seq) {
      h_.fail("record seq %u channel %u has no model record", seq, bytes[1] & 0x7F);
      return;
    }
    const uint8_t *want = queue.front().bytes;
    int first = -1;
    for (int n = 0; n < 64 && first < 0; ++n) {
      if (bytes[n] != want[n]) first = n;
    }
    if (first >= 0 && ++mismatches_ <= 20) {
      h_.fail("record seq %u TYPE 0x%02x channel %u differs from the model first at byte %d", seq, bytes[0],
              bytes[1] & 0x7F, first);
      for (const uint8_t *row : {bytes, want}) {
        std::string text;
        char part[4];
        for (int n = 0; n < 64; ++n) {
          std::snprintf(part, sizeof part, "%02x", row[n]);
          text += part;
        }
        std::printf("  %s %s\n", row == bytes ? "got  " : "model", text.c_str());
      }
    }
    ++compared;
    queue.pop_front();
  }

  void take(const Entry &entry) {
    ++read;
    seqs.insert(entry.seq);
    order.push_back(entry.seq);
    h_.check(entry.type == kTypeDump || entry.type == kTypeShape, "record at slot %u has TYPE 0x%02x", entry.slot,
             entry.type);
    if (!h_.check(entry.seq >= next_seq_, "seq %u after seq %u", entry.seq, next_seq_ - 1)) return;
    if (entry.seq != next_seq_) {
      const uint32_t run = entry.seq - next_seq_;
      gaps.emplace_back(next_seq_, run);
      missing += run;
      if (pairs_only) {
        h_.check((run & 1) == 0, "%u sequence numbers missing before seq %u, not whole pairs", run, entry.seq);
      }
    }
    next_seq_ = entry.seq + 1;

    if (awaiting_) {
      awaiting_ = false;
      const bool follows = entry.type == kTypeShape && entry.seq == pending_.seq + 1 &&
                           entry.channel == pending_.channel && (entry.flags & 0x07) == (pending_.flags & 0x07);
      h_.check(follows,
               "dump record seq %u channel %d flags 0x%02x with SHAPE is followed by TYPE 0x%02x seq %u channel %d "
               "flags 0x%02x",
               pending_.seq, pending_.channel, pending_.flags, entry.type, entry.seq, entry.channel, entry.flags);
      if (follows) ++pairs;
      if (entry.type == kTypeShape) return;
    } else if (entry.type == kTypeShape) {
      h_.fail("shape record seq %u channel %d without its dump record", entry.seq, entry.channel);
      return;
    }
    if (entry.type != kTypeDump) return;

    dumps.push_back(entry);
    if (entry.shape()) {
      awaiting_ = true;
      pending_ = entry;
    } else if (pairs_only) {
      h_.fail("dump record seq %u channel %d without SHAPE with taps on", entry.seq, entry.channel);
    }
    if (pairs_only) h_.check((entry.seq & 1) == 0, "dump record at odd seq %u", entry.seq);
  }

  Harness &h_;
  int size_log2_;
  uint32_t next_seq_ = 0;
  bool awaiting_ = false;
  int mismatches_ = 0;
  Entry pending_;
};

void start_with_taps(Harness &h, int channel, Image image) {
  image.shape = kTapsOn;
  start_channel(h, channel, image);
}

// Channels on the 816-chip code at the bound, taps on. The first epochs are
// spread over one interval unless `together`, when all close in one block.
void start_bound_channels(Harness &h, int first, int count, uint64_t start, bool together,
                          const uint32_t *loop_words = nullptr) {
  for (int n = 0; n < count; ++n) {
    const int channel = first + n;
    const uint64_t ahead = together ? 16 * 10 + (channel % 16) : 16 * 10 + kBoundSamples * n / count;
    Image image = short_code_image(kBoundCode, kFastRate, start,
                                   position_for_epoch(kBoundCode, kFastRate, static_cast<int>(ahead % 16),
                                                      static_cast<int>(ahead / 16)));
    image.carr_freq = static_cast<uint32_t>(channel) * 0x01234567u;
    image.carr_phase = static_cast<uint32_t>(channel) * 0x10000000u;
    if (loop_words) std::copy(loop_words, loop_words + 8, image.loop);
    start_with_taps(h, channel, image);
  }
  h.check(h.current_block() < start, "the starts ran past the start block");
}

// Input stopped and the slave brought back to fast responses
void settle(Harness &h, PairRing &ring) {
  h.mem.policy = MemPolicy();
  h.mem.on_written = nullptr;
  ring.run(4000, 1000);
  h.set_input(false);
  h.fe_running = false;
  ring.run(4000, 1000);
  ring.drain();
  if (h.meas.active) h.meas.drain();
}

uint32_t ring_slot(const PairRing &ring, uint64_t addr) {
  return static_cast<uint32_t>((addr - kPairBase) / 64) & (ring.size() - 1);
}

}  // namespace

// Ring full and record FIFO full: arrivals are dropped as whole pairs
CSL_TEST(shape_ring_full, 900000) {
  BenchSetup setup;
  setup.dump_ring = false;
  setup.meas_ring = false;
  bring_up(h, setup);
  PairRing ring(h, 6);
  h.set_input(false);
  h.run(300);
  ring.open();
  h.set_input(true);
  const uint64_t start = block_ahead(h, 80);
  start_bound_channels(h, 0, 48, start, false);
  ring.run(60000);

  // About 96 records an interval against 64 places in the ring and 192 in the FIFO
  for (int round = 0; round < 2; ++round) {
    h.wait_until([&] { return h.mem.outstanding() == 0; }, 40000, "an idle bus");
    ring.poll();
    const uint32_t stopped_at = ring.rd;
    const uint64_t read_before = ring.read;
    const uint32_t drops_before = peek(h, kRing + reg::RING_DROP_COUNT);
    poke(h, reg::ERR_STATUS, ERR_DUMP_DROP);
    for (int part = 0; part < 30; ++part) {
      h.run(4000);
      ring.write_pointer();
    }
    const uint32_t wr = ring.write_pointer();
    h.check(((wr - stopped_at) & (ring.span() - 1)) == ring.size(), "round %d: ring holds %u records, 64 expected",
            round, (wr - stopped_at) & (ring.span() - 1));
    const uint32_t drops = peek(h, kRing + reg::RING_DROP_COUNT) - drops_before;
    h.check(drops > 0 && (drops & 1) == 0, "round %d: DROP_COUNT rose by %u with the reader stopped", round, drops);
    h.check((peek(h, reg::ERR_STATUS) & ERR_DUMP_DROP) != 0, "round %d: DUMP_DROP not set", round);

    // The ring's 64 records and the FIFO's 192 go out before the first drop
    ring.run(60000);
    const bool found = ring.read > read_before;
    const uint32_t first_seq = found ? ring.order[read_before] : 0;
    h.check(found, "round %d: no record read after the stop", round);
    const auto gap = std::find_if(ring.gaps.begin(), ring.gaps.end(),
                                  [&](const std::pair<uint32_t, uint32_t> &g) { return g.first > first_seq; });
    if (found && h.check(gap != ring.gaps.end(), "round %d: no sequence number missing after the stop", round)) {
      h.check(gap->first - first_seq == ring.size() + kRecordFifo,
              "round %d: first drop at seq %u, %u records after the first unread one, %u expected", round, gap->first,
              gap->first - first_seq, ring.size() + kRecordFifo);
    }
  }
  settle(h, ring);
  ring.account();
  h.check(ring.dropped > 0, "no record dropped");
  h.check(ring.max_fill == ring.size(), "ring never seen full (largest fill %u)", ring.max_fill);
}

// SLVERR on the dump burst of a pair, then DECERR on the shape burst of another
CSL_TEST(shape_bus_error, 1000000) {
  BenchSetup setup;
  setup.dump_ring = false;
  setup.meas_ring = false;
  bring_up(h, setup);
  PairRing ring(h, 8);
  h.set_input(false);
  h.run(300);
  ring.open();
  h.set_input(true);
  // Slow responses keep several bursts outstanding behind the failing one
  h.mem.policy.b_min = 3000;
  h.mem.policy.b_max = 3000;
  start_bound_channels(h, 0, 48, block_ahead(h, 80), false);
  ring.run(40000);

  for (int round = 0; round < 2; ++round) {
    const uint8_t target = round == 0 ? kTypeDump : kTypeShape;
    const BusResp resp = round == 0 ? BusResp::SlvErr : BusResp::DecErr;
    int countdown = 12;
    uint64_t failed_addr = 0;
    uint32_t failed_seq = 0;
    h.mem.on_written = [&](Burst &burst) {
      const uint8_t type = static_cast<uint8_t>(burst.data[0]);
      if (burst.ring != 0 || type != target || countdown <= 0 || --countdown != 0) return;
      burst.resp = resp;
      failed_addr = burst.addr;
      failed_seq = static_cast<uint32_t>(burst.data[0] >> 32);
    };
    const uint64_t errors = h.mem.errors_answered;
    h.wait_until([&] { return h.mem.errors_answered > errors; }, 400000, "the injected error response");
    h.mem.on_written = nullptr;
    h.note("round %d: %s on burst 0x%010llx seq %u with %d bursts outstanding", round,
           round == 0 ? "SLVERR on a dump burst" : "DECERR on a shape burst",
           static_cast<unsigned long long>(failed_addr), failed_seq, h.mem.outstanding_at_last_error);
    h.run(100);

    const uint32_t failed_slot = ring_slot(ring, failed_addr);
    const uint32_t dump_slot = (failed_slot - (round == 0 ? 0 : 1)) & (ring.size() - 1);
    const uint32_t dump_seq = failed_seq - (round == 0 ? 0 : 1);
    h.check((peek(h, kRing + reg::RING_CTRL) & RING_ERROR) != 0, "round %d: ERROR not set", round);
    h.check(peek(h, kRing + reg::RING_ERR_ADDR_LO) == static_cast<uint32_t>(failed_addr) &&
                peek(h, kRing + reg::RING_ERR_ADDR_HI) == static_cast<uint32_t>(failed_addr >> 32),
            "round %d: ERR_ADDR does not hold the failed burst 0x%010llx", round,
            static_cast<unsigned long long>(failed_addr));
    h.check((peek(h, reg::ERR_STATUS) & ERR_DUMP_AXI) != 0, "round %d: DUMP_AXI not set", round);
    const uint32_t wr = ring.write_pointer();
    h.check((wr & (ring.size() - 1)) == dump_slot, "round %d: WR_PTR %u, the pair's dump record is at slot %u",
            round, wr, dump_slot);
    ring.poll();

    // Outstanding responses absorbed, then ENABLE clears ERROR
    h.wait_until([&] { return h.mem.outstanding() == 0; }, 100000, "the outstanding responses");
    ring.run(6000);
    h.check((ring.write_pointer() & (ring.size() - 1)) == dump_slot, "round %d: WR_PTR moved while in error",
            round);
    const uint64_t enabled = h.cycle();
    poke(h, kRing + reg::RING_CTRL, RING_ENABLE);
    h.run(200);
    h.check((peek(h, kRing + reg::RING_CTRL) & RING_ERROR) == 0, "round %d: ERROR not cleared by ENABLE", round);
    poke(h, reg::ERR_STATUS, ERR_DUMP_AXI);

    // The next record lands on the pair's dump record
    const uint64_t dump_addr = kPairBase + 64ull * dump_slot;
    h.wait_until([&] { return h.mem.written_at(dump_addr) > enabled; }, 200000, "a record at the pair's place");
    ring.run(20000);
    uint8_t bytes[64];
    h.mem.read_record(dump_addr, bytes);
    const Entry landed = parse(bytes, dump_slot);
    h.check(landed.type == kTypeDump && landed.seq > dump_seq + 1,
            "round %d: slot %u holds TYPE 0x%02x seq %u after the restart, failed pair at seq %u", round, dump_slot,
            landed.type, landed.seq, dump_seq);
    h.check(!ring.seen_seq(dump_seq) && !ring.seen_seq(dump_seq + 1), "round %d: the failed pair seq %u reached the "
            "reader", round, dump_seq);
  }
  settle(h, ring);
  ring.account();
  h.check(ring.dropped >= 4, "DROP_COUNT rose by %u over two failed pairs", ring.dropped);
}

// WATERMARK that the dump record of a pair would reach alone. The shape burst
// answers 3,000 cycles after the dump burst, so a watermark or a WR_PTR
// counted from the dump record would show in between.
CSL_TEST(shape_watermark, 700000) {
  BenchSetup setup;
  setup.dump_ring = false;
  setup.meas_ring = false;
  bring_up(h, setup);
  PairRing ring(h, 6);
  h.set_input(false);
  h.run(300);
  ring.open();
  h.set_input(true);
  h.mem.on_written = [](Burst &burst) {
    if (static_cast<uint8_t>(burst.data[0]) == kTypeShape) burst.due += 3000;
  };
  poke(h, reg::IRQ_ENABLE, IRQ_DUMP_WATERMARK);
  start_bound_channels(h, 0, 4, block_ahead(h, 40), false);
  ring.run(30000);

  for (const uint32_t watermark : {3u, 1u, 5u, 4u}) {
    // Settled on an idle bus, with the ring empty. A pair arriving during the
    // settings spoils the attempt, which is then made again.
    uint32_t rd = 0;
    for (int attempt = 0;; ++attempt) {
      h.wait_until([&] { return h.mem.outstanding() == 0; }, 40000, "an idle bus");
      poke(h, kRing + reg::RING_WATERMARK, 0);
      ring.poll();
      poke(h, reg::IRQ_STATUS, IRQ_DUMP_WATERMARK);
      poke(h, kRing + reg::RING_WATERMARK, watermark);
      rd = ring.rd;
      if (ring.write_pointer() == rd && h.mem.outstanding() == 0 && !h.dut_irq()) break;
      if (!h.check(attempt < 5, "watermark %u: no quiet moment to set it", watermark)) throw TestAbort{"watermark"};
    }
    const uint64_t set_at = h.cycle();

    // The pair that brings the fill to the watermark
    const uint32_t whole = (watermark + 1) & ~1u;
    const uint64_t dump_addr = ring.address(rd + whole - 2);
    const uint64_t shape_addr = ring.address(rd + whole - 1);
    int64_t rise = -1;
    h.on_cycle = [&] {
      if (rise < 0 && h.dut_irq()) rise = static_cast<int64_t>(h.cycle());
    };
    int between = 0;
    while (rise < 0 && h.cycle() < set_at + 120000) {
      h.run(100);
      const uint32_t now = ring.write_pointer();
      const uint32_t status = peek(h, reg::IRQ_STATUS);
      const bool dump_done = h.mem.written_at(dump_addr) > set_at;
      const bool shape_done = h.mem.written_at(shape_addr) > set_at;
      if (dump_done && !shape_done) {
        ++between;
        h.check(((now - rd) & (ring.span() - 1)) == whole - 2,
                "watermark %u: WR_PTR %u with the dump record answered and its shape record not", watermark, now);
        h.check((status & IRQ_DUMP_WATERMARK) == 0, "watermark %u: DUMP_WATERMARK set before the shape record's OKAY",
                watermark);
      }
    }
    h.on_cycle = nullptr;
    h.check(rise >= 0, "watermark %u: no interrupt", watermark);
    h.check(between >= 10, "watermark %u: only %d polls between the pair's two responses", watermark, between);
    const uint64_t shape_okay = h.mem.written_at(shape_addr);
    h.check(shape_okay > set_at && static_cast<uint64_t>(rise) >= shape_okay,
            "watermark %u: interrupt in cycle %lld, shape record's OKAY in cycle %llu", watermark,
            static_cast<long long>(rise), static_cast<unsigned long long>(shape_okay));
    const uint32_t fill = (ring.write_pointer() - rd) & (ring.span() - 1);
    h.check(fill >= whole, "watermark %u: ring holds %u after the interrupt", watermark, fill);
    h.check((peek(h, reg::IRQ_STATUS) & IRQ_DUMP_WATERMARK) != 0, "watermark %u: DUMP_WATERMARK not set",
            watermark);
  }
  poke(h, kRing + reg::RING_WATERMARK, 0);
  poke(h, reg::IRQ_ENABLE, 0);
  poke(h, reg::IRQ_STATUS, IRQ_DUMP_WATERMARK);
  settle(h, ring);
  ring.account();
  h.check(ring.dropped == 0, "%u records dropped", ring.dropped);
}

// A flagged dump dropped at the dump queue. The only legal way to overfill
// the queue is to give the loop unit more markers than it clears, so all 96
// channels close in one block at the shortest interval and commit at every
// interval. A drop must take both records and no sequence number, and the
// channel's next dump carries GAP. The test fails if no dump was dropped,
// because the rule was then not exercised.
CSL_TEST(shape_queue_drop, 1400000) {
  BenchSetup setup;
  setup.dump_ring = false;
  setup.meas_ring = false;
  bring_up(h, setup);
  PairRing ring(h, 12);
  ring.compare_model = false;
  h.set_input(false);
  h.run(300);
  ring.open();
  h.set_input(true);
  // Both loops closed with small carrier gains and no code gain, so every
  // channel keeps its 2,176-sample interval (the loop words of queue_drop_markers)
  uint32_t loops[8] = {};
  loops[0] = 0x3u | (1u << 3) | (1u << 4) | (3u << 12) | (4u << 16) | (8u << 20);
  loops[1] = (16u << 10 | 800u) | ((8u << 10 | 800u) << 16);
  loops[2] = (12u << 10 | 800u) << 16;
  loops[4] = 0x1E00u << 16;
  const uint64_t start = block_ahead(h, 300);
  start_bound_channels(h, 0, kChannels, start, true, loops);
  ring.run(30000);

  // Commits of the taps at every interval, half an interval ahead of each boundary
  constexpr int kRounds = 10;
  const uint64_t first_boundary = start + 10 + kBoundSamples / 16;
  for (int round = 0; round < kRounds; ++round) {
    const uint64_t boundary = first_boundary + (kBoundSamples / 16) * static_cast<uint64_t>(round + 1);
    while (h.current_block() < boundary - kBoundSamples / 32) ring.run(800, 800);
    h.write(reg::ST_MASK, MASK_LOOP_WORD0);
    for (int channel = 0; channel < kChannels; ++channel) {
      const int result = h.command(channel, OP_COMMIT);
      h.check(result == RESULT_ACCEPTED, "round %d: commit on channel %d gave %d", round, channel, result);
    }
  }
  ring.run(kBoundSamples * kSampleCycles * 2);
  settle(h, ring);
  ring.account();

  // Dumps missing by channel and boundary
  std::map<int, std::vector<const Entry *>> by_channel;
  for (const Entry &entry : ring.dumps) by_channel[entry.channel].push_back(&entry);
  uint64_t last = 0;
  for (const Entry &entry : ring.dumps) last = std::max(last, entry.boundary);
  uint64_t lost = 0;
  int wrong_gap = 0;
  std::pair<uint64_t, int> first_lost{UINT64_MAX, -1};
  for (auto &[channel, list] : by_channel) {
    std::sort(list.begin(), list.end(), [](const Entry *a, const Entry *b) { return a->boundary < b->boundary; });
    for (size_t n = 0; n < list.size(); ++n) {
      uint64_t missing = 0;
      if (n > 0) {
        const uint64_t step = list[n]->boundary - list[n - 1]->boundary;
        h.check(step > 0 && step % kBoundSamples == 0, "channel %d: boundaries %llu and %llu", channel,
                static_cast<unsigned long long>(list[n - 1]->boundary),
                static_cast<unsigned long long>(list[n]->boundary));
        if (step >= kBoundSamples) missing = step / kBoundSamples - 1;
      }
      if (missing > 0) first_lost = std::min(first_lost, {list[n - 1]->boundary + kBoundSamples, channel});
      lost += missing;
      const bool gap = (list[n]->flags & 0x80) != 0;
      if (gap != (missing > 0)) ++wrong_gap;
    }
    const uint64_t trailing = (last - list.back()->boundary) / kBoundSamples;
    if (trailing > 0) first_lost = std::min(first_lost, {list.back()->boundary + kBoundSamples, channel});
    lost += trailing;
  }
  const uint32_t count = peek(h, reg::QUEUE_DROP_COUNT);
  const uint32_t errors = peek(h, reg::ERR_STATUS);
  h.note("%zu dump records, %llu dumps missing, QUEUE_DROP_COUNT %u, ERR_STATUS 0x%08x", ring.dumps.size(),
         static_cast<unsigned long long>(lost), count, errors);
  h.check(ring.dropped == 0 && ring.missing == 0, "the ring dropped records (DROP_COUNT +%u, %llu missing)",
          ring.dropped, static_cast<unsigned long long>(ring.missing));
  h.check(count == lost, "QUEUE_DROP_COUNT %u, %llu dumps missing from the ring", count,
          static_cast<unsigned long long>(lost));
  h.check(wrong_gap == 0, "%d dump records with GAP where no dump went missing, or without it after one",
          wrong_gap);
  h.check((errors & kErrShapePair) == 0, "SHAPE_PAIR set");
  if (h.check(count > 0, "no dump dropped at the queue, so the pair rule was not exercised")) {
    h.check((errors & ERR_QUEUE_DROP) != 0, "QUEUE_DROP not set");
    h.check(static_cast<int>(peek(h, reg::QUEUE_DROP_CHAN) & 0x7F) == first_lost.second,
            "QUEUE_DROP_CHAN does not name channel %d of the first missing dump", first_lost.second);
  }
}

namespace {

struct BoundPlan {
  // All intervals close in one block, with the strobe, or spread over the millisecond
  bool together = true;
  int64_t latency = 10400;
  int milliseconds = 2;
  bool lossy = false;
};

// 96 channels with taps on at 1 ms intervals and a strobe every millisecond,
// against a slave that takes every AW and W beat 16 cycles after its valid
// and answers `latency` cycles after the last W beat
void bound_run(Harness &h, const BoundPlan &plan) {
  BenchSetup setup;
  setup.dump_ring = false;
  setup.meas_log2 = 10;
  bring_up(h, setup);
  PairRing ring(h, 12);
  h.set_input(false);
  h.run(300);
  ring.open();
  h.set_input(true);

  h.mem.policy.aw_wait = 16;
  h.mem.policy.w_wait = 16;
  h.mem.policy.b_min = static_cast<uint32_t>(plan.latency);
  h.mem.policy.b_max = static_cast<uint32_t>(plan.latency);

  const uint64_t start = block_ahead(h, 160);
  for (int channel = 0; channel < kChannels; ++channel) {
    const uint64_t ahead = plan.together ? 16 * 10 + channel % 16 : 16 * 10 + 400 * static_cast<uint64_t>(channel);
    Image image = short_code_image(kMsCode, kMsRate, start,
                                   position_for_epoch(kMsCode, kMsRate, static_cast<int>(ahead % 16),
                                                      static_cast<int>(ahead / 16)));
    image.carr_freq = static_cast<uint32_t>(channel) * 0x00123457u;
    start_with_taps(h, channel, image);
  }
  h.check(h.current_block() < start, "the 96 starts ran past the start block");

  // Periodic strobe in the closing block of the first intervals, or mid-way
  const uint64_t first_close = start + 10 + kMsBlocks;
  const uint64_t strobe = 16 * (plan.together ? first_close : first_close + kMsBlocks / 2) + 8;
  h.write(reg::STB_PERIOD, static_cast<uint32_t>(16 * kMsBlocks));
  h.write(reg::STB_CMP_LO, static_cast<uint32_t>(strobe));
  h.write(reg::STB_CMP_HI, static_cast<uint32_t>(strobe >> 32));
  h.write(reg::STB_CTRL, CMP_ARM | CMP_PERIODIC);
  while (h.current_block() < first_close) ring.run(1600, 1600);

  // Records queued and not yet answered: SEQ taken, less drops and writes
  uint32_t backlog_max = 0;
  int fills = 0;
  bool low = true;
  const uint64_t end = h.cycle() + static_cast<uint64_t>(plan.milliseconds) * kMsCycles;
  while (h.cycle() < end) {
    ring.run(3000, 3000);
    const uint32_t seq = peek(h, kRing + reg::RING_SEQ);
    const uint32_t drops = peek(h, kRing + reg::RING_DROP_COUNT) - ring.drops_at_open;
    const uint32_t written = static_cast<uint32_t>(ring.read);
    const uint32_t backlog = seq - drops - std::min(written, seq - drops);
    backlog_max = std::max(backlog_max, backlog);
    if (low && backlog > 96) {
      ++fills;
      low = false;
    }
    if (backlog < 16) low = true;
  }
  h.write(reg::STB_CTRL, 0);
  const uint32_t strobes = h.read(reg::STB_COUNT);
  const uint32_t errors = peek(h, reg::ERR_STATUS);
  h.note("slave waits %lld to %lld cycles for a response; largest backlog %u records, filled past 96 %d times; "
         "%u strobes", static_cast<long long>(h.mem.response_wait_min), static_cast<long long>(h.mem.response_wait_max),
         backlog_max, fills, strobes);
  h.check(h.mem.response_wait_max == plan.latency,
          "the slave answered at most %lld cycles after a last W beat, the plan asks for %lld",
          static_cast<long long>(h.mem.response_wait_max), static_cast<long long>(plan.latency));
  settle(h, ring);
  ring.account();
  h.check((errors & (kErrShapePair | ERR_QUEUE_DROP | ERR_DUMP_AXI | ERR_MEAS_AXI)) == 0,
          "ERR_STATUS 0x%08x: shape pair, queue drop or bus error", errors);

  if (plan.lossy) {
    h.check(ring.dropped > 0, "no dump ring record dropped past the bound");
    h.check((errors & ERR_DUMP_DROP) != 0, "DUMP_DROP not set past the bound");
    return;
  }
  h.check(ring.dropped == 0 && ring.missing == 0, "%u dump ring records dropped within the bound", ring.dropped);
  h.check(h.meas.drop_count == 0, "%u measurement records dropped within the bound", h.meas.drop_count);
  h.check((errors & (ERR_DUMP_DROP | ERR_MEAS_DROP | ERR_STROBE_REFUSED)) == 0,
          "ERR_STATUS 0x%08x: drop or strobe refusal within the bound", errors);
  const uint64_t expected = static_cast<uint64_t>(kChannels) * static_cast<uint64_t>(plan.milliseconds);
  h.check(ring.pairs >= expected, "%llu pairs, at least %llu expected", static_cast<unsigned long long>(ring.pairs),
          static_cast<unsigned long long>(expected));
  h.check(static_cast<int>(strobes) >= plan.milliseconds, "%u strobes over %d ms", strobes, plan.milliseconds);
  if (plan.together) {
    h.check(fills >= plan.milliseconds - 1, "the record FIFO passed 96 records only %d times", fills);
  }
}

}  // namespace

CSL_TEST(shape_bound, 1500000) {
  BoundPlan plan;
  bound_run(h, plan);
}

CSL_TEST(shape_bound_past, 1500000) {
  BoundPlan plan;
  plan.latency = 21000;
  plan.lossy = true;
  bound_run(h, plan);
}

CSL_TEST(shape_bound_burst, 3400000) {
  BoundPlan plan;
  plan.milliseconds = 6;
  bound_run(h, plan);
}

CSL_TEST(shape_bound_sustained, 3400000) {
  BoundPlan plan;
  plan.together = false;
  plan.milliseconds = 6;
  bound_run(h, plan);
}

}  // namespace csl_tb
