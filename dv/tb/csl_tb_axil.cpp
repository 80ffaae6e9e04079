// AXI4-Lite master on the register port
#include "Vcsl_baseband.h"
#include "csl_tb.h"

namespace csl_tb {

void AxilMaster::reset() {
  writes_.clear();
  reads_.clear();
  aw_sent_ = false;
  w_sent_ = false;
  ar_sent_ = false;
}

void AxilMaster::submit(const TxnPtr &txn) {
  if (txn->write) {
    writes_.push_back(txn);
  } else {
    reads_.push_back(txn);
  }
}

void AxilMaster::drive() {
  Vcsl_baseband *d = h_.dut_;
  const uint64_t now = h_.cycle();

  // Idle payloads carry noise so that nothing is taken without its valid
  bool aw = false;
  bool w = false;
  bool ar = false;
  d->s_axil_awaddr = static_cast<uint16_t>(h_.rng());
  d->s_axil_awprot = static_cast<uint8_t>(h_.rng() & 7);
  d->s_axil_wdata = static_cast<uint32_t>(h_.rng());
  d->s_axil_wstrb = static_cast<uint8_t>(h_.rng() & 0xF);
  d->s_axil_araddr = static_cast<uint16_t>(h_.rng());
  d->s_axil_arprot = static_cast<uint8_t>(h_.rng() & 7);

  if (!h_.in_reset_ && !writes_.empty()) {
    const TxnPtr &t = writes_.front();
    aw = !aw_sent_ && now >= t->present_cycle + static_cast<uint64_t>(t->aw_delay);
    w = !w_sent_ && now >= t->present_cycle + static_cast<uint64_t>(t->w_delay);
    if (aw) {
      d->s_axil_awaddr = t->addr;
      d->s_axil_awprot = t->prot;
    }
    if (w) {
      d->s_axil_wdata = t->data;
      d->s_axil_wstrb = t->strb;
    }
  }
  if (!h_.in_reset_ && !reads_.empty() && !ar_sent_) {
    const TxnPtr &t = reads_.front();
    ar = now >= t->present_cycle;
    if (ar) {
      d->s_axil_araddr = t->addr;
      d->s_axil_arprot = t->prot;
    }
  }

  d->s_axil_awvalid = aw;
  d->s_axil_wvalid = w;
  d->s_axil_arvalid = ar;
  bready_ = !h_.in_reset_ && !(bready_stall > 0.0 && h_.uniform() < bready_stall);
  rready_ = !h_.in_reset_ && !(rready_stall > 0.0 && h_.uniform() < rready_stall);
  d->s_axil_bready = bready_;
  d->s_axil_rready = rready_;
}

void AxilMaster::sample() {
  Vcsl_baseband *d = h_.dut_;
  const int64_t now = static_cast<int64_t>(h_.cycle());
  if (h_.in_reset_) return;

  if (d->s_axil_awvalid && d->s_axil_awready) {
    writes_.front()->aw_cycle = now;
    aw_sent_ = true;
  }
  if (d->s_axil_wvalid && d->s_axil_wready) {
    writes_.front()->w_cycle = now;
    w_sent_ = true;
  }
  if (!writes_.empty() && aw_sent_ && w_sent_ && writes_.front()->accept_cycle < 0) {
    const TxnPtr &t = writes_.front();
    t->accept_cycle = std::max(t->aw_cycle, t->w_cycle);
    h_.effects_.push_back(t);
  }
  if (d->s_axil_arvalid && d->s_axil_arready) {
    const TxnPtr &t = reads_.front();
    t->accept_cycle = now;
    ar_sent_ = true;
    h_.effects_.push_back(t);
  }

  if (d->s_axil_bvalid && bready_) {
    if (writes_.empty() || !aw_sent_ || !w_sent_) {
      h_.fail("write response with no accepted write");
    } else {
      TxnPtr t = writes_.front();
      writes_.pop_front();
      aw_sent_ = false;
      w_sent_ = false;
      t->resp = d->s_axil_bresp;
      t->resp_cycle = now;
      if (t->modelled) h_.finish(t);
    }
  }
  if (d->s_axil_rvalid && rready_) {
    if (reads_.empty() || !ar_sent_) {
      h_.fail("read response with no accepted read");
    } else {
      TxnPtr t = reads_.front();
      reads_.pop_front();
      ar_sent_ = false;
      t->resp = d->s_axil_rresp;
      t->rdata = d->s_axil_rdata;
      t->resp_cycle = now;
      if (t->modelled) h_.finish(t);
    }
  }
}

}  // namespace csl_tb
