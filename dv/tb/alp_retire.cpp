#include <algorithm>
#include <cctype>
#include <cstdio>
#include <cstring>

#include "alp_tb.h"
#include "verilated_syms.h"

namespace alp {

namespace {

constexpr uint32_t kCsrMbar = 0x7C0;
constexpr uint32_t kCsrMhartid = 0xF14;
constexpr unsigned kFpKey = 32;

uint32_t field(uint32_t insn, unsigned lsb, unsigned width) { return (insn >> lsb) & ((1u << width) - 1); }

// destination of an instruction that completes: none, integer or FP register
enum class Dest { kNone, kInt, kFp };

Dest destination(uint32_t insn) {
  uint32_t opcode = field(insn, 0, 7);
  uint32_t rd = field(insn, 7, 5);
  uint32_t funct3 = field(insn, 12, 3);
  uint32_t funct7 = field(insn, 25, 7);
  Dest integer = rd ? Dest::kInt : Dest::kNone;
  switch (opcode) {
    case 0x37:
    case 0x17:
    case 0x6F:
    case 0x67:
    case 0x13:
    case 0x1B:
    case 0x33:
    case 0x3B:
    case 0x03:
    case 0x2F:
      return integer;
    case 0x07:
    case 0x43:
    case 0x47:
    case 0x4B:
    case 0x4F:
      return Dest::kFp;
    case 0x73:
      return funct3 ? integer : Dest::kNone;
    case 0x53:
      switch (funct7 >> 2) {
        case 0x14:  // compares
        case 0x18:  // conversions to integer
        case 0x1C:  // fmv.x and fclass
          return integer;
        default:
          return Dest::kFp;
      }
    default:
      return Dest::kNone;
  }
}

// natural order, so that index 10 follows index 9
bool scope_less(const std::string &a, const std::string &b) {
  size_t i = 0, j = 0;
  while (i < a.size() && j < b.size()) {
    if (isdigit((unsigned char)a[i]) && isdigit((unsigned char)b[j])) {
      unsigned long x = strtoul(a.c_str() + i, nullptr, 10);
      unsigned long y = strtoul(b.c_str() + j, nullptr, 10);
      if (x != y) return x < y;
      while (i < a.size() && isdigit((unsigned char)a[i])) i++;
      while (j < b.size() && isdigit((unsigned char)b[j])) j++;
    } else {
      if (a[i] != b[j]) return a[i] < b[j];
      i++;
      j++;
    }
  }
  return a.size() - i < b.size() - j;
}

}  // namespace

uint64_t RetireMonitor::Signal::bits(unsigned lsb, unsigned width) const {
  uint64_t word = 0;
  switch (vltype) {
    case VLVT_UINT8:
      word = *static_cast<const uint8_t *>(data);
      break;
    case VLVT_UINT16:
      word = *static_cast<const uint16_t *>(data);
      break;
    case VLVT_UINT32:
      word = *static_cast<const uint32_t *>(data);
      break;
    case VLVT_UINT64:
      word = *static_cast<const uint64_t *>(data);
      break;
    case VLVT_WDATA: {
      const uint32_t *w = static_cast<const uint32_t *>(data);
      uint64_t v = 0;
      for (unsigned b = 0; b < width; b++) v |= (uint64_t)((w[(lsb + b) / 32] >> ((lsb + b) % 32)) & 1) << b;
      return v;
    }
    default:
      return 0;
  }
  word >>= lsb;
  return width >= 64 ? word : word & ((1ull << width) - 1);
}

// the thread's trace signals are public, so each thread instance appears as a
// scope; no hierarchy name of the top is assumed.
bool RetireMonitor::attach() {
  const VerilatedScopeNameMap *scopes = tb_.ctx->scopeNameMap();
  if (!scopes) return false;
  std::vector<std::string> names;
  for (const auto &entry : *scopes) {
    const VerilatedVarNameMap *vars = entry.second->varsp();
    if (vars && vars->count("trace_retire_valid")) names.push_back(entry.first);
  }
  std::sort(names.begin(), names.end(), scope_less);
  for (const auto &name : names) {
    const VerilatedScope *scope = scopes->at(name.c_str());
    Hart h;
    h.scope = name;
    h.hart_id = (int)harts_.size();
    bool ok = true;
    auto bind = [&](Signal &s, const char *var) {
      const VerilatedVar *v = scope->varFind(var);
      if (!v) {
        tb_.error("trace: %s has no %s", name.c_str(), var);
        ok = false;
        return;
      }
      s.data = v->datap();
      s.vltype = v->vltype();
    };
    bind(h.retire_valid, "trace_retire_valid");
    bind(h.retire_pc, "trace_retire_pc");
    bind(h.retire_insn, "trace_retire_insn");
    bind(h.retire_trap, "trace_retire_trap");
    bind(h.wb_valid, "trace_wb_valid");
    bind(h.wb_rd, "trace_wb_rd");
    bind(h.wb_fp, "trace_wb_fp");
    bind(h.wb_data, "trace_wb_data");
    bind(h.wb_poison, "trace_wb_poison");
    if (ok) harts_.push_back(h);
  }
  return !harts_.empty();
}

void RetireMonitor::set_participants(uint32_t mask, uint8_t preset) {
  participants_ = mask;
  for (auto &h : harts_) h.mbar = preset;
}

RetireMonitor::Hart *RetireMonitor::by_id(int id) {
  for (auto &h : harts_)
    if (h.hart_id == id) return &h;
  return nullptr;
}

uint64_t RetireMonitor::retired_total() const {
  uint64_t n = 0;
  for (const auto &h : harts_) n += h.retired;
  return n;
}

unsigned RetireMonitor::arrived(unsigned k, unsigned n) const {
  unsigned count = 0;
  for (const auto &h : harts_) count += h.arrivals[k] > n ? 1 : 0;
  return count;
}

unsigned RetireMonitor::released(unsigned k, unsigned n) const {
  unsigned count = 0;
  for (const auto &h : harts_) count += h.arrivals[k] > n + 1 || (h.arrivals[k] == n + 1 && !h.waiting[k]) ? 1 : 0;
  return count;
}

static int64_t sign_extend(uint64_t value, unsigned bits) { return (int64_t)(value << (64 - bits)) >> (64 - bits); }

// same-address order per thread: a load must return the bytes of the thread's
// own latest store to them. Bytes that an AMO, LR/SC or cbo.inval touched,
// bytes stored from a register that the trace has not shown written yet (the
// register files start from random values), and anything another thread may
// have written since a barrier release are unknown.
RetireMonitor::Expect RetireMonitor::memory_access(Hart &h, uint32_t insn, uint64_t pc) {
  Expect e;
  e.pc = pc;
  uint32_t opcode = field(insn, 0, 7), funct3 = field(insn, 12, 3);
  uint32_t rs1 = field(insn, 15, 5), rs2 = field(insn, 20, 5);
  uint64_t base = h.x[rs1];
  unsigned size = 1u << (funct3 & 3);
  auto forget = [&](uint64_t addr, unsigned bytes) {
    for (unsigned b = 0; b < bytes; b++) h.memory.erase(addr + b);
  };
  switch (opcode) {
    case 0x03:
    case 0x07: {
      if (!h.x_known[rs1]) break;
      e.addr = base + (uint64_t)sign_extend(insn >> 20, 12);
      for (unsigned b = 0; b < size; b++) {
        auto it = h.memory.find(e.addr + b);
        if (it == h.memory.end()) continue;
        e.value |= (uint64_t)it->second << (8 * b);
        e.mask |= 0xFFull << (8 * b);
      }
      e.check = order_check && e.mask;
      break;
    }
    case 0x23:
    case 0x27: {
      uint64_t addr = base + (uint64_t)sign_extend((field(insn, 25, 7) << 5) | field(insn, 7, 5), 12);
      bool fp = opcode == 0x27;
      uint64_t data = fp ? h.f[rs2] : h.x[rs2];
      bool poison = fp ? h.f_poison[rs2] : (rs2 && h.x_poison[rs2]);
      bool known = fp ? h.f_known[rs2] : h.x_known[rs2];
      if (poison || !known || !h.x_known[rs1]) {
        forget(addr, size);
        break;
      }
      for (unsigned b = 0; b < size; b++) h.memory[addr + b] = (uint8_t)(data >> (8 * b));
      break;
    }
    case 0x2F:
      if (h.x_known[rs1])
        forget(base, funct3 == 2 ? 4 : 8);
      else
        h.memory.clear();
      break;
    case 0x0F:
      if (funct3 == 2 && (insn >> 20) == 0) {
        if (h.x_known[rs1])
          forget(base & ~63ull, 64);
        else
          h.memory.clear();
      }
      break;
    default:
      break;
  }
  return e;
}

void RetireMonitor::check_load(Hart &h, const Expect &e, uint64_t value, bool poison) {
  if (!e.check || poison) return;
  loads_checked++;
  if ((value ^ e.value) & e.mask)
    tb_.error("order: hart %d load at %#llx from %#llx returned %#llx, its own last store left %#llx (mask %#llx)",
              h.hart_id, (unsigned long long)e.pc, (unsigned long long)e.addr, (unsigned long long)value,
              (unsigned long long)e.value, (unsigned long long)e.mask);
}

void RetireMonitor::barrier_write(Hart &h, uint64_t value) {
  for (unsigned k = 0; k < 4; k++) {
    unsigned a = h.arrivals[k];
    unsigned bit = 2 * k + (a % 2);
    bool was = (h.mbar >> bit) & 1;
    bool now = (value >> bit) & 1;
    if (!(was && !now)) continue;
    Episode &e = episodes_[{k, a}];
    e.arrived++;
    e.last_arrival = std::max(e.last_arrival, tb_.cycle);
    h.arrivals[k] = a + 1;
    h.waiting[k] = true;
    h.last_unreleased_read[k] = tb_.cycle;
  }
  h.mbar = value;
}

void RetireMonitor::barrier_read(Hart &h, uint64_t value) {
  for (unsigned k = 0; k < 4; k++) {
    if (!h.waiting[k]) continue;
    unsigned a = h.arrivals[k];
    unsigned bit = 2 * k + ((a - 1) % 2);
    if ((value >> bit) & 1) {
      h.last_unreleased_read[k] = tb_.cycle;
      continue;
    }
    h.waiting[k] = false;
    h.memory.clear();
    for (auto &p : harts_) {
      if (!((participants_ >> p.hart_id) & 1)) continue;
      if (p.arrivals[k] < a)
        tb_.error("barrier: hart %d passed barrier %u phase %u before hart %d arrived", h.hart_id, k, a - 1,
                  p.hart_id);
    }
    episodes_[{k, a - 1}].seen[h.hart_id] = {h.last_unreleased_read[k] + 1, tb_.cycle};
  }
}

void RetireMonitor::sample() {
  char line[160];
  std::vector<std::pair<Hart *, uint64_t>> reads;
  for (auto &h : harts_) {
    bool retire = h.retire_valid.bits(0, 1);
    unsigned wb_valid = (unsigned)h.wb_valid.bits(0, 2);
    if (!retire && !wb_valid) continue;
    uint64_t wdata[2] = {h.wb_data.bits(0, 64), h.wb_data.bits(64, 64)};
    unsigned wrd[2] = {(unsigned)h.wb_rd.bits(0, 5), (unsigned)h.wb_rd.bits(5, 5)};
    unsigned wfp[2] = {(unsigned)h.wb_fp.bits(0, 1), (unsigned)h.wb_fp.bits(1, 1)};
    unsigned wpoison[2] = {(unsigned)h.wb_poison.bits(0, 1), (unsigned)h.wb_poison.bits(1, 1)};
    bool port0 = wb_valid & 1;

    if (retire) {
      uint64_t pc = h.retire_pc.bits(0, 64);
      uint32_t insn = (uint32_t)h.retire_insn.bits(0, 32);
      bool trap = h.retire_trap.bits(0, 1);
      if (keep_logs) {
        snprintf(line, sizeof line, "%llu %c %016llx %08x\n", (unsigned long long)tb_.cycle, trap ? 'T' : 'R',
                 (unsigned long long)pc, insn);
        h.log += line;
      }
      if (trap) {
        h.traps++;
        if (port0) tb_.error("trace: hart %d wrote a register from a trapped instruction at %#llx", h.hart_id,
                             (unsigned long long)pc);
      } else {
        h.retired++;
        uint32_t opcode = field(insn, 0, 7), funct3 = field(insn, 12, 3), rs1 = field(insn, 15, 5);
        uint32_t rd = field(insn, 7, 5), csr = field(insn, 20, 12);
        Dest dest = destination(insn);
        unsigned fp = dest == Dest::kFp;
        bool in_order = port0 && wrd[0] == rd && wfp[0] == fp;
        Expect expect = memory_access(h, insn, pc);
        if (in_order) check_load(h, expect, wdata[0], wpoison[0]);
        if (dest != Dest::kNone && !in_order) {
          h.pending[fp * kFpKey + rd].push_back(expect);
          if (keep_logs) {
            snprintf(line, sizeof line, "%llu L %c%u\n", (unsigned long long)tb_.cycle, fp ? 'f' : 'x', rd);
            h.log += line;
          }
        }
        if (port0 && !in_order)
          tb_.error("trace: hart %d port 0 wrote %c%u for the instruction %08x at %#llx", h.hart_id,
                    wfp[0] ? 'f' : 'x', wrd[0], insn, (unsigned long long)pc);
        if (opcode == 0x73 && (funct3 & 3) && csr == kCsrMhartid && rs1 == 0 && in_order) {
          int id = (int)(wdata[0] & 31);
          if (h.hart_id != id && h.retired <= 2) {
            for (auto &other : harts_)
              if (&other != &h && other.hart_id == id) other.hart_id = h.hart_id;
            h.hart_id = id;
          }
        }
        if (opcode == 0x73 && (funct3 & 3) && csr == kCsrMbar) {
          uint64_t src = (funct3 & 4) ? rs1 : h.x[rs1];
          if (in_order && rd) reads.push_back({&h, wdata[0]});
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
    } else if (port0) {
      tb_.error("trace: hart %d port 0 wrote a register with no instruction retiring", h.hart_id);
    }

    for (unsigned p = 0; p < 2; p++) {
      if (!((wb_valid >> p) & 1)) continue;
      unsigned key = wfp[p] * kFpKey + wrd[p];
      if (p == 1) {
        auto it = h.pending.find(key);
        if (it == h.pending.end() || it->second.empty()) {
          tb_.error("trace: hart %d late write of %c%u with no instruction waiting for it", h.hart_id,
                    wfp[p] ? 'f' : 'x', wrd[p]);
        } else {
          check_load(h, it->second.front(), wdata[p], wpoison[p]);
          it->second.pop_front();
          if (it->second.empty()) h.pending.erase(it);
        }
      }
      if (wfp[p]) {
        h.f[wrd[p]] = wdata[p];
        h.f_poison[wrd[p]] = wpoison[p];
        h.f_known[wrd[p]] = true;
      } else if (wrd[p]) {
        h.x[wrd[p]] = wdata[p];
        h.x_poison[wrd[p]] = wpoison[p];
        h.x_known[wrd[p]] = true;
      }
      if (keep_logs) {
        snprintf(line, sizeof line, "%llu W%u %c%u %016llx%s\n", (unsigned long long)tb_.cycle, p,
                 wfp[p] ? 'f' : 'x', wrd[p], (unsigned long long)wdata[p], wpoison[p] ? " P" : "");
        h.log += line;
      }
    }
  }
  for (auto &r : reads) barrier_read(*r.first, r.second);
}

void RetireMonitor::cluster_reset() {
  for (auto &h : harts_) {
    h.pending.clear();
    h.memory.clear();
    for (unsigned r = 0; r < 32; r++) {
      h.x_known[r] = r == 0;
      h.f_known[r] = false;
    }
    for (unsigned k = 0; k < 4; k++) h.waiting[k] = false;
  }
}

// every load, FPU and divide result that retired pending has been written
void RetireMonitor::finish() {
  for (auto &h : harts_) {
    for (auto &p : h.pending)
      if (!p.second.empty())
        tb_.error("trace: hart %d still waits for %zu result(s) of %c%u after the stop", h.hart_id, p.second.size(),
                  p.first >= kFpKey ? 'f' : 'x', p.first % kFpKey);
  }
  for (auto &h : harts_)
    for (auto &g : harts_)
      if (&h != &g && h.hart_id == g.hart_id) tb_.error("trace: two thread scopes name hart %d", h.hart_id);

  unsigned members = (unsigned)__builtin_popcount(participants_);
  for (auto &entry : episodes_) {
    Episode &e = entry.second;
    if (e.arrived != members || e.seen.size() != members) continue;
    uint64_t high = 0, low = 0;
    for (auto &s : e.seen) {
      high = std::max(high, s.second.second);
      low = std::max(low, std::max(s.second.first, e.last_arrival));
    }
    int up = (int)(high - e.last_arrival);
    int lo = (int)(low - e.last_arrival);
    if (up > worst_barrier_release) {
      worst_barrier_detail.clear();
      char text[96];
      snprintf(text, sizeof text, "barrier %u phase %u, last arrival at cycle %llu:", entry.first.first,
               entry.first.second, (unsigned long long)e.last_arrival);
      worst_barrier_detail = text;
      for (auto &s : e.seen) {
        snprintf(text, sizeof text, " %d:%lld..%lld", s.first, (long long)(s.second.first - e.last_arrival),
                 (long long)(s.second.second - e.last_arrival));
        worst_barrier_detail += text;
      }
    }
    worst_barrier_release = std::max(worst_barrier_release, up);
    worst_barrier_release_low = std::max(worst_barrier_release_low, lo);
    barrier_episodes++;
  }
}

void RetireMonitor::write_logs(const std::string &dir) {
  for (auto &h : harts_) {
    char name[64];
    snprintf(name, sizeof name, "/hart%02d.log", h.hart_id);
    FILE *f = fopen((dir + name).c_str(), "w");
    if (!f) {
      tb_.error("trace: cannot write %s%s", dir.c_str(), name);
      continue;
    }
    fputs(h.log.c_str(), f);
    fclose(f);
  }
}

}  // namespace alp
