#include <algorithm>
#include <climits>

#include "alp_mesh_world.h"

namespace alp {

namespace {

// a flit that won the output before the router saw link-up fall still leaves,
// in the cycle of the fall or the next one
constexpr unsigned kLateFlitCycles = 2;

// a router lowers its link-up for recovery in the cycle after it sees the neighbor's fall,
// or in the one after that
constexpr unsigned kRecoveryCycles = 4;

void set_wide(VlWide<17> &v, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned b = 0; b < width; b++) {
    unsigned bit = lsb + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1)
      v[bit / 32] |= mask;
    else
      v[bit / 32] &= ~mask;
  }
}

uint64_t get_wide(const VlWide<17> &v, unsigned lsb, unsigned width) {
  uint64_t out = 0;
  for (unsigned b = 0; b < width; b++) out |= (uint64_t)((v[(lsb + b) / 32] >> ((lsb + b) % 32)) & 1) << b;
  return out;
}

Flit read_flit(const VlWide<17> &v, unsigned dir) {
  unsigned base = dir * kFlitBits;
  Flit f;
  f.lo = get_wide(v, base, 64);
  f.hi = get_wide(v, base + 64, 64);
  f.poison = (unsigned)get_wide(v, base + kFlitPoisonLsb, 2);
  f.vc = (unsigned)get_wide(v, base + kFlitVcLsb, 2);
  f.tail = get_wide(v, base + kFlitTailBit, 1);
  f.head = get_wide(v, base + kFlitHeadBit, 1);
  return f;
}

void write_flit(VlWide<17> &v, unsigned dir, const Flit &f) {
  unsigned base = dir * kFlitBits;
  set_wide(v, base, 64, f.lo);
  set_wide(v, base + 64, 64, f.hi);
  set_wide(v, base + kFlitPoisonLsb, 2, f.poison);
  set_wide(v, base + kFlitVcLsb, 2, f.vc);
  set_wide(v, base + kFlitTailBit, 1, f.tail);
  set_wide(v, base + kFlitHeadBit, 1, f.head);
}

}  // namespace

void Neighbors::configure(uint32_t up_mask) {
  for (int dir = 0; dir < 4; dir++) mode[dir] = ((up_mask >> dir) & 1) ? Mode::kUpNoCredit : Mode::kDown;
  uint32_t live = (uint32_t)plusarg_u64("mesh_live", 0);
  if (live) go_live(live);
}

void Neighbors::go_live(uint32_t live_mask) {
  if (!world) world = std::make_shared<MeshWorld>(tb_);
  for (unsigned dir = 0; dir < 4; dir++) {
    if ((live_mask >> dir) & 1) {
      mode[dir] = Mode::kLive;
    } else {
      world->link(dir).hold_down(true);
    }
  }
}

void Neighbors::drive() {
  Valp_cluster *d = tb_.dut;
  d->i_mesh_credit = 0;
  d->i_mesh_valid = 0;
  for (auto &word : d->i_mesh_flit.m_storage) word = 0;
  uint32_t up = 0;
  for (int dir = 0; dir < 4; dir++)
    if (mode[dir] == Mode::kUpNoCredit) up |= 1u << dir;
  d->i_mesh_link_up = up;
  d->i_bar_up = 0;
  d->i_bar_down = 0;
  d->i_bar_link_up = 0;
  if (world) world->drive();
}

// synchronous resets take effect at the first edge, so the rules are checked
// from the second cycle of a reset on, as the units see it after the reset
// latency. The mesh fabric is reset only by a reset of both, with its own
// pipeline of the same latency, so the mesh links keep running through a
// cluster reset alone. In a fabric reset the master port's
// BREADY and RREADY are free, as AXI asks only for VALID low in reset. The
// barrier tree is reset only while both resets are asserted, so its link-up
// must fall in a reset of both and keep its value through either alone.
void Neighbors::check() {
  Valp_cluster *d = tb_.dut;
  neighbor_up_history_ = neighbor_up_history_ << 8 | d->i_mesh_link_up;
  if (!tb_.powered_up()) {
    mesh_link_up_ = d->o_mesh_link_up;
    return;
  }
  for (int dir = 0; dir < 4; dir++) {
    bool valid = (d->o_mesh_valid >> dir) & 1;
    if (!valid) continue;
    flits_seen++;
    if (mode[dir] == Mode::kDown) tb_.error("mesh: flit sent on direction %d whose link is down", dir);
  }
  if (!tb_.mesh_rst_n && tb_.mesh_rst_cycles >= 2) {
    if (d->o_mesh_valid) tb_.error("reset: mesh flit sent while the mesh fabric is in reset");
    if (d->o_mesh_link_up) tb_.error("reset: mesh link up while the mesh fabric is in reset");
    if (d->o_mesh_credit) tb_.error("reset: mesh credits returned while the mesh fabric is in reset");
  }

  // a link-up falls only in the fabric's own reset, or for the recovery that follows a fall
  // of the neighbor's link-up, seen within the last cycles
  for (unsigned dir = 0; dir < 4; dir++) {
    bool was = (mesh_link_up_ >> dir) & 1, now = (d->o_mesh_link_up >> dir) & 1;
    if (!was || now) continue;
    link_up_falls++;
    bool neighbor_fell = false;
    for (unsigned back = 0; back < kRecoveryCycles; back++)
      neighbor_fell |= !((neighbor_up_history_ >> (8 * back + dir)) & 1);
    if (!tb_.unit_rst_n) link_up_falls_in_cluster_reset++;
    if (tb_.mesh_rst_n && !neighbor_fell)
      tb_.error("reset: mesh link-up toward %u fell outside a reset of both, with the neighbor's link-up high%s", dir,
                tb_.unit_rst_n ? "" : ", in a cluster reset");
  }
  mesh_link_up_ = d->o_mesh_link_up;

  if (!tb_.unit_rst_n && tb_.unit_rst_cycles >= 2) {
    if (d->o_irq) tb_.error("reset: interrupt raised while the cluster is in reset");
    if (d->o_lite_awready || d->o_lite_wready || d->o_lite_arready)
      tb_.error("reset: AXI4-Lite ready while the cluster is in reset");
  }
  if (!tb_.axi_rst_n && tb_.axi_rst_cycles >= 2) {
    struct {
      const char *name;
      unsigned active;
    } outputs[] = {{"o_lite_awready", d->o_lite_awready}, {"o_lite_wready", d->o_lite_wready},
                   {"o_lite_arready", d->o_lite_arready}, {"o_lite_bvalid", d->o_lite_bvalid},
                   {"o_lite_rvalid", d->o_lite_rvalid},   {"o_axi_awvalid", d->o_axi_awvalid},
                   {"o_axi_wvalid", d->o_axi_wvalid},     {"o_axi_arvalid", d->o_axi_arvalid}};
    for (auto &o : outputs)
      if (o.active) tb_.error("reset: %s asserted while the fabric is in reset", o.name);
  }
  bool both = !tb_.axi_rst_n && !tb_.unit_rst_n && std::min(tb_.axi_rst_cycles, tb_.unit_rst_cycles) >= 2;
  if (both && d->o_bar_link_up) tb_.error("reset: barrier link up in a reset of both");
  if (!tb_.axi_rst_n && tb_.unit_rst_n && bar_link_up_ && d->o_bar_link_up != bar_link_up_)
    tb_.error("reset: barrier link-up fell in a fabric reset alone");
  bar_link_up_ = d->o_bar_link_up;
  if (world) world->sample();
}

// link model

void MeshLink::send(const Packet &p) {
  if (p.empty()) return;
  queue_[p[0].vc].push_back(p);
}

bool MeshLink::idle() const {
  for (unsigned v = 0; v < kMeshVcs; v++)
    if (!queue_[v].empty() || !open_[v].empty() || !credit_due_[v].empty()) return false;
  return true;
}

// every queue empty and a credit on vc, so that the next packet goes out at once
bool MeshLink::can_send(unsigned vc) const {
  for (unsigned v = 0; v < kMeshVcs; v++)
    if (!queue_[v].empty()) return false;
  return tx_live_ && credits_[vc];
}

void MeshLink::hold_down(bool hold) {
  if (hold && !held_) {
    held_ = true;
    my_up_ = false;
    low_left_ = 0;
    saw_fall_ = false;
    link_lost(false);
  } else if (!hold && held_) {
    held_ = false;
  }
}

void MeshLink::go_down(unsigned low_cycles, unsigned after_flits) {
  if (after_flits) {
    armed_down_ = true;
    down_after_flits_ = after_flits;
    pending_low_ = low_cycles;
    return;
  }
  tb_.note("mesh: neighbor %u takes its link down for %u cycles", dir_, low_cycles);
  my_up_ = false;
  low_left_ = low_cycles;
  saw_fall_ = false;
  link_lost(false);
}

void MeshLink::restart(unsigned low_cycles, unsigned credit_wait) {
  tb_.note("mesh: neighbor %u resets, link-up low for %u cycles", dir_, low_cycles);
  my_up_ = false;
  low_left_ = low_cycles;
  saw_fall_ = false;
  restarting_ = true;
  restart_left_ = credit_wait;
  link_lost(false);
}

// everything in flight on the link is gone: packets cut while being sent to the
// cluster end in the cluster's router, partial packets from it end here
void MeshLink::link_lost(bool cluster_fell) {
  tx_live_ = false;
  for (unsigned v = 0; v < kMeshVcs; v++) {
    credits_[v] = 0;
    if (sent_in_packet_[v]) {
      Packet partial(queue_[v].front().begin(), queue_[v].front().begin() + (long)sent_in_packet_[v]);
      queue_[v].pop_front();
      sent_in_packet_[v] = 0;
      cut_out++;
      world_.cut_toward_cluster(dir_, partial, cluster_fell);
    }
    if (!open_[v].empty()) {
      cut_in++;
      world_.cut_from_cluster(dir_, open_[v]);
      open_[v].clear();
    }
    occupancy_[v] = 0;
    credit_due_[v].clear();
  }
}

void MeshLink::drive(Valp_cluster *d) {
  bool up = my_up_ && !held_;
  if (up) d->i_mesh_link_up |= (uint8_t)(1u << dir_);
  low_run_ = up ? 0 : low_run_ + 1;
  drove_up_ = up;

  for (unsigned v = 0; v < kMeshVcs; v++) {
    drive_credit_[v] = up && (!credit_hold[v] || credit_allow[v]) && !credit_due_[v].empty() &&
                       credit_due_[v].front() <= tb_.cycle;
    if (drive_credit_[v]) d->i_mesh_credit |= (uint16_t)(1u << (dir_ * kMeshVcs + v));
  }

  // an open packet keeps its VC busy, and the VC to send on is drawn among the ready ones
  drive_vc_ = -1;
  if (!up || !tx_live_ || tb_.rnd(100) < gap_percent) return;
  unsigned ready[kMeshVcs], n = 0;
  for (unsigned v = 0; v < kMeshVcs; v++)
    if (credits_[v] && !queue_[v].empty()) ready[n++] = v;
  if (!n) return;
  drive_vc_ = (int)ready[tb_.rnd(n)];
  const Flit &f = queue_[drive_vc_].front()[sent_in_packet_[drive_vc_]];
  d->i_mesh_valid |= (uint8_t)(1u << dir_);
  write_flit(d->i_mesh_flit, dir_, f);
}

void MeshLink::deliver(unsigned vc) {
  Packet p;
  p.swap(open_[vc]);
  world_.receive(dir_, p);
}

void MeshLink::sample(Valp_cluster *d) {
  bool valid = (d->o_mesh_valid >> dir_) & 1;
  unsigned credit = (d->o_mesh_credit >> (dir_ * kMeshVcs)) & 0xF;
  bool cluster_up = (d->o_mesh_link_up >> dir_) & 1;

  // our flit of this cycle is taken at the edge
  if (drive_vc_ >= 0) {
    unsigned v = (unsigned)drive_vc_;
    credits_[v]--;
    flits_out++;
    bool tail = queue_[v].front()[sent_in_packet_[v]].tail;
    if (++sent_in_packet_[v] == queue_[v].front().size() || tail) {
      world_.packet_taken(dir_, queue_[v].front());
      queue_[v].pop_front();
      sent_in_packet_[v] = 0;
    }
    drive_vc_ = -1;
    if (armed_down_ && --down_after_flits_ == 0) {
      armed_down_ = false;
      go_down(pending_low_);
    }
  }

  // the cluster's flit: it may use only credits returned before this cycle
  if (valid) {
    Flit f = read_flit(d->o_mesh_flit, dir_);
    flits_in++;
    if (!drove_up_ && low_run_ <= kLateFlitCycles) {
      late_flits++;
      tb_.note("mesh %u: flit %u cycles after link-up fell, dropped as by a neighbor in reset: %s", dir_, low_run_,
               describe(f).c_str());
    } else if (!drove_up_) {
      tb_.error("mesh %u: flit sent while the neighbor's link-up is low: %s", dir_, describe(f).c_str());
    } else {
      if (occupancy_[f.vc] >= kMeshVcDepth)
        tb_.error("mesh %u: flit on VC %u beyond the %u credits of the receiver", dir_, f.vc, kMeshVcDepth);
      occupancy_[f.vc]++;
      credit_due_[f.vc].push_back(tb_.cycle + 1 + tb_.rnd(credit_delay_max + 1));
      if (f.head && !open_[f.vc].empty()) {
        tb_.error("mesh %u: head flit on VC %u inside an open packet", dir_, f.vc);
        open_[f.vc].clear();
      }
      if (!f.head && open_[f.vc].empty()) {
        tb_.error("mesh %u: body flit on VC %u without a head: %s", dir_, f.vc, describe(f).c_str());
      } else {
        open_[f.vc].push_back(f);
        if (f.tail) deliver(f.vc);
      }
    }
  }
  for (unsigned v = 0; v < kMeshVcs; v++)
    if (drive_credit_[v]) {
      if (credit_hold[v] && credit_allow[v]) credit_allow[v]--;
      credit_due_[v].pop_front();
      if (occupancy_[v]) occupancy_[v]--;
      drive_credit_[v] = false;
    }

  // credits from the cluster, usable from the next cycle
  for (unsigned v = 0; v < kMeshVcs; v++) {
    if (!((credit >> v) & 1)) continue;
    if (!tx_live_) {
      credits_ignored++;
      continue;
    }
    if (++credits_[v] > kMeshVcDepth) {
      tb_.error("mesh %u: credit return on VC %u beyond the %u flits of the buffer", dir_, v, kMeshVcDepth);
      credits_[v] = kMeshVcDepth;
    }
  }

  // the cluster's link-up: a fall ends everything on the link, and sending
  // restarts from full credits once it is up again after a fall
  if (cluster_up_ && !cluster_up) {
    saw_fall_ = true;
    falls++;
    link_lost(true);
    restarting_ = false;
    if (my_up_) {
      my_up_ = false;
      low_left_ = fall_low_cycles ? fall_low_cycles : 2 + tb_.rnd(6);
    }
  }
  cluster_up_ = cluster_up;
  if (!my_up_ && !held_) {
    if (low_left_) low_left_--;
    if (!low_left_) my_up_ = true;
  }
  if (restarting_ && restart_left_) restart_left_--;
  if (!tx_live_ && my_up_ && !held_ && cluster_up && (saw_fall_ || (restarting_ && !restart_left_))) {
    restarting_ = false;
    tx_live_ = true;
    for (unsigned v = 0; v < kMeshVcs; v++) credits_[v] = kMeshVcDepth;
    went_live = tb_.cycle;
  }
}

}  // namespace alp
