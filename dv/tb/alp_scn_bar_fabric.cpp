#include <cinttypes>
#include <cstdio>
#include <string>

#include "alp_tb.h"

namespace alp {

namespace {

constexpr unsigned kBarrier = 1;
constexpr uint8_t kCurrent = 1u << (2 * kBarrier);
constexpr uint8_t kNext = 1u << (2 * kBarrier + 1);
constexpr uint8_t kPreset = 0x55;
constexpr unsigned kEast = 1;
constexpr unsigned kSouth = 2;
constexpr unsigned kHoldCycles = 400;
constexpr unsigned kSettleCycles = 150;
constexpr unsigned kClusterResetCycles = 16;
constexpr uint64_t kPassLimit = 400;

// The east and south children of the root at (0,0), as the tree sees them. Each child keeps
// the last o_bar_down value that it took while this node's link-up was high, because an input
// whose link is down holds its last value.
struct Children {
  Tb &tb;
  uint8_t east_up = 0;
  uint8_t view[4] = {};
  bool seen[4] = {};
  bool check = false;
  uint8_t expect = 0;
  const char *phase = "";
  const char *reported = nullptr;
  unsigned mismatches = 0;
  bool early_pass = false;
  bool allow_pass = false;

  void drive() {
    Valp_cluster *d = tb.dut;
    d->i_bar_link_up = 1u << kEast | 1u << kSouth;
    d->i_bar_up = (uint32_t)east_up << (8 * kEast);
  }

  void sample() {
    Valp_cluster *d = tb.dut;
    for (unsigned dir : {kEast, kSouth}) {
      if ((d->o_bar_link_up >> dir) & 1) {
        view[dir] = (uint8_t)(d->o_bar_down >> (8 * dir));
        seen[dir] = true;
      }
      if (!check || view[dir] == expect) continue;
      mismatches++;
      if (reported != phase)
        tb.error("barrier tree: %s: the %s child sees a global OR of 0x%02x, expected 0x%02x", phase,
                 dir == kEast ? "east" : "south", view[dir], expect);
      reported = phase;
    }
    if (!allow_pass && !early_pass && tb.retire.released(kBarrier, 0)) {
      early_pass = true;
      tb.error("barrier tree: %s: %u threads passed barrier %u before the east child arrived", phase,
               tb.retire.released(kBarrier, 0), kBarrier);
    }
  }

  bool both(uint8_t value) const { return seen[kEast] && seen[kSouth] && view[kEast] == value && view[kSouth] == value; }
};

void fabric_reset(Tb &tb, unsigned cycles) {
  tb.axi_rst_n = false;
  for (unsigned i = 0; i < cycles; i++) tb.step();
  tb.axi_rst_n = true;
}

void hold(Tb &tb, unsigned cycles) {
  for (unsigned i = 0; i < cycles && !tb.watchdog_fired; i++) tb.step();
}

uint32_t mailboxes_passed(Tb &tb, uint32_t mask) {
  uint32_t passed = 0;
  for (unsigned t = 0; t < 32; t++)
    if (((mask >> t) & 1) && tb.reg_read(REG_MAILBOX + 4 * t) == kMailboxPass) passed |= 1u << t;
  return passed;
}

// A global barrier held by the east child, through fabric resets of one to three cycles, and
// then a cluster reset's frozen contribution through one more fabric reset.
int scenario_bar_fabric(Tb &tb) {
  std::vector<uint32_t> words = read_words(plusarg_str("image", ""));
  if (words.empty()) {
    tb.error("no program image");
    return 1;
  }
  reset_all(tb);
  if (!wait_memory(tb) || !load_image(tb, words)) return 1;

  Children children{tb};
  tb.drivers.push_back([&] { children.drive(); });
  tb.samplers.push_back([&] { children.sample(); });
  uint32_t all = tb.cfg.threads() >= 32 ? 0xFFFFFFFFu : (1u << tb.cfg.threads()) - 1;
  unsigned threads = tb.cfg.threads();

  // east child not arrived
  children.east_up = kCurrent;
  children.phase = "east child not arrived";
  tb.reg_write(REG_BAR_SCOPE, 1u << kBarrier);
  tb.reg_write(REG_BOOT_PC, (uint32_t)kLocalBase);
  tb.reg_write(REG_BAR_PRESET, kPreset);
  tb.retire.set_participants(all, kPreset);
  tb.reg_write(REG_RUN_START, all);
  if (!tb.run_until([&] { return tb.retire.arrived(kBarrier, 0) == threads && children.both(kCurrent | kNext); },
                    4000, "every thread to arrive"))
    return 1;
  tb.note("barrier tree: every thread arrived, the east child holds the barrier");
  children.expect = kCurrent | kNext;
  children.check = true;
  hold(tb, kHoldCycles);

  for (unsigned cycles = 1; cycles <= 3; cycles++) {
    tb.note("barrier tree: fabric reset, %u cycles", cycles);
    fabric_reset(tb, cycles);
    hold(tb, kSettleCycles);
  }
  uint32_t early = mailboxes_passed(tb, all);
  if (early) tb.error("barrier tree: threads %#x reported a pass before the east child arrived", early);
  printf("barrier tree: %u of %u threads passed while the east child held the barrier\n",
         tb.retire.released(kBarrier, 0), threads);

  // east child arrives
  children.check = false;
  children.allow_pass = true;
  children.east_up = kNext;
  uint64_t arrival = tb.cycle;
  if (!tb.run_until([&] { return tb.retire.released(kBarrier, 0) == threads; }, kPassLimit,
                    "every thread to pass after the east child arrived"))
    return 1;
  printf("barrier tree: every thread passed %" PRIu64 " cycles after the east child arrived\n", tb.cycle - arrival);
  uint32_t passed = 0;
  uint64_t start = tb.cycle;
  while (passed != all && tb.cycle - start < 20000 && !tb.watchdog_fired) {
    passed = mailboxes_passed(tb, all);
    hold(tb, 64);
  }
  if (passed != all) tb.error("barrier tree: mailboxes show passes %#x of %#x", passed, all);

  // frozen contribution: the running threads hold the next phase's bit, the east child nothing
  children.east_up = 0;
  children.phase = "frozen contribution";
  if (!tb.run_until([&] { return children.both(kNext); }, 200, "the global OR of the own threads")) return 1;
  children.expect = kNext;
  children.check = true;
  tb.note("barrier tree: cluster reset with the next phase's bit in scope");
  tb.rst_n = false;
  hold(tb, kClusterResetCycles);
  tb.rst_n = true;
  if (!wait_memory(tb)) return 1;
  unsigned cycles = 1 + tb.rnd(3);
  tb.note("barrier tree: fabric reset, %u cycles, no BAR_PRESET since the cluster reset", cycles);
  fabric_reset(tb, cycles);
  hold(tb, kSettleCycles);

  // the contribution follows the cluster once the preset has reached it
  tb.reg_write(REG_BAR_SCOPE, 1u << kBarrier);
  LiteOpP preset = tb.lite.write(REG_BAR_PRESET, 0);
  tb.run_until([&] { return preset->accepted; }, 4000, "the BAR_PRESET write");
  children.check = false;
  tb.run_until([&] { return preset->done; }, 4000, "the BAR_PRESET response");
  hold(tb, 16);
  children.phase = "after BAR_PRESET";
  children.expect = 0;
  children.check = true;
  hold(tb, 64);

  printf("barrier tree: %u cycles in which a child saw a wrong global OR\n", children.mismatches);
  return tb.errors ? 1 : 0;
}

ScenarioRegistration bar_fabric_registration("bar_fabric", scenario_bar_fabric);

}  // namespace

}  // namespace alp
