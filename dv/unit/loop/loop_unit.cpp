// Port packing and the simulated csl_loop
#include "loop_unit.h"

#include <cstdio>
#include <random>

#ifndef CSL_LOOP_TB_MODEL_ONLY
#include "csl_coverage.h"
#include "Vcsl_loop.h"
#include "Vcsl_loop___024root.h"
#include "verilated.h"
#endif

namespace loopbench {

void Bits::set(int lsb, int count, uint64_t value) {
  for (int b = 0; b < count; ++b) {
    const int bit = lsb + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1) {
      words[size_t(bit / 32)] |= mask;
    } else {
      words[size_t(bit / 32)] &= ~mask;
    }
  }
}

uint64_t Bits::get(int lsb, int count) const {
  uint64_t value = 0;
  for (int b = 0; b < count; ++b) {
    const int bit = lsb + b;
    value |= uint64_t((words[size_t(bit / 32)] >> (bit % 32)) & 1) << b;
  }
  return value;
}

// csl_dump_t from one_bit up; the dump side's fields below it stay 0
Bits pack_dump(const csl::DumpEntry &e, bool gap) {
  Bits b(kDumpBits);
  b.set(kDumpLow + 0, 1, e.one_bit);
  b.set(kDumpLow + 1, 5, e.interval_epochs);
  b.set(kDumpLow + 6, 32, e.code_rate);
  b.set(kDumpLow + 38, 32, e.carr_freq);
  b.set(kDumpLow + 70, 32, e.start_phase);
  for (int c = 0; c < csl::kLoopCorrelators; ++c) {
    b.set(kDumpLow + 102 + 48 * c, 24, uint32_t(e.sums[size_t(c)].q));
    b.set(kDumpLow + 102 + 48 * c + 24, 24, uint32_t(e.sums[size_t(c)].i));
  }
  b.set(kDumpLow + 390, 64, e.boundary);
  b.set(kDumpLow + 454, 1, 0);
  b.set(kDumpLow + 455, 1, gap);
  b.set(kDumpLow + 456, 1, e.freq_committed);
  b.set(kDumpLow + 457, 1, e.saturated);
  b.set(kDumpLow + 458, 1, e.first);
  b.set(kDumpLow + 459, 1, e.last);
  b.set(kDumpLow + 460, 1, e.setup_version);
  b.set(kDumpLow + 461, 2, e.generation);
  b.set(kDumpLow + 463, 7, e.channel);
  b.set(kDumpLow + 470, 1, e.apply_marker);
  b.set(kDumpLow + 471, 1, e.start_marker);
  return b;
}

csl::DumpEntry unpack_dump(const Bits &b) {
  auto sext24 = [](uint64_t v) { return int32_t(uint32_t(v << 8)) >> 8; };
  csl::DumpEntry e;
  e.one_bit = b.get(kDumpLow + 0, 1);
  e.interval_epochs = uint8_t(b.get(kDumpLow + 1, 5));
  e.code_rate = uint32_t(b.get(kDumpLow + 6, 32));
  e.carr_freq = uint32_t(b.get(kDumpLow + 38, 32));
  e.start_phase = uint32_t(b.get(kDumpLow + 70, 32));
  for (int c = 0; c < csl::kLoopCorrelators; ++c) {
    e.sums[size_t(c)].q = sext24(b.get(kDumpLow + 102 + 48 * c, 24));
    e.sums[size_t(c)].i = sext24(b.get(kDumpLow + 102 + 48 * c + 24, 24));
  }
  e.boundary = b.get(kDumpLow + 390, 64);
  e.freq_committed = b.get(kDumpLow + 456, 1);
  e.saturated = b.get(kDumpLow + 457, 1);
  e.first = b.get(kDumpLow + 458, 1);
  e.last = b.get(kDumpLow + 459, 1);
  e.setup_version = b.get(kDumpLow + 460, 1);
  e.generation = uint8_t(b.get(kDumpLow + 461, 2));
  e.channel = uint8_t(b.get(kDumpLow + 463, 7));
  e.apply_marker = b.get(kDumpLow + 470, 1);
  e.start_marker = b.get(kDumpLow + 471, 1);
  return e;
}

uint32_t pack_sync(const csl::SyncInfo &s) {
  return uint32_t(s.align.sec_index & 0x7F) | (uint32_t(s.align.sec_valid) << 7) |
         (uint32_t(s.align.valid) << 8) | (uint32_t(s.sync_event) << 9) |
         (uint32_t(s.sync_fail) << 10) | (uint32_t(s.sec_sync) << 11) | (uint32_t(s.bit_sync) << 12);
}

csl::LoopUpdate unpack_update(const Bits &b) {
  csl::LoopUpdate u;
  u.status.residual_rate = uint32_t(b.get(0, 32));
  u.status.residual_phase = uint32_t(b.get(32, 32));
  u.status.flags = uint16_t(b.get(64, 16));
  u.status.cn0 = uint16_t(b.get(80, 16));
  u.phase_step = uint32_t(b.get(96, 32));
  u.cycle_step = int16_t(uint16_t(b.get(128, 16)));
  u.code_rate = uint32_t(b.get(144, 32));
  u.carr_freq = uint32_t(b.get(176, 32));
  u.status_valid = b.get(208, 1);
  u.cycle_step_valid = b.get(209, 1);
  u.code_rate_valid = b.get(210, 1);
  u.carr_freq_valid = b.get(211, 1);
  u.setup_version = b.get(212, 1);
  u.generation = uint8_t(b.get(213, 2));
  u.target_block = b.get(215, 60);
  return u;
}

uint64_t pack_result(const csl::LoopResult &r) {
  return (uint64_t(r.phase_err) << 48) | (uint64_t(r.code_err) << 32) | (uint64_t(r.cn0) << 16) |
         uint64_t(r.flags);
}

namespace {

// The model standing in for the design, for runs of the harness alone
class ModelUnit : public LoopUnit {
 public:
  Outcome run(int64_t, const std::vector<csl::DumpEntry> &entries,
              const std::vector<csl::SyncInfo> &syncs, const std::vector<uint8_t> &gaps,
              int) override {
    Outcome out;
    for (size_t n = 0; n < entries.size(); ++n) {
      csl::DumpEntry entry = entries[n];
      set_model_gap(entry, gaps[n] != 0, 0);
      const csl::LoopResult r = model_.process(entry, syncs[n]);
      out.dumps.push_back(entries[n]);
      out.dump_words.push_back(pack_dump(entries[n], gaps[n] != 0).words);
      out.results.push_back(pack_result(r));
      out.win_counts.push_back(model_.state(entries[n].channel).win_count);
      if (r.has_update) {
        out.updates.push_back(Posted{entries[n].channel, r.update});
        if (r.update.status.flags &
            (csl::loopflag::kLockLoss | csl::loopflag::kPhaseJump | csl::loopflag::kHalfCycle)) {
          ++out.events;
        }
      }
    }
    return out;
  }
  bool window(bool, uint16_t, uint32_t, bool &error, uint32_t &rdata) override {
    error = true;
    rdata = 0;
    return true;
  }
  bool assertion_failed() const override { return false; }
  std::string name() const override { return "model"; }

 private:
  csl::LoopModel model_;
};

#ifndef CSL_LOOP_TB_MODEL_ONLY

template <std::size_t N>
void to_wide(VlWide<N> &wide, const Bits &bits) {
  for (std::size_t w = 0; w < N; ++w) wide[w] = w < bits.words.size() ? bits.words[w] : 0;
}

template <std::size_t N>
Bits from_wide(const VlWide<N> &wide, int width) {
  Bits bits(width);
  for (std::size_t w = 0; w < bits.words.size(); ++w) bits.words[w] = wide[w];
  return bits;
}

class RtlUnit : public LoopUnit {
 public:
  RtlUnit(int argc, char **argv) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    dut_ = std::make_unique<Vcsl_loop>(context_.get());
    Vcsl_loop &d = *dut_;
    d.rst_n = 0;
    d.sync_loop_valid = 0;
    d.host_loop_ready = 1;
    d.front_loop_block_valid = 0;
    d.front_loop_block_index = 0;
    d.host_loop_win_valid = 0;
    d.host_loop_win_req = 0;
    for (int n = 0; n < 8; ++n) tick();
    d.rst_n = 1;
    tick();
  }
  ~RtlUnit() override {
    dut_->final();
    csl_coverage_write(context_.get());
  }

  Outcome run(int64_t block, const std::vector<csl::DumpEntry> &entries,
              const std::vector<csl::SyncInfo> &syncs, const std::vector<uint8_t> &gaps,
              int block_cycles) override {
    Vcsl_loop &d = *dut_;
    Outcome out;
    const uint64_t start = cycle_;
    int64_t next_pulse = block;
    uint64_t pulse_cycle = cycle_;
    size_t fed = 0;
    // Enough for every entry at the budget of 213 cycles, and then some
    const uint64_t limit = 400 * (entries.size() + 1) + 2000;

    while (out.dumps.size() < entries.size()) {
      if (cycle_ - start > limit) {
        out.timed_out = true;
        break;
      }
      d.front_loop_block_valid = 0;
      if (cycle_ == pulse_cycle && (next_pulse == block || block_cycles > 0)) {
        d.front_loop_block_valid = 1;
        d.front_loop_block_index = uint64_t(next_pulse);
        ++next_pulse;
        pulse_cycle = block_cycles > 0 ? cycle_ + uint64_t(block_cycles) : 0;
      }
      d.sync_loop_valid = fed < entries.size();
      if (fed < entries.size()) {
        to_wide(d.sync_loop_dump, pack_dump(entries[fed], gaps[fed] != 0));
        d.sync_loop_info = pack_sync(syncs[fed]);
      }
      d.host_loop_ready = ready_share_ >= 1.0 || random_() < ready_share_ * 4294967296.0;
      d.eval();
      const bool take = d.sync_loop_valid && d.loop_sync_ready;

      // Outputs seen in this cycle
      if (d.loop_host_valid && d.host_loop_ready) {
        const Bits record = from_wide(d.loop_host_dump, kDumpBits);
        out.dumps.push_back(unpack_dump(record));
        out.dump_words.push_back(record.words);
        out.results.push_back(d.loop_host_res);
        // The lock detector holds the state of the last dump it ran until the next one
        out.win_counts.push_back(d.rootp->csl_loop__DOT__u_loop_chk__DOT__lock_win_count);
      }
      if (d.loop_track_update_valid) {
        out.updates.push_back(Posted{int(d.loop_track_update_channel),
                                     unpack_update(from_wide(d.loop_track_update, kUpdateBits))});
      }
      if (d.loop_host_late) ++out.late;
      if (d.loop_host_event) ++out.events;
      tick();
      if (take) ++fed;
    }

    // Updates may follow the last record by a few cycles
    for (int n = 0; n < 64; ++n) {
      d.sync_loop_valid = 0;
      d.front_loop_block_valid = 0;
      d.host_loop_ready = 1;
      d.eval();
      if (d.loop_track_update_valid) {
        out.updates.push_back(Posted{int(d.loop_track_update_channel),
                                     unpack_update(from_wide(d.loop_track_update, kUpdateBits))});
      }
      if (d.loop_host_late) ++out.late;
      if (d.loop_host_event) ++out.events;
      tick();
    }
    d.sync_loop_valid = 0;
    out.cycles = cycle_ - start;
    return out;
  }

  bool window(bool write, uint16_t addr, uint32_t data, bool &error, uint32_t &rdata) override {
    Vcsl_loop &d = *dut_;
    d.host_loop_win_valid = 1;
    d.host_loop_win_req = (uint64_t(write) << 42) | (uint64_t(addr & 0x3FF) << 32) | data;
    for (int n = 0; n < 64; ++n) {
      d.eval();
      if (d.loop_host_win_done) {
        error = (d.loop_host_win_rsp >> 32) & 1;
        rdata = uint32_t(d.loop_host_win_rsp);
        tick();
        d.host_loop_win_valid = 0;
        tick();
        return true;
      }
      tick();
      d.host_loop_win_valid = 0;
    }
    return false;
  }

  bool assertion_failed() const override { return context_->gotError(); }
  std::string name() const override { return "csl_loop"; }
  void host_ready(double share) override { ready_share_ = share; }

 private:
  void tick() {
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    ++cycle_;
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vcsl_loop> dut_;
  uint64_t cycle_ = 0;
  double ready_share_ = 1.0;
  std::mt19937 random_{29};
};

#endif

}  // namespace

std::unique_ptr<LoopUnit> make_model_unit() { return std::make_unique<ModelUnit>(); }

std::unique_ptr<LoopUnit> make_rtl_unit(int argc, char **argv) {
#ifdef CSL_LOOP_TB_MODEL_ONLY
  (void)argc;
  (void)argv;
  return make_model_unit();
#else
  return std::make_unique<RtlUnit>(argc, argv);
#endif
}

}  // namespace loopbench
