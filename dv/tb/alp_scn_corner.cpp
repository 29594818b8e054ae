#include <cinttypes>
#include <cstdio>
#include <fstream>
#include <map>
#include <memory>
#include <sstream>

#include "alp_scoreboard.h"
#include "alp_tb.h"

namespace alp {

constexpr uint32_t kOffsetMask = (1u << 21) - 1;

std::map<std::string, uint64_t> program_symbols(Tb &tb) {
  std::map<std::string, uint64_t> table;
  std::string image = plusarg_str("image", "");
  std::string path = image.substr(0, image.rfind('.')) + ".sym";
  std::ifstream in(path);
  if (!in) {
    tb.error("cannot read the symbols %s", path.c_str());
    return table;
  }
  std::string line;
  while (std::getline(in, line)) {
    std::istringstream ls(line);
    std::string addr, kind, name;
    if (ls >> addr >> kind >> name) table[name] = std::stoull(addr, nullptr, 16);
  }
  return table;
}

uint32_t symbol_offset(Tb &tb, const std::map<std::string, uint64_t> &table, const char *name) {
  auto it = table.find(name);
  if (it == table.end()) {
    tb.error("the program has no symbol %s", name);
    return 0;
  }
  return (uint32_t)it->second & kOffsetMask;
}

namespace {

uint32_t disabled_threads(Tb &tb) {
  uint32_t defect = tb.reg_read(REG_QUAD_DEFECT);
  uint32_t threads = 0;
  for (unsigned q = 0; q < tb.cfg.quads; q++)
    if ((defect >> q) & 1) threads |= 0xFu << (4 * q);
  return threads;
}

// Flips bits of the code word that holds a local offset: one for a corrected error, two for
// an uncorrectable one. The bits are found as those that a window write of data bit 0 changes,
// which are that bit and its three check bits, so two of them never read as poison.
bool place_error(Tb &tb, uint32_t offset, unsigned flips) {
  offset &= ~7u;
  uint32_t resp = 0;
  uint32_t low = tb.window_read(offset, &resp);
  if (resp != kRespOkay) {
    tb.error("window read at %#x answered %u", offset, resp);
    return false;
  }
  std::vector<uint64_t> before = backdoor::snapshot();
  tb.window_write(offset, low ^ 1);
  std::vector<uint64_t> after = backdoor::snapshot();
  tb.window_write(offset, low);
  std::vector<backdoor::BitRef> bits = backdoor::changed(before, after);
  if (bits.size() != 4) {
    tb.error("a change of data bit 0 at %#x moved %zu macro bits in %u macros, expected 4", offset, bits.size(),
             backdoor::rams());
    return false;
  }
  if (!backdoor::changed(before, backdoor::snapshot()).empty()) {
    tb.error("the word at %#x did not return to its value", offset);
    return false;
  }
  for (unsigned i = 0; i < flips; i++) backdoor::flip(bits[i]);
  tb.note("%s error placed at offset %#x in %s", flips == 1 ? "single-bit" : "double-bit", offset,
          backdoor::ram_path(bits[0].ram).c_str());
  return true;
}

// a double-bit error under a load that feeds an FMA, and a single-bit error under another load
int corner_poison(Tb &tb) {
  tb.before_start.push_back([&tb] {
    auto table = program_symbols(tb);
    uint32_t poisoned = symbol_offset(tb, table, "corner_poisoned");
    uint32_t corrected = symbol_offset(tb, table, "corner_corrected");
    if (!poisoned || !corrected) return;
    if (!place_error(tb, corrected, 1) || !place_error(tb, poisoned, 2)) return;
    scoreboard::inject_bank_poison(0, poisoned);
    tb.reg_write(REG_ERR_CORRECTED, 0);
    tb.reg_write(REG_ERR_UNCORRECTED, 0);
  });
  int rc = scenario_run(tb);
  uint32_t corrected = tb.reg_read(REG_ERR_CORRECTED);
  uint32_t uncorrected = tb.reg_read(REG_ERR_UNCORRECTED);
  printf("error counters: ERR_CORRECTED %u, ERR_UNCORRECTED %u\n", corrected, uncorrected);
  if (corrected != 1) tb.error("ERR_CORRECTED reads %u, expected 1", corrected);
  if (uncorrected != 1) tb.error("ERR_UNCORRECTED reads %u, expected 1", uncorrected);
  return rc || tb.errors ? 1 : 0;
}

// starting the threads of a removed quad must do nothing
int corner_defect(Tb &tb) {
  tb.before_start.push_back([&tb] {
    uint32_t disabled = disabled_threads(tb);
    if (!disabled) {
      tb.error("the run removes no quad");
      return;
    }
    tb.reg_write(REG_RUN_START, disabled);
    for (int i = 0; i < 64; i++) tb.step();
    uint32_t running = tb.reg_read(REG_RUNNING);
    uint32_t stopped = tb.reg_read(REG_STOPPED);
    if (running & disabled) tb.error("RUN_START started threads %#x of a removed quad", running & disabled);
    if ((stopped & disabled) != disabled) tb.error("STOPPED reads %#x for removed threads %#x", stopped, disabled);
    printf("removed threads %#x stay stopped after RUN_START\n", disabled);
  });
  return scenario_run(tb);
}

// every barrier through the tree of a lone root cluster
int corner_barscope(Tb &tb) {
  tb.before_start.push_back([&tb] {
    tb.reg_write(REG_BAR_SCOPE, 0xF);
    uint32_t scope = tb.reg_read(REG_BAR_SCOPE);
    if ((scope & 0xF) != 0xF) tb.error("BAR_SCOPE reads %#x after a write of 0xF", scope);
  });
  int rc = scenario_run(tb);
  uint32_t scope = tb.reg_read(REG_BAR_SCOPE);
  if ((scope & 0xF) != 0xF) tb.error("BAR_SCOPE reads %#x after the run", scope);
  return rc || tb.errors ? 1 : 0;
}

// accesses of two quads to one line, accepted by its home slice in consecutive cycles
int corner_hitmiss(Tb &tb) {
  auto table = program_symbols(tb);
  uint32_t first = symbol_offset(tb, table, "corner_race");
  uint32_t bytes = (uint32_t)plusarg_u64("race_bytes", 64 * 64);
  struct Seen {
    uint64_t cycle;
    unsigned quad;
  };
  auto lines = std::make_shared<std::map<uint32_t, std::vector<Seen>>>();
  scoreboard::set_access_watch([lines, first, bytes](const scoreboard::Access &a) {
    uint32_t offset = a.addr & kOffsetMask;
    if (a.space != 0 || a.mesh || offset < first || offset >= first + bytes) return;
    (*lines)[offset / 64].push_back({a.cycle, a.source / 4u});
  });
  int rc = scenario_run(tb);
  unsigned close = 0;
  for (auto &[line, seen] : *lines) {
    bool found = false;
    for (size_t i = 0; i + 1 < seen.size() && !found; i++)
      for (size_t j = i + 1; j < seen.size() && !found; j++)
        found = seen[i].quad != seen[j].quad && seen[j].cycle - seen[i].cycle <= 1;
    close += found ? 1 : 0;
  }
  printf("hit and miss race: %u of %zu lines taken from two quads in consecutive cycles\n", close, lines->size());
  if (close == 0) tb.error("no line was reached by two quads in consecutive cycles");
  return rc || tb.errors ? 1 : 0;
}

// a PARTITION raise accepted while loads of another quad are open at the slice
int corner_repart(Tb &tb) {
  auto open_at_raise = std::make_shared<std::vector<unsigned>>();
  scoreboard::set_access_watch([open_at_raise](const scoreboard::Access &a) {
    if (a.space == 2 && a.op == 1 && (a.addr & 0xFFF) == 0 && a.wdata != 0)
      open_at_raise->push_back(scoreboard::open_loads(0, a.slice));
  });
  int rc = scenario_run(tb);
  for (unsigned open : *open_at_raise) printf("PARTITION raise accepted with %u loads open at the slice\n", open);
  if (open_at_raise->empty()) tb.error("no PARTITION raise reached a slice");
  for (unsigned open : *open_at_raise)
    if (open == 0) tb.error("a PARTITION raise was accepted with no load open at its slice");
  return rc || tb.errors ? 1 : 0;
}

// PMP kills: the killed stores must leave no trace at the slices
int corner_pmp(Tb &tb) {
  int rc = scenario_run(tb);
  if (scoreboard::instances()) printf("requests killed at slice entries: %" PRIu64 "\n", scoreboard::totals(0).killed);
  return rc;
}

// One data bit flipped in every row of every instruction cache way while the threads run.
// Each hit on a flipped row must be caught by its parity, invalidated and fetched again, so
// the program still passes and ERR_TAG counts at least one error.
int corner_icache(Tb &tb) {
  uint64_t delay = plusarg_u64("flip_after", 4000);
  auto flipped = std::make_shared<unsigned>(0);
  tb.before_start.push_back([&tb, delay, flipped] {
    uint64_t at = tb.cycle + delay;
    tb.committers.push_back([&tb, at, flipped] {
      if (tb.cycle != at) return;
      for (unsigned r = 0; r < backdoor::rams(); r++) {
        if (backdoor::ram_path(r).find("icache") == std::string::npos) continue;
        for (unsigned row = 0; row < 128; row++) backdoor::flip({r, row, (row * 7) % 64});
        (*flipped)++;
      }
      tb.note("one bit flipped in every row of %u instruction cache macros", *flipped);
    });
  });
  int rc = scenario_run(tb);
  uint32_t tag_errors = tb.reg_read(REG_ERR_TAG);
  printf("error counters: ERR_TAG %u\n", tag_errors);
  if (*flipped == 0) tb.error("no instruction cache macro was found to flip");
  if (tag_errors == 0) tb.error("ERR_TAG reads 0 after parity errors were placed in the instruction cache");
  return rc || tb.errors ? 1 : 0;
}

ScenarioRegistration poison_registration("corner_poison", corner_poison);
ScenarioRegistration icache_registration("corner_icache", corner_icache);
ScenarioRegistration defect_registration("corner_defect", corner_defect);
ScenarioRegistration barscope_registration("corner_barscope", corner_barscope);
ScenarioRegistration hitmiss_registration("corner_hitmiss", corner_hitmiss);
ScenarioRegistration repart_registration("corner_repart", corner_repart);
ScenarioRegistration pmp_registration("corner_pmp", corner_pmp);

}  // namespace

}  // namespace alp
