// The loop unit's model behind the dump chain of csl::Model
#include "csl_model.h"

#if __has_include("csl_loop_model.h")
#include "csl_loop_model.h"

namespace csl {

namespace {

class LoopLink : public LoopUnit {
 public:
  void reset() override { loop_.reset(); }

  LoopOutput process(const QueueEntry &entry, const SyncResult &sync, bool &post,
                     PostedUpdate &update) override {
    DumpEntry dump;
    dump.start_marker = entry.start_marker;
    dump.apply_marker = entry.apply_marker;
    dump.channel = uint8_t(entry.channel);
    dump.generation = entry.generation;
    dump.setup_version = entry.setup_version;
    dump.last = entry.last;
    dump.first = entry.first;
    dump.saturated = entry.saturated;
    dump.freq_committed = entry.freq_committed;
    dump.gap = entry.gap;
    dump.boundary = entry.boundary;
    for (int c = 0; c < kCorrelators; ++c) {
      dump.sums[size_t(c)].i = entry.sums[c][0];
      dump.sums[size_t(c)].q = entry.sums[c][1];
    }
    dump.start_phase = entry.start_phase;
    dump.carr_freq = entry.carr_freq;
    dump.code_rate = entry.code_rate;
    dump.interval_epochs = entry.interval_epochs;
    dump.one_bit = entry.one_bit;
    if (entry.marker()) {
      Marker marker;
      marker.mask = entry.mask;
      marker.sync_cfg = entry.sync_cfg;
      marker.loop_cfg = entry.loop_cfg;
      encode_marker(dump, marker);
    }

    SyncInfo info;
    info.bit_sync = sync.bit_sync;
    info.sec_sync = sync.sec_sync;
    info.sync_fail = sync.sync_fail;
    info.sync_event = sync.sync_event;
    info.align.valid = sync.align.valid;
    info.align.sec_valid = sync.align.sec_valid;
    info.align.sec_index = sync.align.sec_index;

    const LoopResult result = loop_.process(dump, info);
    LoopOutput out;
    out.phase_err = result.phase_err;
    out.code_err = result.code_err;
    out.cn0 = result.cn0;
    out.flags = result.flags;
    post = result.has_update;
    if (post) {
      const LoopUpdate &posted = result.update;
      update.carr_freq_valid = posted.carr_freq_valid;
      update.code_rate_valid = posted.code_rate_valid;
      update.cycle_step_valid = posted.cycle_step_valid;
      update.status_valid = posted.status_valid;
      update.carr_freq = posted.carr_freq;
      update.code_rate = posted.code_rate;
      update.cycle_step = posted.cycle_step;
      update.phase_step = posted.phase_step;
      update.status.cn0 = posted.status.cn0;
      update.status.flags = posted.status.flags;
      update.status.residual_phase = posted.status.residual_phase;
      update.status.residual_rate = posted.status.residual_rate;
      const uint16_t events = loopflag::kLockLoss | loopflag::kPhaseJump | loopflag::kHalfCycle;
      out.event = posted.status_valid && (posted.status.flags & events) != 0;
    }
    return out;
  }

 private:
  LoopModel loop_;
};

}  // namespace

std::unique_ptr<LoopUnit> loop_model_unit() { return std::make_unique<LoopLink>(); }

}  // namespace csl

#else

namespace csl {

std::unique_ptr<LoopUnit> loop_model_unit() { return nullptr; }

}  // namespace csl

#endif
