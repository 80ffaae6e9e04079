// Unit test of csl_front against a cycle-level model written from the specification
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vcsl_front.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

// Packed struct layouts, most significant field first in csl_pkg
constexpr int kCfgOneBit = 26;
constexpr int kCfgDcEnable = 25;
constexpr int kCfgServoEnable = 24;
constexpr int kCfgDcShift = 20;
constexpr int kCfgTarget = 8;
constexpr int kCfgStep = 0;

constexpr int kCmpCompare = 34;
constexpr int kCmpPeriod = 2;
constexpr int kCmpPeriodic = 1;
constexpr int kCmpOnPps = 0;

constexpr int kBlockIndex = 80;
constexpr int kBlockSignI = 64;
constexpr int kBlockMagI = 48;
constexpr int kBlockSignQ = 32;
constexpr int kBlockMagQ = 16;
constexpr int kBlockBlank = 0;

constexpr int kStrobeValid = 36;
constexpr int kStrobeSample = 32;

constexpr int kStatThresh = 428;
constexpr int kStatOcc = 416;
constexpr int kStatDcI = 400;
constexpr int kStatDcQ = 384;
constexpr int kStatProto = 352;
constexpr int kStatHistI = 176;
constexpr int kStatHistQ = 0;
constexpr int kHistW = 11;

constexpr int kSweepDelay = 40;
constexpr int kSampleCycles = 10;
constexpr int kAcqDelay = 5;

// Window offsets of the notch and blanker registers
constexpr int kWinNotch1Ctrl = 0x00;
constexpr int kWinNotch1Est = 0x04;
constexpr int kWinNotch2Ctrl = 0x08;
constexpr int kWinNotch2Est = 0x0C;
constexpr int kWinBlankCtrl = 0x10;
constexpr int kWinBlankThresh = 0x14;
constexpr int kWinBlankCount = 0x18;

template <typename W>
uint64_t get_bits(const W& word, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    if ((word[bit / 32] >> (bit % 32)) & 1u) value |= uint64_t{1} << i;
  }
  return value;
}

template <typename W>
void set_bits(W& word, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u)
      word[bit / 32] |= mask;
    else
      word[bit / 32] &= ~mask;
  }
}

struct IcCfg {
  bool one_bit = false;
  bool dc_enable = true;
  bool servo_enable = false;
  int dc_shift = 10;
  int target = 676;
  int step = 4;
};

struct Compare {
  uint64_t compare = 0;
  uint32_t period = 0;
  bool periodic = false;
  bool on_pps = false;
};

// Notch and blanker settings as the registers hold them
struct NotchCfg {
  bool enable = false;
  bool freeze = false;
  int pole = 4;
  int step = 8;
};

struct BlankCfg {
  bool enable = false;
  int holdoff = 0;
  int thresh = 0x7FFF;
};

// Inputs of one cycle
struct Inputs {
  bool fe_valid = false;
  int fe_i = 0;
  int fe_q = 0;
  bool input_enable = true;
  IcCfg cfg;
  bool thresh_write = false;
  int thresh_value = 0;
  Compare pps;
  uint32_t pps_width = 38400;
  bool pps_arm = false;
  bool pps_disarm = false;
  Compare stb;
  bool stb_arm = false;
  bool stb_disarm = false;
  bool meas_done = false;
  bool win_valid = false;
  bool win_write = false;
  int win_addr = 0;
  uint32_t win_wdata = 0;
};

struct Block {
  uint64_t index = 0;
  uint32_t sign_i = 0, mag_i = 0, sign_q = 0, mag_q = 0, blank = 0;
  bool pps_valid = false;
  int pps_sample = 0;
};

struct AcqSample {
  uint64_t count = 0;
  int i = 0;
  int q = 0;
  bool blank = false;
};

struct WinResponse {
  bool error = false;
  uint32_t rdata = 0;
  bool check_rdata = true;
};

struct Expected {
  bool accept = false;
  bool pps_refused = false;
  bool stb_refused = false;
  bool block_valid = false;
  Block block;
  bool strobe_valid = false;
  int strobe_sample = 0;
  uint32_t strobe_index = 0;
  bool strobe_taken = false;
  bool busy_refused = false;
  bool pps_out = false;
  bool pps_fire = false;
};

int64_t floor_shift(int64_t value, int shift) { return value >> shift; }

int64_t clamp_bits(int64_t value, int bits) {
  const int64_t hi = (int64_t{1} << (bits - 1)) - 1;
  return std::max(-hi - 1, std::min(hi, value));
}

// One adaptive notch, written from the fixed-point definitions
struct Notch {
  int64_t z_r = 0, z_i = 0;
  int64_t a_i = 0, a_q = 0;
  // Updates that met the estimate's limits, at the top and at the bottom
  int64_t saturated_high = 0, saturated_low = 0;

  void run(const NotchCfg& cfg, int64_t x_i, int64_t x_q, int64_t* out_i, int64_t* out_q) {
    if (!cfg.enable) {
      *out_i = x_i;
      *out_q = x_q;
      z_r = z_i = a_i = a_q = 0;
      return;
    }
    const int64_t w_i = floor_shift(z_r * a_i - z_i * a_q, 14);
    const int64_t w_q = floor_shift(z_r * a_q + z_i * a_i, 14);
    *out_i = clamp_bits(x_i - floor_shift(w_i, cfg.pole), 14);
    *out_q = clamp_bits(x_q - floor_shift(w_q, cfg.pole), 14);
    const int64_t s_i = a_i >= 0 ? 1 : -1;
    const int64_t s_q = a_q >= 0 ? 1 : -1;
    a_i = clamp_bits(x_i + w_i - floor_shift(w_i, cfg.pole), 20);
    a_q = clamp_bits(x_q + w_q - floor_shift(w_q, cfg.pole), 20);
    if (!cfg.freeze) {
      const int64_t t_r = *out_i * s_i + *out_q * s_q;
      const int64_t t_i = *out_q * s_i - *out_i * s_q;
      const int64_t sum_r = z_r + floor_shift(t_r, cfg.step);
      const int64_t sum_i = z_i + floor_shift(t_i, cfg.step);
      z_r = clamp_bits(sum_r, 16);
      z_i = clamp_bits(sum_i, 16);
      saturated_high += (sum_r > z_r) + (sum_i > z_i);
      saturated_low += (sum_r < z_r) + (sum_i < z_i);
    }
  }

  uint32_t estimate() const {
    return (static_cast<uint32_t>(z_i & 0xFFFF) << 16) | static_cast<uint32_t>(z_r & 0xFFFF);
  }
};

// Reference model. Numerics follow the fixed-point definitions sample by
// sample, and the cycle rules follow the interface timing.
class Model {
 public:
  void reset() { *this = Model(); }

  // State visible at the start of a cycle
  uint64_t count = 0;
  uint32_t proto_errors = 0;
  bool too_soon_last = false;
  bool fire_last = false;
  int64_t acc[2] = {0, 0};
  int thresh = 0xC0;
  int occ = 0;
  int occ_stat = 0;
  int hist[2][16] = {};
  int hist_stat[2][16] = {};
  bool pps_armed = false;
  Compare pps_cmp;
  int64_t pps_high_until = -1;
  int64_t last_fire = -1;
  bool stb_armed = false;
  Compare stb_cmp;
  bool swept_any = false;
  uint64_t swept_last = 0;
  bool busy = false;
  uint32_t strobe_count = 0;
  uint64_t strobe_last = 0;
  int64_t last_accept = -1000;
  Block fill;
  std::map<int64_t, Block> due;
  int y_out_of_range = 0;
  std::vector<std::pair<int, int>> windows;  // occupancy and threshold at each window end
  NotchCfg notch_cfg[2];
  BlankCfg blank_cfg;
  Notch notch[2];
  int holdoff = 0;
  uint32_t blank_count = 0;
  int blanked = 0;
  std::map<int64_t, AcqSample> acq_due;
  std::map<int64_t, WinResponse> win_due;

  Expected step(const Inputs& in, int64_t cycle) {
    Expected e;
    const bool ready = cycle - last_accept >= kSampleCycles;
    e.accept = in.fe_valid && in.input_enable && ready;
    const bool too_soon = in.fe_valid && in.input_enable && !ready;

    // PPS arm and compare
    if (in.pps_arm) {
      const bool late = in.pps.compare < count || (in.pps.compare == count && e.accept);
      e.pps_refused = late;
    }
    const bool pps_live = pps_armed && !in.pps_arm && !in.pps_disarm;
    e.pps_fire = e.accept && pps_live && pps_cmp.compare == count;
    if (in.pps_arm) {
      pps_armed = !e.pps_refused;
      if (pps_armed) pps_cmp = in.pps;
    } else if (in.pps_disarm) {
      pps_armed = false;
    } else if (e.pps_fire) {
      if (pps_cmp.periodic)
        pps_cmp.compare += pps_cmp.period;
      else
        pps_armed = false;
    }
    e.pps_out = last_fire >= 0 && cycle > last_fire && cycle <= pps_high_until;

    // Threshold in force for a sample of this cycle
    const int sample_thresh = in.thresh_write ? in.thresh_value : thresh;

    if (e.accept) {
      const uint64_t n = count;
      const int sample = static_cast<int>(n % 16);
      const int codes[2] = {in.fe_i & 15, in.fe_q & 15};
      bool sign[2], mag[2];
      int64_t y[2];
      for (int path = 0; path < 2; path++) {
        const int64_t x = codes[path] >= 8 ? codes[path] - 16 : codes[path];
        if (in.cfg.dc_enable) {
          const int64_t d = floor_shift(acc[path], 8);
          const int64_t r = floor_shift(d + 64, 7) * 128;
          y[path] = 256 * x - r;
          acc[path] = acc[path] + floor_shift(65536 * x - acc[path], in.cfg.dc_shift);
        } else {
          y[path] = 256 * x;
          acc[path] = 0;
        }
        if (y[path] > 3840 || y[path] < -3840) y_out_of_range++;
        hist[path][codes[path]]++;
      }

      // Notches and blanker
      int64_t n1[2], n2[2];
      notch[0].run(notch_cfg[0], y[0], y[1], &n1[0], &n1[1]);
      notch[1].run(notch_cfg[1], n1[0], n1[1], &n2[0], &n2[1]);
      const int64_t magnitude = std::llabs(n2[0]) + std::llabs(n2[1]);
      bool blank = false;
      if (!blank_cfg.enable) {
        holdoff = 0;
      } else if (magnitude >= blank_cfg.thresh) {
        blank = true;
        holdoff = blank_cfg.holdoff;
      } else if (holdoff > 0) {
        blank = true;
        holdoff--;
      }
      int64_t v[2] = {n2[0], n2[1]};
      if (blank) {
        v[0] = v[1] = 0;
        blank_count++;
        blanked++;
      }
      acq_due[cycle + kAcqDelay] = AcqSample{n, static_cast<int>(v[0]), static_cast<int>(v[1]), blank};

      for (int path = 0; path < 2; path++) {
        sign[path] = v[path] < 0;
        mag[path] = !in.cfg.one_bit && std::llabs(v[path]) >= sample_thresh;
        if (mag[path]) occ++;
      }
      if (sample == 0) fill = Block();
      fill.index = n >> 4;
      fill.sign_i |= uint32_t{sign[0]} << sample;
      fill.mag_i |= uint32_t{mag[0]} << sample;
      fill.sign_q |= uint32_t{sign[1]} << sample;
      fill.mag_q |= uint32_t{mag[1]} << sample;
      fill.blank |= uint32_t{blank} << sample;
      if (e.pps_fire && !fill.pps_valid) {
        fill.pps_valid = true;
        fill.pps_sample = sample;
      }
      if (sample == 15) due[cycle + kSweepDelay - 1] = fill;

      // Window end: servo step, then latch the statistics
      if (n % 1024 == 1023) {
        if (in.cfg.servo_enable && !in.cfg.one_bit) {
          if (occ > in.cfg.target) thresh = std::min(thresh + in.cfg.step, 4095);
          if (occ < in.cfg.target) thresh = std::max(thresh - in.cfg.step, 0);
        }
        occ_stat = occ;
        occ = 0;
        windows.push_back({occ_stat, thresh});
        for (int path = 0; path < 2; path++)
          for (int b = 0; b < 16; b++) {
            hist_stat[path][b] = hist[path][b];
            hist[path][b] = 0;
          }
      }
      count++;
      last_accept = cycle;
    }
    if (in.thresh_write) thresh = in.thresh_value;

    // Register window: answered in the next cycle, writes count from then on
    if (in.win_valid) {
      WinResponse r;
      const bool settled = cycle - last_accept > 8;
      auto ctrl = [](const NotchCfg& c) {
        return uint32_t{c.enable} | uint32_t{c.freeze} << 1 | uint32_t(c.pole) << 4 |
               uint32_t(c.step) << 8;
      };
      switch (in.win_addr) {
        case kWinNotch1Ctrl: r.rdata = ctrl(notch_cfg[0]); break;
        case kWinNotch2Ctrl: r.rdata = ctrl(notch_cfg[1]); break;
        case kWinNotch1Est: r.rdata = notch[0].estimate(); r.check_rdata = settled; r.error = in.win_write; break;
        case kWinNotch2Est: r.rdata = notch[1].estimate(); r.check_rdata = settled; r.error = in.win_write; break;
        case kWinBlankCtrl: r.rdata = uint32_t{blank_cfg.enable} | uint32_t(blank_cfg.holdoff) << 8; break;
        case kWinBlankThresh: r.rdata = uint32_t(blank_cfg.thresh); break;
        case kWinBlankCount: r.rdata = blank_count; r.check_rdata = settled; r.error = in.win_write; break;
        default: r.error = true; break;
      }
      if (r.error || in.win_write) r.rdata = 0;
      if (in.win_write && !r.error) {
        const uint32_t wd = in.win_wdata;
        NotchCfg c;
        c.enable = wd & 1;
        c.freeze = (wd >> 1) & 1;
        c.pole = (wd >> 4) & 7;
        c.step = (wd >> 8) & 15;
        if (in.win_addr == kWinNotch1Ctrl) notch_cfg[0] = c;
        if (in.win_addr == kWinNotch2Ctrl) notch_cfg[1] = c;
        if (in.win_addr == kWinBlankCtrl) {
          blank_cfg.enable = wd & 1;
          blank_cfg.holdoff = (wd >> 8) & 0xFF;
        }
        if (in.win_addr == kWinBlankThresh) blank_cfg.thresh = wd & 0x7FFF;
      }
      win_due[cycle + 1] = r;
    }

    if (e.pps_fire) {
      last_fire = cycle;
      pps_high_until = cycle + std::max<uint32_t>(in.pps_width, 1);
    }

    // Strobe arm, checked against sweeps started before this cycle
    Compare stb = stb_cmp;
    bool armed = stb_armed;
    if (in.stb_arm) {
      const bool late = !in.stb.on_pps && swept_any && (in.stb.compare >> 4) <= swept_last;
      const bool bad_period = !in.stb.on_pps && in.stb.periodic && in.stb.period < 16;
      e.stb_refused = late || bad_period;
      armed = !e.stb_refused;
      if (armed) stb = in.stb;
    } else if (in.stb_disarm) {
      armed = false;
    }

    // Block handed to tracking in this cycle, with its strobe
    auto it = due.find(cycle);
    if (it != due.end()) {
      e.block_valid = true;
      e.block = it->second;
      due.erase(it);
      const uint64_t k = e.block.index;
      const bool hit_compare = armed && !stb.on_pps && (stb.compare >> 4) == k;
      const bool hit_pps = armed && stb.on_pps && e.block.pps_valid;
      if (hit_compare || hit_pps) {
        e.strobe_sample = stb.on_pps ? e.block.pps_sample : static_cast<int>(stb.compare % 16);
        if (busy && !in.meas_done) {
          e.busy_refused = true;
        } else {
          e.strobe_taken = true;
          e.strobe_valid = true;
          e.strobe_index = strobe_count;
          strobe_count++;
          strobe_last = k * 16 + e.strobe_sample;
          busy = true;
        }
        if (hit_compare) {
          if (stb.periodic)
            stb.compare += stb.period;
          else
            armed = false;
        }
      }
      swept_any = true;
      swept_last = k;
    }
    if (in.meas_done && !e.strobe_taken) busy = false;
    stb_cmp = stb;
    stb_armed = armed;

    if (too_soon) proto_errors++;
    too_soon_last = too_soon;
    fire_last = e.pps_fire;
    return e;
  }
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    dut_ = new Vcsl_front;
    apply(Inputs());
  }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  std::mt19937_64 rng_;
  Vcsl_front* dut_;
  Model model_;
  Inputs hold_;  // levels the host keeps between cycles
  int64_t stb_arm_due_ = -1;
  int64_t pps_arm_due_ = -1;
  bool refused_last_[2] = {false, false};
  int64_t cycle_ = 0;
  static constexpr int64_t kCycleLimit = 8000000;
  int errors_ = 0;
  int y_out_of_range_ = 0;
  std::map<std::string, int> cover_;

  // Traffic
  bool traffic_ = true;
  int64_t next_valid_ = 0;
  int64_t bad_valid_ = -1;
  int gap_min_ = 10;
  int gap_max_ = 13;
  double proto_rate_ = 0.03;
  double dc_i_ = 1.3;
  double dc_q_ = -0.7;
  double sigma_ = 2.5;
  double tone_amp_[2] = {0, 0};
  double tone_freq_[2] = {0, 0};
  double pulse_rate_ = 0;

  // One-cycle pulses, by cycle
  std::multimap<int64_t, Inputs> pulses_;

  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  // Two tones, noise and occasional full-scale pulses, as 4-bit codes
  void draw_tones(int* code_i, int* code_q) {
    const double n = static_cast<double>(model_.count);
    double i = dc_i_ + std::normal_distribution<double>(0, sigma_)(rng_);
    double q = dc_q_ + std::normal_distribution<double>(0, sigma_)(rng_);
    for (int t = 0; t < 2; t++) {
      const double phase = 2 * M_PI * tone_freq_[t] * n;
      i += tone_amp_[t] * std::cos(phase);
      q += tone_amp_[t] * std::sin(phase);
    }
    if (chance(pulse_rate_)) {
      i = chance(0.5) ? 7 : -8;
      q = chance(0.5) ? 7 : -8;
    }
    *code_i = static_cast<int>(std::max(-8.0, std::min(7.0, std::round(i)))) & 15;
    *code_q = static_cast<int>(std::max(-8.0, std::min(7.0, std::round(q)))) & 15;
  }

  int draw(double mean) {
    double value = std::round(std::normal_distribution<double>(mean, sigma_)(rng_));
    value = std::max(-8.0, std::min(7.0, value));
    return static_cast<int>(value) & 15;
  }

  void fail(const char* what, uint64_t got, uint64_t want) {
    if (errors_ < 40)
      std::printf("cycle %lld: %s got 0x%llx want 0x%llx\n", static_cast<long long>(cycle_), what,
                  static_cast<unsigned long long>(got), static_cast<unsigned long long>(want));
    errors_++;
  }
  void check(const char* what, uint64_t got, uint64_t want) {
    if (got != want) fail(what, got, want);
  }

  void apply(const Inputs& in) {
    dut_->fe_valid = in.fe_valid;
    dut_->fe_i = in.fe_i & 15;
    dut_->fe_q = in.fe_q & 15;
    dut_->host_front_input_enable = in.input_enable;
    uint32_t cfg = 0;
    cfg |= uint32_t{in.cfg.one_bit} << kCfgOneBit;
    cfg |= uint32_t{in.cfg.dc_enable} << kCfgDcEnable;
    cfg |= uint32_t{in.cfg.servo_enable} << kCfgServoEnable;
    cfg |= uint32_t(in.cfg.dc_shift & 15) << kCfgDcShift;
    cfg |= uint32_t(in.cfg.target & 0xFFF) << kCfgTarget;
    cfg |= uint32_t(in.cfg.step & 0xFF) << kCfgStep;
    dut_->host_front_ic_cfg = cfg;
    dut_->host_front_thresh_write = in.thresh_write;
    dut_->host_front_thresh_value = in.thresh_value & 0xFFF;
    set_compare(dut_->host_front_pps_cmp, in.pps);
    dut_->host_front_pps_width = in.pps_width & 0xFFFFFF;
    dut_->host_front_pps_arm = in.pps_arm;
    dut_->host_front_pps_disarm = in.pps_disarm;
    set_compare(dut_->host_front_stb_cmp, in.stb);
    dut_->host_front_stb_arm = in.stb_arm;
    dut_->host_front_stb_disarm = in.stb_disarm;
    dut_->host_front_meas_done = in.meas_done;
    dut_->host_front_win_valid = in.win_valid;
    dut_->host_front_win_req = (uint64_t{in.win_write} << 42) |
                               (uint64_t(in.win_addr & 0x3FF) << 32) | in.win_wdata;
  }

  template <typename W>
  void set_compare(W& word, const Compare& cmp) {
    set_bits(word, kCmpCompare, 64, cmp.compare);
    set_bits(word, kCmpPeriod, 32, cmp.period);
    set_bits(word, kCmpPeriodic, 1, cmp.periodic);
    set_bits(word, kCmpOnPps, 1, cmp.on_pps);
  }

  void reset(int cycles) {
    // A falling edge on rst_n is needed, even for the first reset
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    y_out_of_range_ += model_.y_out_of_range;
    model_.reset();
    refused_last_[0] = refused_last_[1] = false;
    apply(hold_);
    for (int i = 0; i < cycles; i++) {
      dut_->clk = 0;
      dut_->eval();
      // Everything is back at its reset value while rst_n is low
      check_registers(true);
      check("pps_out in reset", dut_->pps_out, 0);
      check("block_valid in reset", dut_->front_track_block_valid, 0);
      dut_->clk = 1;
      dut_->eval();
      cycle_++;
    }
    dut_->clk = 0;
    dut_->eval();
    dut_->rst_n = 1;
    pulses_.clear();
    next_valid_ = cycle_;
    bad_valid_ = -1;
  }

  // Outputs that only move with flops and are settled once the last sample
  // has left the pipeline
  void check_registers(bool settled) {
    const Model& m = model_;
    check("sample_count", dut_->front_host_sample_count, m.count);
    check("pps_armed", dut_->front_host_pps_armed, m.pps_armed);
    check("stb_armed", dut_->front_host_stb_armed, m.stb_armed);
    check("strobe_count", dut_->front_host_strobe_count, m.strobe_count);
    check("strobe_last", dut_->front_host_strobe_last, m.strobe_last);
    check("proto_error", dut_->front_host_proto_error, m.too_soon_last);
    check("pps_pulse", dut_->front_host_pps_pulse, m.fire_last);
    const auto& stat = dut_->front_host_ic_stat;
    check("proto_errors", get_bits(stat, kStatProto, 32), m.proto_errors);
    if (!settled) return;
    check("thresh", get_bits(stat, kStatThresh, 12), m.thresh);
    check("occupancy", get_bits(stat, kStatOcc, 12), m.occ_stat);
    check("dc_i", get_bits(stat, kStatDcI, 16), static_cast<uint16_t>(m.acc[0] >> 8));
    check("dc_q", get_bits(stat, kStatDcQ, 16), static_cast<uint16_t>(m.acc[1] >> 8));
    for (int b = 0; b < 16; b++) {
      check("hist_i", get_bits(stat, kStatHistI + kHistW * b, kHistW), m.hist_stat[0][b]);
      check("hist_q", get_bits(stat, kStatHistQ + kHistW * b, kHistW), m.hist_stat[1][b]);
    }
  }

  Expected tick() {
    Inputs in = hold_;
    if (traffic_ && cycle_ == next_valid_) {
      in.fe_valid = true;
      if (tone_amp_[0] != 0 || tone_amp_[1] != 0 || pulse_rate_ != 0) {
        draw_tones(&in.fe_i, &in.fe_q);
      } else {
        in.fe_i = draw(dc_i_);
        in.fe_q = draw(dc_q_);
      }
    } else if (traffic_ && cycle_ == bad_valid_) {
      in.fe_valid = true;
      in.fe_i = uniform(0, 15);
      in.fe_q = uniform(0, 15);
    }
    auto range = pulses_.equal_range(cycle_);
    for (auto it = range.first; it != range.second; ++it) {
      const Inputs& p = it->second;
      in.thresh_write |= p.thresh_write;
      if (p.thresh_write) in.thresh_value = p.thresh_value;
      if (p.pps_arm) {
        in.pps_arm = true;
        in.pps = p.pps;
      }
      in.pps_disarm |= p.pps_disarm;
      if (p.stb_arm) {
        in.stb_arm = true;
        in.stb = p.stb;
      }
      in.stb_disarm |= p.stb_disarm;
      in.meas_done |= p.meas_done;
      if (p.win_valid) {
        in.win_valid = true;
        in.win_write = p.win_write;
        in.win_addr = p.win_addr;
        in.win_wdata = p.win_wdata;
      }
    }
    pulses_.erase(range.first, range.second);

    apply(in);
    dut_->clk = 0;
    dut_->eval();

    const bool settled = cycle_ - model_.last_accept > 8;
    const bool busy_before = model_.busy;
    check_registers(settled);
    const Expected e = model_.step(in, cycle_);

    // The refusals are registered on their way to the host
    check("pps_refused", dut_->front_host_pps_refused, refused_last_[0]);
    check("stb_refused", dut_->front_host_stb_refused, refused_last_[1]);
    refused_last_[0] = e.pps_refused;
    refused_last_[1] = e.stb_refused;
    check("pps_out", dut_->pps_out, e.pps_out);
    check("block_valid", dut_->front_track_block_valid, e.block_valid);
    check("strobe_taken", dut_->front_host_strobe_taken, e.strobe_taken);
    check("busy_refused", dut_->front_host_strobe_busy_refused, e.busy_refused);
    const uint64_t strobe = dut_->front_track_strobe;
    check("strobe.valid", (strobe >> kStrobeValid) & 1, e.strobe_valid);
    if (e.block_valid) {
      const auto& blk = dut_->front_track_block;
      check("block.index", get_bits(blk, kBlockIndex, 60), e.block.index);
      check("block.sign_i", get_bits(blk, kBlockSignI, 16), e.block.sign_i);
      check("block.mag_i", get_bits(blk, kBlockMagI, 16), e.block.mag_i);
      check("block.sign_q", get_bits(blk, kBlockSignQ, 16), e.block.sign_q);
      check("block.mag_q", get_bits(blk, kBlockMagQ, 16), e.block.mag_q);
      check("block.blank", get_bits(blk, kBlockBlank, 16), e.block.blank);
      if (e.block.blank) cover_["blocks with blanked samples"]++;
      cover_["blocks"]++;
    }
    if (e.strobe_valid) {
      check("strobe.sample", (strobe >> kStrobeSample) & 15, e.strobe_sample);
      check("strobe.index", strobe & 0xFFFFFFFFu, e.strobe_index);
      cover_["strobes taken"]++;
    }
    if (e.busy_refused) cover_["strobes refused busy"]++;
    if (e.strobe_valid && model_.stb_cmp.on_pps) cover_["strobe on pps"]++;
    if (e.stb_refused && in.stb.periodic && in.stb.period < 16) cover_["strobe period 15 refused"]++;
    if (e.strobe_taken && busy_before) cover_["meas_done with strobe"]++;
    if (e.pps_fire) cover_["pps"]++;
    if (e.accept && in.thresh_write) cover_["thresh write at accept"]++;
    if (e.accept && in.win_valid && in.win_write) cover_["window write at accept"]++;

    // Acquisition tap and window answers of this cycle
    {
      auto acq = model_.acq_due.find(cycle_);
      check("acq_valid", dut_->front_acq_valid, acq != model_.acq_due.end());
      if (acq != model_.acq_due.end()) {
        const auto& tap = dut_->front_acq_sample;
        check("acq.count", get_bits(tap, 29, 64), acq->second.count);
        check("acq.i", get_bits(tap, 15, 14), static_cast<uint64_t>(acq->second.i) & 0x3FFF);
        check("acq.q", get_bits(tap, 1, 14), static_cast<uint64_t>(acq->second.q) & 0x3FFF);
        check("acq.blank", get_bits(tap, 0, 1), acq->second.blank);
        model_.acq_due.erase(acq);
      }
      auto win = model_.win_due.find(cycle_);
      check("win_done", dut_->front_host_win_done, win != model_.win_due.end());
      if (win != model_.win_due.end()) {
        const uint64_t rsp = dut_->front_host_win_rsp;
        check("win.error", (rsp >> 32) & 1, win->second.error);
        if (win->second.check_rdata) {
          check("win.rdata", rsp & 0xFFFFFFFFu, win->second.rdata);
        } else {
          cover_["window reads skipped as unsettled"]++;
        }
        if (win->second.error) cover_["window errors"]++;
        model_.win_due.erase(win);
      }
    }

    // Traffic plan
    if (e.accept) {
      next_valid_ = cycle_ + uniform(gap_min_, gap_max_);
      bad_valid_ = chance(proto_rate_) ? cycle_ + uniform(1, kSampleCycles - 1) : -1;
    } else if (traffic_ && cycle_ == next_valid_) {
      next_valid_ = cycle_ + uniform(1, 4);
    }
    if (in.fe_valid && in.input_enable && !e.accept) cover_["protocol errors"]++;

    dut_->clk = 1;
    dut_->eval();
    cycle_++;

    // Cycle watchdog: a run that lost step with the model, or waits on an
    // output that never comes, ends here rather than at a wall-clock limit
    if (errors_ >= 1000 || cycle_ > kCycleLimit) {
      std::printf("watchdog at cycle %lld with %d errors\nFAIL\n", static_cast<long long>(cycle_), errors_);
      std::exit(1);
    }
    return e;
  }

  void run(int64_t cycles) {
    for (int64_t i = 0; i < cycles; i++) tick();
  }

  // The host writes a strobe or PPS compare and period in earlier
  // transactions than the arm, and the front end reads them a cycle late, so
  // they are held from now on and an arm must lie at least one cycle ahead
  void pulse(int64_t at, const Inputs& p) {
    if (p.pps_arm) {
      if (at <= cycle_ || pps_arm_due_ >= cycle_) {
        std::printf("cycle %lld: PPS arm at %lld scheduled too close\n",
                    static_cast<long long>(cycle_), static_cast<long long>(at));
        errors_++;
      }
      hold_.pps.compare = p.pps.compare;
      hold_.pps.period = p.pps.period;
      pps_arm_due_ = at;
    }
    if (p.stb_arm) {
      if (at <= cycle_ || stb_arm_due_ >= cycle_) {
        std::printf("cycle %lld: strobe arm at %lld scheduled too close\n",
                    static_cast<long long>(cycle_), static_cast<long long>(at));
        errors_++;
      }
      hold_.stb.compare = p.stb.compare;
      hold_.stb.period = p.stb.period;
      stb_arm_due_ = at;
    }
    pulses_.insert({at, p});
  }

  // Cycle in which the next block is handed over, or -1
  int64_t next_block_cycle() const {
    return model_.due.empty() ? -1 : model_.due.begin()->first;
  }
  uint64_t next_block_index() const { return model_.due.begin()->second.index; }

  void run_until_block_pending() {
    while (model_.due.empty()) tick();
  }
};

// Runs until the last sample of a servo window is three cycles away, and
// returns the cycle of its accept
int64_t window_last_cycle(Bench& bench) {
  while (!(bench.model_.count % 1024 == 1023 && bench.cycle_ + 3 == bench.next_valid_)) bench.tick();
  return bench.next_valid_;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
  }
  std::printf("seed %llu\n", static_cast<unsigned long long>(seed));
  Bench bench(seed);
  Inputs& hold = bench.hold_;

  // Reset, with a sample in the first cycle after it
  bench.reset(4);
  {
    const Expected e = bench.tick();
    if (e.accept) bench.cover_["accept in first cycle after reset"]++;
  }

  // Random samples with a DC offset, servo converging from the reset threshold
  hold.cfg.servo_enable = true;
  hold.cfg.step = 8;
  bench.run(1200000);
  {
    // The occupancy moves in steps of whole input levels, so the servo ends
    // up dithering across the target rather than sitting on it
    const auto& w = bench.model_.windows;
    int occ_min = 4096, occ_max = 0, thresh_min = 4096, thresh_max = 0;
    for (size_t i = w.size() - 20; i < w.size(); i++) {
      occ_min = std::min(occ_min, w[i].first);
      occ_max = std::max(occ_max, w[i].first);
      thresh_min = std::min(thresh_min, w[i].second);
      thresh_max = std::max(thresh_max, w[i].second);
    }
    std::printf("servo: %zu windows, last 20: occupancy %d to %d, thresh %d to %d, target %d\n",
                w.size(), occ_min, occ_max, thresh_min, thresh_max, hold.cfg.target);
    if (occ_min > hold.cfg.target || occ_max < hold.cfg.target ||
        thresh_max - thresh_min > 12 * hold.cfg.step) {
      std::printf("servo did not converge\n");
      bench.errors_++;
    }
    const int dc = static_cast<int16_t>(get_bits(bench.dut_->front_host_ic_stat, kStatDcI, 16));
    std::printf("dc_i %d for an offset of %.1f LSB\n", dc, bench.dc_i_);
    if (std::abs(dc - static_cast<int>(bench.dc_i_ * 256)) > 40) {
      std::printf("DC estimate of I far from the offset\n");
      bench.errors_++;
    }
  }

  // Setup changes between samples
  hold.cfg.dc_shift = 4;
  bench.run(30000);
  hold.cfg.dc_enable = false;
  bench.run(20000);
  hold.cfg.dc_enable = true;
  hold.cfg.dc_shift = 0;
  bench.run(15000);
  hold.cfg.dc_shift = 15;
  hold.cfg.one_bit = true;
  bench.run(25000);
  hold.cfg.one_bit = false;
  hold.cfg.dc_shift = 7;
  hold.cfg.step = 255;
  hold.cfg.target = 2000;
  bench.run(60000);
  hold.cfg.target = 0;
  bench.run(60000);
  hold.cfg.target = 676;
  hold.cfg.step = 8;

  // Threshold writes around window ends, from the accept cycle of the last
  // sample to a few cycles after it
  for (int offset = -2; offset <= 6; offset++) {
    const int64_t last = window_last_cycle(bench);
    Inputs p;
    p.thresh_write = true;
    p.thresh_value = bench.uniform(0, 4095);
    bench.pulse(last + offset, p);
    bench.run(30);
    bench.cover_["thresh write near window end"]++;
  }
  for (int i = 0; i < 200; i++) {
    Inputs p;
    p.thresh_write = true;
    p.thresh_value = bench.uniform(0, 1200);
    bench.pulse(std::max(bench.cycle_, bench.next_valid_ - bench.uniform(0, 1)), p);
    bench.run(bench.uniform(20, 3000));
  }

  // PPS one-shot in the future
  hold.pps_width = 7;
  {
    Inputs p;
    p.pps_arm = true;
    p.pps.compare = bench.model_.count + 5;
    bench.pulse(bench.cycle_ + 1, p);
    bench.run(200);
  }

  // PPS arm in the cycle its sample is accepted: refused
  for (int i = 0; i < 5; i++) {
    Inputs p;
    p.pps_arm = true;
    p.pps.compare = bench.model_.count;
    const int64_t at = bench.next_valid_;
    bench.pulse(at, p);
    while (bench.cycle_ <= at) {
      const Expected e = bench.tick();
      if (e.pps_refused && e.accept) bench.cover_["pps refused at accept cycle"]++;
    }
    bench.run(40);
  }

  // PPS arm one cycle before its sample is accepted: taken
  for (int i = 0; i < 5; i++) {
    bench.run(bench.uniform(3, 30));
    while (bench.next_valid_ - bench.cycle_ < 2) bench.tick();
    Inputs p;
    p.pps_arm = true;
    p.pps.compare = bench.model_.count;
    const int64_t at = bench.next_valid_ - 1;
    bench.pulse(at, p);
    while (bench.cycle_ <= at + 1) {
      const Expected e = bench.tick();
      if (e.pps_fire && bench.cycle_ == at + 2) bench.cover_["pps fires cycle after arm"]++;
    }
    bench.run(40);
  }

  // Periodic PPS, then width 0 and a width longer than the period
  {
    Inputs p;
    p.pps_arm = true;
    p.pps.compare = bench.model_.count + 3;
    p.pps.periodic = true;
    p.pps.period = 37;
    hold.pps_width = 3;
    bench.pulse(bench.cycle_ + 1, p);
    bench.run(3000);
    hold.pps_width = 0;
    bench.run(3000);
    hold.pps_width = 1000;
    bench.run(5000);
    hold.pps_width = 20;
    // Disarm in the accept cycle of the next PPS sample: no pulse
    while (!(bench.model_.pps_cmp.compare == bench.model_.count &&
             bench.next_valid_ > bench.cycle_ + 1))
      bench.tick();
    Inputs d;
    d.pps_disarm = true;
    const int64_t at = bench.next_valid_;
    bench.pulse(at, d);
    while (bench.cycle_ <= at) {
      const Expected e = bench.tick();
      if (e.accept && !e.pps_fire && !bench.model_.pps_armed) bench.cover_["pps disarmed at its sample"]++;
    }
    bench.run(2000);
  }

  // Strobe armed in the block_valid cycle of its own block: taken
  for (int i = 0; i < 4; i++) {
    bench.run_until_block_pending();
    const int64_t at = bench.next_block_cycle();
    Inputs p;
    p.stb_arm = true;
    p.stb.compare = bench.next_block_index() * 16 + bench.uniform(0, 15);
    bench.pulse(at, p);
    while (bench.cycle_ <= at) {
      const Expected e = bench.tick();
      if (e.strobe_taken && e.block_valid && bench.cycle_ == at + 1)
        bench.cover_["strobe armed in its block_valid cycle"]++;
    }
    Inputs done;
    done.meas_done = true;
    bench.pulse(bench.cycle_ + bench.uniform(5, 500), done);
    bench.run(600);
  }

  // Strobe armed in the cycle after that: refused
  for (int i = 0; i < 4; i++) {
    bench.run_until_block_pending();
    const int64_t at = bench.next_block_cycle() + 1;
    Inputs p;
    p.stb_arm = true;
    p.stb.compare = bench.next_block_index() * 16 + bench.uniform(0, 15);
    bench.pulse(at, p);
    while (bench.cycle_ <= at) {
      const Expected e = bench.tick();
      if (e.stb_refused) bench.cover_["strobe refused after sweep start"]++;
    }
    bench.run(200);
  }

  // Periodic strobes: period 15 refused, 16 and 40 taken, busy buffer
  {
    Inputs p;
    p.stb_arm = true;
    p.stb.compare = bench.model_.count + 100;
    p.stb.periodic = true;
    p.stb.period = 15;
    bench.pulse(bench.cycle_ + 1, p);
    bench.run(2);
    p.stb.period = 40;
    bench.pulse(bench.cycle_ + 1, p);
    bench.run(20000);  // no measurement done: every strobe after the first is refused
    for (int i = 0; i < 30; i++) {
      Inputs done;
      done.meas_done = true;
      bench.pulse(bench.cycle_ + bench.uniform(1, 800), done);
      bench.run(1000);
    }
    // meas_done in the block_valid cycle frees the buffer for that strobe.
    // Each strobe taken here leaves the buffer busy for the next one.
    for (int i = 0; i < 6; i++) {
      bench.run(bench.uniform(1, 200));
      bench.run_until_block_pending();
      const int64_t at = bench.next_block_cycle();
      Inputs one;
      one.stb_arm = true;
      one.stb.compare = bench.next_block_index() * 16 + bench.uniform(0, 15);
      bench.pulse(bench.cycle_ + 1, one);
      if (i > 0) {
        Inputs done;
        done.meas_done = true;
        bench.pulse(at, done);
      }
      while (bench.cycle_ <= at) bench.tick();
    }
    p.stb.period = 16;
    p.stb.compare = bench.model_.count + 100;
    bench.pulse(bench.cycle_ + 1, p);
    for (int i = 0; i < 40; i++) {
      Inputs done;
      done.meas_done = true;
      bench.pulse(bench.cycle_ + bench.uniform(1, 300), done);
      bench.run(bench.uniform(100, 400));
    }
    // Disarm in a block_valid cycle
    bench.run_until_block_pending();
    Inputs d;
    d.stb_disarm = true;
    const int64_t at = bench.next_block_cycle();
    bench.pulse(at, d);
    while (bench.cycle_ < at) bench.tick();
    const bool armed = bench.model_.stb_armed;
    const Expected e = bench.tick();
    if (armed && e.block_valid && !e.strobe_valid && !e.busy_refused)
      bench.cover_["strobe disarmed in block_valid cycle"]++;
    bench.run(400);
  }

  // Strobes on PPS
  {
    Inputs p;
    p.pps_arm = true;
    p.pps.compare = bench.model_.count + 20;
    p.pps.periodic = true;
    p.pps.period = 53;
    bench.pulse(bench.cycle_ + 1, p);
    Inputs s;
    s.stb_arm = true;
    s.stb.on_pps = true;
    s.stb.compare = 0;
    bench.pulse(bench.cycle_ + 2, s);
    for (int i = 0; i < 60; i++) {
      Inputs done;
      done.meas_done = true;
      bench.pulse(bench.cycle_ + bench.uniform(1, 700), done);
      bench.run(bench.uniform(300, 900));
    }
  }

  // Notch filters and the blanker on two tones, noise and pulses
  {
    auto access = [&](bool write, int addr, uint32_t data, int64_t at) {
      Inputs p;
      p.win_valid = true;
      p.win_write = write;
      p.win_addr = addr;
      p.win_wdata = data;
      bench.pulse(at, p);
    };
    auto write = [&](int addr, uint32_t data) {
      access(true, addr, data, bench.cycle_);
      bench.run(2);
    };
    // Reads nine cycles after an accept, when every count has settled
    auto settled_read = [&](int addr) {
      while (bench.cycle_ != bench.model_.last_accept + 9) bench.tick();
      access(false, addr, 0, bench.cycle_);
      bench.run(2);
      bench.cover_["settled window reads"]++;
    };
    auto report_estimate = [&](int notch, double freq) {
      const Notch& n = bench.model_.notch[notch];
      const double angle = std::atan2(double(n.z_i), double(n.z_r)) / (2 * M_PI);
      double error = angle - freq;
      error -= std::round(error);
      std::printf("notch %d: z = (%lld, %lld), %.4f cycle per sample for a tone at %.4f\n",
                  notch + 1, static_cast<long long>(n.z_r), static_cast<long long>(n.z_i), angle,
                  freq);
      if (std::fabs(error) > 0.01) {
        std::printf("notch %d did not converge on its tone\n", notch + 1);
        bench.errors_++;
      }
    };
    const uint32_t notch_on = 1u | 4u << 4 | 8u << 8;
    bench.sigma_ = 0.8;
    bench.dc_i_ = 0.3;
    bench.dc_q_ = -0.2;
    bench.tone_amp_[0] = 4.0;
    bench.tone_freq_[0] = 2.0 / 38.4;
    write(kWinNotch1Ctrl, notch_on);
    bench.run(100000);
    settled_read(kWinNotch1Est);
    report_estimate(0, bench.tone_freq_[0]);

    bench.tone_amp_[1] = 2.5;
    bench.tone_freq_[1] = -5.0 / 38.4;
    write(kWinNotch2Ctrl, 1u | 5u << 4 | 9u << 8);
    bench.run(150000);
    settled_read(kWinNotch2Est);
    report_estimate(1, bench.tone_freq_[1]);

    // Freeze, pole and step changes, bypass and restart
    write(kWinNotch1Ctrl, notch_on | 2u);
    bench.run(20000);
    write(kWinNotch1Ctrl, 1u | 0u << 4 | 3u << 8);
    bench.run(20000);
    write(kWinNotch1Ctrl, 1u | 7u << 4 | 12u << 8);
    bench.run(20000);
    write(kWinNotch1Ctrl, 0);
    bench.run(5000);
    settled_read(kWinNotch1Est);
    write(kWinNotch1Ctrl, notch_on);
    bench.run(30000);

    // A strong tone whose sign flips now and then, with the widest pole and
    // no adaptation shift, drives the estimate into its upper limit. The
    // outputs and the reads must still follow the model there.
    {
      const double amp = bench.tone_amp_[0];
      const double freq = bench.tone_freq_[0];
      const Notch& n = bench.model_.notch[0];
      const int64_t high_before = n.saturated_high;
      const int64_t low_before = n.saturated_low;
      bench.tone_amp_[0] = 7.0;
      bench.tone_freq_[0] = 0.2 / 38.4;
      write(kWinNotch1Ctrl, 1u | 7u << 4 | 0u << 8);
      for (int k = 0; k < 40; k++) {
        bench.run(bench.uniform(100, 1500));
        bench.tone_amp_[0] = -bench.tone_amp_[0];
        settled_read(kWinNotch1Est);
      }
      std::printf("notch 1 saturation: %lld updates at the top, %lld at the bottom\n",
                  static_cast<long long>(n.saturated_high - high_before),
                  static_cast<long long>(n.saturated_low - low_before));
      bench.cover_["notch estimate saturated high"] += n.saturated_high - high_before;
      bench.tone_amp_[0] = amp;
      bench.tone_freq_[0] = freq;
      write(kWinNotch1Ctrl, 0);
      bench.run(2000);
      write(kWinNotch1Ctrl, notch_on);
      bench.run(30000);
    }

    // Blanker on pulses, with hold-off 0, 3 and 255
    bench.pulse_rate_ = 0.003;
    write(kWinBlankThresh, 2800);
    write(kWinBlankCtrl, 1u | 3u << 8);
    bench.run(100000);
    write(kWinBlankCtrl, 1u);
    bench.run(50000);
    write(kWinBlankCtrl, 1u | 255u << 8);
    bench.run(50000);
    settled_read(kWinBlankCount);
    std::printf("blanker: %d samples blanked\n", bench.model_.blanked);

    // Random accesses at every offset around the accepts, with bad offsets
    const int addresses[] = {kWinNotch1Ctrl, kWinNotch1Est, kWinNotch2Ctrl, kWinNotch2Est,
                             kWinBlankCtrl,  kWinBlankThresh, kWinBlankCount, 0x1C,
                             0x20,           0x02,           0x3FC};
    for (int k = 0; k < 600; k++) {
      const int addr = addresses[bench.uniform(0, 10)];
      const bool is_write = bench.chance(0.5);
      uint32_t data = static_cast<uint32_t>(bench.rng_());
      if (addr == kWinBlankCtrl && bench.chance(0.3)) data &= ~1u;
      if (addr == kWinBlankThresh) data = bench.uniform(1500, 9000);
      const int64_t at = std::max(bench.cycle_, bench.next_valid_ + bench.uniform(-3, 3));
      access(is_write, addr, data, at);
      while (bench.cycle_ <= at + 1) bench.tick();
      bench.run(bench.uniform(0, 400));
    }

    // Everything off again
    write(kWinNotch1Ctrl, 0);
    write(kWinNotch2Ctrl, 0);
    write(kWinBlankCtrl, 0);
    write(kWinBlankThresh, 0x7FFF);
    bench.tone_amp_[0] = bench.tone_amp_[1] = 0;
    bench.pulse_rate_ = 0;
    bench.sigma_ = 2.5;
    bench.dc_i_ = 1.3;
    bench.dc_q_ = -0.7;
    bench.run(20000);
  }

  // Input disabled for a while, then random traffic with a short gap range
  hold.input_enable = false;
  bench.run(5000);
  hold.input_enable = true;
  bench.gap_max_ = 10;
  bench.run(20000);
  bench.gap_max_ = 13;

  // Reset in mid-traffic, with a block on its way, the PPS and strobe armed
  // and, the first time, pps_out high
  for (int i = 0; i < 3; i++) {
    bench.run_until_block_pending();
    bench.run(bench.uniform(1, 30));
    if (i == 0) {
      while (!bench.dut_->pps_out) bench.tick();
      bench.cover_["reset with pps_out high"]++;
    }
    bench.reset(bench.uniform(1, 5));
    const Expected e = bench.tick();
    if (e.accept) bench.cover_["accept in first cycle after reset"]++;
    bench.cover_["reset in mid-traffic"]++;
    bench.run(50000);
  }

  bench.run(100);
  bench.y_out_of_range_ += bench.model_.y_out_of_range;
  if (bench.y_out_of_range_ != 0) {
    std::printf("model: %d conditioned values beyond 3,840\n", bench.y_out_of_range_);
    bench.errors_++;
  }
  const char* needed[] = {"blocks",
                          "strobes taken",
                          "strobes refused busy",
                          "pps",
                          "protocol errors",
                          "thresh write at accept",
                          "thresh write near window end",
                          "pps refused at accept cycle",
                          "pps fires cycle after arm",
                          "strobe armed in its block_valid cycle",
                          "strobe refused after sweep start",
                          "meas_done with strobe",
                          "strobe on pps",
                          "strobe period 15 refused",
                          "pps disarmed at its sample",
                          "strobe disarmed in block_valid cycle",
                          "accept in first cycle after reset",
                          "reset in mid-traffic",
                          "reset with pps_out high",
                          "blocks with blanked samples",
                          "window write at accept",
                          "window errors",
                          "settled window reads",
                          "window reads skipped as unsettled",
                          "notch estimate saturated high"};
  for (const char* name : needed) {
    std::printf("cover %-40s %d\n", name, bench.cover_[name]);
    if (bench.cover_[name] == 0) bench.errors_++;
  }
  std::printf("%lld cycles, %d errors\n", static_cast<long long>(bench.cycle_), bench.errors_);
  std::printf("%s\n", bench.errors_ == 0 ? "PASS" : "FAIL");
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write("coverage.dat");
#endif
  return bench.errors_ == 0 ? 0 : 1;
}
