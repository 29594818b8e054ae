#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "../tests/cases/run_layout.h"
#include "alp_mesh_world.h"

namespace alp {

namespace {

constexpr unsigned kNeighbor = RUN_NEIGHBOR;
constexpr unsigned kThread = RUN_THREAD;
constexpr uint32_t kThreadMask = 1u << kThread;
constexpr uint64_t kOffsetMask = (1ull << 21) - 1;
constexpr uint8_t kPreset = 0x55;
constexpr uint32_t kTick = 4096;
constexpr uint64_t kLimit = 60000;
constexpr unsigned kRuns = 4;
constexpr unsigned kBlockLines = 16;
constexpr uint32_t kBlockBytes = 1024;
constexpr uint64_t kFarBlock = 0x4000;
constexpr unsigned kShortResets = 3;
constexpr unsigned kLastResetCycles = 4;
// the old answers come back inside the three ticks of the new requests' timeouts
constexpr uint64_t kThreadAnswerDelay = 2450;
constexpr uint64_t kThreadAnswerSpread = 50;
constexpr uint64_t kLineAnswerDelay = 2350;
constexpr unsigned kKeptResets = 10;

unsigned kind_of(const Flit &f) { return (unsigned)f.get(kKind, kKindW); }
unsigned run_of(const Flit &f) { return (unsigned)f.get(kRun, kRunW); }
uint64_t offset_of(const Flit &f) { return f.get(kAddr, kAddrW) & kOffsetMask; }

bool request_to(const MeshWorld &w, const Flit &f, unsigned op) {
  return kind_of(f) == PKT_REQ && f.get(kSrc, kClusterW) == w.own && f.get(kDst, kClusterW) == kNeighbor &&
         f.get(kOp, kOpW) == op;
}

bool line_to(const MeshWorld &w, const Flit &f) {
  return kind_of(f) == PKT_LINE && f.get(kSrc, kClusterW) == w.own && f.get(kDst, kClusterW) == kNeighbor;
}

// the thread's load or store of the word at offset
bool access_to(const MeshWorld &w, const Flit &f, uint64_t offset) {
  uint64_t word = offset_of(f) & ~(uint64_t)RUN_STORE_GAP;
  return word == offset && (request_to(w, f, OP_LOAD) || request_to(w, f, OP_STORE));
}

uint64_t word_of(unsigned run) { return RUN_WORDS_OFF + (uint64_t)run * RUN_WORD_STRIDE; }
uint64_t value_of(unsigned run) { return 0x3A5A000000000000ull | (uint64_t)run << 32 | (0xC0DE00u + run); }

// The run rule of the interface chapter, applied to what the neighbors see. A run owes the
// answers of its requests and line writes that the cluster has not taken. Every answer that
// is not held comes back within cycles and the resets are applied only on a quiet mesh, so
// the held answers still to be delivered are exactly what each run owes at a reset.
class RunBook {
 public:
  RunBook(Tb &tb, MeshWorld &w) : tb_(tb), w_(w) {}

  unsigned owed(unsigned run) const {
    unsigned n = 0;
    for (const HeldAnswer &a : w_.held) n += run_of(a.request) == run && !a.delivered;
    return n;
  }

  // first cycle of a cluster reset
  void reset() {
    settle();
    if (current < 0 || !owed((unsigned)current)) return;
    int next = -1;
    for (unsigned step = 1; step < kRuns && next < 0; step++) {
      unsigned r = ((unsigned)current + step) % kRuns;
      if (!owed(r)) next = (int)r;
    }
    current = next;
  }

  // without a run, the first run to drain becomes the current one
  void settle() {
    if (current >= 0) return;
    uint64_t first = ~0ull;
    for (unsigned r = 0; r < kRuns; r++) {
      if (owed(r)) continue;
      uint64_t drained = 0;
      for (const HeldAnswer &a : w_.held)
        if (run_of(a.request) == r) drained = std::max(drained, a.delivered);
      if (drained < first) {
        first = drained;
        current = (int)r;
      }
    }
  }

  // every request and line write that reaches a neighbor
  void check(const Flit &head) {
    settle();
    sent++;
    if (current < 0) {
      without_run++;
      tb_.error("run: %s reached the mesh while every run owes answers (run field %u)", describe(head).c_str(),
                run_of(head));
    } else if (run_of(head) != (unsigned)current) {
      tb_.error("run: %s carries run %u, expected run %d", describe(head).c_str(), run_of(head), current);
    }
  }

  int current = 0;
  uint64_t sent = 0, without_run = 0;

 private:
  Tb &tb_;
  MeshWorld &w_;
};

// what the thread stores to the neighbor after its FENCE
struct Report {
  uint64_t value = 0, after = ~0ull, cycle = 0;
  void clear() { *this = Report(); }
  bool done() const { return cycle != 0 && after != ~0ull; }
  void take(const Flit &r, uint64_t now) {
    if (offset_of(r) == RUN_AFTER_OFF) after = r.get(kWdata, 64);
    if (offset_of(r) != RUN_VALUE_OFF) return;
    value = r.get(kWdata, 64);
    cycle = now;
  }
};

// live neighbors that answer two cycles after a request and send without gaps, so that
// every release reaches the cluster at once
bool start(Tb &tb, MeshWorld &w) {
  w.latency_min = w.latency_max = 2;
  for (unsigned d = 0; d < kMeshDirs; d++) w.link(d).gap_percent = 0;
  if (!boot(tb, w)) return false;
  tb.reg_write(REG_TICK_PERIOD, kTick);
  if (tb.reg_read(REG_TICK_PERIOD) != kTick) tb.error("TICK_PERIOD does not read %u", kTick);
  return true;
}

std::vector<uint32_t> image(Tb &tb) {
  std::vector<uint32_t> words = read_words(plusarg_str("image", ""));
  if (words.empty()) tb.error("no program image");
  return words;
}

bool start_thread(Tb &tb, const std::vector<uint32_t> &words, uint32_t mode, uint64_t offset) {
  if (words.empty() || !load_image(tb, words)) return false;
  tb.reg_write(REG_MAILBOX + 4 * RUN_MODE_MAILBOX, mode);
  tb.reg_write(REG_MAILBOX + 4 * RUN_OFFSET_MAILBOX, (uint32_t)offset);
  tb.reg_write(REG_BOOT_PC, (uint32_t)kLocalBase);
  tb.reg_write(REG_BAR_PRESET, kPreset);
  tb.retire.set_participants(kThreadMask, kPreset);
  tb.reg_write(REG_RUN_START, kThreadMask);
  tb.note("thread %u started, mode %u, word %#" PRIx64, kThread, mode, offset);
  return true;
}

bool wait_report(Tb &tb) {
  uint64_t start = tb.cycle;
  while (tb.cycle - start < kLimit && !tb.watchdog_fired) {
    uint32_t v = tb.reg_read(REG_MAILBOX + 4 * kThread);
    if (v == kMailboxPass) return true;
    if (v != 0) {
      tb.error("thread %u reported %#x", kThread, v);
      return false;
    }
    for (int i = 0; i < 64; i++) tb.step();
  }
  tb.error("thread %u never reported", kThread);
  return false;
}

void stop_thread(Tb &tb) {
  tb.reg_write(REG_RUN_STOP, kThreadMask);
  tb.run_until([&] { return (tb.reg_read(REG_STOPPED) >> kThread) & 1; }, 20000, "the thread to stop");
  tb.retire.finish();
}

bool wait_held(Tb &tb, MeshWorld &w, size_t count, const char *what) {
  return tb.run_until([&] { return w.held.size() >= count; }, kLimit, what);
}

bool wait_delivered(Tb &tb, MeshWorld &w, size_t first, size_t last) {
  return tb.run_until(
      [&] {
        for (size_t i = first; i < last; i++)
          if (!w.held[i].delivered) return false;
        return true;
      },
      4000, "the released answers to be taken");
}

void release_run(MeshWorld &w, unsigned run) {
  uint64_t delay = 0;
  for (size_t i = 0; i < w.held.size(); i++)
    if (run_of(w.held[i].request) == run && !w.held[i].released) w.release(i, delay += 2);
}

bool all_delivered(Tb &tb, MeshWorld &w) {
  return tb.run_until(
      [&] {
        for (const HeldAnswer &a : w.held)
          if (!a.delivered) return false;
        return true;
      },
      4000, "every held answer to be taken");
}

// the neighbors stay as they are. Before the last reset of four cycles come short ones, each
// low for one to four cycles and high for 2 to 21, so that the units see each of them.
bool cluster_resets(Tb &tb, MeshWorld &w, RunBook &book, unsigned short_resets) {
  if (!wait_quiet(tb, w, "the mesh to be quiet before a cluster reset")) return false;
  std::string shape;
  for (unsigned i = 0; i <= short_resets; i++) {
    bool last = i == short_resets;
    unsigned low = last ? kLastResetCycles : 1 + tb.rnd(4);
    unsigned high = last ? tb.reset_latency + 2 : 2 + tb.rnd(20);
    tb.retire.cluster_reset();
    book.reset();
    tb.rst_n = false;
    for (unsigned c = 0; c < low; c++) tb.step();
    tb.rst_n = true;
    for (unsigned c = 0; c < high; c++) tb.step();
    shape += " " + std::to_string(low) + "/" + std::to_string(high);
  }
  tb.note("run: cluster resets low/high%s, run %d", shape.c_str(), book.current);
  return links_up(tb, w) && wait_memory(tb);
}

// straight into the banks, which a window load of 1 KB would take thousands of cycles for
std::vector<uint32_t> fill_block(Tb &tb, uint32_t local) {
  std::vector<uint32_t> words;
  for (uint32_t i = 0; i < kBlockBytes / 4; i++) words.push_back((uint32_t)tb.rng());
  if (!direct_write(tb, local, words)) tb.error("the block could not be written");
  return words;
}

unsigned remote_move(Tb &tb, uint32_t local) {
  uint64_t far = (uint64_t)ALP_REMOTE_BASE | (uint64_t)kNeighbor << ALP_CLUSTER_SHIFT | kFarBlock;
  uint64_t bits = (uint64_t)ALP_BLK_BANK_TO_REMOTE << 62 | (uint64_t)(local >> 10) << 48 | far;
  unsigned tag = tb.reg_read(REG_BLK_STATUS) & 0xF;
  tb.reg_write(REG_BLK_CMD_LO, (uint32_t)bits);
  if (tb.reg_write(REG_BLK_CMD_HI, (uint32_t)(bits >> 32)) != kRespOkay) tb.error("remote move refused");
  return tag;
}

bool blk_bit(Tb &tb, uint32_t reg, unsigned tag) { return (tb.reg_read(reg) >> tag) & 1; }

bool wait_done(Tb &tb, unsigned tag, uint64_t limit, const char *what) {
  uint64_t start = tb.cycle;
  while (!blk_bit(tb, REG_BLK_DONE, tag)) {
    if (tb.cycle - start > limit || tb.watchdog_fired) {
      tb.error("%s: command %u not complete after %" PRIu64 " cycles", what, tag, tb.cycle - start);
      return false;
    }
    for (int i = 0; i < 16; i++) tb.step();
  }
  return true;
}

bool block_arrived(Tb &tb, MeshWorld &w, const std::vector<uint32_t> &words, const char *what) {
  for (uint32_t i = 0; i < kBlockBytes / 4; i++) {
    uint32_t got = (uint32_t)w.cluster(kNeighbor).read(kFarBlock + 4 * i, 4);
    if (got != words[i]) {
      tb.error("%s: word %u of the moved block holds %#x, expected %#x", what, i, got, words[i]);
      return false;
    }
  }
  return true;
}

// a run of the thread that completes: the loaded word and msterr 0 after the FENCE
bool fence_run(Tb &tb, MeshWorld &w, const std::vector<uint32_t> &words, Report &report, uint64_t offset,
               uint64_t expect) {
  report.clear();
  if (!start_thread(tb, words, RUN_MODE_FENCE, offset)) return false;
  if (!tb.run_until([&] { return report.done(); }, kLimit, "the stores after the FENCE")) return false;
  if (report.value != expect)
    tb.error("run: the load of word %#" PRIx64 " returned %#" PRIx64 ", expected %#" PRIx64, offset, report.value,
             expect);
  if (report.after != 0) tb.error("run: msterr %#" PRIx64 " after the FENCE, expected 0", report.after);
  if (!wait_report(tb)) return false;
  stop_thread(tb);
  return wait_quiet(tb, w, "the neighbors to settle");
}

// Thread 5 loads a word of the neighbor and stores beside it, both answers held, and four
// cluster resets follow. In the next run the thread loads another word, stores and executes
// a FENCE, its answers held too, and the old answers arrive first. They must be dropped and
// counted, the load must return its own word and the FENCE must wait for its own
// acknowledgment.
int run_thread(Tb &tb) {
  MeshWorld &w = mesh_world(tb);
  RunBook book(tb, w);
  Report report;
  std::vector<uint32_t> words = image(tb);
  const size_t new_store = 3;
  w.hold = [&](const Flit &r) { return access_to(w, r, RUN_OLD_OFF) || access_to(w, r, RUN_NEW_OFF); };
  // judged as the stores arrive, because a thread that takes an old answer can end the run
  w.on_request = [&](unsigned, const Packet &p) {
    book.check(p[0]);
    if (!request_to(w, p[0], OP_STORE) || report.done()) return;
    report.take(p[0], tb.cycle);
    if (offset_of(p[0]) == RUN_VALUE_OFF && (w.held.size() <= new_store || !w.held[new_store].delivered))
      tb.error("run thread: the FENCE ended while the new store's acknowledgment was held (loaded %#" PRIx64 ")",
               report.value);
    if (!report.done()) return;
    if (report.value != RUN_NEW_WORD)
      tb.error("run thread: the new load returned %#" PRIx64 ", expected %#" PRIx64, report.value, RUN_NEW_WORD);
    if (report.after != 0) tb.error("run thread: msterr %#" PRIx64 " after the FENCE, expected 0", report.after);
  };

  if (!start(tb, w)) return 1;
  w.cluster(kNeighbor).write(RUN_OLD_OFF, 8, RUN_OLD_WORD);
  w.cluster(kNeighbor).write(RUN_NEW_OFF, 8, RUN_NEW_WORD);
  if (!start_thread(tb, words, RUN_MODE_HOLD, RUN_OLD_OFF) || !wait_held(tb, w, 2, "the first load and store"))
    return 1;
  if (!cluster_resets(tb, w, book, kShortResets)) return 1;
  if (!start_thread(tb, words, RUN_MODE_FENCE, RUN_NEW_OFF) || !wait_held(tb, w, 4, "the new load and store"))
    return 1;
  for (size_t i = 0; i < 4; i++) {
    const Flit &r = w.held[i].request;
    unsigned op = i % 2 ? OP_STORE : OP_LOAD;
    uint64_t off = (i < 2 ? RUN_OLD_OFF : RUN_NEW_OFF) + (i % 2) * RUN_STORE_GAP;
    if (!request_to(w, r, op) || offset_of(r) != off)
      tb.error("run thread: held answer %zu is not for the %s at %#" PRIx64 ": %s", i, op == OP_LOAD ? "load" : "store",
               off, describe(r).c_str());
  }
  RetTag old_load = RetTag::of(w.held[0].request), new_load = RetTag::of(w.held[2].request);
  tb.note("run thread: load slot, generation and run %u %u %u before the resets, %u %u %u after them", old_load.slot,
          old_load.gen, old_load.run, new_load.slot, new_load.gen, new_load.run);

  uint64_t due = w.held[0].arrived + kThreadAnswerDelay + tb.rnd(kThreadAnswerSpread + 1);
  if (tb.cycle > due) tb.note("run thread: the new requests came after the old answers were due");
  tb.run_until([&] { return tb.cycle >= due; }, kLimit, "the old answers' release");
  uint64_t old_delay = tb.cycle - w.held[0].arrived;
  w.release(0);
  w.release(1, w.held[1].arrived - w.held[0].arrived);
  if (!wait_delivered(tb, w, 0, 2)) return 1;
  for (int i = 0; i < 400; i++) tb.step();
  w.release(2);
  w.release(new_store, 4);
  if (!tb.run_until([&] { return report.done(); }, 4000, "the stores after the FENCE")) return 1;
  for (int i = 0; i < 32; i++) tb.step();
  w.expected_err_mesh = 2;
  check_err_mesh(tb, w, "run thread: old load answer and acknowledgment dropped");
  wait_report(tb);
  stop_thread(tb);
  if (!wait_quiet(tb, w, "the neighbors to settle")) return 1;
  w.finish();
  printf("run thread: old answers sent %" PRIu64 " cycles after their requests, new load %#" PRIx64 ", msterr %#" PRIx64
         ", run %d\n",
         old_delay, report.value, report.after, book.current);
  return tb.errors ? 1 : 0;
}

// A remote move whose 16 acknowledgments are held, four cluster resets, the block again and a
// second move whose acknowledgments are held too. The old ones arrive first, and must be
// dropped and counted, and the second move must wait for its own.
int run_block(Tb &tb) {
  MeshWorld &w = mesh_world(tb);
  RunBook book(tb, w);
  w.hold = [&](const Flit &r) { return line_to(w, r); };
  w.on_request = [&](unsigned, const Packet &p) { book.check(p[0]); };
  if (!start(tb, w)) return 1;
  const uint32_t local = (uint32_t)(w.mem_size / 2);

  fill_block(tb, local);
  remote_move(tb, local);
  if (!wait_held(tb, w, kBlockLines, "the first move's line writes") || !wait_quiet(tb, w, "the first move's lines"))
    return 1;
  if (!cluster_resets(tb, w, book, kShortResets)) return 1;

  std::vector<uint32_t> words = fill_block(tb, local);
  unsigned tag = remote_move(tb, local);
  if (!wait_held(tb, w, 2 * kBlockLines, "the second move's line writes")) return 1;
  for (size_t i = 0; i < 2 * kBlockLines; i++)
    if (RetTag::of(w.held[i].request).id != i % kBlockLines)
      tb.error("run block: line write %zu carries slot %u", i, RetTag::of(w.held[i].request).id);
  tb.note("run block: line slot generation %u before the resets, %u after them, runs %u and %u",
          RetTag::of(w.held[0].request).gen, RetTag::of(w.held[kBlockLines].request).gen, run_of(w.held[0].request),
          run_of(w.held[kBlockLines].request));

  uint64_t due = w.held[0].arrived + kLineAnswerDelay;
  if (tb.cycle > due) tb.note("run block: the second move's lines came after the old acknowledgments were due");
  tb.run_until([&] { return tb.cycle >= due; }, kLimit, "the old acknowledgments' release");
  uint64_t old_delay = tb.cycle - w.held[kBlockLines - 1].arrived;
  for (size_t i = 0; i < kBlockLines; i++) w.release(i, 2 * i);
  if (!wait_delivered(tb, w, 0, kBlockLines)) return 1;
  for (int i = 0; i < 300; i++) tb.step();
  if (blk_bit(tb, REG_BLK_DONE, tag))
    tb.error("run block: the move completed on the acknowledgments of the move before the resets (error bit %d)",
             blk_bit(tb, REG_BLK_ERROR, tag));
  w.expected_err_mesh = kBlockLines;
  check_err_mesh(tb, w, "run block: old line write acknowledgments dropped");

  for (size_t i = kBlockLines; i < 2 * kBlockLines; i++) w.release(i, 2 * (i - kBlockLines));
  if (!wait_done(tb, tag, kLimit, "run block: the move after the resets")) return 1;
  if (blk_bit(tb, REG_BLK_ERROR, tag)) tb.error("run block: the move after the resets failed");
  block_arrived(tb, w, words, "run block");
  check_err_mesh(tb, w, "run block: the move after the resets");
  if (!wait_quiet(tb, w, "the neighbors to settle")) return 1;
  w.finish();
  printf("run block: old acknowledgments sent %" PRIu64 " cycles after the last old line, ERR_MESH %" PRIu64
         ", run %d\n",
         old_delay, w.expected_err_mesh, book.current);
  return tb.errors ? 1 : 0;
}

// Four runs each leave a load and a store with their answers held, each ended by a cluster
// reset, so that every run owes answers after the fourth and the cluster has none. Its remote
// requests and line writes must then be answered with errors at once, none of them leaving it.
// When the answers of one run come back, that run becomes the current one and remote
// accesses work again.
int run_none(Tb &tb) {
  MeshWorld &w = mesh_world(tb);
  RunBook book(tb, w);
  Report report;
  std::vector<uint32_t> words = image(tb);
  bool holding = true;
  uint64_t outside = 0;
  w.hold = [&](const Flit &r) {
    for (unsigned k = 0; k < kRuns; k++)
      if (holding && access_to(w, r, word_of(k))) return true;
    return false;
  };
  w.on_request = [&](unsigned, const Packet &p) {
    book.check(p[0]);
    if (request_to(w, p[0], OP_STORE)) report.take(p[0], tb.cycle);
  };
  if (!start(tb, w)) return 1;

  for (unsigned k = 0; k < kRuns; k++) {
    w.cluster(kNeighbor).write(word_of(k), 8, value_of(k));
    if (!start_thread(tb, words, RUN_MODE_HOLD, word_of(k)) || !wait_held(tb, w, 2 * (k + 1), "a load and a store"))
      return 1;
    if (!cluster_resets(tb, w, book, 0)) return 1;
  }
  for (unsigned r = 0; r < kRuns; r++)
    if (book.owed(r) != 2) tb.error("run none: run %u owes %u held answers, expected 2", r, book.owed(r));

  // without a run
  holding = false;
  uint64_t sent_before = book.sent;
  w.expected_err_mesh = 0;
  check_err_mesh(tb, w, "run none: after the fourth reset");
  uint64_t started = tb.cycle;
  if (!start_thread(tb, words, RUN_MODE_NONE, RUN_NEW_OFF) || !wait_report(tb)) return 1;
  uint64_t thread_cycles = tb.cycle - started;
  if (thread_cycles >= 2 * kTick)
    tb.error("run none: the thread took %" PRIu64 " cycles, which its own timeouts could explain", thread_cycles);
  struct {
    unsigned box;
    uint32_t expect;
    const char *what;
  } const reports[] = {{RUN_TRAPS_MAILBOX, 1, "traps taken"},
                       {RUN_CAUSE_MAILBOX, 5, "mcause of the load's use"},
                       {RUN_TVAL_MAILBOX, 0, "mtval of the load's use"},
                       {RUN_EPC_MAILBOX, 1, "mepc at the load's use"},
                       {RUN_MSTERR_MAILBOX, ALP_MSTERR_STORE, "msterr after the FENCE"}};
  for (auto &r : reports) {
    uint32_t got = tb.reg_read(REG_MAILBOX + 4 * r.box);
    if (got != r.expect) tb.error("run none: %s reads %#x, expected %#x", r.what, got, r.expect);
  }
  stop_thread(tb);

  const uint32_t local = (uint32_t)(w.mem_size / 2);
  fill_block(tb, local);
  started = tb.cycle;
  unsigned tag = remote_move(tb, local);
  if (!wait_done(tb, tag, 2 * kTick, "run none: the move without a run")) return 1;
  if (!blk_bit(tb, REG_BLK_ERROR, tag)) tb.error("run none: the move without a run completed without an error");
  uint64_t move_cycles = tb.cycle - started;
  outside = book.sent - sent_before;
  if (outside) tb.error("run none: %" PRIu64 " requests or line writes left the cluster without a run", outside);
  w.expected_err_mesh = kBlockLines;
  check_err_mesh(tb, w, "run none: the move's failed line writes");
  tb.reg_write(REG_ERR_MESH, 0);
  w.expected_err_mesh = 0;

  // run 1 drains and becomes the current one; both of its answers come while there is none
  const unsigned drained = 1;
  release_run(w, drained);
  for (size_t i = 0; i < w.held.size(); i++)
    if (run_of(w.held[i].request) == drained && !wait_delivered(tb, w, i, i + 1)) return 1;
  for (int i = 0; i < 64; i++) tb.step();
  w.expected_err_mesh = 2;
  check_err_mesh(tb, w, "run none: the answers of the run that drained");
  book.settle();
  if (book.current != (int)drained) tb.error("run none: the model took run %d, expected %u", book.current, drained);

  w.cluster(kNeighbor).write(RUN_NEW_OFF, 8, RUN_NEW_WORD);
  if (!fence_run(tb, w, words, report, RUN_NEW_OFF, RUN_NEW_WORD)) return 1;
  std::vector<uint32_t> block = fill_block(tb, local);
  tag = remote_move(tb, local);
  if (!wait_done(tb, tag, kLimit, "run none: the move after the run drained")) return 1;
  if (blk_bit(tb, REG_BLK_ERROR, tag)) tb.error("run none: the move after the run drained failed");
  block_arrived(tb, w, block, "run none");
  check_err_mesh(tb, w, "run none: accesses after the run drained");

  // the other runs' answers are dropped and counted
  for (unsigned r = 0; r < kRuns; r++)
    if (r != drained) release_run(w, r);
  if (!all_delivered(tb, w)) return 1;
  for (int i = 0; i < 64; i++) tb.step();
  w.expected_err_mesh += 2 * (kRuns - 1);
  check_err_mesh(tb, w, "run none: the answers of the other runs");
  if (!wait_quiet(tb, w, "the neighbors to settle")) return 1;
  w.finish();
  printf("run none: thread done in %" PRIu64 " cycles and move failed in %" PRIu64
         " without a run, %" PRIu64 " requests left, run %d after the drain, ERR_MESH %" PRIu64 "\n",
         thread_cycles, move_cycles, outside, book.current, w.expected_err_mesh);
  return tb.errors ? 1 : 0;
}

// One run owes its answers, and ten cluster resets follow, each after remote accesses that have
// completed. The run whose count is zero must be kept at each of them, and remote accesses must
// work after the last.
int run_keep(Tb &tb) {
  MeshWorld &w = mesh_world(tb);
  RunBook book(tb, w);
  Report report;
  std::vector<uint32_t> words = image(tb);
  w.hold = [&](const Flit &r) { return access_to(w, r, RUN_OLD_OFF); };
  w.on_request = [&](unsigned, const Packet &p) {
    book.check(p[0]);
    if (request_to(w, p[0], OP_STORE)) report.take(p[0], tb.cycle);
  };
  if (!start(tb, w)) return 1;
  w.cluster(kNeighbor).write(RUN_OLD_OFF, 8, RUN_OLD_WORD);
  if (!start_thread(tb, words, RUN_MODE_HOLD, RUN_OLD_OFF) || !wait_held(tb, w, 2, "the first load and store")) return 1;
  if (!cluster_resets(tb, w, book, 0)) return 1;
  int kept = book.current;

  for (unsigned k = 0; k <= kKeptResets; k++) {
    w.cluster(kNeighbor).write(word_of(k), 8, value_of(k));
    if (!fence_run(tb, w, words, report, word_of(k), value_of(k))) return 1;
    if (k < kKeptResets && !cluster_resets(tb, w, book, 0)) return 1;
  }
  if (book.current != kept) tb.error("run keep: the model moved from run %d to run %d", kept, book.current);

  release_run(w, 0);
  if (!all_delivered(tb, w)) return 1;
  for (int i = 0; i < 64; i++) tb.step();
  w.expected_err_mesh = 2;
  check_err_mesh(tb, w, "run keep: the first run's answers dropped");
  if (!wait_quiet(tb, w, "the neighbors to settle")) return 1;
  w.finish();
  printf("run keep: %u resets with no answer owed kept run %d, %" PRIu64 " requests checked\n", kKeptResets, kept,
         book.sent);
  return tb.errors ? 1 : 0;
}

ScenarioRegistration run_thread_registration("run_thread", run_thread);
ScenarioRegistration run_block_registration("run_block", run_block);
ScenarioRegistration run_none_registration("run_none", run_none);
ScenarioRegistration run_keep_registration("run_keep", run_keep);

}  // namespace

}  // namespace alp
