// Top-level testbench harness around the verilated csl_baseband
#pragma once

#include <array>
#include <cstdarg>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "csl_model.h"
#include "csl_acq_model.h"
#include "csl_sync_model.h"

class Vcsl_baseband;
class VerilatedContext;

namespace csl_tb {

constexpr int kChannels = 96;
constexpr int kSweepDelay = 40;
constexpr int kSampleCycles = 10;
constexpr int kBlockSamples = 16;
constexpr int kMaxOutstanding = 8;

// Units of the design that the model and the tests expect, unless the run
// names them with +csl_units=plumbing,sync,loop,acquisition,conditioning,shape
constexpr const char *kBuiltUnits = "plumbing,sync,loop,acquisition,conditioning,shape";

struct Options {
  std::string test;
  uint64_t seed = 1;
  int threads = 1;
  uint64_t cycles = 0;
  bool verbose = false;
  std::vector<std::string> plusargs;
};

// Raised when a test cannot go on
struct TestAbort {
  std::string why;
};

// The acquisition model's register window, for the top-level model
struct AcqWindow : csl::RegisterWindow {
  csl::AcqModel model;
  void reset() override { model.reset(); }
  csl::Resp write(uint16_t offset, uint32_t data) override {
    return model.write(offset, data) ? csl::Resp::SlvErr : csl::Resp::Okay;
  }
  csl::Resp read(uint16_t offset, uint32_t &data, uint32_t &mask) override {
    const bool error = model.read(offset, data);
    mask = model.last_read_mask;
    if (error) data = 0;
    return error ? csl::Resp::SlvErr : csl::Resp::Okay;
  }
};

class Harness;

// AXI4-Lite transactions

struct AxilTxn {
  bool write = false;
  uint16_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  uint8_t prot = 0;
  int aw_delay = 0;
  int w_delay = 0;
  bool check_model = true;
  int expect_resp = -1;

  uint64_t present_cycle = 0;
  int64_t aw_cycle = -1;
  int64_t w_cycle = -1;
  int64_t accept_cycle = -1;
  int64_t resp_cycle = -1;
  uint32_t rdata = 0;
  int resp = -1;

  bool modelled = false;
  csl::Position position{};
  int64_t last_sample_cycle = -1;
  int model_resp = 0;
  uint32_t model_data = 0;
  bool exact = true;
  bool resp_exact = true;
  uint32_t exact_mask = 0xFFFFFFFF;
  bool done = false;

  std::function<void(AxilTxn &)> on_done;
};

using TxnPtr = std::shared_ptr<AxilTxn>;

class AxilMaster {
 public:
  explicit AxilMaster(Harness &h) : h_(h) {}
  void reset();
  void submit(const TxnPtr &txn);
  void drive();
  void sample();
  bool idle() const { return writes_.empty() && reads_.empty(); }

  double bready_stall = 0.0;
  double rready_stall = 0.0;

 private:
  Harness &h_;
  std::deque<TxnPtr> writes_;
  std::deque<TxnPtr> reads_;
  bool aw_sent_ = false;
  bool w_sent_ = false;
  bool ar_sent_ = false;
  bool bready_ = false;
  bool rready_ = false;
};

// AXI4 slave memory behind the record master

enum class BusResp { Okay = 0, SlvErr = 2, DecErr = 3 };

struct MemPolicy {
  double aw_stall = 0.0;
  double w_stall = 0.0;
  int stall_max = 16;
  uint32_t b_min = 1;
  uint32_t b_max = 8;
  uint64_t hold_from = 0;
  uint64_t hold_until = 0;
  bool hold_responses = false;
  // Fixed handshake waits: each AW and each W beat is taken this many cycles
  // after its valid rises, 0 for the random stalls above
  int aw_wait = 0;
  int w_wait = 0;
};

struct Burst {
  uint64_t addr = 0;
  uint64_t index = 0;
  int ring = -1;
  int beats = 0;
  uint64_t data[8]{};
  int64_t last_cycle = -1;
  uint64_t due = 0;
  BusResp resp = BusResp::Okay;
};

struct RingWindow {
  uint64_t base = 0;
  uint64_t bytes = 0;
  bool error_seen = false;
  int64_t error_cycle = -1;
  uint64_t aw_count = 0;
  // Bursts issued before the last restart belong to the error already seen
  uint64_t restart_burst = 0;
};

class AxiMemory {
 public:
  explicit AxiMemory(Harness &h) : h_(h) {}
  void reset();
  void drive();
  void sample();

  uint64_t read64(uint64_t addr) const;
  void poke64(uint64_t addr, uint64_t value) { words_[addr >> 3] = value; }
  void read_record(uint64_t addr, uint8_t out[64]) const;

  void set_window(int ring, uint64_t base, uint64_t bytes);
  void allow_issue(int ring) {
    windows_[ring].error_seen = false;
    windows_[ring].restart_burst = bursts;
  }
  void inject(int ring, uint64_t ring_burst, BusResp resp) { injections_[{ring, ring_burst}] = resp; }
  uint64_t ring_bursts(int ring) const { return windows_[ring].aw_count; }
  // Called with each burst when its last W beat is taken, after its response
  // and due cycle are set; a test may change either
  std::function<void(Burst &)> on_written;
  // Cycles from a last W beat to its response, longest and shortest seen
  int64_t response_wait_max = 0;
  int64_t response_wait_min = -1;

  MemPolicy policy;
  uint64_t bursts = 0;
  uint64_t errors_answered = 0;
  int outstanding() const { return static_cast<int>(open_.size() + answered_.size()); }
  uint64_t written_at(uint64_t addr) const;
  int max_outstanding_seen = 0;
  int outstanding_at_last_error = 0;
  int64_t last_error_cycle = -1;
  int64_t last_okay_cycle = -1;
  uint64_t last_okay_addr = 0;
  uint64_t last_error_addr = 0;
  bool mid_burst() const { return !open_.empty() && open_.front().beats != 0; }

 private:
  int ring_of(uint64_t addr) const;

  Harness &h_;
  std::unordered_map<uint64_t, uint64_t> words_;
  std::unordered_map<uint64_t, uint64_t> stamps_;
  bool b_presenting_ = false;
  std::deque<Burst> open_;
  std::deque<Burst> answered_;
  std::map<std::pair<int, uint64_t>, BusResp> injections_;
  RingWindow windows_[2];
  bool awready_ = false;
  bool wready_ = false;
  int aw_stall_run_ = 0;
  int w_stall_run_ = 0;
  int aw_wait_run_ = 0;
  int w_wait_run_ = 0;
  int64_t aw_presented_ = -1;
};

// Ring reader and record scoreboard

class RingReader {
 public:
  RingReader(Harness &h, int ring) : h_(h), ring_(ring), regs_(ring == 0 ? 0x0700 : 0x0740) {}

  void configure(uint64_t base, int size_log2);
  void enable();
  void disable_and_wait();
  void tick();
  void drain(uint64_t quiet_cycles = 4000);
  void after_reset();
  void mark_epoch();
  bool busy() const { return in_flight_; }
  void quiet_for_timing();

  uint16_t reg(uint16_t offset) const { return static_cast<uint16_t>(regs_ + offset); }
  std::deque<csl::Record> &model_records();

  bool paused = false;
  uint64_t poll_interval = 400;
  bool active = false;

  uint64_t base = 0;
  int size_log2 = 6;
  uint32_t rd_ptr = 0;
  uint32_t wr_ptr = 0;
  uint64_t records = 0;
  uint64_t gaps = 0;
  uint32_t drop_count = 0;
  uint64_t wraps = 0;
  uint32_t max_fill = 0;
  std::vector<csl::Record> seen;

  // A dump dropped at the dump queue takes no sequence number, and the model
  // does not know which ones the design drops. In this mode the dump ring
  // matches records by channel and boundary, counts the model's records that
  // never came as queue drops, and expects GAP on the channel's next record.
  // The setup version bit is not compared (an apply can be held back), nor
  // are the loop results of a channel after its first drop.
  bool queue_lossy = false;
  uint64_t queue_drops = 0;
  int first_drop_channel = -1;
  // The dropped dumps by channel and boundary, in queue order
  std::vector<std::pair<int, uint64_t>> lost_dumps;
  // First record byte left uncompared on a channel after its first drop. A
  // closed carrier loop that misses an update moves the sums and the start
  // phase as well, and a run that only learns the drops sets 16.
  int diverge_from = 56;
  // A run that only learns the drops also skips the records of a dropped
  // channel that the model does not have, because a sync dump after a gap
  // restarts the search and the channel then closes other intervals.
  bool skip_unmatched = false;
  // Shape records read from the dump ring
  uint64_t shape_records = 0;
  // With keep_expected set, every model record in ring order as it leaves
  // the model's queue, read or not
  bool keep_expected = false;
  std::vector<csl::Record> expected;

 private:
  void poll();
  void check_pair(const csl::Record &got);
  void take_front(std::deque<csl::Record> &queue);
  bool pair_open_ = false;
  uint32_t pair_seq_ = 0;
  uint8_t pair_head_[4]{};
  void consume(uint32_t new_wr);
  void sweep_written();
  bool match(const csl::Record &got);
  bool match_lossy(const csl::Record &got);
  std::array<bool, 96> gap_due_{};
  std::array<bool, 96> diverged_{};

  Harness &h_;
  int ring_;
  uint16_t regs_ = 0;
  uint64_t next_poll_ = 0;
  bool in_flight_ = false;
  int64_t last_seq_ = -1;
  size_t stale_ = 0;
  uint64_t epoch_stamp_ = 0;
  uint64_t last_stamp_ = 0;
  int mismatches_ = 0;
};

// Front-end sample driver

using SampleSource = std::function<void(uint64_t n, int &i, int &q)>;

struct FrontEndPolicy {
  int period = kSampleCycles;
  int jitter = 0;
  double early_rate = 0.0;
  double idle_rate = 0.0;
};

// Host view of one channel image in the staging registers

struct Image {
  uint32_t carr_phase = 0;
  uint32_t carr_freq = 0;
  uint32_t code_rate = 0;
  uint32_t code_frac = 0;
  uint32_t code_chip = 0;
  uint32_t code_len = 0;
  uint64_t start_block = 0;
  uint32_t gen_ctrl = 0;
  uint32_t mem_base = 0;
  uint32_t lfsr_taps[2]{};
  uint32_t lfsr_init[2]{};
  uint32_t lfsr_mask_pilot[2]{};
  uint32_t lfsr_mask_data[2]{};
  uint32_t lfsr_short[2]{};
  uint32_t lfsr_mode[2]{};
  uint32_t sec_ctrl = 0;
  uint32_t sec_pilot[4]{};
  uint32_t sec_data[4]{};
  uint32_t corr = 0x00000808;
  uint32_t interval = 0x00000001;
  uint32_t mask = 0;
  uint32_t loop[8]{};
  uint32_t sync = 0;
  uint32_t shape = 0;
};

class Harness {
 public:
  explicit Harness(const Options &options);
  ~Harness();

  // Clocking
  void step();
  void run(uint64_t cycles);
  void wait_until(const std::function<bool()> &done, uint64_t limit, const char *what);
  void reset(int cycles = 8);
  void assert_reset();
  void release_reset();
  uint64_t cycle() const { return cycle_; }
  uint64_t budget = 1000000;

  // Host accesses: blocking ones compare with the model on completion
  TxnPtr submit(const TxnPtr &txn);
  TxnPtr access(const TxnPtr &txn);
  uint32_t read(uint16_t addr, int *resp = nullptr);
  int write(uint16_t addr, uint32_t data, uint8_t strb = 0xF);
  int command(int channel, int op);
  void stage(const Image &image, bool force = false);
  void set_input(bool enable);

  // Position bookkeeping
  csl::Position position_at(uint64_t cycle) const;
  uint64_t samples() const { return samples_; }
  int64_t last_accept() const { return last_accept_; }
  int64_t sweep_start(int64_t block) const;
  int64_t predict_accept(uint64_t sample) const;
  int64_t predict_sweep(int64_t block) const { return predict_accept(16 * block + 15) + kSweepDelay; }
  uint64_t current_block() const { return samples_ / kBlockSamples; }

  // Front end
  SampleSource source;
  FrontEndPolicy fe;
  bool fe_running = false;
  uint64_t proto_errors = 0;

  // Checks
  void fail(const char *fmt, ...) __attribute__((format(printf, 2, 3)));
  void note(const char *fmt, ...) __attribute__((format(printf, 2, 3)));
  bool check(bool cond, const char *fmt, ...) __attribute__((format(printf, 3, 4)));
  int errors() const { return errors_; }
  uint64_t reads_checked = 0;

  // Parts
  const Options &options;
  std::mt19937_64 rng;
  csl::Model model;
  csl::SyncModel sync_model;
  AcqWindow acq_window;
  std::unique_ptr<csl::LoopUnit> loop_link;
  AxilMaster axil;
  AxiMemory mem;
  RingReader dump;
  RingReader meas;
  Vcsl_baseband *dut() { return dut_; }
  void write_coverage(const std::string &path);
  bool dut_irq() const;
  bool dut_pps() const;
  bool in_reset() const { return in_reset_; }
  std::function<void()> on_cycle;

  uint32_t random32() { return static_cast<uint32_t>(rng()); }
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }
  int between(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }

 private:
  friend class AxilMaster;
  friend class AxiMemory;
  friend class RingReader;
  void drive_front_end();
  void sample_front_end();
  void settle_accesses();
  void finish(const TxnPtr &txn);
  bool exact(uint32_t &mask) const;

  std::unique_ptr<VerilatedContext> context_;
  Vcsl_baseband *dut_ = nullptr;
  uint64_t cycle_ = 0;
  bool powered_ = false;
  bool in_reset_ = false;
  int errors_ = 0;

  uint64_t samples_ = 0;
  int64_t last_accept_ = -1000;
  std::deque<std::pair<int64_t, int64_t>> sweeps_;
  bool input_en_ = false;
  int64_t input_hold_until_ = -1;
  bool control_pending_ = false;
  int64_t next_valid_ = 0;
  bool fe_valid_now_ = false;
  bool fe_sample_now_ = false;
  int fe_i_now_ = 0;
  int fe_q_now_ = 0;

  std::deque<TxnPtr> effects_;
  Image staged_{};
  bool staged_valid_ = false;
};

// Tests

using TestFn = void (*)(Harness &);

struct TestInfo {
  const char *name;
  uint64_t budget;
  TestFn fn;
};

std::vector<TestInfo> &tests();

struct TestRegistrar {
  TestRegistrar(const char *name, uint64_t budget, TestFn fn) { tests().push_back({name, budget, fn}); }
};

#define CSL_TEST(name, budget)                                      \
  static void test_##name(::csl_tb::Harness &h);                    \
  static ::csl_tb::TestRegistrar registrar_##name(#name, budget, test_##name); \
  static void test_##name(::csl_tb::Harness &h)

}  // namespace csl_tb
