// Unit test of csl_host with stand-ins for its neighbours and an AXI memory
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "csl_coverage.h"
#include "csl_setup_fields.h"
#include "Vcsl_host.h"
#include "verilated.h"

namespace {

// Packed struct layout, first field at the most significant end
class Layout {
 public:
  Layout(std::initializer_list<std::pair<const char*, int>> fields)
      : Layout(std::vector<std::pair<std::string, int>>(fields.begin(), fields.end())) {}
  explicit Layout(const std::vector<std::pair<std::string, int>>& fields) {
    for (const auto& field : fields) total_ += field.second;
    int position = total_;
    for (const auto& field : fields) {
      position -= field.second;
      lsb_[field.first] = position;
    }
  }
  int lsb(const std::string& name) const {
    auto found = lsb_.find(name);
    if (found == lsb_.end()) {
      std::fprintf(stderr, "no field %s\n", name.c_str());
      std::exit(2);
    }
    return found->second;
  }
  int total() const { return total_; }

 private:
  std::map<std::string, int> lsb_;
  int total_ = 0;
};

const Layout kDump({{"start_marker", 1},
                    {"apply_marker", 1},
                    {"channel", 7},
                    {"generation", 2},
                    {"setup_version", 1},
                    {"last", 1},
                    {"first", 1},
                    {"saturated", 1},
                    {"freq_committed", 1},
                    {"gap", 1},
                    {"shape", 1},
                    {"boundary", 64},
                    {"sums", 288},
                    {"start_phase", 32},
                    {"carr_freq", 32},
                    {"code_rate", 32},
                    {"interval_epochs", 5},
                    {"one_bit", 1},
                    {"align", 2},
                    {"aligned", 1},
                    {"sec_code", 128},
                    {"sec_len", 8},
                    {"sec_index", 7}});

const Layout kMeas({{"channel", 7},
                    {"generation", 2},
                    {"state", 3},
                    {"code_frac", 32},
                    {"code_chip", 20},
                    {"epoch_count", 32},
                    {"code_rate", 32},
                    {"carr_phase", 32},
                    {"carr_freq", 32},
                    {"carr_cycles", 40},
                    {"cn0", 16},
                    {"status", 16},
                    {"residual", 32}});

const Layout kShape({{"channel", 7},
                     {"generation", 2},
                     {"boundary_tag", 16},
                     {"setup_version", 1},
                     {"partial", 1},
                     {"saturated", 8},
                     {"first", 8},
                     {"step", 6},
                     {"sums", 384}});

const Layout kStatus({{"state", 3},
                      {"generation", 2},
                      {"commit_pending", 1},
                      {"abort_pending", 1},
                      {"setup_version", 1},
                      {"last_result", 3}});

const Layout kCtx({{"carr_phase", 32},
                   {"carr_freq", 32},
                   {"carr_cycles", 40},
                   {"code_frac", 32},
                   {"code_chip", 20},
                   {"code_rate", 32},
                   {"epoch_count", 32}});

const Layout kIcStat({{"thresh", 12},
                      {"occupancy", 12},
                      {"dc_i", 16},
                      {"dc_q", 16},
                      {"proto_errors", 32},
                      {"hist_i", 176},
                      {"hist_q", 176}});

const Layout kIcCfg({{"one_bit", 1},
                     {"dc_enable", 1},
                     {"servo_enable", 1},
                     {"dc_shift", 4},
                     {"target", 12},
                     {"step", 8}});

const Layout kLoopRes({{"phase_err", 16}, {"code_err", 16}, {"cn0", 16}, {"flags", 16}});

const Layout kWinReq({{"write", 1}, {"addr", 10}, {"wdata", 32}});

const Layout kCompare({{"compare", 64}, {"period", 32}, {"periodic", 1}, {"on_pps", 1}});

// csl_cmd_t with csl_start_t and csl_setup_t flattened
Layout command_layout() {
  std::vector<std::pair<std::string, int>> fields = {
      {"op", 3},         {"channel", 7},    {"mask", 15},      {"start_block", 60},
      {"carr_phase", 32}, {"carr_freq", 32}, {"code_rate", 32}, {"code_frac", 32},
      {"code_chip", 20}};
  // The shape setup leads the slot setup
  bool has_shape = false;
  for (const csl::SetupField &field : csl::setup_fields()) {
    if (std::string(field.name).rfind("shape.", 0) == 0) has_shape = true;
  }
  if (!has_shape) {
    fields.push_back({"shape.enable", 1});
    fields.push_back({"shape.first", 8});
    fields.push_back({"shape.step", 6});
  }
  for (const csl::SetupField &field : csl::setup_fields()) fields.push_back({field.name, field.width});
  return Layout(fields);
}

const Layout kCmdLayout = command_layout();

template <typename W>
void set_bits(W& word, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u) {
      word[bit / 32] |= mask;
    } else {
      word[bit / 32] &= ~mask;
    }
  }
}

template <typename W>
uint64_t get_bits(const W& word, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    if ((word[bit / 32] >> (bit % 32)) & 1u) value |= uint64_t{1} << i;
  }
  return value;
}

// Test bookkeeping
int g_failures = 0;
int g_checks = 0;
std::string g_test;

void check(bool condition, const char* what, uint64_t got = 0, uint64_t want = 0) {
  g_checks++;
  if (!condition) {
    g_failures++;
    if (g_failures < 60) {
      std::printf("FAIL [%s] %s: got 0x%llx want 0x%llx\n", g_test.c_str(), what,
                  static_cast<unsigned long long>(got), static_cast<unsigned long long>(want));
    }
  }
}

void check_eq(uint64_t got, uint64_t want, const char* what) { check(got == want, what, got, want); }

std::mt19937_64 g_random(12345);

int random_int(int low, int high) {
  return std::uniform_int_distribution<int>(low, high)(g_random);
}

bool chance(double probability) { return std::uniform_real_distribution<double>(0, 1)(g_random) < probability; }

// Source records
struct Dump {
  bool marker = false;
  bool apply = false;
  int channel = 0;
  int generation = 0;
  int setup_version = 0;
  int last = 0;
  int first = 0;
  int saturated = 0;
  int freq_committed = 0;
  int gap = 0;
  int shape = 0;
  int aligned = 0;
  uint64_t boundary = 0;
  int32_t sum_i[6] = {};
  int32_t sum_q[6] = {};
  uint32_t start_phase = 0;
  uint32_t carr_freq = 0;
  uint32_t code_rate = 0;
  uint16_t phase_err = 0, code_err = 0, cn0 = 0, lock = 0;
};

// Tap sums of a dump with SHAPE
struct Shape {
  int channel = 0;
  int generation = 0;
  int boundary_tag = 0;
  int setup_version = 0;
  int partial = 0;
  int saturated = 0;
  int first = 0;
  int step = 0;
  int32_t sum_i[8] = {};
  int32_t sum_q[8] = {};
};

struct Meas {
  int channel = 0;
  int generation = 0;
  int state = 0;
  uint32_t code_frac = 0;
  uint32_t code_chip = 0;
  uint32_t epoch = 0;
  uint32_t code_rate = 0;
  uint32_t carr_phase = 0;
  uint32_t carr_freq = 0;
  uint64_t carr_cycles = 0;
  uint16_t cn0 = 0;
  uint16_t status = 0;
  uint32_t residual = 0;
  uint64_t strobe_sample = 0;
  uint32_t strobe_index = 0;
};

using Record = std::vector<uint8_t>;

void put_le(Record& record, int offset, int bytes, uint64_t value) {
  for (int i = 0; i < bytes; i++) record[offset + i] = static_cast<uint8_t>(value >> (8 * i));
}

// Record bytes from the record tables
Record dump_bytes(const Dump& dump, uint32_t seq) {
  Record record(64, 0);
  record[0] = 0x01;
  record[1] = dump.channel & 0x7F;
  record[2] = static_cast<uint8_t>((dump.generation & 3) | (dump.setup_version << 2) |
                                   (dump.last << 3) | (dump.saturated << 4) |
                                   (dump.freq_committed << 5) | (dump.first << 6) |
                                   (dump.gap << 7));
  record[3] = static_cast<uint8_t>(dump.aligned | (dump.shape << 1));
  put_le(record, 4, 4, seq);
  put_le(record, 8, 8, dump.boundary);
  for (int k = 0; k < 12; k++) {
    const int correlator = k / 2;
    const int32_t value = (k % 2) ? dump.sum_q[correlator] : dump.sum_i[correlator];
    put_le(record, 16 + 3 * k, 3, static_cast<uint32_t>(value) & 0xFFFFFF);
  }
  put_le(record, 52, 4, dump.start_phase);
  put_le(record, 56, 2, dump.phase_err);
  put_le(record, 58, 2, dump.code_err);
  put_le(record, 60, 2, dump.cn0);
  put_le(record, 62, 2, dump.lock);
  return record;
}

Record shape_bytes(const Shape& shape, uint32_t seq) {
  Record record(64, 0);
  record[0] = 0x03;
  record[1] = shape.channel & 0x7F;
  record[2] = static_cast<uint8_t>((shape.generation & 3) | (shape.setup_version << 2) |
                                   (shape.partial << 3));
  record[3] = static_cast<uint8_t>(shape.saturated);
  put_le(record, 4, 4, seq);
  record[8] = static_cast<uint8_t>(static_cast<int8_t>(shape.first));
  record[9] = static_cast<uint8_t>(shape.step & 0x3F);
  for (int k = 0; k < 16; k++) {
    const int tap = k / 2;
    const int32_t value = (k % 2) ? shape.sum_q[tap] : shape.sum_i[tap];
    put_le(record, 16 + 3 * k, 3, static_cast<uint32_t>(value) & 0xFFFFFF);
  }
  return record;
}

Record meas_bytes(const Meas& meas, uint32_t seq) {
  Record record(64, 0);
  record[0] = 0x02;
  record[1] = meas.channel & 0x7F;
  record[2] = static_cast<uint8_t>((meas.generation & 3) | ((meas.state & 7) << 2));
  put_le(record, 4, 4, seq);
  put_le(record, 8, 8, meas.strobe_sample);
  if (meas.state != 0 && meas.state != 1) {
    put_le(record, 16, 4, meas.code_frac);
    put_le(record, 20, 4, meas.code_chip & 0xFFFFF);
    put_le(record, 24, 4, meas.epoch);
    put_le(record, 28, 4, meas.code_rate);
    put_le(record, 32, 4, meas.carr_phase);
    put_le(record, 36, 4, meas.carr_freq);
    put_le(record, 40, 5, meas.carr_cycles);
    put_le(record, 48, 2, meas.cn0);
    put_le(record, 50, 2, meas.status);
    put_le(record, 52, 4, meas.residual);
  }
  put_le(record, 56, 4, meas.strobe_index);
  return record;
}

Dump random_dump(bool marker = false) {
  Dump dump;
  dump.marker = marker;
  dump.apply = marker && random_int(0, 1);
  dump.phase_err = static_cast<uint16_t>(g_random());
  dump.code_err = static_cast<uint16_t>(g_random());
  dump.cn0 = static_cast<uint16_t>(g_random());
  dump.lock = static_cast<uint16_t>(g_random());
  dump.channel = random_int(0, 95);
  dump.generation = random_int(0, 3);
  dump.setup_version = random_int(0, 1);
  dump.last = random_int(0, 1);
  dump.first = random_int(0, 1);
  dump.saturated = random_int(0, 1);
  dump.freq_committed = random_int(0, 1);
  dump.gap = random_int(0, 1);
  dump.aligned = random_int(0, 1);
  dump.boundary = g_random();
  for (int c = 0; c < 6; c++) {
    dump.sum_i[c] = random_int(-(1 << 23), (1 << 23) - 1);
    dump.sum_q[c] = random_int(-(1 << 23), (1 << 23) - 1);
  }
  dump.start_phase = static_cast<uint32_t>(g_random());
  dump.carr_freq = static_cast<uint32_t>(g_random());
  dump.code_rate = static_cast<uint32_t>(g_random());
  return dump;
}

Shape random_shape(const Dump& dump) {
  Shape shape;
  shape.channel = dump.channel;
  shape.generation = dump.generation;
  shape.boundary_tag = static_cast<int>(dump.boundary & 0xFFFF);
  shape.setup_version = random_int(0, 1);
  shape.partial = random_int(0, 1);
  shape.saturated = random_int(0, 255);
  shape.first = random_int(-128, 127);
  shape.step = random_int(0, 63);
  for (int t = 0; t < 8; t++) {
    shape.sum_i[t] = random_int(-(1 << 23), (1 << 23) - 1);
    shape.sum_q[t] = random_int(-(1 << 23), (1 << 23) - 1);
  }
  return shape;
}

Meas random_meas(int channel, uint64_t sample, uint32_t index) {
  Meas meas;
  meas.channel = channel;
  meas.generation = random_int(0, 3);
  meas.state = random_int(0, 4);
  meas.code_frac = static_cast<uint32_t>(g_random());
  meas.code_chip = static_cast<uint32_t>(g_random()) & 0xFFFFF;
  meas.epoch = static_cast<uint32_t>(g_random());
  meas.code_rate = static_cast<uint32_t>(g_random());
  meas.carr_phase = static_cast<uint32_t>(g_random());
  meas.carr_freq = static_cast<uint32_t>(g_random());
  meas.carr_cycles = g_random() & 0xFFFFFFFFFFull;
  meas.cn0 = static_cast<uint16_t>(g_random());
  meas.status = static_cast<uint16_t>(g_random());
  meas.residual = static_cast<uint32_t>(g_random());
  meas.strobe_sample = sample;
  meas.strobe_index = index;
  return meas;
}

// Register offsets
constexpr uint32_t kId = 0x0000;
constexpr uint32_t kControl = 0x000C;
constexpr uint32_t kTimeLo = 0x0010;
constexpr uint32_t kTimeHi = 0x0014;
constexpr uint32_t kIrqStatus = 0x0020;
constexpr uint32_t kIrqEnable = 0x0024;
constexpr uint32_t kErrStatus = 0x0028;
constexpr uint32_t kRefuseCount = 0x002C;
constexpr uint32_t kPpsCmpLo = 0x0040;
constexpr uint32_t kPpsCtrl = 0x004C;
constexpr uint32_t kPpsWidth = 0x0050;
constexpr uint32_t kStbCmpHi = 0x0064;
constexpr uint32_t kStbCtrl = 0x006C;
constexpr uint32_t kIcCtrl = 0x0100;
constexpr uint32_t kIcThresh = 0x0104;
constexpr uint32_t kStCarrFreq = 0x0204;
constexpr uint32_t kStCodeChip = 0x0210;
constexpr uint32_t kStStartHi = 0x021C;
constexpr uint32_t kStLfsrTaps1 = 0x0250;
constexpr uint32_t kStSecData3 = 0x029C;
constexpr uint32_t kStInterval = 0x02A4;
constexpr uint32_t kStMask = 0x02A8;
constexpr uint32_t kCmd = 0x02B0;
constexpr uint32_t kChStatus = 0x0400;
constexpr uint32_t kCtxSel = 0x0600;
constexpr uint32_t kCtxCarrPhase = 0x0604;
constexpr uint32_t kCtxCyclesHi = 0x0610;
constexpr uint32_t kCtxEpoch = 0x0620;
constexpr uint32_t kCode = 0x4000;
constexpr uint32_t kDumpRing = 0x0700;
constexpr uint32_t kMeasRing = 0x0740;
constexpr uint32_t kBaseLo = 0x00;
constexpr uint32_t kBaseHi = 0x04;
constexpr uint32_t kSizeLog2 = 0x08;
constexpr uint32_t kRingCtrl = 0x0C;
constexpr uint32_t kRdPtr = 0x10;
constexpr uint32_t kWrPtr = 0x14;
constexpr uint32_t kDropCount = 0x18;
constexpr uint32_t kErrAddrLo = 0x1C;
constexpr uint32_t kErrAddrHi = 0x20;
constexpr uint32_t kWatermark = 0x24;
constexpr uint32_t kTimeout = 0x28;
constexpr uint32_t kSeq = 0x2C;

constexpr int kOkay = 0;
constexpr int kSlverr = 2;
constexpr int kDecerr = 3;

// Interrupt and error bits
constexpr uint32_t kIrqWatermark = 1u << 0;
constexpr uint32_t kIrqTimeout = 1u << 1;
constexpr uint32_t kIrqMeasDone = 1u << 2;
constexpr uint32_t kIrqPps = 1u << 3;
constexpr uint32_t kIrqStrobe = 1u << 4;
constexpr uint32_t kIrqError = 1u << 8;
constexpr uint32_t kErrDumpAxi = 1u << 0;
constexpr uint32_t kErrMeasAxi = 1u << 1;
constexpr uint32_t kErrDumpDrop = 1u << 2;
constexpr uint32_t kErrMeasDrop = 1u << 3;
constexpr uint32_t kErrInputProtocol = 1u << 4;
constexpr uint32_t kErrUpdateMissed = 1u << 5;
constexpr uint32_t kErrStartLate = 1u << 6;
constexpr uint32_t kErrStartBusy = 1u << 7;
constexpr uint32_t kErrCompareRefused = 1u << 8;
constexpr uint32_t kErrStrobeRefused = 1u << 9;
constexpr uint32_t kErrCmdRefused = 1u << 10;
constexpr uint32_t kErrQueueDrop = 1u << 12;
constexpr uint32_t kErrShapePair = 1u << 13;
constexpr uint32_t kStShape = 0x02E4;
constexpr uint32_t kQueueDropCount = 0x0030;
constexpr uint32_t kQueueDropChan = 0x0034;

// Expected state of one ring, kept from the bus and the sources
struct RingModel {
  uint64_t base = 0;
  int size_log2 = 6;
  uint32_t seq = 0;
  uint32_t wr_ptr = 0;
  bool error = false;
  long error_cycle = -1;
  uint64_t error_addr = 0;
  int64_t last_seq = -1;
  bool pair_half = false;
  long okay = 0;
  long last_okay_cycle = -1;
  long absorbed = 0;
  std::map<uint32_t, Record> sent;

  void fresh() {
    seq = 0;
    wr_ptr = 0;
    error = false;
    last_seq = -1;
    pair_half = false;
    sent.clear();
  }
  uint32_t size() const { return 1u << size_log2; }
  uint32_t ptr_mask() const { return (2u << size_log2) - 1; }
};

RingModel g_ring[2];

// AXI4 memory with backpressure, response delay and error injection
struct AxiSlave {
  struct Burst {
    uint64_t addr = 0;
    int ring = 0;
    int beats = 0;
    Record data = Record(64, 0);
    long aw_cycle = 0;
    long valid_since = 0;
    long b_ready_cycle = 0;
    int resp = kOkay;
  };

  double aw_ready_chance = 1.0;
  double w_ready_chance = 1.0;
  double stall_chance = 0.0;
  int stall_length = 0;
  int b_delay_min = 1;
  int b_delay_max = 1;
  std::function<int(long)> error_plan;

  std::deque<Burst> w_pending;
  std::deque<Burst> b_pending;
  std::map<uint64_t, uint8_t> memory;
  long bursts = 0;
  long outstanding = 0;
  long max_outstanding = 0;
  long aw_valid_since = -1;
  int stall = 0;
  long last_b_cycle = 0;
  std::vector<long> aw_cycles;
  bool aw_ready = false;
  bool w_ready = false;

  void reset() {
    bursts = 0;
    w_pending.clear();
    b_pending.clear();
    outstanding = 0;
    aw_valid_since = -1;
    stall = 0;
  }
};

AxiSlave g_slave;

int ring_of(uint64_t addr) {
  for (int r = 0; r < 2; r++) {
    const uint64_t span = uint64_t{64} << g_ring[r].size_log2;
    if (addr >= g_ring[r].base && addr < g_ring[r].base + span) return r;
  }
  return -1;
}

// Stand-ins for the front end and the tracking path
struct Front {
  uint64_t sample_count = 0;
  uint32_t strobe_count = 0;
  uint64_t strobe_last = 0;
  uint32_t ic_thresh = 0xC0;
  bool pps_armed = false;
  bool stb_armed = false;
  int block_period = 0;
  bool pulse_pps_refused = false;
  bool pulse_stb_refused = false;
  bool pulse_pps = false;
  bool pulse_strobe_taken = false;
  bool pulse_strobe_refused = false;
  bool pulse_proto = false;
  bool pulse_update_missed = false;
  bool pulse_block = false;
  bool pulse_acq_done = false;
  bool pulse_loop_event = false;
  bool pulse_sync_event = false;
  bool pulse_loop_late = false;
  bool pulse_acq_cmd = false;
  int acq_cmd_result = 0;
  std::vector<std::pair<std::string, long>> pulses;
  long meas_done_count = 0;
  long meas_done_cycle = -1;
};

struct Track {
  int cmd_delay = 0;
  int cmd_result = 0;
  int queue_drop = -1;
  long cmd_seen_cycle = -1;
  long cmd_done_cycle = -1;
  int cmd_count = 0;
  int cmd_wait = -1;
  uint32_t status[96] = {};
  int ctx_delay = 3;
  int ctx_wait = -1;
  long ctx_done_cycle = -1;
  int ctx_requests = 0;
  int code_delay = 2;
  int code_wait = -1;
  long code_done_cycle = -1;
  uint32_t code_memory[4096] = {};
  std::deque<Dump> dumps;
  std::deque<Shape> shapes;
  long shape_pops = 0;
  long shape_pair_errors = 0;
  std::deque<Meas> meas;
  double dump_gap_chance = 0.0;
  bool dump_valid = false;
  bool meas_valid = false;
  bool done_now = false;
  long dumps_taken = 0;
  long meas_taken = 0;
  // Loop status register file: the word read in one cycle shows in the next
  uint32_t loop_status[96] = {};
  uint32_t loop_read = 0;
  std::vector<std::pair<long, int>> loop_channels;
};

// A unit behind a register window
struct Window {
  int delay = 0;
  bool error = true;
  uint32_t rdata = 0;
  int waited = 0;
  long requests = 0;
  bool last_write = false;
  uint32_t last_addr = 0;
  uint32_t last_wdata = 0;
  long valid_cycles = 0;
  bool pending = false;
};

Window g_win[4];

Front g_front;
Track g_track;
Vcsl_host* g_dut = nullptr;
VerilatedContext* g_context = nullptr;
long g_cycle = 0;
bool g_in_reset = false;

// Full-width helpers for wide ports
uint64_t cmd_field(const char* name, int width) {
  return get_bits(g_dut->host_track_cmd, kCmdLayout.lsb(name), width);
}

// A dump with SHAPE, with its tap sums in the shape FIFO unless told otherwise
void push_pair(bool with_entry = true) {
  Dump dump = random_dump();
  dump.shape = 1;
  if (with_entry) g_track.shapes.push_back(random_shape(dump));
  g_track.dumps.push_back(dump);
}

// Random traffic: markers, single dumps and pairs
void push_random_source() {
  if (chance(0.1)) {
    g_track.dumps.push_back(random_dump(true));
  } else if (chance(0.3)) {
    push_pair();
  } else {
    g_track.dumps.push_back(random_dump());
  }
}

std::function<void()> g_cycle_hook;

void drive_models() {
  Vcsl_host& dut = *g_dut;
  if (g_cycle_hook) g_cycle_hook();

  // AXI memory
  if (g_slave.stall > 0) {
    g_slave.aw_ready = false;
    g_slave.w_ready = false;
    g_slave.stall--;
  } else {
    if (chance(g_slave.stall_chance)) g_slave.stall = g_slave.stall_length;
    g_slave.aw_ready = chance(g_slave.aw_ready_chance);
    g_slave.w_ready = chance(g_slave.w_ready_chance);
  }
  dut.m_axi_awready = g_slave.aw_ready;
  dut.m_axi_wready = g_slave.w_ready;
  const bool b_ready = !g_slave.b_pending.empty() &&
                       g_slave.b_pending.front().b_ready_cycle <= g_cycle;
  dut.m_axi_bvalid = b_ready;
  dut.m_axi_bresp = b_ready ? g_slave.b_pending.front().resp : 0;

  // Front end
  dut.front_host_sample_count = g_front.sample_count;
  dut.front_host_strobe_count = g_front.strobe_count;
  dut.front_host_strobe_last = g_front.strobe_last;
  set_bits(dut.front_host_ic_stat, kIcStat.lsb("thresh"), 12, g_front.ic_thresh);
  dut.front_host_pps_armed = g_front.pps_armed;
  dut.front_host_stb_armed = g_front.stb_armed;
  dut.front_host_pps_refused = g_front.pulse_pps_refused;
  dut.front_host_stb_refused = g_front.pulse_stb_refused;
  dut.front_host_pps_pulse = g_front.pulse_pps;
  dut.front_host_strobe_taken = g_front.pulse_strobe_taken;
  dut.front_host_strobe_busy_refused = g_front.pulse_strobe_refused;
  dut.front_host_proto_error = g_front.pulse_proto;
  dut.track_host_update_missed = g_front.pulse_update_missed;
  dut.acq_host_done = g_front.pulse_acq_done;
  dut.loop_host_event = g_front.pulse_loop_event;
  dut.sync_host_event = g_front.pulse_sync_event;
  dut.loop_host_late = g_front.pulse_loop_late;
  dut.track_host_queue_drop_valid = g_track.queue_drop >= 0;
  dut.track_host_queue_drop = g_track.queue_drop >= 0 ? g_track.queue_drop : 0;
  dut.track_host_acq_cmd_done = g_front.pulse_acq_cmd;
  dut.track_host_acq_cmd_result = g_front.pulse_acq_cmd ? g_front.acq_cmd_result : 0;
  dut.track_host_loop_status = g_track.loop_read;
  dut.front_host_block_pulse =
      g_front.pulse_block || (g_front.block_period > 0 && (g_cycle % g_front.block_period) == 0);

  // Tracking path sources
  g_track.dump_valid = !g_track.dumps.empty() && !g_in_reset;
  dut.loop_host_valid = g_track.dump_valid;
  if (g_track.dump_valid) {
    const Dump& dump = g_track.dumps.front();
    set_bits(dut.loop_host_dump, kDump.lsb("start_marker"), 1, dump.marker && !dump.apply);
    set_bits(dut.loop_host_dump, kDump.lsb("apply_marker"), 1, dump.marker && dump.apply);
    uint64_t res = 0;
    res |= uint64_t(dump.phase_err) << kLoopRes.lsb("phase_err");
    res |= uint64_t(dump.code_err) << kLoopRes.lsb("code_err");
    res |= uint64_t(dump.cn0) << kLoopRes.lsb("cn0");
    res |= uint64_t(dump.lock) << kLoopRes.lsb("flags");
    dut.loop_host_res = res;
    set_bits(dut.loop_host_dump, kDump.lsb("channel"), 7, dump.channel);
    set_bits(dut.loop_host_dump, kDump.lsb("generation"), 2, dump.generation);
    set_bits(dut.loop_host_dump, kDump.lsb("setup_version"), 1, dump.setup_version);
    set_bits(dut.loop_host_dump, kDump.lsb("last"), 1, dump.last);
    set_bits(dut.loop_host_dump, kDump.lsb("first"), 1, dump.first);
    set_bits(dut.loop_host_dump, kDump.lsb("saturated"), 1, dump.saturated);
    set_bits(dut.loop_host_dump, kDump.lsb("freq_committed"), 1, dump.freq_committed);
    set_bits(dut.loop_host_dump, kDump.lsb("gap"), 1, dump.gap);
    set_bits(dut.loop_host_dump, kDump.lsb("shape"), 1, dump.shape);
    set_bits(dut.loop_host_dump, kDump.lsb("aligned"), 1, dump.aligned);
    set_bits(dut.loop_host_dump, kDump.lsb("boundary"), 64, dump.boundary);
    for (int c = 0; c < 6; c++) {
      const int sum_lsb = kDump.lsb("sums") + 48 * c;
      set_bits(dut.loop_host_dump, sum_lsb + 24, 24, static_cast<uint32_t>(dump.sum_i[c]));
      set_bits(dut.loop_host_dump, sum_lsb, 24, static_cast<uint32_t>(dump.sum_q[c]));
    }
    set_bits(dut.loop_host_dump, kDump.lsb("start_phase"), 32, dump.start_phase);
    set_bits(dut.loop_host_dump, kDump.lsb("carr_freq"), 32, dump.carr_freq);
    set_bits(dut.loop_host_dump, kDump.lsb("code_rate"), 32, dump.code_rate);
  }
  dut.track_host_shape_valid = !g_track.shapes.empty() && !g_in_reset;
  if (!g_track.shapes.empty()) {
    const Shape& shape = g_track.shapes.front();
    set_bits(dut.track_host_shape, kShape.lsb("channel"), 7, shape.channel);
    set_bits(dut.track_host_shape, kShape.lsb("generation"), 2, shape.generation);
    set_bits(dut.track_host_shape, kShape.lsb("boundary_tag"), 16, shape.boundary_tag);
    set_bits(dut.track_host_shape, kShape.lsb("setup_version"), 1, shape.setup_version);
    set_bits(dut.track_host_shape, kShape.lsb("partial"), 1, shape.partial);
    set_bits(dut.track_host_shape, kShape.lsb("saturated"), 8, shape.saturated);
    set_bits(dut.track_host_shape, kShape.lsb("first"), 8,
             static_cast<uint32_t>(shape.first) & 0xFF);
    set_bits(dut.track_host_shape, kShape.lsb("step"), 6, shape.step);
    for (int t = 0; t < 8; t++) {
      const int sum_lsb = kShape.lsb("sums") + 48 * t;
      set_bits(dut.track_host_shape, sum_lsb + 24, 24, static_cast<uint32_t>(shape.sum_i[t]));
      set_bits(dut.track_host_shape, sum_lsb, 24, static_cast<uint32_t>(shape.sum_q[t]));
    }
  }
  g_track.meas_valid = !g_track.meas.empty() && !g_in_reset;
  dut.track_host_meas_valid = g_track.meas_valid;
  if (g_track.meas_valid) {
    const Meas& meas = g_track.meas.front();
    set_bits(dut.track_host_meas, kMeas.lsb("channel"), 7, meas.channel);
    set_bits(dut.track_host_meas, kMeas.lsb("generation"), 2, meas.generation);
    set_bits(dut.track_host_meas, kMeas.lsb("state"), 3, meas.state);
    set_bits(dut.track_host_meas, kMeas.lsb("code_frac"), 32, meas.code_frac);
    set_bits(dut.track_host_meas, kMeas.lsb("code_chip"), 20, meas.code_chip);
    set_bits(dut.track_host_meas, kMeas.lsb("epoch_count"), 32, meas.epoch);
    set_bits(dut.track_host_meas, kMeas.lsb("code_rate"), 32, meas.code_rate);
    set_bits(dut.track_host_meas, kMeas.lsb("carr_phase"), 32, meas.carr_phase);
    set_bits(dut.track_host_meas, kMeas.lsb("carr_freq"), 32, meas.carr_freq);
    set_bits(dut.track_host_meas, kMeas.lsb("carr_cycles"), 40, meas.carr_cycles);
    set_bits(dut.track_host_meas, kMeas.lsb("cn0"), 16, meas.cn0);
    set_bits(dut.track_host_meas, kMeas.lsb("status"), 16, meas.status);
    set_bits(dut.track_host_meas, kMeas.lsb("residual"), 32, meas.residual);
    dut.track_host_meas_strobe_sample = meas.strobe_sample;
    dut.track_host_meas_strobe_index = meas.strobe_index;
  }

  // Context and code memory answers
  dut.track_host_ctx_done = g_track.ctx_wait == 0;
  dut.track_host_code_done = g_track.code_wait == 0;
  dut.track_host_code_rdata = g_track.code_memory[dut.host_track_code_addr & 0xFFF];
  dut.track_host_cmd_done = 0;
  dut.track_host_cmd_result = 0;
  if (g_track.cmd_wait == 0) {
    dut.track_host_cmd_done = 1;
    dut.track_host_cmd_result = g_track.cmd_result;
  }
}

// Answers that depend on this cycle's outputs
void respond_combinational() {
  Vcsl_host& dut = *g_dut;
  const bool valid[4] = {bool(dut.host_front_win_valid), bool(dut.host_sync_win_valid),
                         bool(dut.host_loop_win_valid), bool(dut.host_acq_win_valid)};
  bool done[4];
  uint64_t rsp[4];
  for (int unit = 0; unit < 4; unit++) {
    const Window& w = g_win[unit];
    done[unit] = (valid[unit] || w.pending) && w.waited >= w.delay;
    rsp[unit] = (uint64_t(w.error) << 32) | w.rdata;
  }
  dut.front_host_win_done = done[0];
  dut.front_host_win_rsp = rsp[0];
  dut.sync_host_win_done = done[1];
  dut.sync_host_win_rsp = rsp[1];
  dut.loop_host_win_done = done[2];
  dut.loop_host_win_rsp = rsp[2];
  dut.acq_host_win_done = done[3];
  dut.acq_host_win_rsp = rsp[3];
  const int channel = dut.host_track_status_channel;
  const uint32_t status = channel < 96 ? g_track.status[channel] : 0;
  dut.track_host_status = status;
  if (dut.host_track_cmd_valid && g_track.cmd_delay == 0) {
    dut.track_host_cmd_done = 1;
    dut.track_host_cmd_result = g_track.cmd_result;
  }
  const int channel_ctx = dut.host_track_ctx_channel;
  set_bits(dut.track_host_ctx, kCtx.lsb("carr_phase"), 32, 0x11110000u + channel_ctx);
  set_bits(dut.track_host_ctx, kCtx.lsb("carr_freq"), 32, 0x22220000u + channel_ctx);
  set_bits(dut.track_host_ctx, kCtx.lsb("carr_cycles"), 40, 0xAB33330000ull + channel_ctx);
  set_bits(dut.track_host_ctx, kCtx.lsb("code_frac"), 32, 0x44440000u + channel_ctx);
  set_bits(dut.track_host_ctx, kCtx.lsb("code_chip"), 20, 0x50000u + channel_ctx);
  set_bits(dut.track_host_ctx, kCtx.lsb("code_rate"), 32, 0x66660000u + channel_ctx);
  set_bits(dut.track_host_ctx, kCtx.lsb("epoch_count"), 32, 0x77770000u + channel_ctx);
}

void sample_models() {
  Vcsl_host& dut = *g_dut;

  // Register windows: one request at a time, valid for one cycle, done later
  const bool win_valid[4] = {bool(dut.host_front_win_valid), bool(dut.host_sync_win_valid),
                             bool(dut.host_loop_win_valid), bool(dut.host_acq_win_valid)};
  const uint64_t win_req[4] = {dut.host_front_win_req, dut.host_sync_win_req,
                               dut.host_loop_win_req, dut.host_acq_win_req};
  const bool win_done[4] = {bool(dut.front_host_win_done), bool(dut.sync_host_win_done),
                            bool(dut.loop_host_win_done), bool(dut.acq_host_win_done)};
  int active = 0;
  for (int unit = 0; unit < 4; unit++) {
    Window& w = g_win[unit];
    if (win_valid[unit]) {
      check(!w.pending, "window request while one is open");
      w.pending = true;
      w.valid_cycles++;
      w.requests++;
      w.last_write = (win_req[unit] >> kWinReq.lsb("write")) & 1;
      w.last_addr = (win_req[unit] >> kWinReq.lsb("addr")) & 0x3FF;
      w.last_wdata = static_cast<uint32_t>(win_req[unit] >> kWinReq.lsb("wdata"));
    }
    if (!w.pending) continue;
    active++;
    if (win_done[unit]) {
      w.pending = false;
      w.waited = 0;
    } else {
      w.waited++;
    }
  }
  check(active <= 1, "one window request at a time");

  // Loop status read port
  g_track.loop_channels.emplace_back(g_cycle, dut.host_track_loop_channel);
  if (g_track.loop_channels.size() > 64) g_track.loop_channels.erase(g_track.loop_channels.begin());
  g_track.loop_read = g_track.loop_status[dut.host_track_loop_channel % 96];

  // Pulses to the front end and the tracking path
  auto note = [](bool pulse, const char* name) {
    if (pulse) g_front.pulses.emplace_back(name, g_cycle);
  };
  note(dut.host_front_thresh_write, "thresh");
  note(dut.host_front_pps_arm, "pps_arm");
  note(dut.host_front_pps_disarm, "pps_disarm");
  note(dut.host_front_stb_arm, "stb_arm");
  note(dut.host_front_stb_disarm, "stb_disarm");
  note(dut.host_track_cmd_valid, "cmd");
  if (dut.host_front_meas_done) {
    g_front.meas_done_count++;
    g_front.meas_done_cycle = g_cycle;
  }

  // Command answers
  if (dut.track_host_cmd_done) {
    g_track.cmd_done_cycle = g_cycle;
    g_track.cmd_wait = -1;
  }
  if (dut.host_track_cmd_valid) {
    g_track.cmd_seen_cycle = g_cycle;
    g_track.cmd_count++;
    if (g_track.cmd_delay > 0) g_track.cmd_wait = g_track.cmd_delay;
  }
  if (g_track.cmd_wait > 0) g_track.cmd_wait--;

  // Snapshot and code memory requests
  if (g_track.ctx_wait == 0) {
    g_track.ctx_done_cycle = g_cycle;
    g_track.ctx_wait = -1;
    check(dut.host_track_ctx_req, "ctx request held until done");
  } else if (g_track.ctx_wait > 0) {
    check(dut.host_track_ctx_req, "ctx request held");
    g_track.ctx_wait--;
  } else if (dut.host_track_ctx_req && g_track.ctx_done_cycle != g_cycle - 1) {
    g_track.ctx_requests++;
    g_track.ctx_wait = g_track.ctx_delay;
  }
  if (g_track.code_wait == 0) {
    g_track.code_done_cycle = g_cycle;
    g_track.code_wait = -1;
    if (dut.host_track_code_write) {
      g_track.code_memory[dut.host_track_code_addr & 0xFFF] = dut.host_track_code_wdata;
    }
  } else if (g_track.code_wait > 0) {
    check(dut.host_track_code_req, "code request held");
    g_track.code_wait--;
  } else if (dut.host_track_code_req && g_track.code_done_cycle != g_cycle - 1) {
    g_track.code_wait = g_track.code_delay;
  }

  // Dump and measurement handshakes, numbered as the ring numbers them
  bool flagged_taken = false;
  if (g_track.dump_valid && dut.host_loop_ready) {
    const Dump dump = g_track.dumps.front();
    g_track.dumps.pop_front();
    g_track.dumps_taken++;
    if (!dump.marker && dump.shape) {
      // A pair, or a drop with SHAPE_PAIR when the head entry is not this dump's
      RingModel& ring = g_ring[0];
      const bool have = !g_track.shapes.empty() && !g_in_reset;
      flagged_taken = true;
      check_eq(dut.host_track_shape_pop, have, "shape pop for a flagged dump");
      if (have && g_track.shapes.front().channel == dump.channel &&
          g_track.shapes.front().generation == dump.generation &&
          g_track.shapes.front().boundary_tag == static_cast<int>(dump.boundary & 0xFFFF)) {
        ring.sent[ring.seq] = dump_bytes(dump, ring.seq);
        ring.sent[ring.seq + 1] = shape_bytes(g_track.shapes.front(), ring.seq + 1);
      } else {
        g_track.shape_pair_errors++;
      }
      ring.seq += 2;
    } else if (!dump.marker) {
      RingModel& ring = g_ring[0];
      ring.sent[ring.seq] = dump_bytes(dump, ring.seq);
      ring.seq++;
    }
  }
  if (dut.host_track_shape_pop) {
    check(!g_track.shapes.empty(), "shape pop while valid");
    check(flagged_taken, "shape pop only for a flagged dump");
    if (!g_track.shapes.empty()) g_track.shapes.pop_front();
    g_track.shape_pops++;
  }
  if (g_track.meas_valid && dut.host_track_meas_ready) {
    const Meas meas = g_track.meas.front();
    g_track.meas.pop_front();
    g_track.meas_taken++;
    RingModel& ring = g_ring[1];
    ring.sent[ring.seq] = meas_bytes(meas, ring.seq);
    ring.seq++;
  }

  // AXI memory
  if (dut.m_axi_awvalid && g_slave.aw_valid_since < 0) g_slave.aw_valid_since = g_cycle;
  if (dut.m_axi_awvalid && dut.m_axi_awready) {
    AxiSlave::Burst burst;
    burst.addr = dut.m_axi_awaddr;
    burst.ring = ring_of(burst.addr);
    burst.aw_cycle = g_cycle;
    burst.valid_since = g_slave.aw_valid_since;
    burst.resp = g_slave.error_plan ? g_slave.error_plan(g_slave.bursts) : kOkay;
    g_slave.bursts++;
    g_slave.aw_valid_since = -1;
    g_slave.aw_cycles.push_back(g_cycle);
    check(burst.ring >= 0, "burst address inside a ring", burst.addr, 0);
    if (burst.ring >= 0) {
      const RingModel& ring = g_ring[burst.ring];
      // The registered response lets one more AW out in the next cycle
      check(!(ring.error && burst.valid_since > ring.error_cycle + 1),
            "no new AW after a bus error", burst.valid_since, ring.error_cycle);
    }
    check_eq(dut.m_axi_awlen, 7, "awlen");
    check_eq(dut.m_axi_awsize, 3, "awsize");
    check_eq(dut.m_axi_awburst, 1, "awburst");
    check_eq(dut.m_axi_awcache, 3, "awcache");
    check_eq(dut.m_axi_awprot, 0, "awprot");
    g_slave.w_pending.push_back(burst);
    g_slave.outstanding++;
    if (g_slave.outstanding > g_slave.max_outstanding) g_slave.max_outstanding = g_slave.outstanding;
  }
  if (dut.m_axi_wvalid && dut.m_axi_wready) {
    if (g_slave.w_pending.empty()) {
      check(false, "W beat before its AW");
    } else {
      AxiSlave::Burst& burst = g_slave.w_pending.front();
      check_eq(dut.m_axi_wstrb, 0xFF, "wstrb");
      put_le(burst.data, 8 * burst.beats, 8, dut.m_axi_wdata);
      burst.beats++;
      check_eq(dut.m_axi_wlast, burst.beats == 8, "wlast on the eighth beat");
      if (burst.beats == 8) {
        const long delay = random_int(g_slave.b_delay_min, g_slave.b_delay_max);
        burst.b_ready_cycle = std::max(g_cycle + delay, g_slave.last_b_cycle + 1);
        g_slave.last_b_cycle = burst.b_ready_cycle;
        g_slave.b_pending.push_back(burst);
        g_slave.w_pending.pop_front();
      }
    }
  }
  if (dut.m_axi_bvalid && dut.m_axi_bready) {
    const AxiSlave::Burst burst = g_slave.b_pending.front();
    g_slave.b_pending.pop_front();
    g_slave.outstanding--;
    if (burst.ring >= 0) {
      RingModel& ring = g_ring[burst.ring];
      const bool pair_dump = burst.data[0] == 0x01 && (burst.data[3] & 2);
      if (burst.resp == kOkay && !ring.error) {
        const uint32_t slot = ring.wr_ptr + (ring.pair_half ? 1 : 0);
        const uint64_t want_addr = ring.base + 64ull * (slot & (ring.size() - 1));
        check_eq(burst.addr, want_addr, "record address from the write pointer");
        const uint32_t seq = burst.data[4] | (burst.data[5] << 8) | (burst.data[6] << 16) |
                             (static_cast<uint32_t>(burst.data[7]) << 24);
        check(static_cast<int64_t>(seq) > ring.last_seq, "sequence rises", seq, ring.last_seq);
        ring.last_seq = seq;
        auto sent = ring.sent.find(seq);
        check(sent != ring.sent.end(), "record sequence was sent", seq, 0);
        if (sent != ring.sent.end()) {
          bool same = sent->second == burst.data;
          if (!same && g_failures < 20) {
            for (int i = 0; i < 64; i++) {
              if (sent->second[i] != burst.data[i]) {
                std::printf("  byte %d got %02x want %02x\n", i, burst.data[i], sent->second[i]);
              }
            }
          }
          check(same, "record bytes", seq, 0);
        }
        for (int i = 0; i < 64; i++) g_slave.memory[burst.addr + i] = burst.data[i];
        // WR_PTR steps over a pair on its shape's OKAY
        if (pair_dump) {
          check(!ring.pair_half, "pair dump after a finished pair");
          ring.pair_half = true;
        } else {
          check_eq(burst.data[0] == 0x03, ring.pair_half, "shape record right after its dump");
          const int step = ring.pair_half ? 2 : 1;
          ring.wr_ptr = (ring.wr_ptr + step) & ring.ptr_mask();
          ring.okay += step;
          ring.pair_half = false;
        }
        ring.last_okay_cycle = g_cycle;
      } else if (!ring.error) {
        ring.error = true;
        ring.error_cycle = g_cycle;
        ring.error_addr = burst.addr;
        ring.pair_half = false;
        ring.absorbed++;
      } else {
        ring.absorbed++;
      }
    }
  }
}

void clear_pulses() {
  g_front.pulse_pps_refused = false;
  g_front.pulse_stb_refused = false;
  g_front.pulse_pps = false;
  g_front.pulse_strobe_taken = false;
  g_front.pulse_strobe_refused = false;
  g_front.pulse_proto = false;
  g_front.pulse_update_missed = false;
  g_front.pulse_block = false;
  g_front.pulse_acq_done = false;
  g_front.pulse_loop_event = false;
  g_front.pulse_sync_event = false;
  g_front.pulse_loop_late = false;
  g_track.queue_drop = -1;
  g_front.pulse_acq_cmd = false;
}

void cycle() {
  drive_models();
  g_dut->clk = 0;
  g_dut->eval();
  respond_combinational();
  g_dut->eval();
  sample_models();
  g_context->timeInc(1);
  g_dut->clk = 1;
  g_dut->eval();
  g_context->timeInc(1);
  g_cycle++;
  clear_pulses();
}

void run(int cycles) {
  for (int i = 0; i < cycles; i++) cycle();
}

// AXI4-Lite master
struct AxilResult {
  uint32_t data = 0;
  int resp = 0;
  long accept_cycle = -1;
  long response_cycle = -1;
};

int g_response_delay_max = 0;
int g_w_delay = 0;

void axil_idle() {
  g_dut->s_axil_awvalid = 0;
  g_dut->s_axil_wvalid = 0;
  g_dut->s_axil_arvalid = 0;
  g_dut->s_axil_bready = 0;
  g_dut->s_axil_rready = 0;
}

AxilResult axil_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
  AxilResult result;
  Vcsl_host& dut = *g_dut;
  bool aw_done = false;
  bool w_done = false;
  int w_delay = g_w_delay;
  int b_delay = random_int(0, g_response_delay_max);
  for (int guard = 0; guard < 200000; guard++) {
    dut.s_axil_awvalid = !aw_done;
    dut.s_axil_awaddr = addr;
    dut.s_axil_awprot = random_int(0, 7);
    dut.s_axil_wvalid = !w_done && w_delay == 0;
    dut.s_axil_wdata = data;
    dut.s_axil_wstrb = strb;
    dut.s_axil_bready = aw_done && w_done && b_delay == 0;
    drive_models();
    dut.clk = 0;
    dut.eval();
    respond_combinational();
    dut.eval();
    const bool aw_fire = dut.s_axil_awvalid && dut.s_axil_awready;
    const bool w_fire = dut.s_axil_wvalid && dut.s_axil_wready;
    const bool b_fire = dut.s_axil_bvalid && dut.s_axil_bready;
    if (dut.s_axil_bvalid && !(aw_done && w_done)) check(false, "B before the write handshakes");
    if (b_fire) {
      result.resp = dut.s_axil_bresp;
      result.response_cycle = g_cycle;
    }
    sample_models();
    g_context->timeInc(1);
    dut.clk = 1;
    dut.eval();
    g_context->timeInc(1);
    if (aw_fire) aw_done = true;
    if (w_fire) w_done = true;
    if ((aw_fire || w_fire) && aw_done && w_done && result.accept_cycle < 0) {
      result.accept_cycle = g_cycle;
    }
    if (w_delay > 0) w_delay--;
    if (aw_done && w_done && b_delay > 0) b_delay--;
    g_cycle++;
    clear_pulses();
    if (b_fire) {
      axil_idle();
      return result;
    }
  }
  check(false, "write response timed out", addr, 0);
  axil_idle();
  return result;
}

AxilResult axil_read(uint32_t addr) {
  AxilResult result;
  Vcsl_host& dut = *g_dut;
  bool ar_done = false;
  int r_delay = random_int(0, g_response_delay_max);
  for (int guard = 0; guard < 200000; guard++) {
    dut.s_axil_arvalid = !ar_done;
    dut.s_axil_araddr = addr;
    dut.s_axil_arprot = random_int(0, 7);
    dut.s_axil_rready = ar_done && r_delay == 0;
    drive_models();
    dut.clk = 0;
    dut.eval();
    respond_combinational();
    dut.eval();
    const bool ar_fire = dut.s_axil_arvalid && dut.s_axil_arready;
    const bool r_fire = dut.s_axil_rvalid && dut.s_axil_rready;
    if (ar_fire) result.accept_cycle = g_cycle;
    if (r_fire) {
      result.resp = dut.s_axil_rresp;
      result.data = dut.s_axil_rdata;
      result.response_cycle = g_cycle;
    }
    sample_models();
    g_context->timeInc(1);
    dut.clk = 1;
    dut.eval();
    g_context->timeInc(1);
    if (ar_fire) ar_done = true;
    if (ar_done && r_delay > 0) r_delay--;
    g_cycle++;
    clear_pulses();
    if (r_fire) {
      axil_idle();
      return result;
    }
  }
  check(false, "read response timed out", addr, 0);
  axil_idle();
  return result;
}

uint32_t read_ok(uint32_t addr) {
  const AxilResult result = axil_read(addr);
  check_eq(result.resp, kOkay, "read OKAY");
  return result.data;
}

void write_ok(uint32_t addr, uint32_t data) {
  const AxilResult result = axil_write(addr, data);
  check_eq(result.resp, kOkay, "write OKAY");
}

void reset_dut(int cycles = 4) {
  g_in_reset = true;
  axil_idle();
  g_dut->rst_n = 0;
  run(cycles);
  g_slave.reset();
  for (auto& ring : g_ring) ring = RingModel();
  g_front.meas_done_count = 0;
  g_front.meas_done_cycle = -1;
  g_track.dumps.clear();
  g_track.shapes.clear();
  g_track.shape_pops = 0;
  g_track.shape_pair_errors = 0;
  g_track.meas.clear();
  g_track.cmd_wait = -1;
  g_track.ctx_wait = -1;
  g_track.code_wait = -1;
  for (auto& w : g_win) w = Window();
  g_in_reset = false;
  g_dut->rst_n = 1;
  // First cycle after reset: nothing may be accepted or offered
  g_dut->s_axil_awvalid = 1;
  g_dut->s_axil_wvalid = 1;
  g_dut->s_axil_arvalid = 1;
  g_dut->s_axil_awaddr = kControl;
  g_dut->s_axil_wstrb = 0xF;
  drive_models();
  g_dut->clk = 0;
  g_dut->eval();
  check(!g_dut->s_axil_awready && !g_dut->s_axil_wready && !g_dut->s_axil_arready &&
            !g_dut->s_axil_bvalid && !g_dut->s_axil_rvalid && !g_dut->m_axi_awvalid &&
            !g_dut->m_axi_wvalid && !g_dut->m_axi_bready && !g_dut->host_loop_ready &&
            !g_dut->host_track_meas_ready,
        "quiet in the first cycle after reset");
  axil_idle();
  g_dut->eval();
  g_context->timeInc(1);
  g_dut->clk = 1;
  g_dut->eval();
  g_context->timeInc(1);
  g_cycle++;
}

void setup_ring(int ring, uint64_t base, int size_log2) {
  const uint32_t block = ring ? kMeasRing : kDumpRing;
  write_ok(block + kBaseLo, static_cast<uint32_t>(base));
  write_ok(block + kBaseHi, static_cast<uint32_t>(base >> 32));
  write_ok(block + kSizeLog2, size_log2);
  g_ring[ring].base = base;
  g_ring[ring].size_log2 = size_log2;
}

void enable_ring(int ring) {
  g_ring[ring].fresh();
  write_ok((ring ? kMeasRing : kDumpRing) + kRingCtrl, 1);
}

uint32_t ring_reg(int ring, uint32_t offset) { return read_ok((ring ? kMeasRing : kDumpRing) + offset); }

bool wait_for(const std::function<bool()>& done, int limit) {
  for (int i = 0; i < limit; i++) {
    if (done()) return true;
    cycle();
  }
  return done();
}

void settle(int limit = 200000) {
  const bool quiet = wait_for(
      [] {
        return g_track.dumps.empty() && g_track.meas.empty() && g_slave.outstanding == 0 &&
               g_slave.w_pending.empty() && !g_dut->m_axi_awvalid;
      },
      limit);
  run(20);
  check(quiet, "traffic settles");
}

void fast_slave() {
  g_slave.aw_ready_chance = 1.0;
  g_slave.w_ready_chance = 1.0;
  g_slave.stall_chance = 0.0;
  g_slave.b_delay_min = 1;
  g_slave.b_delay_max = 1;
  g_slave.error_plan = nullptr;
}

void slow_slave() {
  g_slave.aw_ready_chance = 0.6;
  g_slave.w_ready_chance = 0.7;
  g_slave.stall_chance = 0.01;
  g_slave.stall_length = 60;
  g_slave.b_delay_min = 1;
  g_slave.b_delay_max = 300;
  g_slave.error_plan = nullptr;
}

// Register table read from the register map
struct RegisterSpec {
  uint32_t offset;
  uint32_t reset;
  char access;  // R read-only, W read-write, C write-one-to-clear, O write-only
  uint32_t mask;
};

std::vector<RegisterSpec> register_table() {
  std::vector<RegisterSpec> table = {
      {0x0000, 0x43534C42, 'R', 0},          {0x0004, 0x00010100, 'R', 0},
      {0x0008, 0x00008660, 'R', 0},          {0x000C, 0, 'W', 0x1},
      {0x0010, 0, 'R', 0},                   {0x0014, 0, 'R', 0},
      {0x0020, 0, 'C', 0},                   {0x0024, 0, 'W', 0x7011F},
      {0x0028, 0, 'C', 0},                   {0x002C, 0, 'R', 0},
      {0x0030, 0, 'R', 0},                   {0x0034, 0, 'R', 0},
      {0x0040, 0, 'W', 0xFFFFFFFF},          {0x0044, 0, 'W', 0xFFFFFFFF},
      {0x0048, 38400000, 'W', 0xFFFFFFFF},   {0x004C, 0, 'W', 0x2},
      {0x0050, 38400, 'W', 0xFFFFFF},        {0x0060, 0, 'W', 0xFFFFFFFF},
      {0x0064, 0, 'W', 0xFFFFFFFF},          {0x0068, 38400, 'W', 0xFFFFFFFF},
      {0x006C, 0, 'W', 0x6},                 {0x0070, 0, 'R', 0},
      {0x0074, 0, 'R', 0},                   {0x0078, 0, 'R', 0},
      {0x0100, 0xA02, 'W', 0xF07},           {0x0108, 0x2A4, 'W', 0xFFF},
      {0x010C, 0x4, 'W', 0xFF},              {0x0110, 0, 'R', 0},
      {0x0114, 0, 'R', 0},                   {0x0118, 0, 'R', 0},
      {0x011C, 0, 'R', 0},                   {0x0200, 0, 'W', 0xFFFFFFFF},
      {0x0204, 0, 'W', 0xFFFFFFFF},          {0x0208, 0, 'W', 0xFFFFFFFF},
      {0x020C, 0, 'W', 0xFFFFFFFF},          {0x0210, 0, 'W', 0xFFFFF},
      {0x0214, 0, 'W', 0xFFFFF},             {0x0218, 0, 'W', 0xFFFFFFFF},
      {0x021C, 0, 'W', 0x0FFFFFFF},          {0x0220, 0, 'W', 0x77},
      {0x0224, 0, 'W', 0x0FFF0FFF},          {0x0270, 0, 'W', 0x7FFF7FFF},
      {0x02A0, 0x808, 'W', 0x1F1F},          {0x02A4, 0x1, 'W', 0x1331F},
      {0x02A8, 0, 'W', 0x7FFF},              {0x0600, 0, 'O', 0},
      {0x0604, 0, 'R', 0},                   {0x0608, 0, 'R', 0},
      {0x060C, 0, 'R', 0},                   {0x0610, 0, 'R', 0},
      {0x0614, 0, 'R', 0},                   {0x0618, 0, 'R', 0},
      {0x061C, 0, 'R', 0},                   {0x0620, 0, 'R', 0},
  };
  for (uint32_t b = 0; b < 16; b++) {
    table.push_back({0x0140 + 4 * b, 0, 'R', 0});
    table.push_back({0x0180 + 4 * b, 0, 'R', 0});
  }
  for (uint32_t g = 0; g < 2; g++) {
    const uint32_t base = 0x0230 + 0x20 * g;
    table.push_back({base + 0x00, 0, 'W', 0x7FFFFFF});
    table.push_back({base + 0x04, 0, 'W', 0x7FFFFFF});
    table.push_back({base + 0x08, 0, 'W', 0x7FFFFFF});
    table.push_back({base + 0x0C, 0, 'W', 0x7FFFFFF});
    table.push_back({base + 0x10, 0, 'W', 0xFFFFF});
    table.push_back({base + 0x14, 0, 'W', 0x31F});
  }
  for (uint32_t w = 0; w < 4; w++) {
    table.push_back({0x0280 + 4 * w, 0, 'W', 0xFFFFFFFF});
    table.push_back({0x0290 + 4 * w, 0, 'W', 0xFFFFFFFF});
  }
  for (uint32_t w = 0; w < 8; w++) table.push_back({0x02C0 + 4 * w, 0, 'W', 0xFFFFFFFF});
  table.push_back({0x02E0, 0, 'W', 0xFFFF});
  table.push_back({kStShape, 0, 'W', 0x3FFF01});
  for (uint32_t c = 0; c < 96; c += 19) table.push_back({0x0A00 + 4 * c, 0, 'R', 0});
  for (uint32_t c = 0; c < 96; c += 19) table.push_back({0x0400 + 4 * c, 0, 'R', 0});
  table.push_back({0x0400 + 4 * 95, 0, 'R', 0});
  for (uint32_t ring = 0; ring < 2; ring++) {
    const uint32_t base = ring ? kMeasRing : kDumpRing;
    table.push_back({base + kBaseLo, 0, 'W', 0xFFFFF000});
    table.push_back({base + kBaseHi, 0, 'W', 0xFF});
    table.push_back({base + kRdPtr, 0, 'W', 0x1FFFF});
    table.push_back({base + kWrPtr, 0, 'R', 0});
    table.push_back({base + kDropCount, 0, 'R', 0});
    table.push_back({base + kErrAddrLo, 0, 'R', 0});
    table.push_back({base + kErrAddrHi, 0, 'R', 0});
    table.push_back({base + kSeq, 0, 'R', 0});
  }
  table.push_back({kDumpRing + kWatermark, 0, 'W', 0x1FFFF});
  table.push_back({kDumpRing + kTimeout, 0, 'W', 0xFFFFFF});
  return table;
}

// Tests
void test_registers() {
  g_test = "registers";
  reset_dut();
  for (const RegisterSpec& spec : register_table()) {
    char what[64];
    std::snprintf(what, sizeof what, "reset value of 0x%04x", spec.offset);
    check_eq(read_ok(spec.offset), spec.reset, what);
  }
  check_eq(read_ok(kIcThresh), 0xC0, "IC_THRESH reads the servo value");
  check_eq(read_ok(kDumpRing + kSizeLog2), 6, "dump SIZE_LOG2 reset");
  check_eq(read_ok(kMeasRing + kSizeLog2), 6, "meas SIZE_LOG2 reset");
  check_eq(read_ok(kDumpRing + kRingCtrl), 0, "dump CTRL reset");
  check_eq(read_ok(kCmd), 0, "CMD reset");

  // Access types
  for (const RegisterSpec& spec : register_table()) {
    char what[64];
    if (spec.access == 'R') {
      std::snprintf(what, sizeof what, "read-only 0x%04x refuses a write", spec.offset);
      check_eq(axil_write(spec.offset, 0xFFFFFFFF).resp, kSlverr, what);
      std::snprintf(what, sizeof what, "read-only 0x%04x unchanged", spec.offset);
      check_eq(read_ok(spec.offset), spec.reset, what);
    } else if (spec.access == 'W') {
      std::snprintf(what, sizeof what, "0x%04x reads written ones", spec.offset);
      write_ok(spec.offset, 0xFFFFFFFF);
      check_eq(read_ok(spec.offset), spec.mask, what);
      std::snprintf(what, sizeof what, "0x%04x reads written zeros", spec.offset);
      write_ok(spec.offset, 0);
      check_eq(read_ok(spec.offset), 0, what);
      write_ok(spec.offset, spec.reset);
    } else if (spec.access == 'O') {
      std::snprintf(what, sizeof what, "write-only 0x%04x reads 0", spec.offset);
      check_eq(read_ok(spec.offset), 0, what);
    }
  }

  // Clamped ring size
  write_ok(kDumpRing + kSizeLog2, 31);
  check_eq(read_ok(kDumpRing + kSizeLog2), 16, "SIZE_LOG2 above 16 taken as 16");
  write_ok(kDumpRing + kSizeLog2, 2);
  check_eq(read_ok(kDumpRing + kSizeLog2), 6, "SIZE_LOG2 below 6 taken as 6");
  write_ok(kDumpRing + kSizeLog2, 9);
  check_eq(read_ok(kDumpRing + kSizeLog2), 9, "SIZE_LOG2 in range");

  // TIME_HI latch
  g_front.sample_count = 0x0000000512345678ull;
  check_eq(read_ok(kTimeHi), 0, "TIME_HI before a TIME_LO read");
  check_eq(read_ok(kTimeLo), 0x12345678, "TIME_LO");
  g_front.sample_count = 0x0000000712345679ull;
  check_eq(read_ok(kTimeHi), 5, "TIME_HI latched by TIME_LO");
  g_front.sample_count = 0;

  // Armed bits come from the front end
  g_front.pps_armed = true;
  g_front.stb_armed = true;
  check_eq(read_ok(kPpsCtrl) & 1, 1, "PPS_CTRL.ARM reads armed");
  check_eq(read_ok(kStbCtrl) & 1, 1, "STB_CTRL.ARM reads armed");
  g_front.pps_armed = false;
  g_front.stb_armed = false;

  // Outputs to the front end follow the registers
  write_ok(kIcCtrl, 0x507);
  check_eq(get_bits(&g_dut->host_front_ic_cfg, kIcCfg.lsb("dc_shift"), 4), 5, "ic_cfg.dc_shift");
  check_eq(get_bits(&g_dut->host_front_ic_cfg, kIcCfg.lsb("servo_enable"), 1), 1, "ic_cfg.servo");
  write_ok(kStbCmpHi, 0xCAFE0001);
  write_ok(kStbCtrl, 0x6);
  check_eq(get_bits(g_dut->host_front_stb_cmp, kCompare.lsb("compare") + 32, 32), 0xCAFE0001,
           "stb compare high word");
  check_eq(get_bits(g_dut->host_front_stb_cmp, kCompare.lsb("on_pps"), 1), 1, "stb on_pps");
  write_ok(kControl, 1);
  check_eq(g_dut->host_front_input_enable, 1, "input enable");
  write_ok(kPpsWidth, 0x123456);
  check_eq(g_dut->host_front_pps_width, 0x123456, "pps width");
}

void test_slverr() {
  g_test = "slverr";
  reset_dut();
  const uint32_t unlisted[] = {0x0018, 0x001C, 0x0038, 0x0054, 0x007C, 0x0120, 0x013C,
                               0x01C0, 0x01FC, 0x0228, 0x022C, 0x0248, 0x024C, 0x0268,
                               0x0274, 0x02AC, 0x02B4, 0x02E8, 0x02FC, 0x0300, 0x0580,
                               0x05FC, 0x0624, 0x06FC, 0x0730, 0x073C, 0x0770, 0x0800,
                               0x08FC, 0x0900, 0x3FFC, 0x8000, 0xFFFC, 0x0002, 0x4001,
                               0x0340, 0x037C, 0x0B80, 0x0BFC};
  for (uint32_t addr : unlisted) {
    char what[64];
    std::snprintf(what, sizeof what, "read of unlisted 0x%04x", addr);
    const AxilResult read = axil_read(addr);
    check_eq(read.resp, kSlverr, what);
    check_eq(read.data, 0, "SLVERR read data 0");
    std::snprintf(what, sizeof what, "write of unlisted 0x%04x", addr);
    check_eq(axil_write(addr, 0xFFFFFFFF).resp, kSlverr, what);
  }

  // Partial strobes have no effect
  for (uint32_t strb : {0x0u, 0x1u, 0x7u, 0xEu, 0x8u}) {
    check_eq(axil_write(kStCarrFreq, 0x12345678, strb).resp, kSlverr, "partial strobe");
  }
  check_eq(read_ok(kStCarrFreq), 0, "partial strobe has no effect");
  check_eq(axil_write(kCmd, 0x105, 0x3).resp, kSlverr, "partial strobe on CMD");
  run(5);
  check_eq(g_track.cmd_count, 0, "partial strobe issues no command");

  // Ring geometry is locked while the ring is enabled or quiescing
  setup_ring(0, 0x10000000ull, 6);
  enable_ring(0);
  check_eq(axil_write(kDumpRing + kBaseLo, 0x20000000).resp, kSlverr, "BASE_LO while enabled");
  check_eq(axil_write(kDumpRing + kBaseHi, 1).resp, kSlverr, "BASE_HI while enabled");
  check_eq(axil_write(kDumpRing + kSizeLog2, 7).resp, kSlverr, "SIZE_LOG2 while enabled");
  check_eq(read_ok(kDumpRing + kBaseLo), 0x10000000, "BASE_LO unchanged");
  check_eq(read_ok(kDumpRing + kSizeLog2), 6, "SIZE_LOG2 unchanged");
  check_eq(axil_write(kMeasRing + kBaseLo, 0x30000000).resp, kOkay, "other ring unlocked");

  // Quiescing: hold a response so the quiesce lasts
  g_slave.b_delay_min = 400;
  g_slave.b_delay_max = 400;
  g_track.dumps.push_back(random_dump());
  run(30);
  write_ok(kDumpRing + kRingCtrl, 0);
  check_eq(read_ok(kDumpRing + kRingCtrl), 2, "BUSY while quiescing");
  check_eq(axil_write(kDumpRing + kBaseLo, 0x20000000).resp, kSlverr, "BASE_LO while quiescing");
  check_eq(axil_write(kDumpRing + kSizeLog2, 7).resp, kSlverr, "SIZE_LOG2 while quiescing");
  check(wait_for([] { return g_slave.outstanding == 0; }, 2000), "response returns");
  run(5);
  check_eq(read_ok(kDumpRing + kRingCtrl), 0, "quiesce ends");
  check_eq(axil_write(kDumpRing + kSizeLog2, 7).resp, kOkay, "SIZE_LOG2 once disabled");
  fast_slave();

  // CTX_SEL above 95
  check_eq(axil_write(kCtxSel, 96).resp, kSlverr, "CTX_SEL 96");
  check_eq(axil_write(kCtxSel, 127).resp, kSlverr, "CTX_SEL 127");
  run(10);
  check_eq(g_track.ctx_requests, 0, "refused CTX_SEL makes no request");
  check_eq(axil_write(kCtxSel, 95).resp, kOkay, "CTX_SEL 95");
}

// Pulse in cycle a + 2 for a write accepted in cycle a
void expect_pulse(uint32_t addr, uint32_t data, const char* name) {
  g_front.pulses.clear();
  const AxilResult result = axil_write(addr, data);
  check_eq(result.resp, kOkay, "pulse write OKAY");
  run(5);
  int count = 0;
  for (const auto& pulse : g_front.pulses) {
    if (pulse.first == name) {
      count++;
      char what[80];
      std::snprintf(what, sizeof what, "%s pulse in cycle a + 2", name);
      check_eq(pulse.second, result.accept_cycle + 2, what);
    }
  }
  check_eq(count, 1, name);
  check_eq(g_front.pulses.size(), 1, "one pulse only");
}

void test_pulses() {
  g_test = "pulses";
  reset_dut();
  for (int w_delay : {0, 3}) {
    g_w_delay = w_delay;
    g_response_delay_max = 3;
    expect_pulse(kPpsCtrl, 1, "pps_arm");
    expect_pulse(kPpsCtrl, 0, "pps_disarm");
    expect_pulse(kStbCtrl, 3, "stb_arm");
    expect_pulse(kStbCtrl, 2, "stb_disarm");
    expect_pulse(kIcThresh, 0x123, "thresh");
    check_eq(g_dut->host_front_thresh_value, 0x123, "threshold value");
    g_track.cmd_delay = 0;
    g_track.cmd_result = 0;
    expect_pulse(kCmd, 0x205, "cmd");
  }
  g_w_delay = 0;
  g_response_delay_max = 0;

  // The compare is in place when its arm pulse arrives
  write_ok(kPpsCmpLo, 0xABCDEF01);
  write_ok(kPpsCtrl, 3);
  check_eq(get_bits(g_dut->host_front_pps_cmp, kCompare.lsb("compare"), 32), 0xABCDEF01,
           "pps compare");
  check_eq(get_bits(g_dut->host_front_pps_cmp, kCompare.lsb("periodic"), 1), 1, "pps periodic");
}

void test_commands() {
  g_test = "commands";
  reset_dut();

  // Staged image reaches the command
  write_ok(kStCarrFreq, 0x89ABCDEF);
  write_ok(kStCodeChip, 0xFFFFFFFF);
  write_ok(kStStartHi, 0xFFFFFFFF);
  write_ok(kStLfsrTaps1, 0x5555555);
  write_ok(kStSecData3, 0x80000001);
  write_ok(kStInterval, 0x12214);
  write_ok(kStMask, 0x15);
  g_track.cmd_delay = 0;
  g_track.cmd_result = 0;
  write_ok(kCmd, 0x0142);
  check_eq(cmd_field("op", 3), 1, "cmd op");
  check_eq(cmd_field("channel", 7), 0x42, "cmd channel");
  check_eq(cmd_field("mask", 5), 0x15, "cmd mask");
  check_eq(cmd_field("carr_freq", 32), 0x89ABCDEF, "image carrier frequency");
  check_eq(cmd_field("code_chip", 20), 0xFFFFF, "image code chip");
  check_eq(cmd_field("start_block", 60) >> 32, 0x0FFFFFFF, "image start block high");
  check_eq(cmd_field("lfsr1.taps", 27), 0x5555555, "image lfsr 1 taps");
  check_eq(get_bits(g_dut->host_track_cmd, kCmdLayout.lsb("sec_data") + 96, 32), 0x80000001,
           "image data secondary word 3");
  check_eq(cmd_field("interval_epochs", 5), 0x14, "image interval");
  check_eq(cmd_field("align", 2), 2, "image align");
  check_eq(cmd_field("sum_shift", 2), 2, "image sum shift");
  check_eq(cmd_field("one_bit", 1), 1, "image one bit");
  check_eq(cmd_field("offset_early", 5), 8, "image offset early reset");
  check_eq(read_ok(kCmd), 0x4200, "CMD reads accepted and channel");

  // A start whose answer comes late holds the response
  for (int delay : {1, 7, 40}) {
    g_track.cmd_delay = delay;
    g_track.cmd_result = 0;
    const AxilResult result = axil_write(kCmd, 0x0103);
    check(result.response_cycle > g_track.cmd_done_cycle, "B after the command answer",
          result.response_cycle, g_track.cmd_done_cycle);
    check_eq(g_track.cmd_done_cycle - g_track.cmd_seen_cycle, delay, "answer delay");
  }

  // Refusals
  struct Case {
    int result;
    uint32_t error_bit;
  };
  const Case cases[] = {{3, kErrStartLate}, {2, kErrStartBusy}, {4, kErrCmdRefused},
                        {5, kErrCmdRefused}, {6, kErrCmdRefused}, {7, kErrCmdRefused}};
  uint32_t refusals = 0;
  for (const Case& item : cases) {
    g_track.cmd_delay = random_int(0, 5);
    g_track.cmd_result = item.result;
    write_ok(kCmd, 0x0210 + item.result);
    refusals++;
    check_eq(read_ok(kCmd), (static_cast<uint32_t>(0x10 + item.result) << 8) | item.result,
             "CMD reads the refusal");
    check_eq(read_ok(kErrStatus), item.error_bit, "refusal error bit");
    check_eq(read_ok(kRefuseCount), refusals, "REFUSE_COUNT");
    check_eq(read_ok(kIrqStatus), kIrqError, "IRQ_STATUS.ERROR");
    write_ok(kErrStatus, 0xFFFFFFFF);
    check_eq(read_ok(kErrStatus), 0, "ERR_STATUS cleared");
  }

  // A channel above 95 is refused here
  const int before = g_track.cmd_count;
  g_track.cmd_result = 0;
  write_ok(kCmd, 0x0160);
  check_eq(g_track.cmd_count, before, "bad channel never reaches the tracking path");
  check_eq(read_ok(kCmd), (0x60u << 8) | 1, "BAD_CHANNEL");
  check_eq(read_ok(kErrStatus), kErrCmdRefused, "bad channel sets CMD_REFUSED");
  check_eq(read_ok(kRefuseCount), refusals + 1, "bad channel counts");
  write_ok(kErrStatus, kErrCmdRefused);

  // Front-end refusals
  g_front.pulse_pps_refused = true;
  cycle();
  g_front.pulse_stb_refused = true;
  g_front.pulse_strobe_refused = true;
  cycle();
  run(2);
  check_eq(read_ok(kErrStatus), kErrCompareRefused | kErrStrobeRefused, "front refusals");
  check_eq(read_ok(kRefuseCount), refusals + 4, "front refusals count, two in one cycle");
  g_front.pulse_proto = true;
  g_front.pulse_update_missed = true;
  cycle();
  run(2);
  check_eq(read_ok(kErrStatus),
           kErrCompareRefused | kErrStrobeRefused | kErrInputProtocol | kErrUpdateMissed,
           "protocol and update errors");
  write_ok(kErrStatus, kErrCompareRefused);
  check_eq(read_ok(kErrStatus), kErrStrobeRefused | kErrInputProtocol | kErrUpdateMissed,
           "W1C clears only written ones");
  write_ok(kErrStatus, 0xFFFFFFFF);

  // Channel status
  for (int c = 0; c < 96; c++) {
    g_track.status[c] = static_cast<uint32_t>(g_random()) & 0x7FF;
  }
  for (int c : {0, 1, 17, 63, 94, 95}) {
    const uint32_t raw = g_track.status[c];
    const uint32_t state = (raw >> kStatus.lsb("state")) & 7;
    const uint32_t generation = (raw >> kStatus.lsb("generation")) & 3;
    const uint32_t commit = (raw >> kStatus.lsb("commit_pending")) & 1;
    const uint32_t abort = (raw >> kStatus.lsb("abort_pending")) & 1;
    const uint32_t version = (raw >> kStatus.lsb("setup_version")) & 1;
    const uint32_t result = (raw >> kStatus.lsb("last_result")) & 7;
    const uint32_t want = state | (generation << 4) | (commit << 8) | (abort << 9) |
                          (version << 10) | (result << 12);
    check_eq(read_ok(kChStatus + 4 * c), want, "CH_STATUS");
  }

  // Snapshot waits for the tracking path
  for (int delay : {0, 5, 30}) {
    g_track.ctx_delay = delay;
    const AxilResult result = axil_write(kCtxSel, 33);
    check_eq(result.resp, kOkay, "CTX_SEL OKAY");
    check(result.response_cycle > g_track.ctx_done_cycle, "CTX_SEL B after the snapshot",
          result.response_cycle, g_track.ctx_done_cycle);
  }
  check_eq(read_ok(kCtxCarrPhase), 0x11110000u + 33, "CTX_CARR_PHASE");
  check_eq(read_ok(kCtxCyclesHi), 0xAB, "CTX_CYCLES_HI");
  check_eq(read_ok(kCtxEpoch), 0x77770000u + 33, "CTX_EPOCH");
  check_eq(read_ok(kCtxSel), 0, "CTX_SEL reads 0");

  // Code memory window
  for (int delay : {0, 3, 50}) {
    g_track.code_delay = delay;
    const uint32_t word = random_int(0, 4095);
    const uint32_t value = static_cast<uint32_t>(g_random());
    const AxilResult write = axil_write(kCode + 4 * word, value);
    check(write.response_cycle > g_track.code_done_cycle, "code write B after done");
    check_eq(g_track.code_memory[word], value, "code word written");
    const AxilResult read = axil_read(kCode + 4 * word);
    check_eq(read.data, value, "code word read back");
    check(read.response_cycle > g_track.code_done_cycle, "code read R after done");
  }
}

void test_dump_burst(bool slow) {
  g_test = slow ? "dump burst, slow bus" : "dump burst";
  reset_dut();
  if (slow) {
    slow_slave();
  } else {
    fast_slave();
  }
  setup_ring(0, 0x0012340000ull, 10);
  enable_ring(0);
  g_track.dumps.push_back(random_dump(true));
  for (int i = 0; i < 96; i++) {
    g_track.dumps.push_back(random_dump());
    if (i % 10 == 3) g_track.dumps.push_back(random_dump(true));
  }
  const long start = g_cycle;
  settle();
  check_eq(g_ring[0].okay, 96, "96 records written");
  check_eq(ring_reg(0, kWrPtr), 96, "WR_PTR");
  check_eq(ring_reg(0, kSeq), 96, "SEQ");
  check_eq(ring_reg(0, kDropCount), 0, "no drops");
  check_eq(read_ok(kErrStatus), 0, "no errors");
  if (!slow) {
    // A burst every eight cycles with a ready slave
    const auto& cycles = g_slave.aw_cycles;
    const long span = cycles.back() - cycles[cycles.size() - 96];
    check(span <= 95 * 8 + 8, "one burst every eight cycles", span, 95 * 8);
    std::printf("  96 bursts issued over %ld cycles (%ld after the first dump)\n", span,
                cycles.back() - start);
  }
  fast_slave();
}

void test_outstanding() {
  g_test = "outstanding";
  reset_dut();
  fast_slave();
  g_slave.b_delay_min = 300;
  g_slave.b_delay_max = 300;
  g_slave.max_outstanding = 0;
  setup_ring(0, 0x0000100000ull, 8);
  setup_ring(1, 0x0000200000ull, 8);
  enable_ring(0);
  enable_ring(1);
  for (int i = 0; i < 40; i++) g_track.dumps.push_back(random_dump());
  for (int c = 0; c < 20; c++) g_track.meas.push_back(random_meas(c, 1000, 7));
  settle();
  check_eq(g_slave.max_outstanding, 8, "eight bursts outstanding, never more");
  check_eq(g_ring[0].okay, 40, "dump records");
  check_eq(g_ring[1].okay, 20, "measurement records");
  fast_slave();
}

void test_ring_full_and_wrap() {
  g_test = "ring full and wrap";
  reset_dut();
  slow_slave();
  g_slave.b_delay_max = 40;
  setup_ring(0, 0x00ABCDE000ull & ~0xFFFull, 6);
  g_ring[0].base = 0x00ABCDE000ull & ~0xFFFull;
  enable_ring(0);
  for (int i = 0; i < 64; i++) g_track.dumps.push_back(random_dump());
  settle();
  check_eq(ring_reg(0, kWrPtr), 64, "ring filled");
  for (int i = 0; i < 232; i++) g_track.dumps.push_back(random_dump());
  settle();
  // 64 written, 192 wait in the FIFO, 40 dropped
  check_eq(g_ring[0].okay, 64, "ring holds 64");
  check_eq(ring_reg(0, kWrPtr), 64, "WR_PTR at full");
  check_eq(ring_reg(0, kSeq), 296, "SEQ counts drops");
  check_eq(ring_reg(0, kDropCount), 40, "drops past the FIFO");
  check_eq(read_ok(kErrStatus), kErrDumpDrop, "DUMP_DROP");
  write_ok(kErrStatus, kErrDumpDrop);

  // Reading frees space, the waiting records wrap around
  uint32_t rd_ptr = 0;
  for (int step = 0; step < 10; step++) {
    rd_ptr = (rd_ptr + 20) & 127;
    write_ok(kDumpRing + kRdPtr, rd_ptr);
    settle();
  }
  check_eq(g_ring[0].okay, 64 + 192, "waiting records written");
  check_eq(ring_reg(0, kWrPtr), (64 + 192) & 127, "WR_PTR wraps modulo twice the size");
  check_eq(ring_reg(0, kDropCount), 40, "no further drops");
  fast_slave();
}

void test_bus_error(int resp) {
  g_test = resp == kSlverr ? "SLVERR in flight" : "DECERR in flight";
  reset_dut();
  fast_slave();
  g_slave.b_delay_min = 60;
  g_slave.b_delay_max = 90;
  const long fail_at = 11;
  g_slave.error_plan = [resp, fail_at](long burst) {
    return burst == fail_at || burst == fail_at + 2 ? resp : kOkay;
  };
  setup_ring(0, 0x3F00000000ull, 7);
  enable_ring(0);
  for (int i = 0; i < 40; i++) g_track.dumps.push_back(random_dump());
  settle();
  check(g_ring[0].error, "error seen");
  check_eq(g_ring[0].okay, fail_at, "records before the failure written");
  check_eq(ring_reg(0, kWrPtr), fail_at, "WR_PTR stays at the failed record");
  check_eq(ring_reg(0, kRingCtrl), 5, "CTRL.ERROR");
  check_eq(ring_reg(0, kErrAddrLo), static_cast<uint32_t>(g_ring[0].error_addr), "ERR_ADDR_LO");
  check_eq(ring_reg(0, kErrAddrHi), static_cast<uint32_t>(g_ring[0].error_addr >> 32),
           "ERR_ADDR_HI");
  check_eq(g_ring[0].error_addr, 0x3F00000000ull + 64 * fail_at, "failed burst address");
  check(g_ring[0].absorbed > 1, "bursts after the failure absorbed", g_ring[0].absorbed, 1);
  check_eq(ring_reg(0, kDropCount), 40 - fail_at, "failed, in-flight and queued records dropped");
  check_eq(read_ok(kErrStatus), kErrDumpAxi | kErrDumpDrop, "DUMP_AXI");

  // Records arriving during the error are dropped
  for (int i = 0; i < 5; i++) g_track.dumps.push_back(random_dump());
  settle();
  check_eq(ring_reg(0, kDropCount), 45 - fail_at, "arrivals during the error dropped");
  check_eq(ring_reg(0, kSeq), 45, "dropped records take sequence numbers");

  // Re-enable clears ERROR and issue resumes from WR_PTR
  g_slave.error_plan = nullptr;
  write_ok(kDumpRing + kRingCtrl, 1);
  run(5);
  check_eq(ring_reg(0, kRingCtrl), 1, "ERROR cleared");
  g_ring[0].error = false;
  for (int i = 0; i < 10; i++) g_track.dumps.push_back(random_dump());
  settle();
  check_eq(g_ring[0].okay, fail_at + 10, "issue resumes");
  check_eq(ring_reg(0, kWrPtr), fail_at + 10, "WR_PTR after recovery");
  fast_slave();
}

void test_error_clear_waits() {
  g_test = "error clear waits for responses";
  reset_dut();
  fast_slave();
  g_slave.b_delay_min = 500;
  g_slave.b_delay_max = 3000;
  g_slave.error_plan = [](long burst) { return burst == 0 ? kDecerr : kOkay; };
  setup_ring(0, 0x0000400000ull, 6);
  enable_ring(0);
  for (int i = 0; i < 8; i++) g_track.dumps.push_back(random_dump());
  check(wait_for([] { return g_ring[0].error; }, 3000), "error arrives");
  write_ok(kDumpRing + kRingCtrl, 1);
  check_eq(ring_reg(0, kRingCtrl) & 4, 4, "ERROR held while responses are out");
  settle();
  check_eq(ring_reg(0, kRingCtrl), 1, "ERROR cleared after the responses");
  g_ring[0].error = false;
  check_eq(ring_reg(0, kDropCount), 8, "all eight dropped");
  g_slave.error_plan = nullptr;
  g_slave.b_delay_min = 1;
  g_slave.b_delay_max = 1;
  for (int i = 0; i < 3; i++) g_track.dumps.push_back(random_dump());
  settle();
  check_eq(ring_reg(0, kWrPtr), 3, "issue resumes at the failed record");

  // Records queued behind a full ring are dropped, even when ENABLE comes at once
  reset_dut();
  fast_slave();
  setup_ring(0, 0x0000500000ull, 6);
  enable_ring(0);
  for (int i = 0; i < 64; i++) g_track.dumps.push_back(random_dump());
  settle();
  for (int i = 0; i < 96; i++) g_track.dumps.push_back(random_dump());
  settle();
  check_eq(ring_reg(0, kDropCount), 0, "96 wait in the FIFO");
  g_slave.error_plan = [](long burst) { return burst == 64 ? kSlverr : kOkay; };
  write_ok(kDumpRing + kRdPtr, 1);
  check(wait_for([] { return g_ring[0].error; }, 2000), "error on the freed slot");
  write_ok(kDumpRing + kRingCtrl, 1);
  check_eq(ring_reg(0, kRingCtrl), 5, "ERROR held while the queue drains");
  run(300);
  check_eq(ring_reg(0, kRingCtrl), 1, "ERROR cleared once the queue is empty");
  g_ring[0].error = false;
  check_eq(ring_reg(0, kDropCount), 96, "failed and queued records dropped");
  check_eq(ring_reg(0, kWrPtr), 64, "WR_PTR at the failed record");
  fast_slave();
}

void test_disable_reenable() {
  g_test = "disable and re-enable";
  reset_dut();
  slow_slave();
  setup_ring(0, 0x0000800000ull, 8);
  enable_ring(0);
  for (int i = 0; i < 150; i++) g_track.dumps.push_back(random_dump());
  run(400);
  write_ok(kDumpRing + kRingCtrl, 0);
  check_eq(read_ok(kDumpRing + kRingCtrl) & 3, 2, "BUSY after disable");
  check(wait_for([] { return g_slave.outstanding == 0 && g_track.dumps.empty(); }, 200000),
        "quiesce drains");
  run(200);
  check_eq(read_ok(kDumpRing + kRingCtrl), 0, "quiesce done");
  const uint32_t seq = read_ok(kDumpRing + kSeq);
  check_eq(seq, 150, "every dump numbered");
  check_eq(read_ok(kDumpRing + kDropCount) + g_ring[0].okay, 150, "written plus dropped");
  check_eq(read_ok(kDumpRing + kWrPtr), 0, "pointers cleared");
  check_eq(read_ok(kDumpRing + kRdPtr), 0, "read pointer cleared");

  // Re-enable under traffic rewinds to slot 0
  g_ring[0].fresh();
  const long okay_before = g_ring[0].okay;
  write_ok(kDumpRing + kRingCtrl, 1);
  check_eq(read_ok(kDumpRing + kSeq), 0, "SEQ cleared by enable");
  for (int i = 0; i < 30; i++) g_track.dumps.push_back(random_dump());
  settle();
  check_eq(g_ring[0].okay - okay_before, 30, "records after re-enable");
  check_eq(read_ok(kDumpRing + kWrPtr), 30, "WR_PTR after re-enable");

  // Enable written during a quiesce takes effect when it ends
  g_slave.b_delay_min = 300;
  g_slave.b_delay_max = 300;
  for (int i = 0; i < 4; i++) g_track.dumps.push_back(random_dump());
  run(40);
  write_ok(kDumpRing + kRingCtrl, 0);
  write_ok(kDumpRing + kRingCtrl, 1);
  check_eq(read_ok(kDumpRing + kRingCtrl), 3, "enable pending behind BUSY");
  settle();
  check_eq(read_ok(kDumpRing + kRingCtrl), 1, "enabled after the quiesce");
  check_eq(read_ok(kDumpRing + kWrPtr), 0, "fresh pointers");
  fast_slave();
}

void test_measurements() {
  g_test = "measurements";
  reset_dut();
  slow_slave();
  g_slave.b_delay_max = 60;
  setup_ring(1, 0x0005000000ull, 7);
  enable_ring(1);
  write_ok(kIrqEnable, kIrqMeasDone);
  g_front.meas_done_count = 0;
  for (int c = 0; c < 96; c++) g_track.meas.push_back(random_meas(c, 0x123456789ull, 41));
  settle();
  check_eq(g_ring[1].okay, 96, "96 measurement records");
  check_eq(g_front.meas_done_count, 1, "one meas_done pulse");
  check(g_front.meas_done_cycle > g_ring[1].last_okay_cycle, "meas_done after the last response",
        g_front.meas_done_cycle, g_ring[1].last_okay_cycle);
  check_eq(read_ok(kIrqStatus), kIrqMeasDone, "MEAS_DONE");
  check_eq(g_dut->irq, 1, "irq from MEAS_DONE");
  write_ok(kIrqStatus, kIrqMeasDone);
  check_eq(g_dut->irq, 0, "irq cleared");
  check_eq(read_ok(kMeasRing + kSeq), 96, "measurement SEQ");

  // A full measurement ring makes the strobe wait
  for (int c = 0; c < 96; c++) g_track.meas.push_back(random_meas(c, 0x223456789ull, 42));
  run(3000);
  check_eq(g_ring[1].okay, 128, "ring of 128 full");
  check_eq(g_front.meas_done_count, 1, "buffer held while records wait");
  write_ok(kMeasRing + kRdPtr, 128);
  settle();
  check_eq(g_ring[1].okay, 192, "rest written after the read");
  check_eq(g_front.meas_done_count, 2, "second meas_done");
  check_eq(read_ok(kMeasRing + kDropCount), 0, "no measurement drops");

  // Disabled ring drops at once and still frees the buffer
  write_ok(kMeasRing + kRingCtrl, 0);
  settle();
  for (int c = 0; c < 96; c++) g_track.meas.push_back(random_meas(c, 0x323456789ull, 43));
  settle();
  check_eq(g_front.meas_done_count, 3, "meas_done with the ring disabled");
  check_eq(read_ok(kMeasRing + kDropCount), 96, "96 dropped");
  check_eq(read_ok(kErrStatus), kErrMeasDrop, "MEAS_DROP");
  check_eq(read_ok(kIrqStatus), kIrqMeasDone | kIrqError, "MEAS_DONE and ERROR");
  fast_slave();
}

void test_meas_error() {
  g_test = "measurement bus error";
  reset_dut();
  fast_slave();
  g_slave.b_delay_min = 50;
  g_slave.b_delay_max = 50;
  g_slave.error_plan = [](long burst) { return burst == 20 ? kSlverr : kOkay; };
  setup_ring(1, 0x0006000000ull, 8);
  enable_ring(1);
  for (int c = 0; c < 96; c++) g_track.meas.push_back(random_meas(c, 77, 3));
  settle();
  check_eq(g_ring[1].okay, 20, "records before the error");
  check_eq(read_ok(kMeasRing + kWrPtr), 20, "WR_PTR at the failed record");
  check_eq(read_ok(kMeasRing + kDropCount), 76, "rest dropped");
  check_eq(g_front.meas_done_count, 1, "buffer still released");
  check_eq(read_ok(kErrStatus), kErrMeasAxi | kErrMeasDrop, "MEAS_AXI");
  fast_slave();
}

void test_watermark_timeout() {
  g_test = "watermark and timeout";
  reset_dut();
  fast_slave();
  g_front.block_period = 160;
  setup_ring(0, 0x0007000000ull, 7);
  write_ok(kDumpRing + kWatermark, 10);
  write_ok(kDumpRing + kTimeout, 3);
  enable_ring(0);
  write_ok(kIrqEnable, kIrqWatermark | kIrqTimeout);
  for (int i = 0; i < 9; i++) g_track.dumps.push_back(random_dump());
  settle();
  check_eq(read_ok(kIrqStatus) & kIrqWatermark, 0, "below the watermark");
  g_track.dumps.push_back(random_dump());
  settle();
  check_eq(read_ok(kIrqStatus) & kIrqWatermark, kIrqWatermark, "watermark reached");
  check_eq(g_dut->irq, 1, "irq from the watermark");
  write_ok(kIrqStatus, kIrqWatermark);
  // Reading below the watermark, then one more record does not set it
  write_ok(kDumpRing + kRdPtr, 5);
  g_track.dumps.push_back(random_dump());
  settle();
  check_eq(read_ok(kIrqStatus) & kIrqWatermark, 0, "6 unread stays below");

  // Timeout after three sweeps with no pointer movement
  g_front.block_period = 0;
  write_ok(kIrqStatus, 0xFFFFFFFF);
  auto sweeps = [](int count) {
    for (int i = 0; i < count; i++) {
      g_front.pulse_block = true;
      run(160);
    }
  };
  write_ok(kDumpRing + kRdPtr, 4);
  sweeps(2);
  check_eq(read_ok(kIrqStatus) & kIrqTimeout, 0, "two sweeps are not enough");
  sweeps(1);
  check_eq(read_ok(kIrqStatus) & kIrqTimeout, kIrqTimeout, "timeout after three sweeps");
  check_eq(g_dut->irq, 1, "irq from the timeout");
  write_ok(kIrqStatus, kIrqTimeout);
  sweeps(4);
  check_eq(read_ok(kIrqStatus) & kIrqTimeout, 0, "timeout fires once");
  write_ok(kDumpRing + kRdPtr, 2);
  sweeps(2);
  check_eq(read_ok(kIrqStatus) & kIrqTimeout, 0, "a read pointer move restarts the count");
  sweeps(1);
  check_eq(read_ok(kIrqStatus) & kIrqTimeout, kIrqTimeout, "three sweeps after the move");
  write_ok(kIrqStatus, kIrqTimeout);
  write_ok(kDumpRing + kRdPtr, 11);
  sweeps(6);
  check_eq(read_ok(kIrqStatus) & kIrqTimeout, 0, "empty ring never times out");
  g_front.block_period = 0;
}

// write_ok returns in cycle a + 4 at the soonest, the first cycle in which irq
// shows the write
void test_interrupts() {
  g_test = "interrupts";
  reset_dut();
  g_front.pulse_pps = true;
  cycle();
  g_front.pulse_strobe_taken = true;
  cycle();
  run(2);
  check_eq(read_ok(kIrqStatus), kIrqPps | kIrqStrobe, "PPS and STROBE");
  check_eq(g_dut->irq, 0, "irq masked");
  write_ok(kIrqEnable, kIrqStrobe);
  check_eq(g_dut->irq, 1, "irq from STROBE");
  write_ok(kIrqStatus, kIrqStrobe);
  check_eq(g_dut->irq, 0, "STROBE cleared");
  check_eq(read_ok(kIrqStatus), kIrqPps, "PPS still set");
  write_ok(kIrqEnable, kIrqError);
  g_front.pulse_proto = true;
  cycle();
  run(2);
  check_eq(g_dut->irq, 1, "irq from ERROR");
  write_ok(kIrqStatus, kIrqError);
  check_eq(g_dut->irq, 1, "ERROR is read-only in IRQ_STATUS");
  write_ok(kErrStatus, kErrInputProtocol);
  check_eq(g_dut->irq, 0, "ERROR follows ERR_STATUS");
}

// The bench's own IRQ_STATUS and IRQ_ENABLE, stepped by g_cycle_hook. An event
// in cycle e sets its bit from cycle e + 1, a write accepted in cycle a changes
// the register from cycle a + 3 (a set of the same edge wins over the clear),
// and irq follows the registers one cycle later.
struct IrqModel {
  uint32_t status = 0;
  uint32_t enable = 0;
  uint32_t set_next = 0;
  bool irq = false;
  std::map<long, uint32_t> events;
  std::map<long, uint32_t> clears;
  std::map<long, uint32_t> enables;
  long mismatches = 0;
  long first_mismatch = -1;
};

IrqModel g_irq;

void irq_model_cycle() {
  IrqModel& m = g_irq;
  if ((g_dut->irq != 0) != m.irq) {
    if (m.first_mismatch < 0) m.first_mismatch = g_cycle;
    m.mismatches++;
  }

  // Registers of this cycle
  const auto clear = m.clears.find(g_cycle);
  if (clear != m.clears.end()) m.status &= ~clear->second;
  m.status |= m.set_next;
  const auto enable = m.enables.find(g_cycle);
  if (enable != m.enables.end()) m.enable = enable->second;
  m.irq = (m.status & m.enable) != 0;

  // Events driven in this cycle
  m.set_next = 0;
  const auto event = m.events.find(g_cycle);
  if (event != m.events.end()) {
    check_eq(event->second & ~(kIrqPps | kIrqStrobe), 0, "modelled events only");
    g_front.pulse_pps = (event->second & kIrqPps) != 0;
    g_front.pulse_strobe_taken = (event->second & kIrqStrobe) != 0;
    m.set_next = event->second;
  }
}

// A write that the idle slave accepts in the cycle it starts
void irq_write(uint32_t addr, uint32_t data) {
  const long accept = g_cycle;
  if (addr == kIrqEnable) {
    g_irq.enables[accept + 3] = data;
  } else {
    g_irq.clears[accept + 3] = data;
  }
  const AxilResult result = axil_write(addr, data);
  check_eq(result.resp, kOkay, "write OKAY");
  check_eq(result.accept_cycle, accept, "write accepted in its first cycle");
}

void irq_phase(const char* what) {
  check(g_irq.mismatches == 0, what, g_irq.first_mismatch, 0);
  g_irq.mismatches = 0;
  g_irq.first_mismatch = -1;
}

// irq in every cycle, with the two register changes of one edge that leave
// the enabled status unchanged: a disable of PPS as PPS is set, and a W1C of
// STROBE as PPS is set
void test_irq_timing() {
  g_test = "irq timing";
  reset_dut();
  g_irq = IrqModel();
  g_cycle_hook = irq_model_cycle;

  // Rise after an event and fall after its clear
  irq_write(kIrqEnable, kIrqPps);
  g_irq.events[g_cycle + 3] = kIrqPps;
  run(8);
  irq_phase("irq rises two cycles after the PPS event");
  irq_write(kIrqStatus, kIrqPps);
  run(4);
  irq_phase("irq falls in cycle a + 4 after the W1C");

  // IRQ_ENABLE.PPS cleared at the edge that sets IRQ_STATUS.PPS
  g_irq.events[g_cycle + 2] = kIrqPps;
  irq_write(kIrqEnable, 0);
  run(4);
  irq_phase("irq stays low when PPS is disabled at the edge that sets it");
  check_eq(read_ok(kIrqStatus), kIrqPps, "PPS set at the disable");
  irq_write(kIrqEnable, kIrqPps);
  run(4);
  irq_phase("irq rises in cycle a + 4 after the enable");

  // STROBE cleared at the edge that sets PPS, both enabled
  irq_write(kIrqStatus, kIrqPps);
  irq_write(kIrqEnable, kIrqPps | kIrqStrobe);
  g_irq.events[g_cycle] = kIrqStrobe;
  run(4);
  irq_phase("irq rises two cycles after the STROBE event");
  g_irq.events[g_cycle + 2] = kIrqPps;
  irq_write(kIrqStatus, kIrqStrobe);
  run(4);
  irq_phase("irq stays high when STROBE is cleared at the edge that sets PPS");
  check_eq(read_ok(kIrqStatus), kIrqPps, "PPS set and STROBE clear");
  irq_write(kIrqStatus, kIrqPps);
  run(4);
  irq_phase("irq falls in cycle a + 4 after the last clear");
  g_cycle_hook = nullptr;
}

// Loop and sync words staged and carried in the command image
void test_loop_staging() {
  g_test = "loop staging";
  reset_dut();
  uint32_t words[8];
  for (int w = 0; w < 8; w++) {
    words[w] = static_cast<uint32_t>(g_random());
    write_ok(0x02C0 + 4 * w, words[w]);
  }
  write_ok(0x02E0, 0xFFFF1234);
  write_ok(kStMask, 0x3FE0);
  g_track.cmd_delay = 0;
  g_track.cmd_result = 0;
  write_ok(kCmd, 0x0007);
  for (int w = 0; w < 8; w++) {
    check_eq(get_bits(g_dut->host_track_cmd, kCmdLayout.lsb("loop_cfg") + 32 * w, 32), words[w],
             "loop word in the command image");
    check_eq(read_ok(0x02C0 + 4 * w), words[w], "ST_LOOP reads back");
  }
  check_eq(cmd_field("sync_cfg", 16), 0x1234, "sync word in the command image");
  check_eq(read_ok(0x02E0), 0x1234, "ST_SYNC keeps 16 bits");
  check_eq(cmd_field("mask", 14), 0x3FE0, "mask bits 13:5");
}

// Register windows: request fields, waiting responses, SLVERR from the unit
void test_windows() {
  g_test = "windows";
  reset_dut();
  const uint32_t bases[4] = {0x0120, 0x0300, 0x0340, 0x0800};
  const uint32_t spans[4] = {0x20, 0x40, 0x40, 0x100};
  for (int unit = 0; unit < 4; unit++) {
    for (int round = 0; round < 6; round++) {
      Window& w = g_win[unit];
      w.delay = round * 3;
      w.error = round == 4;
      w.rdata = static_cast<uint32_t>(g_random());
      const uint32_t offset = 4 * random_int(0, spans[unit] / 4 - 1);
      const uint32_t data = static_cast<uint32_t>(g_random());
      const long before = w.requests;
      const AxilResult write = axil_write(bases[unit] + offset, data);
      check_eq(w.requests, before + 1, "one request per write");
      check_eq(w.last_write, 1, "write request");
      check_eq(w.last_addr, offset, "byte offset in the window");
      check_eq(w.last_wdata, data, "write data");
      check_eq(write.resp, w.error ? kSlverr : kOkay, "write response from the unit");
      check(write.response_cycle >= write.accept_cycle + 2 + w.delay, "write waits for done",
            write.response_cycle - write.accept_cycle, w.delay);
      const AxilResult read = axil_read(bases[unit] + offset);
      check_eq(w.requests, before + 2, "one request per read");
      check_eq(w.last_write, 0, "read request");
      check_eq(read.resp, w.error ? kSlverr : kOkay, "read response from the unit");
      check_eq(read.data, w.error ? 0 : w.rdata, "read data from the unit");
      check(read.response_cycle >= read.accept_cycle + 2 + w.delay, "read waits for done",
            read.response_cycle - read.accept_cycle, w.delay);
    }
    // A partial strobe is refused without a request
    const long before = g_win[unit].requests;
    check_eq(axil_write(bases[unit], 1, 0x3).resp, kSlverr, "partial strobe on a window");
    check_eq(g_win[unit].requests, before, "no request for a partial strobe");
    g_win[unit] = Window();
  }
}

// CH_LOOP returns the status held in cycle a + 2. The stand-in's store takes a
// new value every cycle, so the read data names the cycle that was read.
void test_loop_status() {
  g_test = "loop status";
  reset_dut();
  for (int round = 0; round < 40; round++) {
    const int channel = random_int(0, 95);
    g_cycle_hook = [channel] {
      g_track.loop_status[channel] = 0x10000u + static_cast<uint32_t>(g_cycle & 0xFFFF);
    };
    const AxilResult read = axil_read(0x0A00 + 4 * channel);
    g_cycle_hook = nullptr;
    check_eq(read.resp, kOkay, "CH_LOOP OKAY");
    check_eq(read.data, 0x10000u + static_cast<uint32_t>((read.accept_cycle + 2) & 0xFFFF),
             "CH_LOOP holds the status of cycle a + 2");
    g_track.loop_status[channel] = 0;
  }
  check_eq(axil_read(0x0A00 + 4 * 96).resp, kSlverr, "CH_LOOP past channel 95");
  check_eq(axil_write(0x0A00, 1).resp, kSlverr, "CH_LOOP is read-only");
}

// Unit events, the late loop error and acquisition refusals
void test_unit_events() {
  g_test = "unit events";
  reset_dut();
  constexpr uint32_t kIrqAcq = 1u << 16, kIrqLoop = 1u << 17, kIrqSync = 1u << 18;
  g_front.pulse_acq_done = true;
  cycle();
  g_front.pulse_loop_event = true;
  cycle();
  g_front.pulse_sync_event = true;
  cycle();
  run(2);
  check_eq(read_ok(kIrqStatus), kIrqAcq | kIrqLoop | kIrqSync, "unit events set their bits");
  check_eq(g_dut->irq, 0, "irq masked");
  write_ok(kIrqEnable, kIrqLoop);
  check_eq(read_ok(kIrqEnable), kIrqLoop, "IRQ_ENABLE bit 17");
  check_eq(g_dut->irq, 1, "irq from LOOP_EVENT");
  write_ok(kIrqStatus, kIrqLoop | kIrqAcq);
  check_eq(g_dut->irq, 0, "LOOP_EVENT cleared");
  check_eq(read_ok(kIrqStatus), kIrqSync, "SYNC_EVENT still set");
  write_ok(kIrqEnable, kIrqSync | kIrqAcq);
  check_eq(g_dut->irq, 1, "irq from SYNC_EVENT");
  write_ok(kIrqStatus, kIrqSync);
  check_eq(g_dut->irq, 0, "SYNC_EVENT cleared");
  write_ok(kIrqEnable, 0);

  g_front.pulse_loop_late = true;
  cycle();
  run(2);
  check_eq(read_ok(kErrStatus), 1u << 11, "LOOP_LATE");
  check_eq(read_ok(kIrqStatus), kIrqError, "ERROR from LOOP_LATE");
  write_ok(kErrStatus, 1u << 11);
  check_eq(read_ok(kErrStatus), 0, "LOOP_LATE cleared");

  // Handover refusals count and set the bits of host refusals
  const uint32_t before = read_ok(kRefuseCount);
  const int results[] = {3, 2, 5, 0, 4, 7};
  for (int result : results) {
    g_front.pulse_acq_cmd = true;
    g_front.acq_cmd_result = result;
    cycle();
  }
  run(2);
  check_eq(read_ok(kRefuseCount), before + 5, "acquisition refusals counted");
  check_eq(read_ok(kErrStatus), kErrStartLate | kErrStartBusy | kErrCmdRefused,
           "acquisition refusal bits");
  write_ok(kErrStatus, 0xFFF);
}

// Dumps dropped at the tracking path's queue
void test_queue_drop() {
  g_test = "queue drop";
  reset_dut();
  auto drop = [](int channel) {
    g_track.queue_drop = channel;
    cycle();
  };
  drop(5);
  run(3);
  drop(9);
  run(2);
  check_eq(read_ok(kErrStatus), kErrQueueDrop, "QUEUE_DROP set");
  check_eq(read_ok(kIrqStatus), kIrqError, "ERROR from QUEUE_DROP");
  check_eq(read_ok(kQueueDropCount), 2, "two drops counted");
  check_eq(read_ok(kQueueDropChan), 5, "first channel kept");
  write_ok(kIrqEnable, kIrqError);
  check_eq(g_dut->irq, 1, "irq from QUEUE_DROP");
  write_ok(kErrStatus, kErrQueueDrop);
  check_eq(read_ok(kErrStatus), 0, "QUEUE_DROP cleared");
  check_eq(g_dut->irq, 0, "irq cleared");
  check_eq(read_ok(kQueueDropChan), 5, "channel held after the clear");
  drop(95);
  drop(17);
  run(2);
  check_eq(read_ok(kQueueDropChan), 95, "first channel after the clear");
  check_eq(read_ok(kQueueDropCount), 4, "four drops counted");

  // Drops in every cycle around the clear: the channel is one dropped
  // during the clear's transaction, and the bit stays set
  long seen_from = -1;
  g_cycle_hook = [&seen_from] {
    if (seen_from < 0) seen_from = g_cycle;
    g_track.queue_drop = static_cast<int>(g_cycle % 96);
  };
  const AxilResult clear = axil_write(kErrStatus, kErrQueueDrop);
  g_cycle_hook = nullptr;
  run(3);
  check_eq(clear.resp, kOkay, "clear OKAY");
  check_eq(read_ok(kErrStatus), kErrQueueDrop, "a drop at the clear sets the bit again");
  const uint32_t channel = read_ok(kQueueDropChan);
  bool inside = false;
  for (long at = clear.accept_cycle; at <= clear.response_cycle; at++) {
    if (static_cast<uint32_t>(at % 96) == channel) inside = true;
  }
  check(inside, "first channel dropped during the clear", channel, clear.accept_cycle);
  check(channel != 17, "channel replaced after the clear", channel, 17);
  write_ok(kIrqEnable, 0);
  write_ok(kErrStatus, 0xFFFFFFFF);
}

// One drop placed in each cycle from two before to six after the accept
// cycle of an ERR_STATUS.QUEUE_DROP clear, with the bit set by an earlier
// drop. Every drop counts. The specification has a drop in the cycle of the
// clear count as the first one, so QUEUE_DROP_CHAN then names it and the
// bit reads 1 after the clear, while a drop before the clear leaves the
// earlier channel and a cleared bit. It gives no cycle for that boundary, so
// each offset is checked for one outcome or the other and the boundary for
// a single step from before to after.
void test_queue_drop_at_clear() {
  g_test = "queue drop at the clear";
  reset_dut();
  int boundary = -100;
  long response = 0;
  bool ordered = true;
  for (int offset = -2; offset <= 6; offset++) {
    const int channel = 40 + offset;
    write_ok(kErrStatus, kErrQueueDrop);
    g_track.queue_drop = 5;
    cycle();
    run(3);
    const uint32_t count_before = read_ok(kQueueDropCount);
    check_eq(read_ok(kErrStatus), kErrQueueDrop, "QUEUE_DROP set before the clear");
    check_eq(read_ok(kQueueDropChan), 5, "first channel before the clear");

    for (int early = offset; early < 0; early++) {
      g_track.queue_drop = early == offset ? channel : -1;
      cycle();
    }
    long accept = -1;
    g_cycle_hook = [&accept, offset, channel] {
      if (accept < 0) accept = g_cycle;
      if (offset >= 0 && g_cycle == accept + offset) g_track.queue_drop = channel;
    };
    const AxilResult clear = axil_write(kErrStatus, kErrQueueDrop);
    run(8);
    g_cycle_hook = nullptr;
    check_eq(clear.resp, kOkay, "clear OKAY");
    check_eq(clear.accept_cycle, accept, "clear accepted in its first cycle");
    response = clear.response_cycle - clear.accept_cycle;

    const uint32_t count = read_ok(kQueueDropCount);
    const uint32_t first = read_ok(kQueueDropChan);
    const bool set = (read_ok(kErrStatus) & kErrQueueDrop) != 0;
    check_eq(count, count_before + 1, "the drop at the clear counts");
    const bool after = first == static_cast<uint32_t>(channel);
    check(after || first == 5, "QUEUE_DROP_CHAN names the earlier or the new drop", first, channel);
    check_eq(set, after, "QUEUE_DROP set exactly when the drop counts as the first");
    if (after && boundary == -100) boundary = offset;
    if (!after && boundary != -100) ordered = false;
  }
  check(ordered, "drops before the clear come before those after it", boundary, 0);
  check(boundary >= 0 && boundary <= response, "the clear acts by the write's response",
        boundary, response);
  std::printf("queue drop at the clear: a drop from %d cycles after the accept counts as the "
              "first\n",
              boundary);
  write_ok(kErrStatus, 0xFFFFFFFF);
}

void test_read_write_same_cycle() {
  g_test = "read and write together";
  reset_dut();
  Vcsl_host& dut = *g_dut;
  dut.s_axil_awvalid = 1;
  dut.s_axil_awaddr = kStCarrFreq;
  dut.s_axil_wvalid = 1;
  dut.s_axil_wdata = 0x5A5A5A5A;
  dut.s_axil_wstrb = 0xF;
  dut.s_axil_arvalid = 1;
  dut.s_axil_araddr = kStCarrFreq;
  dut.s_axil_bready = 1;
  dut.s_axil_rready = 1;
  bool write_taken = false;
  bool read_taken = false;
  uint32_t data = 0;
  for (int i = 0; i < 20 && !(write_taken && read_taken); i++) {
    drive_models();
    dut.clk = 0;
    dut.eval();
    respond_combinational();
    dut.eval();
    if (dut.s_axil_arready) {
      check(write_taken, "write handled first");
      read_taken = true;
    }
    if (dut.s_axil_awready) write_taken = true;
    if (dut.s_axil_rvalid) data = dut.s_axil_rdata;
    sample_models();
    dut.clk = 1;
    dut.eval();
    g_cycle++;
    if (write_taken) {
      dut.s_axil_awvalid = 0;
      dut.s_axil_wvalid = 0;
    }
    if (read_taken) dut.s_axil_arvalid = 0;
  }
  run(5);
  axil_idle();
  run(2);
  check(write_taken && read_taken, "both taken");
  check_eq(read_ok(kStCarrFreq), 0x5A5A5A5A, "write landed");
  (void)data;
}

void test_reset_mid_burst() {
  g_test = "reset mid-burst";
  reset_dut();
  slow_slave();
  setup_ring(0, 0x0009000000ull, 8);
  setup_ring(1, 0x000A000000ull, 8);
  enable_ring(0);
  enable_ring(1);
  write_ok(kStCarrFreq, 0x1234);
  write_ok(kIrqEnable, 0x11F);
  for (int i = 0; i < 60; i++) g_track.dumps.push_back(random_dump());
  for (int c = 0; c < 30; c++) g_track.meas.push_back(random_meas(c, 5, 5));
  check(wait_for([] { return g_dut->m_axi_wvalid && g_slave.outstanding > 2; }, 5000),
        "bursts in flight");
  reset_dut(3);
  fast_slave();

  // Everything back at reset values
  check_eq(read_ok(kStCarrFreq), 0, "staging reset");
  check_eq(read_ok(kIrqEnable), 0, "IRQ_ENABLE reset");
  for (int r = 0; r < 2; r++) {
    check_eq(ring_reg(r, kRingCtrl), 0, "ring disabled");
    check_eq(ring_reg(r, kWrPtr), 0, "WR_PTR reset");
    check_eq(ring_reg(r, kSeq), 0, "SEQ reset");
    check_eq(ring_reg(r, kDropCount), 0, "DROP_COUNT reset");
  }
  run(50);
  check(!g_dut->m_axi_awvalid && !g_dut->m_axi_wvalid, "master idle after reset");

  // Access presented in the second cycle after reset is taken
  reset_dut(2);
  const long second_cycle = g_cycle;
  const AxilResult first = axil_write(kStCarrFreq, 0xBEEF);
  check_eq(first.accept_cycle, second_cycle, "taken in the second cycle after reset");
  check_eq(first.resp, kOkay, "write right after reset");
  check_eq(read_ok(kStCarrFreq), 0xBEEF, "write right after reset lands");
  setup_ring(0, 0x0009000000ull, 8);
  enable_ring(0);
  for (int i = 0; i < 20; i++) g_track.dumps.push_back(random_dump());
  settle();
  check_eq(g_ring[0].okay, 20, "rings work after a reset");
}

void test_random_traffic() {
  g_test = "random traffic";
  reset_dut();
  slow_slave();
  g_slave.error_plan = nullptr;
  setup_ring(0, 0x00B0000000ull, 6);
  setup_ring(1, 0x00C0000000ull, 7);
  enable_ring(0);
  enable_ring(1);
  uint32_t rd_ptr[2] = {0, 0};
  long meas_strobes = 0;
  for (int round = 0; round < 40; round++) {
    const int dumps = random_int(0, 30);
    for (int i = 0; i < dumps; i++) push_random_source();
    if (round % 8 == 0) {
      for (int c = 0; c < 96; c++) g_track.meas.push_back(random_meas(c, round, meas_strobes));
      meas_strobes++;
    }
    run(random_int(50, 800));
    for (int r = 0; r < 2; r++) {
      const uint32_t wr = ring_reg(r, kWrPtr);
      const uint32_t mask = g_ring[r].ptr_mask();
      const uint32_t unread = (wr - rd_ptr[r]) & mask;
      check(unread <= g_ring[r].size(), "fill within the ring", unread, g_ring[r].size());
      if (chance(0.7)) {
        rd_ptr[r] = (rd_ptr[r] + random_int(0, unread)) & mask;
        write_ok((r ? kMeasRing : kDumpRing) + kRdPtr, rd_ptr[r]);
      }
    }
  }
  for (int round = 0; round < 200 && (round < 5 || !g_track.meas.empty() ||
                                       !g_track.dumps.empty()); round++) {
    for (int r = 0; r < 2; r++) {
      rd_ptr[r] = ring_reg(r, kWrPtr);
      write_ok((r ? kMeasRing : kDumpRing) + kRdPtr, rd_ptr[r]);
    }
    run(500);
  }
  settle();
  for (int r = 0; r < 2; r++) {
    const uint32_t seq = ring_reg(r, kSeq);
    const uint32_t drops = ring_reg(r, kDropCount);
    check_eq(drops + g_ring[r].okay, seq, "records written plus dropped equal SEQ");
    check_eq(ring_reg(r, kWrPtr), g_ring[r].okay & g_ring[r].ptr_mask(), "WR_PTR");
  }
  check_eq(read_ok(kMeasRing + kDropCount), 0, "measurements wait rather than drop");
  check_eq(g_front.meas_done_count, meas_strobes, "one meas_done per strobe");
  fast_slave();
}

void test_random_errors() {
  g_test = "random traffic with bus errors";
  reset_dut();
  slow_slave();
  g_slave.b_delay_max = 120;
  g_slave.error_plan = [](long) {
    if (!chance(0.02)) return kOkay;
    return chance(0.5) ? kSlverr : kDecerr;
  };
  setup_ring(0, 0x00D0000000ull, 7);
  setup_ring(1, 0x00E0000000ull, 7);
  enable_ring(0);
  enable_ring(1);
  uint32_t rd_ptr[2] = {0, 0};
  long meas_strobes = 0;
  long recoveries = 0;

  // Recovery with the sources held, so no record can slip in between the
  // clear in the ring and the clear in the model
  auto recover = [&recoveries]() {
    if (!g_ring[0].error && !g_ring[1].error) return;
    std::deque<Dump> dumps;
    std::deque<Meas> meas;
    dumps.swap(g_track.dumps);
    meas.swap(g_track.meas);
    // A measurement on offer stays, because the tracking path never withdraws one
    if (g_track.meas_valid && !meas.empty()) {
      g_track.meas.push_back(meas.front());
      meas.pop_front();
    }
    check(wait_for([] { return g_slave.outstanding == 0 && g_slave.w_pending.empty(); }, 50000),
          "responses back before the clear");
    run(300);
    for (int r = 0; r < 2; r++) {
      if (!g_ring[r].error) continue;
      check_eq(ring_reg(r, kRingCtrl), 5, "ERROR set with the ring enabled");
      check_eq(ring_reg(r, kWrPtr), g_ring[r].wr_ptr, "WR_PTR stays at the failed record");
      check_eq(ring_reg(r, kErrAddrLo), static_cast<uint32_t>(g_ring[r].error_addr),
               "ERR_ADDR_LO of the first failure");
      write_ok((r ? kMeasRing : kDumpRing) + kRingCtrl, 1);
      check_eq(ring_reg(r, kRingCtrl), 1, "ERROR cleared");
      g_ring[r].error = false;
      recoveries++;
    }
    dumps.swap(g_track.dumps);
    while (!g_track.meas.empty()) {
      meas.push_front(g_track.meas.back());
      g_track.meas.pop_back();
    }
    meas.swap(g_track.meas);
  };

  for (int round = 0; round < 60; round++) {
    const int dumps = random_int(0, 40);
    for (int i = 0; i < dumps; i++) push_random_source();
    if (round % 6 == 0 && g_track.meas.empty()) {
      for (int c = 0; c < 96; c++) g_track.meas.push_back(random_meas(c, round, meas_strobes));
      meas_strobes++;
    }
    run(random_int(50, 1500));
    recover();
    for (int r = 0; r < 2; r++) {
      const uint32_t wr = ring_reg(r, kWrPtr);
      const uint32_t mask = g_ring[r].ptr_mask();
      const uint32_t unread = (wr - rd_ptr[r]) & mask;
      check(unread <= g_ring[r].size(), "fill within the ring", unread, g_ring[r].size());
      if (chance(0.8)) {
        rd_ptr[r] = (rd_ptr[r] + random_int(0, unread)) & mask;
        write_ok((r ? kMeasRing : kDumpRing) + kRdPtr, rd_ptr[r]);
      }
    }
  }
  g_slave.error_plan = nullptr;
  for (int round = 0; round < 200 && (round < 5 || !g_track.meas.empty() ||
                                       !g_track.dumps.empty()); round++) {
    recover();
    for (int r = 0; r < 2; r++) {
      rd_ptr[r] = ring_reg(r, kWrPtr);
      write_ok((r ? kMeasRing : kDumpRing) + kRdPtr, rd_ptr[r]);
    }
    run(1000);
  }
  settle();
  recover();
  for (int r = 0; r < 2; r++) {
    const uint32_t seq = ring_reg(r, kSeq);
    const uint32_t drops = ring_reg(r, kDropCount);
    check_eq(drops + g_ring[r].okay, seq, "records written plus dropped equal SEQ");
    check_eq(ring_reg(r, kWrPtr), g_ring[r].wr_ptr, "WR_PTR");
  }
  check_eq(g_front.meas_done_count, meas_strobes, "one meas_done per strobe");
  std::printf("  %ld recoveries, %ld dump and %ld measurement records written\n", recoveries,
              g_ring[0].okay, g_ring[1].okay);
  check(recoveries >= 3, "errors were injected", recoveries, 3);
  fast_slave();
}


// Shape pairs
void test_shape_pairs(bool slow) {
  g_test = slow ? "shape pairs, slow bus" : "shape pairs";
  reset_dut();
  if (slow) {
    slow_slave();
  } else {
    fast_slave();
  }
  setup_ring(0, 0x0012380000ull, 10);
  enable_ring(0);
  long records = 0;
  for (int i = 0; i < 96; i++) {
    if (chance(0.6)) {
      push_pair();
      records += 2;
    } else {
      g_track.dumps.push_back(random_dump());
      records++;
    }
    if (i % 10 == 3) g_track.dumps.push_back(random_dump(true));
  }
  settle();
  check_eq(g_ring[0].okay, records, "records written");
  check_eq(ring_reg(0, kWrPtr), records, "WR_PTR");
  check_eq(ring_reg(0, kSeq), records, "SEQ");
  check_eq(ring_reg(0, kDropCount), 0, "no drops");
  check_eq(read_ok(kErrStatus), 0, "no errors");
  check(g_track.shapes.empty(), "every shape entry popped");
  fast_slave();
}

void test_shape_admission() {
  g_test = "pair admission";
  reset_dut();
  fast_slave();
  setup_ring(0, 0x0007300000ull, 6);
  enable_ring(0);
  for (int i = 0; i < 64; i++) g_track.dumps.push_back(random_dump());
  settle();
  check_eq(ring_reg(0, kWrPtr), 64, "ring full");
  for (int i = 0; i < 189; i++) g_track.dumps.push_back(random_dump());
  push_pair();
  settle();
  check_eq(ring_reg(0, kDropCount), 0, "a pair with three places free enters");
  push_pair();
  settle();
  check_eq(ring_reg(0, kDropCount), 2, "a pair with one place free is dropped whole");
  check_eq(ring_reg(0, kSeq), 64 + 189 + 4, "the dropped pair takes two numbers");
  check_eq(read_ok(kErrStatus), kErrDumpDrop, "DUMP_DROP");
  check(g_track.shapes.empty(), "the dropped pair's entry popped");
  g_track.dumps.push_back(random_dump());
  settle();
  check_eq(ring_reg(0, kDropCount), 2, "a single dump takes the last place");
  push_pair();
  settle();
  check_eq(ring_reg(0, kDropCount), 4, "a pair finding the FIFO full counts 2");

  // The waiting records, the admitted pair among them, reach the ring
  uint32_t rd_ptr = 0;
  for (int step = 0; step < 12; step++) {
    rd_ptr = (rd_ptr + 20) & 127;
    write_ok(kDumpRing + kRdPtr, rd_ptr);
    settle();
  }
  check_eq(g_ring[0].okay, 64 + 192, "queued records written");
  check_eq(ring_reg(0, kWrPtr), (64 + 192) & 127, "WR_PTR");
  check_eq(ring_reg(0, kSeq), 64 + 189 + 2 + 2 + 1 + 2, "SEQ");
}

// The dump burst of a pair waits for room for both records
void test_shape_room() {
  g_test = "pair room";
  reset_dut();
  fast_slave();
  setup_ring(0, 0x0007400000ull, 6);
  enable_ring(0);
  for (int i = 0; i < 63; i++) g_track.dumps.push_back(random_dump());
  settle();
  push_pair();
  run(400);
  check_eq(ring_reg(0, kWrPtr), 63, "no pair burst with one slot free");
  check_eq(g_slave.bursts, 63, "the pair's dump burst waits");
  write_ok(kDumpRing + kRdPtr, 1);
  settle();
  check_eq(ring_reg(0, kWrPtr), 65, "the pair goes out with two slots free");
  check_eq(ring_reg(0, kDropCount), 0, "no drops");
}

void test_shape_pointer() {
  g_test = "pair pointer and watermark";
  reset_dut();
  fast_slave();
  g_slave.b_delay_min = 100;
  g_slave.b_delay_max = 300;
  setup_ring(0, 0x0007100000ull, 7);
  write_ok(kDumpRing + kWatermark, 3);
  enable_ring(0);
  write_ok(kIrqEnable, kIrqWatermark);
  bool between = false;
  auto watch = [&between](uint32_t want) {
    for (int i = 0; i < 400; i++) {
      const uint32_t wr_ptr = ring_reg(0, kWrPtr);
      if (wr_ptr & 1) between = true;
      if (wr_ptr == want) break;
    }
  };
  push_pair();
  watch(2);
  settle();
  check_eq(ring_reg(0, kWrPtr), 2, "WR_PTR moves by 2");
  check_eq(read_ok(kIrqStatus) & kIrqWatermark, 0, "two unread, below a watermark of 3");
  push_pair();
  watch(4);
  settle();
  check(!between, "WR_PTR never between the records of a pair");
  check_eq(ring_reg(0, kWrPtr), 4, "WR_PTR past the second pair");
  check_eq(read_ok(kIrqStatus) & kIrqWatermark, kIrqWatermark,
           "watermark set when the whole pair has moved");
  fast_slave();
}

void test_shape_pair_error(int failing) {
  g_test = failing ? "bus error on a pair's shape burst" : "bus error on a pair's dump burst";
  reset_dut();
  fast_slave();
  g_slave.b_delay_min = 60;
  g_slave.b_delay_max = 90;
  const long pair_at = 5;
  g_slave.error_plan = [failing, pair_at](long burst) {
    return burst == pair_at + failing ? kSlverr : kOkay;
  };
  const uint64_t base = 0x3F10000000ull;
  setup_ring(0, base, 7);
  enable_ring(0);
  for (int i = 0; i < pair_at; i++) g_track.dumps.push_back(random_dump());
  push_pair();
  for (int i = 0; i < 10; i++) g_track.dumps.push_back(random_dump());
  settle();
  const long records = pair_at + 2 + 10;
  check(g_ring[0].error, "error seen");
  check_eq(ring_reg(0, kWrPtr), pair_at, "WR_PTR stays at the pair's dump record");
  check_eq(ring_reg(0, kErrAddrLo), static_cast<uint32_t>(base + 64 * (pair_at + failing)),
           "ERR_ADDR of the failing burst");
  check_eq(ring_reg(0, kDropCount), records - pair_at, "both records of the pair dropped");
  check_eq(read_ok(kErrStatus), kErrDumpAxi | kErrDumpDrop, "DUMP_AXI");

  // Issue resumes at the pair's dump record
  g_slave.error_plan = nullptr;
  write_ok(kDumpRing + kRingCtrl, 1);
  run(5);
  check_eq(ring_reg(0, kRingCtrl), 1, "ERROR cleared");
  g_ring[0].error = false;
  push_pair();
  g_track.dumps.push_back(random_dump());
  settle();
  check_eq(ring_reg(0, kWrPtr), pair_at + 3, "records written from the pair's dump slot");
  check_eq(g_ring[0].okay, pair_at + 3, "records passed");
  fast_slave();
}

void test_shape_pair_missing() {
  g_test = "SHAPE_PAIR";
  reset_dut();
  fast_slave();
  setup_ring(0, 0x0007200000ull, 7);
  enable_ring(0);
  write_ok(kIrqEnable, kIrqError);
  g_track.dumps.push_back(random_dump());
  push_pair(false);
  g_track.dumps.push_back(random_dump());
  settle();
  check_eq(g_track.shape_pops, 0, "no pop from an empty shape FIFO");
  check_eq(g_track.shape_pair_errors, 1, "the pair was not matched");
  check_eq(ring_reg(0, kSeq), 4, "the pair takes two numbers");
  check_eq(ring_reg(0, kDropCount), 2, "the pair counts 2");
  check_eq(ring_reg(0, kWrPtr), 2, "the single dumps written");
  check_eq(read_ok(kErrStatus), kErrShapePair | kErrDumpDrop, "SHAPE_PAIR");
  check_eq(read_ok(kIrqStatus) & kIrqError, kIrqError, "IRQ_STATUS.ERROR");
  check_eq(g_dut->irq, 1, "irq from SHAPE_PAIR");
  write_ok(kErrStatus, kErrShapePair);
  check_eq(read_ok(kErrStatus), kErrDumpDrop, "SHAPE_PAIR clears on a written one");
  write_ok(kErrStatus, kErrDumpDrop);

  // Entries of another channel or generation are popped and the pairs dropped
  Dump dump = random_dump();
  dump.shape = 1;
  Shape other = random_shape(dump);
  other.channel = (dump.channel + 1) % 96;
  g_track.shapes.push_back(other);
  g_track.dumps.push_back(dump);
  dump = random_dump();
  dump.shape = 1;
  other = random_shape(dump);
  other.generation = (dump.generation + 1) & 3;
  g_track.shapes.push_back(other);
  g_track.dumps.push_back(dump);
  dump = random_dump();
  dump.shape = 1;
  other = random_shape(dump);
  other.boundary_tag ^= 0x8000;
  g_track.shapes.push_back(other);
  g_track.dumps.push_back(dump);
  settle();
  check_eq(g_track.shape_pops, 3, "mismatched entries popped");
  check_eq(ring_reg(0, kDropCount), 8, "the three pairs dropped");
  check_eq(ring_reg(0, kSeq), 10, "each takes two numbers");
  check_eq(read_ok(kErrStatus), kErrShapePair | kErrDumpDrop, "SHAPE_PAIR again");
  write_ok(kErrStatus, kErrShapePair | kErrDumpDrop);

  // A matching pair afterwards
  push_pair();
  settle();
  check_eq(ring_reg(0, kWrPtr), 4, "a matching pair written");
  check_eq(read_ok(kErrStatus), 0, "no error");
}

void test_shape_staging() {
  g_test = "ST_SHAPE";
  reset_dut();
  g_track.cmd_delay = 0;
  g_track.cmd_result = 0;
  // FIRST is stored as written, all eight bits, for the command checks to judge
  for (uint32_t first : {0x9Cu, 0x64u, 0xD0u, 0x30u, 0xC0u, 0x3Fu, 0x80u, 0x7Fu, 0x00u, 0xEBu}) {
    const uint32_t value = 0x000D0001 | (first << 8);
    write_ok(kStShape, value);
    check_eq(read_ok(kStShape), value, "ST_SHAPE reads back as written");
    write_ok(kCmd, 0x0105);
    check_eq(cmd_field("shape.enable", 1), 1, "image shape enable");
    check_eq(cmd_field("shape.step", 6), 13, "image shape step");
    check_eq(cmd_field("shape.first", 8), first, "image shape first");
  }
  write_ok(kStShape, 0xFFFFFFFF);
  check_eq(read_ok(kStShape), 0x003FFF01, "ST_SHAPE reserved bits read 0");
  write_ok(kStMask, 0xFFFFFFFF);
  write_ok(kCmd, 0x0205);
  check_eq(cmd_field("mask", 15), 0x7FFF, "commit mask with ST_SHAPE");
}


// A quiesce that flushes a shape record whose dump is already on the bus
void test_shape_quiesce() {
  g_test = "pairs across a quiesce";
  bool between = false;
  long broken = 0;
  for (int round = 0; round < 6; round++) {
    reset_dut();
    fast_slave();
    g_slave.b_delay_min = 200;
    g_slave.b_delay_max = 400;
    setup_ring(0, 0x0007500000ull, 8);
    enable_ring(0);
    // One single dump first leaves a pair's dump as the eighth burst out
    g_track.dumps.push_back(random_dump());
    for (int i = 0; i < 20; i++) push_pair();
    run(250 + 40 * round);
    write_ok(kDumpRing + kRingCtrl, 0);
    const long okay_before = g_ring[0].okay;
    // Past the single dump every whole pair leaves WR_PTR odd
    for (int i = 0; i < 3000 && read_ok(kDumpRing + kRingCtrl) != 0; i++) {
      const uint32_t wr_ptr = ring_reg(0, kWrPtr);
      if (wr_ptr != 0 && !(wr_ptr & 1)) between = true;
    }
    settle();
    if (g_ring[0].pair_half) broken++;
    check_eq(read_ok(kDumpRing + kRingCtrl), 0, "quiesce done");
    check_eq(read_ok(kDumpRing + kSeq), 41, "every record numbered");
    check_eq(read_ok(kDumpRing + kDropCount) + g_ring[0].okay, 41, "written plus dropped");
    check(g_ring[0].okay >= okay_before, "records written during the quiesce");
  }
  check(!between, "WR_PTR never between the records of a pair");
  std::printf("  %ld of 6 quiesces broke a pair on the bus\n", broken);
  check(broken > 0, "a quiesce broke a pair on the bus", broken, 1);
  fast_slave();
}

// A pair's dump burst answered before its shape is loaded, because a
// measurement burst waits in the AW register, in the first pair after each
// way the ring restarts
void pair_behind_measurement() {
  g_slave.aw_ready_chance = 0.0;
  const long bursts = g_slave.bursts;
  const long okay = g_ring[0].okay;
  push_pair();
  check(wait_for([] { return bool(g_dut->m_axi_awvalid); }, 100), "pair's dump burst loaded");
  g_track.meas.push_back(random_meas(0, 0x0BADC0DEull, 7));
  run(10);

  // One AW handshake, the dump's, and the measurement loads behind it
  g_slave.aw_ready_chance = 1.0;
  check(wait_for([bursts] { return g_slave.bursts > bursts; }, 10), "dump AW taken");
  g_slave.aw_ready_chance = 0.0;
  run(40);
  check_eq(g_slave.bursts, bursts + 1, "only the dump burst on the bus");
  check(g_ring[0].pair_half, "dump answered OKAY");
  check(g_dut->m_axi_awvalid && ring_of(g_dut->m_axi_awaddr) == 1,
        "measurement burst holds the AW register");

  g_slave.aw_ready_chance = 1.0;
  settle();
  check_eq(g_ring[0].okay, okay + 2, "both records of the pair written");
  check_eq(ring_reg(0, kWrPtr), g_ring[0].wr_ptr, "WR_PTR past the pair");
}

void test_shape_dump_alone() {
  g_test = "pair dump answered alone";
  reset_dut();
  fast_slave();
  setup_ring(0, 0x0007600000ull, 7);
  setup_ring(1, 0x0008600000ull, 7);
  enable_ring(0);
  enable_ring(1);

  // Ring enable
  pair_behind_measurement();
  check_eq(ring_reg(0, kWrPtr), 2, "WR_PTR after the first pair");
  check_eq(ring_reg(0, kDropCount), 0, "no drop after the enable");

  // End of a quiesce with ENABLE written during it
  g_slave.b_delay_min = 300;
  g_slave.b_delay_max = 300;
  g_track.dumps.push_back(random_dump());
  run(40);
  write_ok(kDumpRing + kRingCtrl, 0);
  write_ok(kDumpRing + kRingCtrl, 1);
  check_eq(ring_reg(0, kRingCtrl), 3, "enable pending behind BUSY");
  settle();
  check_eq(ring_reg(0, kRingCtrl), 1, "enabled after the quiesce");
  g_ring[0].fresh();
  g_slave.b_delay_min = 1;
  g_slave.b_delay_max = 1;
  pair_behind_measurement();
  check_eq(ring_reg(0, kWrPtr), 2, "WR_PTR after the quiesce");
  check_eq(ring_reg(0, kDropCount), 0, "no drop after the quiesce");

  // Clear of a bus error
  const long failing = g_slave.bursts;
  g_slave.error_plan = [failing](long burst) { return burst == failing ? kSlverr : kOkay; };
  g_track.dumps.push_back(random_dump());
  settle();
  check(g_ring[0].error, "error seen");
  g_slave.error_plan = nullptr;
  write_ok(kDumpRing + kRingCtrl, 1);
  run(5);
  check_eq(ring_reg(0, kRingCtrl), 1, "ERROR cleared");
  g_ring[0].error = false;
  pair_behind_measurement();
  check_eq(ring_reg(0, kWrPtr), 4, "WR_PTR after the error clear");
  check_eq(ring_reg(0, kDropCount), 1, "only the failed dump dropped");
  check_eq(read_ok(kMeasRing + kDropCount), 0, "no measurement drops");
  fast_slave();
}

}  // namespace

int main(int argc, char** argv) {
  g_context = new VerilatedContext;
  g_context->commandArgs(argc, argv);
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) g_random.seed(std::stoull(arg.substr(6)));
  }
  g_dut = new Vcsl_host{g_context};
  axil_idle();
  g_dut->rst_n = 0;
  g_dut->clk = 0;
  g_dut->eval();

  test_registers();
  test_slverr();
  test_pulses();
  test_commands();
  test_read_write_same_cycle();
  test_interrupts();
  test_irq_timing();
  test_loop_staging();
  test_windows();
  test_loop_status();
  test_unit_events();
  test_queue_drop();
  test_queue_drop_at_clear();
  test_dump_burst(false);
  test_dump_burst(true);
  test_outstanding();
  test_ring_full_and_wrap();
  test_bus_error(kSlverr);
  test_bus_error(kDecerr);
  test_error_clear_waits();
  test_disable_reenable();
  test_measurements();
  test_meas_error();
  test_watermark_timeout();
  test_reset_mid_burst();
  test_shape_staging();
  test_shape_pairs(false);
  test_shape_pairs(true);
  test_shape_admission();
  test_shape_room();
  test_shape_pointer();
  test_shape_pair_error(0);
  test_shape_pair_error(1);
  test_shape_pair_missing();
  test_shape_quiesce();
  test_shape_dump_alone();
  test_random_traffic();
  test_random_errors();

  g_dut->final();
#if VM_COVERAGE
  csl_coverage_write(g_context);
#endif
  std::printf("%d checks, %d failures\n", g_checks, g_failures);
  delete g_dut;
  delete g_context;
  return g_failures == 0 ? 0 : 1;
}
