#include <cinttypes>
#include <cstdio>
#include <functional>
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
// flits of a line write
constexpr unsigned kLineFlits = 5;
constexpr uint64_t kAnswerSlack = 16;
// cycles for the flits that a neighbor has sent to reach the mesh interface
constexpr unsigned kSettle = 8;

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
bool remote_move(Tb &tb, MeshWorld &w, uint32_t local, uint64_t far_offset, bool expect_done, int *tag_out,
                 std::vector<uint32_t> *words_out = nullptr) {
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
  if (words_out) *words_out = words;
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

// steps of a cluster reset of the given length at the port, and the reset latency after it
void cluster_reset(Tb &tb, unsigned cycles, const std::function<void(unsigned)> &each = nullptr) {
  tb.rst_n = false;
  for (unsigned i = 0; i < cycles + tb.reset_latency + 2; i++) {
    if (i == cycles) tb.rst_n = true;
    tb.step();
    if (each) each(i);
  }
}

// The cluster resets in the middle of its own remote move to the east neighbor. The neighbor
// holds every acknowledgment of the move, and it may hold back its credits of VC 0 after a
// number of flits, so that the move's line writes wait in the cluster when the reset comes.
// Every line write that reaches the neighbor must be whole, with the block's words, or end in
// an error tail, and at most one of them may end so. The links stay up. The held
// acknowledgments are sent after the reset, each is dropped for its old run and counted, and the
// next move must arrive whole. The error tails of all calls are added up in error_tails.
void own_reset_sending(Tb &tb, MeshWorld &w, unsigned reset_cycles, unsigned stall_flits, unsigned &error_tails) {
  char what[120];
  if (stall_flits)
    snprintf(what, sizeof what, "cluster reset of %u cycles in its own move, east credits held after %u flits",
             reset_cycles, stall_flits);
  else
    snprintf(what, sizeof what, "cluster reset of %u cycles in its own move", reset_cycles);
  MeshLink &east = w.link(kDirE);
  const uint32_t local = 0x1000;
  const uint64_t far_offset = 0x4000;
  std::vector<Packet> arrived;
  size_t held_base = w.held.size();
  w.on_request = [&](unsigned dir, const Packet &p) {
    if (dir == kDirE && p[0].get(kKind, kKindW) == PKT_LINE) arrived.push_back(p);
  };
  w.hold = [&](const Flit &r) { return r.get(kKind, kKindW) == PKT_LINE && r.get(kSrc, kClusterW) == w.own; };
  uint64_t falls = tb.neighbors.link_up_falls;

  std::vector<uint32_t> words;
  uint64_t flits = east.flits_in;
  if (!remote_move(tb, w, local, far_offset, false, nullptr, &words)) return;
  if (stall_flits) {
    if (!tb.run_until([&] { return east.flits_in - flits >= stall_flits; }, 8000, "the line writes to start")) return;
    east.credit_hold[0] = true;
    uint64_t seen = east.flits_in, since = tb.cycle;
    tb.run_until(
        [&] {
          if (east.flits_in != seen) seen = east.flits_in, since = tb.cycle;
          return tb.cycle - since >= 40;
        },
        4000, "the line writes to stall");
  } else {
    unsigned at = 7 + tb.rnd(20);
    if (!tb.run_until([&] { return east.flits_in - flits >= at && (east.flits_in - flits) % 5 != 0; }, 8000,
                      "the line writes to start"))
      return;
  }
  tb.note("reset line: %s, %" PRIu64 " flits at the neighbor", what, east.flits_in - flits);
  cluster_reset(tb, reset_cycles);
  east.credit_hold[0] = false;
  if (!wait_memory(tb) || !quiet(tb, w, what)) return;

  unsigned whole = 0, tails = 0;
  for (const Packet &p : arrived) {
    if (ends_in_error_tail(p)) {
      tails++;
      continue;
    }
    if (p.size() != 1 + kLineDataFlits) {
      tb.error("reset line: %s: a line write of %zu flits without an error tail", what, p.size());
      continue;
    }
    whole++;
    uint64_t line = p[0].get(kLine, kLineW) - far_offset / kLineBytes;
    for (unsigned k = 0; k < kLineDataFlits && line < kBlockBytes / kLineBytes; k++) {
      const uint32_t *want = &words[line * kLineBytes / 4 + 4 * k];
      uint64_t lo = (uint64_t)want[1] << 32 | want[0], hi = (uint64_t)want[3] << 32 | want[2];
      if (p[1 + k].lo != lo || p[1 + k].hi != hi || p[1 + k].poison)
        tb.error("reset line: %s: data flit %u of line %" PRIu64 " does not carry the block's words", what, k, line);
    }
  }
  if (tails > 1) tb.error("reset line: %s: %u line writes ended in an error tail, at most one was open", what, tails);
  error_tails += tails;

  // the acknowledgments of the old run, dropped and counted after the reset
  size_t held = w.held.size() - held_base;
  if (held != arrived.size())
    tb.error("reset line: %s: %zu acknowledgments held for %zu line writes", what, held, arrived.size());
  for (size_t i = held_base; i < w.held.size(); i++) w.release(i, 2 * (i - held_base));
  if (!tb.run_until(
          [&] {
            for (size_t i = held_base; i < w.held.size(); i++)
              if (!w.held[i].delivered) return false;
            return true;
          },
          4000, "the old acknowledgments to be taken"))
    return;
  for (int i = 0; i < 64; i++) tb.step();
  w.hold = nullptr;
  w.on_request = nullptr;
  w.expected_err_mesh = held;
  check_err_mesh(tb, w, what);
  printf("reset line: %s: %u whole line writes, %u error tails, %zu old acknowledgments counted\n", what, whole, tails,
         held);

  remote_move(tb, w, 0x1400, 0x5000, true, nullptr);
  check_err_mesh(tb, w, what);
  if (tb.neighbors.link_up_falls != falls) tb.error("reset line: %s: a mesh link-up fell", what);
  check_credits(tb, w, what);
}

// The cluster resets while the west neighbor's two line writes into it are on their way. The
// neighbor stops after a number of flits until the reset has begun, so the line write that it
// had started is open at the cluster then, and must get exactly one acknowledgment, with the
// error bit. The other one gets one acknowledgment too. A line acknowledged without an error
// after the reset must hold its words, any other line the zeros of the sweep. The links stay
// up, the next line write must arrive whole, and ERR_MESH counts none of these answers.
void own_reset_receiving(Tb &tb, MeshWorld &w, unsigned reset_cycles) {
  char what[80];
  snprintf(what, sizeof what, "cluster reset of %u cycles in an incoming line write", reset_cycles);
  MeshLink &west = w.link(kDirW);
  west.gap_percent = 0;
  uint64_t sent = west.flits_out;
  uint64_t falls = tb.neighbors.link_up_falls;
  const uint64_t base = w.line_base() + 48;
  std::vector<Line> cut;
  uint64_t answered_at[2] = {};
  for (unsigned i = 0; i < 2; i++) {
    cut.push_back(send_line(tb, w, kWestSrc, kDirW, base + i, Expect::kData));
    w.cluster(kWestSrc).outstanding[cut.back().key].on_answer = [&, i](const Flit &answer) {
      cut[i].answered = true;
      cut[i].error = answer.get(kErr, 1);
      answered_at[i] = tb.cycle;
    };
  }
  unsigned at = 1 + tb.rnd(9);
  if (!tb.run_until([&] { return west.flits_out - sent >= at; }, 4000, "the west line writes to start")) return;
  west.gap_percent = 100;
  for (unsigned i = 0; i < kSettle; i++) tb.step();
  tb.note("reset line: %s after %u flits", what, at);
  uint64_t end = tb.cycle + reset_cycles + tb.reset_latency;
  cluster_reset(tb, reset_cycles, [&](unsigned i) {
    if (i == tb.reset_latency) west.gap_percent = 0;
  });
  if (!wait_memory(tb) || !quiet(tb, w, what)) return;

  // an acknowledgment shortly after the reset may still be one formed before it
  unsigned open = at % kLineFlits ? at / kLineFlits : 2;
  std::vector<Line> judged;
  for (unsigned i = 0; i < 2; i++) {
    if (!cut[i].answered) continue;
    if (i == open && !cut[i].error)
      tb.error("reset line: %s: line write %u, open when the reset began, was acknowledged without an error", what, i);
    if (!cut[i].error && answered_at[i] >= end && answered_at[i] < end + kAnswerSlack) continue;
    judged.push_back(cut[i]);
    judged.back().error = cut[i].error || answered_at[i] < end;
  }
  check_lines(tb, judged, what, true);
  Line after = send_line(tb, w, kWestSrc, kDirW, base + 2, Expect::kData);
  if (!quiet(tb, w, what)) return;
  after.answered = true;
  check_lines(tb, {after}, what, false);
  west.gap_percent = 20;
  if (tb.neighbors.link_up_falls != falls) tb.error("reset line: %s: a mesh link-up fell", what);
  check_err_mesh(tb, w, what);
  check_credits(tb, w, what);
}

int reset_line(Tb &tb) {
  MeshWorld &w = mesh_world(tb);
  if (!boot(tb, w)) return 1;
  for (unsigned round = 0; round < 3 && !tb.watchdog_fired; round++) neighbor_reset(tb, w, round);
  check_err_mesh(tb, w, "after the neighbor resets");

  for (unsigned cycles : {1u, kResetCycles})
    if (!tb.watchdog_fired) own_reset_receiving(tb, w, cycles);
  unsigned error_tails = 0;
  for (unsigned cycles : {1u, kResetCycles})
    if (!tb.watchdog_fired) own_reset_sending(tb, w, cycles, 0, error_tails);
  w.finish();
  printf("reset line: three neighbor resets, two resets in an incoming and two in an outgoing line write, %u error "
         "tails\n",
         error_tails);
  return tb.errors ? 1 : 0;
}

ScenarioRegistration reg_reset_line("reset_line", reset_line);

}  // namespace

void own_move_reset(Tb &tb, MeshWorld &w, unsigned reset_cycles, unsigned stall_flits, unsigned &error_tails) {
  own_reset_sending(tb, w, reset_cycles, stall_flits, error_tails);
}

}  // namespace alp
