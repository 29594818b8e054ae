#include "alp_scoreboard.h"

// The model declares its own alp::Config, which differs from the harness's. Its sources are
// compiled into this file under another namespace, so the two types never meet in one program.
#define alp alp_ref
#include "../model/alp_model_ecc.cpp"
#include "../model/alp_model_types.cpp"
#include "../model/alp_model_place.cpp"
#include "../model/alp_model_mem.cpp"
#undef alp

#include <cinttypes>
#include <cstdio>
#include <map>
#include <memory>
#include <optional>
#include <tuple>

#include "svdpi.h"

namespace alp::scoreboard {

namespace {

namespace ref = ::alp_ref;

constexpr unsigned kUnitResetLatency = 2;

enum class Walk { kNone, kPartition, kFlush };

struct Pending {
  ref::Request req;
  ref::Expect expect;
  Walk walk = Walk::kNone;
};

// a register write that a read may see: open until its response, maybe when a fabric reset
// cut its response, so that it may or may not have been performed
struct RegWrite {
  uint64_t serial = 0;
  uint32_t value = 0;
  uint64_t accept = 0;
  uint64_t done = 0;
  bool open = true;
  bool maybe = false;
};

struct LiteWrite {
  uint32_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0;
  uint64_t serial = 0;
  uint64_t accept = 0;
  bool cut = false;
};

// A block command of kind 1 or 2 writes its rows between its acceptance and its completion.
// The completion is known from a read of BLK_DONE or BLK_STATUS that shows it.
struct BlockWrite {
  unsigned tag = 0;
  int target = -1;
  uint32_t offset = 0;
  uint64_t answered = 0;
  uint64_t closed = 0;
  bool open = true;
};

struct LiteRead {
  uint32_t addr = 0;
  uint64_t accept = 0;
  ref::ValueSet before;
  bool cut = false;
};

struct CtrlAccess {
  bool write = false;
  unsigned op = 0;
  unsigned size = 0;
  unsigned id = 0;
  uint32_t reg = 0;
  uint32_t value = 0;
  uint64_t accept = 0;
  uint64_t serial = 0;
};

struct Instance {
  std::string path;
  unsigned cluster = 0;
  ref::Config build;
  ref::Config cfg;
  std::unique_ptr<ref::MemModel> model;
  uint64_t cycle = 0;
  bool in_reset = true;
  uint64_t rst_history = 0;
  std::vector<std::optional<ref::Request>> entered;
  // data answers by slice, source, slot and generation; acknowledgments by slice and source
  std::map<std::tuple<unsigned, unsigned, unsigned, unsigned>, std::deque<Pending>> loads;
  std::map<std::pair<unsigned, unsigned>, std::deque<Pending>> acks;
  // home slice and requesting threads of every line reached through a shared tag
  std::map<uint32_t, unsigned> home;
  std::map<uint32_t, uint64_t> home_threads;
  std::deque<std::pair<uint32_t, uint64_t>> lite_addr;
  std::deque<std::pair<uint32_t, uint8_t>> lite_data;
  std::deque<LiteWrite> lite_writes;
  std::deque<LiteRead> lite_reads;
  std::deque<CtrlAccess> ctrl_open;
  std::map<uint32_t, std::deque<RegWrite>> regs;
  uint64_t reg_serial = 0;
  unsigned next_tag = 0;
  bool tag_unknown = false;
  std::deque<BlockWrite> blocks;
  Totals totals;
  unsigned reported = 0;
};

std::vector<Instance> instances_;
std::function<void(const std::string &)> sink_;
std::function<void(const Access &)> watch_;
std::function<void(const Access &)> kill_watch_;
std::function<void(const CtrlWrite &)> ctrl_watch_;

constexpr unsigned kReportLimit = 20;
constexpr uint32_t kWindowBit = 1u << 21;
constexpr uint32_t kRegBankDefect = 0x030;
constexpr uint32_t kRegQuadDefect = 0x034;

void report(Instance &inst, const std::string &text) {
  inst.reported++;
  std::string line = "cluster " + std::to_string(inst.cluster) + " cycle " + std::to_string(inst.cycle) + ": " + text;
  if (sink_) {
    sink_(line);
  } else if (inst.reported <= kReportLimit) {
    std::printf("ERROR scoreboard %s\n", line.c_str());
  }
}

void restart(Instance &inst) {
  inst.model = std::make_unique<ref::MemModel>(inst.cfg);
  inst.entered.assign(inst.build.num_slices, std::nullopt);
  inst.loads.clear();
  inst.acks.clear();
  inst.home.clear();
  inst.home_threads.clear();
}

unsigned source_key(const ref::Source &src) { return src.key(); }

// the slice that a local thread's request must reach, and the line that only one slice may hold
void check_route(Instance &inst, unsigned slice, const ref::Request &req) {
  if (req.space != ref::Space::kMem && req.space != ref::Space::kScratch && req.space != ref::Space::kSliceReg) {
    report(inst, "request of space " + std::to_string(unsigned(req.space)) + " at slice " + std::to_string(slice) +
                     ": " + ref::to_string(req));
    return;
  }
  unsigned tag = (req.addr >> 21) & 31;
  uint32_t offset = req.addr & ref::kOffsetMask;
  if (!req.src.mesh) {
    ref::Placement p = ref::place(inst.cfg, req.src.id, req.addr, req.size);
    if (p.misaligned) {
      return;
    }
    inst.totals.routing_checked++;
    if (p.fault || p.target != ref::Target::kSlice) {
      report(inst, "an access that the decoder refuses reached slice " + std::to_string(slice) + ": " +
                       ref::to_string(req));
      return;
    }
    if (p.slice != slice || p.space != req.space) {
      report(inst, "thread " + std::to_string(req.src.id) + " reached slice " + std::to_string(slice) +
                       ", expected slice " + std::to_string(p.slice) + ": " + ref::to_string(req));
    }
    tag = p.tag;
    offset = p.offset;
  }
  if (req.space != ref::Space::kMem || tag == 0) {
    return;
  }
  uint32_t key = (tag << 21) | (offset & ~(ref::kLineBytes - 1));
  auto [it, fresh] = inst.home.emplace(key, slice);
  if (fresh) {
    inst.totals.shared_lines++;
  } else if (it->second != slice) {
    report(inst, "tag " + std::to_string(tag) + " line " + std::to_string(offset / ref::kLineBytes) +
                     " reached slice " + std::to_string(slice) + " after slice " + std::to_string(it->second));
  }
  if (!req.src.mesh) {
    uint64_t &threads = inst.home_threads[key];
    uint64_t before = threads;
    threads |= uint64_t{1} << (req.src.id & 31);
    if (before != threads && before != 0 && (before & (before - 1)) == 0) {
      inst.totals.shared_lines_many_threads++;
    }
  }
}

Access access_of(const Instance &inst, unsigned slice, const ref::Request &req) {
  Access a;
  a.cluster = inst.cluster;
  a.slice = slice;
  a.op = unsigned(req.op);
  a.size = req.size;
  a.space = unsigned(req.space);
  a.addr = req.addr;
  a.wdata = req.wdata;
  a.mesh = req.src.mesh;
  a.source = req.src.id;
  a.cycle = req.cycle;
  return a;
}

void apply(Instance &inst, unsigned slice, const ref::Request &req) {
  check_route(inst, slice, req);
  if (watch_) {
    watch_(access_of(inst, slice, req));
  }
  Pending p;
  p.req = req;
  p.expect = inst.model->apply(slice, req);
  if (req.space == ref::Space::kSliceReg && req.op == ref::Op::kStore && req.size >= ref::kSizeW) {
    uint32_t reg = req.addr & 0xFFF;
    p.walk = reg == ref::kRegPartition ? Walk::kPartition : reg == ref::kRegFlush ? Walk::kFlush : Walk::kNone;
  }
  inst.totals.applied++;
  if (!p.expect.checked) {
    inst.totals.unchecked++;
  }
  unsigned key = source_key(req.src);
  if (p.expect.ack) {
    inst.acks[{slice, key}].push_back(p);
  } else {
    inst.loads[{slice, key, req.slot, req.gen}].push_back(p);
  }
}

void retire_pending(Instance &inst, unsigned slice, const Pending &p) {
  inst.model->answered(slice, p.req);
  if (p.walk == Walk::kPartition) {
    inst.model->walker_done(slice, true);
  } else if (p.walk == Walk::kFlush) {
    inst.model->walker_done(slice, false);
  }
  inst.totals.answered++;
}

void answer(Instance &inst, unsigned slice, const ref::Response &rsp) {
  unsigned key = source_key(rsp.dst);
  std::string why;
  if (!rsp.ack) {
    auto it = inst.loads.find({slice, key, rsp.slot, rsp.gen});
    if (it == inst.loads.end() || it->second.empty()) {
      report(inst, "slice " + std::to_string(slice) + " answered without a request: " + ref::to_string(rsp));
      return;
    }
    Pending p = it->second.front();
    it->second.pop_front();
    if (it->second.empty()) {
      inst.loads.erase(it);
    }
    if (!p.expect.matches(rsp, p.req, &why)) {
      report(inst, "slice " + std::to_string(slice) + " " + ref::to_string(p.req) + " -> " + ref::to_string(rsp) +
                       ": " + why);
    }
    retire_pending(inst, slice, p);
    return;
  }

  // acknowledgments of one source may come in any order across lines, so take the oldest that fits
  auto it = inst.acks.find({slice, key});
  if (it == inst.acks.end() || it->second.empty()) {
    report(inst, "slice " + std::to_string(slice) + " acknowledged without a request: " + ref::to_string(rsp));
    return;
  }
  auto &queue = it->second;
  auto pick = queue.end();
  for (auto q = queue.begin(); q != queue.end(); ++q) {
    if (q->expect.matches(rsp, q->req, nullptr)) {
      pick = q;
      break;
    }
  }
  if (pick == queue.end()) {
    queue.front().expect.matches(rsp, queue.front().req, &why);
    report(inst, "slice " + std::to_string(slice) + " acknowledgment " + ref::to_string(rsp) +
                     " fits no open request, oldest " + ref::to_string(queue.front().req) + ": " + why);
    pick = queue.begin();
  }
  Pending p = *pick;
  queue.erase(pick);
  if (queue.empty()) {
    inst.acks.erase(it);
  }
  retire_pending(inst, slice, p);
}

// registers
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegConfig = 0x004;
constexpr uint32_t kRegBootPc = 0x008;
constexpr uint32_t kRegMemStatus = 0x00C;
constexpr uint32_t kRegRunning = 0x018;
constexpr uint32_t kRegStopped = 0x01C;
constexpr uint32_t kRegMsip = 0x028;
constexpr uint32_t kRegBarScope = 0x040;
constexpr uint32_t kRegTickPeriod = 0x048;
constexpr uint32_t kRegIrqEnable = 0x050;
constexpr uint32_t kRegIrqStatus = 0x054;
constexpr uint32_t kRegBlkCmdLo = 0x0A0;
constexpr uint32_t kRegBlkCmdHi = 0x0A4;
constexpr uint32_t kRegBlkStatus = 0x0A8;
constexpr uint32_t kRegBlkDone = 0x0AC;
constexpr uint32_t kRegBlkError = 0x0B0;
constexpr uint32_t kRegTraceCtrl = 0x0C0;
constexpr uint32_t kRegTraceMask = 0x0C4;
constexpr uint32_t kRegTraceStatus = 0x0C8;
constexpr uint32_t kRegTraceWptr = 0x0CC;
constexpr uint32_t kRegTraceRptr = 0x0D4;
constexpr uint32_t kRegTraceDataHi = 0x0DC;
constexpr uint32_t kTracePtrMask = 0x3FF;
constexpr uint32_t kIrqBits = 0x3F;
constexpr uint32_t kRegMailbox = 0x100;
constexpr uint32_t kMailboxes = 32;
constexpr uint32_t kClusterMagic = 0x414C0101;
constexpr size_t kRegHistory = 64;
constexpr uint32_t kBlockBytes = 1024;
constexpr uint64_t kBlockHistory = 200000;

// registers whose value is the last write: reset value and the bits a read returns
struct Stored {
  uint32_t reset;
  uint32_t mask;
};

std::optional<Stored> stored(uint32_t reg) {
  if (reg >= kRegMailbox && reg < kRegMailbox + 4 * kMailboxes) {
    return Stored{0, 0xFFFFFFFF};
  }
  switch (reg) {
    case kRegBootPc: return Stored{0x80000000, 0xFFFFFFFF};
    case kRegBankDefect: return Stored{0, 0xFF};
    case kRegQuadDefect: return Stored{0, 0xFF};
    case kRegBarScope: return Stored{0, 0xF};
    case kRegTickPeriod: return Stored{0x1000, 0xFFFFFFFF};
    case kRegIrqEnable: return Stored{0, kIrqBits};
    case kRegBlkCmdLo: return Stored{0, 0xFFFFFFFF};
    default: return std::nullopt;
  }
}

// write-only registers and offsets without a register
bool reads_zero(uint32_t reg) {
  static const uint32_t kWriteOnly[] = {0x010, 0x014, 0x020, 0x024, 0x044};
  for (uint32_t r : kWriteOnly) {
    if (reg == r) {
      return true;
    }
  }
  return reg == 0x02C || reg == 0x04C || (reg >= 0x058 && reg < 0x080) || reg == 0x098 || reg == 0x09C ||
         (reg >= 0x0B4 && reg < kRegTraceCtrl) || (reg > kRegTraceDataHi && reg < kRegMailbox) ||
         reg >= kRegMailbox + 4 * kMailboxes;
}

uint32_t absent_bits(unsigned present) { return 0xFFu & ~((1u << present) - 1); }

RegWrite *find_write(Instance &inst, uint32_t reg, uint64_t serial) {
  auto it = inst.regs.find(reg);
  if (it == inst.regs.end()) {
    return nullptr;
  }
  for (RegWrite &w : it->second) {
    if (w.serial == serial) {
      return &w;
    }
  }
  return nullptr;
}

uint64_t open_write(Instance &inst, uint32_t reg, uint32_t value) {
  auto &history = inst.regs[reg];
  RegWrite w;
  w.serial = ++inst.reg_serial;
  w.value = value;
  w.accept = inst.cycle;
  history.push_back(w);
  if (history.size() > kRegHistory) {
    history.pop_front();
  }
  return w.serial;
}

void close_write(Instance &inst, uint32_t reg, uint64_t serial, bool performed) {
  auto it = inst.regs.find(reg);
  if (it == inst.regs.end()) {
    return;
  }
  for (auto w = it->second.begin(); w != it->second.end(); ++w) {
    if (w->serial != serial) {
      continue;
    }
    if (performed) {
      w->open = false;
      w->done = inst.cycle;
    } else {
      it->second.erase(w);
    }
    return;
  }
}

// A read is granted somewhere between its acceptance and its answer. It may return the value
// of any write that overlaps that span, or of a write finished before it that no later write
// is known to follow.
std::vector<uint32_t> candidates(const Instance &inst, uint32_t reg, const Stored &st, uint64_t accept) {
  std::vector<uint32_t> values;
  auto it = inst.regs.find(reg);
  static const std::deque<RegWrite> kNone;
  const std::deque<RegWrite> &history = it == inst.regs.end() ? kNone : it->second;
  bool settled = false;
  for (const RegWrite &w : history) {
    bool finished = !w.open && w.done < accept;
    if (!finished) {
      values.push_back(w.value);
      continue;
    }
    bool followed = false;
    for (const RegWrite &later : history) {
      followed |= !later.open && !later.maybe && later.done < accept && later.accept > w.done;
    }
    if (!followed) {
      values.push_back(w.value);
      settled |= !w.maybe;
    }
  }
  if (!settled) {
    values.push_back(st.reset);
  }
  return values;
}

// the rules of the register map for one read; empty when the value is allowed
std::string check_register(const Instance &inst, uint32_t reg, uint32_t value, uint64_t accept) {
  const ref::Config &b = inst.build;
  unsigned threads = b.num_quads * 4;
  uint32_t absent_threads = threads >= 32 ? 0 : ~((1u << threads) - 1);
  char text[160];
  auto fail = [&](const char *rule) {
    std::snprintf(text, sizeof text, "register %#x reads %#x: %s", reg, value, rule);
    return std::string(text);
  };
  if (reg == kRegId) {
    return value == kClusterMagic ? "" : fail("ID is a constant");
  }
  if (reg == kRegConfig) {
    uint32_t expect = b.num_quads | b.num_slices << 4 | b.num_banks << 8 | inst.cluster << 12;
    return value == expect ? "" : fail("CONFIG gives the sizes and the cluster id");
  }
  if (reads_zero(reg)) {
    return value == 0 ? "" : fail("write-only registers and unused offsets read 0");
  }
  if (reg == kRegMemStatus && (value & ~1u)) {
    return fail("bits beyond MEM_STATUS[0] read 0");
  }
  if (reg == kRegIrqStatus && (value & ~kIrqBits)) {
    return fail("bits beyond IRQ_STATUS[5:0] read 0");
  }
  // the trace registers follow the trace unit and the read pointer, so only their fields are
  // checked here; TRACE_LOST and TRACE_DATA may hold any value
  if (reg == kRegTraceCtrl && (value & ~0x7u)) {
    return fail("bits beyond TRACE_CTRL[2:0] read 0");
  }
  if (reg == kRegTraceMask && (value & absent_threads)) {
    return fail("absent threads read 0 in TRACE_MASK");
  }
  if (reg == kRegTraceStatus && (value & ~0xFu)) {
    return fail("bits beyond TRACE_STATUS[3:0] read 0");
  }
  if ((reg == kRegTraceWptr || reg == kRegTraceRptr) && (value & ~kTracePtrMask)) {
    return fail("a trace pointer has 10 bits");
  }
  if (reg >= kRegTraceCtrl && reg <= kRegTraceDataHi) {
    return "";
  }
  if (reg == kRegBlkStatus && ((value & ~0x17Fu) || ((value >> 4) & 7) > 4)) {
    return fail("BLK_STATUS holds a tag, 0 to 4 open commands and busy");
  }
  if ((reg == kRegBlkDone || reg == kRegBlkError) && (value >> 16)) {
    return fail("there are 16 tags");
  }
  if ((reg == kRegRunning || reg == kRegMsip) && (value & absent_threads)) {
    return fail("absent threads read 0");
  }
  if (reg == kRegStopped && (value & absent_threads) != absent_threads) {
    return fail("absent threads read stopped");
  }
  std::optional<Stored> st = stored(reg);
  if (!st) {
    return "";
  }
  uint32_t forced = reg == kRegBankDefect ? absent_bits(b.num_banks) : reg == kRegQuadDefect ? absent_bits(b.num_quads) : 0;
  std::string allowed;
  for (uint32_t v : candidates(inst, reg, *st, accept)) {
    uint32_t expect = (v & st->mask) | forced;
    if (value == expect) {
      return "";
    }
    std::snprintf(text, sizeof text, "%s%#x", allowed.empty() ? "" : ", ", expect);
    allowed += text;
  }
  return fail(("expected one of " + allowed).c_str());
}

// Block commands that write the banks past the slices. A command whose write response a fabric
// reset dropped may or may not have been accepted, so the tags are unknown from then on.
void block_command(Instance &inst, uint32_t high, bool maybe = false) {
  uint32_t low = 0;
  if (auto it = inst.regs.find(kRegBlkCmdLo); it != inst.regs.end() && !it->second.empty()) {
    low = it->second.back().value;
  }
  unsigned kind = high >> 30;
  uint32_t local = ((high >> 16) & 0x7FF) << 10;
  BlockWrite b;
  b.tag = maybe || inst.tag_unknown ? 16 : inst.next_tag;
  b.answered = inst.cycle;
  inst.next_tag = (inst.next_tag + 1) % 16;
  inst.tag_unknown |= maybe;
  if (kind == 1) {
    b.target = static_cast<int>(&inst - instances_.data());
    b.offset = local;
  } else if (kind == 2) {
    b.target = instance_by_cluster((low >> 26) & 0xF);
    b.offset = low & 0x1FFC00;
  }
  if (b.target < 0) {
    return;
  }
  forget(static_cast<unsigned>(b.target), b.offset, kBlockBytes);
  while (!inst.blocks.empty() && !inst.blocks.front().open && inst.blocks.front().closed + kBlockHistory < inst.cycle) {
    inst.blocks.pop_front();
  }
  inst.blocks.push_back(b);
}

// A read of BLK_DONE or BLK_STATUS granted after a command was written shows its completion.
// An idle BLK_STATUS read with no command write near it gives the next tag again.
void block_status_read(Instance &inst, uint32_t reg, uint32_t value, uint64_t accept) {
  if (reg == kRegBlkStatus && inst.tag_unknown && (value & 0x100) == 0) {
    bool quiet = true;
    if (auto it = inst.regs.find(kRegBlkCmdHi); it != inst.regs.end()) {
      for (const RegWrite &w : it->second) {
        quiet &= !w.open && w.done < accept;
      }
    }
    if (quiet) {
      inst.next_tag = value & 0xF;
      inst.tag_unknown = false;
    }
  }
  for (BlockWrite &b : inst.blocks) {
    if (!b.open || b.answered >= accept) {
      continue;
    }
    bool done = reg == kRegBlkDone ? b.tag < 16 && ((value >> b.tag) & 1) != 0 : (value & 0x100) == 0;
    if (done) {
      b.open = false;
      b.closed = inst.cycle;
    }
  }
}

// a window write that may have been performed before a block command's last row write
bool inside_block_write(const Instance &inst, uint32_t offset, uint64_t accept) {
  int self = static_cast<int>(&inst - instances_.data());
  for (const Instance &source : instances_) {
    for (const BlockWrite &b : source.blocks) {
      bool inside = b.target == self && offset >= b.offset && offset < b.offset + kBlockBytes;
      if (inside && (b.open || accept <= b.closed)) {
        return true;
      }
    }
  }
  return false;
}

void register_written(Instance &inst, uint32_t reg, uint32_t data) {
  if (reg == kRegBankDefect || reg == kRegQuadDefect) {
    // a new map moves every offset, so the model starts again from the new map
    if (reg == kRegBankDefect) {
      inst.cfg.bank_defect = static_cast<uint8_t>(data);
    } else {
      inst.cfg.quad_defect = static_cast<uint8_t>(data);
    }
    restart(inst);
  } else if (reg == kRegBlkCmdHi) {
    block_command(inst, data);
  }
}

void lite_write(Instance &inst, const LiteWrite &w, bool okay) {
  if (w.addr & kWindowBit) {
    if (!okay) {
      return;
    }
    uint32_t offset = w.addr & ref::kOffsetMask;
    unsigned half = offset & 4;
    if (inside_block_write(inst, offset, w.accept)) {
      // the engine may write the row after the window, with data the model does not know
      inst.model->forget(offset & ~7u);
    } else {
      inst.model->window_write(offset & ~7u, uint64_t{w.data} << (8 * half), static_cast<uint8_t>(w.strb << half));
    }
    inst.totals.window_writes++;
    return;
  }
  uint32_t reg = w.addr & 0xFFF;
  close_write(inst, reg, w.serial, okay);
  if (okay) {
    register_written(inst, reg, w.data);
  }
}

// a window read may return what the bank held when the read was accepted, what it holds now,
// or the data of a window write still waiting for its response
void window_read(Instance &inst, const LiteRead &r, uint32_t data, unsigned resp) {
  uint32_t offset = r.addr & ref::kOffsetMask;
  char text[200];
  if (offset & 3) {
    if (resp != 2 || data != 0) {
      std::snprintf(text, sizeof text, "unaligned window read at %#x answered %#x resp %u", offset, data, resp);
      report(inst, text);
    }
    return;
  }
  if (offset >= inst.cfg.mem_size()) {
    if (resp != 2) {
      std::snprintf(text, sizeof text, "window read at %#x, beyond MEM_SIZE, answered %u", offset, resp);
      report(inst, text);
    }
    inst.totals.window_reads++;
    return;
  }
  ref::ValueSet allowed = r.before;
  allowed.merge(inst.model->window_read(offset & ~7u));
  unsigned shift = 8 * (offset & 4);
  uint8_t known = static_cast<uint8_t>((0xFu << (offset & 4)) & ~allowed.wild()) >> (offset & 4);
  if (known == 0) {
    return;
  }
  uint32_t compare = 0;
  for (unsigned b = 0; b < 4; b++) {
    compare |= ((known >> b) & 1u) ? 0xFFu << (8 * b) : 0;
  }
  bool pending = false;
  for (const LiteWrite &w : inst.lite_writes) {
    pending |= (w.addr & kWindowBit) && (w.addr & ref::kOffsetMask & ~3u) == (offset & ~3u);
  }
  if (pending) {
    return;
  }
  inst.totals.window_reads++;
  bool ok = false;
  std::string seen;
  for (const ref::Value &v : allowed.values()) {
    ok |= v.poison ? resp == 2 : resp == 0 && ((static_cast<uint32_t>(v.data >> shift) ^ data) & compare) == 0;
    if (seen.size() < 80) {
      if (v.poison) {
        std::snprintf(text, sizeof text, "%sSLVERR", seen.empty() ? "" : ", ");
      } else {
        std::snprintf(text, sizeof text, "%s%#x", seen.empty() ? "" : ", ", static_cast<uint32_t>(v.data >> shift));
      }
      seen += text;
    }
  }
  if (!ok) {
    std::snprintf(text, sizeof text, "window read at %#x answered %#x resp %u, allowed ", offset, data, resp);
    report(inst, text + seen);
  }
}

void lite_read(Instance &inst, const LiteRead &r, uint32_t data, unsigned resp) {
  if (r.cut) {
    return;
  }
  if (r.addr & kWindowBit) {
    window_read(inst, r, data, resp);
    return;
  }
  uint32_t reg = r.addr & 0xFFF;
  char text[120];
  if (r.addr & 3) {
    if (resp != 2) {
      std::snprintf(text, sizeof text, "unaligned register read at %#x answered %u", r.addr, resp);
      report(inst, text);
    }
    return;
  }
  inst.totals.register_reads++;
  if (resp != 0) {
    std::snprintf(text, sizeof text, "register read at %#x answered %u", reg, resp);
    report(inst, text);
    return;
  }
  std::string why = check_register(inst, reg, data, r.accept);
  if (!why.empty()) {
    report(inst, "AXI4-Lite " + why);
  }
  if (reg == kRegBlkDone || reg == kRegBlkStatus) {
    block_status_read(inst, reg, data, r.accept);
  }
}

// a cluster reset returns every register to its reset value and cuts what was open
void registers_reset(Instance &inst) {
  inst.regs.clear();
  inst.next_tag = 0;
  inst.tag_unknown = false;
  inst.blocks.clear();
  inst.ctrl_open.clear();
  for (LiteRead &r : inst.lite_reads) {
    r.cut = true;
  }
  for (LiteWrite &w : inst.lite_writes) {
    w.cut = true;
  }
}

// the fabric reset drops every response the isolation stage still owed
void fabric_reset(Instance &inst) {
  inst.lite_addr.clear();
  inst.lite_data.clear();
  inst.lite_reads.clear();
  for (const LiteWrite &w : inst.lite_writes) {
    if (w.cut) {
      continue;
    }
    if (w.addr & kWindowBit) {
      inst.model->forget(w.addr & ref::kOffsetMask & ~7u);
    } else if (RegWrite *r = find_write(inst, w.addr & 0xFFF, w.serial)) {
      r->open = false;
      r->maybe = true;
      r->done = inst.cycle;
      if ((w.addr & 0xFFF) == kRegBlkCmdHi) {
        block_command(inst, w.data, true);
      }
    }
  }
  inst.lite_writes.clear();
}

// thread port of the control block: lw and sw only ever reach it
void ctrl_request(Instance &inst, const CtrlAccess &a) {
  auto op = static_cast<ref::Op>(a.op);
  bool cbo = op == ref::Op::kCboClean || op == ref::Op::kCboFlush || op == ref::Op::kCboInval;
  if (!cbo && (a.size != ref::kSizeW || (op != ref::Op::kLoad && op != ref::Op::kStore) || (a.reg & 3))) {
    char text[120];
    std::snprintf(text, sizeof text, "thread %u reached the control block with op %u size %u at %#x", a.id, a.op,
                  a.size, a.reg);
    report(inst, text);
  }
  CtrlAccess open = a;
  open.write = op == ref::Op::kStore;
  if (open.write && !cbo) {
    open.serial = open_write(inst, a.reg, a.value);
    if (ctrl_watch_) {
      ctrl_watch_(CtrlWrite{inst.cluster, a.id, a.reg, a.value});
    }
  }
  inst.ctrl_open.push_back(open);
}

void ctrl_response(Instance &inst, unsigned id, bool ack, uint64_t data, bool poison, bool err) {
  char text[160];
  if (inst.ctrl_open.empty()) {
    std::snprintf(text, sizeof text, "the control block answered thread %u without a request", id);
    report(inst, text);
    return;
  }
  CtrlAccess a = inst.ctrl_open.front();
  inst.ctrl_open.pop_front();
  if (a.id != id || a.write != ack) {
    std::snprintf(text, sizeof text, "the control block answered thread %u (ack %d) for a request of thread %u (op %u)",
                  id, ack, a.id, a.op);
    report(inst, text);
    return;
  }
  if (a.write) {
    bool refused = a.reg == kRegBankDefect || a.reg == kRegQuadDefect;
    if (refused && !err) {
      std::snprintf(text, sizeof text, "thread %u wrote defect map %#x and was not refused", id, a.reg);
      report(inst, text);
    }
    close_write(inst, a.reg, a.serial, !err);
    if (!err) {
      register_written(inst, a.reg, a.value);
    }
    return;
  }
  if (ref::Op(a.op) != ref::Op::kLoad || a.size != ref::kSizeW) {
    return;
  }
  inst.totals.thread_register_reads++;
  if (poison || err) {
    std::snprintf(text, sizeof text, "thread %u read of register %#x answered poison %d err %d", id, a.reg, poison, err);
    report(inst, text);
    return;
  }
  std::string why = check_register(inst, a.reg, static_cast<uint32_t>(data), a.accept);
  if (!why.empty()) {
    report(inst, "thread " + std::to_string(id) + " " + why);
  }
  if (a.reg == kRegBlkDone || a.reg == kRegBlkStatus) {
    block_status_read(inst, a.reg, static_cast<uint32_t>(data), a.accept);
  }
}

Instance *find(int handle) {
  if (handle < 0 || static_cast<size_t>(handle) >= instances_.size()) {
    return nullptr;
  }
  return &instances_[handle];
}

}  // namespace

unsigned instances() { return static_cast<unsigned>(instances_.size()); }

int instance_by_cluster(unsigned cluster) {
  for (size_t i = 0; i < instances_.size(); i++) {
    if (instances_[i].cluster == cluster) {
      return static_cast<int>(i);
    }
  }
  return -1;
}

Totals totals(unsigned instance) { return instances_.at(instance).totals; }

unsigned open_requests(unsigned instance) {
  const Instance &inst = instances_.at(instance);
  size_t open = 0;
  for (const auto &[key, queue] : inst.loads) {
    open += queue.size();
  }
  for (const auto &[key, queue] : inst.acks) {
    open += queue.size();
  }
  return static_cast<unsigned>(open);
}

unsigned open_loads(unsigned instance, unsigned slice) {
  const Instance &inst = instances_.at(instance);
  size_t open = 0;
  for (const auto &[key, queue] : inst.loads) {
    if (std::get<0>(key) != slice) {
      continue;
    }
    for (const Pending &p : queue) {
      open += p.req.space == ref::Space::kMem && p.req.op == ref::Op::kLoad ? 1 : 0;
    }
  }
  return static_cast<unsigned>(open);
}

void set_error_sink(std::function<void(const std::string &)> sink) { sink_ = std::move(sink); }

void set_access_watch(std::function<void(const Access &)> watch) { watch_ = std::move(watch); }

void loaded(unsigned instance, uint32_t offset, uint64_t data, uint8_t byte_mask) {
  instances_.at(instance).model->window_write(offset & ~7u, data, byte_mask);
}

void set_kill_watch(std::function<void(const Access &)> watch) { kill_watch_ = std::move(watch); }

void inject_bank_poison(unsigned instance, uint32_t offset) { instances_.at(instance).model->inject_bank_poison(offset); }

void forget(unsigned instance, uint32_t offset, uint32_t bytes) {
  Instance &inst = instances_.at(instance);
  for (uint32_t at = offset & ~7u; at < offset + bytes; at += 8) {
    inst.model->forget(at);
  }
  inst.totals.lines_forgotten += (bytes + ref::kLineBytes - 1) / ref::kLineBytes;
}

void tag_lost(unsigned instance, unsigned slice, uint32_t offset) { instances_.at(instance).model->tag_lost(slice, offset); }

void set_ctrl_watch(std::function<void(const CtrlWrite &)> watch) { ctrl_watch_ = std::move(watch); }

void finish(unsigned instance) {
  Instance &inst = instances_.at(instance);
  unsigned shown = 0;
  for (const auto &[key, queue] : inst.loads) {
    for (const Pending &p : queue) {
      if (shown++ < 4) {
        report(inst, "never answered: slice " + std::to_string(std::get<0>(key)) + " " + ref::to_string(p.req));
      }
    }
  }
  for (const auto &[key, queue] : inst.acks) {
    for (const Pending &p : queue) {
      if (shown++ < 4) {
        report(inst, "never acknowledged: slice " + std::to_string(key.first) + " " + ref::to_string(p.req));
      }
    }
  }
  if (shown > 4) {
    report(inst, std::to_string(shown) + " requests open after every thread stopped");
  }
}

std::string summary(unsigned instance) {
  const Instance &inst = instances_.at(instance);
  const Totals &t = inst.totals;
  char text[480];
  std::snprintf(text, sizeof text,
                "scoreboard: cluster %u, %" PRIu64 " requests applied (%" PRIu64 " unchecked), %" PRIu64
                " answered, %" PRIu64 " killed, %" PRIu64 " routes checked, %" PRIu64
                " shared lines at one slice each (%" PRIu64 " from several threads), %" PRIu64 " window writes, %" PRIu64
                " window reads checked, %" PRIu64 " register reads checked from AXI4-Lite and %" PRIu64
                " from threads, %" PRIu64 " lines written past the model",
                inst.cluster, t.applied, t.unchecked, t.answered, t.killed, t.routing_checked, t.shared_lines,
                t.shared_lines_many_threads, t.window_writes, t.window_reads, t.register_reads,
                t.thread_register_reads, t.lines_forgotten);
  return text;
}

}  // namespace alp::scoreboard

// DPI entries of alp_scoreboard_mon
extern "C" int alp_sb_attach(const char *path, int cluster, int quads, int slices, int banks, int bank_rows) {
  using namespace alp::scoreboard;
  Instance inst;
  inst.path = path;
  inst.cluster = static_cast<unsigned>(cluster);
  inst.build.num_quads = static_cast<unsigned>(quads);
  inst.build.num_slices = static_cast<unsigned>(slices);
  inst.build.num_banks = static_cast<unsigned>(banks);
  inst.build.bank_rows = static_cast<uint32_t>(bank_rows);
  inst.build.cluster_id = inst.cluster;
  inst.cfg = inst.build;
  restart(inst);
  instances_.push_back(std::move(inst));
  return static_cast<int>(instances_.size() - 1);
}

extern "C" void alp_sb_cycle(int handle, svBit rst_n, svBit axi_rst_n, int kill) {
  using namespace alp::scoreboard;
  Instance *inst = find(handle);
  if (inst == nullptr) {
    return;
  }
  inst->cycle++;

  // the units see the cluster reset two cycles after the port, the reset latency
  inst->rst_history = inst->rst_history << 1 | rst_n;
  rst_n = (inst->rst_history >> kUnitResetLatency) & 1;
  if (!axi_rst_n) {
    fabric_reset(*inst);
  }
  if (!rst_n) {
    // a cluster reset clears memory, the defect maps and the registers, and nothing open is answered
    if (!inst->in_reset) {
      inst->cfg = inst->build;
      restart(*inst);
      registers_reset(*inst);
    }
    inst->in_reset = true;
    return;
  }
  inst->in_reset = false;
  for (unsigned s = 0; s < inst->entered.size(); s++) {
    if (!inst->entered[s]) {
      continue;
    }
    if ((kill >> s) & 1) {
      inst->totals.killed++;
      if (kill_watch_) {
        kill_watch_(access_of(*inst, s, *inst->entered[s]));
      }
    } else {
      apply(*inst, s, *inst->entered[s]);
    }
    inst->entered[s].reset();
  }
}

extern "C" void alp_sb_request(int handle, int slice, int op, int amo, int size, int space, int addr,
                               long long wdata, svBit wpoison, svBit mesh, int cluster, int id, int slot, int gen,
                               int epoch) {
  using namespace alp::scoreboard;
  Instance *inst = find(handle);
  if (inst == nullptr || slice < 0 || static_cast<size_t>(slice) >= inst->entered.size()) {
    return;
  }
  alp_ref::Request req;
  req.op = static_cast<alp_ref::Op>(op);
  req.amo = static_cast<alp_ref::Amo>(amo);
  req.size = static_cast<uint8_t>(size);
  req.space = static_cast<alp_ref::Space>(space);
  req.addr = static_cast<uint32_t>(addr);
  req.wdata = static_cast<uint64_t>(wdata);
  req.wpoison = wpoison;
  req.src.mesh = mesh;
  req.src.cluster = static_cast<uint8_t>(cluster);
  req.src.id = static_cast<uint8_t>(id);
  req.slot = static_cast<uint8_t>(slot);
  req.gen = static_cast<uint8_t>(gen);
  req.epoch = static_cast<uint8_t>(epoch);
  req.cycle = inst->cycle;
  inst->entered[slice] = req;
}

extern "C" void alp_sb_response(int handle, int slice, svBit mesh, int cluster, int id, svBit ack, int slot, int gen,
                                int epoch, long long data, svBit poison, svBit err) {
  using namespace alp::scoreboard;
  Instance *inst = find(handle);
  if (inst == nullptr) {
    return;
  }
  alp_ref::Response rsp;
  rsp.dst.mesh = mesh;
  rsp.dst.cluster = static_cast<uint8_t>(cluster);
  rsp.dst.id = static_cast<uint8_t>(id);
  rsp.ack = ack;
  rsp.slot = static_cast<uint8_t>(slot);
  rsp.gen = static_cast<uint8_t>(gen);
  rsp.epoch = static_cast<uint8_t>(epoch);
  rsp.data = static_cast<uint64_t>(data);
  rsp.poison = poison;
  rsp.err = err;
  answer(*inst, static_cast<unsigned>(slice), rsp);
}

// AXI4-Lite: address and data of a write, its response, which decides whether it happened,
// and the address and answer of a read
extern "C" void alp_sb_lite(int handle, int kind, int value, int strb) {
  using namespace alp::scoreboard;
  Instance *inst = find(handle);
  if (inst == nullptr) {
    return;
  }
  switch (kind) {
    case 0: inst->lite_addr.push_back({static_cast<uint32_t>(value), inst->cycle}); break;
    case 1: inst->lite_data.push_back({static_cast<uint32_t>(value), static_cast<uint8_t>(strb)}); break;
    case 2:
      if (!inst->lite_writes.empty()) {
        LiteWrite w = inst->lite_writes.front();
        inst->lite_writes.pop_front();
        if (!w.cut) {
          lite_write(*inst, w, value == 0);
        }
      }
      break;
    case 3: {
      LiteRead r;
      r.addr = static_cast<uint32_t>(value);
      r.accept = inst->cycle;
      if (r.addr & kWindowBit) {
        r.before = inst->model->window_read(r.addr & alp_ref::kOffsetMask & ~7u);
      }
      inst->lite_reads.push_back(r);
      break;
    }
    default:
      if (!inst->lite_reads.empty()) {
        LiteRead r = inst->lite_reads.front();
        inst->lite_reads.pop_front();
        lite_read(*inst, r, static_cast<uint32_t>(value), static_cast<unsigned>(strb));
      }
      break;
  }
  while (!inst->lite_addr.empty() && !inst->lite_data.empty()) {
    LiteWrite w;
    w.addr = inst->lite_addr.front().first;
    w.data = inst->lite_data.front().first;
    w.strb = inst->lite_data.front().second;
    w.accept = inst->lite_addr.front().second;
    inst->lite_addr.pop_front();
    inst->lite_data.pop_front();
    if (!(w.addr & kWindowBit) && (w.addr & 3) == 0 && w.strb == 0xF) {
      w.serial = open_write(*inst, w.addr & 0xFFF, w.data);
    }
    inst->lite_writes.push_back(w);
  }
}

extern "C" void alp_sb_line_write(int handle, int line) {
  using namespace alp::scoreboard;
  Instance *inst = find(handle);
  if (inst == nullptr) {
    return;
  }
  uint32_t offset = static_cast<uint32_t>(line) * alp_ref::kLineBytes;
  if (offset < inst->cfg.mem_size()) {
    forget(static_cast<unsigned>(handle), offset, alp_ref::kLineBytes);
  }
}

// Monitors of the control block's thread port sit in the cache switch. Each belongs to the
// scoreboard instance whose cluster scope holds it.
namespace {
struct CtrlMonitor {
  std::string path;
  int instance = -1;
};
std::vector<CtrlMonitor> ctrl_monitors_;

alp::scoreboard::Instance *ctrl_instance(int handle) {
  using namespace alp::scoreboard;
  if (handle < 0 || static_cast<size_t>(handle) >= ctrl_monitors_.size()) {
    return nullptr;
  }
  CtrlMonitor &m = ctrl_monitors_[handle];
  if (m.instance < 0) {
    for (size_t i = 0; i < instances_.size(); i++) {
      std::string scope = instances_[i].path.substr(0, instances_[i].path.rfind('.') + 1);
      if (m.path.compare(0, scope.size(), scope) == 0) {
        m.instance = static_cast<int>(i);
      }
    }
  }
  return find(m.instance);
}
}  // namespace

extern "C" int alp_sb_ctrl_attach(const char *path) {
  ctrl_monitors_.push_back({path, -1});
  return static_cast<int>(ctrl_monitors_.size() - 1);
}

extern "C" void alp_sb_ctrl_request(int handle, int op, int size, int addr, long long wdata, int id) {
  using namespace alp::scoreboard;
  Instance *inst = ctrl_instance(handle);
  if (inst == nullptr || inst->in_reset) {
    return;
  }
  CtrlAccess a;
  a.op = static_cast<unsigned>(op);
  a.size = static_cast<unsigned>(size);
  a.id = static_cast<unsigned>(id);
  a.reg = static_cast<uint32_t>(addr) & 0xFFF;
  a.value = static_cast<uint32_t>(wdata);
  a.accept = inst->cycle;
  ctrl_request(*inst, a);
}

extern "C" void alp_sb_ctrl_response(int handle, int id, svBit ack, long long data, svBit poison, svBit err) {
  using namespace alp::scoreboard;
  Instance *inst = ctrl_instance(handle);
  if (inst == nullptr || inst->in_reset) {
    return;
  }
  ctrl_response(*inst, static_cast<unsigned>(id), ack, static_cast<uint64_t>(data), poison, err);
}

// Bank macro backdoor. Every macro type that a build contains exports the same two functions,
// which the standard allows for scopes of different modules with one signature.
extern "C" long long alp_bd_peek(int index, int chunk);
extern "C" void alp_bd_poke(int index, int chunk, long long value);

namespace alp::backdoor {

namespace {

struct Ram {
  std::string path;
  svScope scope = nullptr;
  unsigned words = 0;
  unsigned width = 0;
  unsigned chunks() const { return (width + 63) / 64; }
};

std::vector<Ram> rams_;

uint64_t peek(const Ram &r, unsigned index, unsigned chunk) {
  svSetScope(r.scope);
  return static_cast<uint64_t>(alp_bd_peek(static_cast<int>(index), static_cast<int>(chunk)));
}

void poke(const Ram &r, unsigned index, unsigned chunk, uint64_t value) {
  svSetScope(r.scope);
  alp_bd_poke(static_cast<int>(index), static_cast<int>(chunk), static_cast<long long>(value));
}

}  // namespace

unsigned rams() { return static_cast<unsigned>(rams_.size()); }

std::string ram_path(unsigned ram) { return rams_.at(ram).path; }

std::vector<uint64_t> snapshot() {
  std::vector<uint64_t> bits;
  for (const Ram &r : rams_) {
    for (unsigned i = 0; i < r.words; i++) {
      for (unsigned c = 0; c < r.chunks(); c++) {
        bits.push_back(peek(r, i, c));
      }
    }
  }
  return bits;
}

std::vector<BitRef> changed(const std::vector<uint64_t> &before, const std::vector<uint64_t> &after) {
  std::vector<BitRef> refs;
  size_t at = 0;
  for (unsigned r = 0; r < rams_.size(); r++) {
    for (unsigned i = 0; i < rams_[r].words; i++) {
      for (unsigned c = 0; c < rams_[r].chunks(); c++, at++) {
        if (at >= before.size() || at >= after.size()) {
          return refs;
        }
        uint64_t diff = before[at] ^ after[at];
        for (unsigned b = 0; b < 64; b++) {
          if ((diff >> b) & 1) {
            refs.push_back({r, i, 64 * c + b});
          }
        }
      }
    }
  }
  return refs;
}

uint64_t peek(unsigned ram, unsigned index, unsigned chunk) { return peek(rams_.at(ram), index, chunk); }

void poke(unsigned ram, unsigned index, unsigned chunk, uint64_t value) { poke(rams_.at(ram), index, chunk, value); }

void flip(const BitRef &ref) {
  const Ram &r = rams_.at(ref.ram);
  unsigned chunk = ref.bit / 64;
  uint64_t v = peek(r, ref.index, chunk);
  poke(r, ref.index, chunk, v ^ (uint64_t{1} << (ref.bit % 64)));
}

}  // namespace alp::backdoor

extern "C" void alp_bd_attach(const char *path, int words, int width) {
  alp::backdoor::rams_.push_back({path, svGetScope(), static_cast<unsigned>(words), static_cast<unsigned>(width)});
}

// tag copies of every slice
extern "C" int alp_tag_peek(int entry, int copy);
extern "C" void alp_tag_flip(int entry, int copy, int bit_index);
extern "C" int alp_tag_state(int entry);

namespace alp::tags {

namespace {

struct Slice {
  std::string path;
  svScope scope = nullptr;
};

std::vector<Slice> slices_;

}  // namespace

unsigned slices() { return static_cast<unsigned>(slices_.size()); }

std::string slice_path(unsigned slice) { return slices_.at(slice).path; }

Entry entry(unsigned slice, unsigned set, unsigned way) {
  svSetScope(slices_.at(slice).scope);
  int index = static_cast<int>(set * kWays + way);
  Entry e;
  int state = alp_tag_state(index);
  e.valid = state & 1;
  e.dirty = (state >> 1) & 1;
  e.flip_waiting = (state >> 2) & 1;
  e.copy[0] = static_cast<uint16_t>(alp_tag_peek(index, 0));
  e.copy[1] = static_cast<uint16_t>(alp_tag_peek(index, 1));
  return e;
}

void flip(unsigned slice, unsigned set, unsigned way, unsigned copy, unsigned bit) {
  svSetScope(slices_.at(slice).scope);
  alp_tag_flip(static_cast<int>(set * kWays + way), static_cast<int>(copy), static_cast<int>(bit));
}

}  // namespace alp::tags

extern "C" void alp_tag_attach(const char *path) { alp::tags::slices_.push_back({path, svGetScope()}); }

// Every run of the single-cluster harness checks its slices against the model. A top with a
// harness of its own defines ALP_SCOREBOARD_OWN_HARNESS and calls set_error_sink and finish.
#ifndef ALP_SCOREBOARD_OWN_HARNESS

#include "alp_tb.h"

namespace alp {

namespace {

AttachRegistration attach_scoreboard([](Tb &tb) {
  scoreboard::set_error_sink([&tb](const std::string &text) { tb.error("scoreboard %s", text.c_str()); });
  tb.finishers.push_back([&tb] {
    if (scoreboard::instances() == 0) {
      tb.error("scoreboard: no monitor is attached to the cluster");
      return;
    }
    for (unsigned i = 0; i < scoreboard::instances(); i++) {
      scoreboard::finish(i);
      std::printf("%s\n", scoreboard::summary(i).c_str());
    }
  });
});

}  // namespace

}  // namespace alp

#endif
