#include <cinttypes>
#include <cstdio>
#include <fstream>
#include <map>
#include <memory>
#include <sstream>

#include "alp_scoreboard.h"
#include "alp_tb.h"

namespace alp {

namespace {

constexpr uint32_t kOffsetMask = (1u << 21) - 1;
constexpr unsigned kQuads = 8;
constexpr unsigned kOpLoad = 0;
constexpr unsigned kOpLr = 2;

uint32_t line_table(Tb &tb) {
  std::string image = plusarg_str("image", "");
  std::ifstream in(image.substr(0, image.rfind('.')) + ".sym");
  std::string line;
  while (std::getline(in, line)) {
    std::istringstream ls(line);
    std::string addr, kind, name;
    if (ls >> addr >> kind >> name && name == "pmpkill_lines") return (uint32_t)std::stoull(addr, nullptr, 16) & kOffsetMask;
  }
  tb.error("the program has no symbol pmpkill_lines");
  return 0;
}

// PMP-killed stores, AMOs and SCs beside legal requests to the same lines. Each line belongs
// to the killer of one quad, thread 4q; its killed requests must never be applied, and the
// ones on the direct path must be killed at the slice entry.
int corner_pmpkill(Tb &tb) {
  uint32_t base = line_table(tb);
  if (!base) return 1;
  struct Counts {
    uint64_t killed = 0, killed_near_legal = 0, killed_other = 0, legal = 0, refused_applied = 0;
  };
  auto counts = std::make_shared<Counts>();
  // per line, the cycle of the last legal request and of the last kill not yet counted as near one
  struct Seen {
    uint64_t legal = 0, kill = 0;
    bool legal_seen = false, kill_open = false;
  };
  auto lines = std::make_shared<std::map<uint32_t, Seen>>();
  auto owner = [base](const scoreboard::Access &a) -> int {
    uint32_t offset = a.addr & kOffsetMask;
    if (a.mesh || a.space != 0 || offset < base || offset >= base + kQuads * 128) return -1;
    return (int)((offset - base) / 128);
  };

  scoreboard::set_access_watch([counts, lines, owner, &tb](const scoreboard::Access &a) {
    int quad = owner(a);
    if (quad < 0) return;
    uint32_t line = (a.addr & kOffsetMask) / 64;
    if (a.source == 4u * (unsigned)quad && a.op != kOpLoad && a.op != kOpLr) {
      if (counts->refused_applied++ < 8)
        tb.error("a write of thread %u that PMP refuses reached slice %u as performed: op %u at %#x", a.source, a.slice,
                 a.op, a.addr);
      return;
    }
    counts->legal++;
    Seen &seen = (*lines)[line];
    seen.legal = a.cycle;
    seen.legal_seen = true;
    if (seen.kill_open && a.cycle - seen.kill <= 2) {
      counts->killed_near_legal++;
      seen.kill_open = false;
    }
  });
  scoreboard::set_kill_watch([counts, lines, owner](const scoreboard::Access &a) {
    int quad = owner(a);
    if (quad < 0 || a.source != 4u * (unsigned)quad) {
      counts->killed_other++;
      return;
    }
    counts->killed++;
    Seen &seen = (*lines)[(a.addr & kOffsetMask) / 64];
    bool near = seen.legal_seen && a.cycle - seen.legal <= 2;
    counts->killed_near_legal += near ? 1 : 0;
    seen.kill = a.cycle;
    seen.kill_open = !near;
  });

  int rc = scenario_run(tb);
  printf("pmp kills: %" PRIu64 " killed at slice entries, %" PRIu64 " within two cycles of a legal request to the line, "
         "%" PRIu64 " legal requests to the lines\n",
         counts->killed, counts->killed_near_legal, counts->legal);
  if (counts->killed == 0) tb.error("no PMP-killed request reached a slice entry");
  if (counts->killed_near_legal == 0) tb.error("no killed request came within two cycles of a legal one to its line");
  if (counts->killed_other) tb.error("%" PRIu64 " requests were killed that the program does not refuse", counts->killed_other);
  scoreboard::set_access_watch(nullptr);
  scoreboard::set_kill_watch(nullptr);
  return rc || tb.errors ? 1 : 0;
}

ScenarioRegistration pmpkill_registration("corner_pmpkill", corner_pmpkill);

}  // namespace

}  // namespace alp
