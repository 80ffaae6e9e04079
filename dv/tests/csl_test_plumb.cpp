// Loop and dump-side staging, unit windows, CH_LOOP and the new status bits
#include "csl_test_util.h"

namespace csl_tb {
namespace {

bool plumbing_built(Harness &h) {
  if (h.model.units.plumbing) return true;
  h.fail("the design has no loop and sync staging: run with +csl_units=plumbing once it is merged");
  return false;
}

struct Window {
  uint16_t base;
  uint16_t bytes;
  bool built;
  const char *name;
};

std::vector<Window> windows(const csl::Units &units) {
  return {{reg::COND_WINDOW, 0x20, units.conditioning, "notch and blank"},
          {reg::SYNC_WINDOW, 0x40, units.sync, "dump side"},
          {reg::LOOP_WINDOW, 0x40, units.loop, "loop"},
          {reg::ACQ_WINDOW, 0x100, units.acquisition, "acquisition"}};
}

constexpr uint32_t kFastRate = 0x60000000;
constexpr uint64_t kFastEpoch = 2728;

Component fast_signal(Harness &h, int prn) {
  Component sat;
  sat.chips = ca_chips(prn);
  sat.code_rate = kFastRate;
  sat.code_pos0 = h.rng() % (64ull * (1023ull << 32));
  sat.carr_freq = freq_word(300.0);
  sat.carr_phase0 = h.random32();
  sat.amplitude = 3.0;
  sat.bit_epochs = 4;
  sat.bit_seed = h.random32();
  return sat;
}

}  // namespace

// Staging registers, their commit mask bits, and start and commit carrying
// the loop and dump-side words to the units behind the queue
CSL_TEST(plumb_staging, 1600000) {
  bring_up(h);
  if (!plumbing_built(h)) return;
  h.model.keep_chain = true;

  // Read-back of every word and of the wider mask
  for (int w = 0; w < 8; ++w) {
    for (uint32_t pattern : {0xFFFFFFFFu, 0u, h.random32()}) {
      h.write(static_cast<uint16_t>(reg::ST_LOOP + 4 * w), pattern);
      h.read(static_cast<uint16_t>(reg::ST_LOOP + 4 * w));
    }
  }
  for (uint32_t pattern : {0xFFFFFFFFu, 0x3Fu, 0x15u, 0u}) {
    h.write(reg::ST_SYNC, pattern);
    h.read(reg::ST_SYNC);
  }
  h.write(reg::ST_MASK, 0xFFFFFFFF);
  const uint32_t mask_bits = h.model.units.shape ? 0x7FFFu : 0x3FFFu;
  h.check(h.read(reg::ST_MASK) == mask_bits, "ST_MASK does not hold its %d field bits",
          h.model.units.shape ? 15 : 14);

  Composite signal(h.options.seed, 1.0);
  Component sat = fast_signal(h, 14);
  signal.add(sat);
  h.source = signal.source();

  // Start with loop and sync words, then commits naming single words
  Image image = aligned(ca_image(14, sat, 0), sat, block_ahead(h, 20));
  for (int w = 0; w < 8; ++w) image.loop[w] = 0x01010101u * static_cast<uint32_t>(w + 1);
  image.sync = 4;
  image.interval = interval_word(4, h.model.units.sync ? ALIGN_BIT : ALIGN_CODE, 0);
  start_channel(h, 33, image);
  wait_state(h, 33, STATE_RUNNING, 200000);

  Image change = image;
  change.loop[2] = 0xDEADBEEF;
  change.loop[7] = 0x12345678;
  change.sync = 4 | SYNC_USE_DATA;
  change.mask = (MASK_LOOP_WORD0 << 2) | MASK_SYNC;
  h.stage(change);
  h.check(h.command(33, OP_COMMIT) == RESULT_ACCEPTED, "commit of loop word 2 and ST_SYNC refused");
  h.run(4 * kFastEpoch * kSampleCycles);
  change.loop[7] = 0xCAFEF00D;
  change.mask = MASK_LOOP_WORD0 << 7;
  h.stage(change);
  h.check(h.command(33, OP_COMMIT) == RESULT_ACCEPTED, "commit of loop word 7 refused");
  h.run(4 * kFastEpoch * kSampleCycles);
  finish(h);

  // Markers in the model's chain carry the words as they stand after each step
  int starts = 0;
  int applies = 0;
  for (const auto &link : h.model.chain) {
    const csl::QueueEntry &entry = link.entry;
    if (entry.channel != 33 || !entry.marker()) continue;
    if (entry.start_marker) {
      ++starts;
      h.check(entry.loop_cfg[0] == 0x01010101u && entry.loop_cfg[7] == 0x08080808u && entry.sync_cfg == 4,
              "start marker words");
    } else {
      ++applies;
      const uint32_t expect_word7 = applies == 1 ? 0x08080808u : 0xCAFEF00Du;
      h.check(entry.loop_cfg[2] == 0xDEADBEEF && entry.loop_cfg[7] == expect_word7 && entry.loop_cfg[3] == 0x04040404u,
              "apply marker %d words", applies);
      h.check(entry.sync_cfg == (4 | SYNC_USE_DATA), "apply marker %d ST_SYNC 0x%x", applies, entry.sync_cfg);
    }
  }
  h.check(starts == 1 && applies == 2, "%d start and %d apply markers, 1 and 2 expected", starts, applies);
}

// Unit windows answer SLVERR while their unit is absent; CH_LOOP reads
CSL_TEST(plumb_windows, 600000) {
  bring_up(h);
  if (!plumbing_built(h)) return;

  for (const Window &window : windows(h.model.units)) {
    for (uint16_t offset : {uint16_t(0), uint16_t(4), uint16_t(window.bytes - 4)}) {
      const uint16_t addr = static_cast<uint16_t>(window.base + offset);
      int resp = -1;
      const uint32_t value = h.read(addr, &resp);
      if (!window.built) {
        h.check(resp == RESP_SLVERR && value == 0, "%s window read 0x%04x: resp %d data 0x%08x", window.name, addr,
                resp, value);
        auto txn = std::make_shared<AxilTxn>();
        txn->write = true;
        txn->addr = addr;
        txn->data = h.random32();
        txn->expect_resp = RESP_SLVERR;
        h.access(txn);
      }
    }
  }

  // Reserved staging words after ST_SYNC, and after ST_SHAPE when the taps are built
  const uint16_t first_reserved = h.model.units.shape ? uint16_t(0x02E8) : uint16_t(0x02E4);
  for (uint16_t addr : {first_reserved, uint16_t(0x02FC)}) {
    int resp = -1;
    h.read(addr, &resp);
    h.check(resp == RESP_SLVERR, "reserved 0x%04x answered %d", addr, resp);
  }

  // CH_LOOP of every channel, and a write to it
  for (int c = 0; c < kChannels; ++c) h.read(static_cast<uint16_t>(reg::CH_LOOP + 4 * c));
  auto txn = std::make_shared<AxilTxn>();
  txn->write = true;
  txn->addr = reg::CH_LOOP + 4 * 5;
  txn->data = 1;
  txn->expect_resp = RESP_SLVERR;
  h.access(txn);
  int resp = -1;
  h.read(static_cast<uint16_t>(reg::CH_LOOP + 4 * kChannels), &resp);
  h.check(resp == RESP_SLVERR, "CH_LOOP[96] answered %d", resp);
  finish(h);
}

// The new IRQ_STATUS bits: write one to clear, enable, and the dump side's
// event as a source
CSL_TEST(plumb_irq, 1400000) {
  bring_up(h);
  if (!plumbing_built(h)) return;

  h.write(reg::IRQ_ENABLE, 0xFFFFFFFF);
  h.check(h.read(reg::IRQ_ENABLE) == (0x1Fu | IRQ_ERROR | IRQ_ACQ_DONE | IRQ_LOOP_EVENT | IRQ_SYNC_EVENT),
          "IRQ_ENABLE does not hold bits 18:16");
  h.write(reg::IRQ_STATUS, IRQ_ACQ_DONE | IRQ_LOOP_EVENT | IRQ_SYNC_EVENT);
  h.check((h.read(reg::IRQ_STATUS) & 0x70000u) == 0, "event bits set with no unit behind them");
  h.check(!h.dut_irq(), "irq high with nothing set");
  h.write(reg::ERR_STATUS, ERR_LOOP_LATE);

  if (!h.model.units.sync) {
    h.note("no dump side in the design: SYNC_EVENT has no source to test");
    finish(h);
    return;
  }

  // A search that times out after three epochs raises SYNC_EVENT
  h.write(reg::SYNC_TIMEOUT, 3);
  h.write(reg::IRQ_ENABLE, IRQ_SYNC_EVENT);
  Composite signal(h.options.seed, 2.0);
  h.source = signal.source();
  Component ghost = fast_signal(h, 2);
  Image image = aligned(ca_image(2, ghost, 0), ghost, block_ahead(h, 20));
  image.interval = interval_word(4, ALIGN_BIT, 0);
  image.sync = 4;
  start_channel(h, 90, image);
  h.check(!h.dut_irq(), "irq high before the event");
  h.wait_until([&] { return h.samples() > 16 * image.start_block + 7 * kFastEpoch; }, 600000, "the time-out");
  h.run(2000);
  h.check((h.read(reg::IRQ_STATUS) & IRQ_SYNC_EVENT) != 0, "SYNC_EVENT not set by the failure");
  h.check(h.dut_irq(), "irq low with SYNC_EVENT enabled and set");
  h.write(reg::IRQ_ENABLE, 0);
  h.run(4);
  h.check(!h.dut_irq(), "irq high with SYNC_EVENT disabled");
  h.write(reg::IRQ_STATUS, IRQ_SYNC_EVENT);
  h.check((h.read(reg::IRQ_STATUS) & IRQ_SYNC_EVENT) == 0, "SYNC_EVENT not cleared");
  finish(h);
}

// Reset in the middle of a search and of record traffic, and accesses to the
// new registers in the first cycle after reset
CSL_TEST(plumb_reset, 1600000) {
  bring_up(h);
  if (!plumbing_built(h)) return;
  h.mem.policy.b_min = 20;
  h.mem.policy.b_max = 200;
  h.mem.policy.w_stall = 0.3;

  Composite signal(h.options.seed, 1.0);
  Component sat = fast_signal(h, 19);
  signal.add(sat);
  h.source = signal.source();

  for (int round = 0; round < 2; ++round) {
    h.write(reg::ST_SYNC, 4);
    h.write(reg::ST_LOOP + 12, 0x5A5A5A5A);
    for (int channel : {1, 2, 50}) {
      Image image = aligned(ca_image(19, sat, 0), sat, block_ahead(h, 20));
      image.interval = interval_word(2, h.model.units.sync ? ALIGN_BIT : ALIGN_CODE, 0);
      image.sync = 4;
      image.loop[3] = 0x5A5A5A5A;
      start_channel(h, channel, image);
    }
    h.run(static_cast<uint64_t>(h.between(6, 12)) * kFastEpoch * kSampleCycles);
    h.wait_until([&] { return h.mem.outstanding() >= 1; }, 200000, "a burst in flight");

    h.assert_reset();
    h.run(5);
    h.release_reset();

    const uint64_t first = h.cycle();
    auto sync = std::make_shared<AxilTxn>();
    sync->addr = reg::ST_SYNC;
    auto loop = std::make_shared<AxilTxn>();
    loop->addr = reg::CH_LOOP + 4 * 50;
    auto mask = std::make_shared<AxilTxn>();
    mask->write = true;
    mask->addr = reg::ST_MASK;
    mask->data = MASK_SYNC;
    h.submit(sync);
    h.submit(loop);
    h.submit(mask);
    h.wait_until([&] { return sync->done && loop->done && mask->done; }, 4000, "accesses after reset");
    h.check(sync->accept_cycle > static_cast<int64_t>(first) && mask->accept_cycle > static_cast<int64_t>(first),
            "an access was accepted in the first cycle after reset");
    h.check(sync->resp == RESP_OKAY && sync->rdata == 0, "ST_SYNC after reset: resp %d data 0x%08x", sync->resp,
            sync->rdata);
    h.check(h.read(reg::ST_LOOP + 12) == 0, "ST_LOOP[3] not cleared by reset");

    h.dump.configure(kDumpBase, 10);
    h.meas.configure(kMeasBase, 9);
    h.dump.enable();
    h.meas.enable();
    h.set_input(true);
    h.source = signal.source();
  }
  h.run(20 * kFastEpoch * kSampleCycles / 2);
  finish(h);
}

}  // namespace csl_tb
