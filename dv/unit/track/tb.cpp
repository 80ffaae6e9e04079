// Scheduler and lifecycle test of csl_track against its own cycle model
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "csl_coverage.h"
#include "Vcsl_track_tb.h"
#include "verilated.h"

namespace {

constexpr int kChannels = 96;
constexpr int kSlotLatency = 31;
constexpr int kPrepLatency = 5;
constexpr int kBlockCycles = 160;
constexpr uint32_t kRateMax = 0x60000000u;
constexpr uint64_t kCycleMask = (uint64_t(1) << 40) - 1;
constexpr uint64_t kIndexMask = (uint64_t(1) << 60) - 1;

enum State { kStopped = 0, kArmed = 1, kWaitEpoch = 2, kRunning = 3, kStopping = 4 };
enum Op { kCommit = 0, kStart = 1, kStop = 2, kAbort = 3 };
enum Result {
  kAccepted = 0,
  kBadChannel = 1,
  kBusy = 2,
  kLate = 3,
  kNotRunning = 4,
  kBadField = 5,
  kResultStopped = 6,
  kTooFast = 7
};
// Dump rate check, field rules and queue places of the interface specification
constexpr uint64_t kMinIntervalSamples = 2176;
constexpr uint64_t kEpochSamples = 2064;
constexpr int kQueueDepth = 192;
constexpr int kQueueDumps = 96;
constexpr int kMarkerPlaces = 96;
// ST_SYNC.USE_DATA
constexpr uint32_t kSyncUseData = 1u << 5;
// The host shows a command's image four cycles before its valid
constexpr int kImageHold = 4;
enum Field {
  kFieldCarr = 1,
  kFieldRate = 2,
  kFieldCorr = 4,
  kFieldInterval = 8,
  kFieldOneBit = 16,
  kFieldLoop = 32,
  kFieldSync = 1 << 13,
  kFieldShape = 1 << 14,
  kFieldAll = (1 << 15) - 1
};

// Shape tap setup: tap k at first + k x step, in 1/32 chip
struct Shape {
  bool enable = false;
  int first = 0, step = 0;
  bool operator==(const Shape& other) const {
    return enable == other.enable && first == other.first && step == other.step;
  }
};

// Field limits of ST_SHAPE with the taps enabled
bool shape_legal(const Shape& shape) {
  return !shape.enable || (shape.step >= 1 && shape.step <= 32 && shape.first >= -48 &&
                           shape.first + 7 * shape.step <= 48);
}
// Bit 3 was the alignment, which no longer travels with the loop update
enum UpdateFlag { kUpdCarr = 1, kUpdRate = 2, kUpdStep = 4, kUpdAlign = 8, kUpdStatus = 16 };
constexpr int kLoopWords = 8;

struct Setup {
  uint32_t code_len = 0;
  int interval_epochs = 0, align = 0, sum_shift = 0, one_bit = 0, offset_early = 0,
      offset_very_early = 0;
  uint32_t loop[kLoopWords] = {};
  uint32_t sync = 0;
  Shape shape;
};

struct Ctx {
  uint64_t start_block = 0;
  uint32_t phase = 0, freq = 0, frac = 0, chip = 0, rate = 0, epoch = 0;
  uint64_t cycles = 0;
  bool epoch_at_first = false;
  int interval_count = 0;
  bool boundary = false, setup_version = false, wrote_carr = false, wrote_rate = false,
       freq_committed = false, aligned = false, align_pending = false, first = false;
};

struct Command {
  bool valid = false;
  int op = 0, channel = 0, mask = 0;
  uint64_t start_block = 0;
  uint32_t phase = 0, freq = 0, rate = 0, frac = 0, chip = 0, code_len = 16;
  int interval_epochs = 1, align = 0, sum_shift = 0, one_bit = 0, offset_early = 8,
      offset_very_early = 8, boc_log2 = 0, sec_len = 0, sec_init = 0, sec_data_len = 0,
      sec_data_init = 0, lfsr_stages = 10;
  uint32_t lfsr_mask = 0;
  uint32_t loop[kLoopWords] = {};
  uint32_t sync = 0;
  Shape shape;
  // The bench raises the rate of an accepted start to the maximum with a
  // loop update at its block, which the rate check does not see
  bool boost = false;
};

struct Update {
  int channel = 0;
  uint64_t target = 0;
  int generation = 0;
  bool setup_version = false;
  bool align_version = false;
  int flags = 0;
  uint32_t freq = 0, rate = 0, phase_step = 0;
  int16_t cycle_step = 0;
  uint16_t cn0 = 0, status_flags = 0;
  uint32_t residual_phase = 0, residual_rate = 0;
};

struct CommitFields {
  uint32_t freq = 0, rate = 0;
  int offset_early = 0, offset_very_early = 0, interval_epochs = 0, align = 0, sum_shift = 0,
      one_bit = 0;
  uint32_t loop[kLoopWords] = {};
  uint32_t sync = 0;
  Shape shape;
};

// Loop status in effect, as the measurement and the host see it
struct LoopStatus {
  bool known = false;
  uint16_t cn0 = 0, flags = 0;
  uint32_t phase = 0, rate = 0;
  uint64_t block = 0;
  uint32_t host_word() const { return known ? (uint32_t(flags) << 16) | cn0 : 0; }
};

struct Channel {
  int state = kStopped, generation = 0, last_result = 0;
  bool abort = false, setup_version = false, boundary = false;
  int commit_mask = 0;
  CommitFields commit;
  bool update_valid = false;
  Update update;
  // Alignment entry, posted with an update that has kUpdAlign
  bool align_valid = false;
  Update align;
  // Cleared by a start, flipped by an applied commit naming ST_INTERVAL or ST_SYNC
  bool align_version = false;
  Ctx ctx;
  Setup setup;
  bool ram_known = false;
  LoopStatus status;
  // Values that the dump rate check and the field rules use, as the start
  // and the commits accepted since left them
  int rate_epochs = 0, rate_align = 0;
  uint32_t rate_length = 0, rate_value = 0;
  bool use_data = false;
  int pilot_len = 0, data_len = 0;
};

struct SlotExpect {
  bool active = false;
  int channel = 0, state = 0, generation = 0;
  bool start_apply = false, commit_apply = false;
  uint64_t block = 0;
  Ctx ctx;
  Setup setup;
};

struct Writeback {
  int channel = 0;
  int slot_state = 0;
  bool epoch = false, closed = false, apply = false;
  Ctx ctx;
  Setup setup;
};

struct Dump {
  int channel = 0, generation = 0;
  bool start_marker = false, last = false, setup_version = false, freq_committed = false,
       first = false;
  uint64_t read_cycle = 0;
  bool optional = false;
  bool gap = false, dropped = false;
  bool shape = false;
  // Markers only
  bool apply_marker = false;
  uint64_t boundary = 0;
  uint32_t carr_freq = 0, code_rate = 0;
  int mask = 0;
  uint32_t sync = 0;
  uint32_t loop[kLoopWords] = {};
};

struct Meas {
  int channel = 0, state = 0;
  uint16_t cn0 = 0, status = 0;
  uint32_t residual = 0;
  uint64_t carr_cycles = 0;
  bool carried = false;
};

struct Inputs {
  bool block_valid = false;
  uint64_t block_index = 0;
  bool strobe = false;
  int strobe_sample = 0;
  Command cmd;
  Command acq;
  bool acq_load = false;
  Command acq_image;
  int loop_channel = 0;
  bool update_valid = false;
  Update update;
  bool ctx_req = false;
  int ctx_channel = 0;
  int status_channel = 0;
  // Dump queue fill in this cycle, as the bench tracks it
  int queue_count = 0;
};

struct BankOp {
  bool en = false, write = false, setup_en = false, setup_write = false;
  int addr = 0;
};

struct Expect {
  bool cmd_done = false;
  int cmd_result = 0;
  bool acq_done = false;
  int acq_result = 0;
  uint32_t loop_status = 0;
  Channel status;
  bool status_valid = false;
  BankOp bank[2];
  bool missed = false;
  bool slot_valid = false;
  SlotExpect slot;
  bool ctx_done = false;
  Ctx view;
};

// Code and carrier NCO over one block, from the fixed-point definitions
struct NcoResult {
  bool epoch = false;
};

NcoResult advance_block(Ctx& ctx, uint32_t code_len, bool waiting) {
  NcoResult result;
  const unsigned __int128 limit = (unsigned __int128)code_len << 32;
  const unsigned __int128 start = ((unsigned __int128)ctx.chip << 32) | ctx.frac;
  bool epoch = ctx.epoch_at_first;
  for (int k = 1; k < 16; k++) {
    unsigned __int128 before = start + (unsigned __int128)(k - 1) * ctx.rate;
    unsigned __int128 after = before + ctx.rate;
    if (before < limit && limit <= after) epoch = true;
  }
  unsigned __int128 a15 = start + (unsigned __int128)15 * ctx.rate;
  unsigned __int128 a16 = a15 + ctx.rate;
  ctx.epoch_at_first = a15 < limit && limit <= a16;
  if (a16 >= limit) a16 -= limit;
  ctx.chip = uint32_t(a16 >> 32);
  ctx.frac = uint32_t(a16);
  if (epoch && !waiting) ctx.epoch++;
  // PHI moves by 16 F, with F two's complement
  __int128 phi = ((__int128)ctx.cycles << 32) | ctx.phase;
  phi += (__int128)16 * (int32_t)ctx.freq;
  ctx.phase = uint32_t(phi);
  ctx.cycles = uint64_t(phi >> 32) & kCycleMask;
  result.epoch = epoch;
  return result;
}

class Model {
 public:
  int sync_realigns = 0;
  int stale_aligns = 0;
  int applies_held = 0;
  // Marker reservations, and what they held back
  int reserved = 0;
  int reserved_peak = 0;
  int applies_held_reserved = 0, starts_busy_reserved = 0, acq_waits_reserved = 0;
  int acq_waits_written = 0;
  int aborts_armed = 0, aborts_armed_at_start = 0, applies_at_95 = 0, applies_held_at_95 = 0;
  Channel ch[kChannels];
  std::vector<Dump> dumps;
  uint64_t cycle = 0;

  void reset() {
    // A slot still in flight may or may not have reached the queue
    for (auto& d : dumps) {
      if (d.read_cycle + kSlotLatency > cycle) d.optional = true;
    }
    for (auto& c : ch) {
      // The status flops reset, the register file words stay
      Ctx keep_ctx = c.ctx;
      Setup keep_setup = c.setup;
      bool known = c.ram_known;
      c = Channel();
      c.ctx = keep_ctx;
      c.setup = keep_setup;
      c.ram_known = known;
    }
    sweep_active = false;
    swept_valid = false;
    start_pending = false;
    readback_busy = false;
    readback_issued = false;
    writebacks.clear();
    slots.clear();
    arms.clear();
    update_clears.clear();
    align_clears.clear();
    missed.clear();
    readback_done.clear();
    posted_prev = -1;
    meas.clear();
    host_writes.clear();
    loop_prev = 0;
    for (auto& view : host_view) view = LoopStatus();
    align_posted_prev = -1;
    words_apply_cycle = ~0ull;
    acq_seen_prev = false;
    acq_seen_twice = false;
    check_write_prev[0] = check_write_prev[1] = false;
    reserved = 0;
  }

  // One cycle: expected outputs for the inputs of this cycle, then the state
  // at its end
  Expect step(const Inputs& in) {
    Expect e;
    const uint64_t t = cycle;

    // Status from the flops at the start of the cycle
    if (in.status_channel < kChannels) {
      e.status = ch[in.status_channel];
      e.status_valid = true;
    }

    // Slot read of this cycle
    bool slot_read = false;
    int slot_channel = 0;
    if (sweep_active) {
      slot_read = true;
      slot_channel = sweep_channel;
    }

    // Command decision
    int result = -1;
    bool accepted = false;
    const Command& cmd = in.cmd;
    if (cmd.valid) {
      result = decide(cmd);
      accepted = result == kAccepted;
      if (cmd.op == kStart && cmd.channel < kChannels && ch[cmd.channel].state == kStopped &&
          !ch[cmd.channel].abort && reserved >= kMarkerPlaces) {
        starts_busy_reserved++;
      }
      if (!(accepted && cmd.op == kStart)) {
        e.cmd_done = true;
        e.cmd_result = result;
      }
    }

    // Banks taken by the slot read and the writeback of this cycle
    bool busy[2] = {false, false};
    if (slot_read) {
      const Channel& c = ch[slot_channel];
      const bool starting = start_pending && start_channel == slot_channel;
      if (c.state != kStopped && !c.abort && !starting) busy[slot_channel & 1] = true;
    }
    const Writeback* due = nullptr;
    if (!writebacks.empty() && writebacks.front().first == t) {
      due = &writebacks.front().second;
      busy[due->channel & 1] = true;
    }

    // The acquisition's command is decided in a cycle without a host
    // command or a held start, once the bank of its channel is free, and not
    // in the two cycles after a command that changed its channel's check
    // values. A start waits while every marker place is reserved.
    Command eff = cmd;
    bool acq_now = false;
    const bool words_busy = words_apply_cycle == t;
    const bool acq_checked = acq_seen_twice;
    const bool acq_written =
        (check_write_prev[0] && check_write_channel[0] == in.acq.channel) ||
        (check_write_prev[1] && check_write_channel[1] == in.acq.channel);
    const bool acq_free = !cmd.valid && in.acq.valid && !start_pending &&
                          !busy[in.acq.channel & 1] && !words_busy && acq_checked;
    if (acq_free && acq_written) acq_waits_written++;
    const bool acq_ready = acq_free && !acq_written;
    if (acq_ready && in.acq.op == kStart && reserved >= kMarkerPlaces) acq_waits_reserved++;
    if (acq_ready && !(in.acq.op == kStart && reserved >= kMarkerPlaces)) {
      acq_now = true;
      eff = in.acq;
      result = decide(eff);
      accepted = result == kAccepted;
      e.acq_done = true;
      e.acq_result = result;
    }
    const bool start_accepted = accepted && eff.op == kStart;
    // An apply and a start in one cycle take two places
    const bool apply_hold =
        reserved >= kMarkerPlaces || (reserved == kMarkerPlaces - 1 && start_accepted);

    // Slot read effects decided from the start-of-cycle state
    bool read_live = false, read_abort = false, read_apply = false, abort_armed = false;
    SlotExpect slot;
    Writeback wb;
    bool has_dump = false;
    Dump dump;
    int update_decision = 0;  // 0 keep, 1 clear
    int align_decision = 0;
    bool update_missed = false;
    if (slot_read) {
      Channel& c = ch[slot_channel];
      read_abort = c.abort;
      abort_armed = read_abort && c.state == kArmed;
      const bool starting = start_pending && start_channel == slot_channel;
      read_live = c.state != kStopped && !c.abort && !starting;
      slot.active = read_live;
      slot.channel = slot_channel;
      slot.generation = c.generation;
      slot.block = block_index;
      slot.state = read_abort ? kStopped : c.state;
      if (read_live) {
        Ctx x = c.ctx;
        Setup s = c.setup;
        if (c.state == kArmed && block_index == x.start_block) {
          slot.state = kWaitEpoch;
          slot.start_apply = true;
          arms.push_back({t + 1, slot_channel});
        }
        const bool apply_due = c.boundary && c.commit_mask != 0 && c.state != kArmed;
        read_apply = apply_due && !apply_hold;
        if (apply_due && apply_hold) {
          applies_held++;
          applies_held_reserved++;
        }
        if (read_apply && reserved == kMarkerPlaces - 1) applies_at_95++;
        if (apply_due && apply_hold && reserved == kMarkerPlaces - 1) applies_held_at_95++;
        if (read_apply) {
          slot.commit_apply = true;
          const int m = c.commit_mask;
          // The apply writes the loop and sync words in the next cycle
          if (m & ((0xFF * kFieldLoop) | kFieldSync)) words_apply_cycle = t + 1;
          if (m & kFieldCarr) x.freq = c.commit.freq;
          if (m & kFieldRate) x.rate = c.commit.rate;
          if (m & kFieldCorr) {
            s.offset_early = c.commit.offset_early;
            s.offset_very_early = c.commit.offset_very_early;
          }
          if (m & kFieldInterval) {
            s.interval_epochs = c.commit.interval_epochs;
            s.align = c.commit.align;
            s.sum_shift = c.commit.sum_shift;
          }
          if (m & (kFieldInterval | kFieldSync)) {
            c.align_version = !c.align_version;
            if ((m & kFieldSync) && !(m & kFieldInterval) && (x.aligned || x.align_pending)) {
              sync_realigns++;
            }
            x.aligned = false;
            x.align_pending = false;
          }
          if (m & kFieldOneBit) s.one_bit = c.commit.one_bit;
          for (int w = 0; w < kLoopWords; w++) {
            if (m & (kFieldLoop << w)) s.loop[w] = c.commit.loop[w];
          }
          if (m & kFieldSync) s.sync = c.commit.sync;
          if (m & kFieldShape) s.shape = c.commit.shape;
          x.setup_version = !x.setup_version;
          x.wrote_carr = (m & kFieldCarr) != 0;
          x.wrote_rate = (m & kFieldRate) != 0;
          x.freq_committed = x.freq_committed || x.wrote_carr || x.wrote_rate;
        }
        x.boundary = false;

        // Pending update
        if (c.update_valid) {
          const Update& u = c.update;
          if (u.generation != c.generation) {
            update_decision = 1;
          } else if (u.target == block_index) {
            update_decision = 1;
            const bool version_match = u.setup_version == x.setup_version;
            const bool keep_carr = version_match || !x.wrote_carr;
            const bool keep_rate = version_match || !x.wrote_rate;
            if ((u.flags & kUpdCarr) && keep_carr) x.freq = u.freq;
            if ((u.flags & kUpdRate) && keep_rate) x.rate = u.rate;
            if (u.flags & kUpdStatus) {
              LoopStatus& st = c.status;
              st.known = true;
              st.cn0 = u.cn0;
              st.flags = u.status_flags;
              st.phase = u.residual_phase;
              st.rate = u.residual_rate;
              st.block = block_index;
              host_writes.push_back({t + 2, {slot_channel, st}});
            }
            if ((u.flags & kUpdStep) && keep_carr) {
              __int128 phi = ((__int128)x.cycles << 32) | x.phase;
              phi += ((__int128)u.cycle_step << 32) + u.phase_step;
              x.phase = uint32_t(phi);
              x.cycles = uint64_t(phi >> 32) & kCycleMask;
            }
          } else if (u.target < block_index) {
            update_decision = 1;
            update_missed = true;
          }
        }
        // Alignment entry, same rules, merged after the commit. An entry posted
        // under another alignment version is dropped without effect
        if (c.align_valid && c.align.align_version != c.align_version) {
          c.align_valid = false;
          stale_aligns++;
        } else if (c.align_valid) {
          const Update& a = c.align;
          if (a.generation != c.generation) {
            align_decision = 1;
          } else if (a.target == block_index) {
            align_decision = 1;
            if (slot.state == kRunning || slot.state == kStopping) x.align_pending = true;
          } else if (a.target < block_index) {
            align_decision = 1;
            update_missed = true;
          }
        }
        slot.ctx = x;
        slot.setup = s;

        // Markers carry the words in effect from this block
        if (slot.start_apply || read_apply) {
          Dump m;
          m.channel = slot_channel;
          m.generation = c.generation;
          m.start_marker = slot.start_apply;
          m.apply_marker = !slot.start_apply;
          m.setup_version = x.setup_version;
          m.read_cycle = t;
          m.boundary = block_index << 4;
          m.carr_freq = x.freq;
          m.code_rate = x.rate;
          m.mask = slot.start_apply ? int(kFieldAll) : c.commit_mask;
          m.sync = s.sync;
          for (int w = 0; w < kLoopWords; w++) m.loop[w] = s.loop[w];
          dumps.push_back(m);
        }

        // NCO and interval rules of the later stages
        wb.channel = slot_channel;
        wb.slot_state = slot.state;
        wb.apply = read_apply;
        bool epoch = false;
        if (slot.state == kWaitEpoch || slot.state == kRunning || slot.state == kStopping) {
          epoch = advance_block(x, s.code_len, slot.state == kWaitEpoch).epoch;
        }
        if (epoch) {
          if (slot.state == kWaitEpoch) {
            x.boundary = true;
            x.interval_count = 0;
          } else {
            if ((s.align != 0 && !x.aligned) || x.interval_count + 1 >= s.interval_epochs) {
              has_dump = true;
              dump = Dump();
              dump.channel = slot_channel;
              dump.generation = c.generation;
              dump.last = slot.state == kStopping;
              dump.setup_version = x.setup_version;
              dump.freq_committed = x.freq_committed;
              dump.first = x.first;
              dump.shape = s.shape.enable;
              dump.read_cycle = t;
              x.first = false;
              x.interval_count = 0;
              x.boundary = true;
              x.freq_committed = false;
              if (x.align_pending) {
                x.aligned = true;
                x.align_pending = false;
              }
              wb.closed = true;
            } else {
              x.interval_count++;
            }
          }
        }
        if (has_dump) dumps.push_back(dump);
        wb.epoch = epoch;
        wb.ctx = x;
        wb.setup = s;
        writebacks.push_back({t + kSlotLatency, wb});
      }
      slots.push_back({t + kPrepLatency, slot});
      if (sweep_strobe) {
        Meas m;
        m.channel = slot_channel;
        m.state = slot.state;
        const LoopStatus& st = ch[slot_channel].status;
        const bool measured = slot.state == kWaitEpoch || slot.state == kRunning ||
                              slot.state == kStopping;
        if (measured) {
          // NCO cycles at the strobe sample, from the block's first sample
          __int128 phi = ((__int128)slot.ctx.cycles << 32) | slot.ctx.phase;
          phi += (__int128)sweep_strobe_sample * (int32_t)slot.ctx.freq;
          m.carr_cycles = uint64_t(phi >> 32) & kCycleMask;
        }
        if (measured && st.known) {
          const uint64_t n = (block_index << 4) + sweep_strobe_sample;
          const uint32_t elapsed = uint32_t(n - (st.block << 4));
          const int64_t residual = int64_t(st.phase) + int64_t(int32_t(st.rate)) * int64_t(elapsed);
          m.cn0 = st.cn0;
          m.status = st.flags;
          m.residual = uint32_t(residual);
          m.carr_cycles = (m.carr_cycles + uint64_t(residual >> 32)) & kCycleMask;
          m.carried = (residual >> 32) != 0;
        }
        meas.push_back(m);
      }
      if (read_live) {
        if (update_decision) update_clears.push_back({t + 1, slot_channel});
        if (align_decision) align_clears.push_back({t + 1, slot_channel});
        if (update_missed) missed.push_back(t + 2);
      }
    }

    // Bank activity: slot read, writeback, start image, read-back
    if (slot_read && read_live) {
      BankOp& b = e.bank[slot_channel & 1];
      b.en = b.setup_en = true;
      b.addr = slot_channel >> 1;
    }
    if (due) {
      BankOp& b = e.bank[due->channel & 1];
      b.en = b.write = true;
      b.setup_en = b.setup_write = due->apply;
      b.addr = due->channel >> 1;
    }

    bool start_now = false;
    Command start_image;
    if (start_pending || (accepted && eff.op == kStart)) {
      start_image = start_pending ? pending_image : eff;
      const int bank = start_image.channel & 1;
      if (!busy[bank] && !words_busy) {
        start_now = true;
        BankOp& b = e.bank[bank];
        b.en = b.write = b.setup_en = b.setup_write = true;
        b.addr = start_image.channel >> 1;
        if (!acq_now) {
          e.cmd_done = true;
          e.cmd_result = kAccepted;
        }
      }
    }
    if (readback_busy && !readback_issued) {
      const int bank = readback_channel & 1;
      const bool start_here = start_now && (start_image.channel & 1) == bank;
      if (!busy[bank] && !start_here) {
        BankOp& b = e.bank[bank];
        b.en = true;
        b.addr = readback_channel >> 1;
        readback_issued = true;
        readback_done.push_back({t + 2, ch[readback_channel].ctx});
      }
    }
    if (!readback_done.empty() && readback_done.front().first == t) {
      e.ctx_done = true;
      e.view = readback_done.front().second;
      readback_done.pop_front();
      readback_busy = false;
      readback_issued = false;
    }

    // Outputs from delayed events
    if (!slots.empty() && slots.front().first == t) {
      e.slot_valid = true;
      e.slot = slots.front().second;
      slots.pop_front();
    }
    if (!missed.empty() && missed.front() == t) {
      e.missed = true;
      missed.pop_front();
    }

    // The acquisition's checks need its command for two cycles
    acq_seen_twice = acq_seen_prev && in.acq.valid && !e.acq_done;
    acq_seen_prev = in.acq.valid && !e.acq_done;
    check_write_prev[1] = check_write_prev[0];
    check_write_channel[1] = check_write_channel[0];
    check_write_prev[0] = accepted && (rate_checked(eff) ||
                                       (eff.op == kCommit && (eff.mask & kFieldSync)));
    check_write_channel[0] = eff.channel;
    if (accepted && rate_checked(eff)) {
      Channel& c = ch[eff.channel];
      if (eff.op == kStart || (eff.mask & kFieldInterval)) {
        c.rate_epochs = eff.interval_epochs;
        c.rate_align = eff.align;
      }
      if (eff.op == kStart) {
        c.rate_length = eff.code_len;
        c.pilot_len = eff.sec_len;
        c.data_len = eff.sec_data_len;
      }
      if (eff.op == kStart || (eff.mask & kFieldRate)) c.rate_value = eff.rate;
    }
    if (accepted && (eff.op == kStart || (eff.op == kCommit && (eff.mask & kFieldSync)))) {
      ch[eff.channel].use_data = (eff.sync & kSyncUseData) != 0;
    }

    // Marker reservations: the counts at the start of the cycle decided it
    reserved += int(start_accepted) + int(read_apply) - int(abort_armed);
    if (abort_armed) aborts_armed++;
    if (reserved > reserved_peak) reserved_peak = reserved;

    // End of cycle: command, arm, writeback, read, in this order
    if ((cmd.valid || acq_now) && eff.channel < kChannels) {
      Channel& c = ch[eff.channel];
      c.last_result = result;
      if (accepted) {
        switch (eff.op) {
          case kStart:
            c.state = kArmed;
            c.generation = (c.generation + 1) & 3;
            c.setup_version = false;
            c.boundary = false;
            c.commit_mask = 0;
            c.update_valid = false;
            c.status.known = false;
            c.align_valid = false;
            start_pending = !acq_now;
            pending_image = eff;
            start_channel = eff.channel;
            break;
          case kStop:
            c.state = kStopping;
            break;
          case kAbort:
            c.abort = true;
            break;
          default:
            break;
        }
      }
    }
    if (!arms.empty() && arms.front().first == t) {
      Channel& c = ch[arms.front().second];
      if (c.state == kArmed) c.state = kWaitEpoch;
      arms.pop_front();
    }
    if (due) {
      Channel& c = ch[due->channel];
      c.boundary = due->ctx.boundary;
      c.ctx = due->ctx;
      if (due->apply) c.setup = due->setup;
      if (due->slot_state == kWaitEpoch && due->epoch && c.state == kWaitEpoch) c.state = kRunning;
      if (due->slot_state == kStopping && due->closed && c.state == kStopping) {
        c.state = kStopped;
        c.abort = false;
      }
      writebacks.pop_front();
    }
    if (start_now) {
      Channel& c = ch[start_image.channel];
      Ctx x;
      x.first = true;
      x.start_block = start_image.start_block;
      x.phase = start_image.phase;
      x.freq = start_image.freq;
      x.rate = start_image.rate;
      x.frac = start_image.frac;
      x.chip = start_image.chip;
      x.epoch_at_first = start_image.chip == 0 && start_image.frac < start_image.rate;
      c.ctx = x;
      Setup s;
      s.code_len = start_image.code_len;
      s.interval_epochs = start_image.interval_epochs;
      s.align = start_image.align;
      s.sum_shift = start_image.sum_shift;
      c.align_version = false;
      s.one_bit = start_image.one_bit;
      s.offset_early = start_image.offset_early;
      s.offset_very_early = start_image.offset_very_early;
      for (int w = 0; w < kLoopWords; w++) s.loop[w] = start_image.loop[w];
      s.sync = start_image.sync;
      s.shape = start_image.shape;
      c.setup = s;
      c.ram_known = true;
      start_pending = false;
    }
    // Commit mask: the read clears first, a commit of this cycle merges after
    if (slot_read) {
      Channel& c = ch[slot_channel];
      if (read_abort && c.state == kArmed && block_index == c.ctx.start_block) {
        aborts_armed_at_start++;
      }
      if (read_abort) {
        c.state = kStopped;
        c.abort = false;
      }
      if (read_apply) c.setup_version = !c.setup_version;
      if (read_apply || read_abort) c.commit_mask = 0;
    }
    if (accepted && eff.op == kCommit) {
      Channel& c = ch[eff.channel];
      c.commit_mask |= eff.mask;
      if (eff.mask & kFieldCarr) c.commit.freq = eff.freq;
      if (eff.mask & kFieldRate) c.commit.rate = eff.rate;
      if (eff.mask & kFieldCorr) {
        c.commit.offset_early = eff.offset_early;
        c.commit.offset_very_early = eff.offset_very_early;
      }
      if (eff.mask & kFieldInterval) {
        c.commit.interval_epochs = eff.interval_epochs;
        c.commit.align = eff.align;
        c.commit.sum_shift = eff.sum_shift;
      }
      if (eff.mask & kFieldOneBit) c.commit.one_bit = eff.one_bit;
      for (int w = 0; w < kLoopWords; w++) {
        if (eff.mask & (kFieldLoop << w)) c.commit.loop[w] = eff.loop[w];
      }
      if (eff.mask & kFieldSync) c.commit.sync = eff.sync;
      if (eff.mask & kFieldShape) c.commit.shape = eff.shape;
    }

    // Host view of the status: the port shows what the store held at the
    // start of the previous cycle. A status written by stage 1 lands two
    // cycles after the read, and a start clears it in its own cycle.
    e.loop_status = loop_prev;
    loop_prev = in.loop_channel < kChannels ? host_view[in.loop_channel].host_word() : 0;
    while (!host_writes.empty() && host_writes.front().first == t) {
      host_view[host_writes.front().second.first] = host_writes.front().second.second;
      host_writes.pop_front();
    }
    if (accepted && eff.op == kStart && eff.channel < kChannels) {
      host_view[eff.channel] = LoopStatus();
    }
    // Update entry: a post wins, then start, abort and the stage-1 clear
    {
      int clear_channel = -1;
      if (!update_clears.empty() && update_clears.front().first == t) {
        clear_channel = update_clears.front().second;
        update_clears.pop_front();
        if (posted_prev == clear_channel) clear_channel = -1;
      }
      if (clear_channel >= 0) ch[clear_channel].update_valid = false;
      if (slot_read && read_abort) ch[slot_channel].update_valid = false;
      if (in.update_valid && in.update.channel < kChannels) {
        ch[in.update.channel].update_valid = true;
        ch[in.update.channel].update = in.update;
      }
      posted_prev = (in.update_valid && slot_read && in.update.channel == slot_channel)
                        ? slot_channel
                        : -1;
    }
    {
      const bool align_post = in.update_valid && (in.update.flags & kUpdAlign) != 0;
      int clear_channel = -1;
      if (!align_clears.empty() && align_clears.front().first == t) {
        clear_channel = align_clears.front().second;
        align_clears.pop_front();
        if (align_posted_prev == clear_channel) clear_channel = -1;
      }
      if (clear_channel >= 0) ch[clear_channel].align_valid = false;
      if (slot_read && read_abort) ch[slot_channel].align_valid = false;
      if (align_post && in.update.channel < kChannels) {
        ch[in.update.channel].align_valid = true;
        ch[in.update.channel].align = in.update;
      }
      align_posted_prev =
          (align_post && slot_read && in.update.channel == slot_channel) ? slot_channel : -1;
    }

    // Read-back request
    if (!readback_busy && in.ctx_req && !e.ctx_done) {
      readback_busy = true;
      readback_channel = in.ctx_channel;
    }

    // Sweep counter and last sweep started
    if (in.block_valid) {
      sweep_active = true;
      sweep_channel = 0;
      block_index = in.block_index;
      sweep_strobe = in.strobe;
      sweep_strobe_sample = in.strobe_sample;
      swept_valid = true;
      swept_index = in.block_index;
    } else if (sweep_active) {
      sweep_active = sweep_channel != kChannels - 1;
      sweep_channel++;
    }
    cycle++;
    return e;
  }

  // The shortest interval the channel can run, against the samples two queue
  // entries need at the loop unit's pace
  static bool rate_fits(int align, int epochs, uint32_t code_len, uint32_t rate) {
    const unsigned __int128 shortest = (align == 0 ? epochs : 1);
    return (shortest * code_len << 32) >= (unsigned __int128)kMinIntervalSamples * rate;
  }

  static bool rate_checked(const Command& c) {
    return c.op == kStart || (c.op == kCommit && (c.mask & (kFieldInterval | kFieldRate)));
  }

  // Field rules: with align secondary the followed code has a length that
  // the other code's divides, and with align bit or secondary one code
  // period at the clamp's highest rate lasts 2,064 samples or more
  static bool followable(bool use_data, int pilot_len, int data_len) {
    const int followed = use_data ? data_len : pilot_len;
    const int other = use_data ? pilot_len : data_len;
    return followed != 0 && (other == 0 || followed % other == 0);
  }

  static bool epoch_long(uint32_t code_len, uint32_t rate) {
    uint64_t top = uint64_t(rate) + (rate >> 4);
    if (top > kRateMax) top = kRateMax;
    return ((unsigned __int128)code_len << 32) >= (unsigned __int128)kEpochSamples * top;
  }

  static bool rules_ok(int align, bool use_data, int pilot_len, int data_len, uint32_t code_len,
                       uint32_t rate) {
    return (align != 2 || followable(use_data, pilot_len, data_len)) &&
           (align == 0 || epoch_long(code_len, rate));
  }

  // The rules as a commit sees them: its named values, the channel's for the rest
  bool commit_rules_ok(const Command& c) const {
    if (!(c.mask & (kFieldInterval | kFieldRate | kFieldSync))) return true;
    const Channel& k = ch[c.channel];
    return rules_ok((c.mask & kFieldInterval) ? c.align : k.rate_align,
                    (c.mask & kFieldSync) ? (c.sync & kSyncUseData) != 0 : k.use_data,
                    k.pilot_len, k.data_len, k.rate_length,
                    (c.mask & kFieldRate) ? c.rate : k.rate_value);
  }

  int decide(const Command& c) const {
    if (c.channel >= kChannels) return kBadChannel;
    const Channel& k = ch[c.channel];
    auto offset_ok = [](int o) { return o >= 1 && o <= 16; };
    auto interval_ok = [](const Command& x) {
      return x.interval_epochs >= 1 && x.interval_epochs <= 20 && x.sum_shift <= 2 && x.align <= 2;
    };
    switch (c.op) {
      case kStart: {
        if (k.state != kStopped || k.abort || reserved >= kMarkerPlaces) return kBusy;
        bool ok = c.rate <= kRateMax && c.code_len >= 16 && c.chip < c.code_len &&
                  interval_ok(c) && offset_ok(c.offset_early) &&
                  offset_ok(c.offset_very_early) && c.boc_log2 <= 4 &&
                  ((c.sec_len <= 128 && c.sec_init < c.sec_len) ||
                   (c.sec_len == 0 && c.sec_init == 0)) &&
                  ((c.sec_data_len <= 128 && c.sec_data_init < c.sec_data_len) ||
                   (c.sec_data_len == 0 && c.sec_data_init == 0)) &&
                  (c.lfsr_mask == 0 || (c.lfsr_stages >= 1 && c.lfsr_stages <= 27)) &&
                  rules_ok(c.align, (c.sync & kSyncUseData) != 0, c.sec_len, c.sec_data_len,
                           c.code_len, c.rate) &&
                  shape_legal(c.shape);
        if (!ok) return kBadField;
        if (!rate_fits(c.align, c.interval_epochs, c.code_len, c.rate)) return kTooFast;
        if (swept_valid && c.start_block <= swept_index) return kLate;
        return kAccepted;
      }
      case kCommit: {
        if (k.state != kArmed && k.state != kWaitEpoch && k.state != kRunning) return kNotRunning;
        bool ok = (!(c.mask & kFieldRate) || c.rate <= kRateMax) &&
                  (!(c.mask & kFieldCorr) ||
                   (offset_ok(c.offset_early) && offset_ok(c.offset_very_early))) &&
                  (!(c.mask & kFieldInterval) || interval_ok(c)) &&
                  (!(c.mask & kFieldShape) || shape_legal(c.shape)) && commit_rules_ok(c);
        if (!ok) return kBadField;
        if (rate_checked(c)) {
          const bool named_interval = (c.mask & kFieldInterval) != 0;
          const bool named_rate = (c.mask & kFieldRate) != 0;
          if (!rate_fits(named_interval ? c.align : k.rate_align,
                         named_interval ? c.interval_epochs : k.rate_epochs, k.rate_length,
                         named_rate ? c.rate : k.rate_value)) {
            return kTooFast;
          }
        }
        return kAccepted;
      }
      case kStop:
        return k.state == kRunning ? kAccepted : kNotRunning;
      case kAbort:
        return k.state == kStopped ? kResultStopped : kAccepted;
      default:
        return kBadField;
    }
  }

  bool closing_in_flight(int channel) const {
    for (const auto& w : writebacks) {
      if (w.second.channel == channel && w.second.slot_state == kStopping && w.second.closed) {
        return true;
      }
    }
    return false;
  }

  // Whether the channel's next slot closes an interval, from its stored
  // context, valid once the previous slot has been written back
  bool next_slot_closes(int channel) const {
    const Channel& c = ch[channel];
    if (c.state != kRunning && c.state != kStopping) return false;
    Ctx x = c.ctx;
    const bool epoch = advance_block(x, c.setup.code_len, false).epoch;
    return epoch && ((c.setup.align != 0 && !c.ctx.aligned) ||
                     c.ctx.interval_count + 1 >= c.setup.interval_epochs);
  }

  // Cycle of the pending writeback that stops the channel, or 0
  uint64_t stopping_writeback(int channel) const {
    for (const auto& w : writebacks) {
      if (w.second.channel == channel && w.second.slot_state == kStopping && w.second.closed) {
        return w.first;
      }
    }
    return 0;
  }

  // Scheduling facts the driver uses to place commands
  bool sweep_active = false;
  int sweep_channel = 0;
  uint64_t block_index = 0;
  bool swept_valid = false;
  uint64_t swept_index = 0;
  bool start_pending = false;
  int start_channel = 0;
  bool readback_busy = false;
  std::deque<Meas> meas;

 private:
  bool sweep_strobe = false;
  int sweep_strobe_sample = 0;
  LoopStatus host_view[kChannels];
  std::deque<std::pair<uint64_t, std::pair<int, LoopStatus>>> host_writes;
  uint32_t loop_prev = 0;
  Command pending_image;
  bool readback_issued = false;
  int readback_channel = 0;
  std::deque<std::pair<uint64_t, Writeback>> writebacks;
  std::deque<std::pair<uint64_t, SlotExpect>> slots;
  std::deque<std::pair<uint64_t, int>> arms;
  std::deque<std::pair<uint64_t, int>> update_clears;
  std::deque<std::pair<uint64_t, int>> align_clears;
  std::deque<uint64_t> missed;
  std::deque<std::pair<uint64_t, Ctx>> readback_done;
  int posted_prev = -1;
  int align_posted_prev = -1;
  uint64_t words_apply_cycle = ~0ull;
  bool acq_seen_prev = false;
  bool acq_seen_twice = false;
  bool check_write_prev[2] = {false, false};
  int check_write_channel[2] = {0, 0};
};

// Harness
class Bench {
 public:
  Bench(uint64_t seed, int argc, char** argv) : rng(seed), shape_rng(seed ^ 0x5A5Eull) {
    ctx = std::make_unique<VerilatedContext>();
    ctx->commandArgs(argc, argv);
    dut = std::make_unique<Vcsl_track_tb>(ctx.get());
    dut->clk = 0;
    dut->rst_n = 0;
    dut->dump_ready = 1;
    dut->eval();
  }

  ~Bench() {
    dut->final();
#if VM_COVERAGE
    csl_coverage_write(ctx.get());
#endif
  }

  void reset_cycles(int cycles) {
    dut->rst_n = 0;
    clear_inputs();
    for (int i = 0; i < cycles; i++) {
      dut->clk = 0;
      dut->eval();
      dut->clk = 1;
      dut->eval();
      dut->clk = 0;
      dut->eval();
    }
    dut->rst_n = 1;
    model.reset();
    next_block_cycle = model.cycle + 5;
    // Slots in flight never reach the queue, which restarts empty
    queue_next = model.dumps.size();
    queue_count = 0;
    queue_dumps = 0;
    queue_markers = 0;
    drop_expected = -1;
    for (auto& flag : gap) flag = false;
    shape_due.clear();
    shape_wait = 0;
  }

  void clear_inputs() {
    dut->block_valid = 0;
    dut->cmd_valid = 0;
    dut->acq_cmd_valid = 0;
    dut->update_valid = 0;
  }

  // One clock cycle with the given inputs
  void tick(const Inputs& given) {
    // A post carries the alignment version that the dump side holds now
    Inputs in = given;
    if (in.update.channel >= 0 && in.update.channel < kChannels) {
      in.update.align_version = model.ch[in.update.channel].align_version;
    }
    dut->block_valid = in.block_valid;
    dut->block_index = in.block_index;
    dut->strobe_valid = in.strobe;
    dut->strobe_sample = in.strobe_sample;
    // The image fields carry the acquisition's image in its load cycle
    const Command& c = in.acq_load ? in.acq_image : in.cmd;
    dut->acq_image_load = in.acq_load;
    dut->cmd_valid = in.cmd.valid;
    dut->cmd_op = in.cmd.op;
    dut->cmd_channel = in.cmd.channel;
    dut->cmd_mask = in.cmd.mask;
    dut->acq_cmd_valid = in.acq.valid;
    dut->acq_cmd_op = in.acq.op;
    dut->acq_cmd_channel = in.acq.channel;
    dut->acq_cmd_mask = in.acq.mask;
    for (int w = 0; w < kLoopWords; w++) dut->cmd_loop_cfg[w] = c.loop[w];
    dut->cmd_sync_cfg = c.sync;
    dut->cmd_shape_enable = c.shape.enable;
    dut->cmd_shape_first = uint8_t(c.shape.first);
    dut->cmd_shape_step = uint8_t(c.shape.step) & 0x3F;
    dut->loop_channel = in.loop_channel;
    dut->cmd_start_block = c.start_block;
    dut->cmd_carr_phase = c.phase;
    dut->cmd_carr_freq = c.freq;
    dut->cmd_code_rate = c.rate;
    dut->cmd_code_frac = c.frac;
    dut->cmd_code_chip = c.chip;
    dut->cmd_code_len = c.code_len;
    dut->cmd_interval_epochs = c.interval_epochs;
    dut->cmd_align = c.align;
    dut->cmd_sum_shift = c.sum_shift;
    dut->cmd_one_bit = c.one_bit;
    dut->cmd_offset_early = c.offset_early;
    dut->cmd_offset_very_early = c.offset_very_early;
    dut->cmd_boc_log2 = c.boc_log2;
    dut->cmd_sec_len = c.sec_len;
    dut->cmd_sec_init = c.sec_init;
    dut->cmd_sec_data_len = c.sec_data_len;
    dut->cmd_sec_data_init = c.sec_data_init;
    dut->cmd_lfsr_mask = c.lfsr_mask;
    dut->cmd_lfsr_stages = c.lfsr_stages;
    dut->status_channel = in.status_channel;
    dut->ctx_req = in.ctx_req;
    dut->ctx_channel = in.ctx_channel;
    const Update& u = in.update;
    dut->update_valid = in.update_valid;
    dut->update_channel = u.channel;
    dut->update_target = u.target;
    dut->update_generation = u.generation;
    dut->update_setup_version = u.setup_version;
    dut->update_align_version = u.align_version;
    dut->update_flags = u.flags;
    dut->update_carr_freq = u.freq;
    dut->update_code_rate = u.rate;
    dut->update_cycle_step = uint16_t(u.cycle_step);
    dut->update_phase_step = u.phase_step;
    dut->update_cn0 = u.cn0;
    dut->update_status_flags = u.status_flags;
    dut->update_residual_phase = u.residual_phase;
    dut->update_residual_rate = u.residual_rate;
    dut->dump_ready = dump_ready;
    dut->shape_pop = 0;
    dut->clk = 0;
    dut->eval();

    const uint64_t t = model.cycle;
    pop_shape(t);
    Inputs model_in = in;
    model_in.queue_count = queue_count;
    // Reservations as they stand at the start of the cycle
    expect_eq(t, "marker reservations", dut->probe_marker_reserved, model.reserved);
    Expect e = model.step(model_in);
    check(e, t);
    track_queue(t);
    collect_dump();
    collect_meas(t);

    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
    if (in.cmd.valid) commands[in.cmd.op]++;
    if (e.acq_done) {
      acq_decided++;
      acq_hold.valid = false;
    }
  }

  void check(const Expect& e, uint64_t t) {
    // Command answer
    expect_eq(t, "cmd_done", dut->cmd_done, e.cmd_done);
    if (e.cmd_done) {
      expect_eq(t, "cmd_result", dut->cmd_result, e.cmd_result);
      results[e.cmd_result]++;
    }
    expect_eq(t, "acq_done", dut->acq_cmd_done, e.acq_done);
    if (e.acq_done) {
      expect_eq(t, "acq_result", dut->acq_cmd_result, e.acq_result);
      acq_results[e.acq_result]++;
    }

    // Loop status read port
    expect_eq(t, "loop_status", dut->loop_status, e.loop_status);
    if (e.loop_status != 0) loop_reads_known++;

    // Status
    if (e.status_valid) {
      const Channel& s = e.status;
      expect_eq(t, "status.state", dut->status_state, s.state);
      expect_eq(t, "status.generation", dut->status_generation, s.generation);
      expect_eq(t, "status.commit_pending", dut->status_commit_pending, s.commit_mask != 0);
      expect_eq(t, "status.abort_pending", dut->status_abort_pending, s.abort);
      expect_eq(t, "status.setup_version", dut->status_setup_version, s.setup_version);
      expect_eq(t, "status.last_result", dut->status_last_result, s.last_result);
    }

    // Banks
    const unsigned addr[2] = {dut->probe_ctx_addr0, dut->probe_ctx_addr1};
    for (int bank = 0; bank < 2; bank++) {
      const BankOp& b = e.bank[bank];
      std::string name = "bank" + std::to_string(bank);
      expect_eq(t, (name + ".en").c_str(), (dut->probe_ctx_en >> bank) & 1, b.en);
      expect_eq(t, (name + ".write").c_str(), (dut->probe_ctx_write >> bank) & 1, b.write);
      if (b.en) expect_eq(t, (name + ".addr").c_str(), addr[bank], b.addr);
      expect_eq(t, (name + ".setup_en").c_str(), (dut->probe_setup_en >> bank) & 1, b.setup_en);
      expect_eq(t, (name + ".setup_write").c_str(), (dut->probe_setup_write >> bank) & 1,
                b.setup_write);
      if (b.en && b.write) bank_writes++;
    }

    // Missed update
    expect_eq(t, "update_missed", dut->update_missed, e.missed);
    if (e.missed) missed_count++;

    // Slot leaving stage 1
    expect_eq(t, "slot.valid", dut->probe_slot_valid, e.slot_valid);
    if (e.slot_valid && dut->probe_slot_valid) {
      const SlotExpect& s = e.slot;
      expect_eq(t, "slot.active", dut->probe_slot_active, s.active);
      expect_eq(t, "slot.channel", dut->probe_slot_channel, s.channel);
      expect_eq(t, "slot.state", dut->probe_slot_state, s.state);
      expect_eq(t, "slot.generation", dut->probe_slot_generation, s.generation);
      expect_eq(t, "slot.block", dut->probe_slot_block, s.block);
      if (s.active) {
        expect_eq(t, "slot.start_apply", dut->probe_slot_start_apply, s.start_apply);
        expect_eq(t, "slot.commit_apply", dut->probe_slot_commit_apply, s.commit_apply);
        expect_eq(t, "slot.carr_freq", dut->probe_slot_carr_freq, s.ctx.freq);
        expect_eq(t, "slot.code_rate", dut->probe_slot_code_rate, s.ctx.rate);
        expect_eq(t, "slot.carr_phase", dut->probe_slot_carr_phase, s.ctx.phase);
        expect_eq(t, "slot.carr_cycles", dut->probe_slot_carr_cycles, s.ctx.cycles);
        expect_eq(t, "slot.interval_count", dut->probe_slot_interval_count, s.ctx.interval_count);
        expect_eq(t, "slot.setup_version", dut->probe_slot_setup_version, s.ctx.setup_version);
        expect_eq(t, "slot.wrote_carr", dut->probe_slot_wrote_carr, s.ctx.wrote_carr);
        expect_eq(t, "slot.wrote_rate", dut->probe_slot_wrote_rate, s.ctx.wrote_rate);
        expect_eq(t, "slot.freq_committed", dut->probe_slot_freq_committed, s.ctx.freq_committed);
        expect_eq(t, "slot.boundary_seen", dut->probe_slot_boundary_seen, 0);
        expect_eq(t, "slot.offset_early", dut->probe_slot_offset_early, s.setup.offset_early);
        expect_eq(t, "slot.offset_very_early", dut->probe_slot_offset_very_early,
                  s.setup.offset_very_early);
        expect_eq(t, "slot.interval_epochs", dut->probe_slot_interval_epochs,
                  s.setup.interval_epochs);
        expect_eq(t, "slot.align", dut->probe_slot_align, s.setup.align);
        expect_eq(t, "slot.sum_shift", dut->probe_slot_sum_shift, s.setup.sum_shift);
        expect_eq(t, "slot.one_bit", dut->probe_slot_one_bit, s.setup.one_bit);
        expect_eq(t, "slot.shape_enable", dut->probe_slot_shape_enable, s.setup.shape.enable);
        expect_eq(t, "slot.shape_first", dut->probe_slot_shape_first,
                  uint32_t(s.setup.shape.first) & 0xFF);
        expect_eq(t, "slot.shape_step", dut->probe_slot_shape_step, s.setup.shape.step);
        if (s.commit_apply) applies++;
        if (s.start_apply) arms_seen++;
      }
    }

    // Context read-back
    expect_eq(t, "ctx_done", dut->ctx_done, e.ctx_done);
    if (e.ctx_done && dut->ctx_done) {
      readbacks++;
      expect_eq(t, "ctx.carr_phase", dut->ctx_carr_phase, e.view.phase);
      expect_eq(t, "ctx.carr_freq", dut->ctx_carr_freq, e.view.freq);
      expect_eq(t, "ctx.carr_cycles", dut->ctx_carr_cycles, e.view.cycles);
      expect_eq(t, "ctx.code_frac", dut->ctx_code_frac, e.view.frac);
      expect_eq(t, "ctx.code_chip", dut->ctx_code_chip, e.view.chip);
      expect_eq(t, "ctx.code_rate", dut->ctx_code_rate, e.view.rate);
      expect_eq(t, "ctx.epoch_count", dut->ctx_epoch_count, e.view.epoch);
    }
  }

  // The queue as the specification gives it: pushes from the model's slots,
  // pops seen at the port. A dump finds room while fewer than 96 dumps wait,
  // and a marker always does. A marker taken frees its reservation from the
  // next cycle.
  void track_queue(uint64_t t) {
    // Drop event of the previous cycle's push
    expect_eq(t, "drop_valid", dut->drop_valid, drop_expected >= 0);
    if (drop_expected >= 0 && dut->drop_valid) {
      expect_eq(t, "drop_channel", dut->drop_channel, drop_expected);
    }
    drop_expected = -1;
    auto& want = model.dumps;
    while (queue_next < want.size() && want[queue_next].read_cycle + kSlotLatency < t) {
      queue_next++;
    }
    if (queue_next < want.size() && want[queue_next].read_cycle + kSlotLatency == t) {
      Dump& d = want[queue_next++];
      const bool marker = d.start_marker || d.apply_marker;
      const bool room = marker || queue_dumps < kQueueDumps;
      if (!room) {
        if (d.shape) shape_dropped++;
        d.dropped = true;
        gap[d.channel] = true;
        drop_expected = d.channel;
        drops++;
        if (d.last) last_drops++;
      } else if (marker) {
        if (queue_markers >= kMarkerPlaces || queue_count >= kQueueDepth) {
          fail(t, "marker without a place", queue_markers, queue_count);
        }
        if (queue_dumps >= kQueueDumps) markers_behind_full++;
        queue_markers++;
        queue_count++;
      } else {
        d.gap = gap[d.channel];
        gap[d.channel] = false;
        if (d.gap) {
          gaps++;
          if (d.first) gaps_on_first++;
        }
        if (d.shape) shape_admitted++;
        queue_dumps++;
        queue_count++;
      }
    }
    if (dut->dump_valid && dump_ready) {
      queue_count--;
      if (dut->dump_start_marker || dut->dump_apply_marker) {
        queue_markers--;
        model.reserved--;
      } else {
        queue_dumps--;
      }
    }
    if (queue_count > queue_peak) queue_peak = queue_count;
    if (queue_dumps > dumps_peak) dumps_peak = queue_dumps;
  }

  // The head of the shape FIFO belongs to the oldest flagged dump taken. The
  // FIFO may show no entry for a cycle after two pops in a row, so the bench
  // waits up to two cycles before it counts the entry as missing.
  void pop_shape(uint64_t t) {
    if (shape_due.empty()) return;
    if (dut->shape_valid) {
      expect_eq(t, "shape.channel", dut->shape_channel, shape_due.front().first);
      expect_eq(t, "shape.generation", dut->shape_generation, shape_due.front().second);
      dut->shape_pop = 1;
      shape_due.pop_front();
      shape_pops++;
      shape_wait = 0;
    } else if (++shape_wait > 2) {
      fail(t, "shape entry missing", shape_due.front().first, 1);
      shape_due.pop_front();
      shape_wait = 0;
    }
  }

  void collect_dump() {
    if (!dut->dump_valid || !dump_ready) return;
    Dump d;
    d.channel = dut->dump_channel;
    d.generation = dut->dump_generation;
    d.start_marker = dut->dump_start_marker;
    d.last = dut->dump_last;
    d.setup_version = dut->dump_setup_version;
    d.freq_committed = dut->dump_freq_committed;
    d.apply_marker = dut->dump_apply_marker;
    d.gap = dut->dump_gap;
    d.first = dut->dump_first;
    d.shape = dut->dump_shape;
    if (d.shape && !d.start_marker && !d.apply_marker) {
      shape_due.push_back({d.channel, d.generation});
    }
    if (d.start_marker || d.apply_marker) {
      d.boundary = dut->dump_boundary;
      d.carr_freq = dut->dump_carr_freq;
      d.code_rate = dut->dump_code_rate;
      d.mask = dut->dump_marker_mask;
      d.sync = dut->dump_marker_sync;
      for (int w = 0; w < kLoopWords; w++) d.loop[w] = dut->dump_marker_loop[w];
      if (d.apply_marker) apply_markers++;
    }
    seen_dumps.push_back(d);
  }

  // Measurement records leave in channel order, one strobe at a time
  void collect_meas(uint64_t t) {
    if (!dut->meas_valid) return;
    if (model.meas.empty()) {
      fail(t, "measurement without a strobe", dut->meas_channel, 0);
      return;
    }
    const Meas m = model.meas.front();
    model.meas.pop_front();
    expect_eq(t, "meas.channel", dut->meas_channel, m.channel);
    expect_eq(t, "meas.state", dut->meas_state, m.state);
    expect_eq(t, "meas.cn0", dut->meas_cn0, m.cn0);
    expect_eq(t, "meas.status", dut->meas_status, m.status);
    expect_eq(t, "meas.residual", dut->meas_residual, m.residual);
    expect_eq(t, "meas.carr_cycles", dut->meas_carr_cycles, m.carr_cycles);
    meas_records++;
    if (m.cn0 || m.status || m.residual) meas_with_status++;
    if (m.carried) meas_carried++;
  }

  static bool same_marker(const Dump& a, const Dump& b) {
    if (a.apply_marker != b.apply_marker) return false;
    if (!a.start_marker && !a.apply_marker) return true;
    bool same = a.boundary == b.boundary && a.carr_freq == b.carr_freq &&
                a.code_rate == b.code_rate && a.mask == b.mask && a.sync == b.sync;
    for (int w = 0; w < kLoopWords; w++) same = same && a.loop[w] == b.loop[w];
    return same;
  }

  void compare_dumps() {
    const auto& want = model.dumps;
    size_t i = 0, j = 0;
    while (i < seen_dumps.size() && j < want.size()) {
      const Dump& a = seen_dumps[i];
      const Dump& b = want[j];
      if (b.dropped) {
        j++;
        continue;
      }
      const bool same = a.channel == b.channel && a.generation == b.generation &&
                        a.start_marker == b.start_marker && a.last == b.last &&
                        a.setup_version == b.setup_version &&
                        a.freq_committed == b.freq_committed && a.gap == b.gap &&
                        (a.start_marker || a.apply_marker || a.shape == b.shape) &&
                        (a.start_marker || a.apply_marker || a.first == b.first) &&
                        same_marker(a, b);
      if (same) {
        i++;
        j++;
      } else if (b.optional) {
        j++;
      } else {
        std::printf(
            "FAIL dump %zu: got ch %d gen %d marker %d/%d last %d first %d sv %d fc %d gap %d "
            "shape %d mask %x freq %x, want ch %d gen %d marker %d/%d last %d first %d sv %d fc %d "
            "gap %d shape %d mask %x freq %x\n",
            i, a.channel, a.generation, a.start_marker, a.apply_marker, a.last, a.first,
            a.setup_version, a.freq_committed, a.gap, a.shape, a.mask, a.carr_freq, b.channel,
            b.generation, b.start_marker, b.apply_marker, b.last, b.first, b.setup_version,
            b.freq_committed, b.gap, b.shape, b.mask, b.carr_freq);
        errors++;
        return;
      }
    }
    while (j < want.size() && (want[j].optional || want[j].dropped)) j++;
    if (i != seen_dumps.size() || j != want.size()) {
      fail(model.cycle, "dump count", seen_dumps.size(), want.size());
    }
  }

  template <typename A, typename B>
  void expect_eq(uint64_t t, const char* what, A got, B want) {
    if (uint64_t(got) != uint64_t(want)) fail(t, what, uint64_t(got), uint64_t(want));
  }

  void fail(uint64_t t, const char* what, uint64_t got, uint64_t want) {
    errors++;
    if (errors <= 20) {
      std::printf("FAIL cycle %llu (%s): %s got 0x%llx want 0x%llx\n", (unsigned long long)t,
                  phase.c_str(), what, (unsigned long long)got, (unsigned long long)want);
    }
  }

  // Inputs of the next cycle with the block schedule filled in
  Inputs next_inputs() {
    Inputs in;
    if (!paused && model.cycle >= next_block_cycle) {
      in.block_valid = true;
      in.block_index = next_block;
      next_block++;
      // Blocks come at most every 160 cycles, later when the input slows
      next_block_cycle = model.cycle + kBlockCycles + (jitter && rng() % 4 == 0 ? rng() % 40 : 0);
    }
    in.status_channel = watch[status_rotation++ % watch.size()];
    in.loop_channel = loop_focus >= 0 ? loop_focus : watch[(status_rotation * 7) % watch.size()];
    in.acq = acq_hold;
    if (in.block_valid && strobe_every && in.block_index % strobe_every == 0) {
      in.strobe = true;
      in.strobe_sample = rng() % 16;
    }
    return in;
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) tick(next_inputs());
  }

  // Run until the cycle before a sweep would start
  void run_to_block_valid() {
    while (paused || model.cycle < next_block_cycle) tick(next_inputs());
  }

  // Largest code rate that passes the dump rate check
  static uint32_t rate_limit(int align, int epochs, uint32_t code_len) {
    const unsigned __int128 shortest = (align == 0 ? epochs : 1);
    const unsigned __int128 limit = (shortest * code_len << 32) / kMinIntervalSamples;
    return limit > kRateMax ? kRateMax : uint32_t(limit);
  }

  // Largest code rate whose code period at the clamp's highest rate lasts
  // 2,064 samples, found by search on the rule itself
  static uint32_t epoch_rate_limit(uint32_t code_len) {
    uint64_t low = 0, high = kRateMax;
    while (low < high) {
      const uint64_t mid = (low + high + 1) / 2;
      if (Model::epoch_long(code_len, uint32_t(mid))) {
        low = mid;
      } else {
        high = mid - 1;
      }
    }
    return uint32_t(low);
  }

  // Largest rate that passes the dump rate check and the epoch bound
  static uint32_t rule_limit(int align, int epochs, uint32_t code_len) {
    const uint32_t limit = rate_limit(align, epochs, code_len);
    if (align == 0) return limit;
    const uint32_t epoch_limit = epoch_rate_limit(code_len);
    return limit < epoch_limit ? limit : epoch_limit;
  }

  uint32_t legal_rate(int align, int epochs, uint32_t code_len) {
    const uint32_t limit = rule_limit(align, epochs, code_len);
    return limit ? 1 + uint32_t(rng() % limit) : 0;
  }

  // Secondary lengths that the field rule takes: with align secondary the
  // followed length is set and the other one is 0 or a divisor of it
  void legal_secondary(Command& c) {
    const bool use_data = (c.sync & kSyncUseData) != 0;
    int followed = rng() % 2 ? 0 : 1 + rng() % 128;
    int other = rng() % 2 ? 0 : 1 + rng() % 128;
    if (c.align == 2) {
      if (followed == 0) followed = 1 + rng() % 128;
      if (other != 0) {
        std::vector<int> divisors;
        for (int d = 1; d <= followed; d++) {
          if (followed % d == 0) divisors.push_back(d);
        }
        other = divisors[rng() % divisors.size()];
      }
    }
    c.sec_len = use_data ? other : followed;
    c.sec_data_len = use_data ? followed : other;
    c.sec_init = c.sec_len ? rng() % c.sec_len : 0;
    c.sec_data_init = c.sec_data_len ? rng() % c.sec_data_len : 0;
  }

  Command legal_start(int channel, uint64_t block) {
    Command c;
    c.valid = true;
    c.op = kStart;
    c.channel = channel;
    c.start_block = block;
    c.phase = rng();
    c.freq = rng();
    c.code_len = 16 + rng() % 40;
    c.rate = 0x10000000u + rng() % 0x50000000u;
    c.chip = rng() % c.code_len;
    if (rng() % 4 == 0) c.chip = 0;
    c.frac = rng();
    c.interval_epochs = 1 + rng() % 3;
    c.sum_shift = rng() % 3;
    c.align = rng() % 3;
    c.offset_early = 1 + rng() % 16;
    c.offset_very_early = 1 + rng() % 16;
    c.one_bit = rng() & 1;
    c.boc_log2 = rng() % 5;
    c.lfsr_mask = rng() % 2 ? 0 : 1 + rng() % 1000;
    c.lfsr_stages = 1 + rng() % 27;
    for (int w = 0; w < kLoopWords; w++) c.loop[w] = rng();
    c.sync = rng() & 0xFFFF;
    legal_secondary(c);
    c.rate = legal_rate(c.align, c.interval_epochs, c.code_len);
    return c;
  }

  // A start whose channel reaches an epoch every few blocks, with one epoch
  // per interval: a legal start, then a loop update to the maximum rate
  Command fast_start(int channel, uint64_t block) {
    Command c = legal_start(channel, block);
    c.code_len = 16;
    c.chip %= 16;
    c.interval_epochs = 1;
    c.rate = rule_limit(c.align, c.interval_epochs, c.code_len);
    c.boost = true;
    return c;
  }

  Command simple(int op, int channel) {
    Command c;
    c.valid = true;
    c.op = op;
    c.channel = channel;
    return c;
  }

  Command commit(int channel, int mask) {
    Command c;
    c.valid = true;
    c.op = kCommit;
    c.channel = channel;
    c.mask = mask;
    c.freq = rng();
    c.offset_early = 1 + rng() % 16;
    c.offset_very_early = 1 + rng() % 16;
    c.sum_shift = rng() % 3;
    c.one_bit = rng() & 1;
    for (int w = 0; w < kLoopWords; w++) c.loop[w] = rng();
    // An alignment, sync word and rate that pass against the channel's
    // values, where a few tries find them
    const Channel& k = model.ch[channel];
    const bool named_interval = (mask & kFieldInterval) != 0;
    for (int attempt = 0; attempt < 16; attempt++) {
      c.interval_epochs = 1 + rng() % 3;
      c.align = attempt < 8 ? rng() % 3 : 0;
      c.sync = rng() & 0xFFFF;
      c.rate = legal_rate(named_interval ? c.align : k.rate_align,
                          named_interval ? c.interval_epochs : k.rate_epochs, k.rate_length);
      if (model.commit_rules_ok(c)) break;
    }
    return c;
  }

  // Load an acquisition command's image, then hold the command until done
  void start_acq(const Command& c) {
    Inputs in = next_inputs();
    in.acq_load = true;
    in.acq_image = c;
    tick(in);
    acq_hold = c;
  }

  // The host holds a command's fields for four cycles before its valid, and
  // the command is decided in the fifth
  void issue(const Command& c) {
    Inputs in;
    for (int hold = 0; hold < kImageHold; hold++) {
      in = next_inputs();
      in.cmd = c;
      in.cmd.valid = false;
      tick(in);
    }
    in = next_inputs();
    in.cmd = c;
    tick(in);
    if (c.boost && c.op == kStart && model.ch[c.channel].last_result == kAccepted) boost(c);
  }

  // A loop update at the start block that sets the maximum code rate
  void boost(const Command& c) {
    int guard = 0;
    while (model.start_pending && guard++ < 400) tick(next_inputs());
    Inputs in = next_inputs();
    in.update_valid = true;
    in.update.channel = c.channel;
    in.update.target = c.start_block;
    in.update.generation = model.ch[c.channel].generation;
    in.update.setup_version = false;
    in.update.flags = kUpdRate;
    in.update.rate = kRateMax;
    tick(in);
  }

  // Wait for a channel's state, with the model as the reference
  bool wait_state(int channel, int state, int limit) {
    for (int i = 0; i < limit; i++) {
      if (model.ch[channel].state == state) return true;
      tick(next_inputs());
    }
    return model.ch[channel].state == state;
  }

  // The same, where the phase cannot do its job without that state
  void require_state(int channel, int state, int limit) {
    if (!wait_state(channel, state, limit)) {
      fail(model.cycle, "channel never reached the state", model.ch[channel].state, state);
    }
  }

  void readback(int channel) {
    Inputs in = next_inputs();
    in.ctx_req = true;
    in.ctx_channel = channel;
    int guard = 0;
    while (true) {
      tick(in);
      if (dut->ctx_done || guard++ > 400) break;
      in = next_inputs();
      in.ctx_req = true;
      in.ctx_channel = channel;
    }
    if (guard > 400) fail(model.cycle, "read-back never done", 0, 1);
  }

  // Pause the input until every writeback has landed, then read contexts
  void paused_readbacks(const std::vector<int>& channels) {
    paused = true;
    run(kSlotLatency + kChannels + 8);
    for (int c : channels) {
      if (model.ch[c].ram_known) readback(c);
    }
    paused = false;
    next_block_cycle = model.cycle + 1;
  }

  std::mt19937_64 rng;
  // Tap setups come from a generator of their own, so the other random
  // commands stay as they were before the taps
  std::mt19937_64 shape_rng;

  // A tap setup, legal in about half the draws and often at a corner
  Shape random_shape() {
    Shape shape;
    shape.enable = shape_rng() % 4 != 0;
    if (shape_rng() % 2) {
      shape.step = 1 + shape_rng() % 13;
      const int lowest = -48, highest = 48 - 7 * shape.step;
      shape.first = shape_rng() % 2 ? (shape_rng() % 2 ? lowest : highest)
                                    : lowest + int(shape_rng() % (highest - lowest + 1));
    } else {
      shape.step = shape_rng() % 64;
      shape.first = int(shape_rng() % 256) - 128;
    }
    return shape;
  }
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vcsl_track_tb> dut;
  Model model;
  std::vector<Dump> seen_dumps;
  std::vector<int> watch = {0, 1, 2, 3, 12, 33, 46, 47, 48, 70, 93, 94, 95};
  bool dump_ready = true;
  // Channel and generation of each flagged dump taken at the port, whose
  // shape entry the bench pops from the next cycle on
  std::deque<std::pair<int, int>> shape_due;
  int shape_wait = 0;
  long shape_pops = 0, shape_admitted = 0, shape_dropped = 0;
  int queue_count = 0, queue_peak = 0, queue_dumps = 0, queue_markers = 0, dumps_peak = 0;
  size_t queue_next = 0;
  int drop_expected = -1;
  bool gap[kChannels] = {};
  int drops = 0, last_drops = 0, gaps = 0, gaps_on_first = 0, markers_behind_full = 0;
  size_t status_rotation = 0;
  uint64_t next_block = 10;
  uint64_t next_block_cycle = 0;
  bool jitter = false;
  bool paused = false;
  uint64_t strobe_every = 0;
  int loop_focus = -1;
  Command acq_hold;
  std::map<int, int> acq_results;
  int acq_decided = 0, apply_markers = 0, loop_reads_known = 0;
  long meas_records = 0, meas_with_status = 0, meas_carried = 0;
  std::string phase;
  int errors = 0;
  int applies = 0, arms_seen = 0, readbacks = 0, missed_count = 0;
  uint64_t bank_writes = 0;
  std::map<int, int> results;
  std::map<int, int> commands;
};

// Directed phases

void phase_reset_first_cycle(Bench& b) {
  b.phase = "command in the first cycle after reset";
  b.reset_cycles(3);
  b.issue(b.legal_start(5, 20));
  b.issue(b.simple(kStop, 6));
  b.issue(b.simple(kAbort, 7));
  b.issue(b.commit(8, kFieldCarr));
  b.issue(b.simple(kCommit, 100));
  b.run(20);
}

// Start in every cycle from four before the block_valid cycle of B to four
// after the sweep start, for channels at both ends of each bank
void phase_start_window(Bench& b) {
  b.phase = "start window";
  const int channels[] = {0, 1, 30, 31, 62, 95};
  for (int channel : channels) {
    for (int offset = -4; offset <= 4; offset++) {
      if (b.model.ch[channel].state != kStopped || b.model.ch[channel].abort) {
        if (b.model.ch[channel].state != kStopped && !b.model.ch[channel].abort) {
          b.issue(b.simple(kAbort, channel));
        }
        b.wait_state(channel, kStopped, 400);
      }
      b.run_to_block_valid();
      b.tick(b.next_inputs());  // block_valid of the block before B
      const uint64_t target = b.next_block;
      const uint64_t valid_cycle = b.next_block_cycle;
      while (b.model.cycle + kImageHold < valid_cycle + offset) b.tick(b.next_inputs());
      b.issue(b.legal_start(channel, target));
      // The spec's own boundary, checked apart from the model
      const int want = offset <= 0 ? kAccepted : kLate;
      b.expect_eq(b.model.cycle, "start window result", b.model.ch[channel].last_result, want);
      b.run(200);
    }
  }
}

// Starts decided while the bank is busy with the current sweep, for a B that
// is the next block
void phase_start_busy_bank(Bench& b) {
  b.phase = "start during a sweep";
  for (int k = 0; k < 24; k++) {
    const int channel = (k * 37 + 11) % kChannels;
    if (b.model.ch[channel].state != kStopped) continue;
    b.run_to_block_valid();
    b.tick(b.next_inputs());
    const int offset = 20 + (k * 7) % 110;
    b.run(offset);
    b.issue(b.legal_start(channel, b.next_block));
    b.run(5);
  }
  b.run(600);
  // A start whose channel is read again before the image finds a free
  // cycle: that read must neither use the bank nor write it back
  const int late_reads[][2] = {{94, 60}, {95, 61}, {64, 40}, {90, 80}, {93, 92}};
  // Arm every other channel for a far block, so every slot uses its bank
  for (int channel = 0; channel < kChannels; channel++) {
    if (b.model.ch[channel].state != kStopped) {
      b.issue(b.simple(kAbort, channel));
      b.wait_state(channel, kStopped, 400);
    }
  }
  for (int channel = 0; channel < kChannels; channel++) {
    bool tested = false;
    for (const auto& pair : late_reads) tested = tested || pair[0] == channel;
    if (tested) continue;
    b.issue(b.legal_start(channel, b.next_block + 100000));
    while (b.model.start_pending) b.tick(b.next_inputs());
  }
  for (const auto& pair : late_reads) {
    const int channel = pair[0];
    if (b.model.ch[channel].state != kStopped) {
      b.issue(b.simple(kAbort, channel));
      b.wait_state(channel, kStopped, 400);
    }
    b.run_to_block_valid();
    b.tick(b.next_inputs());
    b.run(pair[1] - 1 - kImageHold);
    b.issue(b.legal_start(channel, b.next_block));
    b.expect_eq(b.model.cycle, "start held for a free cycle", b.model.start_pending, 1);
    b.run(400);
  }
  for (int channel = 0; channel < kChannels; channel++) {
    if (b.model.ch[channel].state != kStopped) b.issue(b.simple(kAbort, channel));
  }
  b.run(400);
}

void phase_refusals(Bench& b) {
  b.phase = "refusals";
  // Bad fields, one at a time, on a stopped channel
  for (int k = 0; k < 14; k++) {
    Command c = b.legal_start(40, b.next_block + 5);
    switch (k) {
      case 0: c.rate = kRateMax + 1; break;
      case 1: c.code_len = 15; break;
      case 2: c.chip = c.code_len; break;
      case 3: c.interval_epochs = 0; break;
      case 4: c.interval_epochs = 21; break;
      case 5: c.sum_shift = 3; break;
      case 6: c.align = 3; break;
      case 7: c.offset_early = 0; break;
      case 8: c.offset_very_early = 17; break;
      case 9: c.boc_log2 = 5; break;
      case 10: c.sec_len = 129; c.sec_init = 0; break;
      case 11: c.sec_len = 10; c.sec_init = 10; break;
      case 12: c.lfsr_mask = 5; c.lfsr_stages = 0; break;
      default: c.lfsr_mask = 5; c.lfsr_stages = 28; break;
    }
    b.issue(c);
  }
  // The dump rate check at its limit, 20 epochs of 16 chips, checked apart
  // from the model: one step above the limit is too fast
  Command fast = b.legal_start(40, b.next_block + 5);
  fast.align = 0;
  fast.code_len = 16;
  fast.chip = 0;
  fast.interval_epochs = 20;
  fast.rate = Bench::rate_limit(0, 20, 16) + 1;
  b.issue(fast);
  b.expect_eq(b.model.cycle, "start above the rate limit", b.model.ch[40].last_result, kTooFast);
  // Aligned, the epoch bound is the stricter below the clamp's cap, and a
  // refusal for a field comes first
  fast.align = 1;
  fast.rate = Bench::rate_limit(1, 20, 16) + 1;
  b.issue(fast);
  b.expect_eq(b.model.cycle, "unaligned start above the rate limit", b.model.ch[40].last_result,
              kBadField);
  // At the cap 815 chips pass the epoch bound (774) but not the rate (816)
  fast.code_len = 815;
  fast.rate = kRateMax;
  b.issue(fast);
  b.expect_eq(b.model.cycle, "unaligned start at the cap above the rate limit",
              b.model.ch[40].last_result, kTooFast);
  // Legal edges
  Command edge = b.legal_start(41, b.next_block + 5);
  edge.align = 0;
  edge.rate = Bench::rate_limit(0, 20, 16);
  edge.code_len = 16;
  edge.chip = 15;
  edge.interval_epochs = 20;
  edge.offset_early = 16;
  edge.offset_very_early = 1;
  edge.sec_len = 128;
  edge.sec_init = 127;
  edge.lfsr_mask = 1;
  edge.lfsr_stages = 27;
  b.issue(edge);
  b.expect_eq(b.model.cycle, "start at the rate limit", b.model.ch[41].last_result, kAccepted);
  b.run(10);
  // Commits against the channel's own values
  Command rate_commit = b.commit(41, kFieldRate);
  rate_commit.rate = Bench::rate_limit(0, 20, 16) + 1;
  b.issue(rate_commit);
  b.expect_eq(b.model.cycle, "commit above the rate limit", b.model.ch[41].last_result,
              kTooFast);
  Command interval_commit = b.commit(41, kFieldInterval);
  interval_commit.interval_epochs = 19;
  interval_commit.align = 0;
  interval_commit.sum_shift = 0;
  b.issue(interval_commit);
  b.expect_eq(b.model.cycle, "shorter interval at the rate limit", b.model.ch[41].last_result,
              kTooFast);
  Command loop_commit = b.commit(41, kFieldLoop | kFieldSync);
  loop_commit.rate = kRateMax;
  b.issue(loop_commit);
  b.expect_eq(b.model.cycle, "loop words are not rate checked", b.model.ch[41].last_result,
              kAccepted);
  b.issue(b.legal_start(41, b.next_block + 5));  // busy
  b.issue(b.simple(kStop, 41));                  // armed is not running
  b.issue(b.simple(kStop, 42));
  b.issue(b.simple(kAbort, 42));
  b.issue(b.simple(kCommit, 42));
  Command bad_commit = b.commit(41, kFieldRate);
  bad_commit.rate = kRateMax + 1;
  b.issue(bad_commit);
  bad_commit = b.commit(41, kFieldCorr);
  bad_commit.offset_early = 0;
  b.issue(bad_commit);
  bad_commit = b.commit(41, kFieldInterval);
  bad_commit.sum_shift = 3;
  b.issue(bad_commit);
  bad_commit = b.commit(41, kFieldCarr | kFieldOneBit);
  bad_commit.rate = kRateMax + 1;  // not named, so not checked
  b.issue(bad_commit);
  b.issue(b.simple(kAbort, 41));
  b.issue(b.legal_start(41, b.next_block + 5));  // busy while abort pending
  b.issue(b.simple(kStart, 96));
  b.issue(b.simple(kAbort, 127));
  Command odd = b.simple(5, 3);
  b.issue(odd);
  b.run(400);
}

// Find a running channel whose next slot applies a commit, and place a
// commit at each offset from four before to four after that slot's read
void phase_commit_vs_apply(Bench& b) {
  b.phase = "commit against apply";
  const int channel = 33;
  Command c = b.fast_start(channel, b.next_block + 2);
  b.issue(c);
  b.require_state(channel, kRunning, 3000);
  for (int offset = -4; offset <= 4; offset++) {
    // Wait for a block whose read of the channel applies (boundary seen)
    int guard = 0;
    while (guard++ < 40) {
      b.run_to_block_valid();
      // The read of channel is at valid + 1 + channel; the flag is final
      // once the previous writeback has landed, well before this cycle
      if (b.model.ch[channel].boundary) break;
      b.tick(b.next_inputs());
    }
    // Leave a pending entry from before, so the apply has something to take
    b.issue(b.commit(channel, kFieldCorr));
    const uint64_t read_cycle = b.next_block_cycle + 1 + channel;
    while (b.model.cycle + kImageHold < read_cycle + offset) b.tick(b.next_inputs());
    b.issue(b.commit(channel, (offset & 1) ? kFieldCarr | kFieldInterval : kFieldRate));
    b.run(60);
  }
  // Two commits merged field by field
  b.issue(b.commit(channel, kFieldCarr | kFieldRate));
  b.issue(b.commit(channel, kFieldRate | kFieldOneBit));
  b.run(1200);
}

void phase_stop_abort(Bench& b) {
  b.phase = "stop and abort";
  const int channel = 70;
  for (int offset = -3; offset <= 3; offset++) {
    if (b.model.ch[channel].state != kStopped) {
      b.issue(b.simple(kAbort, channel));
      b.wait_state(channel, kStopped, 400);
    }
    Command c = b.fast_start(channel, b.next_block + 1);
    b.issue(c);
    b.require_state(channel, kRunning, 3000);
    // Place the stop around the read of a slot that closes an interval: a
    // stop before that read marks its dump last, a later one the next dump
    for (int block = 0; block < 40; block++) {
      b.run_to_block_valid();
      if (b.model.next_slot_closes(channel)) break;
      b.tick(b.next_inputs());
    }
    const uint64_t read_cycle = b.next_block_cycle + 1 + channel;
    while (b.model.cycle + kImageHold < read_cycle + offset) b.tick(b.next_inputs());
    b.issue(b.simple(kStop, channel));
    // A new start around the writeback that stops the channel: busy up to
    // that cycle, accepted after it
    int guard = 0;
    while (b.model.stopping_writeback(channel) == 0 && guard++ < 3000) b.tick(b.next_inputs());
    const uint64_t stop_cycle = b.model.stopping_writeback(channel);
    if (stop_cycle != 0) {
      const uint64_t at = stop_cycle + (offset + 3) % 3 - 1;
      while (b.model.cycle + kImageHold < at) b.tick(b.next_inputs());
      b.issue(b.legal_start(channel, b.next_block + 3));
      b.issue(b.legal_start(channel, b.next_block + 3));
      while (b.model.start_pending) b.tick(b.next_inputs());
    } else {
      b.fail(b.model.cycle, "stop never closed", b.model.ch[channel].state,
             b.model.ch[channel].last_result);
    }
    b.run(100);
  }
  // Abort of armed, waiting and running channels, and at the slot read
  for (int offset = -2; offset <= 2; offset++) {
    Command c = b.legal_start(channel, b.next_block + 1);
    b.issue(c);
    b.run_to_block_valid();
    const uint64_t read_cycle = b.next_block_cycle + 1 + channel;
    while (b.model.cycle + kImageHold < read_cycle + offset) b.tick(b.next_inputs());
    b.issue(b.simple(kAbort, channel));
    b.issue(b.simple(kAbort, channel));
    b.wait_state(channel, kStopped, 1000);
    b.run(200);
  }
  // A start in the cycle of the abort's read is busy, one cycle later it is
  // accepted
  for (int offset = 0; offset <= 1; offset++) {
    if (b.model.ch[channel].state != kStopped) {
      b.issue(b.simple(kAbort, channel));
      b.wait_state(channel, kStopped, 400);
    }
    b.issue(b.legal_start(channel, b.next_block + 5));
    b.run_to_block_valid();
    b.run(2);
    b.issue(b.simple(kAbort, channel));
    const uint64_t read_cycle = b.next_block_cycle - kBlockCycles + 1 + channel;
    while (b.model.cycle + kImageHold < read_cycle + offset) b.tick(b.next_inputs());
    b.issue(b.legal_start(channel, b.next_block + 5));
    const int want = offset == 0 ? kBusy : kAccepted;
    b.expect_eq(b.model.cycle, "start at the abort read", b.model.ch[channel].last_result, want);
    while (b.model.start_pending) b.tick(b.next_inputs());
    b.run(200);
  }
  // An abort pending at the read and a stop decided in that read's cycle
  for (int round = 0; round < 2; round++) {
    if (b.model.ch[channel].state != kStopped) {
      b.issue(b.simple(kAbort, channel));
      b.wait_state(channel, kStopped, 400);
    }
    Command c = b.fast_start(channel, b.next_block + 1);
    b.issue(c);
    b.require_state(channel, kRunning, 3000);
    b.run_to_block_valid();
    const uint64_t read_cycle = b.next_block_cycle + 1 + channel;
    // Host commands are five cycles apart at the least
    while (b.model.cycle + kImageHold < read_cycle - 1 - kImageHold) b.tick(b.next_inputs());
    b.issue(b.simple(kAbort, channel));
    b.issue(b.simple(round ? kStop : kCommit, channel));
    b.run(300);
  }
  // An abort while the closing slot of a stop is in flight
  for (int round = 0; round < 40; round++) {
    if (b.model.ch[channel].state != kStopped) {
      b.issue(b.simple(kAbort, channel));
      b.wait_state(channel, kStopped, 400);
    }
    Command c = b.fast_start(channel, b.next_block + 1);
    b.issue(c);
    b.require_state(channel, kRunning, 3000);
    b.issue(b.simple(kStop, channel));
    for (int block = 0; block < 20; block++) {
      b.run_to_block_valid();
      const uint64_t read_cycle = b.next_block_cycle + 1 + channel;
      while (b.model.cycle < read_cycle + 1 + round % 29) b.tick(b.next_inputs());
      if (b.model.closing_in_flight(channel)) break;
    }
    b.issue(b.simple(kAbort, channel));
    b.run(200);
    b.issue(b.legal_start(channel, b.next_block + 1));
    b.run(200);
  }
  // A far start aborted while armed
  b.issue(b.legal_start(channel, b.next_block + 1000));
  b.run(500);
  b.issue(b.simple(kAbort, channel));
  b.wait_state(channel, kStopped, 400);
  b.run(100);
}

void phase_updates(Bench& b) {
  b.phase = "loop updates";
  const int channel = 12;
  if (b.model.ch[channel].state != kStopped) {
    b.issue(b.simple(kAbort, channel));
    b.wait_state(channel, kStopped, 400);
  }
  Command c = b.fast_start(channel, b.next_block + 1);
  b.issue(c);
  b.require_state(channel, kRunning, 3000);
  auto post = [&](uint64_t target, int generation, bool version, int flags, int at_offset) {
    b.run_to_block_valid();
    const uint64_t read_cycle = b.next_block_cycle + 1 + channel;
    while (b.model.cycle < read_cycle + at_offset) b.tick(b.next_inputs());
    Inputs in = b.next_inputs();
    in.update_valid = true;
    in.update.channel = channel;
    in.update.target = target;
    in.update.generation = generation;
    in.update.setup_version = version;
    in.update.flags = flags;
    in.update.freq = b.rng();
    in.update.rate = b.rng() % kRateMax;
    in.update.cycle_step = int16_t(b.rng());
    in.update.phase_step = b.rng();
    in.update.cn0 = b.rng();
    in.update.status_flags = b.rng();
    in.update.residual_phase = b.rng();
    in.update.residual_rate = b.rng();
    b.tick(in);
  };
  for (int offset = -3; offset <= 3; offset++) {
    const Channel& k = b.model.ch[channel];
    // Target the block of the next sweep, placed around that sweep's read
    post(b.next_block, k.generation, k.setup_version, kUpdCarr | kUpdRate | kUpdStep, offset);
    b.run(300);
  }
  // Target two blocks ahead, then already passed, then another generation
  post(b.next_block + 2, b.model.ch[channel].generation, b.model.ch[channel].setup_version,
       kUpdCarr | kUpdStep | kUpdStatus, -20);
  b.run(600);
  post(b.next_block - 1, b.model.ch[channel].generation, b.model.ch[channel].setup_version,
       kUpdCarr, -20);
  b.run(400);
  post(b.next_block, (b.model.ch[channel].generation + 1) & 3, b.model.ch[channel].setup_version,
       kUpdCarr, -20);
  b.run(400);
  // An applied commit that wrote the rate drops a stale update's rate only
  for (int round = 0; round < 6; round++) {
    b.issue(b.commit(channel, round & 1 ? kFieldRate : kFieldCarr));
    int guard = 0;
    while (b.model.ch[channel].commit_mask != 0 && guard++ < 5000) b.tick(b.next_inputs());
    post(b.next_block, b.model.ch[channel].generation, !b.model.ch[channel].setup_version,
         kUpdCarr | kUpdRate | kUpdStep, -30);
    b.run(400);
  }
  b.paused_readbacks({channel});
}

// An ST_SYNC commit on an aligned channel brings back 1-epoch intervals
void phase_sync_commit(Bench& b) {
  b.phase = "sync commit";
  const int channel = 21;
  if (b.model.ch[channel].state != kStopped) {
    b.issue(b.simple(kAbort, channel));
    b.wait_state(channel, kStopped, 400);
  }
  Command c = b.fast_start(channel, b.next_block + 1);
  c.align = 1;
  c.interval_epochs = 3;
  // Bit alignment brings in the epoch bound
  c.rate = Bench::rule_limit(c.align, 1, c.code_len);
  b.issue(c);
  b.require_state(channel, kRunning, 3000);
  for (int round = 0; round < 3; round++) {
    b.run_to_block_valid();
    Inputs in = b.next_inputs();
    in.update_valid = true;
    in.update.channel = channel;
    in.update.target = b.next_block + 1;
    in.update.generation = b.model.ch[channel].generation;
    in.update.setup_version = b.model.ch[channel].setup_version;
    in.update.flags = kUpdAlign;
    b.tick(in);
    int guard = 0;
    while (!b.model.ch[channel].ctx.aligned && guard++ < 20000) b.tick(b.next_inputs());
    b.run(2000);
    b.issue(b.commit(channel, round == 2 ? kFieldSync | kFieldLoop : kFieldSync));
    guard = 0;
    while (b.model.ch[channel].commit_mask != 0 && guard++ < 5000) b.tick(b.next_inputs());
    b.run(2000);
  }
  if (b.model.sync_realigns == 0) {
    std::printf("FAIL: no ST_SYNC commit met an aligned channel\n");
    b.errors++;
  }
}

// Dumps faster than the queue drains: drops, channels and gap flags, a
// dropped last dump, markers behind 96 waiting dumps, and reservations at
// the limit holding applies and starts
void stop_all(Bench& b) {
  for (int channel = 0; channel < kChannels; channel++) {
    if (b.model.ch[channel].state != kStopped && !b.model.ch[channel].abort) {
      b.issue(b.simple(kAbort, channel));
    }
  }
  b.run(400);
}

void phase_queue_overflow(Bench& b) {
  b.phase = "queue overflow";
  stop_all(b);
  b.dump_ready = false;
  for (int channel = 0; channel < 40; channel++) {
    b.issue(b.fast_start(channel, b.next_block + 2));
  }
  b.run(3000);
  b.expect_eq(b.model.cycle, "dumps waiting at the limit", b.queue_dumps, kQueueDumps);

  // A stop whose last dump meets the full queue, then a start once the
  // queue drains: the new generation's first dump carries the gap
  const int last_channel = 7;
  b.issue(b.simple(kStop, last_channel));
  b.require_state(last_channel, kStopped, 20000);
  b.expect_eq(b.model.cycle, "last dump dropped", b.last_drops > 0, 1);

  // Commits on running channels while 96 dumps wait: their apply markers
  // find places, until the reservations reach 96 and applies are held
  for (int round = 0; round < 3; round++) {
    for (int channel = 0; channel < 40; channel++) {
      if (b.model.ch[channel].state == kRunning) b.issue(b.commit(channel, kFieldCarr));
    }
    b.run(1500);
  }
  b.expect_eq(b.model.cycle, "reservations at the limit", b.model.reserved, kMarkerPlaces);

  // A host start on a stopped channel is busy, an acquisition start waits
  b.issue(b.legal_start(90, b.next_block + 2));
  b.expect_eq(b.model.cycle, "host start at 96 reservations", b.model.ch[90].last_result, kBusy);
  b.start_acq(b.legal_start(91, b.next_block + 200));
  b.run(300);
  b.expect_eq(b.model.cycle, "acquisition start waits at 96 reservations", b.acq_hold.valid, 1);

  // The dump side takes entries again: the acquisition start is decided,
  // the held applies go through at later boundaries
  b.dump_ready = true;
  int guard = 0;
  while (b.acq_hold.valid && guard++ < 2000) b.tick(b.next_inputs());
  b.expect_eq(b.model.cycle, "acquisition start decided", b.model.ch[91].last_result, kAccepted);
  b.run(6000);
  b.issue(b.fast_start(last_channel, b.next_block + 2));
  b.run(6000);
  stop_all(b);
  std::printf("queue overflow: peak %d (%d dumps), drops %d (%d last), gaps %d (%d on a first "
              "dump), markers behind 96 dumps %d, applies held %d, busy starts %d, acquisition "
              "waits %d\n",
              b.queue_peak, b.dumps_peak, b.drops, b.last_drops, b.gaps, b.gaps_on_first,
              b.markers_behind_full, b.model.applies_held_reserved, b.model.starts_busy_reserved,
              b.model.acq_waits_reserved);
  if (b.drops == 0 || b.last_drops == 0 || b.gaps == 0 || b.gaps_on_first == 0 ||
      b.markers_behind_full == 0 || b.model.applies_held_reserved == 0 ||
      b.model.starts_busy_reserved == 0 || b.model.acq_waits_reserved == 0) {
    std::printf("FAIL: the queue overflow phase missed a case\n");
    b.errors++;
  }
}

// ST_SHAPE limits with the taps enabled, at their corners, each result given
// here from the limits: STEP 1 to 32, FIRST at least -48 and FIRST + 7 x STEP
// at most +48. Nothing is checked with the taps disabled, and a commit checks
// them only when it names ST_SHAPE.
void phase_shape_fields(Bench& b) {
  b.phase = "shape fields";
  stop_all(b);
  const int channel = 45;
  auto start = [&b, channel](bool enable, int first, int step, int want, const char* what) {
    if (b.model.ch[channel].state != kStopped) {
      b.issue(b.simple(kAbort, channel));
      b.wait_state(channel, kStopped, 400);
    }
    Command c = b.legal_start(channel, b.next_block + 100000);
    c.shape.enable = enable;
    c.shape.first = first;
    c.shape.step = step;
    b.issue(c);
    while (b.model.start_pending) b.tick(b.next_inputs());
    b.expect_eq(b.model.cycle, what, b.model.ch[channel].last_result, want);
  };
  start(true, -48, 1, kAccepted, "taps -48 to -41");
  start(true, -49, 1, kBadField, "FIRST below -48");
  start(true, -64, 1, kBadField, "FIRST at -64");
  start(true, -128, 1, kBadField, "FIRST at -128");
  start(true, -112, 4, kBadField, "FIRST -112, +16 in its low seven bits");
  start(true, 80, 1, kBadField, "FIRST +80, -48 in its low seven bits");
  start(true, 48, 1, kBadField, "FIRST +48, tap 7 at +55");
  start(true, 41, 1, kAccepted, "taps +41 to +48");
  start(true, -21, 6, kAccepted, "taps -21 to +21");
  start(true, -43, 13, kAccepted, "span ending at +48");
  start(true, -42, 13, kBadField, "span ending at +49");
  start(true, -48, 13, kAccepted, "STEP 13 from -48");
  start(true, -48, 14, kBadField, "STEP 14 from -48");
  start(true, -48, 32, kBadField, "STEP 32 from -48");
  start(true, -48, 33, kBadField, "STEP 33");
  start(true, 0, 0, kBadField, "STEP 0 with the taps enabled");
  start(true, -48, 0, kBadField, "STEP 0 at FIRST -48");
  start(false, 48, 32, kAccepted, "taps disabled, STEP 32 from +48");
  start(false, -64, 0, kAccepted, "taps disabled, STEP 0 from -64");
  start(false, 127, 63, kAccepted, "taps disabled, largest values");
  start(false, -128, 33, kAccepted, "taps disabled, FIRST -128");

  // Commits on the armed channel left by the last start
  auto commit = [&b, channel](int mask, bool enable, int first, int step, int want,
                              const char* what) {
    Command c = b.commit(channel, mask);
    c.shape.enable = enable;
    c.shape.first = first;
    c.shape.step = step;
    b.issue(c);
    b.run(4);
    b.expect_eq(b.model.cycle, what, b.model.ch[channel].last_result, want);
  };
  commit(kFieldShape, true, -48, 1, kAccepted, "commit, taps -48 to -41");
  commit(kFieldShape, true, 48, 1, kBadField, "commit, FIRST +48");
  commit(kFieldShape, true, -112, 4, kBadField, "commit, FIRST -112");
  commit(kFieldShape, false, -112, 4, kAccepted, "commit, FIRST -112 with the taps disabled");
  commit(kFieldShape, true, -43, 13, kAccepted, "commit, span ending at +48");
  commit(kFieldShape, true, -42, 13, kBadField, "commit, span ending at +49");
  commit(kFieldShape, true, -48, 14, kBadField, "commit, STEP 14");
  commit(kFieldShape, true, -48, 32, kBadField, "commit, STEP 32");
  commit(kFieldShape, true, 5, 0, kBadField, "commit, STEP 0 with the taps enabled");
  commit(kFieldShape, false, 5, 0, kAccepted, "commit, taps disabled");
  commit(kFieldCarr, true, 48, 0, kAccepted, "commit not naming ST_SHAPE");
  commit(kFieldCarr | kFieldShape, true, -49, 1, kBadField, "commit, FIRST -49 with the carrier");
  b.issue(b.simple(kAbort, channel));
  b.run(400);
}

// Tap sums at the queue: dumps of channels with the taps enabled meet the
// full queue, and only the admitted ones push shape entries. Commits naming
// ST_SHAPE switch the taps of running channels on and off.
void phase_shape_drop(Bench& b) {
  b.phase = "shape drop";
  stop_all(b);
  const long pops_before = b.shape_pops;
  const long admitted_before = b.shape_admitted;
  const long dropped_before = b.shape_dropped;
  b.dump_ready = false;
  for (int channel = 0; channel < 40; channel++) {
    Command c = b.fast_start(channel, b.next_block + 2);
    c.shape.enable = channel % 4 != 3;
    c.shape.first = -21;
    c.shape.step = 6;
    b.issue(c);
  }
  b.run(3000);
  for (int channel = 0; channel < 8; channel++) {
    if (b.model.ch[channel].state != kRunning) continue;
    Command c = b.commit(channel, kFieldShape);
    c.shape.enable = channel % 2 == 0;
    c.shape.first = -43;
    c.shape.step = 13;
    b.issue(c);
  }
  b.run(1500);
  b.dump_ready = true;
  b.run(6000);
  stop_all(b);
  b.run(1000);
  const long pops = b.shape_pops - pops_before;
  const long admitted = b.shape_admitted - admitted_before;
  const long dropped = b.shape_dropped - dropped_before;
  std::printf("shape drop: flagged dumps admitted %ld, dropped %ld, shape entries popped %ld\n",
              admitted, dropped, pops);
  b.expect_eq(b.model.cycle, "shape entries popped", pops, admitted);
  b.expect_eq(b.model.cycle, "shape FIFO empty", b.dut->shape_valid, 0);
  if (admitted == 0 || dropped == 0) {
    std::printf("FAIL: the shape drop phase missed a case\n");
    b.errors++;
  }
}

// Reservations at 95: an apply and a start in one cycle, the start first.
// Reservations come back from aborted armed channels, also at the slot of
// their own block.
void phase_reservation_edges(Bench& b) {
  b.phase = "reservation edges";
  stop_all(b);
  const int target = 12;
  const int filler = 13;
  b.issue(b.fast_start(target, b.next_block + 2));
  b.issue(b.fast_start(filler, b.next_block + 2));
  b.require_state(target, kRunning, 3000);
  b.require_state(filler, kRunning, 3000);
  b.run(400);
  b.dump_ready = false;
  for (int channel = 20; channel < kChannels; channel++) {
    b.issue(b.legal_start(channel, b.next_block + 100000));
    while (b.model.start_pending) b.tick(b.next_inputs());
  }
  // Applies of the filler, taken one at a time, bring the count to 95
  int guard = 0;
  while (b.model.reserved < kMarkerPlaces - 1 && guard++ < 40) {
    b.issue(b.commit(filler, kFieldCarr));
    int wait = 0;
    while (b.model.ch[filler].commit_mask != 0 && wait++ < 5000) b.tick(b.next_inputs());
  }
  int next_stopped = 0;
  for (int offset = -1; offset <= 1; offset++) {
    b.expect_eq(b.model.cycle, "reservations at 95", b.model.reserved, kMarkerPlaces - 1);
    // A pending commit, and a start decided around the read that applies it
    b.issue(b.commit(target, kFieldCarr));
    guard = 0;
    while (guard++ < 40) {
      b.run_to_block_valid();
      if (b.model.ch[target].boundary) break;
      b.tick(b.next_inputs());
    }
    const uint64_t read_cycle = b.next_block_cycle + 1 + target;
    while (b.model.cycle + kImageHold < read_cycle + offset) b.tick(b.next_inputs());
    b.issue(b.legal_start(next_stopped++, b.next_block + 100000));
    while (b.model.start_pending) b.tick(b.next_inputs());
    b.run(200);
    // Aborts of far starts give places back at their next slot
    guard = 0;
    while (b.model.reserved > kMarkerPlaces - 1 && guard++ < 10) {
      for (int channel = kChannels - 1; channel >= 20; channel--) {
        if (b.model.ch[channel].state == kArmed && !b.model.ch[channel].abort) {
          b.issue(b.simple(kAbort, channel));
          break;
        }
      }
      b.run(200);
    }
  }
  // An abort pending at the slot of the channel's own block B
  const int armed = 16;
  b.issue(b.legal_start(armed, b.next_block + 1));
  while (b.model.start_pending) b.tick(b.next_inputs());
  b.run_to_block_valid();
  const uint64_t read_cycle = b.next_block_cycle + 1 + armed;
  while (b.model.cycle < read_cycle + 2) b.tick(b.next_inputs());
  b.issue(b.simple(kAbort, armed));
  b.wait_state(armed, kStopped, 400);
  b.dump_ready = true;
  b.run(3000);
  stop_all(b);
  std::printf("reservation edges: applies at 95 %d, held at 95 by a start %d, armed aborts %d "
              "(%d at block B), peak %d\n",
              b.model.applies_at_95, b.model.applies_held_at_95, b.model.aborts_armed,
              b.model.aborts_armed_at_start, b.model.reserved_peak);
  if (b.model.applies_at_95 == 0 || b.model.applies_held_at_95 == 0 ||
      b.model.aborts_armed_at_start == 0) {
    std::printf("FAIL: the reservation edge phase missed a case\n");
    b.errors++;
  }
}

// The field rules of starts and commits at their edges, each result given
// here from the rules. 64 chips at 0x0778965B last 2,064 samples at the
// clamp's rate and one more step falls below. At the cap 774 chips last
// 2,064 samples and 773 do not.
void phase_field_rules(Bench& b) {
  b.phase = "field rules";
  stop_all(b);
  const int channel = 44;
  const uint32_t clamp_edge = 0x0778965Bu;
  const uint32_t cap_rate = 0x5A5A5A60u;
  auto start = [&b, channel](int align, bool use_data, int pilot, int data, uint32_t code_len,
                             uint32_t rate, int want, const char* what) {
    if (b.model.ch[channel].state != kStopped) {
      b.issue(b.simple(kAbort, channel));
      b.wait_state(channel, kStopped, 400);
    }
    Command c = b.legal_start(channel, b.next_block + 100000);
    c.align = align;
    c.interval_epochs = 1;
    c.sync = use_data ? kSyncUseData : 0;
    c.sec_len = pilot;
    c.sec_init = 0;
    c.sec_data_len = data;
    c.sec_data_init = 0;
    c.code_len = code_len;
    c.chip = 0;
    c.rate = rate;
    b.issue(c);
    while (b.model.start_pending) b.tick(b.next_inputs());
    b.expect_eq(b.model.cycle, what, b.model.ch[channel].last_result, want);
  };
  const uint32_t slow = 0x01000000u;
  // Secondary lengths with align secondary
  start(2, false, 20, 10, 1023, slow, kAccepted, "pilot NH20 followed, NH10 divides it");
  start(2, true, 20, 10, 1023, slow, kBadField, "data NH10 followed, NH20 does not divide it");
  start(2, false, 100, 20, 1023, slow, kAccepted, "E5a on the pilot");
  start(2, false, 100, 30, 1023, slow, kBadField, "30 does not divide 100");
  start(2, true, 5, 100, 1023, slow, kAccepted, "data 100 followed, 5 divides it");
  start(2, true, 30, 100, 1023, slow, kBadField, "data 100 followed, 30 does not divide it");
  start(2, false, 0, 10, 1023, slow, kBadField, "followed pilot length 0");
  start(2, true, 10, 0, 1023, slow, kBadField, "followed data length 0");
  start(2, true, 0, 10, 1023, slow, kAccepted, "followed data, no pilot code");
  start(2, false, 128, 128, 1023, slow, kAccepted, "equal lengths");
  start(2, false, 128, 1, 1023, slow, kAccepted, "length 1 divides");
  start(1, true, 20, 0, 1023, slow, kAccepted, "align bit leaves the lengths alone");
  start(0, true, 20, 0, 16, kRateMax, kTooFast, "align code, only the rate check");
  // Epoch bound at the clamp and at the cap
  start(1, false, 0, 0, 64, clamp_edge, kAccepted, "2,064 samples at the clamp");
  start(1, false, 0, 0, 64, clamp_edge + 1, kBadField, "below 2,064 samples at the clamp");
  start(2, false, 20, 0, 64, clamp_edge + 1, kBadField, "below 2,064 samples, secondary");
  start(0, false, 0, 0, 64, clamp_edge + 1, kAccepted, "align code has no epoch bound");
  start(1, false, 0, 0, 774, cap_rate, kAccepted, "2,064 samples at the cap");
  start(1, false, 0, 0, 773, cap_rate, kBadField, "below 2,064 samples at the cap");
  start(1, false, 0, 0, 16, 0, kAccepted, "rate 0 passes");

  // Commits against the channel's values: align code, pilot 20, data 10
  auto commit = [&b, channel](int mask, int align, bool use_data, uint32_t rate, int want,
                              const char* what) {
    Command c = b.commit(channel, mask);
    c.align = align;
    c.interval_epochs = 1;
    c.sum_shift = 0;
    c.sync = use_data ? kSyncUseData : 0;
    c.rate = rate;
    b.issue(c);
    b.expect_eq(b.model.cycle, what, b.model.ch[channel].last_result, want);
  };
  start(0, false, 20, 10, 64, clamp_edge, kAccepted, "start for the commits");
  commit(kFieldSync, 0, true, 0, kAccepted, "USE_DATA on align code");
  commit(kFieldInterval, 2, false, 0, kBadField, "align secondary on the data code");
  commit(kFieldInterval | kFieldSync, 2, false, 0, kAccepted, "align secondary on the pilot");
  commit(kFieldSync, 0, true, 0, kBadField, "USE_DATA against a pending align secondary");
  commit(kFieldRate, 0, false, clamp_edge + 1, kBadField, "rate below 2,064 samples");
  commit(kFieldRate, 0, false, clamp_edge, kAccepted, "rate at 2,064 samples");
  commit(kFieldInterval, 1, false, 0, kAccepted, "align bit at the channel's rate");
  commit(kFieldOneBit | kFieldCarr, 3, true, 0, kAccepted, "input mode names no rule field");
  commit(kFieldInterval, 0, false, 0, kAccepted, "back to align code");
  commit(kFieldRate, 0, false, clamp_edge + 1, kAccepted, "align code takes the faster rate");
  commit(kFieldInterval, 1, false, 0, kBadField, "align bit at the channel's faster rate");
  commit(kFieldInterval | kFieldRate, 1, false, clamp_edge, kAccepted, "both named together");
  start(0, false, 0, 10, 64, clamp_edge, kAccepted, "start with no pilot code");
  commit(kFieldInterval, 2, true, 0, kBadField, "USE_DATA in the image but not named");
  commit(kFieldInterval | kFieldSync, 2, true, 0, kAccepted, "USE_DATA named with it");
  b.issue(b.simple(kAbort, channel));
  b.run(400);
}

// Random commands, updates and read-backs over a few channels
void phase_random(Bench& b, int cycles) {
  b.phase = "random";
  b.jitter = true;
  const int pool[] = {0, 1, 2, 3, 46, 47, 48, 93, 94, 95};
  // A host command shows its fields four cycles before its valid
  Command host_next;
  int host_held = 0;
  for (int i = 0; i < cycles; i++) {
    Inputs in = b.next_inputs();
    const int channel = pool[b.rng() % 10];
    const unsigned pick = b.rng() % 100;
    Command host;
    if (host_held > 0) {
      in.cmd = host_next;
      in.cmd.valid = host_held == 1;
      host_held--;
    } else if (b.model.start_pending) {
      // The host sends nothing while a start waits for its image
    } else if (pick < 3) {
      host = b.legal_start(channel, b.next_block + (b.rng() % 3));
      if (b.rng() % 8 == 0) host.rate = 0;
      if (b.rng() % 8 == 0) host.rate = kRateMax;
      if (b.rng() % 8 == 0) host.sync ^= kSyncUseData;
      if (b.rng() % 8 == 0) host.sec_data_len = b.rng() % 21;
      host.shape = b.random_shape();
    } else if (pick < 6) {
      host = b.commit(channel, 1 + b.rng() % kFieldAll);
      if (b.rng() % 8 == 0) host.rate = kRateMax;
      host.shape = b.random_shape();
    } else if (pick < 7) {
      host = b.simple(kStop, channel);
    } else if (pick < 8 && b.rng() % 3 == 0) {
      host = b.simple(kAbort, channel);
    } else if (pick < 12 && !b.acq_hold.valid) {
      // This cycle loads the image, the command is held from the next
      in.acq_image = b.legal_start(channel, b.next_block + (b.rng() % 3));
      if (b.rng() % 6 == 0) in.acq_image.op = b.rng() % 4;
      if (b.rng() % 6 == 0) in.acq_image.code_len = 15;
      if (b.rng() % 6 == 0) in.acq_image.rate = kRateMax;
      if (in.acq_image.op == kCommit) in.acq_image.mask = 1 + b.rng() % kFieldAll;
      in.acq_image.shape = b.random_shape();
      in.acq_load = true;
    } else if (pick < 14) {
      const Channel& k = b.model.ch[channel];
      in.update_valid = true;
      in.update.channel = channel;
      in.update.target = b.next_block + (b.rng() % 4) - 2;
      in.update.generation = b.rng() % 4 == 0 ? b.rng() % 4 : k.generation;
      in.update.setup_version = b.rng() % 4 == 0 ? !k.setup_version : k.setup_version;
      in.update.flags = b.rng() % 32;
      in.update.freq = b.rng();
      in.update.rate = b.rng() % kRateMax;
      in.update.cycle_step = int16_t(b.rng());
      in.update.phase_step = b.rng();
      in.update.cn0 = b.rng();
      in.update.status_flags = b.rng();
      in.update.residual_phase = b.rng();
      in.update.residual_rate = b.rng();
    }
    if (host.valid) {
      in.cmd = host;
      in.cmd.valid = false;
      host_next = host;
      host_held = kImageHold;
    }
    b.tick(in);
    if (in.acq_load) b.acq_hold = in.acq_image;
    if (host_held == 0 && b.rng() % 2000 == 0) {
      b.paused_readbacks({pool[b.rng() % 10], pool[b.rng() % 10]});
    }
  }
  b.jitter = false;
}

// Acquisition starts against host commands and busy banks
void phase_acq(Bench& b) {
  b.phase = "acquisition commands";
  for (int k = 0; k < 48; k++) {
    const int channel = 50 + k % 6;
    if (b.model.ch[channel].state != kStopped) {
      b.issue(b.simple(kAbort, channel));
      b.wait_state(channel, kStopped, 400);
    }
    b.run_to_block_valid();
    b.tick(b.next_inputs());
    // Place the request anywhere in the sweep, where the banks are busy
    b.run((k * 11) % 150);
    b.start_acq(b.legal_start(channel, b.next_block + (k % 4 == 3 ? 0 : 1 + k % 3)));
    switch (k % 4) {
      case 0: b.issue(b.legal_start(channel, b.next_block + 2)); break;
      case 1: b.issue(b.commit(56 + k % 4, kFieldCarr | kFieldLoop)); break;
      case 2: b.issue(b.simple(kAbort, 60)); break;
      default: b.tick(b.next_inputs()); break;
    }
    int guard = 0;
    while (b.acq_hold.valid && guard++ < 400) b.tick(b.next_inputs());
    if (b.acq_hold.valid) b.fail(b.model.cycle, "acquisition command never decided", 0, 1);
    b.run(30);
  }
  // Refusals: a bad field, a stop of a stopped channel, a channel past 95
  const int ops[][2] = {{kStart, 57}, {kStop, 58}, {kStart, 100}, {kAbort, 59}};
  for (const auto& op : ops) {
    Command acq = b.legal_start(op[1] % 128, b.next_block + 3);
    acq.op = op[0];
    if (op[1] == 57) acq.offset_early = 0;
    b.start_acq(acq);
    int guard = 0;
    while (b.acq_hold.valid && guard++ < 400) b.tick(b.next_inputs());
  }
  for (int channel = 50; channel < 56; channel++) {
    if (b.model.ch[channel].state != kStopped) b.issue(b.simple(kAbort, channel));
  }
  b.run(400);

  // Acquisition commits loaded just ahead of a host commit on the same
  // channel, timed against the slot of channel 48 on the same bank, so that
  // some are held back into the host's cycle and then wait for its write
  for (const int channel : {48, 50}) {
    b.issue(b.legal_start(channel, b.next_block + 2));
    int guard = 0;
    while (b.model.start_pending && guard++ < 400) b.tick(b.next_inputs());
  }
  b.run(600);
  const int waits_before = b.model.acq_waits_written;
  for (int round = 0; round < 16; round++) {
    const int lead = 42 + round % 8;
    int guard = 0;
    while (!(b.model.sweep_active && b.model.sweep_channel == lead) && guard++ < 4000) {
      b.tick(b.next_inputs());
    }
    const Command acq = b.commit(50, kFieldInterval | kFieldRate);
    const Command host = b.commit(50, kFieldRate);
    // The image fields carry the acquisition's image in its load cycle
    for (int cycle = 0; cycle <= kImageHold; cycle++) {
      Inputs in = b.next_inputs();
      in.cmd = host;
      in.cmd.valid = cycle == kImageHold;
      in.acq_load = cycle == 0;
      in.acq_image = acq;
      b.tick(in);
      if (cycle == 0) b.acq_hold = acq;
    }
    guard = 0;
    while (b.acq_hold.valid && guard++ < 400) b.tick(b.next_inputs());
    if (b.acq_hold.valid) b.fail(b.model.cycle, "acquisition command never decided", 0, 1);
  }
  std::printf("acquisition waits after a host commit: %d\n",
              b.model.acq_waits_written - waits_before);
  if (b.model.acq_waits_written == waits_before) {
    std::printf("FAIL: no acquisition command waited after a host commit\n");
    b.errors++;
  }
  for (const int channel : {48, 50}) b.issue(b.simple(kAbort, channel));
  b.run(400);
}

// Status of merged updates, as measurement and the host port see it
void phase_status(Bench& b) {
  b.phase = "loop status";
  const int channel = 12;
  b.strobe_every = 1;
  b.loop_focus = channel;
  for (int round = 0; round < 3; round++) {
    if (b.model.ch[channel].state != kStopped) {
      b.issue(b.simple(kAbort, channel));
      b.wait_state(channel, kStopped, 400);
    }
    b.issue(b.fast_start(channel, b.next_block + 1));
    b.require_state(channel, kRunning, 3000);
    for (int offset = -3; offset <= 3; offset++) {
      b.run_to_block_valid();
      const uint64_t read_cycle = b.next_block_cycle + 1 + channel;
      while (b.model.cycle < read_cycle + offset) b.tick(b.next_inputs());
      Inputs in = b.next_inputs();
      in.update_valid = true;
      in.update.channel = channel;
      in.update.target = b.next_block + (offset == 3 ? 1 : 0);
      in.update.generation = b.model.ch[channel].generation;
      in.update.setup_version = b.model.ch[channel].setup_version;
      in.update.flags = kUpdStatus | (offset & 1 ? kUpdCarr : 0);
      in.update.freq = b.rng();
      in.update.cn0 = b.rng();
      in.update.status_flags = b.rng();
      in.update.residual_phase = b.rng();
      in.update.residual_rate = b.rng();
      b.tick(in);
      b.run(400);
    }
  }
  b.loop_focus = -1;
  b.strobe_every = 0;
  b.run(400);
}

void phase_readback_in_sweep(Bench& b) {
  b.phase = "read-back during sweeps";
  // Every channel armed for a far block keeps both banks busy in the sweep
  for (int channel = 0; channel < kChannels; channel++) {
    if (b.model.ch[channel].state != kStopped) {
      b.issue(b.simple(kAbort, channel));
      b.wait_state(channel, kStopped, 400);
    }
  }
  for (int channel = 0; channel < kChannels; channel++) {
    b.issue(b.legal_start(channel, b.next_block + 100000));
    while (b.model.start_pending) b.tick(b.next_inputs());
  }
  for (int k = 0; k < 40; k++) {
    b.run_to_block_valid();
    b.run(1 + (k * 13) % 158);
    const int channel = (k * 29) % kChannels;
    if (!b.model.ch[channel].ram_known) continue;
    b.readback(channel);
  }
  for (int channel = 0; channel < kChannels; channel++) b.issue(b.simple(kAbort, channel));
  b.run(400);
}

void phase_reset_mid_sweep(Bench& b) {
  b.phase = "reset in mid-sweep";
  b.run_to_block_valid();
  b.run(50);
  b.reset_cycles(2);
  b.issue(b.legal_start(0, 3));
  b.run(20);
  b.next_block = 1;
  b.run(2000);
  b.paused_readbacks({0});
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  int random_cycles = 200000;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) seed = std::strtoull(argv[++i], 0, 0);
    if (!std::strcmp(argv[i], "--cycles") && i + 1 < argc) random_cycles = std::atoi(argv[++i]);
  }
  Bench b(seed, argc, argv);
  b.reset_cycles(4);
  phase_reset_first_cycle(b);
  b.run(400);
  phase_refusals(b);
  phase_start_window(b);
  phase_start_busy_bank(b);
  phase_commit_vs_apply(b);
  phase_stop_abort(b);
  phase_updates(b);
  phase_sync_commit(b);
  phase_queue_overflow(b);
  phase_reservation_edges(b);
  phase_field_rules(b);
  phase_shape_fields(b);
  phase_shape_drop(b);
  phase_readback_in_sweep(b);
  phase_acq(b);
  phase_status(b);
  b.strobe_every = 3;
  phase_random(b, random_cycles);
  b.strobe_every = 0;
  b.paused_readbacks({0, 1, 2, 3, 46, 47, 48, 93, 94, 95});
  phase_reset_mid_sweep(b);
  b.paused = true;
  b.run(200);
  b.compare_dumps();
  b.expect_eq(b.model.cycle, "shape entries left waiting", b.shape_due.size(), 0);

  std::printf("cycles %llu, bank writes %llu, applies %d, arms %d, read-backs %d, missed %d, "
              "sync realigns %d, stale alignments dropped %d\n",
              (unsigned long long)b.model.cycle, (unsigned long long)b.bank_writes, b.applies,
              b.arms_seen, b.readbacks, b.missed_count, b.model.sync_realigns,
              b.model.stale_aligns);
  std::printf("results:");
  for (auto& r : b.results) std::printf(" %d:%d", r.first, r.second);
  std::printf("\nacquisition results:");
  for (auto& r : b.acq_results) std::printf(" %d:%d", r.first, r.second);
  std::printf("\ndumps %zu, apply markers %d, measurement records %ld (%ld with status, %ld with "
              "residual cycles), known status reads %d\n",
              b.seen_dumps.size(), b.apply_markers, b.meas_records, b.meas_with_status,
              b.meas_carried, b.loop_reads_known);
  std::printf("flagged dumps admitted %ld, dropped %ld, shape entries popped %ld\n",
              b.shape_admitted, b.shape_dropped, b.shape_pops);
  if (b.apply_markers == 0 || b.meas_with_status == 0 || b.meas_carried == 0 || b.loop_reads_known == 0 ||
      b.acq_decided == 0 || b.results[kTooFast] == 0) {
    std::printf("FAIL: a new feature was never exercised\n");
    b.errors++;
  }
  if (b.errors) {
    std::printf("FAIL: %d mismatches\n", b.errors);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
