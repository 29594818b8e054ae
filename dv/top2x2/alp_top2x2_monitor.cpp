#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <tuple>

#include "alp_top2x2_tb.h"
#include "verilated_syms.h"

namespace mesh {

namespace {

constexpr uint32_t kCsrMbar = 0x7C0;
constexpr uint32_t kCsrMhartid = 0xF14;
constexpr uint32_t kOpSystem = 0x73;

uint32_t field(uint32_t insn, unsigned lsb, unsigned width) { return (insn >> lsb) & ((1u << width) - 1); }

// the wrapper names its clusters g_cluster[c]; the simulator writes the index
// between __BRA__ and __KET__
int cluster_of(const std::string &scope) {
  size_t at = scope.find("g_cluster");
  if (at == std::string::npos) return -1;
  size_t digit = scope.find_first_of("0123456789", at);
  if (digit == std::string::npos) return -1;
  return atoi(scope.c_str() + digit);
}

}  // namespace

uint64_t Monitor::Signal::bits(unsigned lsb, unsigned width) const {
  switch (vltype) {
    case VLVT_UINT8:
      return get_bits(*static_cast<const uint8_t *>(data), lsb, width);
    case VLVT_UINT16:
      return get_bits(*static_cast<const uint16_t *>(data), lsb, width);
    case VLVT_UINT32:
      return get_bits(*static_cast<const uint32_t *>(data), lsb, width);
    case VLVT_UINT64:
      return get_bits(*static_cast<const uint64_t *>(data), lsb, width);
    case VLVT_WDATA: {
      const uint32_t *w = static_cast<const uint32_t *>(data);
      uint64_t v = 0;
      for (unsigned b = 0; b < width; b++) v |= (uint64_t)((w[(lsb + b) / 32] >> ((lsb + b) % 32)) & 1) << b;
      return v;
    }
    default:
      return 0;
  }
}

// every thread's trace signals are public and show up as one scope each
bool Monitor::attach() {
  const VerilatedScopeNameMap *scopes = tb_.ctx->scopeNameMap();
  if (!scopes) return false;
  for (const auto &entry : *scopes) {
    const VerilatedVarNameMap *vars = entry.second->varsp();
    if (!vars || !vars->count("trace_retire_valid")) continue;
    int cluster = cluster_of(entry.first);
    if (cluster < 0 || cluster >= (int)kClusters) {
      tb_.error("trace: scope %s is in no cluster", entry.first);
      continue;
    }
    Hart h;
    h.scope = entry.first;
    h.cluster = (unsigned)cluster;
    bool ok = true;
    auto bind = [&](Signal &s, const char *var) {
      const VerilatedVar *v = entry.second->varFind(var);
      if (!v) {
        tb_.error("trace: %s has no %s", entry.first, var);
        ok = false;
        return;
      }
      s.data = v->datap();
      s.vltype = v->vltype();
    };
    bind(h.retire_valid, "trace_retire_valid");
    bind(h.retire_insn, "trace_retire_insn");
    bind(h.retire_trap, "trace_retire_trap");
    bind(h.wb_valid, "trace_wb_valid");
    bind(h.wb_rd, "trace_wb_rd");
    bind(h.wb_fp, "trace_wb_fp");
    bind(h.wb_data, "trace_wb_data");
    if (ok) harts_.push_back(h);
  }
  return !harts_.empty();
}

unsigned Monitor::harts_in(unsigned cluster) const {
  unsigned n = 0;
  for (const auto &h : harts_) n += h.cluster == cluster;
  return n;
}

void Monitor::participate(unsigned barrier, unsigned cluster, uint32_t threads, bool global) {
  participants_[barrier][cluster] = threads;
  global_[barrier] = global;
}

// a started thread holds the preset value and keeps its arrival count, which
// the phase it joins at must match
void Monitor::restart(unsigned cluster, uint8_t preset) {
  for (auto &h : harts_) {
    if (h.cluster != cluster) continue;
    h.mbar = preset;
    for (unsigned k = 0; k < kBarriers; k++) h.waiting[k] = false;
  }
}

// software restarts a barrier from phase 0 in every cluster: the arrival counts
// and the episodes seen so far no longer apply
void Monitor::restart_barrier(unsigned barrier) {
  for (auto &h : harts_) {
    h.arrivals[barrier] = 0;
    h.waiting[barrier] = false;
  }
  for (auto it = episodes_.begin(); it != episodes_.end();)
    it = std::get<0>(it->first) == barrier ? episodes_.erase(it) : std::next(it);
}

bool Monitor::member(unsigned barrier, const Hart &h) const {
  return h.thread >= 0 && ((participants_[barrier][h.cluster] >> h.thread) & 1);
}

int Monitor::group(unsigned barrier, const Hart &h) const { return global_[barrier] ? -1 : (int)h.cluster; }

unsigned Monitor::members(unsigned barrier, int grp) const {
  unsigned n = 0;
  for (unsigned c = 0; c < kClusters; c++)
    if (grp < 0 || (unsigned)grp == c) n += (unsigned)__builtin_popcount(participants_[barrier][c]);
  return n;
}

unsigned Monitor::arrived(unsigned barrier, unsigned cluster, unsigned phase) const {
  unsigned n = 0;
  for (const auto &h : harts_)
    if (h.cluster == cluster && h.arrivals[barrier] > phase) n++;
  return n;
}

unsigned Monitor::released_reads(unsigned barrier) const { return released_[barrier]; }

// an arrival clears the current-phase bit of the barrier
void Monitor::barrier_write(Hart &h, uint64_t value) {
  for (unsigned k = 0; k < kBarriers; k++) {
    unsigned a = h.arrivals[k];
    unsigned bit = 2 * k + (a % 2);
    bool was = (h.mbar >> bit) & 1;
    bool now = (value >> bit) & 1;
    if (!(was && !now)) continue;
    if (!member(k, h)) tb_.error("barrier: cluster %u thread %d arrived at barrier %u without taking part", h.cluster,
                                 h.thread, k);
    Episode &e = episodes_[std::make_tuple(k, group(k, h), a)];
    e.arrived++;
    if (tb_.cycle >= e.last_arrival) {
      e.last_arrival = tb_.cycle;
      e.last_cluster = h.cluster;
    }
    h.arrivals[k] = a + 1;
    h.waiting[k] = true;
    h.last_unreleased_read[k] = tb_.cycle;
  }
  h.mbar = value;
}

// a read that shows the current bit low passes the phase
void Monitor::barrier_read(Hart &h, uint64_t value) {
  for (unsigned k = 0; k < kBarriers; k++) {
    if (!h.waiting[k]) continue;
    unsigned a = h.arrivals[k];
    unsigned bit = 2 * k + ((a - 1) % 2);
    if ((value >> bit) & 1) {
      h.last_unreleased_read[k] = tb_.cycle;
      continue;
    }
    h.waiting[k] = false;
    released_[k]++;
    for (auto &p : harts_) {
      if (!member(k, p) || group(k, p) != group(k, h)) continue;
      if (p.arrivals[k] < a)
        tb_.error("barrier: cluster %u thread %d passed barrier %u phase %u before cluster %u thread %d arrived",
                  h.cluster, h.thread, k, a - 1, p.cluster, p.thread);
    }
    episodes_[std::make_tuple(k, group(k, h), a - 1)].seen[key(h)] = {h.last_unreleased_read[k] + 1, tb_.cycle};
  }
}

void Monitor::sample() {
  std::vector<std::pair<Hart *, uint64_t>> reads;
  for (auto &h : harts_) {
    if (!tb_.rst_n[h.cluster]) continue;
    bool retire = h.retire_valid.bits(0, 1);
    unsigned wb_valid = (unsigned)h.wb_valid.bits(0, 2);
    if (!retire && !wb_valid) continue;
    uint64_t wdata[2] = {h.wb_data.bits(0, 64), h.wb_data.bits(64, 64)};
    unsigned wrd[2] = {(unsigned)h.wb_rd.bits(0, 5), (unsigned)h.wb_rd.bits(5, 5)};
    unsigned wfp[2] = {(unsigned)h.wb_fp.bits(0, 1), (unsigned)h.wb_fp.bits(1, 1)};
    bool port0 = wb_valid & 1;

    if (retire && !h.retire_trap.bits(0, 1)) {
      uint32_t insn = (uint32_t)h.retire_insn.bits(0, 32);
      uint32_t opcode = field(insn, 0, 7), funct3 = field(insn, 12, 3), rs1 = field(insn, 15, 5);
      uint32_t rd = field(insn, 7, 5), csr = field(insn, 20, 12);
      bool csr_op = opcode == kOpSystem && (funct3 & 3);
      bool own_result = port0 && wrd[0] == rd && !wfp[0];
      if (csr_op && csr == kCsrMhartid && own_result && h.thread < 0) h.thread = (int)(wdata[0] & 31);
      if (csr_op && csr == kCsrMbar) {
        uint64_t src = (funct3 & 4) ? rs1 : h.x[rs1];
        if (own_result && rd) reads.push_back({&h, wdata[0]});
        uint64_t value = h.mbar;
        switch (funct3 & 3) {
          case 1:
            value = src;
            break;
          case 2:
            if (rs1) value |= src;
            break;
          default:
            if (rs1) value &= ~src;
            break;
        }
        if (value != h.mbar) barrier_write(h, value & 0xFF);
      }
    }

    for (unsigned p = 0; p < 2; p++)
      if (((wb_valid >> p) & 1) && !wfp[p] && wrd[p]) h.x[wrd[p]] = wdata[p];
  }
  for (auto &r : reads) barrier_read(*r.first, r.second);
}

// release figures over the episodes that every member arrived at and left
void Monitor::finish() {
  for (auto &h : harts_)
    if (h.thread < 0 && (participants_[0][h.cluster] || participants_[1][h.cluster]))
      tb_.note("trace: %s never read mhartid", h.scope.c_str());
  for (auto &entry : episodes_) {
    unsigned k = std::get<0>(entry.first);
    int grp = std::get<1>(entry.first);
    Episode &e = entry.second;
    unsigned n = members(k, grp);
    if (e.arrived != n || e.seen.size() != n) continue;
    uint64_t high = 0, low = 0;
    for (auto &s : e.seen) {
      high = std::max(high, s.second.second);
      low = std::max(low, std::max(s.second.first, e.last_arrival));
    }
    int up = (int)(high - e.last_arrival);
    int lo = (int)(low - e.last_arrival);
    auto add = [&](Figure &f) {
      if (up > f.high) {
        char text[128];
        snprintf(text, sizeof text, "barrier %u phase %u, last arrival in cluster %u at cycle %llu", k,
                 std::get<2>(entry.first), e.last_cluster, (unsigned long long)e.last_arrival);
        f.worst = text;
        for (auto &seen : e.seen) {
          snprintf(text, sizeof text, " %u.%u:%lld..%lld", seen.first / 32, seen.first % 32,
                   (long long)(seen.second.first - e.last_arrival), (long long)(seen.second.second - e.last_arrival));
          f.worst += text;
        }
      }
      f.high = std::max(f.high, up);
      f.low = std::max(f.low, lo);
      f.episodes++;
    };
    if (grp < 0) {
      add(global_release);
      add(global_by_last_cluster[e.last_cluster]);
    } else {
      add(local_release);
    }
  }
}

}  // namespace mesh
