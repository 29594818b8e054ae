#include <cinttypes>
#include <cstdio>
#include <functional>
#include <vector>

#include "alp_mesh_world.h"
#include "alp_scoreboard.h"

namespace alp {

namespace {

constexpr unsigned kLongReset = 300;
constexpr uint64_t kLimit = 20000;
constexpr unsigned kLineFlits = 5;
constexpr uint8_t kAllLinks = 0xF;
// cycles for the flits that a neighbor has sent to reach the mesh interface
constexpr unsigned kSettle = 8;

// requester clusters and the links they send on, as in the other mesh scenarios
struct Requester {
  unsigned cluster;
  unsigned dir;
};
const Requester kRequesters[] = {{1, kDirE}, {4, kDirS}, {2, kDirN}, {8, kDirW}};
constexpr unsigned kWestSrc = 8;
constexpr unsigned kSouthSrc = 4;
constexpr unsigned kEastSrc = 1;

// scratch words of the cases in the upper half of memory, below the random traffic; every
// cluster reset clears them again
enum Area : uint64_t {
  kAreaRequests = 0x0,
  kAreaLines = 0x400,
  kAreaSlices = 0x800,
  kAreaLineIn = 0xC00,
  kAreaTransit = 0x1000,
  kAreaFirst = 0x1400
};
uint64_t area(const MeshWorld &w, Area a) { return w.mem_size / 2 + a; }

uint64_t addr26(uint64_t offset) { return (uint64_t)kTagAll << 21 | offset; }

// the cluster's link-up outputs are all high in every cycle from arm() on
struct LinksWatch {
  Tb &tb;
  uint64_t falls;
  unsigned low_cycles = 0;
  explicit LinksWatch(Tb &t) : tb(t), falls(t.neighbors.link_up_falls) {
    tb.samplers.push_back([this] {
      if ((tb.dut->o_mesh_link_up & kAllLinks) != kAllLinks) low_cycles++;
    });
  }
  ~LinksWatch() { tb.samplers.pop_back(); }
  void check(const char *what) {
    if (low_cycles || tb.neighbors.link_up_falls != falls)
      tb.error("%s: the cluster's mesh link-up was low in %u cycles", what, low_cycles);
  }
};

bool wait_answers(Tb &tb, MeshWorld &w, uint64_t limit, const char *what) {
  return tb.run_until([&] { return w.open_requests() == 0; }, limit, what);
}

// one request of the harness, with its answers counted
uint32_t send(MeshWorld &w, const Requester &r, unsigned id, unsigned op, unsigned amo, unsigned bytes,
              uint64_t offset, uint64_t data, Expect expect, unsigned *answers = nullptr,
              const std::function<void(Flit &)> &mutate = nullptr) {
  Flit f = w.request(r.cluster, w.own, op, amo, bytes, addr26(offset), data);
  f.set(kId, kIdW, id);
  Outstanding o;
  o.op = op;
  o.bytes = bytes;
  o.expect = expect;
  o.check_value = false;
  if (answers) o.on_answer = [answers](const Flit &) { (*answers)++; };
  return w.issue(r.cluster, r.dir, f, o, {}, mutate);
}

// (a) Requests of every kind, and line writes, sent to the cluster while it is in reset, from
// every neighbor and on both VCs. Each must get exactly one error answer from the cluster itself
// before the reset ends, poisoned for a load, LR, SC or AMO and an acknowledgment otherwise. A
// request with a bad ret_par is not answered. The links stay up throughout, and ERR_MESH reads
// 0 after the reset.
void case_requests(Tb &tb, MeshWorld &w) {
  const char *what = "requests in reset";
  LinksWatch links(tb);
  uint64_t fall = tb.cycle;
  tb.rst_n = false;
  for (unsigned i = 0; i <= tb.reset_latency; i++) tb.step();

  struct Kind {
    unsigned op, amo, bytes;
  };
  std::vector<Kind> kinds;
  for (unsigned bytes : {1u, 2u, 4u, 8u}) kinds.push_back({OP_LOAD, 0, bytes});
  for (unsigned bytes : {1u, 2u, 4u, 8u}) kinds.push_back({OP_STORE, 0, bytes});
  for (unsigned bytes : {4u, 8u}) {
    kinds.push_back({OP_LR, 0, bytes});
    kinds.push_back({OP_SC, 0, bytes});
    for (unsigned amo = AMO_SWAP; amo <= AMO_MAXU; amo++) kinds.push_back({OP_AMO, amo, bytes});
  }
  for (unsigned op = 5; op <= 7; op++) kinds.push_back({op, 0, 8});

  unsigned answers = 0, sent = 0;
  uint64_t last_answer = 0;
  uint64_t base = area(w, kAreaRequests);
  for (size_t k = 0; k < kinds.size(); k++) {
    const Requester &r = kRequesters[k % 4];
    unsigned id = (unsigned)((k + k / 4) % 32);
    send(w, r, id, kinds[k].op, kinds[k].amo, kinds[k].bytes, base + 8 * k, 0x1111 * (k + 1), Expect::kError,
         &answers);
    sent++;
  }

  // line writes from every neighbor
  for (unsigned n = 0; n < 4; n++) {
    uint64_t words[8];
    for (auto &word : words) word = tb.rng();
    Packet p = w.line_write(kRequesters[n].cluster, w.own, (uint32_t)(area(w, kAreaLines) / 64 + n), words, 0);
    Flit head = p[0];
    head.set(kId, kIdW, n);
    Outstanding o;
    o.op = OP_STORE;
    o.expect = Expect::kError;
    o.on_answer = [&answers](const Flit &) { answers++; };
    w.issue(kRequesters[n].cluster, kRequesters[n].dir, head, o, Packet(p.begin() + 1, p.end()));
    sent++;
  }

  // a request whose return fields cannot be trusted gets no answer
  send(w, kRequesters[1], 7, OP_LOAD, 0, 8, base, 0, Expect::kNone, nullptr,
       [](Flit &f) { f.set(kRetPar, 1, f.get(kRetPar, 1) ^ 1); });

  if (!tb.run_until([&] { return answers == sent; }, kLongReset - 40, "the error answers of the cluster in reset")) {
    tb.rst_n = true;
    return;
  }
  last_answer = tb.cycle;
  while (tb.cycle < fall + kLongReset) tb.step();
  tb.rst_n = true;
  uint64_t end = tb.cycle + tb.reset_latency;
  for (unsigned i = 0; i < tb.reset_latency + 1; i++) tb.step();
  if (last_answer >= end) tb.error("%s: answers came after the reset", what);
  if (!wait_memory(tb)) return;
  for (int i = 0; i < 2000; i++) tb.step();
  w.cluster(kRequesters[1].cluster).outstanding.clear();
  check_err_mesh(tb, w, what);
  links.check(what);
  printf("mesh reset answers: %s: %u requests and line writes, %u error answers from the cluster, the last %" PRIu64
         " cycles before the reset ended\n",
         what, sent, answers, end - last_answer);
}

// (b) A batch of loads, stores and AMOs to lines that miss in their slices, and a cluster reset
// of 1 to 16 cycles while the slices hold some of them. Each request gets exactly one answer.
// Every request that a slice held unanswered when the reset began must be answered with an
// error, so the error answers are at least as many. A data answer carries the zero of a word
// never written, before or after the sweep, because every round takes other words of the same
// lines, which miss again in the slices after each reset.
void case_slices(Tb &tb, MeshWorld &w) {
  const char *what = "requests at the slices";
  if (!scoreboard::instances()) {
    tb.error("%s: no scoreboard attached, so the requests at the slices cannot be seen", what);
    return;
  }
  LinksWatch links(tb);
  unsigned caught_total = 0, errors_total = 0, requests_total = 0;
  const unsigned lengths[] = {1, 1, 2, 4, 16, 1};
  for (unsigned round = 0; round < sizeof lengths / sizeof lengths[0] && !tb.watchdog_fired; round++) {
    unsigned errors = 0, answers = 0, bad = 0;
    uint64_t base = area(w, kAreaSlices);
    for (unsigned d = 0; d < kMeshDirs; d++) w.link(d).gap_percent = 0;
    const unsigned count = 16;
    for (unsigned i = 0; i < count; i++) {
      const Requester &r = kRequesters[i % 4];
      unsigned op = i % 3 == 0 ? OP_LOAD : i % 3 == 1 ? OP_STORE : OP_AMO;
      Flit f = w.request(r.cluster, w.own, op, AMO_ADD, 8, addr26(base + 64 * i + 8 * round), 5 + i);
      f.set(kId, kIdW, i);
      Outstanding o;
      o.op = op;
      o.value = 0;
      o.check_value = false;
      o.on_answer = [&, op](const Flit &a) {
        answers++;
        if (a.get(kErr, 1)) {
          errors++;
        } else if (op != OP_STORE && a.get(kRdata, 64) != 0) {
          bad++;
          tb.error("%s: a data answer carries %#" PRIx64 ", the word was never written", what, a.get(kRdata, 64));
        }
      };
      w.issue(r.cluster, r.dir, f, o);
    }
    const unsigned want_open = 1 + tb.rnd(3);
    tb.run_until([&] { return scoreboard::open_requests(0) >= want_open; }, 400, "requests to reach the slices");

    // the slices' open requests in the last cycle before the units' reset
    unsigned open_at_reset = 0;
    tb.rst_n = false;
    for (unsigned i = 0; i < lengths[round] + tb.reset_latency + 1; i++) {
      if (i == lengths[round]) tb.rst_n = true;
      tb.step();
      if (i + 1 == tb.reset_latency) open_at_reset = scoreboard::open_requests(0);
    }
    for (unsigned d = 0; d < kMeshDirs; d++) w.link(d).gap_percent = 20;
    if (!wait_memory(tb) || !wait_answers(tb, w, kLimit, what)) return;
    if (answers != count) tb.error("%s: %u answers to %u requests", what, answers, count);
    if (errors < open_at_reset)
      tb.error("%s: reset of %u cycles: %u requests were open at the slices, only %u error answers", what,
               lengths[round], open_at_reset, errors);
    tb.note("%s: reset of %u cycles with %u requests open at the slices: %u error answers, %u data", what,
            lengths[round], open_at_reset, errors, answers - errors);
    caught_total += open_at_reset;
    errors_total += errors;
    requests_total += count;
    check_err_mesh(tb, w, what);
  }
  if (!caught_total) tb.error("%s: no request was open at a slice at any reset", what);
  links.check(what);
  printf("mesh reset answers: %s: %u requests, %u open at the slices at their reset, %u error answers\n", what,
         requests_total, caught_total, errors_total);
}

// (c) A neighbor's line write stopped after one to four flits until the reset has begun, so it
// is open at the cluster's mesh interface when the reset begins, with resets of 1 and 16 cycles. It must get
// exactly one acknowledgment, with the error bit, and the neighbor's next line write must be
// written whole.
void case_line_in(Tb &tb, MeshWorld &w) {
  const char *what = "incoming line write";
  LinksWatch links(tb);
  unsigned round = 0;
  for (unsigned length : {1u, 16u})
    for (const Requester &r : {kRequesters[3], kRequesters[1]}) {
      if (tb.watchdog_fired) return;
      MeshLink &link = w.link(r.dir);
      if (!tb.run_until([&] { return link.idle(); }, 4000, "the link to empty")) return;
      uint64_t words[8];
      for (auto &word : words) word = tb.rng();
      uint32_t line = (uint32_t)(area(w, kAreaLineIn) / 64 + 2 * round);
      Packet p = w.line_write(r.cluster, w.own, line, words, 0);
      Flit head = p[0];
      head.set(kId, kIdW, 5);
      Outstanding o;
      o.op = OP_STORE;
      o.expect = Expect::kError;
      unsigned answers = 0;
      o.on_answer = [&answers](const Flit &) { answers++; };
      link.gap_percent = 0;
      uint64_t sent = link.flits_out;
      w.issue(r.cluster, r.dir, head, o, Packet(p.begin() + 1, p.end()));
      unsigned at = 1 + tb.rnd(kLineFlits - 1);
      if (!tb.run_until([&] { return link.flits_out - sent >= at; }, 4000, "the line write to start")) return;
      link.gap_percent = 100;
      for (unsigned i = 0; i < kSettle; i++) tb.step();
      tb.rst_n = false;
      for (unsigned i = 0; i < length + tb.reset_latency + 2; i++) {
        if (i == length) tb.rst_n = true;
        tb.step();
        if (i == tb.reset_latency) link.gap_percent = 0;
      }
      if (!wait_memory(tb) || !wait_answers(tb, w, kLimit, what)) return;
      if (answers != 1) tb.error("%s: %u answers to the line write cut after %u flits", what, answers, at);

      // the next line write of the same neighbor
      Packet next = w.line_write(r.cluster, w.own, line + 1, words, 0);
      head = next[0];
      head.set(kId, kIdW, 6);
      Outstanding ok;
      ok.op = OP_STORE;
      w.issue(r.cluster, r.dir, head, ok, Packet(next.begin() + 1, next.end()));
      if (!wait_answers(tb, w, kLimit, what)) return;
      for (unsigned i = 0; i < 16; i++) {
        uint32_t resp;
        uint32_t v = tb.window_read((line + 1) * 64 + 4 * i, &resp);
        if (v != (uint32_t)(words[i / 2] >> (32 * (i % 2))) || resp != kRespOkay)
          tb.error("%s: word %u of the next line write reads %#x resp %u", what, i, v, resp);
      }
      link.gap_percent = 20;
      check_err_mesh(tb, w, what);
      tb.note("%s: reset of %u cycles after %u flits from link %u: one error acknowledgment", what, length, at, r.dir);
      round++;
    }
  links.check(what);
  printf("mesh reset answers: %s: %u line writes cut by resets of 1 and 16 cycles, one error acknowledgment each\n",
         what, round);
}

// (d) The cluster's own remote move, cut by its reset while the east neighbor holds back its
// credits after one to five flits, with resets of 16 and 1 cycles. The line write that was open
// in the cluster must end at the neighbor with an error tail.
void case_line_out(Tb &tb, MeshWorld &w) {
  unsigned error_tails = 0;
  for (unsigned length : {16u, 1u})
    for (unsigned stall = 1; stall <= kLineFlits && !tb.watchdog_fired; stall++)
      own_move_reset(tb, w, length, stall, error_tails);
  if (!error_tails) tb.error("own line write: no reset cut a line write of the cluster's own move");
  printf("mesh reset answers: own line write: %u error tails over 10 resets\n", error_tails);
}

// (e) Requests from the west neighbor to clusters east of the cluster, whose answers turn from
// east to south, and line writes from the west to the east, while the cluster is in reset for
// a long time. Each must arrive whole and unchanged, in order, and be answered with its data.
void case_transit(Tb &tb, MeshWorld &w) {
  const char *what = "packets through the cluster";
  LinksWatch links(tb);
  w.cluster(kWestSrc).inject_dir = kDirW;
  RandomTraffic through;
  through.requests = 600;
  through.max_outstanding = 8;
  through.gap_max = 2;
  through.region = w.traffic_base();
  through.region_bytes = w.traffic_bytes();
  through.forward_percent = 100;
  w.start_traffic(kWestSrc, through);
  uint64_t start = tb.cycle;
  if (!tb.run_until([&] { return tb.cycle - start > 200; }, 400, "traffic through the cluster")) return;

  uint64_t before = w.forwarded;
  tb.rst_n = false;
  for (unsigned i = 0; i <= tb.reset_latency; i++) tb.step();
  uint64_t first = w.forwarded;
  unsigned lines = 0;
  for (unsigned n = 0; n < 3; n++) {
    uint64_t words[8];
    for (auto &word : words) word = tb.rng();
    Packet p = w.line_write(kWestSrc, kEastSrc, (uint32_t)(area(w, kAreaTransit) / 64 + n), words, 0);
    Flit head = p[0];
    head.set(kId, kIdW, 20 + n);
    Outstanding o;
    o.op = OP_STORE;
    w.issue(kWestSrc, kDirW, head, o, Packet(p.begin() + 1, p.end()));
    lines++;
  }
  for (unsigned i = tb.reset_latency + 1; i < kLongReset; i++) tb.step();
  uint64_t during = w.forwarded - first;
  tb.rst_n = true;
  for (unsigned i = 0; i < tb.reset_latency + 1; i++) tb.step();
  if (!wait_memory(tb) || !wait_quiet(tb, w, what)) return;
  if (!during) tb.error("%s: no packet crossed the cluster during its reset", what);
  check_err_mesh(tb, w, what);
  links.check(what);
  printf("mesh reset answers: %s: %" PRIu64 " packets passed, %" PRIu64 " of them during a reset of %u cycles, "
         "%u line writes among them\n",
         what, w.forwarded - before, during, kLongReset, lines);
}

// (f) Two words written before a cluster reset, a load of one and a store to the other
// presented on two links in the first cycle in which the units are out of reset, then a load
// of the stored word. The first load must read the zero of the sweep, the store must be
// acknowledged without an error, and the last load must read the stored value.
void case_first(Tb &tb, MeshWorld &w) {
  const char *what = "first cycle after the reset";
  LinksWatch links(tb);
  const Requester &south = kRequesters[1], &east = kRequesters[0];
  for (unsigned length : {16u, 1u}) {
    uint64_t a = area(w, kAreaFirst), b = area(w, kAreaFirst) + 0x40;
    send(w, south, 2, OP_STORE, 0, 8, a, 0xA5A5A5A5A5A5A5A5ull, Expect::kData);
    send(w, east, 3, OP_STORE, 0, 8, b, 0x5A5A5A5A5A5A5A5Aull, Expect::kData);
    if (!wait_answers(tb, w, kLimit, "the stores before the reset")) return;

    MeshLink &s = w.link(south.dir), &e = w.link(east.dir);
    s.gap_percent = e.gap_percent = 0;
    tb.rst_n = false;
    for (unsigned i = 0; i < length; i++) tb.step();
    if (!tb.run_until([&] { return s.can_send(0) && e.can_send(1); }, 400, "room on both links")) return;
    tb.rst_n = true;
    for (unsigned i = 0; i < tb.reset_latency; i++) tb.step();
    Flit load = w.request(south.cluster, w.own, OP_LOAD, 0, 8, addr26(a), 0);
    load.set(kId, kIdW, 4);
    Outstanding lo;
    lo.op = OP_LOAD;
    lo.value = 0;
    Flit store = w.request(east.cluster, w.own, OP_STORE, 0, 8, addr26(b), 0x0123456789ABCDEFull);
    store.set(kId, kIdW, 5);
    Outstanding so;
    so.op = OP_STORE;
    uint64_t s_out = s.flits_out, e_out = e.flits_out;
    uint64_t presented = tb.cycle;
    w.issue(south.cluster, south.dir, load, lo);
    w.issue(east.cluster, east.dir, store, so);
    tb.step();
    if (!tb.unit_rst_n || tb.rst_history >> (tb.reset_latency + 1) & 1)
      tb.error("%s: cycle %" PRIu64 " is not the first one out of reset", what, presented);
    if (s.flits_out != s_out + 1 || e.flits_out != e_out + 1)
      tb.error("%s: the load and the store were not both taken in cycle %" PRIu64, what, presented);
    if (!wait_answers(tb, w, kLimit, what)) return;
    tb.note("%s: reset of %u cycles, both first requests answered %" PRIu64 " cycles after they were taken", what,
            length, tb.cycle - presented);
    s.gap_percent = e.gap_percent = 20;

    Flit again = w.request(east.cluster, w.own, OP_LOAD, 0, 8, addr26(b), 0);
    again.set(kId, kIdW, 7);
    Outstanding ao;
    ao.op = OP_LOAD;
    ao.value = 0x0123456789ABCDEFull;
    w.issue(east.cluster, east.dir, again, ao);
    if (!wait_answers(tb, w, kLimit, what) || !wait_memory(tb)) return;
    check_err_mesh(tb, w, what);
  }
  links.check(what);
  printf("mesh reset answers: %s: a load and a store taken in the first cycle after resets of 16 and 1 cycles, "
         "served after the sweep\n",
         what);
}

int run_cases(Tb &tb, const std::vector<std::function<void(Tb &, MeshWorld &)>> &cases) {
  MeshWorld &w = mesh_world(tb);
  if (!boot(tb, w)) return 1;
  for (auto &c : cases) {
    if (tb.watchdog_fired) break;
    c(tb, w);
    if (!wait_quiet(tb, w, "the mesh to settle")) break;
  }
  w.finish();
  return tb.errors ? 1 : 0;
}

ScenarioRegistration requests_registration("mesh_reset_requests", [](Tb &tb) { return run_cases(tb, {case_requests}); });
ScenarioRegistration slices_registration("mesh_reset_slices", [](Tb &tb) { return run_cases(tb, {case_slices}); });
ScenarioRegistration line_in_registration("mesh_reset_line_in", [](Tb &tb) { return run_cases(tb, {case_line_in}); });
ScenarioRegistration line_out_registration("mesh_reset_line_out", [](Tb &tb) { return run_cases(tb, {case_line_out}); });
ScenarioRegistration transit_registration("mesh_reset_transit", [](Tb &tb) { return run_cases(tb, {case_transit}); });
ScenarioRegistration first_registration("mesh_reset_first", [](Tb &tb) { return run_cases(tb, {case_first}); });
ScenarioRegistration all_registration("mesh_reset_answers", [](Tb &tb) {
  return run_cases(tb, {case_requests, case_slices, case_line_in, case_line_out, case_transit, case_first});
});

}  // namespace

}  // namespace alp
