// All 96 channels on mixed codes and signals over a few milliseconds
#include "csl_test_util.h"

namespace csl_tb {

CSL_TEST(mixed_96, 2600000) {
  BenchSetup setup;
  setup.dump_log2 = 12;
  setup.meas_log2 = 9;
  bring_up(h, setup);
  h.mem.policy.aw_stall = 0.2;
  h.mem.policy.w_stall = 0.2;
  h.mem.policy.b_min = 10;
  h.mem.policy.b_max = 3000;

  // Six C/A satellites and one BOC(1,1) memory-code satellite
  LibrarySource library(h.options.seed ^ 0x96);
  auto &generator = library.generator;
  generator.sigma = 1.0;
  generator.scale = 2.0;
  generator.mid_rise = true;
  std::vector<csl::siggen::Satellite> sats;
  for (int prn = 1; prn <= 6; ++prn) {
    csl::siggen::Satellite sat;
    const auto code = csl::codes::gps_ca(prn);
    sat.data_chips = csl::codes::chip_sequence(code, true, 1023);
    sat.code_phase = 97.3 * prn;
    sat.code_rate = 1.023e6 * (1.0 + (prn - 3) * 1e-6);
    sat.doppler = -3000.0 + 1100.0 * prn;
    sat.carrier_phase = 0.1 * prn;
    sat.data_bits = {0, 1, 1, 0, 1, 0, 0, 1};
    sat.chips_per_bit = 20 * 1023;
    sat.bit_offset = 211.0 * prn;
    sat.cn0_dbhz = 50.0;
    generator.add(sat);
    sats.push_back(sat);
  }
  const auto boc = csl::codes::boc_memory(h.options.seed, 4092, 1, true, 0x100);
  {
    csl::siggen::Satellite sat;
    sat.pilot_chips = csl::codes::chip_sequence(boc, false, 4092);
    sat.data_chips = csl::codes::chip_sequence(boc, true, 4092);
    sat.pilot_weight = 0.5;
    sat.data_weight = 0.5;
    sat.pilot_phase = 0.25;
    sat.boc_log2 = 1;
    sat.code_phase = 4000.0;
    sat.doppler = 800.0;
    sat.cn0_dbhz = 50.0;
    generator.add(sat);
    sats.push_back(sat);
  }
  h.source = library.source();
  load_code_memory(h, boc);
  const auto boc_pilot = csl::codes::boc_memory(h.options.seed + 1, 4092, 1, false, 0x400);
  load_code_memory(h, boc_pilot);

  const auto l5 = csl::codes::gps_l5(csl::codes::l5_xb_state(100), csl::codes::l5_xb_state(5000));
  const auto l2c = csl::codes::gps_l2c(0x0ABCDEF, 0x1234567);

  // Periodic strobe, one per millisecond
  h.write(reg::STB_CMP_LO, static_cast<uint32_t>(h.samples() + 30000));
  h.write(reg::STB_CMP_HI, 0);
  h.write(reg::STB_PERIOD, 38400);
  h.write(reg::STB_CTRL, CMP_ARM | CMP_PERIODIC);

  for (int channel = 0; channel < kChannels; ++channel) {
    const uint64_t start = block_ahead(h, 12);
    Image image;
    if (channel < 48) {
      // C/A: the first 42 on the six satellites, a quarter of them in 1-bit mode
      const int prn = 1 + channel % 6;
      image = aligned_to(image_from(csl::codes::gps_ca(prn)), generator, sats[prn - 1], start);
      if (channel >= 42) image.carr_freq += freq_word(250.0 * (channel - 41));
      if (channel % 4 == 3) image.interval |= 1u << 16;
      image.corr = static_cast<uint32_t>(1 + channel % 16) | (static_cast<uint32_t>(1 + (channel * 7) % 16) << 8);
    } else if (channel < 64) {
      // L5 I5/Q5 with NH10 and NH20
      image = image_from(l5);
      image.code_rate = rate_word(10.23e6);
      image.carr_freq = freq_word(-1000.0 + 100.0 * (channel - 48));
      set_position(image, (static_cast<uint64_t>(channel - 48) * 601ull % image.code_len) << 32);
      image.start_block = start;
      if (channel % 2) image.interval |= 1u << 16;
    } else if (channel < 80) {
      // L2C: CM and CL multiplexed; 20 ms epochs, so start near the end of one
      image = image_from(l2c);
      image.code_rate = rate_word(1.023e6);
      image.carr_freq = freq_word(500.0 * (channel - 72));
      set_position(image, static_cast<uint64_t>(image.code_len - 40 * static_cast<uint32_t>(channel - 63)) << 32);
      image.start_block = start;
    } else {
      // BOC(1,1) memory codes, pilot and data from memory or pilot only
      const bool both = channel < 88;
      image = both ? aligned_to(image_from(boc), generator, sats[6], start) : image_from(boc_pilot);
      if (!both) {
        image.code_rate = rate_word(1.023e6);
        set_position(image, (static_cast<uint64_t>(channel) * 37ull % image.code_len) << 32);
        image.start_block = start;
      }
      image.interval = (image.interval & ~0x1Fu) | 1u;
    }
    start_channel(h, channel, image);
  }

  h.run(2 * 384000);
  h.write(reg::STB_CTRL, 0);
  finish(h);

  h.check(h.dump.drop_count == 0, "%u dumps dropped below the lossless bound", h.dump.drop_count);
  h.check(h.meas.records >= 96, "only %llu measurement records", static_cast<unsigned long long>(h.meas.records));
  // Channels on a satellite with VE and VL a quarter chip or more away
  int tracked = 0;
  int judged = 0;
  for (const auto &record : h.dump.seen) {
    const int channel = record.bytes[1] & 0x7F;
    if (channel >= 42 || 1 + (channel * 7) % 16 < 8) continue;
    ++judged;
    const double prompt = dump_power(record, 2);
    if (prompt > 1.3 * dump_power(record, 0) && prompt > 1.3 * dump_power(record, 4)) ++tracked;
  }
  h.check(tracked * 4 >= judged * 3, "only %d of %d C/A dumps show the satellite in the prompt sums", tracked, judged);
}

}  // namespace csl_tb
