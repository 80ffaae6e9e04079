// Dump ring time-out with unread records and no pointer moving
#include "csl_test_util.h"

namespace csl_tb {
namespace {

constexpr uint16_t kTimeout = reg::DUMP_RING + reg::RING_TIMEOUT;

// Read and write effects are placed this far before and after a sweep start.
// The interface counts the time-out in block sweeps and gives the bit no cycle
// within the sweep, so a set is looked for up to 150 cycles into the block and
// a clear bit 30 cycles before it.
constexpr int64_t kBefore = 30;
constexpr int64_t kAfter = 150;
constexpr int64_t kWriteLead = 80;
constexpr int64_t kPlacement = 10;

uint32_t status_at(Harness &h, int64_t effect, int64_t latency) {
  TxnPtr txn = read_at(h, reg::IRQ_STATUS, effect, latency);
  h.wait_until([&] { return txn->done; }, 2000, "an IRQ_STATUS read");
  const int64_t landed = txn->accept_cycle + 2 - effect;
  h.check(landed >= -kPlacement && landed <= kPlacement, "IRQ_STATUS read landed %lld cycles from cycle %lld",
          static_cast<long long>(landed), static_cast<long long>(effect));
  return txn->rdata;
}

void write_before_sweep(Harness &h, uint16_t addr, uint32_t data, int64_t block, int64_t latency) {
  const int64_t landed = write_at(h, addr, data, h.sweep_start(block) - kWriteLead, latency);
  h.check(landed >= -kPlacement && landed <= kPlacement, "write of 0x%04x landed %lld cycles from its aim", addr,
          static_cast<long long>(landed));
}

// Moves RD_PTR in the middle of a block; returns the block whose sweep is the first after the move
int64_t move_read_pointer(Harness &h, uint32_t to, int64_t latency) {
  const int64_t block = static_cast<int64_t>(h.current_block()) + 3;
  write_before_sweep(h, h.dump.reg(reg::RING_RD_PTR), to, block, latency);
  return block;
}

bool timeout_set(Harness &h, int64_t effect, int64_t latency) {
  return (status_at(h, effect, latency) & IRQ_DUMP_TIMEOUT) != 0;
}

// The bit reads clear before the sweep of `earliest` and set after the sweep of `latest`, then is cleared
void expect_timeout(Harness &h, int64_t earliest, int64_t latest, int64_t latency, const char *what) {
  h.check(!timeout_set(h, h.sweep_start(earliest) - kBefore, latency),
          "%s: DUMP_TIMEOUT set before the sweep of block %lld", what, static_cast<long long>(earliest));
  if (latest != earliest) {
    const bool early = timeout_set(h, h.sweep_start(earliest) + kAfter, latency);
    h.note("%s: DUMP_TIMEOUT %s at the sweep of block %lld", what, early ? "set" : "still clear",
           static_cast<long long>(earliest));
  }
  h.check(timeout_set(h, h.sweep_start(latest) + kAfter, latency),
          "%s: DUMP_TIMEOUT not set by the sweep of block %lld", what, static_cast<long long>(latest));
  h.write(reg::IRQ_STATUS, IRQ_DUMP_TIMEOUT);
}

// The bit stays clear up to the sweep of `block`
void expect_quiet(Harness &h, int64_t block, int64_t latency, const char *what) {
  h.check(!timeout_set(h, h.sweep_start(block) + kAfter, latency),
          "%s: DUMP_TIMEOUT set again by the sweep of block %lld", what, static_cast<long long>(block));
}

}  // namespace

// Records left unread in the dump ring with every channel stopped. Time-out
// reached normally, lowered below the running count, and set from 0 after
// the count passed it, each giving one DUMP_TIMEOUT until a pointer moves.
CSL_TEST(dump_timeout, 900000) {
  BenchSetup setup;
  setup.dump_log2 = 7;
  setup.meas_ring = false;
  bring_up(h, setup);
  h.dump.paused = true;
  const int64_t latency = write_latency(h);

  // Records from eight channels, then every channel stopped
  const int channels = 8;
  for (int n = 0; n < channels; ++n) {
    Image image = short_code_image(816, 0x60000000, block_ahead(h, 10), static_cast<uint64_t>(97 * n) << 32);
    start_channel(h, 10 * n, image);
  }
  h.run(30000);
  for (int n = 0; n < channels; ++n) {
    h.check(h.command(10 * n, OP_STOP) == RESULT_ACCEPTED, "stop of channel %d refused", 10 * n);
  }
  for (int n = 0; n < channels; ++n) wait_state(h, 10 * n, STATE_STOPPED, 60000);
  h.run(3000);
  h.wait_until([&] { return h.mem.outstanding() == 0; }, 20000, "the last record's response");
  h.run(1000);
  const uint32_t written = h.read(h.dump.reg(reg::RING_WR_PTR));
  if (!h.check(written >= 6 && written < 128, "WR_PTR %u after the stops, 6 to 127 records expected", written)) {
    throw TestAbort{"too few records"};
  }

  // TIMEOUT 30 reached normally. The interface does not say whether the first
  // sweep after a pointer move counts, so the set may come at the 30th or the
  // 31st sweep. TIMEOUT is written after the move because the count since the
  // last record may already have passed 30.
  int64_t first = move_read_pointer(h, 1, latency);
  h.write(kTimeout, 30);
  h.write(reg::IRQ_STATUS, IRQ_DUMP_TIMEOUT);
  expect_timeout(h, first + 29, first + 30, latency, "TIMEOUT 30");
  expect_quiet(h, first + 100, latency, "TIMEOUT 30 after its set");

  first = move_read_pointer(h, 2, latency);
  expect_timeout(h, first + 29, first + 30, latency, "TIMEOUT 30 after RD_PTR moved");

  // TIMEOUT lowered from 1000 to 100 after 600 idle sweeps
  h.write(reg::IRQ_STATUS, IRQ_DUMP_TIMEOUT);
  h.write(kTimeout, 1000);
  first = move_read_pointer(h, 3, latency);
  h.check(!timeout_set(h, h.sweep_start(first + 590) + kAfter, latency), "DUMP_TIMEOUT set before TIMEOUT 1000");
  write_before_sweep(h, kTimeout, 100, first + 600, latency);
  expect_timeout(h, first + 600, first + 600, latency, "TIMEOUT lowered from 1000 to 100");
  expect_quiet(h, first + 750, latency, "TIMEOUT lowered to 100 after its set");

  // TIMEOUT set from 0 to 20 after 50 idle sweeps
  h.write(reg::IRQ_STATUS, IRQ_DUMP_TIMEOUT);
  h.write(kTimeout, 0);
  first = move_read_pointer(h, 4, latency);
  h.check(!timeout_set(h, h.sweep_start(first + 45) + kAfter, latency), "DUMP_TIMEOUT set with TIMEOUT 0");
  write_before_sweep(h, kTimeout, 20, first + 50, latency);
  expect_timeout(h, first + 50, first + 50, latency, "TIMEOUT set from 0 to 20");
  expect_quiet(h, first + 100, latency, "TIMEOUT set to 20 after its set");

  // An empty ring never times out
  first = move_read_pointer(h, written, latency);
  h.write(kTimeout, 5);
  h.write(reg::IRQ_STATUS, IRQ_DUMP_TIMEOUT);
  expect_quiet(h, first + 20, latency, "empty ring");

  h.check(h.read(h.dump.reg(reg::RING_WR_PTR)) == written, "WR_PTR moved with every channel stopped");
  finish(h);
  h.check(h.dump.records == written, "%llu records read back, %u written",
          static_cast<unsigned long long>(h.dump.records), written);
}

}  // namespace csl_tb
