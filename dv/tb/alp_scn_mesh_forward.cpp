#include <cinttypes>
#include <cstdio>
#include <memory>

#include "../tests/cases/mesh_layout.h"
#include "alp_mesh_world.h"

namespace alp {

namespace {

constexpr uint8_t kPreset = 0x55;
constexpr uint64_t kTrafficLimit = 150000;
constexpr uint64_t kQuietLimit = 60000;
// From (0,0) only the west neighbor's requests can pass the cluster on XY turns both ways:
// straight on to the east, with the answers turning from east to south.
constexpr unsigned kForwarder = 8;
constexpr unsigned kForwardRequests = 3600;
constexpr unsigned kOwnRequests = 300;
constexpr unsigned kForwardPercent = 90;
constexpr unsigned kMinForwarded = 3000;
// the north neighbor only sends into the cluster, so its link-up can fall while traffic runs
constexpr unsigned kHeldDir = kDirN;
constexpr uint64_t kHoldStart = 2000, kHoldCycles = 2500;
constexpr unsigned kCreditHoldMax = 160;

struct Requester {
  unsigned cluster;
  unsigned dir;
};
const Requester kRequesters[] = {{1, kDirE}, {4, kDirS}, {2, kDirN}, {8, kDirW}};

bool threads_done(MeshWorld &w, uint32_t threads, unsigned phase) {
  WorldCluster &gate = w.cluster(MESH_GATE_CLUSTER);
  for (unsigned t = 0; t < 32; t++)
    if (((threads >> t) & 1) && gate.read(MESH_DONE_OFF + 8 * t, 8) < phase) return false;
  return true;
}

bool thread_failed(Tb &tb, uint32_t threads) {
  bool failed = false;
  for (unsigned t = 0; t < 32; t++) {
    if (!((threads >> t) & 1)) continue;
    uint32_t v = tb.reg_read(REG_MAILBOX + 4 * t);
    if (v != 0 && v != kMailboxPass) {
      tb.error("thread %u reported %#x", t, v);
      failed = true;
    }
  }
  return failed;
}

// Neighbor clusters send random requests into and, mostly, through the cluster while its own
// threads run the traffic phase of the mesh program. Every neighbor holds back credits at
// random, and the west neighbor drops its link-up for a while in the middle.
int scenario_mesh_forward(Tb &tb) {
  MeshWorld &w = mesh_world(tb);
  std::vector<uint32_t> words = read_words(plusarg_str("image", ""));
  if (words.empty()) {
    tb.error("no program image");
    return 1;
  }
  if (!boot(tb, w) || !load_image(tb, words)) return 1;

  uint32_t threads = tb.cfg.threads() >= 32 ? 0xFFFFFFFFu : (1u << tb.cfg.threads()) - 1;
  tb.reg_write(REG_BOOT_PC, (uint32_t)kLocalBase);
  tb.reg_write(REG_BAR_PRESET, kPreset);
  tb.retire.set_participants(threads, kPreset);
  tb.reg_write(REG_RUN_START, threads);
  w.cluster(MESH_GATE_CLUSTER).write(MESH_GATE_OFF, 8, MESH_PHASE_TRAFFIC);

  uint64_t region = w.traffic_base();
  for (const Requester &r : kRequesters) {
    w.cluster(r.cluster).inject_dir = r.dir;
    RandomTraffic t;
    t.requests = r.cluster == kForwarder ? kForwardRequests : kOwnRequests;
    t.max_outstanding = r.cluster == kForwarder ? 16 : 4;
    t.gap_max = r.cluster == kForwarder ? 2 : 12;
    t.region = region;
    t.region_bytes = w.traffic_bytes();
    region += w.traffic_bytes();
    t.forward_percent = kForwardPercent;
    w.start_traffic(r.cluster, t);
  }

  // random backpressure: a VC of a link keeps its credits back for up to kCreditHoldMax
  // cycles, short of the threads' remote timeout
  struct Backpressure {
    bool on = true;
    uint64_t holds = 0;
    uint64_t until[kMeshDirs][kMeshVcs] = {};
  };
  auto bp = std::make_shared<Backpressure>();
  for (unsigned d = 0; d < kMeshDirs; d++) {
    w.link(d).credit_delay_max = 6;
    w.link(d).gap_percent = 30;
  }
  tb.drivers.push_back([&tb, &w, bp] {
    if (!bp->on) return;
    for (unsigned d = 0; d < kMeshDirs; d++)
      for (unsigned v = 0; v < kMeshVcs; v++)
        if (w.link(d).credit_hold[v] && tb.cycle >= bp->until[d][v]) w.link(d).credit_hold[v] = false;
    if (tb.rnd(24) != 0) return;
    unsigned d = tb.rnd(kMeshDirs), v = tb.rnd(kMeshVcs);
    if (w.link(d).credit_hold[v]) return;
    w.link(d).credit_hold[v] = true;
    w.link(d).credit_allow[v] = 0;
    bp->until[d][v] = tb.cycle + 8 + tb.rnd(kCreditHoldMax - 8);
    bp->holds++;
  });

  uint64_t start = tb.cycle;
  bool held = false, released = false;
  uint64_t forwarded_while_held = 0;
  while (tb.cycle - start < kTrafficLimit && !tb.watchdog_fired) {
    if (!held && tb.cycle - start >= kHoldStart) {
      tb.note("mesh: neighbor %u holds its link-up low for %" PRIu64 " cycles", kHeldDir, kHoldCycles);
      w.link(kHeldDir).hold_down(true);
      held = true;
      forwarded_while_held = w.forwarded;
    }
    if (held && !released && tb.cycle - start >= kHoldStart + kHoldCycles) {
      w.link(kHeldDir).hold_down(false);
      released = true;
      forwarded_while_held = w.forwarded - forwarded_while_held;
    }
    if (released && w.traffic_done() && threads_done(w, threads, MESH_PHASE_TRAFFIC)) break;
    for (int i = 0; i < 200; i++) tb.step();
    if ((tb.cycle - start) % 4000 < 200 && thread_failed(tb, threads)) break;
  }
  if (!released || !w.traffic_done()) tb.error("the neighbors' traffic did not finish");
  if (!threads_done(w, threads, MESH_PHASE_TRAFFIC)) tb.error("the threads did not finish their mesh traffic");

  // every held credit is let go before the links must empty
  bp->on = false;
  for (unsigned d = 0; d < kMeshDirs; d++)
    for (unsigned v = 0; v < kMeshVcs; v++) w.link(d).credit_hold[v] = false;
  if (!links_up(tb, w)) return 1;
  if (!tb.run_until([&] { return w.quiet(); }, kQuietLimit, "the mesh to settle")) return 1;

  tb.reg_write(REG_RUN_STOP, threads);
  tb.run_until([&] { return (tb.reg_read(REG_STOPPED) & threads) == threads; }, 20000, "the threads to stop");
  tb.retire.finish();
  for (int i = 0; i < 200; i++) tb.step();

  // every credit back on both sides of every link
  for (unsigned d = 0; d < kMeshDirs; d++) {
    if (!w.link(d).idle()) tb.error("mesh %u: credits still owed to the cluster at the end", d);
    for (unsigned v = 0; v < kMeshVcs; v++)
      if (w.link(d).credits(v) != kMeshVcDepth)
        tb.error("mesh %u: %u of %u credits of VC %u returned by the cluster", d, w.link(d).credits(v), kMeshVcDepth, v);
  }
  w.finish();
  check_err_mesh(tb, w, "end");
  if (w.forwarded < kMinForwarded)
    tb.error("only %" PRIu64 " requests passed through the cluster, expected at least %u", w.forwarded, kMinForwarded);
  printf("mesh forward: %" PRIu64 " requests passed through the cluster, %" PRIu64
         " of them while neighbor %u held its link-up low, %" PRIu64 " credit holds\n",
         w.forwarded, forwarded_while_held, kHeldDir, bp->holds);
  printf("run: %" PRIu64 " cycles, %" PRIu64 " instructions retired\n", tb.cycle, tb.retire.retired_total());
  return tb.errors ? 1 : 0;
}

ScenarioRegistration mesh_forward_registration("mesh_forward", scenario_mesh_forward);

}  // namespace

}  // namespace alp
