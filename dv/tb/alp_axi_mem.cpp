#include "alp_tb.h"

namespace alp {

namespace {

constexpr unsigned kBurstIncr = 1;
constexpr unsigned kDataBytes = 16;
constexpr unsigned kMaxResponseDelay = 24;

}  // namespace

void AxiMemory::fabric_reset() {
  aw_q_.clear();
  b_q_.clear();
  ar_q_.clear();
  w_early_.clear();
  hold_aw_ = Held();
  hold_w_ = Held();
  hold_ar_ = Held();
  b_valid_ = false;
  r_valid_ = false;
}

void AxiMemory::drive() {
  Valp_cluster *d = tb_.dut;
  bool live = tb_.axi_rst_n;
  awready_ = live && tb_.rnd(100) < 70;
  wready_ = live && tb_.rnd(100) < 70;
  arready_ = live && tb_.rnd(100) < 70;
  d->i_axi_awready = awready_;
  d->i_axi_wready = wready_;
  d->i_axi_arready = arready_;

  // a response stays up until taken; a new one starts only after its delay
  if (live && !b_valid_ && !b_q_.empty() && b_q_.front().ready_cycle <= tb_.cycle) b_valid_ = true;
  d->i_axi_bvalid = b_valid_;
  d->i_axi_bid = b_valid_ ? b_q_.front().id : 0;
  d->i_axi_bresp = 0;

  if (live && !r_valid_ && !ar_q_.empty() && ar_q_.front().ready_cycle <= tb_.cycle) r_valid_ = true;
  d->i_axi_rvalid = r_valid_;
  d->i_axi_rresp = 0;
  for (int i = 0; i < 4; i++) d->i_axi_rdata[i] = 0;
  d->i_axi_rid = 0;
  d->i_axi_rlast = 0;
  if (r_valid_) {
    const Burst &b = ar_q_.front();
    uint64_t beat_addr = (b.addr & ~(uint64_t)((1u << b.size) - 1)) + ((uint64_t)b.beats_done << b.size);
    uint64_t lane_base = beat_addr & ~(uint64_t)(kDataBytes - 1);
    for (unsigned byte = 0; byte < kDataBytes; byte++) {
      auto it = mem_.find(lane_base + byte);
      uint32_t v = it == mem_.end() ? 0 : it->second;
      d->i_axi_rdata[byte / 4] |= v << (8 * (byte % 4));
    }
    d->i_axi_rid = b.id;
    d->i_axi_rlast = b.beats_done == b.len;
  }
}

void AxiMemory::sample() {
  Valp_cluster *d = tb_.dut;
  if (!tb_.axi_rst_n) {
    fire_aw_ = fire_w_ = fire_ar_ = fire_b_ = fire_r_ = false;
    return;
  }
  fire_aw_ = d->o_axi_awvalid && awready_;
  fire_w_ = d->o_axi_wvalid && wready_;
  fire_ar_ = d->o_axi_arvalid && arready_;
  fire_b_ = b_valid_ && d->o_axi_bready;
  fire_r_ = r_valid_ && d->o_axi_rready;

  // request payloads hold while valid waits for ready
  auto hold = [&](Held &h, bool valid, bool fire, std::vector<uint32_t> payload, const char *ch) {
    if (h.valid && (!valid || payload != h.payload)) tb_.error("axi: %s changed while waiting for ready", ch);
    h.valid = valid && !fire;
    h.payload = std::move(payload);
  };
  hold(hold_aw_, d->o_axi_awvalid, fire_aw_,
       {d->o_axi_awid, (uint32_t)d->o_axi_awaddr, (uint32_t)(d->o_axi_awaddr >> 32), d->o_axi_awlen,
        d->o_axi_awsize, d->o_axi_awburst},
       "AW");
  hold(hold_w_, d->o_axi_wvalid, fire_w_,
       {d->o_axi_wdata[0], d->o_axi_wdata[1], d->o_axi_wdata[2], d->o_axi_wdata[3], d->o_axi_wstrb,
        d->o_axi_wlast},
       "W");
  hold(hold_ar_, d->o_axi_arvalid, fire_ar_,
       {d->o_axi_arid, (uint32_t)d->o_axi_araddr, (uint32_t)(d->o_axi_araddr >> 32), d->o_axi_arlen,
        d->o_axi_arsize, d->o_axi_arburst},
       "AR");

  auto check_burst = [&](const char *ch, uint64_t addr, unsigned len, unsigned size, unsigned burst) {
    if (burst != kBurstIncr) tb_.error("axi: %s burst type %u, expected INCR", ch, burst);
    if ((1u << size) > kDataBytes) tb_.error("axi: %s size %u wider than the bus", ch, size);
    uint64_t bytes = (uint64_t)(len + 1) << size;
    if ((addr & 0xFFF) + bytes > 0x1000) tb_.error("axi: %s burst at %#llx crosses 4 KB", ch, (unsigned long long)addr);
  };
  if (fire_aw_) check_burst("AW", d->o_axi_awaddr, d->o_axi_awlen, d->o_axi_awsize, d->o_axi_awburst);
  if (fire_ar_) check_burst("AR", d->o_axi_araddr, d->o_axi_arlen, d->o_axi_arsize, d->o_axi_arburst);
}

void AxiMemory::commit() {
  Valp_cluster *d = tb_.dut;
  if (!tb_.axi_rst_n) {
    fabric_reset();
    return;
  }
  if (fire_aw_) {
    Burst b;
    b.id = d->o_axi_awid;
    b.addr = d->o_axi_awaddr;
    b.len = d->o_axi_awlen;
    b.size = d->o_axi_awsize;
    aw_q_.push_back(b);
  }
  if (fire_w_) {
    std::vector<uint32_t> data = {d->o_axi_wdata[0], d->o_axi_wdata[1], d->o_axi_wdata[2], d->o_axi_wdata[3],
                                  d->o_axi_wstrb, d->o_axi_wlast};
    w_early_.push_back(data);
  }

  // write data follows the order of the write addresses
  while (!aw_q_.empty() && !w_early_.empty()) {
    Burst &b = aw_q_.front();
    std::vector<uint32_t> beat = w_early_.front();
    w_early_.pop_front();
    uint64_t beat_addr = (b.addr & ~(uint64_t)((1u << b.size) - 1)) + ((uint64_t)b.beats_done << b.size);
    uint64_t lane_base = beat_addr & ~(uint64_t)(kDataBytes - 1);
    uint32_t strb = beat[4];
    for (unsigned byte = 0; byte < kDataBytes; byte++)
      if ((strb >> byte) & 1) mem_[lane_base + byte] = (uint8_t)(beat[byte / 4] >> (8 * (byte % 4)));
    bool last = b.beats_done == b.len;
    if ((bool)beat[5] != last)
      tb_.error("axi: WLAST %u on beat %u of a %u-beat burst", beat[5], b.beats_done + 1, b.len + 1);
    b.beats_done++;
    if (last) {
      b.ready_cycle = tb_.cycle + 1 + tb_.rnd(kMaxResponseDelay);
      b_q_.push_back(b);
      aw_q_.pop_front();
      bursts_written++;
    }
  }

  if (fire_b_) {
    b_q_.pop_front();
    b_valid_ = false;
  }
  if (fire_ar_) {
    Burst b;
    b.id = d->o_axi_arid;
    b.addr = d->o_axi_araddr;
    b.len = d->o_axi_arlen;
    b.size = d->o_axi_arsize;
    b.ready_cycle = tb_.cycle + 1 + tb_.rnd(kMaxResponseDelay);
    ar_q_.push_back(b);
  }
  if (fire_r_) {
    Burst &b = ar_q_.front();
    r_valid_ = false;
    if (b.beats_done == b.len) {
      ar_q_.pop_front();
      bursts_read++;
    } else {
      b.beats_done++;
      b.ready_cycle = tb_.cycle + 1 + tb_.rnd(3);
    }
  }
}

}  // namespace alp
