#include <cinttypes>
#include <cstdio>

#include "../tests/cases/mesh_layout.h"
#include "alp_mesh_world.h"

namespace alp {

namespace {
constexpr uint32_t kTickPeriod = 256;
constexpr uint64_t kLinkUpLimit = 2000;
constexpr uint64_t kPhaseLimit = 300000;
constexpr uint64_t kQuietLimit = 60000;
constexpr uint64_t kNoAnswerWait = 2000;
constexpr uint64_t kAnswerLimit = 6000;
constexpr uint8_t kPreset = 0x55;

// requester clusters of the harness and the link each one sends on; 2 and 8
// reach the cluster by the links that XY routing never uses from (0,0)
struct Requester {
  unsigned cluster;
  unsigned dir;
};
const Requester kRequesters[] = {{1, kDirE}, {4, kDirS}, {2, kDirN}, {8, kDirW}};

// injected line writes, in lines counted from the scratch line base
constexpr unsigned kLineGood = 0;
constexpr unsigned kLinePoisoned = 1;
constexpr unsigned kLineBadHeader = 2;
constexpr unsigned kLineCut = 3;

// a failing thread stops reporting progress, so the mailboxes are read now and then
bool thread_failed(Tb &tb, uint32_t threads) {
  std::vector<std::pair<unsigned, LiteOpP>> polls;
  for (unsigned t = 0; t < 32; t++)
    if ((threads >> t) & 1) polls.push_back({t, tb.lite.read(REG_MAILBOX + 4 * t)});
  tb.run_until([&] { return tb.lite.idle(); }, 4000, "mailbox reads");
  bool failed = false;
  for (auto &p : polls) {
    uint32_t v = p.second->rdata;
    if (v != 0 && v != kMailboxPass) {
      tb.error("thread %u reported %#x", p.first, v);
      failed = true;
    }
  }
  return failed;
}

bool wait_phase(Tb &tb, MeshWorld &w, uint32_t threads, unsigned phase) {
  WorldCluster &gate = w.cluster(MESH_GATE_CLUSTER);
  uint64_t start = tb.cycle;
  while (tb.cycle - start < kPhaseLimit && !tb.watchdog_fired) {
    bool all = true;
    for (unsigned t = 0; t < 32; t++)
      if (((threads >> t) & 1) && gate.read(MESH_DONE_OFF + 8 * t, 8) < phase) all = false;
    if (all) {
      tb.note("every thread finished phase %u", phase);
      return true;
    }
    for (unsigned i = 0; i < 4000 && !tb.watchdog_fired; i++) tb.step();
    if (thread_failed(tb, threads)) return false;
  }
  tb.error("threads did not finish phase %u", phase);
  return false;
}

int scenario_mesh_remote(Tb &tb) {
  MeshWorld &w = mesh_world(tb);
  std::vector<uint32_t> words = read_words(plusarg_str("image", ""));
  if (words.empty()) {
    tb.error("no program image");
    return 1;
  }
  w.cluster(MESH_DEAD_CLUSTER).behavior = WorldCluster::Behavior::kSilent;
  w.cluster(MESH_CORRUPT_CLUSTER).behavior = WorldCluster::Behavior::kCorrupt;
  uint64_t fence_checks = 0;
  w.on_write = [&](unsigned cluster, uint64_t off, unsigned, uint64_t value, unsigned src) {
    if (cluster != MESH_FLAG_CLUSTER || src != w.own || off < MESH_FENCE_OFF || off >= MESH_FENCE_OFF + 64 * 32)
      return;
    unsigned t = (unsigned)((off - MESH_FENCE_OFF) / 64);
    uint64_t data = w.cluster(MESH_DATA_CLUSTER).read(MESH_FENCE_OFF + 64 * t, 8);
    fence_checks++;
    if ((data >> 32) != t || (uint32_t)data < value)
      tb.error("fence: thread %u flag %" PRIu64 " reached memory before its data (data %#" PRIx64 ")", t, value, data);
  };
  if (!boot(tb, w) || !load_image(tb, words)) return 1;

  uint32_t threads = tb.cfg.threads() >= 32 ? 0xFFFFFFFFu : (1u << tb.cfg.threads()) - 1;
  unsigned count = tb.cfg.threads();
  WorldCluster &gate = w.cluster(MESH_GATE_CLUSTER);
  tb.reg_write(REG_BOOT_PC, (uint32_t)kLocalBase);
  tb.reg_write(REG_BAR_PRESET, kPreset);
  tb.retire.set_participants(threads, kPreset);
  tb.reg_write(REG_RUN_START, threads);

  // remote traffic of the threads while the harness's clusters send into and through the cluster
  gate.write(MESH_GATE_OFF, 8, MESH_PHASE_TRAFFIC);
  start_traffic(w, 150, 25);
  if (!wait_phase(tb, w, threads, MESH_PHASE_TRAFFIC) || !wait_quiet(tb, w, "the traffic to settle")) return 1;
  check_err_mesh(tb, w, "traffic");

  // a dead and a corrupting neighbor: each thread loses one load and one store to each
  gate.write(MESH_GATE_OFF, 8, MESH_PHASE_FAULTS);
  if (!wait_phase(tb, w, threads, MESH_PHASE_FAULTS)) return 1;
  WorldCluster &dead = w.cluster(MESH_DEAD_CLUSTER), &corrupt = w.cluster(MESH_CORRUPT_CLUSTER);
  if (dead.requests_swallowed != 2 * count || corrupt.responses_corrupted != 2 * count)
    tb.error("faults: %" PRIu64 " requests swallowed and %" PRIu64 " answers spoiled, expected %u each",
             dead.requests_swallowed, corrupt.responses_corrupted, 2 * count);
  check_err_mesh(tb, w, "dead and corrupting neighbors");

  // the east link down: every request toward it is ejected as undeliverable
  if (!wait_quiet(tb, w, "the east link to empty")) return 1;
  w.link(kDirE).hold_down(true);
  gate.write(MESH_GATE_OFF, 8, MESH_PHASE_LINK_DOWN);
  if (!wait_phase(tb, w, threads, MESH_PHASE_LINK_DOWN)) return 1;
  w.expected_err_mesh += 2 * count;
  check_err_mesh(tb, w, "east link down");
  w.link(kDirE).hold_down(false);
  if (!links_up(tb, w)) return 1;

  gate.write(MESH_GATE_OFF, 8, MESH_PHASE_FINAL);
  uint32_t passed = 0;
  uint64_t start = tb.cycle;
  while (passed != threads && tb.cycle - start < kPhaseLimit && !tb.watchdog_fired) {
    for (unsigned t = 0; t < 32; t++)
      if (((threads >> t) & 1) && tb.reg_read(REG_MAILBOX + 4 * t) == kMailboxPass) passed |= 1u << t;
    if (passed != threads && thread_failed(tb, threads & ~passed)) break;
    for (int i = 0; i < 500; i++) tb.step();
  }
  if (passed != threads) tb.error("threads passed: %#x of %#x", passed, threads);
  tb.reg_write(REG_RUN_STOP, threads);
  tb.run_until([&] { return (tb.reg_read(REG_STOPPED) & threads) == threads; }, 20000, "the threads to stop");
  tb.retire.finish();

  // outcomes of the failed accesses, and the shared counters
  unsigned poison_ok = 0, reports_ok = 0;
  for (unsigned t = 0; t < count; t++) {
    for (unsigned k : {MESH_POISON_DEAD, MESH_POISON_CORRUPT, MESH_POISON_DOWN}) {
      uint32_t resp;
      tb.window_read(MESH_POISON_OFF(w.mem_size) + 64 * t + 8 * k, &resp);
      if (resp == kRespSlverr)
        poison_ok++;
      else
        tb.error("thread %u: load result %u is not poisoned in memory (resp %u)", t, k, resp);
    }
    uint64_t report = gate.read(MESH_REPORT_OFF + 8 * t, 8);
    if (report == (MESH_REPORT_DEAD | MESH_REPORT_CORRUPT | MESH_REPORT_DOWN))
      reports_ok++;
    else
      tb.error("thread %u: store errors %#" PRIx64 ", expected all three", t, report);
  }
  uint64_t amo = w.cluster(MESH_AMO_CLUSTER).read(MESH_AMO_OFF, 8);
  uint64_t lrsc = w.cluster(MESH_LRSC_CLUSTER).read(MESH_LRSC_OFF, 8);
  if (amo != (uint64_t)count * MESH_ROUNDS) tb.error("shared AMO counter %" PRIu64, amo);
  if (lrsc != (uint64_t)count * MESH_ROUNDS) tb.error("shared LR/SC counter %" PRIu64, lrsc);
  w.finish();
  check_err_mesh(tb, w, "end");
  w.on_write = nullptr;
  printf("mesh remote: %u poisoned loads and %u store error reports as expected, %" PRIu64
         " fence checks, counters %" PRIu64 " and %" PRIu64 "\n",
         poison_ok, reports_ok, fence_checks, amo, lrsc);
  printf("run: %" PRIu64 " cycles, %" PRIu64 " instructions retired\n", tb.cycle, tb.retire.retired_total());
  return tb.errors ? 1 : 0;
}

// one injected packet: its answer, or a quiet wait when none is due, and then ERR_MESH
uint32_t inject(Tb &tb, MeshWorld &w, const char *name, unsigned src, unsigned dir, const Flit &head, Outstanding o,
                bool counted, const Packet &rest = {}, const std::function<void(Flit &)> &mutate = nullptr) {
  tb.note("fault: %s", name);
  if (counted) w.expected_err_mesh++;
  uint32_t key = w.issue(src, dir, head, o, rest, mutate);
  WorldCluster &c = w.cluster(src);
  if (o.expect == Expect::kNone) {
    for (uint64_t i = 0; i < kNoAnswerWait; i++) tb.step();
  } else {
    tb.run_until([&] { return !c.outstanding.count(key); }, kAnswerLimit, name);
  }
  for (int i = 0; i < 100; i++) tb.step();
  w.fault_count[name]++;
  check_err_mesh(tb, w, name);
  return key;
}

// the 16 words of a line through the memory window; a set bit of poisoned wants SLVERR
void check_line(Tb &tb, const char *name, uint32_t line, const uint64_t words[8], unsigned poisoned) {
  for (unsigned i = 0; i < 16; i++) {
    uint32_t resp;
    uint32_t v = tb.window_read(line * 64 + 4 * i, &resp);
    uint32_t want = words ? (uint32_t)(words[i / 2] >> (32 * (i % 2))) : 0;
    bool poison = (poisoned >> (i / 2)) & 1;
    if (poison ? resp != kRespSlverr : (resp != kRespOkay || v != want))
      tb.error("%s: word %u of line %#x reads %#x resp %u, expected %s%#x", name, i, line, v, resp,
               poison ? "SLVERR, not " : "", want);
  }
}

int scenario_mesh_inject(Tb &tb) {
  MeshWorld &w = mesh_world(tb);
  if (!boot(tb, w)) return 1;
  start_traffic(w, 150, 25);
  if (!wait_quiet(tb, w, "the first traffic")) return 1;
  check_err_mesh(tb, w, "traffic before the faults");

  const unsigned south = 4, east = 1, id = 17;
  auto load = [&](unsigned src, unsigned dst, unsigned tag) {
    Flit f = w.request(src, dst, OP_LOAD, 0, 8, (uint64_t)tag << 21 | w.inject_base(), 0);
    f.set(kId, kIdW, id);
    return f;
  };
  auto store = [&](unsigned src, unsigned tag) {
    Flit f = w.request(src, w.own, OP_STORE, 0, 8, (uint64_t)tag << 21 | (w.inject_base() + 64), 0x1234);
    f.set(kId, kIdW, id);
    return f;
  };
  auto with = [](Expect e, unsigned op) {
    Outstanding o;
    o.expect = e;
    o.op = op;
    o.check_value = false;
    return o;
  };
  auto flip_hdr = [](Flit &f) { f.set(kHdrPar, 1, f.get(kHdrPar, 1) ^ 1); };
  auto flip_ret = [](Flit &f) { f.set(kRetPar, 1, f.get(kRetPar, 1) ^ 1); };

  // requests, each with one fault
  inject(tb, w, "load with a bad hdr_par", south, kDirN, load(south, w.own, kTagAll), with(Expect::kError, OP_LOAD),
         true, {}, flip_hdr);
  inject(tb, w, "store with a bad hdr_par", east, kDirW, store(east, kTagAll), with(Expect::kError, OP_STORE), true,
         {}, flip_hdr);
  inject(tb, w, "load with a bad ret_par", east, kDirE, load(east, w.own, kTagAll), with(Expect::kNone, OP_LOAD), true,
         {}, flip_ret);
  inject(tb, w, "load with both parities bad", south, kDirS, load(south, w.own, kTagAll),
         with(Expect::kNone, OP_LOAD), true, {}, [&](Flit &f) {
           flip_hdr(f);
           flip_ret(f);
         });
  Flit unknown = load(south, w.own, kTagAll);
  unknown.set(kKind, kKindW, 5);
  inject(tb, w, "packet of an unknown kind", south, kDirN, unknown, with(Expect::kError, OP_LOAD), true);
  inject(tb, w, "load with undeliv set", east, kDirW, load(east, w.own, kTagAll), with(Expect::kError, OP_LOAD), true,
         {}, [](Flit &f) { f.set(kUndeliv, 1, 1); });

  // a destination behind a down link: the router ejects it here as undeliverable
  w.link(kDirE).hold_down(true);
  for (int i = 0; i < 50; i++) tb.step();
  uint32_t key = inject(tb, w, "load for a cluster behind a down link", south, kDirW, load(south, east, kTagAll),
                        with(Expect::kError, OP_LOAD), true);
  w.drop_transit(key);
  w.link(kDirE).hold_down(false);
  if (!links_up(tb, w)) return 1;

  // errors of the target, not counted
  inject(tb, w, "load with the private tag", east, kDirE, load(east, w.own, kTagPrivate),
         with(Expect::kError, OP_LOAD), false);
  inject(tb, w, "store with a reserved tag", south, kDirS, store(south, kTagReserved), with(Expect::kError, OP_STORE),
         false);

  // line writes
  uint64_t words[8];
  for (unsigned i = 0; i < 8; i++) words[i] = 0x0123456789ABCDEFull * (i + 1) ^ (uint64_t)i << 56;
  auto head_of = [](const Packet &p) {
    Flit h = p[0];
    h.set(kId, kIdW, 3);
    return h;
  };
  auto data_of = [](const Packet &p) { return Packet(p.begin() + 1, p.end()); };
  Outstanding line_ok = with(Expect::kData, OP_STORE);
  Packet good = w.line_write(east, w.own, w.line_base() + kLineGood, words, 0);
  inject(tb, w, "line write", east, kDirW, head_of(good), line_ok, false,
         data_of(good));
  check_line(tb, "line write", w.line_base() + kLineGood, words, 0);

  const unsigned poisoned_word = 5;
  Packet poisoned = w.line_write(south, w.own, w.line_base() + kLinePoisoned, words, 1u << poisoned_word);
  inject(tb, w, "line write with a poisoned word", south, kDirN, head_of(poisoned), line_ok,
         false, data_of(poisoned));
  check_line(tb, "line write with a poisoned word", w.line_base() + kLinePoisoned, words, 1u << poisoned_word);

  Packet bad = w.line_write(east, w.own, w.line_base() + kLineBadHeader, words, 0);
  inject(tb, w, "line write with a bad hdr_par", east, kDirE, head_of(bad),
         with(Expect::kError, OP_STORE), true, data_of(bad), flip_hdr);
  check_line(tb, "line write with a bad hdr_par", w.line_base() + kLineBadHeader, nullptr, 0);

  // the west neighbor goes down after the head and two data flits; the cut counts itself
  Packet cut = w.line_write(east, w.own, w.line_base() + kLineCut, words, 0);
  w.link(kDirW).go_down(24, 3);
  inject(tb, w, "line write cut by the link going down", east, kDirW, head_of(cut), line_ok, false,
         data_of(cut));
  check_line(tb, "line write cut by the link going down", w.line_base() + kLineCut, nullptr, 0);
  if (!links_up(tb, w)) return 1;

  // the VCs are free again: more traffic, in and through, on every link
  start_traffic(w, 100, 25);
  if (!wait_quiet(tb, w, "the traffic after the faults")) return 1;
  w.finish();
  check_err_mesh(tb, w, "end");
  printf("mesh inject: %" PRIu64 " packets dropped and counted\n", w.expected_err_mesh);
  return tb.errors ? 1 : 0;
}

}  // namespace

bool links_up(Tb &tb, MeshWorld &w) {
  return tb.run_until(
      [&] {
        for (unsigned d = 0; d < kMeshDirs; d++)
          if (!w.link(d).ready()) return false;
        return true;
      },
      kLinkUpLimit, "every mesh link to come up");
}

bool check_err_mesh(Tb &tb, MeshWorld &w, const char *when) {
  uint32_t resp;
  uint32_t count = tb.reg_read(REG_ERR_MESH, &resp);
  if (resp != kRespOkay || count != w.expected_err_mesh) {
    tb.error("%s: ERR_MESH reads %u (resp %u), expected %" PRIu64, when, count, resp, w.expected_err_mesh);
    return false;
  }
  tb.note("%s: ERR_MESH %u as expected", when, count);
  return true;
}

// reset, identity, memory sweep, tick and links
bool boot(Tb &tb, MeshWorld &w) {
  reset_all(tb);
  uint32_t id = tb.reg_read(REG_ID);
  uint32_t config = tb.reg_read(REG_CONFIG);
  if (id != kClusterMagic) tb.error("ID reads %#x", id);
  w.own = (config >> ALP_CONFIG_CLUSTER_SHIFT) & ALP_CONFIG_FIELD_MASK;
  if (!wait_memory(tb)) return false;
  w.mem_size = tb.reg_read(REG_MEM_SIZE);
  tb.reg_write(REG_TICK_PERIOD, kTickPeriod);
  if (tb.reg_read(REG_TICK_PERIOD) != kTickPeriod) tb.error("TICK_PERIOD does not read back");
  if (!links_up(tb, w)) return false;
  for (unsigned d = 0; d < kMeshDirs; d++)
    tb.note("mesh link %u live from cycle %" PRIu64, d, w.link(d).went_live);
  return check_err_mesh(tb, w, "boot");
}

void start_traffic(MeshWorld &w, unsigned requests, unsigned forward_percent) {
  uint64_t region = w.traffic_base();
  for (const Requester &r : kRequesters) {
    w.cluster(r.cluster).inject_dir = r.dir;
    RandomTraffic t;
    t.requests = requests;
    t.region = region;
    t.region_bytes = w.traffic_bytes();
    region += w.traffic_bytes();
    t.forward_percent = forward_percent;
    w.start_traffic(r.cluster, t);
  }
}

bool wait_quiet(Tb &tb, MeshWorld &w, const char *what) {
  return tb.run_until([&] { return w.quiet(); }, kQuietLimit, what);
}

ScenarioRegistration mesh_remote_registration("mesh_remote", scenario_mesh_remote);
ScenarioRegistration mesh_inject_registration("mesh_inject", scenario_mesh_inject);

}  // namespace alp
