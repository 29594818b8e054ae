#include <cinttypes>
#include <cstdio>

#include "alp_top2x2_tb.h"

namespace mesh {

namespace {

constexpr uint32_t kAllClusters = 0xF;
constexpr uint32_t kThreadMask = (1u << kThreads) - 1;
constexpr uint32_t kPass = ALP_MAILBOX_PASS;
constexpr uint32_t kFailMask = 0xFFFF0000;
constexpr uint32_t kFail = ALP_MAILBOX_FAIL(0);
constexpr uint32_t kRespSlverr = 2;
constexpr uint32_t kTick = 256;
// An access that reaches the victim just after its reset waits for the bank sweep, which takes
// longer than two periods of 256 cycles. The short resets use the reset value of TICK_PERIOD, so
// that such an access is answered before its timeout and no late answer is counted.
constexpr uint32_t kShortTick = 0x1000;
constexpr uint64_t kRunLimit = 400000;
constexpr unsigned kResetCycles = 16;

// mailboxes and layout of the fault program
constexpr unsigned kModeMailbox = 24, kVictimMailbox = 25, kGateMailbox = 26, kDoneMailbox = 8;
constexpr unsigned kModeHeld = 1, kModeShort = 2;
constexpr unsigned kIterations = 4;
constexpr uint32_t kSinkOffset = 0x7800;

// latency program
constexpr unsigned kLatencyMailbox = 16;

unsigned xpos(unsigned c) { return c % kMeshW; }
unsigned ypos(unsigned c) { return c / kMeshW; }

uint32_t err_mesh(Tb &tb, unsigned c) {
  uint32_t resp;
  uint32_t v = tb.reg_read(c, ALP_REG_ERR_MESH, &resp);
  if (resp != kRespOkay) tb.error("cluster %u: ERR_MESH read answered %u", c, resp);
  return v;
}

uint64_t err_mesh_sum(Tb &tb, uint32_t clusters) {
  uint64_t sum = 0;
  for (unsigned c = 0; c < kClusters; c++)
    if ((clusters >> c) & 1) sum += err_mesh(tb, c);
  return sum;
}

// XY routing: the request turns at (x_to, y_from), the answer at (x_from, y_to)
bool crosses(unsigned victim, unsigned from, unsigned to) {
  unsigned request_turn = ypos(from) * kMeshW + xpos(to);
  unsigned answer_turn = ypos(to) * kMeshW + xpos(from);
  return victim != to && (victim == request_turn || victim == answer_turn);
}

bool run_all(Tb &tb, const std::vector<uint32_t> &image, uint32_t clusters) {
  const uint32_t scope[kClusters] = {1, 1, 1, 1};
  if (!boot(tb, image, scope)) return false;
  start(tb, clusters);
  return true;
}

int scenario_traffic(Tb &tb, const std::vector<uint32_t> &image) {
  if (!run_all(tb, image, kAllClusters)) return 1;
  wait_pass(tb, kAllClusters, kRunLimit);
  stop(tb, kAllClusters);
  for (unsigned c = 0; c < kClusters; c++)
    if (uint32_t n = err_mesh(tb, c)) tb.error("cluster %u: ERR_MESH %u after clean traffic", c, n);
  printf("traffic: 32 threads passed, no mesh drop\n");
  return tb.errors ? 1 : 0;
}

// the fabric resets under running traffic; the mesh and the barrier tree are outside its reset
int scenario_fabric(Tb &tb, const std::vector<uint32_t> &image) {
  if (!run_all(tb, image, kAllClusters)) return 1;
  tb.steps(3000);
  tb.run_until(
      [&] {
        for (auto &l : tb.lite)
          if (!l->idle()) return false;
        return true;
      },
      4000, "the AXI4-Lite ports to empty");
  uint64_t flits_before = 0;
  tb.note("fabric reset for %u cycles under traffic", kResetCycles);
  tb.axi_rst_n = false;
  tb.steps(kResetCycles);
  flits_before = tb.dut->o_mesh_valid;
  tb.axi_rst_n = true;
  tb.step();
  tb.note("mesh valid at the release %#" PRIx64 ", in the first cycle after %#" PRIx64, flits_before,
          (uint64_t)tb.dut->o_mesh_valid);
  wait_pass(tb, kAllClusters, kRunLimit);
  stop(tb, kAllClusters);
  for (unsigned c = 0; c < kClusters; c++)
    if (uint32_t n = err_mesh(tb, c)) tb.error("cluster %u: ERR_MESH %u after a fabric reset", c, n);
  printf("fabric: traffic passed through a fabric reset, no mesh drop\n");
  return tb.errors ? 1 : 0;
}

int scenario_latency(Tb &tb, const std::vector<uint32_t> &image) {
  if (!run_all(tb, image, kAllClusters)) return 1;
  wait_pass(tb, kAllClusters, kRunLimit);
  stop(tb, kAllClusters);
  uint32_t one = tb.reg_read(0, REG_MAILBOX + 4 * kLatencyMailbox);
  uint32_t two = tb.reg_read(0, REG_MAILBOX + 4 * (kLatencyMailbox + 1));
  uint32_t pair = tb.reg_read(0, REG_MAILBOX + 4 * (kLatencyMailbox + 2));
  uint32_t chain = tb.reg_read(0, REG_MAILBOX + 4 * (kLatencyMailbox + 3));
  if (!chain || one <= pair || two <= pair) {
    tb.error("latency: no figures in the mailboxes (%u %u %u %u)", one, two, pair, chain);
    return 1;
  }
  printf("latency: remote load-to-use %.1f cycles over one hop, %.1f over two (%u dependent loads, rdcycle pair %u)\n",
         (double)(one - pair) / chain, (double)(two - pair) / chain, chain, pair);
  return tb.errors ? 1 : 0;
}

bool phase_done(Tb &tb, uint32_t clusters) {
  uint64_t start = tb.cycle;
  while (tb.cycle - start < kRunLimit && !tb.watchdog_fired) {
    bool all = true;
    for (unsigned c = 0; c < kClusters && all; c++) {
      if (!((clusters >> c) & 1)) continue;
      for (unsigned t = 0; t < kThreads; t++) {
        uint32_t status = tb.reg_read(c, REG_MAILBOX + 4 * t);
        if ((status & kFailMask) == kFail) {
          tb.error("cluster %u thread %u reported %#x", c, t, status);
          return false;
        }
        if (tb.reg_read(c, REG_MAILBOX + 4 * (kDoneMailbox + t)) != 1) all = false;
      }
    }
    if (all) return true;
    tb.steps(2000);
  }
  tb.error("the disturbed phase did not end");
  return false;
}

void set_program(Tb &tb, uint32_t clusters, unsigned mode, unsigned victim, unsigned gate) {
  each_write(tb, clusters, ALP_REG_TICK_PERIOD, mode == kModeHeld ? kTick : kShortTick);
  each_write(tb, clusters, REG_MAILBOX + 4 * kModeMailbox, mode);
  each_write(tb, clusters, REG_MAILBOX + 4 * kVictimMailbox, victim);
  each_write(tb, clusters, REG_MAILBOX + 4 * kGateMailbox, gate);
}

// the victim comes back: swept, loaded and started straight into phase B
bool rejoin(Tb &tb, const std::vector<uint32_t> &image, unsigned victim, unsigned mode) {
  if (!wait_memory(tb, victim) || !load_image(tb, 1u << victim, image)) return false;
  each_write(tb, 1u << victim, REG_BAR_SCOPE, 1);
  each_write(tb, 1u << victim, REG_BAR_PRESET, 0x55);
  set_program(tb, 1u << victim, mode, victim, 2);
  each_write(tb, kAllClusters & ~(1u << victim), REG_MAILBOX + 4 * kGateMailbox, 2);
  start(tb, 1u << victim);
  wait_pass(tb, kAllClusters, kRunLimit);
  stop(tb, kAllClusters);
  return true;
}

// every answer of the victim in its reset is an error answer of the right form, and every
// other answer carries no error
void watch_answers(Tb &tb, unsigned victim, const bool &down, unsigned &victim_errors) {
  tb.packets.on_answer = [&tb, victim, &down, &victim_errors](const Packets::Answer &a) {
    bool loads = a.kind == 0 && a.op != 1 && a.op < 5;
    if (a.target == victim && down && a.err) {
      victim_errors++;
      if (a.poison != loads) tb.error("cluster %u: error answer to op %u with poison %d", victim, a.op, a.poison);
    } else if (a.target == victim && down) {
      tb.error("cluster %u answered op %u of cluster %u without an error while held in reset", victim, a.op, a.requester);
    } else if (a.err || a.poison) {
      tb.error("cluster %u answered op %u of cluster %u with err %d poison %d", a.target, a.op, a.requester, a.err,
               a.poison);
    }
  };
}

// Cluster (1,0) is held in reset while the others send to it and through it. Its router keeps
// forwarding, so every access through it returns its data, and its mesh interface answers every
// access to it with an error, which no cluster counts as a drop.
int scenario_held(Tb &tb, const std::vector<uint32_t> &image) {
  const unsigned victim = 1;
  const uint32_t live = kAllClusters & ~(1u << victim);
  const uint32_t scope[kClusters] = {1, 1, 1, 1};
  if (!boot(tb, image, scope)) return 1;
  Hooks hooks(tb);
  bool down = true;
  unsigned victim_errors = 0;
  watch_answers(tb, victim, down, victim_errors);
  tb.note("cluster (1,0) held in reset");
  tb.rst_n[victim] = false;
  tb.steps(100);
  set_program(tb, live, kModeHeld, victim, 0);
  start(tb, live);
  each_write(tb, live, REG_MAILBOX + 4 * kGateMailbox, 1);
  if (!phase_done(tb, live)) return 1;

  // one error answer for each access to the victim
  const unsigned expected = 2 * 3 * kThreads * kIterations;
  if (victim_errors != expected)
    tb.error("held: %u error answers from (1,0), expected one for each of %u accesses", victim_errors, expected);
  uint64_t dropped = err_mesh_sum(tb, live);
  if (dropped) tb.error("held: ERR_MESH of the live clusters adds up to %" PRIu64 ", expected 0", dropped);
  unsigned poisoned = 0, through = 0;
  for (unsigned c = 0; c < kClusters; c++) {
    if (!((live >> c) & 1)) continue;
    for (unsigned k = 0; k < kClusters; k++)
      if (k != c && crosses(victim, c, k)) through += kThreads * kIterations;
    for (unsigned t = 0; t < kThreads; t++) {
      uint32_t resp;
      tb.reg_read(c, kWindowBit | (kSinkOffset + 32 * t + 8 * victim), &resp);
      if (resp == kRespSlverr)
        poisoned++;
      else
        tb.error("held: cluster %u thread %u load from (1,0) in reset not poisoned (resp %u)", c, t, resp);
    }
  }
  tb.note("held: %u error answers, %u loads poisoned, %u accesses through (1,0)", victim_errors, poisoned, through);
  tb.rst_n[victim] = true;
  down = false;
  if (!rejoin(tb, image, victim, kModeHeld)) return 1;
  for (unsigned c = 0; c < kClusters; c++)
    if (uint32_t n = err_mesh(tb, c)) tb.error("held: cluster %u ERR_MESH %u after phase B", c, n);
  printf("held: %u error answers from (1,0), no drop counted, %u poisoned loads, %u accesses through (1,0), every "
         "path works after the release\n",
         victim_errors, poisoned, through);
  return tb.errors ? 1 : 0;
}

// The victim is reset for a moment while it forwards or receives a flit. Accesses to it may
// fail, accesses through it return their data, and no cluster counts a drop.
int scenario_short(Tb &tb, const std::vector<uint32_t> &image, unsigned victim, const char *name) {
  const uint32_t live = kAllClusters & ~(1u << victim);
  const uint32_t scope[kClusters] = {1, 1, 1, 1};
  if (!boot(tb, image, scope)) return 1;
  Hooks hooks(tb);

  // error answers only from the victim, and only around its reset
  uint64_t first = 0, last = 0;
  bool down = false;
  unsigned victim_errors = 0;
  tb.samplers.push_back([&] {
    if (!tb.unit_rst_n[victim] && !down) first = tb.cycle;
    if (!tb.unit_rst_n[victim]) last = tb.cycle;
    down |= !tb.unit_rst_n[victim];
  });
  tb.packets.on_answer = [&](const Packets::Answer &a) {
    constexpr uint64_t kEdge = 8;
    bool around = down && a.arrived <= last + kEdge && a.answered >= first;
    if (!a.err && !a.poison) return;
    if (a.target != victim || !around)
      tb.error("%s: cluster %u answered op %u of cluster %u with err %d poison %d (arrived at cycle %" PRIu64 ")", name,
               a.target, a.op, a.requester, a.err, a.poison, a.arrived);
    else
      victim_errors++;
  };

  set_program(tb, kAllClusters, kModeShort, victim, 0);
  start(tb, live);
  each_write(tb, live, REG_MAILBOX + 4 * kGateMailbox, 1);
  // a flit leaves the victim and another one is on its way into it
  auto busy = [&] {
    bool out = get_bits(tb.dut->o_mesh_valid, victim * kDirs, kDirs) != 0;
    bool in = false;
    for (unsigned c = 0; c < kClusters; c++) {
      if (c == victim) continue;
      unsigned dx = xpos(victim) - xpos(c) + 1, dy = ypos(victim) - ypos(c) + 1;
      int dir = dx == 2 && dy == 1 ? 1 : dx == 0 && dy == 1 ? 3 : dy == 2 && dx == 1 ? 2 : dy == 0 && dx == 1 ? 0 : -1;
      if (dir >= 0 && get_bits(tb.dut->o_mesh_valid, c * kDirs + (unsigned)dir, 1)) in = true;
    }
    return out && in;
  };
  if (!tb.run_until(busy, 40000, "flits through the victim")) return 1;
  reset_cluster(tb, victim, kResetCycles);
  if (!phase_done(tb, live)) return 1;
  uint64_t dropped = err_mesh_sum(tb, live);
  if (dropped) tb.error("%s: ERR_MESH of the live clusters adds up to %" PRIu64 ", expected 0", name, dropped);
  if (!rejoin(tb, image, victim, kModeShort)) return 1;
  for (unsigned c = 0; c < kClusters; c++)
    if (uint32_t n = err_mesh(tb, c)) tb.error("%s: cluster %u ERR_MESH %u after phase B", name, c, n);
  printf("%s: %u error answers from the victim in its reset, no drop counted, every path works after it\n", name,
         victim_errors);
  return tb.errors ? 1 : 0;
}

ScenarioEntry traffic_entry("traffic", scenario_traffic);
ScenarioEntry fabric_entry("fabric", scenario_fabric);
ScenarioEntry latency_entry("latency", scenario_latency);
ScenarioEntry held_entry("held", scenario_held);
ScenarioEntry forwarding_entry("reset_forwarding", [](Tb &tb, const std::vector<uint32_t> &image) {
  return scenario_short(tb, image, 1, "reset_forwarding");
});
ScenarioEntry receiving_entry("reset_receiving", [](Tb &tb, const std::vector<uint32_t> &image) {
  return scenario_short(tb, image, 3, "reset_receiving");
});

}  // namespace

}  // namespace mesh
