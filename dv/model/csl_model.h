// Transaction-level reference model of csl_baseband
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <set>
#include <utility>
#include <vector>

namespace csl {

constexpr int kChannels = 96;
constexpr int kCorrelators = 6;
constexpr int kShapeTaps = 8;
constexpr uint8_t kShapeRecordType = 0x03;
constexpr int kBlockSamples = 16;
constexpr uint32_t kCodeMemWords = 4096;
constexpr uint32_t kRateMax = 0x60000000u;
constexpr uint64_t kCyclesMask = (uint64_t(1) << 40) - 1;

// When a host action takes effect (cycle a + 2)
struct Position {
  uint64_t samples;
  int64_t sweep_block;
  int sweep_slot;
  // Cycles from the start of that sweep (slot 0's read) to the action; -1 if
  // unknown, in which case every slot effect counts as visible
  int64_t sweep_cycle = -1;
};

// A slot's lifecycle change reaches the host in its writeback cycle, 31 cycles
// after the read, and the arm two cycles after the read
constexpr int64_t kWritebackVisible = 32;
constexpr int64_t kArmVisible = 2;

enum class Resp { Okay = 0, SlvErr = 2 };

enum class ChannelState : uint8_t {
  Stopped = 0,
  Armed = 1,
  WaitEpoch = 2,
  Running = 3,
  Stopping = 4
};

enum class Op : uint8_t { Commit = 0, Start = 1, Stop = 2, Abort = 3 };

enum class Result : uint8_t {
  Accepted = 0,
  BadChannel = 1,
  Busy = 2,
  Late = 3,
  NotRunning = 4,
  BadField = 5,
  Stopped = 6,
  TooFast = 7
};

// Register offsets
namespace reg {
constexpr uint16_t kId = 0x0000;
constexpr uint16_t kVersion = 0x0004;
constexpr uint16_t kConfig = 0x0008;
constexpr uint16_t kControl = 0x000C;
constexpr uint16_t kTimeLo = 0x0010;
constexpr uint16_t kTimeHi = 0x0014;
constexpr uint16_t kIrqStatus = 0x0020;
constexpr uint16_t kIrqEnable = 0x0024;
constexpr uint16_t kErrStatus = 0x0028;
constexpr uint16_t kRefuseCount = 0x002C;
constexpr uint16_t kQueueDropCount = 0x0030;
constexpr uint16_t kQueueDropChan = 0x0034;
constexpr uint16_t kPpsCmpLo = 0x0040;
constexpr uint16_t kPpsCmpHi = 0x0044;
constexpr uint16_t kPpsPeriod = 0x0048;
constexpr uint16_t kPpsCtrl = 0x004C;
constexpr uint16_t kPpsWidth = 0x0050;
constexpr uint16_t kStbCmpLo = 0x0060;
constexpr uint16_t kStbCmpHi = 0x0064;
constexpr uint16_t kStbPeriod = 0x0068;
constexpr uint16_t kStbCtrl = 0x006C;
constexpr uint16_t kStbCount = 0x0070;
constexpr uint16_t kStbLastLo = 0x0074;
constexpr uint16_t kStbLastHi = 0x0078;
constexpr uint16_t kIcCtrl = 0x0100;
constexpr uint16_t kIcThresh = 0x0104;
constexpr uint16_t kIcTarget = 0x0108;
constexpr uint16_t kIcStep = 0x010C;
constexpr uint16_t kIcOcc = 0x0110;
constexpr uint16_t kIcDcI = 0x0114;
constexpr uint16_t kIcDcQ = 0x0118;
constexpr uint16_t kIcProtoErr = 0x011C;
constexpr uint16_t kIcNotch1Ctrl = 0x0120;
constexpr uint16_t kIcNotch1Est = 0x0124;
constexpr uint16_t kIcNotch2Ctrl = 0x0128;
constexpr uint16_t kIcNotch2Est = 0x012C;
constexpr uint16_t kIcBlankCtrl = 0x0130;
constexpr uint16_t kIcBlankThresh = 0x0134;
constexpr uint16_t kIcBlankCount = 0x0138;
constexpr uint16_t kIcHistI = 0x0140;
constexpr uint16_t kIcHistQ = 0x0180;
constexpr uint16_t kStCarrPhase = 0x0200;
constexpr uint16_t kStCarrFreq = 0x0204;
constexpr uint16_t kStCodeRate = 0x0208;
constexpr uint16_t kStCodeFrac = 0x020C;
constexpr uint16_t kStCodeChip = 0x0210;
constexpr uint16_t kStCodeLen = 0x0214;
constexpr uint16_t kStStartLo = 0x0218;
constexpr uint16_t kStStartHi = 0x021C;
constexpr uint16_t kStGenCtrl = 0x0220;
constexpr uint16_t kStMemBase = 0x0224;
constexpr uint16_t kStLfsrTaps = 0x0230;  // + 0x20 g
constexpr uint16_t kStLfsrInit = 0x0234;
constexpr uint16_t kStLfsrMaskP = 0x0238;
constexpr uint16_t kStLfsrMaskD = 0x023C;
constexpr uint16_t kStLfsrShort = 0x0240;
constexpr uint16_t kStLfsrMode = 0x0244;
constexpr uint16_t kStSecCtrl = 0x0270;
constexpr uint16_t kStSecPilot = 0x0280;  // + 4 w
constexpr uint16_t kStSecData = 0x0290;
constexpr uint16_t kStCorr = 0x02A0;
constexpr uint16_t kStInterval = 0x02A4;
constexpr uint16_t kStMask = 0x02A8;
constexpr uint16_t kCmd = 0x02B0;
constexpr uint16_t kStLoop = 0x02C0;  // + 4 w
constexpr uint16_t kStSync = 0x02E0;
constexpr uint16_t kStShape = 0x02E4;
constexpr uint16_t kCondWindow = 0x0120;
constexpr uint16_t kSyncWindow = 0x0300;
constexpr uint16_t kLoopWindow = 0x0340;
constexpr uint16_t kAcqWindow = 0x0800;
constexpr uint16_t kChLoop = 0x0A00;  // + 4 c
constexpr uint16_t kChStatus = 0x0400;  // + 4 c
constexpr uint16_t kCtxSel = 0x0600;
constexpr uint16_t kCtxCarrPhase = 0x0604;
constexpr uint16_t kCtxCarrFreq = 0x0608;
constexpr uint16_t kCtxCyclesLo = 0x060C;
constexpr uint16_t kCtxCyclesHi = 0x0610;
constexpr uint16_t kCtxCodeFrac = 0x0614;
constexpr uint16_t kCtxCodeChip = 0x0618;
constexpr uint16_t kCtxCodeRate = 0x061C;
constexpr uint16_t kCtxEpoch = 0x0620;
constexpr uint16_t kDumpRing = 0x0700;
constexpr uint16_t kMeasRing = 0x0740;
constexpr uint16_t kRingBaseLo = 0x00;
constexpr uint16_t kRingBaseHi = 0x04;
constexpr uint16_t kRingSizeLog2 = 0x08;
constexpr uint16_t kRingCtrl = 0x0C;
constexpr uint16_t kRingRdPtr = 0x10;
constexpr uint16_t kRingWrPtr = 0x14;
constexpr uint16_t kRingDropCount = 0x18;
constexpr uint16_t kRingErrAddrLo = 0x1C;
constexpr uint16_t kRingErrAddrHi = 0x20;
constexpr uint16_t kRingWatermark = 0x24;
constexpr uint16_t kRingTimeout = 0x28;
constexpr uint16_t kRingSeq = 0x2C;
constexpr uint16_t kCodeMem = 0x4000;
}  // namespace reg

// Interrupt and error bits
namespace irq {
constexpr uint32_t kDumpWatermark = 1u << 0;
constexpr uint32_t kDumpTimeout = 1u << 1;
constexpr uint32_t kMeasDone = 1u << 2;
constexpr uint32_t kPps = 1u << 3;
constexpr uint32_t kStrobe = 1u << 4;
constexpr uint32_t kError = 1u << 8;
constexpr uint32_t kAcqDone = 1u << 16;
constexpr uint32_t kLoopEvent = 1u << 17;
constexpr uint32_t kSyncEvent = 1u << 18;
}  // namespace irq

namespace err {
constexpr uint32_t kDumpAxi = 1u << 0;
constexpr uint32_t kMeasAxi = 1u << 1;
constexpr uint32_t kDumpDrop = 1u << 2;
constexpr uint32_t kMeasDrop = 1u << 3;
constexpr uint32_t kInputProtocol = 1u << 4;
constexpr uint32_t kUpdateMissed = 1u << 5;
constexpr uint32_t kStartLate = 1u << 6;
constexpr uint32_t kStartBusy = 1u << 7;
constexpr uint32_t kCompareRefused = 1u << 8;
constexpr uint32_t kStrobeRefused = 1u << 9;
constexpr uint32_t kCmdRefused = 1u << 10;
constexpr uint32_t kLoopLate = 1u << 11;
constexpr uint32_t kQueueDrop = 1u << 12;
constexpr uint32_t kShapePair = 1u << 13;
}  // namespace err

// Commit field mask bits
namespace field {
constexpr uint16_t kCarrFreq = 1u << 0;
constexpr uint16_t kCodeRate = 1u << 1;
constexpr uint16_t kCorr = 1u << 2;
constexpr uint16_t kInterval = 1u << 3;
constexpr uint16_t kInputMode = 1u << 4;
constexpr int kLoopShift = 5;
constexpr uint16_t kLoop = 0xFFu << kLoopShift;
constexpr uint16_t kSync = 1u << 13;
constexpr uint16_t kShape = 1u << 14;
constexpr uint16_t kAll = 0x7FFF;
}  // namespace field

// ST_SYNC.USE_DATA
constexpr uint16_t kSyncUseData = 1u << 5;

constexpr int kLoopSetupWords = 8;
constexpr uint64_t kUpdateDelay = 128;  // blocks from a dump to its posts' target

// Units built into the design under test. A unit that is absent leaves its
// register window answering SLVERR and its record fields 0.
struct Units {
  bool plumbing = false;  // loop and sync staging, CH_LOOP, markers, new status bits
  bool sync = false;
  bool loop = false;
  bool acquisition = false;
  bool conditioning = false;
  bool shape = false;  // ST_SHAPE, the tap sums and the shape record
};

struct DumpFields {
  uint8_t type;
  uint8_t channel;
  uint8_t generation;
  bool setup_version;
  bool last;
  bool saturated;
  bool freq_commit;
  bool first;
  bool gap;
  bool aligned;
  bool shape;  // SYNC_FLAGS.SHAPE
  uint32_t seq;
  uint64_t boundary;
  int32_t sums[kCorrelators][2];  // VE, E, P, L, VL, DP; I then Q
  uint32_t start_phase;
  uint16_t phase_err;
  uint16_t code_err;
  uint16_t cn0;
  uint16_t lock;
};

struct MeasFields {
  uint8_t type;
  uint8_t channel;
  uint8_t generation;
  uint8_t state;
  uint32_t seq;
  uint64_t strobe;
  uint32_t code_frac;
  uint32_t code_chip;
  uint32_t epoch;
  uint32_t code_rate;
  uint32_t carr_phase;
  uint32_t carr_freq;
  uint64_t carr_cycles;
  uint16_t cn0;
  uint16_t status;
  uint32_t residual;
  uint32_t strobe_index;
};

struct ShapeFields {
  uint8_t type;
  uint8_t channel;
  uint8_t generation;
  bool setup_version;
  bool partial;
  uint8_t tap_saturated;
  uint32_t seq;
  int8_t first;
  uint8_t step;
  int32_t sums[kShapeTaps][2];  // T0 to T7; I then Q
};

struct Record {
  uint8_t bytes[64];

  // The model's view of the ring when the record took its sequence number.
  // A record made while the ring was disabled is dropped by the design.
  bool ring_enabled = false;
  uint32_t ring_session = 0;  // counts enables of the ring

  DumpFields dump() const;
  MeasFields meas() const;
  ShapeFields shape() const;
  uint64_t word(int index) const;
};

DumpFields decode_dump(const Record &record);
MeasFields decode_meas(const Record &record);
ShapeFields decode_shape(const Record &record);

// ST_SHAPE: tap k at first + k x step, in 1/32 chip
struct ShapeSetup {
  bool enable = false;
  int8_t first = 0;
  uint8_t step = 0;

  static ShapeSetup decode(uint32_t word);
  uint32_t encode() const;
  int offset(int tap) const { return first + tap * int(step); }
  // Field rules of a start or of a commit naming ST_SHAPE
  bool legal() const;
};

struct LfsrSetup {
  uint32_t taps = 0;
  uint32_t init = 0;
  uint32_t mask_pilot = 0;
  uint32_t mask_data = 0;
  uint32_t short_len = 0;
  uint8_t stages = 0;
  bool galois = false;
  bool epoch_reset = false;
};

struct Setup {
  std::array<LfsrSetup, 2> lfsr;
  bool pilot_mem = false;
  bool data_mem = false;
  bool mux = false;
  uint8_t boc_log2 = 0;
  uint16_t mem_base_pilot = 0;
  uint16_t mem_base_data = 0;
  uint32_t code_len = 0;
  std::array<uint32_t, 4> sec_pilot{};
  uint8_t sec_pilot_len = 0;
  uint8_t sec_pilot_init = 0;
  std::array<uint32_t, 4> sec_data{};
  uint8_t sec_data_len = 0;
  uint8_t sec_data_init = 0;
  uint8_t offset_early = 8;
  uint8_t offset_very_early = 8;
  uint8_t interval_epochs = 1;
  uint8_t align = 0;
  uint8_t sum_shift = 0;
  bool one_bit = false;
  std::array<uint32_t, kLoopSetupWords> loop_cfg{};
  uint16_t sync_cfg = 0;
  ShapeSetup shape;
};

struct CommitEntry {
  bool pending = false;
  uint16_t mask = 0;
  uint32_t carr_freq = 0;
  uint32_t code_rate = 0;
  uint8_t offset_early = 0;
  uint8_t offset_very_early = 0;
  uint8_t interval_epochs = 0;
  uint8_t align = 0;
  uint8_t sum_shift = 0;
  bool one_bit = false;
  std::array<uint32_t, kLoopSetupWords> loop_cfg{};
  uint16_t sync_cfg = 0;
  ShapeSetup shape;
};

// Dump queue entry (csl_dump_t). A marker carries the setup words and the
// commit's mask in place of the sums.
struct QueueEntry {
  bool start_marker = false;
  bool apply_marker = false;
  int channel = 0;
  uint8_t generation = 0;
  bool setup_version = false;
  bool last = false;
  bool first = false;
  bool saturated = false;
  bool freq_committed = false;
  bool gap = false;  // the channel's previous dump was dropped at the queue
  bool shape = false;  // a shape record follows the dump record
  uint64_t block = 0;  // block whose slot produced the entry
  uint64_t boundary = 0;
  // Samples the interval integrated and its first sample, for the tiling check
  uint64_t samples = 0;
  uint64_t opened = 0;
  int32_t sums[kCorrelators][2]{};
  uint32_t start_phase = 0;
  uint32_t carr_freq = 0;
  uint32_t code_rate = 0;
  uint8_t interval_epochs = 0;
  bool one_bit = false;
  // For the dump side: alignment and the secondary code of the stream that
  // ST_SYNC selects
  uint8_t align = 0;
  bool aligned = false;
  std::array<uint32_t, 4> sec_code{};
  uint8_t sec_len = 0;
  uint8_t sec_index = 0;  // replica's index in the epoch opening at the boundary
  // Markers
  std::array<uint32_t, kLoopSetupWords> loop_cfg{};
  uint16_t sync_cfg = 0;
  uint16_t mask = 0;

  bool marker() const { return start_marker || apply_marker; }
};

// Interval alignment (csl_align_t)
struct Alignment {
  bool valid = false;
  bool sec_valid = false;
  uint8_t sec_index = 0;
  bool version = false;  // alignment version of the dump that posted it
};

// Dump-side results that travel with a dump (csl_sync_info_t)
struct SyncResult {
  bool bit_sync = false;
  bool sec_sync = false;
  bool sync_fail = false;
  bool sync_event = false;
  Alignment align;
};

// Loop status in effect from an update's target block (csl_loop_status_t)
struct LoopStatusWord {
  uint16_t cn0 = 0;
  uint16_t flags = 0;
  uint32_t residual_phase = 0;
  uint32_t residual_rate = 0;
};

// RESIDUAL and CARR_CYCLES of a measurement record. The residual's whole
// cycles go into the carrier cycle count, so only its fraction is reported.
struct MeasuredCarrier {
  uint32_t residual = 0;
  uint64_t cycles = 0;
};

MeasuredCarrier measured_carrier(uint32_t residual_phase, uint32_t residual_rate, uint64_t since,
                                 uint64_t nco_cycles);

// Loop results of one dump, record bytes 56 to 63 (csl_loop_res_t)
struct LoopOutput {
  uint16_t phase_err = 0;
  uint16_t code_err = 0;
  uint16_t cn0 = 0;
  uint16_t flags = 0;
  bool event = false;  // lock loss or cycle slip, sets LOOP_EVENT
};

// Loop update (csl_update_t)
struct PostedUpdate {
  bool carr_freq_valid = false;
  bool code_rate_valid = false;
  bool cycle_step_valid = false;
  bool status_valid = false;
  uint32_t carr_freq = 0;
  uint32_t code_rate = 0;
  int16_t cycle_step = 0;
  uint32_t phase_step = 0;
  LoopStatusWord status;
};

// An entry of the pending update file, waiting for its target block
struct PendingPost {
  bool valid = false;
  uint64_t target_block = 0;
  uint8_t generation = 0;
  bool setup_version = false;
  PostedUpdate update;
  Alignment align;
};

// The units behind the dump queue take every entry in order. Each returns its
// results and may post for block entry.block + 128.
class DumpSide {
 public:
  virtual ~DumpSide() = default;
  virtual void reset() = 0;
  virtual SyncResult process(const QueueEntry &entry, bool &post, Alignment &align) = 0;
  // Registers of the unit's window, at offsets from the window base
  virtual Resp write_reg(uint16_t offset, uint32_t data) = 0;
  virtual Resp read_reg(uint16_t offset, uint32_t &data, uint32_t &mask) = 0;
};

class LoopUnit {
 public:
  virtual ~LoopUnit() = default;
  virtual void reset() = 0;
  virtual LoopOutput process(const QueueEntry &entry, const SyncResult &sync, bool &post,
                             PostedUpdate &update) = 0;
};

// The loop unit's model behind the LoopUnit interface, or none when the
// model is not part of the build
std::unique_ptr<LoopUnit> loop_model_unit();

// Chip stream of one channel, produced in order from the arm epoch
struct ChipStream {
  static constexpr int kWindow = 64;
  int64_t next_chip = 0;
  std::array<uint32_t, 2> state{};
  std::array<uint32_t, 2> count{};
  // Primary chips; the secondary code is applied when a chip is read
  std::array<int8_t, kWindow> pilot{};
  std::array<int8_t, kWindow> data{};
  // Both secondary codes restart at this epoch, from this index
  bool restart = false;
  int64_t restart_epoch = 0;
  uint32_t restart_index = 0;
};

struct Channel {
  ChannelState state = ChannelState::Stopped;
  uint8_t generation = 0;
  bool setup_version = false;
  Result last_result = Result::Accepted;
  bool abort_pending = false;
  CommitEntry commit;
  Setup setup;
  uint64_t start_block = 0;
  // A dump of the channel was dropped at the queue, so its next dump carries GAP
  bool queue_gap = false;

  // Context at the first sample of the next block to sweep
  uint32_t carr_phase = 0;
  uint32_t carr_freq = 0;
  uint64_t carr_cycles = 0;
  uint32_t code_frac = 0;
  uint32_t code_chip = 0;
  uint32_t code_rate = 0;
  uint32_t epoch_count = 0;
  bool epoch_at_first = false;
  int64_t epoch_index = -1;  // epochs since the arm epoch at the last swept sample
  uint32_t interval_count = 0;
  bool boundary_seen = false;
  bool first_interval = false;
  bool freq_committed = false;
  bool saturated = false;
  uint32_t start_phase = 0;
  std::array<std::array<int32_t, 2>, kCorrelators> acc{};
  // Shape taps of the open interval; all 0 after a block with the taps off
  std::array<std::array<int32_t, 2>, kShapeTaps> tap_acc{};
  uint8_t tap_saturated = 0;
  bool tap_partial = false;
  ChipStream chips;

  // No start since reset leaves the context RAM unknown
  bool context_written = false;

  // Host view of the last slot: its status before the read, the arm, and a
  // lifecycle change that is visible only after the writeback
  int64_t slot_block = -1;
  int slot_index = 0;
  uint32_t status_before = 0;
  bool armed_in_slot = false;
  bool change_pending = false;
  ChannelState change_from = ChannelState::Stopped;

  // Dump chain: the loop update and the alignment waiting for their target
  // block, and the loop status in effect with the target block that brought it
  uint64_t interval_start = 0;
  uint64_t interval_samples = 0;
  PendingPost update_post;
  PendingPost align_post;
  bool align_pending = false;
  uint64_t align_block = 0;
  Alignment pending_align;
  bool aligned = false;
  bool align_version = false;
  LoopStatusWord loop_status;
  LoopStatusWord status_previous;
  uint64_t status_block = 0;
  bool commit_wrote_carr = false;
  bool commit_wrote_rate = false;

  // What the dump rate check and the joint field rules see: the start's
  // values and the commits accepted since, pending ones included, but no
  // loop update
  uint32_t checked_rate = 0;
  uint8_t checked_epochs = 1;
  uint8_t checked_align = 0;
  bool checked_use_data = false;
};

// Register values, and the compare and period taken at the arm
struct Compare {
  uint64_t compare = 0;
  uint32_t period = 0;
  bool armed = false;
  bool periodic = false;
  bool on_pps = false;
  uint64_t armed_compare = 0;
  uint32_t armed_period = 0;
};

struct Ring {
  uint32_t base_lo = 0;
  uint32_t base_hi = 0;
  uint32_t size_log2 = 6;
  bool enable = false;
  bool ever_disabled = false;  // quiesce timing is unknown after a disable
  uint32_t rd_ptr = 0;
  uint32_t watermark = 0;
  uint32_t timeout = 0;
  uint32_t seq = 0;
  uint32_t session = 0;
  uint64_t dropped = 0;  // records made while the ring was disabled
};

// One conditioned path (I or Q)
struct IcPath {
  int32_t acc = 0;
  std::array<uint32_t, 16> hist_window{};
  std::array<uint32_t, 16> hist{};
};

struct ConditionedBlock {
  uint64_t index = 0;
  std::array<uint8_t, kBlockSamples> sign_i{};
  std::array<uint8_t, kBlockSamples> mag_i{};
  std::array<uint8_t, kBlockSamples> sign_q{};
  std::array<uint8_t, kBlockSamples> mag_q{};
  std::array<uint8_t, kBlockSamples> blank{};
};

// Adaptive complex notch: zero estimate z (2^-14) and AR state a (2^-8 LSB)
struct Notch {
  uint32_t ctrl = 0x840;
  int32_t z_r = 0, z_i = 0;
  int32_t a_i = 0, a_q = 0;
};

struct Strobe {
  bool valid = false;
  uint64_t sample = 0;
  uint32_t index = 0;
};

// A unit's register window modelled outside this class, at byte offsets
struct RegisterWindow {
  virtual ~RegisterWindow() = default;
  virtual void reset() = 0;
  virtual Resp write(uint16_t offset, uint32_t data) = 0;
  virtual Resp read(uint16_t offset, uint32_t &data, uint32_t &mask) = 0;
};

class Model {
 public:
  Model();
  void reset();

  // One accepted sample, in order (values -8..7)
  void sample(int i4, int q4);
  // A valid dropped for arriving too soon after the previous accepted one
  void protocol_error();

  // Writes, reads and advance() first sweep every slot before `when`. A sweep
  // needs all 16 samples of its block, and std::runtime_error is thrown
  // when they have not arrived.
  Resp write(uint16_t addr, uint32_t data, Position when, uint8_t wstrb = 0xF);
  Resp read(uint16_t addr, uint32_t &data, Position when);
  void advance(Position when);

  // The harness saw IRQ_STATUS.MEAS_DONE: the measurement buffer is free
  // from this position on.
  void meas_done(Position when);

  // Bits of the last read value that are determined. Bits outside the
  // mask depend on bus or pipeline timing and are not predicted: TIME_LO,
  // IRQ_STATUS bits 0 to 2, ERR_STATUS bits 0 to 3, the ring pointers, BUSY,
  // ERROR, DROP_COUNT, ERR_ADDR and SEQ, code SRAM words never written, and
  // the context snapshot unless it was taken with the input paused. Reads of
  // CH_STATUS and CMD are exact for the position given, so a harness must
  // pass the position of the cycle the slave samples them in.
  uint32_t last_read_mask = 0;
  bool last_read_exact() const { return last_read_mask == 0xFFFFFFFFu; }
  // False when the last response depends on timing the model does not see
  // (a ring register write during a quiesce).
  bool last_resp_exact = true;

  std::deque<Record> dump_records, meas_records;
  std::deque<uint64_t> pps_samples;

  // Units present in the design. Set before the first access; reset() keeps it.
  Units units;
  // The model's self-tests clear this to run the NCO and epoch rules on short
  // codes that the design refuses with TOO_FAST, or aligned with BAD_FIELD
  // by the epoch bound
  bool dump_rate_check = true;
  // Models of the units behind the dump queue, not owned. Without one, the
  // unit's results are 0 and it posts nothing, as in a design without it.
  DumpSide *dump_side = nullptr;
  // Register window of acquisition; its searches are not modelled here
  RegisterWindow *acq_window = nullptr;

  // Acquisition hooks for a bench that runs the searches beside the model.
  // Every conditioned sample (after the notches and the blanker) as it is made
  std::function<void(uint64_t count, int32_t i, int32_t q, bool blank)> on_conditioned;
  // The design posted an acquisition result: IRQ_STATUS.ACQ_DONE from `when` on
  void acq_done(Position when);
  // A handover start, decided at `when` with the checks and refusal
  // effects of a host start, leaving the host's CMD register alone
  Result acq_start(int channel, const Setup &setup, uint64_t start_block, uint32_t carr_phase,
                   uint32_t carr_freq, uint32_t code_rate, uint32_t code_chip, uint32_t code_frac,
                   Position when);
  LoopUnit *loop_unit = nullptr;
  // Dumps that the design dropped at the dump queue, by channel and boundary.
  // The model does not see the loop unit's pace, so it cannot tell when the
  // queue is full. A test that learnt the drops from an identical earlier run
  // names them here, and the model then leaves them out of the chain and the
  // ring, without a sequence number, and sets GAP on the channel's next dump.
  // reset() keeps the set.
  std::set<std::pair<int, uint64_t>> queue_drops;
  uint64_t queue_dropped = 0;
  // Every dump and marker in queue order, with the dump side's results, for
  // tests that look at the chain. Tests clear it as they like.
  struct ChainRecord {
    QueueEntry entry;
    SyncResult sync;
    LoopOutput loop;
  };
  std::deque<ChainRecord> chain;
  bool keep_chain = false;

  // Introspection
  const Channel &channel(int index) const { return channels_[index]; }
  uint64_t samples() const { return sample_count_; }
  uint32_t threshold() const { return threshold_; }
  uint32_t occupancy() const { return occupancy_; }
  int32_t dc_acc(bool q) const { return q ? ic_q_.acc : ic_i_.acc; }
  uint32_t hist(bool q, int bin) const {
    return q ? ic_q_.hist[bin] : ic_i_.hist[bin];
  }
  uint32_t proto_errors() const { return proto_errors_; }
  const Notch &notch(int index) const { return notch_[index]; }
  uint32_t blank_count() const { return blank_count_; }
  // Power into the first notch and out of the second, summed since reset
  double notch_power_in = 0.0;
  double notch_power_out = 0.0;
  uint32_t strobe_count() const { return strobe_count_; }
  uint64_t strobe_last() const { return strobe_last_; }
  const Strobe &current_strobe() const { return strobe_; }
  bool meas_busy() const { return meas_busy_; }
  uint32_t err_status() const { return err_status_; }
  uint32_t irq_status() const { return irq_status_; }
  uint32_t refuse_count() const { return refuse_count_; }
  int64_t next_sweep_block() const { return next_block_; }
  int next_sweep_slot() const { return next_slot_; }

  // Writable channel context for unit testbenches that stand in for the
  // host or the loops between two slots
  Channel &channel_context(int index) { return channels_[index]; }

  // Values of the carrier replica table, exposed for the self-tests
  static void carrier_replica(uint32_t phase, bool one_bit, int &cos_value,
                              int &sin_value);
  static int64_t round_shift(int64_t sum, int shift);
  // Staging registers decoded into a setup, and its legality for a start
  Setup staged_setup() const;
  bool start_fields_legal(const Setup &setup) const;
  // Dump rate check: the shortest interval of E epochs of L chips at rate R
  // is below 2,176 samples
  static bool too_fast(uint32_t epochs, uint8_t align, uint32_t code_len, uint32_t code_rate);
  // Epoch bound of aligned channels: one code period at the loop's clamp,
  // min(R + (R >> 4), 0x60000000), is below 2,064 samples
  static bool epoch_too_short(uint8_t align, uint32_t code_len, uint32_t code_rate);
  // A secondary search whose followed code has no length, or whose other
  // code's length does not divide it
  static bool secondary_unmatched(uint8_t align, bool use_data, uint8_t pilot_len, uint8_t data_len);
  // Chips 0 to count - 1 of a stream as the channel generator makes them,
  // reading the model's code SRAM
  std::vector<int8_t> generator_chips(const Setup &setup, bool data, int64_t count);

 private:
  struct Staging {
    uint32_t carr_phase = 0, carr_freq = 0, code_rate = 0, code_frac = 0;
    uint32_t code_chip = 0, code_len = 0, start_lo = 0, start_hi = 0;
    uint32_t gen_ctrl = 0, mem_base = 0;
    std::array<uint32_t, 2> taps{}, init{}, mask_p{}, mask_d{}, short_len{},
        mode{};
    uint32_t sec_ctrl = 0;
    std::array<uint32_t, 4> sec_pilot{}, sec_data{};
    uint32_t corr = 0x808, interval = 1, mask = 0;
    std::array<uint32_t, kLoopSetupWords> loop{};
    uint32_t sync = 0;
    uint32_t shape = 0;
  };

  void condition(int i4, int q4);
  static void run_notch(Notch &notch, int32_t &value_i, int32_t &value_q);
  void process_slot(int64_t block, int slot);
  void sweep_start(int64_t block);
  const ConditionedBlock &block_at(int64_t block) const;
  void run_channel(Channel &ch, int index, const ConditionedBlock &block,
                   ChannelState slot_state);
  void correlate(Channel &ch, const ConditionedBlock &block,
                 const uint64_t *position, const uint32_t *phase, int first,
                 int end, int64_t epoch_chip,
                 std::array<std::array<int64_t, 2>, kCorrelators> &sums,
                 std::array<std::array<int64_t, 2>, kShapeTaps> &tap_sums);
  void accumulate(Channel &ch, const std::array<std::array<int64_t, 2>, kCorrelators> &sums,
                  const std::array<std::array<int64_t, 2>, kShapeTaps> &tap_sums, bool opens);
  int chip_value(Channel &ch, int64_t chip, bool data);
  void produce_chip(Channel &ch);
  void emit_dump(Channel &ch, int index, uint64_t boundary, bool last, int64_t next_epoch);
  static uint32_t secondary_index(const Channel &ch, int64_t epoch, bool data);
  void emit_meas(const Channel &ch, int index, ChannelState state, bool full,
                 const uint64_t *position, const uint32_t *phase,
                 const uint64_t *cycles, uint32_t epoch_count);
  Record ring_record(Ring &ring);
  void command(uint32_t data, Position when);
  uint32_t status_word(const Channel &ch) const;
  bool slot_visible(const Channel &ch, Position when, int64_t delay) const;
  void finish_change(Channel &ch);
  void settle(Channel &ch, Position when);
  ChannelState host_state(const Channel &ch, Position when) const;
  void refuse(uint32_t err_bit);
  bool commit_fields_legal(uint16_t mask) const;
  uint16_t mask_bits() const { return units.shape ? field::kAll : field::kAll & ~field::kShape; }
  void arm_pps(uint32_t data, Position when);
  void arm_strobe(uint32_t data, Position when);
  void snapshot(int index);
  Resp ring_write(Ring &ring, uint16_t offset, uint32_t data);
  Resp ring_read(const Ring &ring, uint16_t offset, uint32_t &data);
  bool listed(uint16_t addr) const;
  void push_entry(Channel &ch, QueueEntry &entry, Record *record);
  void apply_posts(Channel &ch, int64_t block);
  void raise_event(uint32_t bit, uint64_t block);
  uint32_t irq_write_mask() const;
  uint32_t err_write_mask() const;
  bool window_present(uint16_t addr, bool &inside) const;

  std::array<Channel, kChannels> channels_;
  Staging staging_;
  std::vector<uint32_t> code_mem_;
  std::vector<bool> code_mem_written_;

  // Sample input and conditioning
  uint64_t sample_count_ = 0;
  uint32_t control_ = 0;
  uint32_t ic_ctrl_ = 0xA02;
  uint32_t threshold_ = 0xC0;
  uint32_t ic_target_ = 0x2A4;
  uint32_t ic_step_ = 4;
  uint32_t occupancy_ = 0;
  uint32_t occupancy_window_ = 0;
  uint32_t proto_errors_ = 0;
  IcPath ic_i_, ic_q_;
  std::array<Notch, 2> notch_{};
  uint32_t blank_ctrl_ = 0;
  uint32_t blank_thresh_ = 0x7FFF;
  uint32_t blank_hold_ = 0;
  uint32_t blank_count_ = 0;
  std::deque<ConditionedBlock> blocks_;
  ConditionedBlock filling_;

  // Schedule
  int64_t next_block_ = 0;
  int next_slot_ = 0;

  // Status. Event bits raised by the dump chain land at a time the model does
  // not know, at the latest by the target block of their dump's posts.
  uint32_t irq_status_ = 0;
  uint32_t irq_unknown_ = 0;
  std::array<uint64_t, 3> event_due_{};
  uint32_t irq_enable_ = 0;
  uint32_t err_status_ = 0;
  uint32_t refuse_count_ = 0;
  uint32_t cmd_result_ = 0;
  uint32_t time_hi_ = 0;

  // Time base
  Compare pps_, stb_;
  uint32_t pps_width_ = 38400;
  uint32_t strobe_count_ = 0;
  uint64_t strobe_last_ = 0;
  Strobe strobe_;
  bool meas_busy_ = false;
  std::deque<uint64_t> pps_pending_;

  // Context snapshot
  std::array<uint32_t, 9> ctx_view_{};
  bool ctx_exact_ = true;

  Ring dump_ring_, meas_ring_;
};

}  // namespace csl
