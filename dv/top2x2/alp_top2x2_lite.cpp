#include "alp_top2x2_tb.h"

namespace mesh {

namespace {

constexpr unsigned kAddrW = 22;
constexpr unsigned kMaxOutstanding = 4;
constexpr unsigned kReadyPercent = 80;
constexpr unsigned kValidDelayMax = 2;

}  // namespace

LiteOpP Lite::write(uint32_t addr, uint32_t data) {
  auto op = std::make_shared<LiteOp>();
  op->write = true;
  op->addr = addr;
  op->data = data;
  pending_.push_back(op);
  return op;
}

LiteOpP Lite::read(uint32_t addr) {
  auto op = std::make_shared<LiteOp>();
  op->addr = addr;
  pending_.push_back(op);
  return op;
}

bool Lite::idle() const { return pending_.empty() && !wr_ && !rd_ && wait_b_.empty() && wait_r_.empty(); }

// AXI4-Lite orders reads and writes only among themselves, so one direction
// drains before the other starts
void Lite::start_next() {
  if (pending_.empty() || !tb_.axi_rst_n) return;
  LiteOpP next = pending_.front();
  if (next->write) {
    if (wr_ || rd_ || !wait_r_.empty() || wait_b_.size() >= kMaxOutstanding) return;
    wr_ = next;
    wr_delay_ = tb_.rnd(kValidDelayMax + 1);
  } else {
    if (wr_ || rd_ || !wait_b_.empty() || wait_r_.size() >= kMaxOutstanding) return;
    rd_ = next;
    rd_delay_ = tb_.rnd(kValidDelayMax + 1);
  }
  pending_.pop_front();
}

void Lite::drive() {
  Valp_top2x2 *d = tb_.dut;
  start_next();
  bool aw = tb_.axi_rst_n && wr_ && !wr_delay_ && !wr_->aw_done;
  bool w = tb_.axi_rst_n && wr_ && !wr_delay_ && !wr_->w_done;
  bool ar = tb_.axi_rst_n && rd_ && !rd_delay_;
  set_bits(d->i_lite_awvalid, c_, 1, aw);
  set_bits(d->i_lite_awaddr, c_ * kAddrW, kAddrW, aw ? wr_->addr : 0);
  set_bits(d->i_lite_wvalid, c_, 1, w);
  set_bits(d->i_lite_wdata, c_ * 32, 32, w ? wr_->data : 0);
  set_bits(d->i_lite_wstrb, c_ * 4, 4, w ? 0xF : 0);
  set_bits(d->i_lite_arvalid, c_, 1, ar);
  set_bits(d->i_lite_araddr, c_ * kAddrW, kAddrW, ar ? rd_->addr : 0);
  bready_ = tb_.axi_rst_n && tb_.rnd(100) < kReadyPercent;
  rready_ = tb_.axi_rst_n && tb_.rnd(100) < kReadyPercent;
  set_bits(d->i_lite_bready, c_, 1, bready_);
  set_bits(d->i_lite_rready, c_, 1, rready_);
}

void Lite::sample() {
  Valp_top2x2 *d = tb_.dut;
  fire_aw_ = get_bits(d->i_lite_awvalid, c_, 1) && get_bits(d->o_lite_awready, c_, 1);
  fire_w_ = get_bits(d->i_lite_wvalid, c_, 1) && get_bits(d->o_lite_wready, c_, 1);
  fire_ar_ = get_bits(d->i_lite_arvalid, c_, 1) && get_bits(d->o_lite_arready, c_, 1);
  bool bvalid = get_bits(d->o_lite_bvalid, c_, 1);
  bool rvalid = get_bits(d->o_lite_rvalid, c_, 1);
  uint32_t bresp = (uint32_t)get_bits(d->o_lite_bresp, c_ * 2, 2);
  uint32_t rresp = (uint32_t)get_bits(d->o_lite_rresp, c_ * 2, 2);
  uint32_t rdata = (uint32_t)get_bits(d->o_lite_rdata, c_ * 32, 32);
  fire_b_ = bvalid && bready_;
  fire_r_ = rvalid && rready_;

  // a shown response stays until it is taken
  if (tb_.axi_rst_n && hold_b_ && (!bvalid || bresp != last_bresp_))
    tb_.error("cluster %u: BVALID or BRESP changed before BREADY", c_);
  if (tb_.axi_rst_n && hold_r_ && (!rvalid || rresp != last_rresp_ || rdata != last_rdata_))
    tb_.error("cluster %u: RVALID, RRESP or RDATA changed before RREADY", c_);
  hold_b_ = bvalid && !bready_;
  hold_r_ = rvalid && !rready_;
  last_bresp_ = bresp;
  last_rresp_ = rresp;
  last_rdata_ = rdata;
  if (tb_.axi_rst_n && bvalid && wait_b_.empty()) tb_.error("cluster %u: BVALID without an accepted write", c_);
  if (tb_.axi_rst_n && rvalid && wait_r_.empty()) tb_.error("cluster %u: RVALID without an accepted read", c_);
  if (fire_b_ && !wait_b_.empty()) wait_b_.front()->resp = bresp;
  if (fire_r_ && !wait_r_.empty()) {
    wait_r_.front()->resp = rresp;
    wait_r_.front()->rdata = rdata;
  }
}

void Lite::commit() {
  if (!tb_.axi_rst_n) return;
  if (wr_ && wr_delay_) wr_delay_--;
  if (rd_ && rd_delay_) rd_delay_--;
  if (fire_aw_) wr_->aw_done = true;
  if (fire_w_) wr_->w_done = true;
  if (wr_ && wr_->aw_done && wr_->w_done) {
    wr_->accepted = true;
    wait_b_.push_back(wr_);
    wr_.reset();
  }
  if (fire_ar_) {
    rd_->accepted = true;
    wait_r_.push_back(rd_);
    rd_.reset();
  }
  if (fire_b_ && !wait_b_.empty()) {
    wait_b_.front()->done = true;
    wait_b_.pop_front();
  }
  if (fire_r_ && !wait_r_.empty()) {
    wait_r_.front()->done = true;
    wait_r_.pop_front();
  }
}

}  // namespace mesh
