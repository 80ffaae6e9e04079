// Random commands, strobes, ring changes and bus behaviour, all checked against the model
#include "csl_test_util.h"

namespace csl_tb {
namespace {

constexpr uint32_t kFastRate = 0x60000000;

// Highest code rate that keeps `epochs` epochs of a code at 2,176 samples or
// more, the dump rate check's bound
uint32_t legal_rate(uint32_t code_len, uint32_t epochs) {
  const uint64_t rate = (static_cast<uint64_t>(code_len) * epochs << 32) / 2176;
  return static_cast<uint32_t>(std::min<uint64_t>(rate, kFastRate));
}

// Rates run up to a sixteenth past the dump rate bound, so a few starts are
// refused with TOO_FAST
Image random_image(Harness &h, const Composite &signal) {
  Image image;
  const int kind = h.between(0, 5);
  const uint32_t epochs = static_cast<uint32_t>(h.between(1, 6));
  const uint64_t start = h.current_block() + static_cast<uint64_t>(h.between(-3, 60));
  if (kind <= 1) {
    image = aligned(ca_image(1 + h.between(0, 2), signal.parts[static_cast<size_t>(h.between(0, 2))], 0),
                    signal.parts[static_cast<size_t>(h.between(0, 2))], start);
  } else {
    const uint32_t len = static_cast<uint32_t>(h.between(16, 700));
    const uint32_t bound = legal_rate(len, epochs);
    const uint32_t rate = static_cast<uint32_t>(
        h.between(static_cast<int>(bound / 8), static_cast<int>(std::min<uint64_t>(bound + bound / 16, kFastRate))));
    image = short_code_image(len, rate, start,
                             (static_cast<uint64_t>(h.random32()) << 20) % (static_cast<uint64_t>(len) << 32));
    image.carr_freq = h.random32() >> 6;
    image.carr_phase = h.random32();
    if (kind == 3) {
      // Multiplexed like L2C; each LFSR feeds only its own stream (see mux_foreign_mask)
      image.gen_ctrl = (1u << 2) | (static_cast<uint32_t>(h.between(0, 4)) << 4);
      image.lfsr_mask_data[0] = 0;
      image.lfsr_mask_data[1] = 1;
      image.lfsr_taps[1] = 0x204;
      image.lfsr_init[1] = 0x3FF & h.random32();
      image.lfsr_mode[1] = 10 | (1u << 8);
    }
    if (kind == 4) {
      image.gen_ctrl = 1u | (h.between(0, 1) ? 2u : 0u) | (static_cast<uint32_t>(h.between(0, 2)) << 4);
      image.mem_base = (h.random32() & 0x0FFF0FFF);
    }
    if (kind == 5) {
      const uint32_t pilot_len = static_cast<uint32_t>(h.between(0, 128));
      const uint32_t data_len = static_cast<uint32_t>(h.between(1, 128));
      image.sec_ctrl = pilot_len | ((pilot_len ? h.random32() % pilot_len : 0) << 8) | (data_len << 16) |
                       ((h.random32() % data_len) << 24);
      for (int w = 0; w < 4; ++w) {
        image.sec_pilot[w] = h.random32();
        image.sec_data[w] = h.random32();
      }
    }
  }
  image.interval = epochs | (static_cast<uint32_t>(h.between(0, 2)) << 12) |
                   (h.between(0, 3) == 0 ? 1u << 16 : 0u);
  image.corr = static_cast<uint32_t>(h.between(1, 16)) | (static_cast<uint32_t>(h.between(1, 16)) << 8);

  // Now and then an illegal field or a rate of 0
  switch (h.between(0, 24)) {
    case 0: image.code_rate = kFastRate + 1; break;
    case 1: image.interval = 0; break;
    case 2: image.corr = 0x1100; break;
    case 3: image.code_chip = image.code_len; break;
    case 4: image.code_rate = 0; break;
    case 5: image.interval |= 3u << 12; break;
    default: break;
  }
  return image;
}

}  // namespace

CSL_TEST(random_soak, 2000000) {
  BenchSetup setup;
  setup.dump_log2 = 8;
  setup.meas_log2 = 8;
  bring_up(h, setup);
  h.mem.policy.aw_stall = 0.2;
  h.mem.policy.w_stall = 0.2;
  h.mem.policy.b_min = 1;
  h.mem.policy.b_max = 2000;

  Composite signal(h.options.seed, 2.0);
  for (int n = 0; n < 3; ++n) {
    Component sat;
    sat.chips = ca_chips(1 + n);
    sat.code_rate = kFastRate;
    sat.code_pos0 = (h.rng() % 1023) << 32;
    sat.carr_freq = freq_word(-2000.0 + 1500.0 * n);
    sat.carr_phase0 = h.random32();
    sat.amplitude = 1.5;
    signal.add(sat);
  }
  h.source = signal.source();
  // Every word, as nothing is known of the code memory after reset
  for (int word = 0; word < reg::CODE_MEM_WORDS; ++word) {
    h.write(static_cast<uint16_t>(reg::CODE_MEM + 4 * word), h.random32());
  }

  std::vector<bool> started(kChannels, false);
  const uint64_t end = h.cycle() + 420000;
  while (h.cycle() < end) {
    const int channel = h.between(0, kChannels - 1);
    const int action = h.between(0, 99);
    if (action < 25) {
      clear_of_slot(h, channel);
      const Image image = random_image(h, signal);
      h.stage(image);
      clear_of_slot(h, channel);
      if (h.command(channel, OP_START) == RESULT_ACCEPTED) {
        started[static_cast<size_t>(channel)] = true;
        h.note("start %d: len %u rate 0x%08x gen 0x%x mem 0x%08x sec 0x%08x interval 0x%x corr 0x%x block %llu",
               channel, image.code_len, image.code_rate, image.gen_ctrl, image.mem_base, image.sec_ctrl,
               image.interval, image.corr, static_cast<unsigned long long>(image.start_block));
      }
    } else if (action < 35) {
      clear_of_slot(h, channel);
      h.command(channel, OP_STOP);
    } else if (action < 42) {
      clear_of_slot(h, channel);
      h.command(channel, OP_ABORT);
    } else if (action < 55) {
      h.write(reg::ST_CARR_FREQ, h.random32() >> 6);
      h.write(reg::ST_CODE_RATE, static_cast<uint32_t>(h.between(0, kFastRate)));
      h.write(reg::ST_CORR, static_cast<uint32_t>(h.between(1, 16)) | (static_cast<uint32_t>(h.between(1, 16)) << 8));
      h.write(reg::ST_INTERVAL, static_cast<uint32_t>(h.between(1, 21)) | (static_cast<uint32_t>(h.between(0, 2)) << 12) |
                                    (h.random32() & (1u << 16)));
      // An empty mask has its own test (commit_empty_mask)
      const uint32_t mask = 1 + h.random32() % 0x1F;
      h.write(reg::ST_MASK, mask);
      clear_of_slot(h, channel);
      if (h.command(channel, OP_COMMIT) == RESULT_ACCEPTED) h.note("commit %d mask 0x%x", channel, mask);
    } else if (action < 60) {
      const uint64_t ahead = static_cast<uint64_t>(h.between(20, 3000));
      h.write(reg::STB_CMP_LO, static_cast<uint32_t>(h.samples() + ahead));
      h.write(reg::STB_CMP_HI, 0);
      h.write(reg::STB_PERIOD, static_cast<uint32_t>(h.between(2000, 9000)));
      h.write(reg::STB_CTRL, CMP_ARM | (h.between(0, 3) == 0 ? CMP_PERIODIC : 0u));
    } else if (action < 75) {
      clear_of_slot(h, channel);
      h.read(static_cast<uint16_t>(reg::CH_STATUS + 4 * channel));
      h.read(reg::CMD);
      h.read(reg::ERR_STATUS);
      h.read(reg::REFUSE_COUNT);
      h.read(reg::STB_COUNT);
    } else if (action < 77) {
      h.write(reg::ERR_STATUS, h.random32());
      h.write(reg::IRQ_STATUS, h.random32());
    } else if (action < 78) {
      // A dump burst answered SLVERR, the ring restarted a while later
      h.mem.inject(0, h.mem.ring_bursts(0) + 2, h.between(0, 1) ? BusResp::SlvErr : BusResp::DecErr);
      h.run(static_cast<uint64_t>(h.between(2000, 20000)));
      h.write(reg::DUMP_RING + reg::RING_CTRL, RING_ENABLE);
      h.note("dump ring restarted with %d bursts outstanding, CTRL 0x%x", h.mem.outstanding(),
             h.read(reg::DUMP_RING + reg::RING_CTRL));
    } else if (action < 79) {
      // Bus frozen past the lossless bound
      h.mem.policy.hold_from = h.cycle();
      h.mem.policy.hold_until = h.cycle() + static_cast<uint64_t>(h.between(10000, 80000));
    } else if (action < 80 && started[static_cast<size_t>(channel)]) {
      // Context snapshot with the input paused, of a channel whose context was written (see ctx_unstarted)
      h.set_input(false);
      h.run(400);
      h.write(reg::CTX_SEL, static_cast<uint32_t>(channel));
      h.note("snapshot of channel %d", channel);
      for (uint16_t addr = reg::CTX_CARR_PHASE; addr <= reg::CTX_EPOCH; addr = static_cast<uint16_t>(addr + 4)) {
        h.read(addr);
      }
      h.set_input(true);
    } else {
      h.run(static_cast<uint64_t>(h.between(100, 6000)));
    }
  }
  h.write(reg::STB_CTRL, 0);
  finish(h);
}

// Snapshot of channels never started since reset, whose context RAM holds
// whatever it held before
CSL_TEST(ctx_unstarted, 200000) {
  bring_up(h);
  h.run(4000);

  // Refused starts must leave the context as it was
  // 300 chips at 0.25 chip per sample need two epochs for the dump rate check
  Image late = short_code_image(300, 0x40000000, h.current_block() - 2, 0x1000000000ull);
  late.interval = 2;
  late.carr_phase = 0x12345678;
  late.carr_freq = 0x00ABCDEF;
  start_channel(h, 5, late, RESULT_LATE);
  Image bad = late;
  bad.start_block = h.current_block() + 50;
  bad.code_rate = 0x60000001;
  start_channel(h, 6, bad, RESULT_BAD_FIELD);
  Image busy = bad;
  busy.code_rate = 0x40000000;
  start_channel(h, 7, busy);
  busy.carr_phase = 0x0F0F0F0F;
  start_channel(h, 7, busy, RESULT_BUSY);

  h.set_input(false);
  h.run(400);
  for (int channel : {0, 5, 6, 7, 95}) {
    h.write(reg::CTX_SEL, static_cast<uint32_t>(channel));
    for (uint16_t addr = reg::CTX_CARR_PHASE; addr <= reg::CTX_EPOCH; addr = static_cast<uint16_t>(addr + 4)) {
      h.read(addr);
    }
  }
}

// A commit that names no field
CSL_TEST(commit_empty_mask, 400000) {
  bring_up(h);
  Image image = short_code_image(300, 0x40000000, block_ahead(h, 20), 0x1000000000ull);
  image.interval = 2;
  start_channel(h, 12, image);
  wait_state(h, 12, STATE_RUNNING, 100000);
  h.run(20000);
  h.write(reg::ST_MASK, 0);
  h.check(h.command(12, OP_COMMIT) == RESULT_ACCEPTED, "empty commit refused");
  h.run(3000);
  channel_status(h, 12);
  h.run(40000);
  channel_status(h, 12);
  finish(h);
}

// A multiplexed code where LFSR 0 also has a data mask
CSL_TEST(mux_foreign_mask, 400000) {
  bring_up(h);
  Image image = short_code_image(197, 0x1E00046C, block_ahead(h, 20), 0x2A00000000ull);
  image.gen_ctrl = 1u << 2;
  image.lfsr_mask_data[1] = 1;
  image.lfsr_taps[1] = 0x204;
  image.lfsr_init[1] = 0x2B5;
  image.lfsr_mode[1] = 10 | (1u << 8);
  image.interval = 3;

  // LFSR 0 keeps its data mask: each LFSR may feed only its own stream
  start_channel(h, 77, image, RESULT_BAD_FIELD);
  h.check(h.command(77, OP_ABORT) == RESULT_STOPPED, "channel 77 is not stopped after the refusal");
  image.lfsr_mask_data[0] = 0;
  image.start_block = block_ahead(h, 20);
  start_channel(h, 77, image);
  h.run(150000);
  finish(h);
  h.check(h.dump.records >= 2, "only %llu dumps", static_cast<unsigned long long>(h.dump.records));
}

}  // namespace csl_tb
