#include <cinttypes>
#include <cstdio>

#include "alp_mesh_world.h"

namespace alp {

namespace {

constexpr unsigned kResetCycles = 16;
constexpr unsigned kProbeSrc = 4;
constexpr uint64_t kProbeOffset = 0x100;
constexpr unsigned kLineCut = 0x10;

// a load of a word that the reset has cleared, presented as early as the link allows
uint32_t probe(MeshWorld &w) {
  Flit f = w.request(kProbeSrc, w.own, OP_LOAD, 0, 8, (uint64_t)kTagAll << 21 | (w.inject_base() + kProbeOffset), 0);
  f.set(kId, kIdW, 9);
  Outstanding o;
  o.op = OP_LOAD;
  o.value = 0;
  return w.issue(kProbeSrc, kDirS, f, o);
}

bool wait_for(Tb &tb, MeshWorld &w, unsigned src, uint32_t key, const char *what) {
  WorldCluster &c = w.cluster(src);
  return tb.run_until([&] { return !c.outstanding.count(key); }, 20000, what);
}

// traffic into and through the cluster, with requests in flight when the reset comes
int scenario_mesh_reset(Tb &tb, bool cluster) {
  const char *which = cluster ? "cluster reset" : "fabric reset";
  MeshWorld &w = mesh_world(tb);
  if (!boot(tb, w)) return 1;
  start_traffic(w, 400, 25);
  uint64_t start = tb.cycle;
  if (!tb.run_until([&] { return tb.cycle - start > 400 && w.open_requests() >= 8; }, 20000, "requests in flight"))
    return 1;
  uint64_t falls[kMeshDirs];
  for (unsigned d = 0; d < kMeshDirs; d++) falls[d] = w.link(d).falls;
  MeshLink &south = w.link(kDirS);
  unsigned in_flight = w.open_requests();

  if (cluster) {
    // the west neighbor is in the middle of a line write when the reset comes
    w.paused = true;
    MeshLink &west = w.link(kDirW);
    if (!tb.run_until([&] { return west.idle(); }, 4000, "the west link to empty")) return 1;
    uint64_t words[8] = {1, 2, 3, 4, 5, 6, 7, 8};
    Packet line = w.line_write(1, w.own, w.line_base() + kLineCut, words, 0);
    Outstanding o;
    o.op = OP_STORE;
    o.expect = Expect::kDataOrNone;
    uint64_t sent = west.flits_out;
    w.issue(1, kDirW, line[0], o, Packet(line.begin() + 1, line.end()));
    if (!tb.run_until([&] { return west.flits_out - sent >= 2; }, 4000, "the line write to start")) return 1;
    in_flight = w.open_requests();
    w.cluster_reset();
    tb.note("%s with %u requests in flight and a line write open on the west link", which, in_flight);
    tb.rst_n = false;
    for (unsigned i = 0; i < kResetCycles; i++) tb.step();
    tb.rst_n = true;
    uint64_t release = tb.cycle;
    south.gap_percent = 0;
    uint32_t key = probe(w);
    if (!links_up(tb, w)) return 1;
    for (unsigned d = 0; d < kMeshDirs; d++) {
      if (w.link(d).falls == falls[d]) tb.error("%s: link-up toward %u never fell", which, d);
      tb.note("%s: link %u live again %" PRIu64 " cycles after the release", which, d, w.link(d).went_live - release);
    }
    if (!wait_for(tb, w, kProbeSrc, key, "the first load after the reset")) return 1;
    tb.note("%s: first load answered %" PRIu64 " cycles after the release", which, tb.cycle - release);
    south.gap_percent = 20;
    if (!wait_memory(tb)) return 1;
    w.paused = false;
  } else {
    tb.note("%s with %u requests in flight", which, in_flight);
    tb.axi_rst_n = false;
    for (unsigned i = 0; i < kResetCycles; i++) tb.step();

    // the mesh is outside the fabric's reset, so a flit in its first cycle after is taken as any other
    w.paused = true;
    if (!tb.run_until([&] { return south.can_send(1); }, 4000, "room for the probe")) return 1;
    south.gap_percent = 0;
    uint32_t key = probe(w);
    uint64_t sent = south.flits_out;
    tb.axi_rst_n = true;
    tb.step();
    if (south.flits_out != sent + 1) tb.error("%s: probe flit not presented in the first cycle after it", which);
    south.gap_percent = 20;
    w.paused = false;
    if (!wait_for(tb, w, kProbeSrc, key, "the first load after the reset")) return 1;
    for (unsigned d = 0; d < kMeshDirs; d++)
      if (w.link(d).falls != falls[d]) tb.error("%s: link-up toward %u fell", which, d);
  }

  if (!wait_quiet(tb, w, "the traffic after the reset")) return 1;
  w.finish();
  check_err_mesh(tb, w, "end");
  printf("%s: %u requests in flight at the reset, every link up again, first load answered\n", which, in_flight);
  return tb.errors ? 1 : 0;
}

}  // namespace

ScenarioRegistration mesh_reset_cluster_registration("mesh_reset_cluster",
                                                     [](Tb &tb) { return scenario_mesh_reset(tb, true); });
ScenarioRegistration mesh_reset_fabric_registration("mesh_reset_fabric",
                                                    [](Tb &tb) { return scenario_mesh_reset(tb, false); });

}  // namespace alp
