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

enum class Walk { kNone, kPartition, kFlush };

struct Pending {
  ref::Request req;
  ref::Expect expect;
  Walk walk = Walk::kNone;
};

struct Instance {
  std::string path;
  unsigned cluster = 0;
  ref::Config build;
  ref::Config cfg;
  std::unique_ptr<ref::MemModel> model;
  uint64_t cycle = 0;
  bool in_reset = false;
  std::vector<std::optional<ref::Request>> entered;
  // data answers by slice, source, slot and generation; acknowledgments by slice and source
  std::map<std::tuple<unsigned, unsigned, unsigned, unsigned>, std::deque<Pending>> loads;
  std::map<std::pair<unsigned, unsigned>, std::deque<Pending>> acks;
  // home slice and requesting threads of every line reached through a shared tag
  std::map<uint32_t, unsigned> home;
  std::map<uint32_t, uint64_t> home_threads;
  std::deque<uint32_t> lite_addr;
  std::deque<std::pair<uint32_t, uint8_t>> lite_data;
  Totals totals;
  unsigned reported = 0;
};

std::vector<Instance> instances_;
std::function<void(const std::string &)> sink_;
std::function<void(const Access &)> watch_;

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

void apply(Instance &inst, unsigned slice, const ref::Request &req) {
  check_route(inst, slice, req);
  if (watch_) {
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
    watch_(a);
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

void lite_write(Instance &inst, uint32_t addr, uint32_t data, uint8_t strb) {
  if (addr & kWindowBit) {
    uint32_t offset = addr & ref::kOffsetMask;
    unsigned half = offset & 4;
    inst.model->window_write(offset & ~7u, uint64_t{data} << (8 * half), static_cast<uint8_t>(strb << half));
    inst.totals.window_writes++;
    return;
  }
  uint32_t reg = addr & 0xFFF;
  if (reg != kRegBankDefect && reg != kRegQuadDefect) {
    return;
  }
  // a new map moves every offset, so the model starts again from the new map
  if (reg == kRegBankDefect) {
    inst.cfg.bank_defect = static_cast<uint8_t>(data);
  } else {
    inst.cfg.quad_defect = static_cast<uint8_t>(data);
  }
  restart(inst);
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

void inject_bank_poison(unsigned instance, uint32_t offset) { instances_.at(instance).model->inject_bank_poison(offset); }

void forget(unsigned instance, uint32_t offset, uint32_t bytes) {
  for (uint32_t at = offset & ~7u; at < offset + bytes; at += 8) {
    instances_.at(instance).model->forget(at);
  }
}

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
  char text[320];
  std::snprintf(text, sizeof text,
                "scoreboard: cluster %u, %" PRIu64 " requests applied (%" PRIu64 " unchecked), %" PRIu64
                " answered, %" PRIu64 " killed, %" PRIu64 " routes checked, %" PRIu64
                " shared lines at one slice each (%" PRIu64 " from several threads), %" PRIu64 " window writes",
                inst.cluster, t.applied, t.unchecked, t.answered, t.killed, t.routing_checked, t.shared_lines,
                t.shared_lines_many_threads, t.window_writes);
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
  if (!axi_rst_n) {
    inst->lite_addr.clear();
    inst->lite_data.clear();
  }
  if (!rst_n) {
    // a cluster reset clears memory and the defect maps, and nothing open is answered
    if (!inst->in_reset) {
      inst->cfg = inst->build;
      restart(*inst);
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

// AXI4-Lite writes: address, data, then the response, which decides whether the write happened
extern "C" void alp_sb_lite(int handle, int kind, int value, int strb) {
  using namespace alp::scoreboard;
  Instance *inst = find(handle);
  if (inst == nullptr) {
    return;
  }
  if (kind == 0) {
    inst->lite_addr.push_back(static_cast<uint32_t>(value));
  } else if (kind == 1) {
    inst->lite_data.push_back({static_cast<uint32_t>(value), static_cast<uint8_t>(strb)});
  } else if (!inst->lite_addr.empty() && !inst->lite_data.empty()) {
    uint32_t addr = inst->lite_addr.front();
    auto [data, mask] = inst->lite_data.front();
    inst->lite_addr.pop_front();
    inst->lite_data.pop_front();
    if (value == 0) {
      lite_write(*inst, addr, data, mask);
    }
  }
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
