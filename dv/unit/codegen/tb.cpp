// Unit test of the code generator behind the NCO stage, with the code SRAM,
// against reference code streams evaluated at each correlator's and shape
// tap's position
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "csl_coverage.h"
#include "Vtb_codegen.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif
#include "code_model.h"

namespace {

using code_model::Lfsr;
using code_model::Setup;
using code_model::Stream;
using code_model::kTaps;
using code_model::tap_offset;
using i128 = __int128;

constexpr int kLatency = 11;  // NCO stage then code generator
constexpr int kReadDelay = 6;  // slot in to memory read
constexpr uint32_t kRateMax = 0x60000000u;
constexpr int kWait = 2;
constexpr int kRunning = 3;
constexpr int kStopped = 0;

std::mt19937_64 rng(2024);
bool chance(int one_in) { return rng() % one_in == 0; }
uint32_t below(uint32_t limit) { return uint32_t(rng() % limit); }

Vtb_codegen* top;
uint64_t cycle = 0;
long errors = 0;
std::vector<uint32_t> memory(4096);

void error(const char* text) {
  if (errors < 40) std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle, text);
  errors++;
}

// Host traffic and acquisition reads on the code SRAM
struct Requester {
  bool busy = false;
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
  long done_count = 0;
};
Requester host, acq;
bool traffic = false;

void drive_requests() {
  top->host_mem_req = host.busy;
  top->host_mem_write = host.write;
  top->host_mem_addr = host.addr;
  top->host_mem_wdata = host.wdata;
  top->acq_mem_req = acq.busy;
  top->acq_mem_addr = acq.addr;
}

// Reads check their data; writes store the word already there, so the codes
// that channels read never change
void after_edge(Requester& r, bool done, uint32_t rdata, const char* name) {
  if (done && !r.busy) {
    char text[96];
    std::snprintf(text, sizeof text, "%s done without a request", name);
    error(text);
  }
  if (done && r.busy) {
    if (!r.write && rdata != memory[r.addr]) {
      char text[128];
      std::snprintf(text, sizeof text, "%s read 0x%03x gave 0x%08x, want 0x%08x", name, r.addr,
                    rdata, memory[r.addr]);
      error(text);
    }
    r.busy = false;
    r.done_count++;
  }
  if (!r.busy && traffic && chance(3)) {
    r.busy = true;
    // Acquisition only reads, to fill its code buffer
    r.write = &r != &acq && chance(2);
    r.addr = below(4096);
    r.wdata = memory[r.addr];
  }
}

long mem_reads = 0;
std::vector<uint64_t> slot_cycles;
void collect();

// SRAM priority: tracking, then acquisition, then host, one cycle each
// A read seen after one edge holds the SRAM in the cycle after the next
bool last_mem_read = false;
bool older_mem_read = false;
bool last_acq_done = false;
bool last_host_done = false;
long priority_conflicts = 0;

void tick() {
  drive_requests();
  const bool acq_wants = acq.busy && !last_acq_done;
  const bool host_wants = host.busy && !last_host_done;
  const bool track_uses = older_mem_read;
  if (acq_wants && host_wants && !track_uses) priority_conflicts++;
  top->clk = 0;
  top->eval();
  top->clk = 1;
  top->eval();
  cycle++;
  if (bool(top->mem_acq_done) != (acq_wants && !track_uses)) error("acquisition grant order");
  if (bool(top->mem_host_done) != (host_wants && !track_uses && !acq_wants)) {
    error("host grant order");
  }
  older_mem_read = last_mem_read;
  last_mem_read = top->mem_read;
  last_acq_done = top->mem_acq_done;
  last_host_done = top->mem_host_done;
  if (top->mem_read) {
    mem_reads++;
    bool matched = false;
    for (uint64_t when : slot_cycles) matched = matched || when + kReadDelay == cycle;
    if (!matched) error("memory read not tied to a slot");
  }
  after_edge(host, top->mem_host_done, top->mem_host_rdata, "host");
  after_edge(acq, top->mem_acq_done, top->mem_acq_rdata, "acquisition");
  collect();
}

void host_write(uint32_t addr, uint32_t data) {
  host.busy = true;
  host.write = true;
  host.addr = addr;
  host.wdata = data;
  int guard = 0;
  while (host.busy && guard++ < 100) tick();
  if (host.busy) error("host write never done");
}

// Channel under test
struct Channel {
  std::string name;
  Setup setup;
  std::unique_ptr<Stream> stream;
  int state = kStopped;
  uint32_t frac = 0;
  uint32_t chip = 0;
  uint32_t rate = 0;
  bool epoch_at_first = false;
  uint32_t codegen[8] = {0};
  i128 position = 0;  // of the next block's first sample, from the arm epoch
  bool armed = false;
  int blocks_left = 0;
  int kind = 0;
  int starts = 0;
  long blocks = 0;
  long mismatches = 0;
  bool sec_load = false;
  uint32_t sec_load_index = 0;
};

// Coverage
long cover_arm_sample[16];
long cover_offset_early[17];
long cover_offset_very_early[17];
long cover_boc[5];
long cover_epoch_wrap_in_window = 0;
long cover_dual = 0;
long cover_sec_restart = 0;
long cover_mux_mem = 0;
long cover_short_reload = 0;

// Shape tap coverage, counted on blocks with the taps enabled
constexpr int kSpan = 48;
long cover_tap_offset[2 * kSpan + 1];
long cover_tap_step[33];
long cover_tap_first_low = 0;   // tap 0 at -48
long cover_tap_last_high = 0;   // tap 7 at +48
long cover_tap_at_d1 = 0;       // checked against E's replica
long cover_tap_boc[5];
long cover_tap_mux = 0;
long cover_tap_mem = 0;
long cover_tap_sec = 0;
long cover_tap_rate_max = 0;
long cover_tap_epoch_inside = 0;
long cover_tap_epoch_first = 0;
long cover_tap_arm = 0;
long cover_tap_arm_first = 0;
long cover_tap_preview = 0;     // a non-zero tap chip before the arm block
long cover_tap_preview_second = 0;  // chip 1 of the arm epoch there
long cover_tap_reach_low = 0;   // a non-zero tap chip 2 before the block's first
long cover_tap_reach_high = 0;  // and 8 after it
long cover_tap_disabled = 0;    // disabled with non-zero FIRST or STEP

// Published figures that the tests need, from the GPS interface specifications
// IS-GPS-200 (table of code phase assignments, first ten C/A chips in octal)
// and IS-GPS-705 (table of code phase assignments, XB initial states)
constexpr uint32_t kCaPrn1First10 = 01440;
constexpr uint32_t kL5Prn1XbI5 = 0x0AE4;  // 0101011100100, stage 1 first
constexpr uint32_t kL5Prn1XbQ5 = 0x12CC;  // 1001011001100
constexpr uint32_t kL5XbTaps = 0x16E3;               // stages 1,3,4,6,7,8,12,13
constexpr uint32_t kL5XaTaps = 0x001B;               // stages 9,10,12,13
constexpr uint32_t kL2Taps = (1u << 2) | (1u << 3) | (1u << 4) | (1u << 5) | (1u << 8) |
                             (1u << 10) | (1u << 12) | (1u << 15) | (1u << 18) | (1u << 20) |
                             (1u << 23) | (1u << 26);

Lfsr fibonacci(uint32_t stages, uint32_t taps, uint32_t init, uint32_t mask_pilot,
               uint32_t mask_data, uint32_t short_len, bool epoch_reset) {
  Lfsr l;
  l.stages = stages;
  l.taps = taps;
  l.init = init;
  l.mask_pilot = mask_pilot;
  l.mask_data = mask_data;
  l.short_len = short_len;
  l.epoch_reset = epoch_reset;
  return l;
}

Setup gps_ca_prn1() {
  Setup s;
  s.code_len = 1023;
  s.lfsr[0] = fibonacci(10, (1u << 7) | 1u, 0x3FF, 1, 1, 0, true);     // G1
  s.lfsr[1] = fibonacci(10, 0x197, 0x3FF, 0x110, 0x110, 0, true);      // G2, stages 2 and 6
  return s;
}

// Output mask that reads the register's output delay chips ahead
uint32_t advance_mask(const Lfsr& l, int delay) {
  uint32_t mask = 0;
  for (uint32_t bit = 0; bit < l.stages; bit++) {
    code_model::Register r;
    Lfsr plain = l;
    plain.short_len = 0;
    plain.init = 1u << bit;
    r.setup = &plain;
    r.load();
    for (int t = 0; t < delay; t++) r.step();
    mask |= uint32_t(r.state & 1) << bit;
  }
  return mask;
}

Setup l5_prn1() {
  Setup s;
  s.code_len = 10230;
  s.lfsr[0] = fibonacci(13, kL5XaTaps, 0x1FFF, 1, 1, 8190, true);  // XA
  s.lfsr[1] = fibonacci(13, kL5XbTaps, kL5Prn1XbI5, 0, 1, 0, true);  // XB, I5 on data
  s.lfsr[1].mask_pilot = advance_mask(s.lfsr[1], 1701 - 266);       // Q5 on pilot
  // Neuman-Hofman codes as secondary codes
  const char* nh10 = "0000110101";
  const char* nh20 = "00000100110101001110";
  s.sec_data_len = 10;
  for (int b = 0; b < 10; b++) s.sec_data[0] |= uint32_t(nh10[b] - '0') << b;
  s.sec_pilot_len = 20;
  for (int b = 0; b < 20; b++) s.sec_pilot[0] |= uint32_t(nh20[b] - '0') << b;
  return s;
}

Setup l2c(uint32_t cl_short) {
  Setup s;
  s.mux = true;
  s.code_len = 20460;
  Lfsr cl = fibonacci(27, kL2Taps, 0624145772u, 1, 0, cl_short, false);
  cl.galois = true;
  Lfsr cm = fibonacci(27, kL2Taps, 0742417664u, 0, 1, 10230, true);
  cm.galois = true;
  s.lfsr[0] = cl;
  s.lfsr[1] = cm;
  return s;
}

Lfsr random_lfsr() {
  Lfsr l;
  l.stages = 1 + below(27);
  uint32_t mask = (l.stages >= 32) ? ~0u : (1u << l.stages) - 1;
  l.taps = uint32_t(rng()) & mask;
  l.taps |= 1u << (l.stages - 1);
  l.init = uint32_t(rng());  // high bits must be ignored
  if ((l.init & mask) == 0) l.init |= 1;
  l.mask_pilot = chance(5) ? 0 : uint32_t(rng());
  l.mask_data = chance(5) ? 0 : uint32_t(rng());
  switch (below(5)) {
    case 0: l.short_len = 1 + below(6); break;
    case 1: l.short_len = 7 + below(200); break;
    case 2: l.short_len = below(1u << 20); break;
    default: l.short_len = 0; break;
  }
  l.galois = chance(2);
  l.epoch_reset = chance(2);
  return l;
}

void random_secondary(uint32_t* code, uint32_t& len, uint32_t& init) {
  for (int w = 0; w < 4; w++) code[w] = uint32_t(rng());
  switch (below(4)) {
    case 0: len = 0; init = 0; return;
    case 1: len = 128; break;
    case 2: len = 1 + below(4); break;
    default: len = 1 + below(128); break;
  }
  init = below(len);
}

uint32_t random_len() {
  switch (below(7)) {
    case 0: return 16;
    case 1: return 17;
    case 2: return 33;
    case 3: return 993;
    case 4: return 16 + below(100);
    case 5: return 1023;
    default: return 16 + below(5000);
  }
}

Setup random_setup(int kind) {
  Setup s;
  s.code_len = random_len();
  s.lfsr[0] = random_lfsr();
  s.lfsr[1] = random_lfsr();
  s.mux = chance(3);
  if (s.mux) {
    // Keep each register on its own stream, as multiplexed codes do
    s.lfsr[0].mask_data = 0;
    s.lfsr[1].mask_pilot = 0;
  }
  switch (kind) {
    case 1: s.pilot_mem = true; break;
    case 2: s.data_mem = true; break;
    case 3: s.pilot_mem = s.data_mem = true; break;
    default:
      s.pilot_mem = chance(6);
      s.data_mem = chance(6);
      break;
  }
  s.mem_base_pilot = below(4096);
  s.mem_base_data = below(4096);
  random_secondary(s.sec_pilot, s.sec_pilot_len, s.sec_pilot_init);
  random_secondary(s.sec_data, s.sec_data_len, s.sec_data_init);
  s.boc_log2 = below(5);
  s.offset_early = 1 + below(16);
  s.offset_very_early = 1 + below(16);
  return s;
}

// Tap setups within the command checks' limits when enabled (STEP 1 to 13,
// FIRST >= -48, FIRST + 7 STEP <= 48), anything in the fields when disabled
void random_shape(Setup& s) {
  s.shape_enable = !chance(5);
  if (!s.shape_enable) {
    s.shape_first = int(below(256)) - 128;
    s.shape_step = below(64);
    return;
  }
  const int top = 2 * kSpan;
  switch (below(7)) {
    case 0:
      s.shape_step = 1;
      s.shape_first = -kSpan + int(below(top - 7 + 1));
      break;
    case 1:
      s.shape_step = 13;
      s.shape_first = -kSpan + int(below(top - 91 + 1));
      break;
    case 2:
      s.shape_step = 1 + below(13);
      s.shape_first = -kSpan;
      break;
    case 3:
      s.shape_step = 1 + below(13);
      s.shape_first = kSpan - 7 * int(s.shape_step);
      break;
    case 4:
      // One tap at +d1, where it must match E
      for (;;) {
        s.shape_step = 1 + below(13);
        s.shape_first = int(s.offset_early) - int(below(8)) * int(s.shape_step);
        if (s.shape_first >= -kSpan && s.shape_first + 7 * int(s.shape_step) <= kSpan) break;
      }
      break;
    default:
      s.shape_step = 1 + below(13);
      s.shape_first = -kSpan + int(below(top - 7 * s.shape_step + 1));
      break;
  }
}

uint32_t nominal_rate(double chips_per_sample) {
  double doppler = 1.0 + (double(below(2001)) - 1000.0) * 1e-6;
  double rate = chips_per_sample * doppler * 4294967296.0;
  if (rate > double(kRateMax)) rate = double(kRateMax);
  return uint32_t(rate);
}

uint32_t random_rate() {
  switch (below(5)) {
    case 0: return kRateMax;
    case 1: return kRateMax - below(1000);
    case 2: return below(0x08000000);
    default: return below(kRateMax + 1);
  }
}

void start(Channel& ch) {
  ch.starts++;
  switch (ch.kind) {
    case 0:
      ch.setup = gps_ca_prn1();
      ch.rate = nominal_rate(1.023 / 38.4);
      break;
    case 1:
      ch.setup = l5_prn1();
      ch.rate = nominal_rate(10.23 / 38.4);
      break;
    case 2:
      ch.setup = l2c(767250);
      ch.rate = kRateMax;
      break;
    case 3:
      ch.setup = l2c(4099);
      ch.rate = random_rate();
      break;
    case 4: ch.setup = random_setup(1); ch.rate = random_rate(); break;
    case 5: ch.setup = random_setup(2); ch.rate = random_rate(); break;
    case 6: ch.setup = random_setup(3); ch.rate = random_rate(); break;
    default: ch.setup = random_setup(0); ch.rate = random_rate(); break;
  }
  if (ch.kind <= 3) {
    ch.setup.boc_log2 = (ch.kind == 0 && ch.starts % 2 == 0) ? 1 : 0;
    ch.setup.offset_early = 1 + below(16);
    ch.setup.offset_very_early = 1 + below(16);
  }
  if (ch.kind == 7) {
    // Sweep every offset pair in turn
    ch.setup.offset_early = 1 + ch.starts % 16;
    ch.setup.offset_very_early = 16 - ch.starts % 16;
  }
  if (ch.rate == 0) ch.rate = 1;
  random_shape(ch.setup);

  const uint32_t len = ch.setup.code_len;
  switch (below(4)) {
    case 0:
      // Arm epoch on the start block's sample 0
      ch.chip = 0;
      ch.frac = below(ch.rate);
      break;
    case 1:
      ch.chip = len - 1;
      ch.frac = uint32_t(rng());
      break;
    default:
      ch.chip = len - 1 - below(len < 60 ? len : 60);
      ch.frac = uint32_t(rng());
      break;
  }
  ch.epoch_at_first = ch.chip == 0 && ch.frac < ch.rate;
  std::memset(ch.codegen, 0, sizeof ch.codegen);
  i128 start = (i128(ch.chip) << 32) + ch.frac;
  ch.position = ch.epoch_at_first ? start : start - (i128(len) << 32);
  ch.armed = false;
  ch.state = kWait;
  ch.stream = std::make_unique<Stream>(ch.setup, memory);
  ch.blocks_left = (ch.kind == 2) ? 1 << 30 : 20 + int(below(chance(4) ? 4000 : 400));

  cover_offset_early[ch.setup.offset_early]++;
  cover_offset_very_early[ch.setup.offset_very_early]++;
  cover_boc[ch.setup.boc_log2]++;
  if (ch.setup.pilot_mem && ch.setup.data_mem) cover_dual++;
  if (ch.setup.mux && (ch.setup.pilot_mem || ch.setup.data_mem)) cover_mux_mem++;
}

void drive(int index, const Channel& ch) {
  const Setup& s = ch.setup;
  top->in_valid = 1;
  top->in_channel = index;
  top->in_state = ch.state;
  top->in_code_frac = ch.frac;
  top->in_code_chip = ch.chip;
  top->in_code_rate = ch.rate;
  top->in_epoch_at_first = ch.epoch_at_first;
  top->in_sec_load = ch.sec_load;
  top->in_sec_load_index = ch.sec_load_index;
  for (int w = 0; w < 8; w++) top->in_codegen[w] = ch.codegen[w];
  top->in_taps0 = s.lfsr[0].taps & 0x7FFFFFF;
  top->in_init0 = s.lfsr[0].init & 0x7FFFFFF;
  top->in_mask_pilot0 = s.lfsr[0].mask_pilot & 0x7FFFFFF;
  top->in_mask_data0 = s.lfsr[0].mask_data & 0x7FFFFFF;
  top->in_short0 = s.lfsr[0].short_len;
  top->in_stages0 = s.lfsr[0].stages;
  top->in_galois0 = s.lfsr[0].galois;
  top->in_epoch_reset0 = s.lfsr[0].epoch_reset;
  top->in_taps1 = s.lfsr[1].taps & 0x7FFFFFF;
  top->in_init1 = s.lfsr[1].init & 0x7FFFFFF;
  top->in_mask_pilot1 = s.lfsr[1].mask_pilot & 0x7FFFFFF;
  top->in_mask_data1 = s.lfsr[1].mask_data & 0x7FFFFFF;
  top->in_short1 = s.lfsr[1].short_len;
  top->in_stages1 = s.lfsr[1].stages;
  top->in_galois1 = s.lfsr[1].galois;
  top->in_epoch_reset1 = s.lfsr[1].epoch_reset;
  top->in_pilot_mem = s.pilot_mem;
  top->in_data_mem = s.data_mem;
  top->in_mux = s.mux;
  top->in_boc_log2 = s.boc_log2;
  top->in_mem_base_pilot = s.mem_base_pilot;
  top->in_mem_base_data = s.mem_base_data;
  top->in_code_len = s.code_len;
  for (int w = 0; w < 4; w++) {
    top->in_sec_pilot[w] = s.sec_pilot[w];
    top->in_sec_data[w] = s.sec_data[w];
  }
  top->in_sec_pilot_len = s.sec_pilot_len;
  top->in_sec_pilot_init = s.sec_pilot_init;
  top->in_sec_data_len = s.sec_data_len;
  top->in_sec_data_init = s.sec_data_init;
  top->in_offset_early = s.offset_early;
  top->in_offset_very_early = s.offset_very_early;
  top->in_shape_enable = s.shape_enable;
  top->in_shape_first = uint32_t(s.shape_first) & 0xFFu;
  top->in_shape_step = s.shape_step & 0x3Fu;
}

void idle() {
  top->in_valid = 0;
  top->in_state = below(5);
}

int replica_bit_value(int corr, int sample) {
  int bit = (corr * 16 + sample) * 2;
  uint32_t value = (top->out_replica[bit / 32] >> (bit % 32)) & 3u;
  return value == 1 ? 1 : value == 3 ? -1 : value == 0 ? 0 : 99;
}

int tap_bit_value(int tap, int sample) {
  int bit = (tap * 16 + sample) * 2;
  uint32_t value = (top->out_tap_replica[bit / 32] >> (bit % 32)) & 3u;
  return value == 1 ? 1 : value == 3 ? -1 : value == 0 ? 0 : 99;
}

// Floor of a / b for b > 0
i128 floor_div(i128 a, i128 b) { return a >= 0 ? a / b : -((-a + b - 1) / b); }

struct Expect {
  int index;
  int state;
  bool arm;
  int arm_sample;
  int replica[6][16];
  int taps[kTaps][16];
  int tap_at_d1;  // a tap at +d1, or -1
  i128 position_next;
  uint32_t codegen_in[8];
};

// Reference replica of one block from the absolute positions
Expect expect_block(int index, Channel& ch) {
  Expect e;
  e.index = index;
  e.state = ch.state;
  e.arm = false;
  e.arm_sample = 0;
  std::memcpy(e.codegen_in, ch.codegen, sizeof ch.codegen);
  const Setup& s = ch.setup;
  const int offsets[6] = {int(s.offset_very_early), int(s.offset_early), 0,
                          -int(s.offset_early), -int(s.offset_very_early), 0};
  const bool taps_on = s.shape_enable && ch.state != kStopped;
  const i128 first_chip = ch.position >> 32;
  const i128 epoch_len = i128(s.code_len) << 32;
  int epoch_sample = -1;
  const bool before_arm = !ch.armed && ch.state == kWait && ch.position + i128(15) * ch.rate < 0;
  e.tap_at_d1 = -1;
  for (int tap = 0; tap < kTaps; tap++) {
    if (taps_on && tap_offset(s, tap) == int(s.offset_early)) e.tap_at_d1 = tap;
  }
  for (int k = 0; k < 16; k++) {
    i128 prompt = ch.position + i128(k) * ch.rate;
    if (!ch.armed && ch.state == kWait && prompt >= 0 && !e.arm) {
      e.arm = true;
      e.arm_sample = k;
    }
    if (floor_div(prompt - ch.rate, epoch_len) != floor_div(prompt, epoch_len)) epoch_sample = k;
    for (int corr = 0; corr < 6; corr++) {
      i128 x = prompt + i128(offsets[corr]) * (i128(1) << 27);
      int value = code_model::replica(*ch.stream, corr != 5, x);
      e.replica[corr][k] = (ch.state == kStopped) ? 0 : value;
    }
    for (int tap = 0; tap < kTaps; tap++) {
      e.taps[tap][k] = 0;
      if (!taps_on) continue;
      i128 x = prompt + i128(tap_offset(s, tap)) * (i128(1) << 27);
      e.taps[tap][k] = code_model::replica(*ch.stream, true, x);
      if (e.taps[tap][k] == 0) continue;
      const i128 place = (x >> 32) - first_chip;
      if (place == -2) cover_tap_reach_low++;
      if (place == 8) cover_tap_reach_high++;
      if (before_arm) cover_tap_preview++;
      if (before_arm && (x >> 32) == 1) cover_tap_preview_second++;
    }
  }

  if (taps_on) {
    for (int tap = 0; tap < kTaps; tap++) cover_tap_offset[tap_offset(s, tap) + kSpan]++;
    cover_tap_step[s.shape_step]++;
    if (s.shape_first == -kSpan) cover_tap_first_low++;
    if (tap_offset(s, kTaps - 1) == kSpan) cover_tap_last_high++;
    cover_tap_boc[s.boc_log2]++;
    if (s.mux) cover_tap_mux++;
    if (s.pilot_mem) cover_tap_mem++;
    if (s.sec_pilot_len > 0) cover_tap_sec++;
    if (ch.rate == kRateMax) cover_tap_rate_max++;
    if (epoch_sample > 0) cover_tap_epoch_inside++;
    if (epoch_sample == 0) cover_tap_epoch_first++;
    if (e.arm) cover_tap_arm++;
    if (e.arm && e.arm_sample == 0) cover_tap_arm_first++;
  } else if (ch.state != kStopped && (s.shape_first != 0 || s.shape_step != 0)) {
    cover_tap_disabled++;
  }
  e.position_next = ch.position + i128(16) * ch.rate;
  return e;
}

void check(Channel& ch, const Expect& e) {
  if (top->out_channel != uint32_t(e.index)) error("channel order");
  if (e.state != kStopped) {
    bool epoch = top->out_epoch_valid;
    if (e.arm != (e.state == kWait && epoch)) {
      char text[160];
      std::snprintf(text, sizeof text, "%s: arm %d expected, NCO epoch %d", ch.name.c_str(),
                    e.arm, epoch);
      error(text);
    }
    if (e.arm && epoch && int(top->out_epoch_sample) != e.arm_sample) {
      error("arm sample differs from the reference");
    }
  }
  for (int corr = 0; corr < 6; corr++) {
    for (int k = 0; k < 16; k++) {
      int got = replica_bit_value(corr, k);
      if (got != e.replica[corr][k]) {
        ch.mismatches++;
        if (errors < 40) {
          i128 x = ch.position + i128(k) * ch.rate;
          std::printf("MISMATCH %s block %ld corr %d sample %d: got %d want %d (m %lld)\n",
                      ch.name.c_str(), ch.blocks, corr, k, got, e.replica[corr][k],
                      (long long)(x >> 32));
        }
        errors++;
      }
    }
  }
  for (int tap = 0; tap < kTaps; tap++) {
    for (int k = 0; k < 16; k++) {
      int got = tap_bit_value(tap, k);
      if (got != e.taps[tap][k]) {
        ch.mismatches++;
        if (errors < 40) {
          i128 x = ch.position + i128(k) * ch.rate;
          std::printf("MISMATCH %s block %ld tap %d (offset %d) sample %d: got %d want %d (m %lld)\n",
                      ch.name.c_str(), ch.blocks, tap, tap_offset(ch.setup, tap), k, got,
                      e.taps[tap][k], (long long)(x >> 32));
        }
        errors++;
      }
    }
  }
  // A tap at +d1 gives E's replica, as the design produced both
  if (e.tap_at_d1 >= 0) {
    cover_tap_at_d1++;
    for (int k = 0; k < 16; k++) {
      if (tap_bit_value(e.tap_at_d1, k) != replica_bit_value(1, k)) {
        error("tap at +d1 differs from E");
        break;
      }
    }
  }
  if (e.state == kStopped) {
    for (int w = 0; w < 8; w++) {
      if (top->out_codegen[w] != e.codegen_in[w]) error("stopped slot changed its state");
    }
  }
}

std::vector<Channel> all_channels;
std::deque<std::pair<uint64_t, Expect>> pending;

void collect() {
  if (!top->out_valid) {
    if (!pending.empty() && pending.front().first == cycle) {
      error("missing output slot");
      pending.pop_front();
    }
    return;
  }
  if (pending.empty() || pending.front().first != cycle) {
    error("output slot at an unexpected cycle");
    return;
  }
  const Expect e = pending.front().second;
  pending.pop_front();
  Channel& ch = all_channels[e.index];
  check(ch, e);
  if (e.state == kStopped) return;
  ch.frac = top->out_code_frac;
  ch.chip = top->out_code_chip;
  ch.epoch_at_first = top->out_epoch_at_first;
  for (int w = 0; w < 8; w++) ch.codegen[w] = top->out_codegen[w];
  ch.position = e.position_next;
  if (e.arm) {
    ch.armed = true;
    ch.state = kRunning;
    cover_arm_sample[e.arm_sample]++;
  }
  // The NCO's next chip must agree with the absolute position
  i128 len = ch.setup.code_len;
  i128 whole = ch.position >> 32;
  i128 wrapped = ((whole % len) + len) % len;
  if (uint32_t(wrapped) != ch.chip || uint32_t(ch.position) != ch.frac) {
    error("next code position differs from the reference");
  }
  ch.blocks++;
}

// Published-code checks of the reference streams themselves
void check_reference() {
  std::vector<uint32_t> none(4096, 0);

  Stream ca(gps_ca_prn1(), none);
  uint32_t first = 0;
  for (int m = 0; m < 10; m++) first = (first << 1) | (ca.chip(true, m) < 0 ? 1 : 0);
  std::printf("C/A PRN 1 first ten chips %04o (octal), expected %04o\n", first, kCaPrn1First10);
  if (first != kCaPrn1First10) error("C/A PRN 1 reference differs from the published chips");

  // Q5 through the mask equals XB started from the published Q5 state
  Setup l5 = l5_prn1();
  l5.sec_pilot_len = l5.sec_data_len = 0;
  Stream l5_stream(l5, none);
  Lfsr xa = l5.lfsr[0];
  Lfsr xb_q5 = l5.lfsr[1];
  xb_q5.init = kL5Prn1XbQ5;
  xb_q5.short_len = 0;
  code_model::Register ra, rb;
  ra.setup = &xa;
  rb.setup = &xb_q5;
  long q5_errors = 0;
  for (int m = 0; m < 3 * 10230; m++) {
    if (m % 10230 == 0) {
      ra.load();
      rb.load();
    }
    int bit = (ra.state & 1) ^ (rb.state & 1);
    if (l5_stream.chip(true, m) != (bit ? -1 : 1)) q5_errors++;
    ra.step();
    rb.step();
  }
  std::printf("L5 Q5 by output mask 0x%04x: %ld differences over three epochs\n",
              l5.lfsr[1].mask_pilot, q5_errors);
  if (q5_errors) error("Q5 through the output mask differs from XB at the Q5 state");

  // L2C interleave against separate CM and CL registers
  Setup l2 = l2c(767250);
  Stream l2_stream(l2, none);
  code_model::Register cm, cl;
  cm.setup = &l2.lfsr[1];
  cl.setup = &l2.lfsr[0];
  cl.load();
  long l2_errors = 0;
  const int64_t total = 2 * 767250 + 4 * 20460;
  for (int64_t m = 0; m < total; m++) {
    if (m % 20460 == 0) cm.load();
    if (m % 2 == 0) {
      if (l2_stream.chip(false, m) != ((cm.state & 1) ? -1 : 1)) l2_errors++;
      if (l2_stream.chip(true, m) != 0) l2_errors++;
      cm.step();
    } else {
      if (l2_stream.chip(true, m) != ((cl.state & 1) ? -1 : 1)) l2_errors++;
      if (l2_stream.chip(false, m) != 0) l2_errors++;
      cl.step();
    }
  }
  std::printf("L2C CM/CL interleave: %ld differences over %lld chips\n", l2_errors,
              (long long)total);
  if (l2_errors) error("L2C reference interleave differs");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  long sweeps = 270000;
  int channel_count = 16;
  for (int i = 1; i < argc; i++) {
    std::sscanf(argv[i], "+sweeps=%ld", &sweeps);
    std::sscanf(argv[i], "+channels=%d", &channel_count);
  }
  check_reference();

  top = new Vtb_codegen;
  top->rst_n = 0;
  idle();
  for (int i = 0; i < 3; i++) tick();
  top->rst_n = 1;
  tick();

  // Load the code SRAM through the host port
  for (uint32_t a = 0; a < 4096; a++) {
    memory[a] = uint32_t(rng());
    host_write(a, memory[a]);
  }
  traffic = true;

  std::vector<Channel>& channels = all_channels;
  channels.resize(channel_count);
  const char* names[8] = {"gps_ca_prn1", "l5_prn1", "l2c_full", "l2c_short",
                          "mem_pilot", "mem_data", "mem_dual", "random"};
  for (int c = 0; c < channel_count; c++) {
    channels[c].kind = c < 8 ? c : 7 + (c % 2);
    channels[c].name = std::string(names[c < 8 ? c : 7]) + "_" + std::to_string(c);
    start(channels[c]);
  }

  for (long sweep = 0; sweep < sweeps; sweep++) {
    slot_cycles.clear();
    for (int c = 0; c < channel_count; c++) {
      Channel& ch = channels[c];
      while (chance(8)) {
        idle();
        tick();
      }
      // Now and then an alignment restarts the secondary codes at the next
      // epoch, taken while the generator is well inside the current one
      const uint32_t pilot_len = ch.setup.sec_pilot_len, data_len = ch.setup.sec_data_len;
      const uint32_t shortest = (pilot_len && data_len) ? std::min(pilot_len, data_len)
                                                       : std::max(pilot_len, data_len);
      ch.sec_load = false;
      if (ch.armed && ch.state == kRunning && shortest > 0 && ch.setup.code_len >= 64 &&
          ch.chip >= 24 && ch.chip + 24 <= ch.setup.code_len && chance(200)) {
        const int64_t epoch = int64_t((ch.position >> 32) / i128(ch.setup.code_len));
        if (ch.stream->generated() <= (epoch + 1) * int64_t(ch.setup.code_len)) {
          ch.sec_load = true;
          ch.sec_load_index = below(shortest);
          ch.stream->restart_secondary(uint64_t(epoch + 1), ch.sec_load_index);
          cover_sec_restart++;
        }
      }
      Expect e = expect_block(c, ch);
      drive(c, ch);
      slot_cycles.push_back(cycle);
      pending.emplace_back(cycle + kLatency, e);
      tick();
    }
    idle();
    int guard = 0;
    while (!pending.empty() && guard++ < 40) tick();
    if (!pending.empty()) {
      error("slots missing at the output");
      pending.clear();
    }

    // Block boundary: rate changes, stops and restarts
    for (auto& ch : channels) {
      if (ch.state == kStopped) {
        if (chance(4)) start(ch);
        continue;
      }
      if (ch.kind >= 3 && chance(25)) ch.rate = random_rate();
      if (chance(40)) random_shape(ch.setup);
      if (ch.kind >= 3 && ch.epoch_at_first && chance(2)) ch.rate = random_rate();
      if (--ch.blocks_left <= 0) {
        if (chance(3)) {
          ch.state = kStopped;
        } else {
          start(ch);
        }
      }
    }
  }

  for (int i = 0; i < 4; i++) tick();
  long total_blocks = 0;
  for (auto& ch : channels) {
    std::printf("%-16s starts %4d blocks %7ld mismatches %ld\n", ch.name.c_str(), ch.starts,
                ch.blocks, ch.mismatches);
    total_blocks += ch.blocks;
  }
  std::printf("memory reads %ld, host done %ld, acquisition done %ld, host behind acquisition %ld\n",
              mem_reads, host.done_count, acq.done_count, priority_conflicts);
  bool covered = true;
  std::printf("coverage: arm sample");
  for (int k = 0; k < 16; k++) {
    std::printf(" %ld", cover_arm_sample[k]);
    covered = covered && cover_arm_sample[k] > 0;
  }
  std::printf("\ncoverage: offsets early");
  for (int d = 1; d <= 16; d++) {
    std::printf(" %ld", cover_offset_early[d]);
    covered = covered && cover_offset_early[d] > 0 && cover_offset_very_early[d] > 0;
  }
  std::printf("\ncoverage: boc");
  for (int b = 0; b <= 4; b++) {
    std::printf(" %ld", cover_boc[b]);
    covered = covered && cover_boc[b] > 0;
  }
  std::printf("\ncoverage: dual memory %ld, multiplexed memory %ld\n", cover_dual, cover_mux_mem);
  std::printf("coverage: secondary restarts %ld\n", cover_sec_restart);
  std::printf("coverage: tap offsets -48 to 48");
  for (int o = 0; o <= 2 * kSpan; o++) {
    std::printf(" %ld", cover_tap_offset[o]);
    covered = covered && cover_tap_offset[o] > 0;
  }
  std::printf("\ncoverage: tap steps");
  for (int step = 1; step <= 13; step++) {
    std::printf(" %ld", cover_tap_step[step]);
    covered = covered && cover_tap_step[step] > 0;
  }
  std::printf("\ncoverage: tap boc");
  for (int b = 0; b <= 4; b++) {
    std::printf(" %ld", cover_tap_boc[b]);
    covered = covered && cover_tap_boc[b] > 0;
  }
  std::printf("\ncoverage: tap first -48 %ld, last +48 %ld, at +d1 %ld, mux %ld, memory %ld, "
              "secondary %ld, highest rate %ld\n",
              cover_tap_first_low, cover_tap_last_high, cover_tap_at_d1, cover_tap_mux,
              cover_tap_mem, cover_tap_sec, cover_tap_rate_max);
  std::printf("coverage: tap epoch inside %ld, on sample 0 %ld, arm %ld, arm on sample 0 %ld, "
              "before the arm %ld (chip 1 %ld), reach -2 %ld, reach +8 %ld, disabled %ld\n",
              cover_tap_epoch_inside, cover_tap_epoch_first, cover_tap_arm, cover_tap_arm_first,
              cover_tap_preview, cover_tap_preview_second, cover_tap_reach_low,
              cover_tap_reach_high, cover_tap_disabled);
  covered = covered && cover_tap_first_low > 0 && cover_tap_last_high > 0 && cover_tap_at_d1 > 0 &&
            cover_tap_mux > 0 && cover_tap_mem > 0 && cover_tap_sec > 0 &&
            cover_tap_rate_max > 0 && cover_tap_epoch_inside > 0 && cover_tap_epoch_first > 0 &&
            cover_tap_arm > 0 && cover_tap_arm_first > 0 && cover_tap_preview > 0 &&
            cover_tap_preview_second > 0 &&
            cover_tap_reach_low > 0 && cover_tap_reach_high > 0 && cover_tap_disabled > 0;
  // The full L2C channel must pass the CL short cycle (767,250 CL chips)
  long long l2c_chips = 0;
  for (auto& ch : channels) {
    if (ch.kind == 2) l2c_chips = (long long)(ch.position >> 32);
  }
  std::printf("coverage: full L2C channel reached chip %lld, CL short cycle at %lld\n", l2c_chips,
              2LL * 767250);
  covered = covered && l2c_chips > 2LL * 767250 + 2;
  covered = covered && cover_sec_restart > 0;
  covered = covered && cover_dual > 0 && cover_mux_mem > 0 && mem_reads > 0 &&
            host.done_count > 4096 && acq.done_count > 0 && priority_conflicts > 0;
  if (!covered) {
    std::printf("FAIL: a corner case was not reached\n");
    errors++;
  }
  std::printf("blocks checked %ld, errors %ld\n", total_blocks, errors);
  top->final();
#if VM_COVERAGE
  csl_coverage_write();
#endif
  delete top;
  std::printf(errors == 0 ? "PASS\n" : "FAIL\n");
  return errors == 0 ? 0 : 1;
}
