// Clock, reset, front end, position bookkeeping and the register scoreboard
#include <algorithm>
#include <cstdio>

#include "Vcsl_baseband.h"
#include "csl_tb.h"
#include "csl_tb_regs.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace csl_tb {

Harness::Harness(const Options &opts)
    : options(opts),
      rng(opts.seed),
      axil(*this),
      mem(*this),
      dump(*this, 0),
      meas(*this, 1),
      context_(new VerilatedContext) {
  // Random start state: the simulator options arrive as plusargs
  std::vector<std::string> args = {"csl_tb"};
  bool seed_given = false;
  bool ram_seed_given = false;
  for (const auto &arg : opts.plusargs) {
    args.push_back(arg);
    if (arg.rfind("+verilator+seed+", 0) == 0) seed_given = true;
    if (arg.rfind("+csl_ram_seed=", 0) == 0) ram_seed_given = true;
  }
  const uint64_t sim_seed = (opts.seed % 0x7FFFFFFF) + 1;
  bool reset_given = false;
  for (const auto &arg : opts.plusargs) {
    if (arg.rfind("+verilator+rand+reset+", 0) == 0) reset_given = true;
  }
  // Flops without a reset start from random values unless a test says otherwise
  if (!reset_given) args.push_back("+verilator+rand+reset+2");
  if (!seed_given) args.push_back("+verilator+seed+" + std::to_string(sim_seed));
  if (!ram_seed_given) args.push_back("+csl_ram_seed=" + std::to_string(sim_seed));
  std::vector<const char *> argv;
  for (const auto &arg : args) argv.push_back(arg.c_str());
  context_->commandArgs(static_cast<int>(argv.size()), argv.data());
  if (opts.threads > 1) context_->threads(static_cast<unsigned>(opts.threads));
  context_->fatalOnError(false);

  dut_ = new Vcsl_baseband(context_.get(), "top");
  // Reset starts high so that the first reset is a falling edge, which the
  // asynchronous resets need when the flops start from random values
  dut_->clk = 0;
  dut_->rst_n = 1;
  dut_->fe_valid = 0;
  dut_->eval();

  // Units of the design under test
  std::string units = kBuiltUnits;
  for (const auto &arg : opts.plusargs) {
    if (arg.rfind("+csl_units=", 0) == 0) units = arg.substr(11);
  }
  for (size_t begin = 0; begin <= units.size();) {
    size_t end = units.find(',', begin);
    if (end == std::string::npos) end = units.size();
    const std::string name = units.substr(begin, end - begin);
    if (name == "plumbing") model.units.plumbing = true;
    else if (name == "sync") model.units.sync = true;
    else if (name == "loop") model.units.loop = true;
    else if (name == "acquisition") model.units.acquisition = true;
    else if (name == "conditioning") model.units.conditioning = true;
    else if (name == "shape") model.units.shape = true;
    else if (!name.empty()) throw TestAbort{"unknown unit " + name + " in +csl_units"};
    begin = end + 1;
  }
  model.dump_side = &sync_model;
  model.acq_window = &acq_window;
  loop_link = csl::loop_model_unit();
  model.loop_unit = loop_link.get();
  if (model.units.loop && !loop_link) throw TestAbort{"the loop unit is built but its model is not"};
  model.reset();

  source = [this](uint64_t, int &i, int &q) {
    i = static_cast<int>(rng() % 16) - 8;
    q = static_cast<int>(rng() % 16) - 8;
  };
}

Harness::~Harness() {
  dut_->final();
  delete dut_;
}

// Messages

void Harness::fail(const char *fmt, ...) {
  ++errors_;
  if (errors_ > 200) return;
  char text[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), text);
  if (errors_ == 200) std::printf("ERROR further errors not shown\n");
}

void Harness::note(const char *fmt, ...) {
  char text[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  std::printf("note cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), text);
}

bool Harness::check(bool cond, const char *fmt, ...) {
  if (cond) return true;
  char text[1024];
  va_list args;
  va_start(args, fmt);
  vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  fail("%s", text);
  return false;
}

void Harness::write_coverage(const std::string &path) {
#if VM_COVERAGE
  context_->coveragep()->write(path.c_str());
#else
  (void)path;
#endif
}

bool Harness::dut_irq() const { return dut_->irq != 0; }
bool Harness::dut_pps() const { return dut_->pps_out != 0; }

// Clocking

void Harness::step() {
  if (cycle_ >= budget) throw TestAbort{"cycle budget exceeded (watchdog)"};

  drive_front_end();
  axil.drive();
  mem.drive();
  dut_->clk = 0;
  dut_->eval();
  context_->timeInc(1);

  sample_front_end();
  axil.sample();
  mem.sample();

  dut_->clk = 1;
  dut_->eval();
  context_->timeInc(1);

  if (context_->gotError()) {
    fail("assertion failed in the simulation");
    context_->gotError(false);
  }

  settle_accesses();
  dump.tick();
  meas.tick();
  if (on_cycle) on_cycle();
  ++cycle_;
}

void Harness::run(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; ++n) step();
}

void Harness::wait_until(const std::function<bool()> &done, uint64_t limit, const char *what) {
  const uint64_t end = cycle_ + limit;
  while (!done()) {
    if (cycle_ >= end) {
      fail("timed out after %llu cycles waiting for %s", static_cast<unsigned long long>(limit), what);
      throw TestAbort{std::string("timeout: ") + what};
    }
    step();
  }
}

void Harness::assert_reset() {
  // Records already in memory are checked before the model forgets them
  dump.after_reset();
  meas.after_reset();
  in_reset_ = true;
  dut_->rst_n = 0;
  context_->timeInc(1);
  dut_->eval();
  axil.reset();
  mem.reset();
  effects_.clear();
  model.reset();
  samples_ = 0;
  last_accept_ = -1000;
  sweeps_.clear();
  input_en_ = false;
  control_pending_ = false;
  proto_errors = 0;
  staged_valid_ = false;
}

void Harness::release_reset() {
  // Takes effect for the next cycle, which is the first cycle after reset
  in_reset_ = false;
  dut_->rst_n = 1;
  next_valid_ = static_cast<int64_t>(cycle_) + 2;
  input_hold_until_ = static_cast<int64_t>(cycle_) + 1;
}

void Harness::reset(int cycles) {
  assert_reset();
  if (!powered_) {
    // Flops start from random values, and an internal reset that starts low
    // sees no falling edge, so it acts only at the first clock edge. The
    // assertions wait for that edge.
    context_->assertOn(false);
    run(2);
    context_->assertOn(true);
    powered_ = true;
  }
  run(static_cast<uint64_t>(cycles));
  release_reset();
}

// Front end

void Harness::drive_front_end() {
  bool valid = false;
  fe_sample_now_ = false;
  int i = static_cast<int>(rng() % 16) - 8;
  int q = static_cast<int>(rng() % 16) - 8;
  const int64_t now = static_cast<int64_t>(cycle_);
  const bool hold = in_reset_ || control_pending_ || now <= input_hold_until_;

  if (fe_running && !hold) {
    if (now >= next_valid_) {
      if (fe.idle_rate > 0.0 && uniform() < fe.idle_rate) {
        next_valid_ = now + 1;
      } else {
        valid = true;
        fe_sample_now_ = true;
        source(samples_, i, q);
      }
    } else if (fe.early_rate > 0.0 && now - last_accept_ < kSampleCycles && uniform() < fe.early_rate) {
      valid = true;
    }
  }

  fe_valid_now_ = valid;
  fe_i_now_ = i;
  fe_q_now_ = q;
  dut_->fe_valid = valid;
  dut_->fe_i = static_cast<uint8_t>(i & 0xF);
  dut_->fe_q = static_cast<uint8_t>(q & 0xF);
}

void Harness::sample_front_end() {
  if (!fe_valid_now_ || in_reset_ || !input_en_) return;
  const int64_t now = static_cast<int64_t>(cycle_);

  if (now - last_accept_ < kSampleCycles) {
    ++proto_errors;
    model.protocol_error();
    return;
  }

  model.sample(fe_i_now_, fe_q_now_);
  ++samples_;
  last_accept_ = now;
  next_valid_ = now + fe.period + (fe.jitter > 0 ? between(0, fe.jitter) : 0);
  if (!fe_sample_now_) note("early valid landed on an allowed cycle");

  if (samples_ % kBlockSamples == 0) {
    sweeps_.emplace_back(static_cast<int64_t>(samples_ / kBlockSamples) - 1, now + kSweepDelay);
    while (sweeps_.size() > 512) sweeps_.pop_front();
  }
}

// Position bookkeeping

csl::Position Harness::position_at(uint64_t when) const {
  csl::Position pos{};
  pos.samples = samples_;
  pos.sweep_block = -1;
  pos.sweep_slot = 0;
  for (auto it = sweeps_.rbegin(); it != sweeps_.rend(); ++it) {
    if (it->second <= static_cast<int64_t>(when)) {
      pos.sweep_block = it->first;
      const int64_t done = static_cast<int64_t>(when) - it->second + 1;
      pos.sweep_slot = static_cast<int>(std::min<int64_t>(done, kChannels));
      pos.sweep_cycle = static_cast<int64_t>(when) - it->second;
      break;
    }
  }
  return pos;
}

int64_t Harness::sweep_start(int64_t block) const {
  for (auto it = sweeps_.rbegin(); it != sweeps_.rend(); ++it) {
    if (it->first == block) return it->second;
  }
  return predict_sweep(block);
}

int64_t Harness::predict_accept(uint64_t sample) const {
  if (sample < samples_) return -1;
  return last_accept_ + static_cast<int64_t>(sample - samples_ + 1) * fe.period;
}

// Host accesses

TxnPtr Harness::submit(const TxnPtr &txn) {
  txn->present_cycle = cycle_;
  if (txn->write && txn->addr == reg::CONTROL) control_pending_ = true;
  axil.submit(txn);
  return txn;
}

TxnPtr Harness::access(const TxnPtr &txn) {
  submit(txn);
  wait_until([&] { return txn->done; }, 20000, "a register access");
  return txn;
}

uint32_t Harness::read(uint16_t addr, int *resp) {
  auto txn = std::make_shared<AxilTxn>();
  txn->addr = addr;
  txn->prot = static_cast<uint8_t>(rng() & 7);
  access(txn);
  if (resp) *resp = txn->resp;
  return txn->rdata;
}

int Harness::write(uint16_t addr, uint32_t data, uint8_t strb) {
  auto txn = std::make_shared<AxilTxn>();
  txn->write = true;
  txn->addr = addr;
  txn->data = data;
  txn->strb = strb;
  txn->prot = static_cast<uint8_t>(rng() & 7);
  access(txn);
  return txn->resp;
}

int Harness::command(int channel, int op) {
  write(reg::CMD, cmd_word(channel, op));
  return static_cast<int>(read(reg::CMD) & 0x7);
}

void Harness::set_input(bool enable) { write(reg::CONTROL, enable ? 1u : 0u); }

void Harness::stage(const Image &image, bool force) {
  const bool all = force || !staged_valid_;
  auto put = [&](uint16_t addr, uint32_t value, uint32_t old) {
    if (all || value != old) write(addr, value);
  };
  const Image &old = staged_;
  put(reg::ST_CARR_PHASE, image.carr_phase, old.carr_phase);
  put(reg::ST_CARR_FREQ, image.carr_freq, old.carr_freq);
  put(reg::ST_CODE_RATE, image.code_rate, old.code_rate);
  put(reg::ST_CODE_FRAC, image.code_frac, old.code_frac);
  put(reg::ST_CODE_CHIP, image.code_chip, old.code_chip);
  put(reg::ST_CODE_LEN, image.code_len, old.code_len);
  put(reg::ST_START_LO, static_cast<uint32_t>(image.start_block), static_cast<uint32_t>(old.start_block));
  put(reg::ST_START_HI, static_cast<uint32_t>(image.start_block >> 32), static_cast<uint32_t>(old.start_block >> 32));
  put(reg::ST_GEN_CTRL, image.gen_ctrl, old.gen_ctrl);
  put(reg::ST_MEM_BASE, image.mem_base, old.mem_base);
  for (int g = 0; g < 2; ++g) {
    const uint16_t stride = static_cast<uint16_t>(g * reg::ST_LFSR_STRIDE);
    put(reg::ST_LFSR_TAPS + stride, image.lfsr_taps[g], old.lfsr_taps[g]);
    put(reg::ST_LFSR_INIT + stride, image.lfsr_init[g], old.lfsr_init[g]);
    put(reg::ST_LFSR_MASK_P + stride, image.lfsr_mask_pilot[g], old.lfsr_mask_pilot[g]);
    put(reg::ST_LFSR_MASK_D + stride, image.lfsr_mask_data[g], old.lfsr_mask_data[g]);
    put(reg::ST_LFSR_SHORT + stride, image.lfsr_short[g], old.lfsr_short[g]);
    put(reg::ST_LFSR_MODE + stride, image.lfsr_mode[g], old.lfsr_mode[g]);
  }
  put(reg::ST_SEC_CTRL, image.sec_ctrl, old.sec_ctrl);
  for (int w = 0; w < 4; ++w) {
    put(static_cast<uint16_t>(reg::ST_SEC_PILOT + 4 * w), image.sec_pilot[w], old.sec_pilot[w]);
    put(static_cast<uint16_t>(reg::ST_SEC_DATA + 4 * w), image.sec_data[w], old.sec_data[w]);
  }
  put(reg::ST_CORR, image.corr, old.corr);
  put(reg::ST_INTERVAL, image.interval, old.interval);
  put(reg::ST_MASK, image.mask, old.mask);
  if (model.units.plumbing) {
    for (int w = 0; w < 8; ++w) put(static_cast<uint16_t>(reg::ST_LOOP + 4 * w), image.loop[w], old.loop[w]);
    put(reg::ST_SYNC, image.sync, old.sync);
  }
  if (model.units.shape) put(reg::ST_SHAPE, image.shape, old.shape);
  staged_ = image;
  staged_valid_ = true;
}

// Register scoreboard

bool Harness::exact(uint32_t &mask) const {
  // The model names the bits it can predict
  mask = model.last_read_mask;
  return mask != 0;
}

void Harness::settle_accesses() {
  std::vector<TxnPtr> due;
  for (auto it = effects_.begin(); it != effects_.end();) {
    if ((*it)->accept_cycle + 2 <= static_cast<int64_t>(cycle_)) {
      due.push_back(*it);
      it = effects_.erase(it);
    } else {
      ++it;
    }
  }
  std::stable_sort(due.begin(), due.end(), [](const TxnPtr &a, const TxnPtr &b) {
    if (a->accept_cycle != b->accept_cycle) return a->accept_cycle < b->accept_cycle;
    return a->write && !b->write;
  });

  for (auto &txn : due) {
    txn->position = position_at(cycle_);
    txn->last_sample_cycle = last_accept_;
    if (txn->write) {
      if (txn->addr == reg::DUMP_RING + reg::RING_CTRL || txn->addr == reg::MEAS_RING + reg::RING_CTRL) {
        model.advance(txn->position);
      }
      txn->model_resp = static_cast<int>(model.write(txn->addr, txn->data, txn->position, txn->strb));
      txn->resp_exact = model.last_resp_exact;
      if (txn->model_resp == RESP_OKAY && txn->strb == 0xF) {
        if (txn->addr == reg::CONTROL) {
          input_en_ = (txn->data & 1) != 0;
          input_hold_until_ = static_cast<int64_t>(cycle_) + 2;
        }
        if (txn->addr == reg::DUMP_RING + reg::RING_CTRL || txn->addr == reg::MEAS_RING + reg::RING_CTRL) {
          RingReader &reader = txn->addr == reg::DUMP_RING + reg::RING_CTRL ? dump : meas;
          if ((txn->data & RING_ENABLE) != 0 && !reader.active) reader.mark_epoch();
          if ((txn->data & RING_ENABLE) != 0) mem.allow_issue(txn->addr == reg::DUMP_RING + reg::RING_CTRL ? 0 : 1);
        }
      }
      if (txn->addr == reg::CONTROL) control_pending_ = false;
    } else {
      uint32_t data = 0;
      txn->model_resp = static_cast<int>(model.read(txn->addr, data, txn->position));
      txn->model_data = data;
      txn->resp_exact = model.last_resp_exact;
      txn->exact = exact(txn->exact_mask);
      // The DC estimates may lag a sample accepted in the three cycles before
      if ((txn->addr == reg::IC_DC_I || txn->addr == reg::IC_DC_Q) &&
          last_accept_ + 3 >= static_cast<int64_t>(cycle_)) {
        txn->exact_mask = 0;
        txn->exact = false;
      }
      // The notch estimates and the blank count may lag by eight cycles
      if ((txn->addr == reg::IC_NOTCH1_EST || txn->addr == reg::IC_NOTCH2_EST ||
           txn->addr == reg::IC_BLANK_COUNT) &&
          last_accept_ + 8 >= static_cast<int64_t>(cycle_)) {
        txn->exact_mask = 0;
        txn->exact = false;
      }
    }
    txn->modelled = true;
    if (txn->resp >= 0) finish(txn);
  }
}

void Harness::finish(const TxnPtr &txn) {
  if (txn->done) return;
  txn->done = true;
  const char *kind = txn->write ? "write" : "read";

  if (txn->expect_resp >= 0) {
    check(txn->resp == txn->expect_resp, "%s 0x%04x: response %d, the test expects %d", kind, txn->addr, txn->resp,
          txn->expect_resp);
  }
  if (txn->check_model) {
    if (txn->resp_exact) {
      check(txn->resp == txn->model_resp, "%s 0x%04x data 0x%08x: response %d, model %d (accepted cycle %lld)", kind,
            txn->addr, txn->data, txn->resp, txn->model_resp, static_cast<long long>(txn->accept_cycle));
    }
    if (!txn->write) ++reads_checked;
    if (!txn->write && txn->exact) {
      const uint32_t diff = (txn->rdata ^ txn->model_data) & txn->exact_mask;
      check(diff == 0,
            "read 0x%04x: 0x%08x, model 0x%08x (mask 0x%08x, accepted cycle %lld, samples %llu, last sample in "
            "cycle %lld, sweep %lld slot %d)",
            txn->addr, txn->rdata, txn->model_data, txn->exact_mask, static_cast<long long>(txn->accept_cycle),
            static_cast<unsigned long long>(txn->position.samples), static_cast<long long>(txn->last_sample_cycle),
            static_cast<long long>(txn->position.sweep_block), txn->position.sweep_slot);
    }
  }
  if (!txn->write && txn->resp == RESP_SLVERR) {
    check(txn->rdata == 0, "read 0x%04x answered SLVERR with data 0x%08x", txn->addr, txn->rdata);
  }
  if (txn->on_done) txn->on_done(*txn);
}

}  // namespace csl_tb
