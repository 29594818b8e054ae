#include "alp_tb.h"

namespace alp {

namespace {

constexpr unsigned kBurstIncr = 1;
constexpr unsigned kDataBytes = 16;
constexpr uint32_t kRespSlverrCode = 2;
constexpr uint32_t kRespDecerrCode = 3;

}  // namespace

bool AxiMemory::idle() const {
  return aw_q_.empty() && b_q_.empty() && ar_q_.empty() && w_early_.empty() && !b_valid_ && !r_valid_;
}

uint8_t AxiMemory::peek(uint64_t addr) const {
  auto it = mem_.find(addr);
  return it == mem_.end() ? 0 : it->second;
}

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
  b_cur_ = -1;
  r_cur_ = -1;
}

uint32_t AxiMemory::pick_resp(Burst &b, bool write) {
  auto forced = forced_resp.find(b.addr);
  unsigned percent = write ? write_error_percent : read_error_percent;
  b.resp = 0;
  b.first_bad_beat = b.len + 1;
  if (forced != forced_resp.end()) {
    b.resp = forced->second;
    b.first_bad_beat = 0;
  } else if (percent && tb_.rnd(100) < percent) {
    b.resp = tb_.rnd(2) ? kRespDecerrCode : kRespSlverrCode;
    b.first_bad_beat = write ? 0 : tb_.rnd(b.len + 1);
  }
  if (b.resp) error_bursts.push_back({b.addr, write, b.resp, b.first_bad_beat});
  return b.resp;
}

// a random burst whose delay has passed, never overtaking an older burst of its own ID
int AxiMemory::pick_ready(const std::deque<Burst> &q) const {
  std::vector<int> eligible;
  for (size_t i = 0; i < q.size(); i++) {
    bool older_same_id = false;
    for (size_t j = 0; j < i; j++)
      if (q[j].id == q[i].id) older_same_id = true;
    if (!older_same_id && q[i].ready_cycle <= tb_.cycle) eligible.push_back((int)i);
  }
  if (eligible.empty()) return -1;
  return eligible[tb_.rng() % eligible.size()];
}

void AxiMemory::drive() {
  Valp_cluster *d = tb_.dut;
  bool live = tb_.axi_rst_n;
  awready_ = live && !hold_aw && tb_.rnd(100) < ready_percent;
  wready_ = live && !hold_w && w_early_.size() < early_beats_max && tb_.rnd(100) < ready_percent;
  arready_ = live && !hold_ar && tb_.rnd(100) < ready_percent;
  d->i_axi_awready = awready_;
  d->i_axi_wready = wready_;
  d->i_axi_arready = arready_;

  // a response stays up until taken; the next one is any burst whose delay has passed
  if (live && !b_valid_ && !hold_b) {
    b_cur_ = pick_ready(b_q_);
    b_valid_ = b_cur_ >= 0;
  }
  d->i_axi_bvalid = b_valid_;
  d->i_axi_bid = b_valid_ ? b_q_[b_cur_].id : 0;
  d->i_axi_bresp = b_valid_ ? b_q_[b_cur_].resp : 0;

  // read beats of different IDs interleave
  if (live && !r_valid_ && !hold_r) {
    r_cur_ = pick_ready(ar_q_);
    r_valid_ = r_cur_ >= 0;
  }
  d->i_axi_rvalid = r_valid_;
  d->i_axi_rresp = 0;
  for (int i = 0; i < 4; i++) d->i_axi_rdata[i] = 0;
  d->i_axi_rid = 0;
  d->i_axi_rlast = 0;
  if (r_valid_) {
    const Burst &b = ar_q_[r_cur_];
    uint64_t beat_addr = (b.addr & ~(uint64_t)((1u << b.size) - 1)) + ((uint64_t)b.beats_done << b.size);
    uint64_t lane_base = beat_addr & ~(uint64_t)(kDataBytes - 1);
    for (unsigned byte = 0; byte < kDataBytes; byte++) {
      auto it = mem_.find(lane_base + byte);
      uint32_t v = it == mem_.end() ? 0 : it->second;
      d->i_axi_rdata[byte / 4] |= v << (8 * (byte % 4));
    }
    d->i_axi_rid = b.id;
    d->i_axi_rlast = b.beats_done == b.len;
    d->i_axi_rresp = b.beats_done >= b.first_bad_beat ? b.resp : 0;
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

// Payloads come from the values sampled before the rising edge, because after it the outputs
// already show the next transfer.
void AxiMemory::commit() {
  if (!tb_.axi_rst_n) {
    fabric_reset();
    return;
  }
  auto addr_of = [](const std::vector<uint32_t> &p) { return (uint64_t)p[2] << 32 | p[1]; };
  if (fire_aw_) {
    const std::vector<uint32_t> &p = hold_aw_.payload;
    Burst b;
    b.id = p[0];
    b.addr = addr_of(p);
    b.len = p[3];
    b.size = p[4];
    aw_q_.push_back(b);
    write_beats_addressed += b.len + 1;
  }
  if (fire_w_) {
    w_early_.push_back(hold_w_.payload);
    write_beats++;
  }

  // write data follows the order of the write addresses
  while (!aw_q_.empty() && !w_early_.empty()) {
    Burst &b = aw_q_.front();
    std::vector<uint32_t> beat = w_early_.front();
    w_early_.pop_front();
    uint64_t beat_addr = (b.addr & ~(uint64_t)((1u << b.size) - 1)) + ((uint64_t)b.beats_done << b.size);
    uint64_t lane_base = beat_addr & ~(uint64_t)(kDataBytes - 1);
    uint32_t strb = beat[4];
    for (unsigned byte = 0; byte < kDataBytes; byte++) {
      if (!((strb >> byte) & 1)) continue;
      uint8_t value = (uint8_t)(beat[byte / 4] >> (8 * (byte % 4)));
      if (write_at_response)
        b.staged.push_back({lane_base + byte, value});
      else
        mem_[lane_base + byte] = value;
    }
    bool last = b.beats_done == b.len;
    if ((bool)beat[5] != last)
      tb_.error("axi: WLAST %u on beat %u of a %u-beat burst", beat[5], b.beats_done + 1, b.len + 1);
    b.beats_done++;
    if (last) {
      b.ready_cycle = tb_.cycle + 1 + tb_.rnd(response_delay_max);
      pick_resp(b, true);
      b_q_.push_back(b);
      aw_q_.pop_front();
      bursts_written++;
    }
  }

  if (fire_b_) {
    for (auto &byte : b_q_[b_cur_].staged) mem_[byte.first] = byte.second;
    b_q_.erase(b_q_.begin() + b_cur_);
    b_cur_ = -1;
    b_valid_ = false;
  }
  if (fire_ar_) {
    const std::vector<uint32_t> &p = hold_ar_.payload;
    Burst b;
    b.id = p[0];
    b.addr = addr_of(p);
    b.len = p[3];
    b.size = p[4];
    b.ready_cycle = tb_.cycle + 1 + tb_.rnd(response_delay_max);
    pick_resp(b, false);
    ar_q_.push_back(b);
  }
  if (fire_r_) {
    Burst &b = ar_q_[r_cur_];
    r_valid_ = false;
    if (b.beats_done == b.len) {
      ar_q_.erase(ar_q_.begin() + r_cur_);
      bursts_read++;
    } else {
      b.beats_done++;
      b.ready_cycle = tb_.cycle + 1 + tb_.rnd(beat_gap_max);
    }
    r_cur_ = -1;
  }
}

}  // namespace alp
