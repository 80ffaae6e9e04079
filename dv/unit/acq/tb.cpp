// Unit test of csl_acq against csl::AcqModel and the signal generator
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "csl_coverage.h"
#include "Vcsl_acq_unit_tb.h"
#include "acq_env.h"
#include "csl_setup_fields.h"
#include "verilated.h"

namespace {

using csl::AcqJob;
using csl::AcqModel;
using csl::AcqPeak;
using csl::AcqResult;
using csl::AcqSample;
using csl::AcqStart;
namespace acq = csl::acq;
namespace acqenv = csl::acqenv;

constexpr int kSampleCycles = 10;
constexpr int kCodeWords = 4096;
constexpr uint64_t kSearchBudget = 1900000;
constexpr uint64_t kSearchSampleCycles = uint64_t(21) * 4 * 20460;
constexpr int kDcShift = 10;
// Ten time constants of the DC estimate
constexpr uint64_t kSettleCycles = uint64_t(10) * (1 << kDcShift) * kSampleCycles;

enum TrackResult { ACCEPTED = 0, BAD_CHANNEL = 1, BUSY = 2, LATE = 3, NOT_RUNNING = 4,
                   BAD_FIELD = 5, STOPPED = 6 };

using csl::setup_bits;

template <typename W>
std::vector<uint32_t> wide_bits(const W &word, int lsb, int width) {
  std::vector<uint32_t> value((width + 31) / 32, 0);
  for (int i = 0; i < width; ++i) {
    const int bit = lsb + i;
    if ((word[bit / 32] >> (bit % 32)) & 1u) value[i / 32] |= 1u << (i % 32);
  }
  return value;
}

// Expected setup of a handover start, field by field (32-bit words, low first)
std::vector<std::pair<std::string, std::vector<uint32_t>>> expected_setup(const AcqStart &start) {
  std::vector<std::pair<std::string, std::vector<uint32_t>>> fields;
  const AcqJob &job = start.job;
  const csl::AcqTemplate &t = start.templ;
  fields.push_back({"shape.enable", {t.shape & 1}});
  fields.push_back({"shape.first", {(t.shape >> 8) & 0xFF}});
  fields.push_back({"shape.step", {(t.shape >> 16) & 0x3F}});
  for (int g = 1; g >= 0; --g) {
    const csl::AcqLfsr &lfsr = job.lfsr[g];
    const std::string prefix = "lfsr" + std::to_string(g) + ".";
    fields.push_back({prefix + "taps", {lfsr.taps}});
    fields.push_back({prefix + "init", {lfsr.init}});
    fields.push_back({prefix + "mask_pilot", {lfsr.mask_pilot}});
    fields.push_back({prefix + "mask_data", {lfsr.mask_data}});
    fields.push_back({prefix + "short_len", {lfsr.short_len}});
    fields.push_back({prefix + "stages", {lfsr.stages}});
    fields.push_back({prefix + "galois", {lfsr.galois ? 1u : 0u}});
    fields.push_back({prefix + "epoch_reset", {lfsr.epoch_reset ? 1u : 0u}});
  }
  fields.push_back({"pilot_mem", {job.pilot_mem ? 1u : 0u}});
  fields.push_back({"data_mem", {job.data_mem ? 1u : 0u}});
  fields.push_back({"mux", {0}});
  fields.push_back({"boc_log2", {job.unit_log2()}});
  fields.push_back({"mem_base_pilot", {job.mem_base_pilot}});
  fields.push_back({"mem_base_data", {job.mem_base_data}});
  fields.push_back({"code_len", {job.code_len}});
  fields.push_back({"sec_pilot", {t.sec_pilot[0], t.sec_pilot[1], t.sec_pilot[2], t.sec_pilot[3]}});
  fields.push_back({"sec_pilot_len", {t.sec_ctrl & 0xFF}});
  fields.push_back({"sec_pilot_init", {(t.sec_ctrl >> 8) & 0x7F}});
  fields.push_back({"sec_data", {t.sec_data[0], t.sec_data[1], t.sec_data[2], t.sec_data[3]}});
  fields.push_back({"sec_data_len", {(t.sec_ctrl >> 16) & 0xFF}});
  fields.push_back({"sec_data_init", {(t.sec_ctrl >> 24) & 0x7F}});
  fields.push_back({"offset_early", {t.corr & 0x1F}});
  fields.push_back({"offset_very_early", {(t.corr >> 8) & 0x1F}});
  fields.push_back({"interval_epochs", {t.interval & 0x1F}});
  fields.push_back({"align", {(t.interval >> 8) & 3}});
  fields.push_back({"sum_shift", {(t.interval >> 12) & 3}});
  fields.push_back({"one_bit", {(t.interval >> 16) & 1}});
  fields.push_back({"loop_cfg", std::vector<uint32_t>(t.loop.begin(), t.loop.end())});
  fields.push_back({"sync_cfg", {t.sync & 0xFFFF}});
  return fields;
}

struct Command {
  uint64_t cycle = 0;
  int op = 0;
  uint32_t channel = 0;
  uint64_t start_block = 0;
  uint32_t carr_phase = 0, carr_freq = 0, code_rate = 0, code_frac = 0, code_chip = 0;
  std::vector<std::pair<std::string, std::vector<uint32_t>>> setup;
};

// What a job's run produced at the ports and in the result registers
struct Outcome {
  bool done = false;
  uint64_t push_cycle = 0;
  uint64_t push_count = 0;
  uint64_t done_cycle = 0;
  uint32_t capture_cycles = 0;
  uint32_t search_cycles = 0;
  AcqResult expected;
  uint32_t peak_hypothesis = 0;
  uint32_t peak_bin = 0;
  bool detected = false;
};

class Bench {
 public:
  Bench(uint64_t seed, int argc, char **argv) : random_(seed), generator_(seed * 7919 + 1) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    dut_ = std::make_unique<Vcsl_acq_unit_tb>(context_.get());
    code_mem_.assign(kCodeWords, 0);
    generator_.sigma = 1.0;
    generator_.scale = 2.0;
    generator_.mid_rise = true;
  }

  ~Bench() { csl_coverage_write(context_.get()); }

  int errors = 0;
  uint64_t cycle = 0;

  void fail(const std::string &what) {
    ++errors;
    std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
    std::fflush(stdout);
  }

  template <typename A, typename B>
  void check_eq(const std::string &what, A actual, B expected) {
    if (!(actual == static_cast<A>(expected))) {
      fail(what + ": got " + std::to_string((unsigned long long)actual) + " (0x" + hex(actual) +
           "), expected " + std::to_string((unsigned long long)expected) + " (0x" +
           hex(static_cast<A>(expected)) + ")");
    }
  }

  static std::string hex(uint64_t value) {
    char text[24];
    std::snprintf(text, sizeof text, "%llx", (unsigned long long)value);
    return text;
  }

  // Second peak list, fed with chosen cells

  struct Ranking {
    std::array<AcqPeak, acq::kPeaks> peaks{};
    uint64_t floor = 0;
    bool done = false;
  };

  // Every cell of a search, one a cycle in search order
  Ranking rank_cells(const AcqJob &job, const std::vector<std::vector<uint32_t>> &powers) {
    list_period_ = uint32_t(job.hypotheses());
    list_sep_hyps_ = job.separation_hypotheses;
    list_sep_bins_ = job.separation_bins;
    list_clear_ = true;
    step();
    list_clear_ = false;
    for (uint32_t b = 0; b < powers.size(); ++b) {
      for (uint32_t h = 0; h < job.hypotheses(); ++h) {
        list_valid_ = true;
        list_last_ = b + 1 == powers.size() && h + 1 == job.hypotheses();
        list_hyp_ = h;
        list_bin_ = b;
        list_power_ = powers[b][h];
        step();
      }
    }
    list_valid_ = false;
    list_last_ = false;

    Ranking ranking;
    for (int n = 0; n < 20 && !ranking.done; ++n) {
      step();
      ranking.done = dut_->out_list_done;
    }
    constexpr int kPeakBits = 15 + 6 + 32;
    for (int k = 0; k < acq::kPeaks; ++k) {
      const int lsb = kPeakBits * k;
      ranking.peaks[k].power = wide_bits(dut_->out_list_peaks, lsb, 32)[0];
      ranking.peaks[k].bin = wide_bits(dut_->out_list_peaks, lsb + 32, 6)[0];
      ranking.peaks[k].hypothesis = wide_bits(dut_->out_list_peaks, lsb + 38, 15)[0];
    }
    ranking.floor = dut_->out_list_floor;
    return ranking;
  }

  // Signal and samples

  csl::siggen::Generator &generator() { return generator_; }
  uint64_t next_count() const { return base_count_ + generated_; }
  // The generator counts its samples from 0
  uint64_t generator_index(uint64_t count) const { return count - base_count_; }
  void set_base_count(uint64_t count) { base_count_ = count; }

  AcqSample sample_at(uint64_t count) {
    if (count < base_count_) throw std::runtime_error("sample before the first one fed");
    while (count >= base_count_ + history_i_.size()) generate_more();
    const size_t index = size_t(count - base_count_);
    return AcqSample{history_i_[index], history_q_[index], history_blank_[index] != 0};
  }

  // Share of samples fed with the blank bit set
  double blank_rate = 0.0;

  // Code SRAM and the start command port

  std::vector<uint32_t> &code_mem() { return code_mem_; }
  int code_delay_min = 1;
  int code_delay_max = 3;
  int cmd_delay = 5;
  int cmd_result = ACCEPTED;
  std::vector<Command> commands;
  uint64_t code_reads = 0;
  uint64_t done_pulses = 0;

  int setup_width() const { return dut_->out_setup_bits; }
  bool code_req() const { return dut_->acq_track_code_req; }
  bool cmd_valid() const { return dut_->acq_track_cmd_valid; }

  // Clock

  void step() {
    drive();
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    ++cycle;
    observe();
    if (context_->gotError() && !assertion_reported_) {
      assertion_reported_ = true;
      fail("an assertion failed");
    }
  }

  void run(uint64_t cycles) {
    for (uint64_t n = 0; n < cycles; ++n) step();
  }

  void reset(int cycles) {
    dut_->rst_n = 0;
    in_reset_ = true;
    code_pending_ = -1;
    cmd_pending_ = -1;
    win_pending_ = false;
    for (int n = 0; n < cycles; ++n) {
      step();
      if (dut_->acq_track_code_req) fail("code request during reset");
      if (dut_->acq_track_cmd_valid) fail("start command during reset");
      if (dut_->acq_host_win_done) fail("window done during reset");
      if (dut_->acq_host_done) fail("result pulse during reset");
    }
    dut_->rst_n = 1;
    in_reset_ = false;
    model.reset();
  }

  // Register window: valid for one cycle, done in the next

  bool window(bool write, uint16_t offset, uint32_t wdata, uint32_t &rdata) {
    win_pending_ = true;
    win_write_ = write;
    win_addr_ = offset;
    win_wdata_ = wdata;
    step();
    win_pending_ = false;
    if (!dut_->acq_host_win_done) {
      fail("window request at 0x" + hex(0x800 + offset) + " not answered in the next cycle");
      for (int n = 0; n < 1000 && !dut_->acq_host_win_done; ++n) step();
      if (!dut_->acq_host_win_done) throw std::runtime_error("window never answered");
    }
    rdata = dut_->out_win_rdata;
    const bool error = dut_->out_win_error;
    // One idle cycle between requests, so valid never meets its own done
    step();
    return error;
  }

  // Writes in consecutive cycles, which the host never makes. Each must
  // still be answered in the cycle after it.
  void write_burst(const std::vector<std::pair<uint16_t, uint32_t>> &writes) {
    for (const auto &request : writes) {
      win_pending_ = true;
      win_write_ = true;
      win_addr_ = request.first;
      win_wdata_ = request.second;
      step();
      if (!dut_->acq_host_win_done) {
        fail("write 0x" + hex(0x800 + request.first) +
             " of a burst not answered in the next cycle");
      }
      const bool error = dut_->out_win_error;
      const bool expected = model.write(request.first, request.second);
      if (error != expected) {
        fail("write 0x" + hex(0x800 + request.first) + " of a burst: error " +
             std::to_string(error) + ", expected " + std::to_string(expected));
      }
    }
    win_pending_ = false;
    step();
  }

  void write(uint16_t offset, uint32_t data) {
    uint32_t unused;
    bool error = window(true, offset, data, unused);
    bool expected = model.write(offset, data);
    if (error != expected) {
      fail("write 0x" + hex(0x800 + offset) + " error " + std::to_string(error) + ", expected " +
           std::to_string(expected));
    }
  }

  uint32_t read(uint16_t offset) {
    uint32_t data;
    bool error = window(false, offset, 0, data);
    uint32_t expected;
    bool expected_error = model.read(offset, expected);
    if (error != expected_error) {
      fail("read 0x" + hex(0x800 + offset) + " error " + std::to_string(error) + ", expected " +
           std::to_string(expected_error));
    }
    const uint32_t mask = model.last_read_mask;
    if (!expected_error && (data & mask) != (expected & mask)) {
      fail("read 0x" + hex(0x800 + offset) + " = 0x" + hex(data) + ", expected 0x" +
           hex(expected) + " under mask 0x" + hex(mask));
    }
    return data;
  }

  uint32_t status() {
    uint32_t data;
    window(false, acq::kStatus, 0, data);
    return data;
  }

  AcqModel model;

  // Jobs

  void stage(const AcqJob &job) {
    for (const auto &entry : acqenv::job_writes(job)) write(entry.first, entry.second);
  }

  int push() {
    write(acq::kCmd, 1);
    return int(read(acq::kCmd) & 3);
  }

  // Cycles a job may take, generously
  uint64_t job_limit(const AcqJob &job) const {
    uint64_t fill = job.code_len * uint64_t(code_delay_max + 4) + 1000;
    uint64_t capture = 0;
    if (job.new_snapshot) {
      uint64_t samples = std::min<uint64_t>(job.samples_needed(), acq::kSnapshotSamples);
      uint64_t inputs = uint64_t((double(samples) + 2) * 4294967296.0 /
                                 double(job.entry_rate() << 1)) + 32;
      capture = inputs * kSampleCycles;
    }
    uint64_t passes = (job.hypotheses() + 511) / 512;
    uint64_t search = job.bins * passes * (job.samples_needed() + 4000) + 20000;
    return (fill + capture + search) * 3 / 2 + 200000;
  }

  // Wait for a result pulse or a start command; false on the watchdog
  bool wait_done(uint64_t limit) {
    const uint64_t pulses = done_pulses;
    for (uint64_t n = 0; n < limit; ++n) {
      step();
      if (done_pulses != pulses) return true;
    }
    return false;
  }

  // Run one job to its result and compare everything with the model
  Outcome run_job(const AcqJob &job, const std::string &name,
                  const std::function<void()> &before_push = nullptr) {
    Outcome outcome;
    stage(job);
    if (before_push) before_push();
    const size_t commands_before = commands.size();
    outcome.push_count = next_count();
    outcome.push_cycle = cycle;
    int code = push();
    check_eq(name + ": push result", code, acq::kPushAccepted);
    if (code != acq::kPushAccepted) return outcome;
    model.take();

    if (!wait_done(job_limit(job))) {
      fail(name + ": watchdog, no result after " + std::to_string(job_limit(job)) + " cycles");
      return outcome;
    }
    outcome.done = true;
    outcome.done_cycle = cycle;
    check(outcome, job, name, commands_before);
    return outcome;
  }

  void check(Outcome &outcome, const AcqJob &job, const std::string &name,
             size_t commands_before) {
    // Snapshot start from the design, bounded by the push and the fill
    // Raw reads, because the model posts its result only after the search
    uint32_t low = 0, high = 0;
    window(false, acq::kResSnapLo, 0, low);
    window(false, acq::kResSnapHi, 0, high);
    uint64_t s0 = uint64_t(low) | (uint64_t(high) << 32);
    if (job.new_snapshot) {
      uint64_t latest = outcome.push_count + job_limit(job) / kSampleCycles;
      if (s0 < outcome.push_count || s0 > latest) {
        fail(name + ": snapshot start " + std::to_string(s0) + " outside " +
             std::to_string(outcome.push_count) + " to " + std::to_string(latest) +
             ", so the job is not compared");
        return;
      }
    }

    auto samples = [&](uint64_t count) { return sample_at(count); };
    auto memory = [&](uint32_t word) { return code_mem_[word % kCodeWords]; };
    AcqResult expected = model.search(job, s0, samples, memory);
    const bool refused = expected.job_status != acq::kJobSearched;

    // Handover
    const size_t new_commands = commands.size() - commands_before;
    AcqStart unused;
    const bool in_range = job.handover && expected.detected &&
                          model.handover_start(job, expected, blocks_at_cycle(cycle), unused);
    if (job.handover && expected.detected && !in_range) {
      expected.handover = acq::kHandoverRange;
      if (new_commands != 0) fail(name + ": start command for a position out of range");
    } else if (job.handover && expected.detected) {
      if (new_commands != 1) {
        fail(name + ": " + std::to_string(new_commands) + " start commands, expected 1");
      } else {
        check_command(commands.back(), job, expected, name);
      }
    } else if (new_commands != 0) {
      fail(name + ": start command without a detection or with handover disabled");
    }
    if (!model.post(expected)) fail(name + ": the model holds the result, the design posted it");
    outcome.expected = expected;

    // Every result register
    uint32_t status_word = read(acq::kResStatus);
    read(acq::kResFloorLo);
    read(acq::kResFloorHi);
    for (int k = 0; k < 4; ++k) {
      uint32_t cell = read(uint16_t(acq::kResPeakCell + 8 * k));
      read(uint16_t(acq::kResPeakPower + 8 * k));
      if (k == 0) {
        outcome.peak_hypothesis = cell & 0x7FFF;
        outcome.peak_bin = (cell >> 16) & 0x3F;
      }
    }
    read(acq::kResHoBlockLo);
    read(acq::kResHoBlockHi);
    read(acq::kResHoChip);
    read(acq::kResHoFrac);
    outcome.detected = status_word & 1;
    outcome.capture_cycles = read(acq::kResCaptureCycles);
    outcome.search_cycles = read(acq::kResSearchCycles);
    if (job.new_snapshot == (outcome.capture_cycles == 0)) {
      fail(name + ": capture cycles " + std::to_string(outcome.capture_cycles) +
           (job.new_snapshot ? " for a job with a capture" : " for a job without a capture"));
    }
    uint64_t span = outcome.done_cycle - outcome.push_cycle;
    if (refused) {
      if (outcome.search_cycles != 0) {
        fail(name + ": search cycles " + std::to_string(outcome.search_cycles) +
             " for a refused job");
      }
    } else if (outcome.search_cycles == 0 || outcome.search_cycles > span) {
      fail(name + ": search cycles " + std::to_string(outcome.search_cycles) +
           " outside 1 to the job's " + std::to_string(span) + " cycles");
    }
    std::printf("%s: %speak h %u bin %u power %u, floor %llu, %s, handover %d, capture %u "
                "cycles, search %u cycles\n",
                name.c_str(), refused ? "refused, " : "", expected.peaks[0].hypothesis,
                expected.peaks[0].bin, expected.peaks[0].power,
                (unsigned long long)expected.floor,
                expected.detected ? "detected" : "not detected", expected.handover,
                outcome.capture_cycles, outcome.search_cycles);
    std::fflush(stdout);

    // Pop it, so the next result shows
    write(acq::kCmd, 4);
  }

  // The start command against the model, for the block indices sent just
  // before it rose
  void check_command(const Command &command, const AcqJob &job, AcqResult &expected,
                     const std::string &name) {
    std::vector<uint64_t> candidates;
    for (auto it = blocks_sent_.rbegin(); it != blocks_sent_.rend(); ++it) {
      candidates.push_back(it->second);
      if (it->first + 2000 < command.cycle) break;
    }
    AcqStart start;
    bool matched = false;
    bool in_range = false;
    for (uint64_t cur : candidates) {
      if (cur > blocks_at_cycle(command.cycle)) continue;
      in_range = model.handover_start(job, expected, cur, start);
      if (in_range && start.block == command.start_block) {
        matched = true;
        break;
      }
    }
    if (!matched) {
      in_range = model.handover_start(job, expected, blocks_at_cycle(command.cycle), start);
      if (!in_range) {
        fail(name + ": a start was posted for a position out of range");
        expected.handover = acq::kHandoverRange;
        return;
      }
      fail(name + ": start block " + std::to_string(command.start_block) + ", expected " +
           std::to_string(start.block) + " (or one of the blocks just before)");
    }
    check_eq(name + ": start op", command.op, 1);
    check_eq(name + ": start channel", command.channel, start.channel);
    check_eq(name + ": start carr_phase", command.carr_phase, start.carr_phase);
    check_eq(name + ": start carr_freq", command.carr_freq, start.carr_freq);
    check_eq(name + ": start code_rate", command.code_rate, start.code_rate);
    check_eq(name + ": start code_chip", command.code_chip, start.code_chip);
    check_eq(name + ": start code_frac", command.code_frac, start.code_frac);
    auto fields = expected_setup(start);
    for (size_t f = 0; f < fields.size(); ++f) {
      if (command.setup[f].second != fields[f].second) {
        std::string got, want;
        for (uint32_t w : command.setup[f].second) got = hex(w) + " " + got;
        for (uint32_t w : fields[f].second) want = hex(w) + " " + want;
        fail(name + ": start setup." + fields[f].first + " = " + got + ", expected " + want);
      }
    }
    expected.posted = true;
    expected.start = start;
    switch (command_result_) {
      case ACCEPTED: expected.handover = acq::kHandoverAccepted; break;
      case BUSY: expected.handover = acq::kHandoverBusy; break;
      case LATE: expected.handover = acq::kHandoverLate; break;
      default: expected.handover = acq::kHandoverRefused; break;
    }
  }

 private:
  void generate_more() {
    std::vector<int> i_samples, q_samples;
    generator_.generate(16, i_samples, q_samples);
    std::bernoulli_distribution blank(blank_rate);
    for (size_t n = 0; n < i_samples.size(); ++n) {
      history_i_.push_back(remove_dc(dc_i_, i_samples[n]));
      history_q_.push_back(remove_dc(dc_q_, q_samples[n]));
      history_blank_.push_back(blank_rate > 0.0 && blank(random_) ? 1 : 0);
    }
  }

  // DC removal of the front end at its reset setting (DC_EN set, DC_SHIFT 10)
  static int32_t remove_dc(int64_t &acc, int x) {
    const int64_t d = acc >> 8;
    const int64_t r = ((d + 64) >> 7) * 128;
    acc += (65536 * int64_t(x) - acc) >> kDcShift;
    return int32_t(256 * int64_t(x) - r);
  }

  uint64_t blocks_at_cycle(uint64_t at) const {
    uint64_t last = 0;
    for (const auto &entry : blocks_sent_) {
      if (entry.first > at) break;
      last = entry.second;
    }
    return last;
  }

  void drive() {
    dut_->track_acq_code_done = 0;
    dut_->track_acq_cmd_done = 0;
    dut_->front_acq_valid = 0;
    dut_->front_acq_block_valid = 0;
    dut_->host_acq_win_valid = win_pending_;
    dut_->in_win_write = win_write_;
    dut_->in_win_addr = win_addr_;
    dut_->in_win_wdata = win_wdata_;
    dut_->in_list_clear = list_clear_;
    dut_->in_list_valid = list_valid_;
    dut_->in_list_last = list_last_;
    dut_->in_list_hyp = list_hyp_;
    dut_->in_list_bin = list_bin_;
    dut_->in_list_power = list_power_;
    dut_->in_list_period = list_period_;
    dut_->in_list_sep_hyps = list_sep_hyps_;
    dut_->in_list_sep_bins = list_sep_bins_;

    // Samples every ten cycles, and the block index after its last sample
    if (!in_reset_) {
      if (block_due_) {
        dut_->front_acq_block_valid = 1;
        dut_->front_acq_block_index = block_index_;
        blocks_sent_.push_back({cycle, block_index_});
        if (blocks_sent_.size() > 64) blocks_sent_.erase(blocks_sent_.begin());
        block_due_ = false;
      }
      if (++sample_phase_ >= kSampleCycles) {
        sample_phase_ = 0;
        const uint64_t count = next_count();
        AcqSample sample = sample_at(count);
        dut_->front_acq_valid = 1;
        dut_->in_sample_count = count;
        dut_->in_sample_i = uint16_t(sample.i) & 0x3FFF;
        dut_->in_sample_q = uint16_t(sample.q) & 0x3FFF;
        dut_->in_sample_blank = sample.blank;
        ++generated_;
        if ((count & 15) == 15) {
          block_due_ = true;
          block_index_ = count >> 4;
        }
      }
    }

    if (code_pending_ == 0) {
      dut_->track_acq_code_done = 1;
      dut_->track_acq_code_rdata = code_mem_[code_addr_ % kCodeWords];
      ++code_reads;
    }
    if (cmd_pending_ == 0) {
      dut_->track_acq_cmd_done = 1;
      dut_->in_cmd_result = uint8_t(command_result_);
    }
  }

  void observe() {
    if (dut_->acq_host_done) ++done_pulses;

    // Code SRAM: a request is held until its done
    if (code_pending_ == 0) {
      code_pending_ = -1;
    } else if (code_pending_ > 0) {
      if (!dut_->acq_track_code_req) fail("code request dropped before its done");
      if (dut_->acq_track_code_addr != code_addr_) fail("code address moved while requested");
      --code_pending_;
    }
    if (code_pending_ < 0 && dut_->acq_track_code_req && !in_reset_) {
      code_addr_ = dut_->acq_track_code_addr;
      std::uniform_int_distribution<int> delay(code_delay_min, code_delay_max);
      code_pending_ = delay(random_);
    }

    // Start command: held until its done
    if (cmd_pending_ == 0) {
      cmd_pending_ = -1;
    } else if (cmd_pending_ > 0) {
      if (!dut_->acq_track_cmd_valid) fail("start command dropped before its done");
      if (dut_->out_cmd_start_block != commands.back().start_block ||
          dut_->out_cmd_code_frac != commands.back().code_frac) {
        fail("start command changed while valid");
      }
      --cmd_pending_;
    }
    if (cmd_pending_ < 0 && dut_->acq_track_cmd_valid && !in_reset_) {
      Command command;
      command.cycle = cycle;
      command.op = dut_->out_cmd_op;
      command.channel = dut_->out_cmd_channel;
      command.start_block = dut_->out_cmd_start_block;
      command.carr_phase = dut_->out_cmd_carr_phase;
      command.carr_freq = dut_->out_cmd_carr_freq;
      command.code_rate = dut_->out_cmd_code_rate;
      command.code_frac = dut_->out_cmd_code_frac;
      command.code_chip = dut_->out_cmd_code_chip;
      int msb = setup_bits();
      for (const csl::SetupField &field : csl::setup_fields()) {
        msb -= field.width;
        command.setup.push_back({field.name, wide_bits(dut_->out_cmd_setup, msb, field.width)});
      }
      commands.push_back(command);
      command_result_ = cmd_result;
      cmd_pending_ = cmd_delay;
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcsl_acq_unit_tb> dut_;
  std::mt19937_64 random_;
  csl::siggen::Generator generator_;
  std::vector<int32_t> history_i_, history_q_;
  std::vector<uint8_t> history_blank_;
  int64_t dc_i_ = 0;
  int64_t dc_q_ = 0;
  uint64_t base_count_ = 0;
  uint64_t generated_ = 0;
  int sample_phase_ = 0;
  bool block_due_ = false;
  uint64_t block_index_ = 0;
  std::vector<std::pair<uint64_t, uint64_t>> blocks_sent_;
  bool in_reset_ = false;
  bool assertion_reported_ = false;

  std::vector<uint32_t> code_mem_;
  int code_pending_ = -1;
  uint32_t code_addr_ = 0;
  int cmd_pending_ = -1;
  int command_result_ = ACCEPTED;

  bool list_clear_ = false;
  bool list_valid_ = false;
  bool list_last_ = false;
  uint32_t list_hyp_ = 0;
  uint32_t list_bin_ = 0;
  uint32_t list_power_ = 0;
  uint32_t list_period_ = 0;
  uint32_t list_sep_hyps_ = 0;
  uint32_t list_sep_bins_ = 0;

  bool win_pending_ = false;
  bool win_write_ = false;
  uint16_t win_addr_ = 0;
  uint32_t win_wdata_ = 0;
};

// Test cases

struct Options {
  uint64_t seed = 1;
  int trials = 0;
  int budget_bins = 0;
  bool only_targets = false;
};

void put_satellite(Bench &bench, const csl::codes::CodeSetup &code, double cn0,
                   double doppler, double code_phase, int boc_log2) {
  csl::siggen::Satellite satellite;
  satellite.pilot_chips = csl::codes::chip_sequence(code, false, code.setup.code_len);
  satellite.pilot_weight = 1.0;
  satellite.data_weight = 0.0;
  satellite.boc_log2 = boc_log2;
  satellite.code_phase = code_phase;
  satellite.doppler = doppler;
  satellite.code_rate = acqenv::kCaChipRate * (1.0 + doppler / acqenv::kL1);
  satellite.cn0_dbhz = cn0;
  auto &satellites = bench.generator().satellites();
  satellites.clear();
  satellites.push_back(satellite);
}

// Reset values, read-back, errors, and an access in the first cycle after reset
void register_checks(Bench &bench) {
  bench.read(acq::kSearch);
  bench.read(acq::kHoCorr);
  bench.read(acq::kHoInterval);
  bench.read(acq::kStatus);
  bench.read(acq::kResStatus);
  bench.read(acq::kCmd);
  std::mt19937 random(5);
  const std::vector<uint16_t> staging = {
      acq::kGenCtrl, acq::kMemBase, 0x10, 0x14, 0x18, 0x1C, 0x20, 0x24, 0x28, 0x2C, 0x30, 0x34,
      acq::kCodeLen, acq::kRate, acq::kFreq, acq::kFreqStep, acq::kSearch, acq::kSnap,
      acq::kDetect, acq::kHandover, acq::kHoFreq, acq::kHoFreqStep, acq::kHoSecCtrl,
      acq::kHoCorr, acq::kHoInterval, acq::kHoSync, 0x70, 0x74, 0x78, 0x7C, 0x80, 0x84, 0x88,
      0x8C, 0x90, 0x94, 0x98, 0x9C, 0xA0, 0xA4, 0xA8, 0xAC, acq::kHoShape};
  for (uint16_t offset : staging) {
    bench.write(offset, random());
    bench.read(offset);
  }
  for (uint16_t offset : staging) bench.read(offset);

  // Writes to read-only registers
  for (uint16_t offset : {acq::kStatus, acq::kResStatus, acq::kResFloorLo, acq::kResPeakCell,
                          acq::kResHoFrac}) {
    bench.write(offset, 0xFFFFFFFFu);
    bench.read(offset);
  }
}

void first_cycle_after_reset(Bench &bench) {
  bench.reset(5);
  uint32_t data = 0;
  bool error = bench.window(false, acq::kSearch, 0, data);
  bench.check_eq("JOB_SEARCH in the first cycle after reset", data, acq::kSearchReset);
  bench.check_eq("error in the first cycle after reset", error, false);
  bench.reset(3);
  error = bench.window(true, acq::kDetect, 0x1234, data);
  bench.model.write(acq::kDetect, 0x1234);
  bench.check_eq("write in the first cycle after reset", error, false);
  bench.read(acq::kDetect);
}

// A strong C/A signal on a Doppler-bin edge, captured once and searched by
// jobs with each handover outcome
void handover_cases(Bench &bench) {
  const int prn = 7;
  const double doppler = 1250.0;  // edge of the 1,000 and 1,500 Hz bins
  put_satellite(bench, csl::codes::gps_ca(prn), 45.0, doppler, 311.3, 0);
  bench.blank_rate = 0.05;
  bench.run(2000);

  // Template values that the start must carry
  bench.write(acq::kHoSecCtrl, 0x0000000A);
  bench.write(acq::kHoSecPilot, 0x0000034D);
  bench.write(acq::kHoCorr, 0x0000100C);
  bench.write(acq::kHoInterval, 0x00011001);
  bench.write(acq::kHoSync, 0x0000BEEF);
  bench.write(acq::kHoShape, 0x0006EB01);
  for (int w = 0; w < 8; ++w) bench.write(uint16_t(acq::kHoLoop + 4 * w), 0x01010101u * w + 3);

  AcqJob job = acqenv::ca_job(prn, acqenv::kCaChipRate * doppler / acqenv::kL1, 1000.0, 500.0,
                              3, 1);
  // 18 x 128 is a multiple of 256, so some snapshot sums sit exactly on the
  // magnitude threshold
  job.thresh = 128;
  job.handover = true;
  job.channel = 41;
  job.period = 2400;
  job.detect_threshold = 4 * 256;
  bench.cmd_result = ACCEPTED;
  Outcome outcome = bench.run_job(job, "bin edge, handover accepted");
  bench.blank_rate = 0.0;
  if (outcome.done) {
    double bin = acqenv::bin_hz(job, outcome.peak_bin, 1000.0, 500.0);
    if (std::fabs(bin - doppler) > 250.0 + 1e-6) {
      bench.fail("bin edge: peak bin at " + std::to_string(bin) + " Hz, signal at 1250 Hz");
    }
    if (!outcome.detected) bench.fail("bin edge: strong signal not detected");
    csl::siggen::Satellite &satellite = bench.generator().satellites()[0];
    acqenv::Truth truth = acqenv::truth(job, bench.generator(), satellite,
                                        bench.generator_index(outcome.expected.snap_start));
    double error = acqenv::code_error_chips(job, outcome.peak_hypothesis, truth);
    if (error > 0.5) bench.fail("bin edge: peak " + std::to_string(error) + " chip from the delay");
  }

  job.new_snapshot = false;
  job.channel = 95;
  bench.cmd_result = BUSY;
  bench.run_job(job, "handover busy");
  bench.cmd_result = LATE;
  bench.run_job(job, "handover late");
  bench.cmd_result = BAD_FIELD;
  bench.run_job(job, "handover refused");
  bench.cmd_result = ACCEPTED;

  // Centre one bin lower, so the peak sits above the centre bin and the
  // handover adds the bin offset to the carrier
  AcqJob above = acqenv::ca_job(prn, acqenv::kCaChipRate * doppler / acqenv::kL1, 500.0, 500.0,
                                3, 1);
  above.new_snapshot = false;
  above.thresh = job.thresh;
  above.handover = true;
  above.channel = 42;
  above.period = 2400;
  above.detect_threshold = job.detect_threshold;
  Outcome high = bench.run_job(above, "handover above the centre bin");
  if (high.done && high.peak_bin != 2) {
    bench.fail("above the centre: peak in bin " + std::to_string(high.peak_bin) + ", 2 expected");
  }

  // A period that does not fit the code puts the position out of range
  job.period = 24000;
  job.channel = 3;
  outcome = bench.run_job(job, "handover out of range");

  // No handover without a detection
  job.period = 2400;
  job.detect_threshold = 0xFFFF;
  bench.run_job(job, "handover without detection");
}

// The block reset while a start command is held: it must not come back
void reset_during_start(Bench &bench) {
  AcqJob job = acqenv::ca_job(7, acqenv::kCaChipRate * 1250.0 / acqenv::kL1, 1000.0, 500.0, 3, 1);
  job.new_snapshot = false;
  job.handover = true;
  job.channel = 8;
  job.period = 2400;
  job.detect_threshold = 4 * 256;
  bench.stage(job);
  bench.cmd_delay = 1000000;
  const uint64_t pulses = bench.done_pulses;
  bench.check_eq("job with a handover pushed", bench.push(), acq::kPushAccepted);
  for (uint64_t n = 0; n < bench.job_limit(job) && !bench.cmd_valid(); ++n) bench.step();
  if (!bench.cmd_valid()) bench.fail("no start command to reset under");
  bench.run(50);
  bench.reset(4);
  bench.cmd_delay = 5;
  uint32_t data = 0;
  bench.window(false, acq::kResStatus, 0, data);
  bench.check_eq("RES_STATUS in the first cycle after a reset under a start", data, 0u);
  for (int n = 0; n < 30000; ++n) {
    bench.step();
    if (bench.cmd_valid() || bench.code_req()) {
      bench.fail("start command or code request after the reset");
      break;
    }
  }
  bench.check_eq("results after the reset under a start", bench.done_pulses, pulses);
}

// BOC(1,1) memory code, resampled on half chips: the peak must be the main one
void boc_case(Bench &bench) {
  const uint16_t base = 0x200;
  csl::codes::CodeSetup code = csl::codes::boc_memory(33, 1023, 1, true, base);
  for (size_t w = 0; w < code.memory.size(); ++w) {
    bench.code_mem()[(base + w) % kCodeWords] = code.memory[w];
  }
  const double doppler = -2200.0;
  put_satellite(bench, code, 45.0, doppler, 517.8, 1);
  bench.run(2000);

  AcqJob job;
  acqenv::set_code(job, code, true);
  job.rate = acqenv::rate_word(acqenv::kCaChipRate * (1.0 + doppler / acqenv::kL1));
  job.bins = 3;
  job.coherent = 1;
  job.noncoherent = 1;
  job.shift = 1;
  job.freq = acqenv::bin_word(job, -2000.0);
  job.freq_step = acqenv::bin_word(job, 500.0);
  job.thresh = uint32_t(std::lround(512.0 / std::sqrt(38.4 / 4.092)));
  job.new_snapshot = true;
  job.detect_threshold = 4 * 256;
  job.handover = true;
  job.channel = 12;
  job.period = 2400;
  job.ho_freq = acqenv::track_word(-2000.0);
  job.ho_freq_step = acqenv::track_word(500.0);
  // Long and uneven waits on the code SRAM, as behind tracking and host
  bench.code_delay_max = 120;
  Outcome outcome = bench.run_job(job, "BOC(1,1) memory code");
  bench.code_delay_max = 3;
  if (outcome.done) {
    const uint64_t s0 = outcome.expected.snap_start;
    csl::siggen::Satellite &satellite = bench.generator().satellites()[0];
    acqenv::Truth truth =
        acqenv::truth(job, bench.generator(), satellite, bench.generator_index(s0));
    double error = acqenv::code_error_chips(job, outcome.peak_hypothesis, truth);
    std::printf("BOC(1,1): peak %.3f chip from the true delay\n", error);
    if (error >= 0.25) bench.fail("BOC(1,1): peak on a side peak, " + std::to_string(error) +
                                  " chip from the true delay");
  }
}

// L5 Q5 from the LFSRs, with the XA short cycle: the longest code buffer
void l5_case(Bench &bench) {
  using csl::codes::l5_xb_state;
  csl::codes::CodeSetup code = csl::codes::gps_l5(l5_xb_state(266), l5_xb_state(1701));
  const double chip_rate = 10.23e6;
  const double doppler = 310.0;
  csl::siggen::Satellite satellite;
  satellite.pilot_chips = csl::codes::chip_sequence(code, false, code.setup.code_len);
  satellite.pilot_weight = 1.0;
  satellite.data_weight = 0.0;
  satellite.code_phase = 7021.4;
  satellite.doppler = doppler;
  satellite.code_rate = chip_rate * (1.0 + doppler / 1176.45e6);
  satellite.cn0_dbhz = 50.0;
  bench.generator().satellites().assign(1, satellite);
  bench.run(2000);

  AcqJob job;
  acqenv::set_code(job, code, false);
  job.rate = acqenv::rate_word(satellite.code_rate);
  job.bins = 1;
  job.coherent = 1;
  job.noncoherent = 1;
  job.shift = 2;
  job.freq = acqenv::bin_word(job, 0.0);
  job.freq_step = acqenv::bin_word(job, 1000.0);
  job.thresh = uint32_t(std::lround(512.0 / std::sqrt(38.4 / 20.46)));
  job.new_snapshot = true;
  job.detect_threshold = 4 * 256;
  Outcome outcome = bench.run_job(job, "L5 Q5 from the LFSRs");
  if (outcome.done) {
    acqenv::Truth truth = acqenv::truth(job, bench.generator(), bench.generator().satellites()[0],
                                        bench.generator_index(outcome.expected.snap_start));
    double error = acqenv::code_error_chips(job, outcome.peak_hypothesis, truth);
    if (error > 0.5 || !outcome.detected) {
      bench.fail("L5: peak " + std::to_string(error) + " chip from the delay");
    }
  }
}

// Queue filled to 16 and one more, a push during an abort, and abort in mid-search
void queue_cases(Bench &bench) {
  AcqJob capture = acqenv::ca_job(9, 0.0, 0.0, 500.0, 1, 1);
  bench.run_job(capture, "capture for the queue cases");
  AcqJob job = acqenv::ca_job(9, 0.0, 0.0, 500.0, 64, 10);
  job.new_snapshot = false;
  bench.stage(job);
  bench.check_eq("first long job pushed", bench.push(), acq::kPushAccepted);
  uint32_t status = 0;
  for (int n = 0; n < 5000; ++n) {
    status = bench.status();
    if ((status & 0x100) && (status & 0x1F) == 0) break;
  }
  bench.check_eq("engine busy with an empty queue", status & 0x11F, 0x100u);
  bench.model.take();

  for (int n = 0; n < acq::kQueueDepth; ++n) {
    bench.check_eq("push " + std::to_string(n + 1), bench.push(), acq::kPushAccepted);
  }
  bench.check_eq("queued jobs", bench.status() & 0x1F, 16u);
  bench.check_eq("push 17 refused as full", bench.push(), acq::kPushFull);
  bench.check_eq("queued jobs after the refusal", bench.status() & 0x1F, 16u);

  // A bad field is reported ahead of a full queue
  AcqJob wide = job;
  wide.bins = 65;
  bench.stage(wide);
  bench.check_eq("push of 65 bins to a full queue", bench.push(), acq::kPushBadField);
  bench.stage(job);

  // Abort in mid-search: no result, an empty queue
  bench.run(20000);
  const uint64_t pulses = bench.done_pulses;
  bench.write(acq::kCmd, 2);
  int polls = 0;
  for (; polls < 2000; ++polls) {
    status = bench.status();
    if (!(status & 0x400)) break;
  }
  bench.model.abort(false);
  bench.check_eq("status after the abort", status & 0x71F, 0u);
  bench.run(50000);
  bench.check_eq("results after the abort", bench.done_pulses, pulses);
  if (bench.code_req()) bench.fail("code request left after the abort");
  if (bench.cmd_valid()) bench.fail("start command left after the abort");

  AcqJob bad = job;
  bad.mux = true;
  bench.stage(bad);
  bench.check_eq("push of a multiplexed code", bench.push(), acq::kPushBadField);

  // Abort during a capture leaves an empty snapshot
  job.new_snapshot = true;
  bench.stage(job);
  bench.check_eq("capture job pushed", bench.push(), acq::kPushAccepted);
  bench.model.take();
  for (int n = 0; n < 5000; ++n) {
    status = bench.status();
    if (status & 0x200) break;
  }
  bench.check_eq("capture in progress", (status >> 9) & 1, 1u);
  bench.model.start_capture(job);
  bench.run(3000);
  bench.write(acq::kCmd, 2);
  status = bench.status();
  for (int n = 0; n < 2000 && (status & 0x700); ++n) status = bench.status();
  bench.check_eq("status after the abort of a capture", status & 0x71F, 0u);
  bench.model.abort(true);
  bench.read(acq::kStatus);
  bench.run(20000);
  bench.check_eq("results after the abort of a capture", bench.done_pulses, pulses);

  // A search of the empty snapshot reads zeros and must not detect or hand over
  AcqJob empty = acqenv::ca_job(9, 0.0, 0.0, 500.0, 1, 1);
  empty.new_snapshot = false;
  empty.handover = true;
  empty.channel = 5;
  empty.period = 2400;
  Outcome outcome = bench.run_job(empty, "search of the empty snapshot");
  if (outcome.done && (outcome.detected || !outcome.expected.short_snapshot)) {
    bench.fail("search of the empty snapshot detected or was not short");
  }
}

// Two push requests in consecutive cycles with 15 jobs queued: the first is
// taken, the second refused as full, and every job runs once in order. The
// jobs search the snapshot of the two-signal case.
void push_burst_case(Bench &bench) {
  AcqJob running = acqenv::ca_job(9, 0.0, 0.0, 500.0, 3, 1);
  running.new_snapshot = false;
  bench.stage(running);
  const uint64_t pulses = bench.done_pulses;
  std::vector<uint64_t> push_cycles = {bench.cycle};
  bench.check_eq("push burst: running job pushed", bench.push(), acq::kPushAccepted);
  uint32_t status = 0;
  for (int n = 0; n < 2000; ++n) {
    status = bench.status();
    if ((status & 0x100) && (status & 0x1F) == 0) break;
  }
  bench.check_eq("push burst: engine busy with an empty queue", status & 0x11F, 0x100u);
  std::vector<AcqJob> jobs = {running};
  bench.model.take();

  // Fifteen short jobs of different codes, so that a lost or repeated job
  // changes the results
  for (int n = 0; n < acq::kQueueDepth - 1; ++n) {
    AcqJob job = acqenv::ca_job(10 + n, 0.0, 0.0, 500.0, 1, 1);
    job.new_snapshot = false;
    bench.stage(job);
    push_cycles.push_back(bench.cycle);
    bench.check_eq("push burst: push " + std::to_string(n + 1), bench.push(),
                   acq::kPushAccepted);
    jobs.push_back(job);
  }
  status = bench.status();
  bench.check_eq("push burst: queued before the burst", status & 0x11F, 0x100u + 15);
  bench.check_eq("push burst: results before the burst", bench.done_pulses - pulses, 0u);

  AcqJob last = acqenv::ca_job(25, 0.0, 0.0, 500.0, 1, 1);
  last.new_snapshot = false;
  bench.stage(last);
  push_cycles.push_back(bench.cycle);
  bench.write_burst({{acq::kCmd, 1}, {acq::kCmd, 1}});
  jobs.push_back(last);
  bench.check_eq("push burst: second push refused as full", bench.read(acq::kCmd) & 3,
                 acq::kPushFull);
  status = bench.status();
  bench.check_eq("push burst: queued after the burst", status & 0x1F, 16u);

  // Every job to its result, in push order
  for (size_t n = 0; n < jobs.size(); ++n) {
    const uint64_t limit = bench.job_limit(jobs[n]);
    for (uint64_t wait = 0; wait < limit && bench.done_pulses - pulses <= n; ++wait) bench.step();
    if (bench.done_pulses - pulses <= n) {
      bench.fail("push burst: watchdog, no result of job " + std::to_string(n + 1));
      return;
    }
    if (n > 0) bench.model.take();
    Outcome outcome;
    outcome.push_cycle = push_cycles[n];
    outcome.done = true;
    outcome.done_cycle = bench.cycle;
    bench.check(outcome, jobs[n], "push burst: job " + std::to_string(n + 1),
                bench.commands.size());
  }
  bench.run(bench.job_limit(last));
  bench.check_eq("push burst: results", bench.done_pulses - pulses, uint64_t(jobs.size()));
  status = bench.read(acq::kStatus);
  bench.check_eq("push burst: idle and empty at the end", status & 0x71FF, 0u);
}

// The four strongest cells of which no two are neighbours, strongest first
// and the earliest in search order among equal powers
std::array<AcqPeak, acq::kPeaks> strongest_distinct(
    const AcqJob &job, const std::vector<std::vector<uint32_t>> &powers) {
  std::vector<AcqPeak> cells;
  for (uint32_t b = 0; b < powers.size(); ++b) {
    for (uint32_t h = 0; h < job.hypotheses(); ++h) cells.push_back({h, b, powers[b][h]});
  }
  std::stable_sort(cells.begin(), cells.end(),
                   [](const AcqPeak &a, const AcqPeak &b) { return a.power > b.power; });
  const int64_t hypotheses = int64_t(job.hypotheses());
  auto near = [&](const AcqPeak &a, const AcqPeak &b) {
    int64_t distance = std::llabs(int64_t(a.hypothesis) - int64_t(b.hypothesis));
    distance = std::min(distance, hypotheses - distance);
    return distance <= int64_t(job.separation_hypotheses) &&
           std::llabs(int64_t(a.bin) - int64_t(b.bin)) <= int64_t(job.separation_bins);
  };
  std::array<AcqPeak, acq::kPeaks> peaks{};
  size_t found = 0;
  for (const AcqPeak &cell : cells) {
    if (found == peaks.size()) break;
    bool free = true;
    for (size_t k = 0; k < found; ++k) free = free && !near(peaks[k], cell);
    if (free) peaks[found++] = cell;
  }
  return peaks;
}

// A strong cell that removes two kept neighbours after a weaker distinct
// cell has moved down the list. The six cells of the design review on a
// background of power 1: X2 pushes W3 to the fifth place, and Y then removes
// X1 and X2.
void peak_list_case(Bench &bench) {
  AcqJob job = acqenv::ca_job(1, 0.0, 0.0, 500.0, 8, 1);
  job.separation_hypotheses = 4;
  job.separation_bins = 1;
  std::vector<std::vector<uint32_t>> powers(job.bins,
                                            std::vector<uint32_t>(job.hypotheses(), 1));
  powers[0][100] = 50;
  powers[0][400] = 40;
  powers[0][700] = 20;
  powers[5][1000] = 35;
  powers[5][1008] = 30;
  powers[6][1004] = 45;

  const Bench::Ranking ranking = bench.rank_cells(job, powers);
  if (!ranking.done) {
    bench.fail("peak list: no done after the last cell");
    return;
  }
  const auto model = AcqModel::distinct_peaks(job, powers);
  const auto strongest = strongest_distinct(job, powers);
  uint64_t floor = 0;
  for (const auto &row : powers) {
    for (uint32_t power : row) floor += power;
  }
  bench.check_eq("peak list: floor", ranking.floor, floor);
  for (int k = 0; k < acq::kPeaks; ++k) {
    const std::string place = "peak list: peak " + std::to_string(k);
    bench.check_eq(place + " hypothesis", ranking.peaks[k].hypothesis, model[k].hypothesis);
    bench.check_eq(place + " bin", ranking.peaks[k].bin, model[k].bin);
    bench.check_eq(place + " power", ranking.peaks[k].power, model[k].power);
    if (ranking.peaks[k].power != strongest[k].power ||
        ranking.peaks[k].hypothesis != strongest[k].hypothesis ||
        ranking.peaks[k].bin != strongest[k].bin) {
      bench.fail(place + " is h " + std::to_string(ranking.peaks[k].hypothesis) + " bin " +
                 std::to_string(ranking.peaks[k].bin) + " power " +
                 std::to_string(ranking.peaks[k].power) + ", the strongest distinct cell is h " +
                 std::to_string(strongest[k].hypothesis) + " bin " +
                 std::to_string(strongest[k].bin) + " power " +
                 std::to_string(strongest[k].power));
    }
  }
}

// Abort of a memory-code fill with a slow code SRAM: pushes meanwhile are refused
void abort_during_fill(Bench &bench) {
  const uint16_t base = 0x600;
  csl::codes::CodeSetup code = csl::codes::boc_memory(44, 1023, 0, false, base);
  for (size_t w = 0; w < code.memory.size(); ++w) bench.code_mem()[base + w] = code.memory[w];
  AcqJob job;
  acqenv::set_code(job, code, false);
  job.rate = acqenv::rate_word(acqenv::kCaChipRate);
  job.bins = 1;
  job.coherent = 1;
  job.noncoherent = 1;
  job.new_snapshot = true;
  bench.stage(job);
  bench.code_delay_min = 200;
  bench.code_delay_max = 200;
  bench.check_eq("memory job pushed", bench.push(), acq::kPushAccepted);
  bench.model.take();
  for (int n = 0; n < 400 && !bench.code_req(); ++n) bench.step();
  if (!bench.code_req()) bench.fail("memory job made no code request");
  bench.run(20);
  bench.write(acq::kCmd, 2);
  uint32_t status = bench.status();
  bench.check_eq("abort in progress while a read is open", (status >> 10) & 1, 1u);
  bench.model.set_aborting(true);
  bench.check_eq("push during the abort", bench.push(), acq::kPushAborting);
  for (int n = 0; n < 1000 && (status & 0x400); ++n) status = bench.status();
  bench.model.set_aborting(false);
  bench.model.abort(false);
  bench.check_eq("status after the abort", status & 0x71F, 0u);
  if (bench.code_req()) bench.fail("code request left after the abort");
  bench.code_delay_min = 1;
  bench.code_delay_max = 3;
}

// The block reset in mid-job: nothing left on the code port or the start port
void reset_mid_job(Bench &bench) {
  const uint16_t base = 0x600;
  AcqJob job;
  acqenv::set_code(job, csl::codes::boc_memory(44, 1023, 0, false, base), false);
  job.rate = acqenv::rate_word(acqenv::kCaChipRate);
  job.bins = 1;
  job.coherent = 1;
  job.noncoherent = 1;
  job.new_snapshot = true;
  bench.stage(job);
  bench.code_delay_min = 30;
  bench.code_delay_max = 30;
  bench.check_eq("memory job pushed", bench.push(), acq::kPushAccepted);
  for (int n = 0; n < 400 && !bench.code_req(); ++n) bench.step();
  bench.run(7);
  if (!bench.code_req()) bench.fail("no code request open before the reset");
  bench.reset(4);
  uint32_t data = 0;
  bench.window(false, acq::kStatus, 0, data);
  bench.check_eq("ACQ_STATUS in the first cycle after a reset in mid-job", data, 0u);
  bench.code_delay_min = 1;
  bench.code_delay_max = 3;
  for (int n = 0; n < 2000; ++n) {
    bench.step();
    if (bench.code_req()) {
      bench.fail("code request after the reset");
      break;
    }
    if (bench.cmd_valid()) {
      bench.fail("start command after the reset");
      break;
    }
  }
  bench.read(acq::kResStatus);
  bench.read(acq::kSearch);
}

// Jobs that finish faster than the host pops: four results wait, the fifth
// job holds its result, an abort keeps it, and nothing is lost
void result_queue_case(Bench &bench) {
  const double doppler = 1250.0;
  AcqJob job = acqenv::ca_job(7, acqenv::kCaChipRate * doppler / acqenv::kL1, 1000.0, 500.0, 1,
                              1);
  job.new_snapshot = false;
  job.detect_threshold = 4 * 256;
  const int jobs = 6;
  bench.stage(job);
  const uint64_t pulses = bench.done_pulses;
  const uint32_t first_seq = bench.model.result_count() + 1;
  for (int n = 0; n < jobs; ++n) {
    bench.check_eq("result queue: push " + std::to_string(n + 1), bench.push(),
                   acq::kPushAccepted);
  }

  // The model's result of each job, posted as the design posts
  auto samples = [&](uint64_t count) { return bench.sample_at(count); };
  auto memory = [&](uint32_t word) { return bench.code_mem()[word % kCodeWords]; };
  AcqResult expected = bench.model.search(job, 0, samples, memory);
  uint64_t posted = 0;
  auto follow = [&]() {
    while (posted < bench.done_pulses - pulses) {
      if (!bench.model.post(expected)) bench.fail("result queue: the model holds a posted result");
      ++posted;
    }
  };

  const uint64_t limit = bench.job_limit(job) * (jobs + 1);
  for (uint64_t n = 0; n < limit && bench.done_pulses - pulses < 4; ++n) bench.step();
  bench.check_eq("result queue: results posted before the first pop",
                 bench.done_pulses - pulses, 4u);
  // Long enough for two more jobs: the fifth must hold its result
  bench.run(2 * bench.job_limit(job) / 3);
  bench.check_eq("result queue: results posted with the queue full", bench.done_pulses - pulses,
                 4u);
  follow();
  uint32_t status = bench.read(acq::kStatus);
  bench.check_eq("result queue: RESULTS with the queue full", (status >> 12) & 7, 4u);
  bench.check_eq("result queue: BUSY while a result is held", (status >> 8) & 1, 1u);
  bench.check_eq("result queue: jobs left queued", status & 0x1F, 1u);

  // An abort empties the job queue but keeps the held result. Five jobs
  // have left the queue by now.
  for (int n = 0; n < jobs - 1; ++n) bench.model.take();
  bench.write(acq::kCmd, 2);
  status = bench.status();
  for (int n = 0; n < 20 && (status & 0x400); ++n) status = bench.status();
  bench.check_eq("result queue: abort finished with a held result", (status >> 10) & 1, 0u);
  bench.check_eq("result queue: jobs queued after the abort", status & 0x1F, 0u);
  bench.check_eq("result queue: BUSY after the abort", (status >> 8) & 1, 1u);

  // Pop them one by one: five results in order, none lost
  std::vector<uint32_t> search_cycles;
  for (int n = 0; n < jobs - 1; ++n) {
    for (int wait = 0; wait < 100 && bench.done_pulses - pulses < uint64_t(n) + 1; ++wait) {
      bench.step();
    }
    follow();
    const uint32_t word = bench.read(acq::kResStatus);
    bench.check_eq("result queue: SEQ of result " + std::to_string(n + 1), word >> 16,
                   (first_seq + n) & 0xFFFF);
    for (int k = 0; k < 4; ++k) {
      bench.read(uint16_t(acq::kResPeakCell + 8 * k));
      bench.read(uint16_t(acq::kResPeakPower + 8 * k));
    }
    bench.read(acq::kResFloorLo);
    bench.read(acq::kResFloorHi);
    uint32_t cycles = 0;
    bench.window(false, acq::kResSearchCycles, 0, cycles);
    search_cycles.push_back(cycles);
    bench.write(acq::kCmd, 4);
  }
  bench.run(bench.job_limit(job));
  follow();
  bench.check_eq("result queue: results after the abort", bench.done_pulses - pulses,
                 uint64_t(jobs - 1));
  status = bench.read(acq::kStatus);
  bench.check_eq("result queue: empty at the end", (status >> 12) & 7, 0u);
  bench.check_eq("result queue: idle at the end", (status >> 8) & 1, 0u);
  bench.read(acq::kResStatus);
  bench.write(acq::kCmd, 4);
  bench.read(acq::kResStatus);

  // A held result does not count its wait in RES_SEARCH_CYCLES
  for (size_t n = 1; n < search_cycles.size(); ++n) {
    const int64_t difference = int64_t(search_cycles[n]) - int64_t(search_cycles[0]);
    if (difference > 64 || difference < -64) {
      bench.fail("result queue: search cycles " + std::to_string(search_cycles[n]) +
                 " of result " + std::to_string(n + 1) + " against " +
                 std::to_string(search_cycles[0]) + " of the first");
    }
  }
}

// Two signals of one code in one snapshot: the first two peaks, not two
// cells of the stronger one
void two_signals_case(Bench &bench) {
  const int prn = 12;
  put_satellite(bench, csl::codes::gps_ca(prn), 47.0, 500.0, 200.3, 0);
  csl::siggen::Satellite second = bench.generator().satellites()[0];
  second.code_phase = 700.6;
  second.doppler = -1500.0;
  second.code_rate = acqenv::kCaChipRate * (1.0 + second.doppler / acqenv::kL1);
  second.cn0_dbhz = 45.0;
  second.carrier_phase = 0.3;
  bench.generator().satellites().push_back(second);
  bench.run(2000);

  AcqJob job = acqenv::ca_job(prn, acqenv::kCaChipRate * 500.0 / acqenv::kL1, 0.0, 500.0, 9, 2);
  job.detect_threshold = 4 * 256;
  Outcome outcome = bench.run_job(job, "two signals");
  if (outcome.done) {
    const uint64_t index = bench.generator_index(outcome.expected.snap_start);
    for (int k = 0; k < 2; ++k) {
      csl::siggen::Satellite &satellite = bench.generator().satellites()[k];
      const AcqPeak &peak = outcome.expected.peaks[k];
      acqenv::Truth truth = acqenv::truth(job, bench.generator(), satellite, index);
      const double code = acqenv::code_error_chips(job, peak.hypothesis, truth);
      const double bin = acqenv::bin_hz(job, peak.bin, 0.0, 500.0);
      std::printf("two signals: peak %d at h %u, %.2f chip and %.0f Hz from signal %d\n", k,
                  peak.hypothesis, code, bin - satellite.doppler, k);
      if (code > 0.5 || std::fabs(bin - satellite.doppler) > 500.0) {
        bench.fail("two signals: peak " + std::to_string(k) + " is not on signal " +
                   std::to_string(k));
      }
    }
  }
  bench.generator().satellites().resize(1);
}

// Jobs that would search a snapshot of another rate or BOC flag, or none
void reuse_cases(Bench &bench, bool after_reset) {
  const int prn = 12;
  AcqJob job = acqenv::ca_job(prn, acqenv::kCaChipRate * 500.0 / acqenv::kL1, 0.0, 500.0, 1, 1);
  job.new_snapshot = false;
  if (after_reset) {
    Outcome outcome = bench.run_job(job, "reuse after reset");
    if (outcome.done && outcome.expected.job_status != acq::kJobMismatch) {
      bench.fail("reuse after reset: searched without a snapshot");
    }
    return;
  }
  const uint32_t kept = job.rate;
  const uint32_t window = kept >> 16;

  job.rate = kept + window;
  bench.run_job(job, "reuse at the upper edge of the rate window");
  job.rate = kept - window;
  bench.run_job(job, "reuse at the lower edge of the rate window");
  for (uint32_t rate : {kept + window + 1, kept - window - 1}) {
    job.rate = rate;
    Outcome outcome = bench.run_job(job, "reuse outside the rate window");
    if (outcome.done && outcome.expected.job_status != acq::kJobMismatch) {
      bench.fail("reuse outside the rate window was searched");
    }
  }
  job.rate = kept;
  job.boc = true;
  Outcome outcome = bench.run_job(job, "reuse with the other BOC flag");
  if (outcome.done && outcome.expected.job_status != acq::kJobMismatch) {
    bench.fail("reuse with the other BOC flag was searched");
  }
}

// A clean full-scale signal over a 32,736-sample interval, so the coherent
// sum reaches 2^22 and must not wrap. Every snapshot value must be 15 with
// the carrier's sign, which needs the carrier phase on the table's phase and
// chip edges on box edges at the snapshot start. A first capture measures
// where that start falls.
void full_scale_case(Bench &bench) {
  const double doppler = 1000.0;
  AcqJob job = acqenv::ca_job(21, 0.0, 0.0, 500.0, 1, 1);
  job.rate = acqenv::rate_word(10.23e6 * (1.0 + doppler / acqenv::kL1));
  job.coherent = 16;
  job.shift = 7;
  job.thresh = 1;
  job.freq = acqenv::bin_word(job, doppler);

  put_satellite(bench, csl::codes::gps_ca(21), 100.0, doppler, 0.0, 0);
  csl::siggen::Satellite &satellite = bench.generator().satellites()[0];
  satellite.code_rate = double(job.rate) * acqenv::kSampleRate / 4294967296.0;
  bench.run(2000);
  Outcome first = bench.run_job(job, "full-scale signal, first capture");
  if (!first.done) return;
  const uint64_t delay = first.expected.snap_start - first.push_count;

  uint64_t predicted = 0;
  auto align = [&]() {
    predicted = bench.next_count() + delay;
    const double index = double(bench.generator_index(predicted));
    const double code = satellite.code_rate * index / acqenv::kSampleRate;
    const double cycles = doppler * index / acqenv::kSampleRate;
    satellite.code_phase = std::ceil(code) - code + 1e-4;
    satellite.carrier_phase = 1.0 / 64.0 - (cycles - std::floor(cycles));
  };
  Outcome outcome = bench.run_job(job, "full-scale signal", align);
  if (!outcome.done) return;
  if (outcome.expected.snap_start != predicted) {
    bench.fail("full-scale signal: snapshot started at " +
               std::to_string(outcome.expected.snap_start) + ", " + std::to_string(predicted) +
               " expected, so the signal is not aligned");
  } else if (!outcome.expected.saturated) {
    bench.fail("full-scale signal: the coherent sum stayed below 2^22");
  }
}

// The seeded 35 dB-Hz trials and the detection probability beside them
void trials(Bench &bench, const Options &options, std::mt19937_64 &random) {
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  int located = 0;
  int detected_located = 0;
  std::vector<double> losses;
  AcqJob job;
  for (int t = 0; t < options.trials; ++t) {
    const int prn = 1 + int(random() % 32);
    const double doppler = -1000.0 + 2000.0 * uniform(random);
    const double phase = 1023.0 * uniform(random);
    put_satellite(bench, csl::codes::gps_ca(prn), 35.0, doppler, phase, 0);
    bench.generator().satellites()[0].carrier_phase = uniform(random);
    bench.run(200);
    job = acqenv::ca_job(prn, acqenv::kCaChipRate * doppler / acqenv::kL1, 0.0, 500.0, 5, 10);
    Outcome outcome = bench.run_job(job, "trial " + std::to_string(t) + " PRN " +
                                             std::to_string(prn));
    if (!outcome.done) continue;
    csl::siggen::Satellite &satellite = bench.generator().satellites()[0];
    acqenv::Truth truth = acqenv::truth(job, bench.generator(), satellite,
                                        bench.generator_index(outcome.expected.snap_start));
    double code_error = acqenv::code_error_chips(job, outcome.peak_hypothesis, truth);
    double bin_error = std::fabs(acqenv::bin_hz(job, outcome.peak_bin, 0.0, 500.0) - doppler);
    bool hit = code_error <= 0.5 && bin_error <= 500.0;
    located += hit;
    detected_located += hit && outcome.detected;
    // Power of the cell nearest the truth, for a miss
    const auto &powers = bench.model.powers();
    uint32_t near_bin = uint32_t(std::lround(doppler / 500.0)) + (job.bins >> 1);
    uint32_t near_h = uint32_t(std::lround(truth.hypothesis)) % uint32_t(job.hypotheses());
    uint32_t near_power = near_bin < powers.size() ? powers[near_bin][near_h] : 0;
    std::printf("  truth h %.2f at %.1f Hz: code error %.2f chip, Doppler error %.0f Hz, "
                "nearest cell power %u, mean %.0f, %s\n",
                truth.hypothesis, doppler, code_error, bin_error, near_power,
                double(outcome.expected.floor) / double(job.hypotheses() * job.bins),
                hit ? "located" : "missed");

    // Loss of the nearest cell: code offset from the half-chip grid and
    // Doppler offset from the nearest bin
    double fraction = truth.hypothesis - std::floor(truth.hypothesis);
    double code_offset = std::min(fraction, 1.0 - fraction) / 2.0;
    double nearest = std::round(doppler / 500.0) * 500.0;
    double x = M_PI * (doppler - nearest) * 1e-3;
    double gain = (1.0 - code_offset) * (x == 0.0 ? 1.0 : std::sin(x) / x);
    losses.push_back(-20.0 * std::log10(gain));
  }

  const int needed = (options.trials * 18 + 19) / 20;
  std::printf("acquisition at 35 dB-Hz: located %d of %d trials (target at least %d), "
              "detected and located %d\n",
              located, options.trials, needed, detected_located);
  // The target holds over 20 trials. A shorter run only exercises the trial
  // path, since about one trial in five misses even on the model.
  if (options.trials >= 20 && located < needed) {
    bench.fail("acquisition target missed: " + std::to_string(located) + " of " +
               std::to_string(options.trials));
  }

  // Expected detections from the search's statistics
  if (!losses.empty()) {
    // Magnitude threshold of a snapshot sum in its own standard deviations,
    // for the generator's noise at the 4-bit input
    const double input_sigma = bench.generator().sigma * bench.generator().scale;
    const double inputs = acqenv::kSampleRate / acqenv::snapshot_rate(job);
    const double requant_sigmas = job.thresh * std::sqrt(inputs) / (256.0 * input_sigma);
    const char *script = std::getenv("CSL_ACQ_PD");
    std::string command = "python3 " + std::string(script ? script : "dv/unit/acq/pd.py") +
                          " --cn0 35 --coherent-ms 1" +
                          " --noncoherent 10 --threshold " +
                          std::to_string(job.detect_threshold / 256.0) +
                          " --requant-sigmas " + std::to_string(requant_sigmas) +
                          " --input-sigma-lsb " + std::to_string(input_sigma) + " --mid-rise" +
                          " --needed " +
                          std::to_string(needed) + " --measured " +
                          std::to_string(detected_located) + " --loss-db";
    for (double loss : losses) command += " " + std::to_string(loss);
    std::fflush(stdout);
    int status = std::system(command.c_str());
    if (status != 0) bench.fail("pd.py did not run: " + command);
  }
}

// The full +-5 kHz C/A search on the stored snapshot, against the cycle budget
void budget(Bench &bench, const Options &options) {
  const int prn = 19;
  const double doppler = 3720.0;
  put_satellite(bench, csl::codes::gps_ca(prn), 42.0, doppler, 800.1, 0);
  bench.run(200);
  AcqJob capture = acqenv::ca_job(prn, acqenv::kCaChipRate * doppler / acqenv::kL1, 3500.0,
                                  500.0, 1, 10);
  bench.run_job(capture, "capture for the budget run");

  AcqJob job = acqenv::ca_job(prn, acqenv::kCaChipRate * doppler / acqenv::kL1, 0.0, 500.0,
                              options.budget_bins, 10);
  job.new_snapshot = false;
  Outcome outcome = bench.run_job(job, "C/A search of " + std::to_string(options.budget_bins) +
                                           " bins on the stored snapshot");
  if (!outcome.done) return;
  // The bench's own push-to-done count holds the search and the code buffer
  // fill, so it bounds the register from above and must meet the budget too
  const uint64_t span = outcome.done_cycle - outcome.push_cycle;
  std::printf("search cycles of %d bins: %u in the register, %llu from push to done (budget %llu for 21 bins)\n",
              options.budget_bins, outcome.search_cycles, (unsigned long long)span,
              (unsigned long long)kSearchBudget);
  if (options.budget_bins == 21 && outcome.search_cycles >= kSearchBudget) {
    bench.fail("search budget missed: " + std::to_string(outcome.search_cycles) + " cycles");
  }
  if (options.budget_bins == 21 && span >= kSearchBudget) {
    bench.fail("search budget missed: " + std::to_string(span) + " cycles from push to done");
  }

  // One snapshot sample per cycle: 21 bins, 4 passes of 20,460 samples
  if (options.budget_bins == 21 && outcome.search_cycles < kSearchSampleCycles) {
    bench.fail("search cycles " + std::to_string(outcome.search_cycles) + " below the " +
               std::to_string(kSearchSampleCycles) + " sample cycles of the search");
  }
}

}  // namespace

int main(int argc, char **argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) options.seed = std::stoull(arg.substr(6));
    if (arg.rfind("+trials=", 0) == 0) options.trials = std::stoi(arg.substr(8));
    if (arg.rfind("+budget_bins=", 0) == 0) options.budget_bins = std::stoi(arg.substr(13));
    if (arg == "+targets") options.only_targets = true;
  }
  if (setup_bits() != 913) {
    std::printf("FAIL the setup field table has %d bits\n", setup_bits());
    return 1;
  }

  Bench bench(options.seed, argc, argv);
  std::mt19937_64 random(options.seed);
  // Sample counts start below 2^32 so that the snapshot starts cross it
  bench.set_base_count((uint64_t(1) << 32) - 200000);

  try {
    bench.reset(5);
    bench.check_eq("width of csl_setup_t", bench.setup_width(), setup_bits());
    // A front end has long settled its DC estimate before a search
    bench.run(kSettleCycles);
    if (!options.only_targets) {
      register_checks(bench);
      first_cycle_after_reset(bench);
      handover_cases(bench);
      result_queue_case(bench);
      reset_during_start(bench);
      queue_cases(bench);
      peak_list_case(bench);
      boc_case(bench);
      l5_case(bench);
      two_signals_case(bench);
      push_burst_case(bench);
      reuse_cases(bench, false);
      full_scale_case(bench);
      abort_during_fill(bench);
      reset_mid_job(bench);
      reuse_cases(bench, true);
    }
    if (options.trials > 0) trials(bench, options, random);
    if (options.budget_bins > 0) budget(bench, options);
  } catch (const std::exception &error) {
    bench.fail(std::string("stopped: ") + error.what());
  }

  std::printf("cycles %llu, code reads %llu, results %llu, start commands %zu\n",
              (unsigned long long)bench.cycle, (unsigned long long)bench.code_reads,
              (unsigned long long)bench.done_pulses, bench.commands.size());
  if (bench.errors) {
    std::printf("FAILED with %d errors\n", bench.errors);
    return 1;
  }
  std::printf("PASSED\n");
  return 0;
}
