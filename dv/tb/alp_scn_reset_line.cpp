#include <cinttypes>
#include <cstdio>
#include <vector>

#include "alp_mesh_world.h"

namespace alp {

namespace {

constexpr uint32_t kRegErrMesh = 0x08C;
constexpr uint32_t kRegBlkCmdLo = 0x0A0;
constexpr uint32_t kRegBlkCmdHi = 0x0A4;
constexpr uint32_t kRegBlkStatus = 0x0A8;
constexpr uint32_t kRegBlkDone = 0x0AC;
constexpr uint32_t kRegBlkError = 0x0B0;
constexpr unsigned kRemoteKind = 2;
constexpr uint32_t kBlockBytes = 1024;
constexpr uint64_t kLineBytes = 64;
constexpr uint64_t kLimit = 20000;
constexpr unsigned kResetCycles = 16;

// a neighbor that resets holds its link-up low through its reset and 16 cycles after it, and
// takes a high link-up as a rise 16 cycles after its reset
constexpr unsigned kNeighborLow = 17;
constexpr unsigned kNeighborCreditWait = 17;

// requesters on each link, as in the other mesh scenarios
constexpr unsigned kWestSrc = 8;
constexpr unsigned kEastSrc = 1;
constexpr unsigned kSouthSrc = 4;
constexpr unsigned kNorthSrc = 2;
constexpr unsigned kEastCluster = 1;

struct Line {
  uint64_t line;
  uint64_t words[8];
  uint32_t key;
  bool answered = false;
  bool error = false;
};

// a line write into the cluster from one neighbor, with words of its own
Line send_line(Tb &tb, MeshWorld &w, unsigned src, unsigned dir, uint64_t line, Expect expect) {
  Line l;
  l.line = line;
  for (auto &word : l.words) word = tb.rng();
  Packet p = w.line_write(src, w.own, (uint32_t)line, l.words, 0);
  Flit head = p[0];
  head.set(kId, kIdW, 3);
  Outstanding o;
  o.op = OP_STORE;
  o.expect = expect;
  l.key = w.issue(src, dir, head, o, Packet(p.begin() + 1, p.end()));
  return l;
}

// every line reads its own words or, for a line that may have been lost, all zero
bool check_lines(Tb &tb, const std::vector<Line> &lines, const char *what, bool may_be_lost) {
  bool ok = true;
  for (const Line &l : lines) {
    std::vector<LiteOpP> ops;
    for (unsigned i = 0; i < 16; i++) ops.push_back(tb.lite.read(kWindowBit | (uint32_t)(l.line * kLineBytes + 4 * i)));
    tb.run_until([&] { return tb.lite.idle(); }, 4000, "a line read");
    bool all_new = true, all_zero = true;
    for (unsigned i = 0; i < 16; i++) {
      uint32_t want = (uint32_t)(l.words[i / 2] >> (32 * (i % 2)));
      all_new &= ops[i]->resp == kRespOkay && ops[i]->rdata == want;
      all_zero &= ops[i]->resp == kRespOkay && ops[i]->rdata == 0;
    }
    if (all_new && l.answered && l.error) {
      tb.error("reset line: %s: line %#" PRIx64 " was written and answered with an error", what, l.line);
      ok = false;
    } else if (!all_new && !(may_be_lost && all_zero && (!l.answered || l.error))) {
      tb.error("reset line: %s: line %#" PRIx64 " holds neither its words nor its old zeros%s", what, l.line,
               l.answered ? (l.error ? " (error answer)" : " (answered)") : " (no answer)");
      ok = false;
    }
  }
  return ok;
}

bool quiet(Tb &tb, MeshWorld &w, const char *what) { return tb.run_until([&] { return w.quiet(); }, kLimit, what); }

// each live link holds every credit of the cluster's buffers again
void check_credits(Tb &tb, MeshWorld &w, const char *what) {
  for (int i = 0; i < 64; i++) tb.step();
  for (unsigned d = 0; d < kMeshDirs; d++) {
    MeshLink &l = w.link(d);
    if (!l.ready()) {
      tb.error("reset line: %s: link %u not up", what, d);
      continue;
    }
    for (unsigned v = 0; v < kMeshVcs; v++)
      if (l.credits(v) != kMeshVcDepth)
        tb.error("reset line: %s: link %u holds %u credits of VC %u, expected %u", what, d, l.credits(v), v,
                 kMeshVcDepth);
  }
}

// Neighbor west resets in the middle of a line write whose flits wait in the cluster's buffer,
// because three other neighbors keep the cluster's mesh interface busy with line writes. The
// router drops that input's flits, ends an open packet with an error tail that is dropped and
// counted, and raises its link-up again only with the buffer empty. The neighbor comes back
// with full credits and its next line write must arrive whole.
void neighbor_reset(Tb &tb, MeshWorld &w, unsigned round) {
  char what[64];
  snprintf(what, sizeof what, "west neighbor reset, round %u", round);
  const uint64_t base = w.line_base() + 16 * round;
  for (unsigned d = 0; d < kMeshDirs; d++) w.link(d).gap_percent = 0;
  uint32_t err_mesh = tb.reg_read(kRegErrMesh);

  std::vector<Line> busy, cut;
  const unsigned others[][2] = {{kEastSrc, kDirE}, {kSouthSrc, kDirS}, {kNorthSrc, kDirN}};
  for (unsigned k = 0; k < 3; k++)
    for (unsigned i = 0; i < 3; i++) busy.push_back(send_line(tb, w, others[i][0], others[i][1], base + 3 * k + i, Expect::kData));
  MeshLink &west = w.link(kDirW);
  uint64_t sent = west.flits_out;
  for (unsigned i = 0; i < 2; i++) cut.push_back(send_line(tb, w, kWestSrc, kDirW, base + 9 + i, Expect::kData));
  unsigned at = 2 + tb.rnd(7);
  if (!tb.run_until([&] { return west.flits_out - sent >= at; }, 4000, "the west line writes to start")) return;
  uint64_t falls = west.falls;
  west.restart(kNeighborLow, kNeighborCreditWait);

  // what the reset neighbor sent is lost to it: any answer, or none
  for (Line &l : cut) {
    auto it = w.cluster(kWestSrc).outstanding.find(l.key);
    if (it == w.cluster(kWestSrc).outstanding.end()) continue;
    if (it->second.expect == Expect::kError) w.expected_err_mesh--;
    it->second.expect = Expect::kAnyOrNone;
    Line *line = &l;
    it->second.on_answer = [&w, line](const Flit &answer) {
      line->answered = true;
      line->error = answer.get(kErr, 1);
      if (line->error) w.expected_err_mesh++;
    };
  }
  Line after = send_line(tb, w, kWestSrc, kDirW, base + 11, Expect::kData);
  uint64_t restart_cycle = tb.cycle;
  if (!tb.run_until([&] { return west.ready(); }, 4000, "the west neighbor to come back")) return;
  tb.note("reset line: %s after %u flits, neighbor live again after %" PRIu64 " cycles", what, at,
          west.went_live - restart_cycle);
  if (west.falls == falls) tb.error("reset line: %s: the cluster's link-up toward west never fell", what);
  if (!quiet(tb, w, what)) return;
  for (Line &l : busy) l.answered = true;
  check_lines(tb, busy, "line writes of the other neighbors", false);
  check_lines(tb, cut, "line writes cut by the neighbor's reset", true);
  after.answered = true;
  check_lines(tb, {after}, "the line write after the neighbor's reset", false);
  uint32_t counted = tb.reg_read(kRegErrMesh) - err_mesh;
  unsigned errors = 0;
  for (const Line &l : cut) errors += l.answered && l.error;
  if (counted != errors)
    tb.error("reset line: %s: ERR_MESH counted %u, the neighbor saw %u error answers", what, counted, errors);
  printf("reset line: %s after %u flits: %u error answers, %u counted\n", what, at, errors, counted);
  check_credits(tb, w, what);
  for (unsigned d = 0; d < kMeshDirs; d++) w.link(d).gap_percent = 20;
  for (Line &l : cut) w.cluster(kWestSrc).outstanding.erase(l.key);
}

// a block of known words in the cluster, moved to the east cluster by line writes
bool remote_move(Tb &tb, MeshWorld &w, uint32_t local, uint64_t far_offset, bool expect_done, int *tag_out) {
  std::vector<uint32_t> words;
  for (uint32_t i = 0; i < kBlockBytes / 4; i++) {
    words.push_back((uint32_t)tb.rng());
    tb.lite.write(kWindowBit | (local + 4 * i), words.back());
  }
  tb.run_until([&] { return tb.lite.idle(); }, 40000, "the block's window writes");
  uint64_t far = 0xC0000000ull | (uint64_t)kEastCluster << 26 | far_offset;
  uint64_t bits = (uint64_t)kRemoteKind << 62 | (uint64_t)(local >> 10) << 48 | far;
  uint32_t tag = tb.reg_read(kRegBlkStatus) & 0xF;
  tb.reg_write(kRegBlkCmdLo, (uint32_t)bits);
  if (tb.reg_write(kRegBlkCmdHi, (uint32_t)(bits >> 32)) != kRespOkay) {
    tb.error("reset line: remote move refused");
    return false;
  }
  if (tag_out) *tag_out = (int)tag;
  if (!expect_done) return true;
  uint64_t start = tb.cycle;
  while (!((tb.reg_read(kRegBlkDone) >> tag) & 1)) {
    if (tb.cycle - start > kLimit || tb.watchdog_fired) {
      tb.error("reset line: remote move %u never completed", tag);
      return false;
    }
    for (int i = 0; i < 16; i++) tb.step();
  }
  if ((tb.reg_read(kRegBlkError) >> tag) & 1) tb.error("reset line: remote move %u failed", tag);
  WorldCluster &east = w.cluster(kEastCluster);
  for (uint32_t i = 0; i < kBlockBytes / 4; i++) {
    uint32_t got = (uint32_t)east.read(far_offset + 4 * i, 4);
    if (got != words[i]) {
      tb.error("reset line: remote move %u: word %u at the east cluster holds %#x, expected %#x", tag, i, got,
               words[i]);
      return false;
    }
  }
  return true;
}

// The cluster resets in the middle of its own line write to the east neighbor, which then keeps
// its link-up low for long_low cycles, as a router does while old flits drain. The cluster must
// send nothing until that link-up rises, and its next move must arrive whole.
void own_reset_sending(Tb &tb, MeshWorld &w, unsigned reset_cycles, unsigned long_low) {
  char what[96];
  snprintf(what, sizeof what, "cluster reset of %u cycles in its own line write, neighbor low for %u", reset_cycles,
           long_low);
  MeshLink &east = w.link(kDirE);
  east.fall_low_cycles = long_low;
  uint64_t flits = east.flits_in;
  int tag = -1;
  if (!remote_move(tb, w, 0x1000, 0x4000, false, &tag)) return;
  unsigned at = 7 + tb.rnd(20);
  if (!tb.run_until([&] { return east.flits_in - flits >= at && (east.flits_in - flits) % 5 != 0; }, 8000,
                    "the line writes to start"))
    return;
  w.cluster_reset();
  uint64_t falls = east.falls;
  tb.note("reset line: %s after %" PRIu64 " flits", what, east.flits_in - flits);
  tb.rst_n = false;
  for (unsigned i = 0; i < reset_cycles; i++) tb.step();
  tb.rst_n = true;
  for (unsigned i = 0; i < tb.reset_latency + 2; i++) tb.step();
  if (!links_up(tb, w)) return;
  if (east.falls == falls) tb.error("reset line: %s: link-up toward east never fell", what);
  if (!wait_memory(tb)) return;
  if (!quiet(tb, w, what)) return;
  east.fall_low_cycles = 0;
  remote_move(tb, w, 0x1400, 0x5000, true, nullptr);
  check_credits(tb, w, what);
}

// The cluster resets while the west neighbor's line write into it is open. The neighbor must
// start again from full credits, and its next line write must arrive whole.
void own_reset_receiving(Tb &tb, MeshWorld &w, unsigned reset_cycles) {
  char what[80];
  snprintf(what, sizeof what, "cluster reset of %u cycles in an incoming line write", reset_cycles);
  MeshLink &west = w.link(kDirW);
  west.gap_percent = 0;
  uint64_t sent = west.flits_out;
  const uint64_t base = w.line_base() + 48;
  std::vector<Line> cut;
  for (unsigned i = 0; i < 2; i++) cut.push_back(send_line(tb, w, kWestSrc, kDirW, base + i, Expect::kData));
  unsigned at = 2 + tb.rnd(6);
  if (!tb.run_until([&] { return west.flits_out - sent >= at; }, 4000, "the west line writes to start")) return;
  w.cluster_reset();
  tb.note("reset line: %s after %u flits", what, at);
  tb.rst_n = false;
  for (unsigned i = 0; i < reset_cycles; i++) tb.step();
  tb.rst_n = true;
  for (unsigned i = 0; i < tb.reset_latency + 2; i++) tb.step();
  if (!links_up(tb, w)) return;
  if (!wait_memory(tb)) return;
  if (!quiet(tb, w, what)) return;
  Line after = send_line(tb, w, kWestSrc, kDirW, base + 2, Expect::kData);
  if (!quiet(tb, w, what)) return;
  after.answered = true;
  check_lines(tb, {after}, what, false);
  west.gap_percent = 20;
  check_credits(tb, w, what);
}

int reset_line(Tb &tb) {
  MeshWorld &w = mesh_world(tb);
  if (!boot(tb, w)) return 1;
  for (unsigned round = 0; round < 3 && !tb.watchdog_fired; round++) neighbor_reset(tb, w, round);
  check_err_mesh(tb, w, "after the neighbor resets");

  // ERR_MESH is not checked after the cluster's own resets, because acknowledgments of line
  // writes sent before a reset still arrive, and their count is not specified
  for (unsigned cycles : {1u, kResetCycles})
    if (!tb.watchdog_fired) own_reset_receiving(tb, w, cycles);
  for (unsigned cycles : {1u, kResetCycles})
    for (unsigned low : {0u, 60u})
      if (!tb.watchdog_fired) own_reset_sending(tb, w, cycles, low);
  w.finish();
  printf("reset line: three neighbor resets, two resets in an incoming and four in an outgoing line write\n");
  return tb.errors ? 1 : 0;
}

ScenarioRegistration reg_reset_line("reset_line", reset_line);

}  // namespace

}  // namespace alp
