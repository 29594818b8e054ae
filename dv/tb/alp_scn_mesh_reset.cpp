#include <cinttypes>
#include <cstdio>

#include "alp_mesh_world.h"

namespace alp {

namespace {

constexpr unsigned kResetCycles = 16;
constexpr unsigned kProbeSrc = 4;
constexpr uint64_t kProbeOffset = 0x100;
constexpr unsigned kLineCut = 0x10;
// cycles for the flits that a neighbor has sent to reach the mesh interface
constexpr unsigned kSettle = 8;
constexpr uint64_t kProbeMark = 0x5EED5EED0000A11Cull;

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

  // the probe's word holds a value that only the sweep after a cluster reset clears
  Flit mark = w.request(kProbeSrc, w.own, OP_STORE, 0, 8, (uint64_t)kTagAll << 21 | (w.inject_base() + kProbeOffset),
                        kProbeMark);
  Outstanding stored;
  stored.op = OP_STORE;
  if (!wait_for(tb, w, kProbeSrc, w.issue(kProbeSrc, kDirS, mark, stored), "the probe word's store")) return 1;

  start_traffic(w, 400, 25);
  uint64_t start = tb.cycle;
  if (!tb.run_until([&] { return tb.cycle - start > 400 && w.open_requests() >= 8; }, 20000, "requests in flight"))
    return 1;
  uint64_t falls[kMeshDirs];
  for (unsigned d = 0; d < kMeshDirs; d++) falls[d] = w.link(d).falls;
  uint64_t output_falls = tb.neighbors.link_up_falls;
  MeshLink &south = w.link(kDirS);
  unsigned in_flight = w.open_requests();

  if (cluster) {
    // the west neighbor holds a line write after two flits until the reset has begun, so the
    // line write is open at the cluster when its reset begins
    w.paused = true;
    MeshLink &west = w.link(kDirW);
    if (!tb.run_until([&] { return west.idle(); }, 4000, "the west link to empty")) return 1;
    uint64_t words[8] = {1, 2, 3, 4, 5, 6, 7, 8};
    Packet line = w.line_write(1, w.own, w.line_base() + kLineCut, words, 0);
    Outstanding o;
    o.op = OP_STORE;
    int line_answers = 0;
    bool line_error = false;
    o.on_answer = [&](const Flit &answer) {
      line_answers++;
      line_error = answer.get(kErr, 1);
    };
    uint64_t sent = west.flits_out;
    w.issue(1, kDirW, line[0], o, Packet(line.begin() + 1, line.end()));
    if (!tb.run_until([&] { return west.flits_out - sent >= 2; }, 4000, "the line write to start")) return 1;
    west.gap_percent = 100;
    for (unsigned i = 0; i < kSettle; i++) tb.step();
    w.paused = false;
    in_flight = w.open_requests();
    tb.note("%s with %u requests in flight and a line write open on the west link", which, in_flight);
    tb.rst_n = false;
    for (unsigned i = 0; i < kResetCycles; i++) {
      tb.step();
      if (i == tb.reset_latency) west.gap_percent = 20;
    }

    // the probe is taken in the first cycle in which the units are out of reset
    w.paused = true;
    south.gap_percent = 0;
    if (!tb.run_until([&] { return south.can_send(1); }, 400, "room for the probe")) return 1;
    tb.rst_n = true;
    uint64_t release = tb.cycle;
    for (unsigned i = 0; i < tb.reset_latency; i++) tb.step();
    if (!south.can_send(1)) tb.error("%s: the south link cannot present the probe in the first cycle", which);
    uint32_t key = probe(w);
    sent = south.flits_out;
    tb.step();
    if (south.flits_out != sent + 1) tb.error("%s: probe flit not presented in the first cycle after the reset", which);
    w.paused = false;
    if (!wait_for(tb, w, kProbeSrc, key, "the first load after the reset")) return 1;
    tb.note("%s: first load answered %" PRIu64 " cycles after the release", which, tb.cycle - release);
    south.gap_percent = 20;
    if (!wait_memory(tb)) return 1;
    if (!wait_quiet(tb, w, "the traffic after the reset")) return 1;
    // A line write that the router still holds when the reset ends reaches the mesh interface
    // after it and is written as usual, so a good acknowledgment must come with the line in memory.
    if (line_answers != 1)
      tb.error("%s: the line write open at the reset got %d answers, expected exactly one", which, line_answers);
    if (line_answers == 1 && !line_error) {
      tb.note("%s: the line write reached the mesh interface after the reset and was acknowledged", which);
      uint64_t base = (w.line_base() + kLineCut) * 64;
      for (unsigned k = 0; k < 8; k++) {
        Flit f = w.request(kProbeSrc, w.own, OP_LOAD, 0, 8, (uint64_t)kTagAll << 21 | (base + 8 * k), 0);
        f.set(kId, kIdW, 9);
        Outstanding o;
        o.op = OP_LOAD;
        o.value = words[k];
        if (!wait_for(tb, w, kProbeSrc, w.issue(kProbeSrc, kDirS, f, o), "a load of the acknowledged line")) return 1;
      }
      if (!wait_quiet(tb, w, "the loads of the acknowledged line")) return 1;
    }
  } else {
    tb.note("%s with %u requests in flight", which, in_flight);
    tb.axi_rst_n = false;
    for (unsigned i = 0; i < kResetCycles; i++) tb.step();

    // the mesh is outside the fabric's reset, so a flit in its first cycle after is taken as any other
    w.paused = true;
    if (!tb.run_until([&] { return south.can_send(1); }, 4000, "room for the probe")) return 1;
    south.gap_percent = 0;
    uint32_t key = probe(w);
    w.cluster(kProbeSrc).outstanding[key].value = kProbeMark;
    uint64_t sent = south.flits_out;
    tb.axi_rst_n = true;
    tb.step();
    if (south.flits_out != sent + 1) tb.error("%s: probe flit not presented in the first cycle after it", which);
    south.gap_percent = 20;
    w.paused = false;
    if (!wait_for(tb, w, kProbeSrc, key, "the first load after the reset")) return 1;
    if (!wait_quiet(tb, w, "the traffic after the reset")) return 1;
  }

  // neither reset takes a link down
  for (unsigned d = 0; d < kMeshDirs; d++)
    if (w.link(d).falls != falls[d]) tb.error("%s: link-up toward %u fell", which, d);
  if (tb.neighbors.link_up_falls != output_falls) tb.error("%s: a mesh link-up output fell", which);
  w.finish();
  check_err_mesh(tb, w, "end");
  printf("%s: %u requests in flight at the reset, every link up throughout, first load answered\n", which, in_flight);
  return tb.errors ? 1 : 0;
}

}  // namespace

ScenarioRegistration mesh_reset_cluster_registration("mesh_reset_cluster",
                                                     [](Tb &tb) { return scenario_mesh_reset(tb, true); });
ScenarioRegistration mesh_reset_fabric_registration("mesh_reset_fabric",
                                                    [](Tb &tb) { return scenario_mesh_reset(tb, false); });

}  // namespace alp
