// Acquisition at the top level: jobs, results, handover and the paths it shares
#include <algorithm>

#include "csl_test_acq_job.h"

namespace csl_tb {
namespace {

using csl::AcqJob;
using csl::AcqResult;
namespace acq = csl::acq;

constexpr uint32_t kFastRate = 0x60000000;
constexpr uint32_t kStatusResultsShift = 12;

std::vector<std::pair<uint16_t, uint32_t>> job_writes(const AcqJob &job) {
  std::vector<std::pair<uint16_t, uint32_t>> writes;
  writes.push_back({acq::kGenCtrl, (job.pilot_mem ? 1u : 0) | (job.data_mem ? 2u : 0) | (job.mux ? 4u : 0) |
                                       (job.boc ? 16u : 0)});
  writes.push_back({acq::kMemBase, job.mem_base_pilot | (job.mem_base_data << 16)});
  for (int g = 0; g < 2; ++g) {
    const csl::AcqLfsr &lfsr = job.lfsr[g];
    const uint16_t base = static_cast<uint16_t>(acq::kLfsrTaps + acq::kLfsrStride * g);
    writes.push_back({base, lfsr.taps});
    writes.push_back({static_cast<uint16_t>(base + 4), lfsr.init});
    writes.push_back({static_cast<uint16_t>(base + 8), lfsr.mask_pilot});
    writes.push_back({static_cast<uint16_t>(base + 12), lfsr.mask_data});
    writes.push_back({static_cast<uint16_t>(base + 16), lfsr.stages | (lfsr.galois ? 1u << 8 : 0) |
                                                            (lfsr.epoch_reset ? 1u << 9 : 0) |
                                                            (lfsr.short_len << 12)});
  }
  writes.push_back({acq::kCodeLen, job.code_len});
  writes.push_back({acq::kRate, job.rate});
  writes.push_back({acq::kFreq, job.freq});
  writes.push_back({acq::kFreqStep, job.freq_step});
  writes.push_back({acq::kSearch, job.bins | (job.coherent << 8) | (job.noncoherent << 16) | (job.shift << 24)});
  writes.push_back({acq::kSnap, job.thresh | (job.new_snapshot ? 1u << 16 : 0)});
  writes.push_back({acq::kDetect, job.detect_threshold | (job.separation_hypotheses << 16) |
                                      (job.separation_bins << 20)});
  writes.push_back({acq::kHandover, job.channel | (job.handover ? 1u << 8 : 0) | (job.period << 16)});
  writes.push_back({acq::kHoFreq, job.ho_freq});
  writes.push_back({acq::kHoFreqStep, job.ho_freq_step});
  return writes;
}

// Hypothesis of a component at sample s0, in half chips
double true_hypothesis(const Component &signal, uint64_t s0) {
  return 2.0 * static_cast<double>(signal.position(s0)) / 4294967296.0;
}

class AcqBench {
 public:
  explicit AcqBench(Harness &h) : h_(h) {}

  csl::AcqModel &model() { return h_.acq_window.model; }

  // Conditioned samples from the model
  void start(const SampleSource &source) {
    h_.model.on_conditioned = [this](uint64_t n, int32_t i, int32_t q, bool blank) {
      if (n >= conditioned_.size()) conditioned_.resize(n + 1);
      conditioned_[n] = csl::AcqSample{i, q, blank};
    };
    h_.source = source;
    bring_up(h_);
  }

  csl::AcqSample sample(uint64_t n) const {
    if (n >= conditioned_.size()) {
      h_.fail("the search needs input sample %llu, which has not arrived", static_cast<unsigned long long>(n));
      throw TestAbort{"acquisition input"};
    }
    return conditioned_[n];
  }

  void stage(const AcqJob &job) {
    for (const auto &[offset, value] : job_writes(job)) h_.write(window(offset), value);
  }

  int push() {
    h_.write(window(acq::kCmd), 1);
    return static_cast<int>(h_.read(window(acq::kCmd)) & 3);
  }

  uint32_t raw(uint16_t addr) {
    auto txn = std::make_shared<AxilTxn>();
    txn->addr = addr;
    txn->check_model = false;
    h_.access(txn);
    return txn->rdata;
  }

  uint32_t status() { return raw(window(acq::kStatus)); }
  uint32_t results_waiting() { return (status() >> kStatusResultsShift) & 7; }

  void wait_results(uint32_t count, uint64_t limit, const char *what) {
    const uint64_t end = h_.cycle() + limit;
    while (results_waiting() < count) {
      if (h_.cycle() > end) {
        h_.fail("%s: %u results not posted within %llu cycles", what, count, static_cast<unsigned long long>(limit));
        throw TestAbort{"acquisition result"};
      }
      h_.run(500);
    }
  }

  // ACQ_DONE, then clear it
  void wait_done(uint64_t limit, const char *what) {
    const uint64_t end = h_.cycle() + limit;
    while (!(raw(reg::IRQ_STATUS) & IRQ_ACQ_DONE)) {
      if (h_.cycle() > end) {
        h_.fail("%s: no ACQ_DONE within %llu cycles", what, static_cast<unsigned long long>(limit));
        throw TestAbort{"acquisition result"};
      }
      h_.run(500);
    }
    h_.model.acq_done(h_.position_at(h_.cycle()));
    h_.write(reg::IRQ_STATUS, IRQ_ACQ_DONE);
  }

  void wait_idle(uint64_t limit, const char *what) {
    const uint64_t end = h_.cycle() + limit;
    while (status() & ((1u << 8) | (1u << 10))) {
      if (h_.cycle() > end) {
        h_.fail("%s: the engine stayed busy or aborting for %llu cycles", what,
                static_cast<unsigned long long>(limit));
        throw TestAbort{"acquisition idle"};
      }
      h_.run(100);
    }
  }

  // Expected result of a job whose result is at the head of the design's
  // queue: the snapshot start comes from the design, the rest from the model
  AcqResult expect(const AcqJob &job) {
    uint64_t s0 = 0;
    if (job.new_snapshot) {
      s0 = raw(window(acq::kResSnapLo)) | (static_cast<uint64_t>(raw(window(acq::kResSnapHi))) << 32);
    }
    return search(job, s0);
  }

  AcqResult search(const AcqJob &job, uint64_t s0) {
    auto samples = [this](uint64_t n) { return sample(n); };
    auto memory = [this](uint32_t word) { return code_words[word % reg::CODE_MEM_WORDS]; };
    return model().search(job, s0, samples, memory);
  }

  // The handover of a detected job: the model's start for the block index
  // that reproduces the design's start block, put into the top-level model
  void handover(const AcqJob &job, AcqResult &result) {
    if (!job.handover || !result.detected || result.job_status != acq::kJobSearched) return;
    const uint64_t block = raw(window(acq::kResHoBlockLo)) |
                           (static_cast<uint64_t>(raw(window(acq::kResHoBlockHi))) << 32);
    csl::AcqStart start;
    bool found = false;
    bool in_range = false;
    const uint64_t now = h_.current_block();
    for (uint64_t back = 0; back <= std::min<uint64_t>(now, 2000) && !found; ++back) {
      in_range = model().handover_start(job, result, now - back, start);
      found = in_range && start.block == block;
    }
    if (!found) {
      in_range = model().handover_start(job, result, now, start);
      if (in_range || block != 0) {
        h_.fail("handover: the design's start block %llu is not the model's for any block index up to %llu",
                static_cast<unsigned long long>(block), static_cast<unsigned long long>(now));
      }
      if (!in_range) {
        result.handover = acq::kHandoverRange;
        return;
      }
    }

    const csl::Result outcome =
        h_.model.acq_start(static_cast<int>(job.channel), handover_setup(start), start.block, start.carr_phase,
                           start.carr_freq, start.code_rate, start.code_chip, start.code_frac,
                           h_.position_at(h_.cycle()));
    switch (outcome) {
      case csl::Result::Accepted: result.handover = acq::kHandoverAccepted; break;
      case csl::Result::Busy: result.handover = acq::kHandoverBusy; break;
      case csl::Result::Late: result.handover = acq::kHandoverLate; break;
      default: result.handover = acq::kHandoverRefused; break;
    }
    result.posted = true;
    result.start = start;
  }

  // Tracking setup of a handover start: the job's code and the template
  static csl::Setup handover_setup(const csl::AcqStart &start) {
    csl::Setup setup;
    for (int g = 0; g < 2; ++g) {
      const csl::AcqLfsr &lfsr = start.job.lfsr[g];
      setup.lfsr[g].taps = lfsr.taps;
      setup.lfsr[g].init = lfsr.init;
      setup.lfsr[g].mask_pilot = lfsr.mask_pilot;
      setup.lfsr[g].mask_data = lfsr.mask_data;
      setup.lfsr[g].short_len = lfsr.short_len;
      setup.lfsr[g].stages = static_cast<uint8_t>(lfsr.stages);
      setup.lfsr[g].galois = lfsr.galois;
      setup.lfsr[g].epoch_reset = lfsr.epoch_reset;
    }
    setup.pilot_mem = start.job.pilot_mem;
    setup.data_mem = start.job.data_mem;
    setup.boc_log2 = start.job.boc ? 1 : 0;
    setup.mem_base_pilot = static_cast<uint16_t>(start.job.mem_base_pilot);
    setup.mem_base_data = static_cast<uint16_t>(start.job.mem_base_data);
    setup.code_len = start.job.code_len;
    const csl::AcqTemplate &t = start.templ;
    setup.sec_pilot = t.sec_pilot;
    setup.sec_pilot_len = static_cast<uint8_t>(t.sec_ctrl & 0xFF);
    setup.sec_pilot_init = static_cast<uint8_t>((t.sec_ctrl >> 8) & 0x7F);
    setup.sec_data = t.sec_data;
    setup.sec_data_len = static_cast<uint8_t>((t.sec_ctrl >> 16) & 0xFF);
    setup.sec_data_init = static_cast<uint8_t>((t.sec_ctrl >> 24) & 0x7F);
    setup.offset_early = static_cast<uint8_t>(t.corr & 0x1F);
    setup.offset_very_early = static_cast<uint8_t>((t.corr >> 8) & 0x1F);
    setup.interval_epochs = static_cast<uint8_t>(t.interval & 0x1F);
    setup.align = static_cast<uint8_t>((t.interval >> 8) & 3);
    setup.sum_shift = static_cast<uint8_t>((t.interval >> 12) & 3);
    setup.one_bit = (t.interval >> 16) & 1;
    for (size_t w = 0; w < setup.loop_cfg.size() && w < t.loop.size(); ++w) setup.loop_cfg[w] = t.loop[w];
    setup.sync_cfg = static_cast<uint16_t>(t.sync);
    return setup;
  }

  // Result registers against the model
  void compare_head() {
    h_.read(window(acq::kResStatus));
    h_.read(window(acq::kResSnapLo));
    h_.read(window(acq::kResSnapHi));
    h_.read(window(acq::kResFloorLo));
    h_.read(window(acq::kResFloorHi));
    for (int k = 0; k < acq::kPeaks; ++k) {
      h_.read(window(static_cast<uint16_t>(acq::kResPeakCell + 8 * k)));
      h_.read(window(static_cast<uint16_t>(acq::kResPeakPower + 8 * k)));
    }
    h_.read(window(acq::kResHoBlockLo));
    h_.read(window(acq::kResHoBlockHi));
    h_.read(window(acq::kResHoChip));
    h_.read(window(acq::kResHoFrac));
    h_.read(window(acq::kResCaptureCycles));
    h_.read(window(acq::kResSearchCycles));
  }

  void pop() { h_.write(window(acq::kCmd), 4); }

  // One job on an idle engine
  AcqResult run(const AcqJob &job, const char *what, uint64_t limit = 400000) {
    stage(job);
    h_.check(push() == acq::kPushAccepted, "%s: push refused", what);
    model().take();
    wait_done(limit, what);
    AcqResult expected = expect(job);
    handover(job, expected);
    model().post(expected);
    compare_head();
    h_.read(window(acq::kStatus));
    pop();
    return expected;
  }

  std::vector<uint32_t> code_words = std::vector<uint32_t>(reg::CODE_MEM_WORDS, 0);

 private:
  Harness &h_;
  std::vector<csl::AcqSample> conditioned_;
};

Component fast_ca(Harness &h, int prn, double amplitude, double doppler_hz) {
  Component signal;
  signal.chips = ca_chips(prn);
  signal.code_rate = kFastRate;
  signal.code_pos0 = h.rng() % (1023ull << 32);
  signal.carr_freq = freq_word(doppler_hz);
  signal.carr_phase0 = h.random32();
  signal.amplitude = amplitude;
  return signal;
}

}  // namespace

// Capture and search of a strong C/A signal, every result field against the model
CSL_TEST(acq_search, 600000) {
  AcqBench bench(h);
  Composite composite(h.options.seed, 2.0);
  const Component signal = fast_ca(h, 7, 1.0, 6500.0);
  composite.add(signal);
  bench.start(composite.source());

  const AcqJob job = ca_job(7, kFastRate, 0.0, 3);
  const AcqResult result = bench.run(job, "search");
  const double truth = true_hypothesis(signal, result.snap_start);
  const double error = std::fabs(std::remainder(result.peaks[0].hypothesis - truth, 2046.0));
  h.check(result.detected && error <= 1.0 && result.peaks[0].bin == 2,
          "model peak h %u bin %u for a signal at h %.2f in bin 2 (%s)", result.peaks[0].hypothesis,
          result.peaks[0].bin, truth, result.detected ? "detected" : "not detected");
  h.read(window(acq::kStatus));
  finish(h);
}

// Sixteen jobs wait behind the running one and the next push is refused
CSL_TEST(acq_queue_full, 400000) {
  AcqBench bench(h);
  Composite composite(h.options.seed, 2.0);
  bench.start(composite.source());

  AcqJob job = ca_job(3, kFastRate, 0.0, 3);
  bench.stage(job);
  h.check(bench.push() == acq::kPushAccepted, "first push refused");
  h.run(50);
  bench.model().take();
  h.check((bench.status() & 0x1F) == 0 && (bench.status() & (1u << 8)), "first job not running");

  for (int n = 0; n < acq::kQueueDepth; ++n) {
    h.check(bench.push() == acq::kPushAccepted, "push %d of 16 refused", n + 1);
  }
  h.check((bench.status() & 0x1F) == 16, "ACQ_STATUS.QUEUED %u with 16 jobs waiting", bench.status() & 0x1F);
  h.check(bench.push() == acq::kPushFull, "push with 16 jobs waiting not refused as full");
  h.check((bench.status() & 0x1F) == 16, "a refused push changed QUEUED");

  // Bad field ahead of full
  AcqJob bad = job;
  bad.bins = 0;
  bench.stage(bad);
  h.check(bench.push() == acq::kPushBadField, "bad field with a full queue not reported as a bad field");

  h.write(window(acq::kCmd), 2);
  bench.wait_idle(20000, "abort of a full queue");
  h.check(bench.results_waiting() == 0, "the abort posted a result");
  h.check((bench.status() & 0x1F) == 0, "queue not empty after the abort");
  finish(h);
}

// An abort in mid-search posts nothing, keeps the snapshot and leaves the engine usable
CSL_TEST(acq_abort_search, 600000) {
  AcqBench bench(h);
  Composite composite(h.options.seed, 2.0);
  const Component signal = fast_ca(h, 11, 1.0, -5000.0);
  composite.add(signal);
  bench.start(composite.source());
  h.write(reg::IRQ_ENABLE, IRQ_ACQ_DONE);

  AcqJob job = ca_job(11, kFastRate, 0.0, 3);
  bench.stage(job);
  h.check(bench.push() == acq::kPushAccepted, "push refused");
  bench.model().take();
  h.check(bench.push() == acq::kPushAccepted, "second push refused");

  // Wait for the search
  const uint64_t end = h.cycle() + 200000;
  while (!((bench.status() & (1u << 8)) && !(bench.status() & (1u << 9)) && (bench.status() >> 16) != 0)) {
    if (h.cycle() > end) {
      h.fail("the search did not start within 200,000 cycles");
      return;
    }
    h.run(200);
  }
  h.run(3000);
  h.write(window(acq::kCmd), 2);
  bench.wait_idle(20000, "abort in mid-search");
  h.check(bench.results_waiting() == 0, "an aborted search posted a result");
  h.check((bench.status() & 0x1F) == 0, "the abort left jobs queued");
  h.check((bench.status() >> 16) == 2046, "snapshot length %u after an abort in the search, 2046 expected",
          bench.status() >> 16);
  h.check(!(bench.raw(reg::IRQ_STATUS) & IRQ_ACQ_DONE) && !h.dut_irq(), "ACQ_DONE after an aborted search");

  // Next job
  bench.run(job, "search after the abort");
  finish(h);
}

// Block reset while a job captures, then accesses from the first cycle after it
CSL_TEST(acq_reset_midjob, 600000) {
  AcqBench bench(h);
  Composite composite(h.options.seed, 2.0);
  const Component signal = fast_ca(h, 19, 1.0, 600.0);
  composite.add(signal);
  bench.start(composite.source());

  AcqJob job = ca_job(19, kFastRate, 0.0, 3);
  bench.stage(job);
  h.check(bench.push() == acq::kPushAccepted, "push refused");
  bench.model().take();
  h.check(bench.push() == acq::kPushAccepted, "second push refused");
  const uint64_t end = h.cycle() + 100000;
  while (!(bench.status() & (1u << 9))) {
    if (h.cycle() > end) {
      h.fail("no capture within 100,000 cycles");
      return;
    }
    h.run(100);
  }
  h.run(2000);

  h.assert_reset();
  h.run(5);
  h.release_reset();

  // Accesses right after reset
  std::vector<TxnPtr> first;
  for (uint16_t offset : {acq::kStatus, acq::kResStatus, acq::kDetect, acq::kSearch, acq::kCmd}) {
    auto txn = std::make_shared<AxilTxn>();
    txn->addr = window(offset);
    first.push_back(txn);
  }
  auto write = std::make_shared<AxilTxn>();
  write->write = true;
  write->addr = window(acq::kDetect);
  write->data = 0x00230200;
  h.submit(first[0]);
  h.submit(write);
  for (size_t n = 1; n < first.size(); ++n) h.submit(first[n]);
  h.wait_until([&] { return first.back()->done && write->done; }, 2000, "the accesses after reset");
  h.check(first[0]->accept_cycle >= 0, "read after reset not taken");
  h.read(window(acq::kDetect));

  // No trace of the old job
  h.run(20000);
  h.check(bench.results_waiting() == 0 && !(bench.status() & (1u << 8)), "a job survived the block reset");
  h.fe_running = true;
  h.set_input(true);
  h.write(reg::IC_CTRL, 0x0A00);
  h.dump.configure(kDumpBase, 10);
  h.dump.enable();
  h.meas.configure(kMeasBase, 9);
  h.meas.enable();
  bench.run(job, "search after reset");
  finish(h);
}

// ACQ_DONE through the interrupt block: status bit, enable and line
CSL_TEST(acq_irq, 500000) {
  AcqBench bench(h);
  Composite composite(h.options.seed, 2.0);
  composite.add(fast_ca(h, 23, 1.0, 0.0));
  bench.start(composite.source());

  AcqJob job = ca_job(23, kFastRate, 0.0, 1);
  bench.stage(job);
  h.check(bench.push() == acq::kPushAccepted, "push refused");
  bench.model().take();
  const uint64_t first_end = h.cycle() + 200000;
  while (!(bench.raw(reg::IRQ_STATUS) & IRQ_ACQ_DONE)) {
    if (h.cycle() > first_end) {
      h.fail("no ACQ_DONE within 200,000 cycles with the interrupt masked");
      return;
    }
    h.run(500);
  }
  h.model.acq_done(h.position_at(h.cycle()));
  h.read(reg::IRQ_STATUS);
  h.check(!h.dut_irq(), "irq raised with ACQ_DONE masked");
  h.write(reg::IRQ_ENABLE, IRQ_ACQ_DONE);
  h.run(4);
  h.check(h.dut_irq(), "irq not raised once ACQ_DONE is enabled");
  h.write(reg::IRQ_STATUS, IRQ_ACQ_DONE);
  h.run(4);
  h.check(!h.dut_irq(), "irq still raised after ACQ_DONE was cleared");
  h.read(reg::IRQ_STATUS);
  bench.model().post(bench.expect(job));
  bench.compare_head();
  bench.pop();

  // Line rises with the next result
  job.new_snapshot = false;
  bench.stage(job);
  h.check(bench.push() == acq::kPushAccepted, "second push refused");
  bench.model().take();
  const uint64_t end = h.cycle() + 200000;
  while (!h.dut_irq()) {
    if (h.cycle() > end) {
      h.fail("irq not raised by the second result");
      return;
    }
    h.step();
  }
  h.check(bench.results_waiting() == 1, "irq raised before the result was visible");
  h.model.acq_done(h.position_at(h.cycle()));
  h.read(reg::IRQ_STATUS);
  bench.model().post(bench.expect(job));
  bench.compare_head();
  bench.pop();
  h.write(reg::IRQ_STATUS, IRQ_ACQ_DONE);
  h.read(reg::IRQ_STATUS);
  finish(h);
}

// Jobs finish faster than the host reads: four wait, the fifth holds its
// job, and an abort then drops the queued sixth but keeps the held result
CSL_TEST(acq_result_queue, 700000) {
  AcqBench bench(h);
  Composite composite(h.options.seed, 2.0);
  composite.add(fast_ca(h, 5, 0.8, 2000.0));
  bench.start(composite.source());

  std::vector<AcqJob> jobs;
  AcqJob job = ca_job(5, kFastRate, 0.0, 3);
  jobs.push_back(job);
  job.new_snapshot = false;
  job.bins = 1;
  for (int n = 0; n < 5; ++n) {
    job.freq += 0x01000000;
    jobs.push_back(job);
  }
  for (const AcqJob &j : jobs) {
    bench.stage(j);
    h.check(bench.push() == acq::kPushAccepted, "push refused");
  }
  bench.model().take();

  // Four waiting, fifth held
  bench.wait_results(4, 400000, "four results");
  h.run(30000);
  h.check(bench.results_waiting() == 4, "%u results waiting, the queue holds 4", bench.results_waiting());
  h.check((bench.status() & (1u << 8)) && (bench.status() & 0x1F) == 1,
          "a held fifth result should keep the engine busy with one job queued (ACQ_STATUS 0x%08x)", bench.status());

  std::vector<AcqResult> expected;
  expected.push_back(bench.expect(jobs[0]));
  bench.model().post(expected[0]);
  for (size_t n = 1; n < 5; ++n) {
    bench.model().take();
    expected.push_back(bench.search(jobs[n], 0));
    bench.model().post(expected[n]);
  }
  h.check(bench.model().holding(), "the model holds the fifth result");

  // Abort with a held result
  h.write(window(acq::kCmd), 2);
  const uint64_t end = h.cycle() + 20000;
  while (bench.status() & (1u << 10)) {
    if (h.cycle() > end) {
      h.fail("ACQ_STATUS.ABORT still set 20,000 cycles after an abort with a held result");
      break;
    }
    h.run(50);
  }
  h.check((bench.status() & (1u << 8)) && (bench.status() & 0x1F) == 0,
          "after the abort the held result keeps BUSY and no job waits (ACQ_STATUS 0x%08x)", bench.status());
  h.read(window(acq::kStatus));

  for (size_t n = 0; n < 5; ++n) {
    bench.compare_head();
    bench.pop();
    h.run(20);
  }
  h.run(2000);
  h.check(bench.results_waiting() == 0 && !(bench.status() & (1u << 8)),
          "results left or engine busy after five pops (ACQ_STATUS 0x%08x)", bench.status());
  h.read(window(acq::kStatus));
  finish(h);
}

// Two signals of one code at distant code phases come out as peaks 0 and 1
CSL_TEST(acq_two_peaks, 500000) {
  AcqBench bench(h);
  Composite composite(h.options.seed, 2.0);
  Component strong = fast_ca(h, 9, 1.2, 0.0);
  Component weak = strong;
  weak.amplitude = 0.7;
  weak.code_pos0 = strong.code_pos0 + (400ull << 32);
  weak.carr_phase0 = h.random32();
  composite.add(strong);
  composite.add(weak);
  bench.start(composite.source());

  const AcqResult result = bench.run(ca_job(9, kFastRate, 0.0, 3), "two signals");
  for (int k = 0; k < 2; ++k) {
    const Component &signal = k == 0 ? strong : weak;
    const double truth = true_hypothesis(signal, result.snap_start);
    const double error = std::fabs(std::remainder(result.peaks[k].hypothesis - truth, 2046.0));
    h.check(error <= 1.0 && result.peaks[k].bin == 1, "model peak %d at h %u bin %u, signal at h %.2f bin 1", k,
            result.peaks[k].hypothesis, result.peaks[k].bin, truth);
  }
  finish(h);
}

// A snapshot reused at another rate or BOC flag is refused at the job's start
CSL_TEST(acq_reuse_refused, 800000) {
  AcqBench bench(h);
  Composite composite(h.options.seed, 2.0);
  Component signal = fast_ca(h, 13, 1.0, 0.0);
  signal.code_rate = 0x30000000;
  composite.add(signal);
  bench.start(composite.source());

  // No capture since reset
  AcqJob job = ca_job(13, 0x30000000, 0.0, 1);
  job.new_snapshot = false;
  bench.run(job, "reuse with no capture");

  job.new_snapshot = true;
  bench.run(job, "capture");

  // Rate window and BOC flag
  AcqJob other = job;
  other.new_snapshot = false;
  const uint32_t reach = job.rate >> 16;
  other.rate = job.rate + reach + 1;
  h.check(bench.run(other, "reuse above the rate window").job_status == acq::kJobMismatch,
          "reuse above the window not refused by the model");
  other.rate = job.rate - reach - 1;
  bench.run(other, "reuse below the rate window");
  other.rate = job.rate - reach;
  h.check(bench.run(other, "reuse on the window's edge").job_status == acq::kJobSearched,
          "reuse on the window's edge refused by the model");
  other.rate = job.rate;
  other.boc = true;
  bench.run(other, "reuse with the BOC flag");
  other.boc = false;
  bench.run(other, "reuse at the capture's rate");
  h.read(window(acq::kStatus));
  finish(h);
}

// Tracking, an acquisition fill and the host on the code SRAM at once
CSL_TEST(acq_code_contention, 900000) {
  AcqBench bench(h);
  Composite composite(h.options.seed, 2.0);
  const csl::codes::CodeSetup code = csl::codes::boc_memory(h.options.seed + 40, 1023, 0, false, 0x200);
  Component signal;
  signal.chips = csl::codes::chip_sequence(code, false, 1023);
  signal.code_rate = kFastRate;
  signal.code_pos0 = h.rng() % (1023ull << 32);
  signal.carr_freq = freq_word(700.0);
  signal.carr_phase0 = h.random32();
  composite.add(signal);
  bench.start(composite.source());

  load_code_memory(h, code);
  for (size_t w = 0; w < code.memory.size(); ++w) {
    bench.code_words[(code.memory_base + w) % reg::CODE_MEM_WORDS] = code.memory[w];
  }

  // Eight channels on the memory code
  const uint64_t start_block = block_ahead(h, 200);
  for (int c = 0; c < 8; ++c) {
    Image image = image_from(code);
    Component shifted = signal;
    shifted.code_pos0 += static_cast<uint64_t>(c * 97) << 32;
    image = aligned(image, shifted, start_block);
    start_channel(h, 40 + c, image);
  }
  while (h.current_block() < start_block + 4) h.run(500);

  // Fill, tracking and host together
  AcqJob job = ca_job(1, kFastRate, 0.0, 3);
  job.pilot_mem = true;
  job.mem_base_pilot = code.memory_base;
  for (auto &lfsr : job.lfsr) lfsr = csl::AcqLfsr();
  bench.stage(job);
  h.check(bench.push() == acq::kPushAccepted, "push refused");
  bench.model().take();
  for (int n = 0; n < 60; ++n) {
    const uint16_t word = static_cast<uint16_t>(0x600 + (n % 16));
    h.write(static_cast<uint16_t>(reg::CODE_MEM + 4 * word), h.random32());
    h.read(static_cast<uint16_t>(reg::CODE_MEM + 4 * word));
    h.read(static_cast<uint16_t>(reg::CODE_MEM + 4 * (code.memory_base + n % 32)));
  }
  bench.wait_done(400000, "memory-code job");
  const AcqResult expected = bench.expect(job);
  bench.model().post(expected);
  bench.compare_head();
  bench.pop();
  h.check(expected.detected, "the model did not detect the memory code");
  for (int c = 0; c < 8; ++c) h.command(40 + c, OP_ABORT);
  finish(h);
}

// Search, handover into a free channel, and tracking from the start block
// with every dump record against the model
CSL_TEST(acq_handover, 900000) {
  AcqBench bench(h);
  Composite composite(h.options.seed, 2.0);
  const Component signal = fast_ca(h, 7, 1.0, kBinHz);
  composite.add(signal);
  bench.start(composite.source());

  AcqJob job = ca_job(7, kFastRate, 0.0, 3);
  job.handover = true;
  job.channel = 5;
  const AcqResult result = bench.run(job, "handover");
  h.check(result.handover == acq::kHandoverAccepted, "handover outcome %d, the model expects it accepted",
          result.handover);
  wait_state(h, 5, STATE_RUNNING, 200000);
  h.run(12ull * 2728 * kSampleCycles);
  finish(h);

  // Start position against the signal
  int records = 0;
  for (const csl::Record &record : h.dump.seen) records += record.dump().channel == 5;
  const double span = 1023.0 * 4294967296.0;
  const double started = static_cast<double>((static_cast<uint64_t>(result.start.code_chip) << 32) |
                                             result.start.code_frac);
  const double offset = std::remainder(started - static_cast<double>(signal.position(16 * result.start.block)), span);
  h.check(std::fabs(offset) <= 0.3 * 4294967296.0, "handover start %.3f chip from the signal at its start block",
          offset / 4294967296.0);
  h.check(records >= 8, "%d dump records of the handed-over channel", records);
}

// Handover outcomes: a busy channel, a position out of range, then an accepted start
CSL_TEST(acq_handover_outcomes, 1200000) {
  AcqBench bench(h);
  Composite composite(h.options.seed, 2.0);
  const Component signal = fast_ca(h, 17, 1.0, 0.0);
  composite.add(signal);
  bench.start(composite.source());

  // Host starts channel 8
  start_channel(h, 8, ca_image(17, signal, block_ahead(h, 30)));
  wait_state(h, 8, STATE_RUNNING, 200000);

  AcqJob job = ca_job(17, kFastRate, 0.0, 1);
  job.handover = true;
  job.channel = 8;
  AcqResult result = bench.run(job, "handover to a busy channel");
  h.check(result.handover == acq::kHandoverBusy, "busy handover outcome %d", result.handover);
  h.read(reg::ERR_STATUS);
  h.read(reg::REFUSE_COUNT);
  channel_status(h, 8);

  // Wrong period, out of range
  job.new_snapshot = false;
  job.channel = 9;
  job.period = 20;
  result = bench.run(job, "handover out of range");
  h.check(result.handover == acq::kHandoverRange, "out-of-range handover outcome %d", result.handover);
  channel_status(h, 9);

  job.period = kFastPeriodBlocks;
  result = bench.run(job, "handover to a free channel");
  h.check(result.handover == acq::kHandoverAccepted, "free-channel handover outcome %d", result.handover);
  wait_state(h, 9, STATE_RUNNING, 200000);
  h.run(10ull * 2728 * kSampleCycles);
  finish(h);
}

// Full-size C/A search at the nominal code clock: 10 ms captured at 45 dB-Hz,
// five 500 Hz bins, and a handover tracked for two code periods
CSL_TEST(acq_full_ca, 8000000) {
  AcqBench bench(h);
  LibrarySource library(h.options.seed);
  csl::siggen::Satellite satellite;
  const int prn = 12;
  satellite.pilot_chips = csl::codes::chip_sequence(csl::codes::gps_ca(prn), false, 1023);
  satellite.pilot_weight = 1.0;
  satellite.data_weight = 0.0;
  satellite.doppler = 730.0;
  satellite.code_rate = 1.023e6 * (1.0 + satellite.doppler / 1575.42e6);
  satellite.code_phase = 1023.0 * h.uniform();
  satellite.carrier_phase = h.uniform();
  satellite.cn0_dbhz = 45.0;
  library.generator.add(satellite);
  bench.start(library.source());

  AcqJob job = ca_job(prn, rate_word(satellite.code_rate), 0.0, 5);
  const double snapshot_rate = kSampleRate * 2.0 * double(job.rate) / 4294967296.0;
  job.freq_step = static_cast<uint32_t>(std::llround(500.0 / snapshot_rate * 4294967296.0));
  job.ho_freq_step = freq_word(500.0);
  job.noncoherent = 10;
  job.thresh = 40;
  job.shift = 3;
  job.detect_threshold = 768;
  job.handover = true;
  job.channel = 12;
  job.period = 2400;
  const AcqResult result = bench.run(job, "full C/A search", 5000000);

  const double chips = library.generator.code_position(satellite, result.snap_start);
  const double truth = 2.0 * (chips - 1023.0 * std::floor(chips / 1023.0));
  const double error = std::fabs(std::remainder(result.peaks[0].hypothesis - truth, 2046.0));
  h.check(result.detected && error <= 1.0 && result.peaks[0].bin == 3,
          "model peak h %u bin %u for a signal at h %.2f and 730 Hz (%s)", result.peaks[0].hypothesis,
          result.peaks[0].bin, truth, result.detected ? "detected" : "not detected");
  h.check(result.handover == acq::kHandoverAccepted, "handover outcome %d", result.handover);
  // The start block can lie a whole period (2,400 blocks) past the decision,
  // and the channel then waits for its first epoch, so allow two periods
  wait_state(h, 12, STATE_RUNNING, 1000000);
  h.run(2ull * 38400 * kSampleCycles);
  finish(h);
}

}  // namespace csl_tb
