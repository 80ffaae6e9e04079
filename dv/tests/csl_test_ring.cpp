// Rings under load: full and wrap, backpressure, bus errors, disable and reset
#include "csl_test_util.h"

namespace csl_tb {
namespace {

constexpr uint32_t kFastRate = 0x60000000;

// Channels on short codes at the fastest code clock. Every channel dumps once per
// code_len * interval / 6 blocks, and the dump rate check asks for 136 blocks or
// more, that is code_len * interval of at least 816 chips. 48 channels at that
// bound give one dump every 45 samples.
constexpr uint32_t kShortestCode = 816;
constexpr int kBusyChannels = 48;

void traffic(Harness &h, int first, int count, uint32_t code_len, int interval) {
  const uint64_t span = static_cast<uint64_t>(code_len) << 32;
  for (int n = 0; n < count; ++n) {
    const uint64_t shift = (h.options.seed - 1) * 0x12345678ull;
    const uint64_t position = (static_cast<uint64_t>(n) * 0x9E3779B97F4Aull + shift) % span;
    Image image = short_code_image(code_len, kFastRate, block_ahead(h, 10), position);
    image.interval = static_cast<uint32_t>(interval);
    image.carr_freq = static_cast<uint32_t>(n) * 0x01234567u;
    image.carr_phase = static_cast<uint32_t>(n) * 0x10000000u;
    start_channel(h, first + n, image);
  }
}

void arm_strobe(Harness &h, uint64_t ahead) {
  h.write(reg::STB_CMP_LO, static_cast<uint32_t>(h.samples() + ahead));
  h.write(reg::STB_CMP_HI, 0);
  h.write(reg::STB_CTRL, CMP_ARM);
}

}  // namespace

CSL_TEST(ring_full_wrap, 900000) {
  BenchSetup setup;
  setup.dump_log2 = 6;
  bring_up(h, setup);
  h.write(reg::DUMP_RING + reg::RING_WATERMARK, 32);
  h.write(reg::DUMP_RING + reg::RING_TIMEOUT, 50);
  traffic(h, 0, kBusyChannels, kShortestCode, 1);
  h.run(30000);

  // Reader stops: the ring fills, then the FIFO, then dumps are dropped
  for (int round = 0; round < 2; ++round) {
    h.write(reg::IRQ_STATUS, IRQ_DUMP_WATERMARK | IRQ_DUMP_TIMEOUT);
    // About 310 dumps arrive, more than the ring and the 192-record FIFO hold
    h.dump.quiet_for_timing();
    h.run(140000);
    const uint32_t status = h.read(reg::IRQ_STATUS);
    h.check((status & IRQ_DUMP_WATERMARK) != 0, "DUMP_WATERMARK not set with the ring full");
    h.check((status & IRQ_DUMP_TIMEOUT) != 0, "DUMP_TIMEOUT not set after 50 sweeps without pointer movement");
    const uint32_t wr = h.read(reg::DUMP_RING + reg::RING_WR_PTR);
    h.check(((wr - h.dump.rd_ptr) & 127) == 64, "ring holds %u records after the reader stopped, 64 expected",
            (wr - h.dump.rd_ptr) & 127);
    h.check((h.read(reg::ERR_STATUS) & ERR_DUMP_DROP) != 0, "DUMP_DROP not set with the FIFO overflowing");
    h.dump.paused = false;
    h.run(40000);
  }
  finish(h);
  h.check(h.dump.max_fill == 64, "ring never seen full (largest fill %u)", h.dump.max_fill);
  h.check(h.dump.wraps >= 4, "ring wrapped %llu times", static_cast<unsigned long long>(h.dump.wraps));
  h.check(h.dump.drop_count > 0, "no drops counted with the reader stopped");
}

CSL_TEST(axi_lossless, 1600000) {
  BenchSetup setup;
  setup.dump_log2 = 8;
  bring_up(h, setup);
  h.mem.policy.aw_stall = 0.3;
  h.mem.policy.w_stall = 0.3;
  h.mem.policy.stall_max = 16;
  h.mem.policy.b_min = 20;
  h.mem.policy.b_max = 10400;
  h.axil.bready_stall = 0.2;

  // 12 channels with a dump every 2 epochs: 84 dumps in 384,000 cycles, and one strobe
  traffic(h, 30, 12, 1023, 2);
  h.run(60000);
  arm_strobe(h, 500);
  h.run(200000);

  // Every response at the 10,400-cycle limit
  h.mem.policy.b_min = 10400;
  h.mem.policy.b_max = 10400;
  arm_strobe(h, 500);
  h.run(250000);
  h.mem.policy.b_min = 1;
  h.mem.policy.b_max = 8;
  finish(h);

  h.check(h.dump.drop_count == 0, "dump ring dropped %u records below the lossless bound", h.dump.drop_count);
  h.check(h.meas.drop_count == 0, "measurement ring dropped %u records below the lossless bound",
          h.meas.drop_count);
  h.check((h.read(reg::ERR_STATUS) & (ERR_DUMP_DROP | ERR_MEAS_DROP | ERR_STROBE_REFUSED)) == 0,
          "drop or strobe refusal flagged below the lossless bound");
  h.check(h.mem.max_outstanding_seen <= kMaxOutstanding, "outstanding limit broken");
}

CSL_TEST(axi_long_stall, 1200000) {
  BenchSetup setup;
  setup.dump_log2 = 8;
  bring_up(h, setup);
  traffic(h, 0, kBusyChannels, kShortestCode, 1);
  h.run(40000);

  // Bus frozen far past the bound, long enough for about 260 dumps to fill the
  // 192-record FIFO, then slow responses past the bound
  h.mem.policy.hold_from = h.cycle() + 1000;
  h.mem.policy.hold_until = h.cycle() + 121000;
  arm_strobe(h, 3000);
  h.run(140000);
  h.mem.policy.b_min = 20000;
  h.mem.policy.b_max = 40000;
  arm_strobe(h, 3000);
  h.run(120000);
  h.mem.policy.b_min = 1;
  h.mem.policy.b_max = 8;
  h.run(60000);
  finish(h);

  h.check(h.dump.drop_count > 0, "no dump dropped above the lossless bound");
  h.check(h.dump.records > 0, "no dump written at all");
}

// Dump rate: starts and commits that would close intervals too fast are
// refused, and a frozen bus behind 95 channels at the shortest legal interval
// loses records at the ring only, never at the dump queue, while every
// channel's loop and dump-side results stay on time
CSL_TEST(dump_rate, 1400000) {
  BenchSetup setup;
  setup.dump_log2 = 8;
  bring_up(h, setup);
  h.model.keep_chain = true;

  // Refused starts: a 16-chip code even with 20 epochs, and one chip short of
  // the bound. Bit alignment on 600 chips, whose shortest interval is one
  // epoch, falls below the epoch bound of aligned channels, which is checked
  // ahead of the rate and refuses it as a bad field.
  const uint32_t refused_before = h.read(reg::REFUSE_COUNT);
  Image tiny = short_code_image(16, kFastRate, block_ahead(h, 10), 0);
  tiny.interval = 20;
  start_channel(h, 95, tiny, RESULT_TOO_FAST);
  start_channel(h, 95, short_code_image(kShortestCode - 1, kFastRate, block_ahead(h, 10), 0), RESULT_TOO_FAST);
  Image bit = short_code_image(600, kFastRate, block_ahead(h, 10), 0);
  bit.interval = interval_word(4, ALIGN_BIT, 0);
  start_channel(h, 95, bit, RESULT_BAD_FIELD);
  h.check(h.read(reg::REFUSE_COUNT) - refused_before == 3, "REFUSE_COUNT did not count the three refusals");
  h.check((h.read(reg::ERR_STATUS) & ERR_CMD_REFUSED) != 0, "CMD_REFUSED not set by TOO_FAST");
  h.check(status_state(channel_status(h, 95)) == STATE_STOPPED, "channel 95 left stopped by its refusals");
  h.write(reg::ERR_STATUS, ERR_CMD_REFUSED);

  // Channel 95 at four epochs of 600 chips (6,400 samples), the others at the bound
  Image legal = short_code_image(600, kFastRate, block_ahead(h, 10), 0);
  legal.interval = 4;
  start_channel(h, 95, legal);
  traffic(h, 0, kChannels - 1, kShortestCode, 1);
  h.run(40000);

  // Refused commits leave channel 95 on four epochs: one epoch, and bit alignment
  Image change = legal;
  change.interval = 1;
  change.mask = MASK_INTERVAL;
  h.stage(change);
  h.check(h.command(95, OP_COMMIT) == RESULT_TOO_FAST, "commit of a 1,600-sample interval not refused");
  change.interval = interval_word(4, ALIGN_BIT, 0);
  h.stage(change);
  h.check(h.command(95, OP_COMMIT) == RESULT_BAD_FIELD, "commit of bit alignment not refused");
  change.mask = MASK_LOOP_WORD0;
  h.stage(change);
  h.check(h.command(95, OP_COMMIT) == RESULT_ACCEPTED, "commit of a loop word refused for the rate");

  // Bus frozen past the FIFO's depth
  h.mem.policy.hold_from = h.cycle() + 1000;
  h.mem.policy.hold_until = h.cycle() + 121000;
  h.run(140000);
  h.run(60000);
  finish(h);

  const uint32_t errors = h.read(reg::ERR_STATUS);
  h.check(h.dump.drop_count > 0 && (errors & ERR_DUMP_DROP) != 0, "frozen bus dropped no record at the ring");
  h.check((errors & (ERR_QUEUE_DROP | ERR_LOOP_LATE | ERR_UPDATE_MISSED)) == 0,
          "ERR_STATUS 0x%08x: queue drop, late or missed update behind a legal channel set", errors);
  h.check(h.read(reg::QUEUE_DROP_COUNT) == 0, "dump queue dropped dumps behind a legal channel set");
  int other = 0;
  uint64_t last = 0;
  for (const auto &link : h.model.chain) {
    if (link.entry.channel != 95 || link.entry.marker()) continue;
    if (last != 0 && link.entry.boundary - last != 4 * 1600) ++other;
    last = link.entry.boundary;
  }
  h.check(other == 0, "channel 95 closed %d intervals of other than four epochs", other);
  h.note("ring dropped %u records, %llu written", h.dump.drop_count, static_cast<unsigned long long>(h.dump.records));
}

CSL_TEST(axi_errors, 900000) {
  BenchSetup setup;
  setup.dump_log2 = 8;
  bring_up(h, setup);
  // Responses slower than eight dump intervals keep all eight bursts outstanding
  h.mem.policy.b_min = 4000;
  h.mem.policy.b_max = 4000;
  h.mem.inject(0, 30, BusResp::SlvErr);
  traffic(h, 0, kBusyChannels, kShortestCode, 1);

  // SLVERR in the middle of a full set of outstanding bursts
  h.wait_until([&] { return h.mem.errors_answered >= 1; }, 300000, "the injected SLVERR");
  const uint64_t failed = h.mem.last_error_addr;
  h.note("SLVERR answered with %d bursts outstanding, at most %d seen", h.mem.outstanding_at_last_error,
         h.mem.max_outstanding_seen);
  h.check(h.mem.outstanding_at_last_error >= 4, "only %d bursts outstanding at the SLVERR",
          h.mem.outstanding_at_last_error);
  h.run(3000);
  h.check((h.read(reg::DUMP_RING + reg::RING_CTRL) & RING_ERROR) != 0, "dump ring ERROR not set");
  h.check(h.read(reg::DUMP_RING + reg::RING_ERR_ADDR_LO) == static_cast<uint32_t>(failed) &&
              h.read(reg::DUMP_RING + reg::RING_ERR_ADDR_HI) == static_cast<uint32_t>(failed >> 32),
          "ERR_ADDR does not hold the failed burst 0x%010llx", static_cast<unsigned long long>(failed));
  h.check((h.read(reg::ERR_STATUS) & ERR_DUMP_AXI) != 0, "DUMP_AXI not set");
  const uint32_t slot = static_cast<uint32_t>((failed - kDumpBase) / 64);
  h.check((h.read(reg::DUMP_RING + reg::RING_WR_PTR) & 0xFF) == slot, "WR_PTR not at the failed record %u", slot);
  h.mem.policy.b_min = 400;
  h.mem.policy.b_max = 400;
  h.run(20000);

  // ENABLE clears ERROR once the responses are back
  h.write(reg::DUMP_RING + reg::RING_CTRL, RING_ENABLE);
  h.run(3000);
  h.check((h.read(reg::DUMP_RING + reg::RING_CTRL) & RING_ERROR) == 0, "dump ring ERROR not cleared by ENABLE");
  h.run(20000);

  // DECERR inside a strobe's records
  h.mem.inject(1, 40, BusResp::DecErr);
  arm_strobe(h, 200);
  h.wait_until([&] { return h.mem.errors_answered >= 2; }, 300000, "the injected DECERR");
  h.run(5000);
  h.check((h.read(reg::MEAS_RING + reg::RING_CTRL) & RING_ERROR) != 0, "measurement ring ERROR not set");
  h.check((h.read(reg::ERR_STATUS) & ERR_MEAS_AXI) != 0, "MEAS_AXI not set");
  h.write(reg::MEAS_RING + reg::RING_CTRL, RING_ENABLE);
  h.run(5000);
  h.check((h.read(reg::MEAS_RING + reg::RING_CTRL) & RING_ERROR) == 0, "measurement ring ERROR not cleared");

  // The dropped records free the buffer as written ones do
  h.wait_until([&] { return (h.read(reg::IRQ_STATUS) & IRQ_MEAS_DONE) != 0; }, 100000, "MEAS_DONE after the error");
  h.model.meas_done(h.position_at(h.cycle()));

  // The measurement buffer must be usable again
  arm_strobe(h, 200);
  h.run(40000);
  h.read(reg::STB_COUNT);
  h.read(reg::ERR_STATUS);
  h.mem.policy.b_min = 1;
  h.mem.policy.b_max = 8;
  finish(h);
  h.check(h.dump.drop_count > 0 && h.meas.drop_count > 0, "bus errors dropped nothing (%u, %u)", h.dump.drop_count,
          h.meas.drop_count);
}

// ENABLE written while the ring is healthy, then a bus error: ERROR must hold
CSL_TEST(error_after_enable, 400000) {
  BenchSetup setup;
  setup.dump_log2 = 8;
  bring_up(h, setup);
  h.mem.policy.b_min = 100;
  h.mem.policy.b_max = 100;
  traffic(h, 0, kBusyChannels, kShortestCode, 1);
  h.run(20000);

  h.mem.inject(0, h.mem.ring_bursts(0) + 20, BusResp::SlvErr);
  h.write(reg::DUMP_RING + reg::RING_CTRL, RING_ENABLE);
  const uint64_t enabled = h.cycle();
  h.wait_until([&] { return h.mem.errors_answered >= 1; }, 100000, "the injected SLVERR");
  h.note("SLVERR answered %lld cycles after the ENABLE write", static_cast<long long>(h.mem.last_error_cycle) -
                                                                  static_cast<long long>(enabled));
  h.run(20000);
  h.check((h.read(reg::DUMP_RING + reg::RING_CTRL) & RING_ERROR) != 0,
          "ERROR cleared by an ENABLE written before the error");
  h.write(reg::DUMP_RING + reg::RING_CTRL, RING_ENABLE);
  h.run(20000);

  // ENABLE written while the failing burst waits for its response
  h.mem.policy.b_min = 3000;
  h.mem.policy.b_max = 3000;
  const uint64_t target = h.mem.ring_bursts(0) + 3;
  h.mem.inject(0, target, BusResp::SlvErr);
  h.wait_until([&] { return h.mem.ring_bursts(0) > target; }, 100000, "the failing burst to issue");
  const uint64_t errors = h.mem.errors_answered;
  h.write(reg::DUMP_RING + reg::RING_CTRL, RING_ENABLE);
  h.check(h.mem.errors_answered == errors, "the SLVERR came back before the ENABLE write");
  h.wait_until([&] { return h.mem.errors_answered > errors; }, 100000, "the second SLVERR");
  h.run(20000);
  h.check((h.read(reg::DUMP_RING + reg::RING_CTRL) & RING_ERROR) != 0,
          "ERROR cleared by an ENABLE written while the failing burst was outstanding");
  h.mem.policy.b_min = 100;
  h.mem.policy.b_max = 100;
  h.write(reg::DUMP_RING + reg::RING_CTRL, RING_ENABLE);
  h.run(20000);
  finish(h);
}

CSL_TEST(ring_disable, 900000) {
  bring_up(h);

  // Slow responses so that bursts are still owed when the ring is disabled
  h.mem.policy.b_min = 2000;
  h.mem.policy.b_max = 3000;
  traffic(h, 0, kBusyChannels, kShortestCode, 1);
  h.run(30000);

  // Disable under traffic: geometry stays locked while quiescing
  h.dump.quiet_for_timing();
  h.dump.active = false;
  h.write(reg::DUMP_RING + reg::RING_CTRL, 0);
  const bool busy_before = (h.read(reg::DUMP_RING + reg::RING_CTRL) & RING_BUSY) != 0;
  auto base = std::make_shared<AxilTxn>();
  base->write = true;
  base->addr = reg::DUMP_RING + reg::RING_BASE_LO;
  base->data = static_cast<uint32_t>(kDumpBase + 0x100000);
  h.access(base);
  const bool busy_after = (h.read(reg::DUMP_RING + reg::RING_CTRL) & RING_BUSY) != 0;
  if (busy_before && busy_after) {
    h.check(base->resp == RESP_SLVERR, "BASE_LO write accepted while the ring was quiescing");
  }
  h.note("quiesce: BUSY %d before and %d after the BASE_LO write", busy_before, busy_after);
  h.dump.disable_and_wait();
  h.mem.policy.b_min = 50;
  h.mem.policy.b_max = 300;
  h.run(20000);

  // Re-enable at another base, between sweeps so the first record is exact
  h.dump.configure(kDumpBase + 0x100000, 9);
  h.set_input(false);
  h.run(300);
  h.dump.enable();
  h.set_input(true);
  h.read(reg::DUMP_RING + reg::RING_SEQ);
  h.run(40000);

  // Measurement ring disabled while a strobe's records are being written
  const uint64_t bursts = h.mem.bursts;
  arm_strobe(h, 100);
  h.wait_until([&] { return h.mem.bursts > bursts + 40; }, 100000, "the strobe's records");
  h.meas.disable_and_wait();
  h.run(10000);
  arm_strobe(h, 100);
  h.run(10000);
  h.meas.enable();
  arm_strobe(h, 300);
  h.run(30000);
  finish(h);
}

CSL_TEST(reset_traffic, 900000) {
  bring_up(h);
  // Slow responses keep two or more bursts outstanding at the sparser dump rate
  h.mem.policy.b_min = 400;
  h.mem.policy.b_max = 2000;
  h.mem.policy.w_stall = 0.4;
  traffic(h, 0, kBusyChannels, kShortestCode, 1);
  h.run(20000);

  for (int round = 0; round < 2; ++round) {
    // Round 0 resets between two W beats, round 1 with only responses owed
    if (round == 0) {
      h.wait_until([&] { return h.mem.mid_burst() && h.mem.outstanding() >= 2; }, 200000, "a burst in flight");
    } else {
      h.mem.policy.w_stall = 0.0;
      h.wait_until([&] { return h.mem.outstanding() >= 1 && !h.mem.mid_burst(); }, 200000, "responses owed");
    }
    h.note("reset with %d bursts outstanding, mid-burst %d", h.mem.outstanding(), h.mem.mid_burst());
    h.assert_reset();
    h.run(5);
    h.release_reset();

    // Accesses presented in the first cycle after reset
    const uint64_t first = h.cycle();
    auto id = std::make_shared<AxilTxn>();
    id->addr = reg::ID;
    auto enable = std::make_shared<AxilTxn>();
    enable->write = true;
    enable->addr = reg::IRQ_ENABLE;
    enable->data = IRQ_STROBE;
    h.submit(id);
    h.submit(enable);
    h.wait_until([&] { return id->done && enable->done; }, 2000, "accesses after reset");
    h.check(id->accept_cycle > static_cast<int64_t>(first), "read accepted in the first cycle after reset");
    h.check(enable->accept_cycle > static_cast<int64_t>(first), "write accepted in the first cycle after reset");
    h.check(id->rdata == 0x43534C42 && id->resp == RESP_OKAY, "ID read after reset gave 0x%08x", id->rdata);

    // Nothing from before the reset may reach the rings
    h.dump.configure(kDumpBase, 10);
    h.meas.configure(kMeasBase, 9);
    h.dump.enable();
    h.meas.enable();
    h.mem.policy.w_stall = 0.4;
    h.set_input(true);
    for (int channel = 0; channel < 96; ++channel) {
      h.check(status_state(channel_status(h, channel)) == STATE_STOPPED, "channel %d not stopped after reset",
              channel);
    }
    traffic(h, 0, kBusyChannels, kShortestCode, 1);
    arm_strobe(h, 500);
    h.run(30000);
  }
  finish(h);
}

}  // namespace csl_tb
