// Register reset values, access types, SLVERR cases and the TIME latch
#include <algorithm>
#include <vector>

#include "csl_tb.h"
#include "csl_tb_regs.h"

namespace csl_tb {
namespace {

enum Access { RO, RW, W1C, WO, CMDREG };

struct RegInfo {
  uint16_t addr;
  const char *name;
  Access access;
  uint32_t reset;
  bool plain;
};

std::vector<RegInfo> register_table(const csl::Units &units) {
  std::vector<RegInfo> t = {
      {reg::ID, "ID", RO, 0x43534C42, true},
      {reg::VERSION, "VERSION", RO, units.shape ? 0x00010100u : 0x00010000u, true},
      {reg::CONFIG, "CONFIG", RO, units.shape ? 0x00008660u : 0x00000660u, true},
      {reg::CONTROL, "CONTROL", RW, 0, false},
      {reg::TIME_LO, "TIME_LO", RO, 0, false},
      {reg::TIME_HI, "TIME_HI", RO, 0, false},
      {reg::IRQ_STATUS, "IRQ_STATUS", W1C, 0, false},
      {reg::IRQ_ENABLE, "IRQ_ENABLE", RW, 0, true},
      {reg::ERR_STATUS, "ERR_STATUS", W1C, 0, false},
      {reg::REFUSE_COUNT, "REFUSE_COUNT", RO, 0, false},
      {reg::QUEUE_DROP_COUNT, "QUEUE_DROP_COUNT", RO, 0, false},
      {reg::QUEUE_DROP_CHAN, "QUEUE_DROP_CHAN", RO, 0, false},
      {reg::PPS_CMP_LO, "PPS_CMP_LO", RW, 0, true},
      {reg::PPS_CMP_HI, "PPS_CMP_HI", RW, 0, true},
      {reg::PPS_PERIOD, "PPS_PERIOD", RW, 38400000, true},
      {reg::PPS_CTRL, "PPS_CTRL", RW, 0, false},
      {reg::PPS_WIDTH, "PPS_WIDTH", RW, 38400, true},
      {reg::STB_CMP_LO, "STB_CMP_LO", RW, 0, true},
      {reg::STB_CMP_HI, "STB_CMP_HI", RW, 0, true},
      {reg::STB_PERIOD, "STB_PERIOD", RW, 38400, true},
      {reg::STB_CTRL, "STB_CTRL", RW, 0, false},
      {reg::STB_COUNT, "STB_COUNT", RO, 0, true},
      {reg::STB_LAST_LO, "STB_LAST_LO", RO, 0, true},
      {reg::STB_LAST_HI, "STB_LAST_HI", RO, 0, true},
      {reg::IC_CTRL, "IC_CTRL", RW, 0x00000A02, true},
      {reg::IC_THRESH, "IC_THRESH", RW, 0x000000C0, true},
      {reg::IC_TARGET, "IC_TARGET", RW, 0x000002A4, true},
      {reg::IC_STEP, "IC_STEP", RW, 0x00000004, true},
      {reg::IC_OCC, "IC_OCC", RO, 0, true},
      {reg::IC_DC_I, "IC_DC_I", RO, 0, true},
      {reg::IC_DC_Q, "IC_DC_Q", RO, 0, true},
      {reg::IC_PROTO_ERR, "IC_PROTO_ERR", RO, 0, true},
      {reg::ST_CARR_PHASE, "ST_CARR_PHASE", RW, 0, true},
      {reg::ST_CARR_FREQ, "ST_CARR_FREQ", RW, 0, true},
      {reg::ST_CODE_RATE, "ST_CODE_RATE", RW, 0, true},
      {reg::ST_CODE_FRAC, "ST_CODE_FRAC", RW, 0, true},
      {reg::ST_CODE_CHIP, "ST_CODE_CHIP", RW, 0, true},
      {reg::ST_CODE_LEN, "ST_CODE_LEN", RW, 0, true},
      {reg::ST_START_LO, "ST_START_LO", RW, 0, true},
      {reg::ST_START_HI, "ST_START_HI", RW, 0, true},
      {reg::ST_GEN_CTRL, "ST_GEN_CTRL", RW, 0, true},
      {reg::ST_MEM_BASE, "ST_MEM_BASE", RW, 0, true},
      {reg::ST_SEC_CTRL, "ST_SEC_CTRL", RW, 0, true},
      {reg::ST_CORR, "ST_CORR", RW, 0x00000808, true},
      {reg::ST_INTERVAL, "ST_INTERVAL", RW, 0x00000001, true},
      {reg::ST_MASK, "ST_MASK", RW, 0, true},
      {reg::CMD, "CMD", CMDREG, 0, false},
      {reg::CTX_SEL, "CTX_SEL", WO, 0, false},
      {reg::CTX_CARR_PHASE, "CTX_CARR_PHASE", RO, 0, true},
      {reg::CTX_CARR_FREQ, "CTX_CARR_FREQ", RO, 0, true},
      {reg::CTX_CYCLES_LO, "CTX_CYCLES_LO", RO, 0, true},
      {reg::CTX_CYCLES_HI, "CTX_CYCLES_HI", RO, 0, true},
      {reg::CTX_CODE_FRAC, "CTX_CODE_FRAC", RO, 0, true},
      {reg::CTX_CODE_CHIP, "CTX_CODE_CHIP", RO, 0, true},
      {reg::CTX_CODE_RATE, "CTX_CODE_RATE", RO, 0, true},
      {reg::CTX_EPOCH, "CTX_EPOCH", RO, 0, true},
  };
  for (int b = 0; b < 16; ++b) {
    t.push_back({static_cast<uint16_t>(reg::IC_HIST_I + 4 * b), "IC_HIST_I", RO, 0, true});
    t.push_back({static_cast<uint16_t>(reg::IC_HIST_Q + 4 * b), "IC_HIST_Q", RO, 0, true});
  }
  for (int g = 0; g < 2; ++g) {
    const uint16_t s = static_cast<uint16_t>(g * reg::ST_LFSR_STRIDE);
    t.push_back({static_cast<uint16_t>(reg::ST_LFSR_TAPS + s), "ST_LFSR_TAPS", RW, 0, true});
    t.push_back({static_cast<uint16_t>(reg::ST_LFSR_INIT + s), "ST_LFSR_INIT", RW, 0, true});
    t.push_back({static_cast<uint16_t>(reg::ST_LFSR_MASK_P + s), "ST_LFSR_MASK_P", RW, 0, true});
    t.push_back({static_cast<uint16_t>(reg::ST_LFSR_MASK_D + s), "ST_LFSR_MASK_D", RW, 0, true});
    t.push_back({static_cast<uint16_t>(reg::ST_LFSR_SHORT + s), "ST_LFSR_SHORT", RW, 0, true});
    t.push_back({static_cast<uint16_t>(reg::ST_LFSR_MODE + s), "ST_LFSR_MODE", RW, 0, true});
  }
  for (int w = 0; w < 4; ++w) {
    t.push_back({static_cast<uint16_t>(reg::ST_SEC_PILOT + 4 * w), "ST_SEC_PILOT", RW, 0, true});
    t.push_back({static_cast<uint16_t>(reg::ST_SEC_DATA + 4 * w), "ST_SEC_DATA", RW, 0, true});
  }
  for (int c = 0; c < kChannels; ++c) {
    t.push_back({static_cast<uint16_t>(reg::CH_STATUS + 4 * c), "CH_STATUS", RO, 0, true});
  }
  if (units.plumbing) {
    for (int w = 0; w < 8; ++w) {
      t.push_back({static_cast<uint16_t>(reg::ST_LOOP + 4 * w), "ST_LOOP", RW, 0, true});
    }
    t.push_back({reg::ST_SYNC, "ST_SYNC", RW, 0, true});
    if (units.shape) t.push_back({reg::ST_SHAPE, "ST_SHAPE", RW, 0, true});
    for (int c = 0; c < kChannels; ++c) {
      t.push_back({static_cast<uint16_t>(reg::CH_LOOP + 4 * c), "CH_LOOP", RO, 0, true});
    }
  }
  if (units.conditioning) {
    t.push_back({reg::IC_NOTCH1_CTRL, "IC_NOTCH1_CTRL", RW, 0x00000840, true});
    t.push_back({reg::IC_NOTCH1_EST, "IC_NOTCH1_EST", RO, 0, true});
    t.push_back({reg::IC_NOTCH2_CTRL, "IC_NOTCH2_CTRL", RW, 0x00000840, true});
    t.push_back({reg::IC_NOTCH2_EST, "IC_NOTCH2_EST", RO, 0, true});
    t.push_back({reg::IC_BLANK_CTRL, "IC_BLANK_CTRL", RW, 0, true});
    t.push_back({reg::IC_BLANK_THRESH, "IC_BLANK_THRESH", RW, 0x00007FFF, true});
    t.push_back({reg::IC_BLANK_COUNT, "IC_BLANK_COUNT", RO, 0, true});
  }
  if (units.sync) {
    t.push_back({reg::SYNC_BIT, "SYNC_BIT", RW, 0x00000A10, true});
    t.push_back({reg::SYNC_SEC, "SYNC_SEC", RW, 0x00000301, true});
    t.push_back({reg::SYNC_TIMEOUT, "SYNC_TIMEOUT", RW, 0x000007D0, true});
    t.push_back({reg::SYNC_COUNT, "SYNC_COUNT", RO, 0, true});
  }
  for (uint16_t ring : {reg::DUMP_RING, reg::MEAS_RING}) {
    t.push_back({static_cast<uint16_t>(ring + reg::RING_BASE_LO), "BASE_LO", RW, 0, true});
    t.push_back({static_cast<uint16_t>(ring + reg::RING_BASE_HI), "BASE_HI", RW, 0, true});
    t.push_back({static_cast<uint16_t>(ring + reg::RING_SIZE_LOG2), "SIZE_LOG2", RW, 6, true});
    t.push_back({static_cast<uint16_t>(ring + reg::RING_CTRL), "CTRL", RW, 0, false});
    t.push_back({static_cast<uint16_t>(ring + reg::RING_RD_PTR), "RD_PTR", RW, 0, true});
    t.push_back({static_cast<uint16_t>(ring + reg::RING_WR_PTR), "WR_PTR", RO, 0, true});
    t.push_back({static_cast<uint16_t>(ring + reg::RING_DROP_COUNT), "DROP_COUNT", RO, 0, true});
    t.push_back({static_cast<uint16_t>(ring + reg::RING_ERR_ADDR_LO), "ERR_ADDR_LO", RO, 0, true});
    t.push_back({static_cast<uint16_t>(ring + reg::RING_ERR_ADDR_HI), "ERR_ADDR_HI", RO, 0, true});
    t.push_back({static_cast<uint16_t>(ring + reg::RING_WATERMARK), "WATERMARK", RW, 0, true});
    t.push_back({static_cast<uint16_t>(ring + reg::RING_TIMEOUT), "TIMEOUT", RW, 0, true});
    t.push_back({static_cast<uint16_t>(ring + reg::RING_SEQ), "SEQ", RO, 0, true});
  }
  return t;
}

// Addresses that no register uses, reserved ranges included
const uint16_t kUnlisted[] = {0x0002, 0x0018, 0x001C, 0x0038, 0x003C, 0x0054, 0x005C, 0x007C, 0x00FC,
                              0x0120, 0x012C, 0x013C, 0x01C0, 0x01FC, 0x0228, 0x022C, 0x0248, 0x026C, 0x0274,
                              0x02AC, 0x02B4, 0x02C0, 0x02FC, 0x0300, 0x0580, 0x05FC, 0x0624, 0x06FC,
                              0x0730, 0x073C, 0x0770, 0x0780, 0x0800, 0x08FC, 0x0900, 0x1000, 0x3FFC,
                              0x8000, 0xC000, 0xFFFC};

void settle_after_reset(Harness &h) {
  h.reset(8);
  h.run(4);
}

}  // namespace

CSL_TEST(reg_reset_values, 400000) {
  settle_after_reset(h);
  for (const RegInfo &r : register_table(h.model.units)) {
    int resp = -1;
    const uint32_t value = h.read(r.addr, &resp);
    h.check(resp == RESP_OKAY, "%s (0x%04x) read answered %d", r.name, r.addr, resp);
    h.check(value == r.reset, "%s (0x%04x) resets to 0x%08x, spec 0x%08x", r.name, r.addr, value, r.reset);
  }
  h.check(h.read(reg::CMD) == 0, "CMD reads non-zero after reset");
}

CSL_TEST(reg_access, 600000) {
  settle_after_reset(h);
  const auto table = register_table(h.model.units);

  // Plain read-write registers take three patterns each
  for (const RegInfo &r : table) {
    if (r.access != RW || !r.plain) continue;
    for (uint32_t pattern : {0xFFFFFFFFu, 0x00000000u, h.random32()}) {
      h.check(h.write(r.addr, pattern) == RESP_OKAY, "%s write refused", r.name);
      h.read(r.addr);
    }
  }

  // Read-only registers refuse writes and keep their value
  for (const RegInfo &r : table) {
    if (r.access != RO) continue;
    auto txn = std::make_shared<AxilTxn>();
    txn->write = true;
    txn->addr = r.addr;
    txn->data = 0xA5A5A5A5;
    txn->expect_resp = RESP_SLVERR;
    h.access(txn);
    if (r.plain) h.read(r.addr);
  }

  // Write-only CTX_SEL reads 0, write-one-to-clear registers clear
  h.check(h.read(reg::CTX_SEL) == 0, "CTX_SEL reads non-zero");
  for (const RegInfo &r : table) {
    if (r.access != W1C) continue;
    h.write(r.addr, 0xFFFFFFFF);
    h.check(h.read(r.addr) == 0, "%s not clear after writing ones", r.name);
  }

  // Byte strobes other than all four
  h.write(reg::IRQ_ENABLE, 0);
  for (uint8_t strb : {0x0, 0x1, 0x7, 0x8, 0xE}) {
    auto txn = std::make_shared<AxilTxn>();
    txn->write = true;
    txn->addr = reg::IRQ_ENABLE;
    txn->data = 0xFFFFFFFF;
    txn->strb = strb;
    txn->expect_resp = RESP_SLVERR;
    h.access(txn);
    h.check((h.read(reg::IRQ_ENABLE) & 0x11F) == 0, "IRQ_ENABLE changed by a write with wstrb 0x%x", strb);
  }

  // Unlisted and reserved addresses, and the windows of units not built
  for (uint16_t addr : kUnlisted) {
    const csl::Units &units = h.model.units;
    if (units.plumbing && addr == reg::ST_LOOP) continue;
    if (units.sync && addr == reg::SYNC_BIT) continue;
    if (units.acquisition && addr >= 0x0800 && addr <= 0x08FC) continue;
    if (units.conditioning && addr >= 0x0120 && addr < 0x013C) continue;
    int resp = -1;
    const uint32_t value = h.read(addr, &resp);
    h.check(resp == RESP_SLVERR && value == 0, "read 0x%04x: resp %d data 0x%08x, spec SLVERR and 0", addr, resp,
            value);
    auto txn = std::make_shared<AxilTxn>();
    txn->write = true;
    txn->addr = addr;
    txn->data = h.random32();
    txn->expect_resp = RESP_SLVERR;
    h.access(txn);
  }

  // CTX_SEL above channel 95
  for (uint32_t channel : {96u, 100u, 127u}) {
    auto txn = std::make_shared<AxilTxn>();
    txn->write = true;
    txn->addr = reg::CTX_SEL;
    txn->data = channel;
    txn->expect_resp = RESP_SLVERR;
    h.access(txn);
  }
  h.check(h.write(reg::CTX_SEL, 5) == RESP_OKAY, "CTX_SEL 5 refused");

  // Ring geometry is locked while the ring is enabled
  h.write(reg::DUMP_RING + reg::RING_BASE_LO, 0x10000000);
  h.write(reg::DUMP_RING + reg::RING_SIZE_LOG2, 6);
  h.mem.set_window(0, 0x10000000, 64 << 6);
  h.write(reg::DUMP_RING + reg::RING_CTRL, RING_ENABLE);
  for (uint16_t off : {reg::RING_BASE_LO, reg::RING_BASE_HI, reg::RING_SIZE_LOG2}) {
    auto txn = std::make_shared<AxilTxn>();
    txn->write = true;
    txn->addr = static_cast<uint16_t>(reg::DUMP_RING + off);
    txn->data = 0x20000000;
    txn->expect_resp = RESP_SLVERR;
    h.access(txn);
  }
  h.check(h.read(reg::DUMP_RING + reg::RING_BASE_LO) == 0x10000000, "dump BASE_LO changed while enabled");
  h.write(reg::DUMP_RING + reg::RING_CTRL, 0);
  h.wait_until([&] { return (h.read(reg::DUMP_RING + reg::RING_CTRL) & RING_BUSY) == 0; }, 20000, "quiesce");
  h.check(h.write(reg::DUMP_RING + reg::RING_BASE_LO, 0x20000000) == RESP_OKAY, "BASE_LO refused while disabled");

  // SIZE_LOG2 outside 6 to 16 is taken as the nearest limit
  for (uint32_t size : {0u, 5u, 17u, 31u, 12u}) {
    h.write(reg::MEAS_RING + reg::RING_SIZE_LOG2, size);
    h.read(reg::MEAS_RING + reg::RING_SIZE_LOG2);
  }

  // Commands to channels that do not exist
  const uint32_t refused_before = h.read(reg::REFUSE_COUNT);
  for (int channel : {96, 101, 127}) {
    for (int op : {OP_COMMIT, OP_START, OP_STOP, OP_ABORT}) {
      const int result = h.command(channel, op);
      h.check(result == RESULT_BAD_CHANNEL, "op %d on channel %d gave result %d, spec BAD_CHANNEL", op, channel,
              result);
      h.check(((h.read(reg::CMD) >> 8) & 0x7F) == static_cast<uint32_t>(channel), "CMD channel field");
    }
  }
  h.check(h.read(reg::REFUSE_COUNT) - refused_before == 12, "REFUSE_COUNT did not count 12 refusals");
  h.check((h.read(reg::ERR_STATUS) & ERR_CMD_REFUSED) != 0, "CMD_REFUSED not set");
  h.check((h.read(reg::IRQ_STATUS) & IRQ_ERROR) != 0, "IRQ_STATUS.ERROR not set with ERR_STATUS non-zero");
  h.write(reg::IRQ_ENABLE, IRQ_ERROR);
  h.run(4);
  h.check(h.dut_irq(), "irq low with ERROR enabled and set");
  h.write(reg::ERR_STATUS, 0xFFFFFFFF);
  h.check(h.read(reg::ERR_STATUS) == 0, "ERR_STATUS not cleared");
  h.run(4);
  h.check(!h.dut_irq(), "irq high with nothing set");

  // Commands to real channels that are stopped
  for (int op : {OP_COMMIT, OP_STOP, OP_ABORT}) {
    const int result = h.command(7, op);
    h.check(result == (op == OP_ABORT ? RESULT_STOPPED : RESULT_NOT_RUNNING), "op %d on a stopped channel: %d", op,
            result);
  }

  // Code memory words
  std::vector<std::pair<uint16_t, uint32_t>> words;
  for (int n = 0; n < 24; ++n) {
    const int word = n < 2 ? n * (reg::CODE_MEM_WORDS - 1) : h.between(0, reg::CODE_MEM_WORDS - 1);
    const uint16_t addr = static_cast<uint16_t>(reg::CODE_MEM + 4 * word);
    const uint32_t value = h.random32();
    h.write(addr, value);
    words.emplace_back(addr, value);
  }
  for (auto &[addr, value] : words) h.read(addr);
}

CSL_TEST(reg_handshakes, 300000) {
  settle_after_reset(h);

  // AW and W apart in both orders, with slow response ready
  h.axil.bready_stall = 0.5;
  h.axil.rready_stall = 0.5;
  for (int n = 0; n < 40; ++n) {
    auto txn = std::make_shared<AxilTxn>();
    txn->write = true;
    txn->addr = reg::ST_CARR_FREQ;
    txn->data = h.random32();
    txn->prot = static_cast<uint8_t>(n & 7);
    txn->aw_delay = h.between(0, 6);
    txn->w_delay = h.between(0, 6);
    h.access(txn);
    h.read(reg::ST_CARR_FREQ);
  }

  // A read and a write presented together: the write goes first
  h.axil.bready_stall = 0.0;
  h.axil.rready_stall = 0.0;
  for (int n = 0; n < 20; ++n) {
    auto wr = std::make_shared<AxilTxn>();
    wr->write = true;
    wr->addr = reg::ST_CODE_RATE;
    wr->data = h.random32();
    auto rd = std::make_shared<AxilTxn>();
    rd->addr = reg::ST_CODE_RATE;
    h.submit(wr);
    h.submit(rd);
    h.wait_until([&] { return wr->done && rd->done; }, 5000, "read and write together");
    h.check(wr->accept_cycle <= rd->accept_cycle, "read accepted in cycle %lld before the write in cycle %lld",
            static_cast<long long>(rd->accept_cycle), static_cast<long long>(wr->accept_cycle));
    h.check(rd->rdata == wr->data, "read beside a write returned 0x%08x, written 0x%08x", rd->rdata, wr->data);
  }
}

CSL_TEST(time_latch, 400000) {
  settle_after_reset(h);
  h.check(h.read(reg::TIME_HI) == 0, "TIME_HI non-zero before any TIME_LO read");
  h.fe_running = true;
  h.set_input(true);
  for (int n = 0; n < 60; ++n) {
    h.run(h.between(1, 400));
    const uint32_t low = h.read(reg::TIME_LO);
    h.run(h.between(0, 200));
    h.read(reg::TIME_HI);
    h.check(low <= h.samples(), "TIME_LO %u ahead of %llu samples driven", low,
            static_cast<unsigned long long>(h.samples()));
  }

  // Pause, then the count must equal the samples accepted
  h.set_input(false);
  h.run(50);
  const uint32_t paused = h.read(reg::TIME_LO);
  h.check(paused == h.samples(), "TIME_LO %u with input paused after %llu samples", paused,
          static_cast<unsigned long long>(h.samples()));
  h.run(500);
  h.check(h.read(reg::TIME_LO) == paused, "TIME_LO moved with INPUT_EN clear");

  // Protocol errors: early valids are dropped and counted
  h.fe.early_rate = 0.2;
  h.set_input(true);
  h.run(20000);
  h.fe.early_rate = 0.0;
  h.set_input(false);
  h.run(20);
  h.check(h.read(reg::IC_PROTO_ERR) == static_cast<uint32_t>(h.proto_errors), "IC_PROTO_ERR %u, driven %llu",
          h.read(reg::IC_PROTO_ERR), static_cast<unsigned long long>(h.proto_errors));
  h.check(h.proto_errors > 0, "no early valid was driven");
  h.check((h.read(reg::ERR_STATUS) & ERR_INPUT_PROTOCOL) != 0, "INPUT_PROTOCOL not set");
  h.check(h.read(reg::TIME_LO) == h.samples(), "TIME_LO differs from the samples accepted");
}

CSL_TEST(ic_stats, 400000) {
  settle_after_reset(h);
  h.fe_running = true;

  // Servo on, a DC offset on I, statistics over several windows
  h.source = [&h](uint64_t n, int &i, int &q) {
    i = std::min(7, std::max(-8, static_cast<int>(h.rng() % 9) - 3 + static_cast<int>(n % 3 == 0)));
    q = static_cast<int>(h.rng() % 16) - 8;
  };
  h.write(reg::IC_CTRL, 0x0804 | 0x2);
  h.write(reg::IC_TARGET, 900);
  h.write(reg::IC_STEP, 16);
  h.set_input(true);
  const uint16_t stats[] = {reg::IC_THRESH, reg::IC_OCC, reg::IC_DC_I, reg::IC_DC_Q, reg::IC_PROTO_ERR};
  for (int window = 0; window < 5; ++window) {
    h.run(10240);
    for (uint16_t addr : stats) h.read(addr);
    for (int b = 0; b < 16; ++b) {
      h.read(static_cast<uint16_t>(reg::IC_HIST_I + 4 * b));
      h.read(static_cast<uint16_t>(reg::IC_HIST_Q + 4 * b));
    }
  }

  // Host threshold write beside the servo, then one-bit mode and DC off
  h.write(reg::IC_THRESH, 0x123);
  h.read(reg::IC_THRESH);
  h.run(10240);
  h.write(reg::IC_CTRL, 0x0301);
  h.run(10240);
  for (uint16_t addr : stats) h.read(addr);
  h.set_input(false);
  h.run(100);
  for (uint16_t addr : stats) h.read(addr);
}

}  // namespace csl_tb
