// Reference model of the acquisition unit
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

namespace csl {

namespace acq {

// Register offsets inside the window (byte offset from 0x0800)
constexpr uint16_t kCmd = 0x00;
constexpr uint16_t kStatus = 0x04;
constexpr uint16_t kGenCtrl = 0x08;
constexpr uint16_t kMemBase = 0x0C;
constexpr uint16_t kLfsrTaps = 0x10;  // + 0x14 g
constexpr uint16_t kLfsrInit = 0x14;
constexpr uint16_t kLfsrMaskP = 0x18;
constexpr uint16_t kLfsrMaskD = 0x1C;
constexpr uint16_t kLfsrMode = 0x20;
constexpr uint16_t kLfsrStride = 0x14;
constexpr uint16_t kCodeLen = 0x38;
constexpr uint16_t kRate = 0x3C;
constexpr uint16_t kFreq = 0x40;
constexpr uint16_t kFreqStep = 0x44;
constexpr uint16_t kSearch = 0x48;
constexpr uint16_t kSnap = 0x4C;
constexpr uint16_t kDetect = 0x50;
constexpr uint16_t kHandover = 0x54;
constexpr uint16_t kHoFreq = 0x58;
constexpr uint16_t kHoFreqStep = 0x5C;
constexpr uint16_t kHoSecCtrl = 0x60;
constexpr uint16_t kHoCorr = 0x64;
constexpr uint16_t kHoInterval = 0x68;
constexpr uint16_t kHoSync = 0x6C;
constexpr uint16_t kHoSecPilot = 0x70;  // + 4 w
constexpr uint16_t kHoSecData = 0x80;
constexpr uint16_t kHoLoop = 0x90;
constexpr uint16_t kResStatus = 0xB0;
constexpr uint16_t kResSnapLo = 0xB4;
constexpr uint16_t kResSnapHi = 0xB8;
constexpr uint16_t kResFloorLo = 0xBC;
constexpr uint16_t kResFloorHi = 0xC0;
constexpr uint16_t kResCaptureCycles = 0xC4;
constexpr uint16_t kResSearchCycles = 0xC8;
constexpr uint16_t kHoShape = 0xCC;
constexpr uint16_t kResPeakCell = 0xD0;  // + 8 k
constexpr uint16_t kResPeakPower = 0xD4;
constexpr uint16_t kResHoBlockLo = 0xF0;
constexpr uint16_t kResHoBlockHi = 0xF4;
constexpr uint16_t kResHoChip = 0xF8;
constexpr uint16_t kResHoFrac = 0xFC;

constexpr uint32_t kSearchReset = 0x010A0115;
constexpr uint32_t kDetectReset = 0x00140000;
constexpr uint32_t kHoCorrReset = 0x00000808;
constexpr uint32_t kHoIntervalReset = 0x00000001;

constexpr int kQueueDepth = 16;
constexpr int kResultDepth = 4;
constexpr int kPeaks = 4;
constexpr int kPeakList = 8;
constexpr uint32_t kSnapshotSamples = 32768;
constexpr uint32_t kHypothesesPerPass = 512;
constexpr int64_t kHandoverMargin = 64;

enum PushResult { kPushAccepted = 0, kPushFull = 1, kPushBadField = 2, kPushAborting = 3 };

enum JobStatus { kJobSearched = 0, kJobMismatch = 1 };

enum Handover {
  kHandoverNone = 0,
  kHandoverAccepted = 1,
  kHandoverBusy = 2,
  kHandoverLate = 3,
  kHandoverRefused = 4,
  kHandoverRange = 5
};

}  // namespace acq

struct AcqLfsr {
  uint32_t taps = 0;
  uint32_t init = 0;
  uint32_t mask_pilot = 0;
  uint32_t mask_data = 0;
  uint32_t short_len = 0;
  uint32_t stages = 0;
  bool galois = false;
  bool epoch_reset = false;
};

// One job as the push copies it from the staging registers
struct AcqJob {
  bool pilot_mem = false;
  bool data_mem = false;
  bool mux = false;
  bool boc = false;
  uint32_t mem_base_pilot = 0;
  uint32_t mem_base_data = 0;
  std::array<AcqLfsr, 2> lfsr{};
  uint32_t code_len = 0;
  uint32_t rate = 0;
  uint32_t freq = 0;
  uint32_t freq_step = 0;
  uint32_t bins = 0;
  uint32_t coherent = 0;
  uint32_t noncoherent = 0;
  uint32_t shift = 0;
  uint32_t thresh = 0;
  bool new_snapshot = false;
  uint32_t detect_threshold = 0;
  uint32_t separation_hypotheses = 4;
  uint32_t separation_bins = 1;
  uint32_t channel = 0;
  bool handover = false;
  uint32_t period = 0;
  uint32_t ho_freq = 0;
  uint32_t ho_freq_step = 0;

  uint32_t unit_log2() const { return boc ? 1 : 0; }
  uint64_t entries() const { return uint64_t(code_len) << unit_log2(); }
  uint64_t entry_rate() const { return uint64_t(rate) << unit_log2(); }
  uint64_t hypotheses() const { return 2 * entries(); }
  uint64_t samples_needed() const { return hypotheses() * coherent * noncoherent; }
};

// Handover template registers
struct AcqTemplate {
  uint32_t sec_ctrl = 0;
  uint32_t corr = acq::kHoCorrReset;
  uint32_t interval = acq::kHoIntervalReset;
  uint32_t sync = 0;
  std::array<uint32_t, 4> sec_pilot{};
  std::array<uint32_t, 4> sec_data{};
  std::array<uint32_t, 8> loop{};
  uint32_t shape = 0;  // ST_SHAPE word of the handover start
};

// The start command that a handover posts
struct AcqStart {
  uint32_t channel = 0;
  uint64_t block = 0;
  uint32_t carr_phase = 0;
  uint32_t carr_freq = 0;
  uint32_t code_rate = 0;
  uint32_t code_chip = 0;
  uint32_t code_frac = 0;
  AcqJob job;
  AcqTemplate templ;
};

struct AcqPeak {
  uint32_t hypothesis = 0;
  uint32_t bin = 0;
  uint32_t power = 0;
};

struct AcqResult {
  int job_status = acq::kJobSearched;
  bool detected = false;
  bool saturated = false;
  bool short_snapshot = false;
  int handover = acq::kHandoverNone;
  std::array<AcqPeak, acq::kPeaks> peaks{};
  uint64_t floor = 0;
  uint64_t snap_start = 0;
  bool posted = false;
  AcqStart start;
  // RES_STATUS.SEQ of this result, set when it is posted
  uint32_t sequence = 0;
};

// One conditioned sample from the front end
struct AcqSample {
  int32_t i = 0;
  int32_t q = 0;
  bool blank = false;
};

class AcqModel {
 public:
  using SampleSource = std::function<AcqSample(uint64_t count)>;
  using CodeMemory = std::function<uint32_t(uint32_t word)>;

  AcqModel();
  void reset();

  // Register window; returns true for an error response
  bool write(uint16_t offset, uint32_t data);
  bool read(uint16_t offset, uint32_t &data);
  // Bits of the last read that the model predicts. ACQ_STATUS QUEUED, BUSY,
  // CAPTURE and ABORT and the two cycle counts depend on timing. RESULTS and
  // SNAP_LEN are predicted, so a bench posts and captures in the model before
  // it reads them.
  uint32_t last_read_mask = 0xFFFFFFFFu;

  // Jobs in the model's queue, the oldest first
  const std::deque<AcqJob> &queue() const { return queue_; }
  // The engine took the oldest job
  void take();
  // An abort emptied the job queue and dropped the running job. A job that
  // holds its result for room keeps it, and queued results stay. A capture
  // in progress leaves an empty snapshot
  void abort(bool during_capture);
  // The aborting state as the design shows it; pushes meanwhile are refused
  void set_aborting(bool aborting) { aborting_ = aborting; }

  // The search of a job, without its handover: capture (from snap_start
  // when the job asks for a new snapshot), code buffer, powers, peaks,
  // floor and detection. A job that reuses a snapshot of another rate or
  // BOC flag, or finds none, returns the MISMATCH result and leaves the
  // snapshot as it was.
  AcqResult search(const AcqJob &job, uint64_t snap_start, const SampleSource &samples,
                   const CodeMemory &memory);
  // The start command of a detected job for a current block `cur`, or
  // false when nothing is posted (X out of range, or a gap of 2^31 blocks)
  bool handover_start(const AcqJob &job, const AcqResult &result, uint64_t cur,
                      AcqStart &start) const;
  // Post a result with the handover outcome into the result queue. With
  // four results waiting it is held, as the engine holds its job, and
  // false is returned; the next pop moves it in.
  bool post(const AcqResult &result);
  // ACQ_CMD.POP
  void pop();
  const std::deque<AcqResult> &results() const { return results_; }
  bool holding() const { return held_valid_; }
  // Refusal of a job that reuses a snapshot, checked when the job starts
  bool reuse_refused(const AcqJob &job) const;
  // A capture started for the job; the snapshot is empty until it completes
  void start_capture(const AcqJob &job);

  // Pieces exposed for the self-tests
  std::vector<uint8_t> code_buffer(const AcqJob &job, const CodeMemory &memory) const;
  void capture(const AcqJob &job, uint64_t snap_start, const SampleSource &samples);
  const std::vector<int8_t> &snapshot_i() const { return snap_i_; }
  const std::vector<int8_t> &snapshot_q() const { return snap_q_; }
  uint32_t snapshot_length() const { return snap_len_; }
  // Noncoherent powers N(h) of every valid cell of the last search, bin by bin
  const std::vector<std::vector<uint32_t>> &powers() const { return powers_; }
  AcqJob staged_job() const;
  const AcqTemplate &staged_template() const { return templ_; }
  static int push_check(const AcqJob &job);
  static void carrier_replica(uint32_t phase, int &cos_value, int &sin_value);
  static int requantize(int64_t sum, int64_t count, uint32_t step);
  // Distinct peaks of a job's cells, taken in search order
  static std::array<AcqPeak, acq::kPeaks> distinct_peaks(
      const AcqJob &job, const std::vector<std::vector<uint32_t>> &powers);

  // The last result posted, and the count of results posted since reset
  const AcqResult &last_result() const { return result_; }
  uint32_t result_count() const { return seq_; }

 private:
  std::deque<AcqJob> queue_;
  bool aborting_ = false;
  uint32_t last_push_ = 0;

  // Staging registers
  uint32_t gen_ctrl_ = 0, mem_base_ = 0;
  std::array<uint32_t, 2> taps_{}, init_{}, mask_p_{}, mask_d_{}, mode_{};
  uint32_t code_len_ = 0, rate_ = 0, freq_ = 0, freq_step_ = 0;
  uint32_t search_ = acq::kSearchReset, snap_ = 0, detect_ = acq::kDetectReset, handover_ = 0;
  uint32_t ho_freq_ = 0, ho_freq_step_ = 0;
  AcqTemplate templ_;

  // Snapshot
  std::vector<int8_t> snap_i_, snap_q_;
  uint32_t snap_len_ = 0;
  uint64_t snap_start_ = 0;
  // Rate (Rk) and BOC flag of the capture that started last
  bool captured_ = false;
  uint32_t captured_rate_ = 0;
  bool captured_boc_ = false;

  std::vector<std::vector<uint32_t>> powers_;
  AcqResult result_;
  uint32_t seq_ = 0;
  std::deque<AcqResult> results_;
  AcqResult held_;
  bool held_valid_ = false;
};

}  // namespace csl
