#include "alp_tb.h"

namespace alp {

LiteOpP LiteDriver::write(uint32_t addr, uint32_t data, uint8_t strb) {
  auto op = std::make_shared<LiteOp>();
  op->write = true;
  op->addr = addr;
  op->data = data;
  op->strb = strb;
  pending_.push_back(op);
  return op;
}

LiteOpP LiteDriver::read(uint32_t addr) {
  auto op = std::make_shared<LiteOp>();
  op->addr = addr;
  pending_.push_back(op);
  return op;
}

bool LiteDriver::idle() const {
  return pending_.empty() && !aw_ && !w_ && !ar_ && wait_b_.empty() && wait_r_.empty();
}

unsigned LiteDriver::outstanding() const {
  return (unsigned)(wait_b_.size() + wait_r_.size() + (aw_ || w_ ? 1 : 0) + (ar_ ? 1 : 0));
}

// reads and writes are not ordered against each other on AXI, so the driver lets
// one direction drain before it turns to the other.
void LiteDriver::start_next() {
  if (pending_.empty() || !tb_.axi_rst_n) return;
  LiteOpP next = pending_.front();
  if (next->write) {
    if (aw_ || w_ || wait_b_.size() >= max_outstanding) return;
    if (!mixed && (ar_ || !wait_r_.empty())) return;
    pending_.pop_front();
    aw_ = next;
    w_ = next;
    aw_delay_ = tb_.rnd(valid_delay_max + 1);
    w_delay_ = tb_.rnd(valid_delay_max + 1);
  } else {
    if (ar_ || wait_r_.size() >= max_outstanding) return;
    if (!mixed && (aw_ || w_ || !wait_b_.empty())) return;
    pending_.pop_front();
    ar_ = next;
    ar_delay_ = tb_.rnd(valid_delay_max + 1);
  }
}

void LiteDriver::drive() {
  Valp_cluster *d = tb_.dut;
  start_next();
  bool aw_valid = tb_.axi_rst_n && aw_ && aw_delay_ == 0;
  bool w_valid = tb_.axi_rst_n && w_ && w_delay_ == 0;
  bool ar_valid = tb_.axi_rst_n && ar_ && ar_delay_ == 0;
  d->i_lite_awvalid = aw_valid;
  d->i_lite_awaddr = aw_valid ? aw_->addr : 0;
  d->i_lite_awprot = 0;
  d->i_lite_wvalid = w_valid;
  d->i_lite_wdata = w_valid ? w_->data : 0;
  d->i_lite_wstrb = w_valid ? w_->strb : 0;
  d->i_lite_arvalid = ar_valid;
  d->i_lite_araddr = ar_valid ? ar_->addr : 0;
  d->i_lite_arprot = 0;
  bready_ = tb_.axi_rst_n && tb_.rnd(100) < ready_percent;
  rready_ = tb_.axi_rst_n && tb_.rnd(100) < ready_percent;
  d->i_lite_bready = bready_;
  d->i_lite_rready = rready_;
}

void LiteDriver::sample() {
  Valp_cluster *d = tb_.dut;
  fire_aw_ = d->i_lite_awvalid && d->o_lite_awready;
  fire_w_ = d->i_lite_wvalid && d->o_lite_wready;
  fire_ar_ = d->i_lite_arvalid && d->o_lite_arready;
  fire_b_ = d->o_lite_bvalid && bready_;
  fire_r_ = d->o_lite_rvalid && rready_;
  cur_bresp_ = d->o_lite_bresp;
  cur_rresp_ = d->o_lite_rresp;
  cur_rdata_ = d->o_lite_rdata;

  // a response, once shown, stays until it is taken
  if (prev_bvalid_stall_ && (!d->o_lite_bvalid || cur_bresp_ != prev_bresp_) && tb_.axi_rst_n)
    tb_.error("lite: BVALID or BRESP changed before BREADY");
  if (prev_rvalid_stall_ && tb_.axi_rst_n &&
      (!d->o_lite_rvalid || cur_rresp_ != prev_rresp_ || cur_rdata_ != prev_rdata_))
    tb_.error("lite: RVALID, RRESP or RDATA changed before RREADY");
  prev_bvalid_stall_ = d->o_lite_bvalid && !bready_;
  prev_rvalid_stall_ = d->o_lite_rvalid && !rready_;
  prev_bresp_ = cur_bresp_;
  prev_rresp_ = cur_rresp_;
  prev_rdata_ = cur_rdata_;

  if (d->o_lite_bvalid && !wait_b_.empty() && !wait_b_.front()->shown_cycle)
    wait_b_.front()->shown_cycle = tb_.cycle;
  if (d->o_lite_rvalid && !wait_r_.empty() && !wait_r_.front()->shown_cycle)
    wait_r_.front()->shown_cycle = tb_.cycle;
  if (tb_.axi_rst_n && d->o_lite_bvalid && wait_b_.empty())
    tb_.error("lite: BVALID without an accepted write");
  if (tb_.axi_rst_n && d->o_lite_rvalid && wait_r_.empty())
    tb_.error("lite: RVALID without an accepted read");
}

void LiteDriver::commit() {
  if (!tb_.axi_rst_n) return;
  if (aw_ && aw_delay_) aw_delay_--;
  if (w_ && w_delay_) w_delay_--;
  if (ar_ && ar_delay_) ar_delay_--;
  if (fire_aw_) aw_->aw_done = true;
  if (fire_w_) w_->w_done = true;
  if (aw_ && aw_->aw_done && aw_->w_done) {
    aw_->accepted = true;
    aw_->accept_cycle = tb_.cycle;
    accepted_total++;
    wait_b_.push_back(aw_);
    aw_.reset();
    w_.reset();
  }
  if (fire_ar_) {
    ar_->accepted = true;
    ar_->accept_cycle = tb_.cycle;
    accepted_total++;
    wait_r_.push_back(ar_);
    ar_.reset();
  }
  if (fire_b_ && !wait_b_.empty()) {
    LiteOpP op = wait_b_.front();
    wait_b_.pop_front();
    op->resp = cur_bresp_;
    op->done = true;
    op->done_cycle = tb_.cycle;
    answered_total++;
  }
  if (fire_r_ && !wait_r_.empty()) {
    LiteOpP op = wait_r_.front();
    wait_r_.pop_front();
    op->resp = cur_rresp_;
    op->rdata = cur_rdata_;
    op->done = true;
    op->done_cycle = tb_.cycle;
    answered_total++;
  }
}

// the fabric resets with the cluster's slave: every open transfer is abandoned
void LiteDriver::fabric_reset() {
  auto drop = [](const LiteOpP &op) {
    if (op && !op->done) {
      op->dropped = true;
      op->done = true;
    }
  };
  for (auto &op : pending_) drop(op);
  for (auto &op : wait_b_) drop(op);
  for (auto &op : wait_r_) drop(op);
  drop(aw_);
  drop(w_);
  drop(ar_);
  pending_.clear();
  wait_b_.clear();
  wait_r_.clear();
  aw_.reset();
  w_.reset();
  ar_.reset();
  prev_bvalid_stall_ = false;
  prev_rvalid_stall_ = false;
}

}  // namespace alp
