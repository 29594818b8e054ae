#include <cinttypes>
#include <cstdio>

#include "alp_top2x2_tb.h"

namespace mesh {

namespace {

constexpr unsigned kSource = 0, kCrossed = 1, kFar = 3;
constexpr unsigned kStopMailbox = 24;
constexpr unsigned kResets = 8;
constexpr unsigned kLongestReset = 50;
constexpr unsigned kWarmup = 500;
constexpr unsigned kGapMin = 200, kGapSpread = 800;
constexpr uint64_t kRunLimit = 400000;
constexpr unsigned kDirE = 1;
// cycles between a head on a link and the interface behind it, allowed on either side of a
// reset, and the longest that an answer given before a reset may take to reach the link
constexpr uint64_t kEdge = 8;
constexpr uint64_t kHeld = 16;

enum Op : unsigned { OP_LOAD = 0, OP_STORE = 1, OP_LR = 2, OP_SC = 3, OP_AMO = 4 };

struct Window {
  uint64_t first = 0, last = 0;
  unsigned crossings = 0, errors = 0;
};

uint32_t err_mesh(Tb &tb, unsigned c) {
  uint32_t resp;
  uint32_t v = tb.reg_read(c, ALP_REG_ERR_MESH, &resp);
  if (resp != kRespOkay) tb.error("cluster %u: ERR_MESH read answered %u", c, resp);
  return v;
}

// Traffic from (0,0) to (1,1) crosses (1,0) while (1,0) is reset again and again. The mesh
// fabric of (1,0) keeps running: every request for (1,1) gets its own right answer, and the
// requests that (1,0) holds or receives during its reset get error answers from it.
int scenario_reset_crossed(Tb &tb, const std::vector<uint32_t> &image) {
  const uint32_t scope[kClusters] = {1, 1, 1, 1};
  if (!boot(tb, image, scope)) return 1;
  Hooks hooks(tb);

  // the reset of (1,0) as its units see it
  std::vector<Window> windows;
  bool in_reset = false;
  tb.samplers.push_back([&] {
    bool now = !tb.unit_rst_n[kCrossed];
    if (now && !in_reset) windows.push_back(Window{tb.cycle, tb.cycle});
    if (now) windows.back().last = tb.cycle;
    in_reset = now;
  });

  unsigned far_answers = 0, near_errors = 0, near_data = 0;
  tb.packets.on_answer = [&](const Packets::Answer &a) {
    if (a.requester != kSource) {
      tb.error("reset_crossed: cluster %u answered cluster %u, which sent nothing", a.target, a.requester);
      return;
    }
    if (a.target == kFar) {
      far_answers++;
      if (a.err || a.poison)
        tb.error("reset_crossed: (1,1) answered a request of op %u that arrived at cycle %" PRIu64 " with err %d poison %d",
                 a.op, a.arrived, a.err, a.poison);
      return;
    }
    if (a.target != kCrossed) {
      tb.error("reset_crossed: an answer from cluster %u", a.target);
      return;
    }
    bool loads = a.op == OP_LOAD || a.op == OP_LR || a.op == OP_SC || a.op == OP_AMO;
    if (a.err) {
      near_errors++;
      Window *met = nullptr;
      for (auto &w : windows)
        if (a.arrived <= w.last + kEdge && a.answered >= w.first) met = &w;
      if (!met)
        tb.error("reset_crossed: (1,0) answered with an error outside its resets (op %u, arrived at cycle %" PRIu64
                 ", answered at %" PRIu64 ")",
                 a.op, a.arrived, a.answered);
      else
        met->errors++;
      if (a.poison != loads || a.ack == loads)
        tb.error("reset_crossed: error answer to op %u with ack %d poison %d", a.op, a.ack, a.poison);
      return;
    }
    near_data++;
    for (auto &w : windows) {
      bool during = a.arrived >= w.first && a.arrived + kEdge <= w.last;
      bool caught = a.arrived < w.first && a.answered > w.first + kHeld;
      if (during || caught)
        tb.error("reset_crossed: (1,0) answered op %u without an error although it %s its reset (cycles %" PRIu64
                 " to %" PRIu64 ", arrived at %" PRIu64 ", answered at %" PRIu64 ")",
                 a.op, during ? "arrived in" : "was open at the start of", w.first, w.last, a.arrived, a.answered);
    }
  };

  each_write(tb, 1u << kSource, REG_MAILBOX + 4 * kStopMailbox, 0);
  start(tb, 1u << kSource);
  tb.steps(kWarmup);

  // each reset starts while a request for (1,1) is on the link into (1,0)
  std::vector<unsigned> lengths;
  for (unsigned r = 0; r < kResets && !tb.watchdog_fired; r++) {
    tb.steps(kGapMin + tb.rnd(kGapSpread));
    if (!tb.run_until([&] { return get_bits(tb.dut->o_mesh_valid, kSource * kDirs + kDirE, 1) != 0; }, 4000,
                      "a flit from (0,0) into (1,0)"))
      return 1;
    unsigned cycles = 1 + tb.rnd(kLongestReset);
    lengths.push_back(cycles);
    reset_cluster(tb, kCrossed, cycles);
  }
  tb.steps(kWarmup);
  each_write(tb, 1u << kSource, REG_MAILBOX + 4 * kStopMailbox, 1);
  wait_pass(tb, 1u << kSource, kRunLimit);
  stop(tb, 1u << kSource);
  if (!wait_memory(tb, kCrossed)) return 1;
  tb.packets.finish();

  for (unsigned c = 0; c < kClusters; c++)
    if (uint32_t n = err_mesh(tb, c)) tb.error("cluster %u: ERR_MESH %u", c, n);
  unsigned crossed = 0, caught = 0;
  for (unsigned i = 0; i < windows.size(); i++) {
    Window &w = windows[i];
    for (uint64_t at : tb.packets.crossings(kCrossed))
      if (at >= w.first && at <= w.last) w.crossings++;
    crossed += w.crossings;
    caught += w.errors;
    printf("reset_crossed: reset %u of %u cycles, %u requests crossed (1,0) in it, %u error answers\n", i + 1,
           i < lengths.size() ? lengths[i] : 0, w.crossings, w.errors);
  }
  if (windows.size() != kResets) tb.error("reset_crossed: %zu resets seen, %u applied", windows.size(), kResets);
  if (!far_answers || !crossed) tb.error("reset_crossed: no request for (1,1) crossed (1,0) in its reset");
  if (!near_errors) tb.error("reset_crossed: no request met (1,0) in its reset");
  printf("reset_crossed: %u answers from (1,1), all right, %u of their requests crossed (1,0) in its resets, "
         "(1,0) gave %u error answers and %u with data\n",
         far_answers, crossed, near_errors, near_data);
  return tb.errors ? 1 : 0;
}

ScenarioEntry reset_crossed_entry("reset_crossed", scenario_reset_crossed);

}  // namespace

}  // namespace mesh
