#include <cinttypes>
#include <cstdio>

#include "../tests/cases/stale_layout.h"
#include "alp_mesh_world.h"

namespace alp {

namespace {

constexpr unsigned kEast = STALE_EAST_CLUSTER;
constexpr unsigned kSouth = STALE_SOUTH_CLUSTER;
constexpr uint64_t kOffsetMask = (1ull << 21) - 1;
constexpr uint8_t kPreset = 0x55;
constexpr uint32_t kRunMailbox = REG_MAILBOX + 4 * STALE_RUN_MAILBOX;
constexpr uint64_t kLimit = 60000;
constexpr unsigned kResetCycles = 4;
constexpr unsigned kBlockLines = 16;
constexpr uint32_t kBlockBytes = 1024;
constexpr uint64_t kFarBlock = 0x2000;
constexpr uint32_t kEpochTick = 200;
constexpr uint32_t kLineTick = 32;
constexpr uint32_t kResetTick = 4096;

unsigned kind_of(const Flit &f) { return (unsigned)f.get(kKind, kKindW); }
unsigned dst_of(const Flit &f) { return (unsigned)f.get(kDst, kClusterW); }
uint64_t offset_of(const Flit &f) { return f.get(kAddr, kAddrW) & kOffsetMask; }

bool request_to(const MeshWorld &w, const Flit &f, unsigned cluster, unsigned op) {
  return kind_of(f) == PKT_REQ && f.get(kSrc, kClusterW) == w.own && dst_of(f) == cluster && f.get(kOp, kOpW) == op;
}

bool store_to(const MeshWorld &w, const Flit &f, unsigned cluster) { return request_to(w, f, cluster, OP_STORE); }

bool line_to(const MeshWorld &w, const Flit &f, unsigned cluster) {
  return kind_of(f) == PKT_LINE && f.get(kSrc, kClusterW) == w.own && dst_of(f) == cluster;
}

// live neighbors that answer two cycles after a request and send without gaps, so that
// every release reaches the cluster at once
bool start(Tb &tb, MeshWorld &w, uint32_t tick) {
  w.latency_min = w.latency_max = 2;
  for (unsigned d = 0; d < kMeshDirs; d++) w.link(d).gap_percent = 0;
  if (!boot(tb, w)) return false;
  tb.reg_write(REG_TICK_PERIOD, tick);
  if (tb.reg_read(REG_TICK_PERIOD) != tick) tb.error("TICK_PERIOD does not read %u", tick);
  return true;
}

std::vector<uint32_t> image(Tb &tb) {
  std::vector<uint32_t> words = read_words(plusarg_str("image", ""));
  if (words.empty()) tb.error("no program image");
  return words;
}

// thread 0 alone, with the run named in its mailbox
bool start_thread(Tb &tb, const std::vector<uint32_t> &words, uint32_t run) {
  if (words.empty() || !load_image(tb, words)) return false;
  tb.reg_write(kRunMailbox, run);
  tb.reg_write(REG_BOOT_PC, (uint32_t)kLocalBase);
  tb.reg_write(REG_BAR_PRESET, kPreset);
  tb.retire.set_participants(0x1, kPreset);
  tb.reg_write(REG_RUN_START, 0x1);
  tb.note("thread 0 started, run %u", run);
  return true;
}

bool wait_pass(Tb &tb) {
  uint64_t start = tb.cycle;
  while (tb.cycle - start < kLimit && !tb.watchdog_fired) {
    uint32_t v = tb.reg_read(REG_MAILBOX);
    if (v == kMailboxPass) return true;
    if (v != 0) {
      tb.error("thread 0 reported %#x", v);
      return false;
    }
    for (int i = 0; i < 64; i++) tb.step();
  }
  tb.error("thread 0 never reported");
  return false;
}

void stop_thread(Tb &tb) {
  tb.reg_write(REG_RUN_STOP, 0x1);
  tb.run_until([&] { return tb.reg_read(REG_STOPPED) & 1; }, 20000, "thread 0 to stop");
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

// the neighbors stay as they are, the cluster loses what it held
bool cluster_reset(Tb &tb, MeshWorld &w) {
  tb.retire.cluster_reset();
  tb.rst_n = false;
  for (unsigned i = 0; i < kResetCycles; i++) tb.step();
  tb.rst_n = true;
  for (unsigned i = 0; i < tb.reset_latency + 2; i++) tb.step();
  return links_up(tb, w) && wait_memory(tb);
}

bool blk_bit(Tb &tb, uint32_t reg, unsigned tag) { return (tb.reg_read(reg) >> tag) & 1; }

bool wait_done(Tb &tb, unsigned tag, const char *what) {
  uint64_t start = tb.cycle;
  while (!blk_bit(tb, REG_BLK_DONE, tag)) {
    if (tb.cycle - start > kLimit || tb.watchdog_fired) {
      tb.error("%s: command %u never completed", what, tag);
      return false;
    }
    for (int i = 0; i < 16; i++) tb.step();
  }
  return true;
}

// straight into the banks, which a window load of 1 KB would take thousands of cycles for
std::vector<uint32_t> fill_block(Tb &tb, uint32_t local) {
  std::vector<uint32_t> words;
  for (uint32_t i = 0; i < kBlockBytes / 4; i++) words.push_back((uint32_t)tb.rng());
  if (!direct_write(tb, local, words)) tb.error("the block could not be written");
  return words;
}

unsigned remote_move(Tb &tb, uint32_t local, unsigned cluster, uint64_t far_offset) {
  uint64_t far = (uint64_t)ALP_REMOTE_BASE | (uint64_t)cluster << ALP_CLUSTER_SHIFT | far_offset;
  uint64_t bits = (uint64_t)ALP_BLK_BANK_TO_REMOTE << 62 | (uint64_t)(local >> 10) << 48 | far;
  unsigned tag = tb.reg_read(REG_BLK_STATUS) & 0xF;
  tb.reg_write(REG_BLK_CMD_LO, (uint32_t)bits);
  if (tb.reg_write(REG_BLK_CMD_HI, (uint32_t)(bits >> 32)) != kRespOkay) tb.error("remote move refused");
  return tag;
}

// Four stores to the east cluster whose acknowledgments are held, each left to expire, then a
// store to the south cluster in the epoch of the first one again and a FENCE. The four old
// acknowledgments arrive while the FENCE waits and must be dropped and counted. The FENCE may
// end on the south store's own acknowledgment, which comes last, or at its expiry with msterr
// set, and the store after it tells when it ended.
int stale_epoch(Tb &tb) {
  MeshWorld &w = mesh_world(tb);
  std::vector<uint32_t> words = image(tb);
  const uint32_t tick = kEpochTick;
  uint64_t fence_store = 0, fence_end = 0, after = ~0ull;
  const size_t south_ack = STALE_EXPIRIES;

  w.hold = [&](const Flit &r) {
    return (store_to(w, r, kEast) && offset_of(r) < STALE_EPOCH_OFF + 8 * STALE_EXPIRIES) ||
           store_to(w, r, kSouth);
  };
  w.on_request = [&](unsigned, const Packet &p) {
    const Flit &r = p[0];
    if (store_to(w, r, kSouth)) fence_store = tb.cycle;
    if (!store_to(w, r, kEast) || offset_of(r) != STALE_MSTERR_OFF) return;
    fence_end = tb.cycle;
    after = r.get(kWdata, 64);
    uint64_t own = w.held.size() > south_ack ? w.held[south_ack].delivered : 0;
    bool on_ack = own && own < fence_end && after == 0;
    bool on_expiry = fence_end >= fence_store + 2 * tick && after == ALP_MSTERR_STORE;
    tb.note("stale epoch: the store after the FENCE arrived %" PRIu64 " cycles after the south store, msterr %#" PRIx64,
            fence_end - fence_store, after);
    if (!on_ack && !on_expiry)
      tb.error("stale epoch: FENCE ended %" PRIu64 " cycles after the south store with msterr %#" PRIx64
               ", while the south store's acknowledgment %s",
               fence_end - fence_store, after, own ? "had arrived" : "was still held");
  };

  if (!start(tb, w, tick) || !start_thread(tb, words, 0)) return 1;
  if (!wait_held(tb, w, south_ack + 1, "the store to the south cluster")) return 1;
  for (size_t i = 0; i < south_ack; i++)
    if (dst_of(w.held[i].request) != kEast) tb.error("stale epoch: held answer %zu is not for the east cluster", i);
  if (dst_of(w.held[south_ack].request) != kSouth) tb.error("stale epoch: the fifth held answer is not the south store's");
  for (size_t i = 0; i < south_ack; i++)
    tb.note("stale epoch: east store %zu epoch field %u, south store %u", i, RetTag::of(w.held[i].request).epoch,
            RetTag::of(w.held[south_ack].request).epoch);

  // old acknowledgments first, then the south store's own, well before its earliest expiry
  for (size_t i = 0; i < south_ack; i++) w.release(i, 4 + 16 * i);
  w.release(south_ack, 120);
  if (!wait_delivered(tb, w, 0, south_ack + 1)) return 1;
  if (!tb.run_until([&] { return fence_end != 0; }, 4 * tick, "the store after the FENCE")) return 1;
  for (int i = 0; i < 32; i++) tb.step();
  w.expected_err_mesh = STALE_EXPIRIES;
  check_err_mesh(tb, w, "old acknowledgments dropped");
  wait_pass(tb);
  stop_thread(tb);
  if (!wait_quiet(tb, w, "the neighbors to settle")) return 1;
  w.finish();
  printf("stale epoch: FENCE ended %" PRIu64 " cycles after the south store (its acknowledgment after %" PRIu64
         "), msterr %#" PRIx64 "\n",
         fence_end - fence_store, w.held[south_ack].delivered - fence_store, after);
  return tb.errors ? 1 : 0;
}

// A remote move whose line with id k is never acknowledged fails at its third tick. Twelve
// ticks later a second move to the same cluster has its line k held as well, and the first
// move's acknowledgment of line k arrives, without an error. The second move must not take it:
// its line k fails at its own third tick or on its own acknowledgment, which carries an error.
int stale_line(Tb &tb) {
  MeshWorld &w = mesh_world(tb);
  const uint32_t tick = kLineTick;
  const unsigned held_id = kBlockLines - 1;
  std::vector<uint64_t> line_arrived;
  w.hold = [&](const Flit &r) { return line_to(w, r, kEast) && r.get(kId, kIdW) == held_id; };
  w.on_request = [&](unsigned, const Packet &p) {
    if (line_to(w, p[0], kEast) && p[0].get(kId, kIdW) == held_id) line_arrived.push_back(tb.cycle);
  };
  if (!start(tb, w, tick)) return 1;
  const uint32_t local = (uint32_t)(w.mem_size / 2);

  // the first move fails on its line k
  fill_block(tb, local);
  unsigned first = remote_move(tb, local, kEast, kFarBlock);
  if (!wait_done(tb, first, "first move")) return 1;
  if (!blk_bit(tb, REG_BLK_ERROR, first)) tb.error("stale line: the first move completed without an error");
  w.expected_err_mesh = 1;
  check_err_mesh(tb, w, "the first move's line failed");
  for (uint32_t i = 0; i < 12 * tick; i++) tb.step();

  // the second move waits on its line k alone
  fill_block(tb, local);
  unsigned second = remote_move(tb, local, kEast, kFarBlock);
  if (!wait_held(tb, w, 2, "the second move's line k") || !wait_quiet(tb, w, "the other lines")) return 1;
  uint64_t earliest_expiry = line_arrived.at(1) + 2 * tick;
  tb.note("stale line: line %u of each move held, sending the first one's acknowledgment %" PRIu64
          " cycles after the second move's line arrived",
          held_id, tb.cycle - line_arrived[1]);
  w.release(0);
  if (!wait_delivered(tb, w, 0, 1)) return 1;
  for (int i = 0; i < 24; i++) tb.step();
  LiteOpP done = tb.lite.read(REG_BLK_DONE);
  tb.run_until([&] { return done->done; }, 4000, "a BLK_DONE read");
  if (done->done_cycle >= earliest_expiry)
    tb.note("stale line: BLK_DONE read after the second move's earliest expiry, not judged");
  else if ((done->rdata >> second) & 1)
    tb.error("stale line: the second move completed on the first move's acknowledgment of line %u", held_id);

  // its own acknowledgment reports the line failed
  w.release(1, 0, [](Flit &f) { f.set(kErr, 1, 1); });
  if (!wait_done(tb, second, "second move")) return 1;
  bool failed = blk_bit(tb, REG_BLK_ERROR, second);
  if (!failed) tb.error("stale line: the second move completed without an error, its line %u failed", held_id);

  // the old acknowledgment may be counted as a drop as well
  uint32_t counted = tb.reg_read(REG_ERR_MESH);
  if (counted != 2 && counted != 3) tb.error("stale line: ERR_MESH reads %u, expected 2 failed lines and 0 or 1 drop", counted);
  if (!wait_quiet(tb, w, "the neighbors to settle")) return 1;
  w.finish();
  printf("stale line: second move %s, ERR_MESH %u\n", failed ? "failed" : "passed", counted);
  return tb.errors ? 1 : 0;
}

// A remote move whose acknowledgments are all held, a cluster reset, the block again and a
// second move whose acknowledgments are held too. The old acknowledgments arrive first and must
// be dropped and counted, and the second move must wait for its own.
void reset_block(Tb &tb, MeshWorld &w) {
  const uint32_t local = (uint32_t)(w.mem_size / 2);
  size_t base = w.held.size();
  fill_block(tb, local);
  remote_move(tb, local, kEast, kFarBlock);
  if (!wait_held(tb, w, base + kBlockLines, "the first move's line writes") || !cluster_reset(tb, w)) return;

  std::vector<uint32_t> words = fill_block(tb, local);
  unsigned tag = remote_move(tb, local, kEast, kFarBlock);
  if (!wait_held(tb, w, base + 2 * kBlockLines, "the second move's line writes")) return;
  tb.note("stale reset: old acknowledgments sent %" PRIu64 " cycles after their lines",
          tb.cycle - w.held[base + kBlockLines - 1].arrived);
  for (size_t i = 0; i < kBlockLines; i++) w.release(base + i, 2 * i);
  if (!wait_delivered(tb, w, base, base + kBlockLines)) return;
  for (int i = 0; i < 300; i++) tb.step();
  if (blk_bit(tb, REG_BLK_DONE, tag))
    tb.error("stale reset: the move completed on acknowledgments of the move before the reset (error bit %d)",
             blk_bit(tb, REG_BLK_ERROR, tag));

  for (size_t i = kBlockLines; i < 2 * kBlockLines; i++) w.release(base + i, 2 * (i - kBlockLines));
  if (!wait_done(tb, tag, "the move after the reset")) return;
  if (blk_bit(tb, REG_BLK_ERROR, tag)) tb.error("stale reset: the move after the reset failed");
  for (uint32_t i = 0; i < kBlockBytes / 4; i++) {
    uint32_t got = (uint32_t)w.cluster(kEast).read(kFarBlock + 4 * i, 4);
    if (got != words[i]) {
      tb.error("stale reset: word %u of the moved block holds %#x, expected %#x", i, got, words[i]);
      break;
    }
  }
  w.expected_err_mesh = kBlockLines;
  check_err_mesh(tb, w, "old line write acknowledgments dropped");
}

// Thread 0 loads from and stores to the east cluster, whose answers are held, and the cluster
// resets. In the next run the same thread loads another word and stores, and the old answers
// arrive while the new ones are held. The new load must return its own word, the FENCE must
// wait for its own acknowledgment, and the old answers must be dropped and counted.
void reset_thread(Tb &tb, MeshWorld &w) {
  std::vector<uint32_t> words = image(tb);
  uint64_t value = 0, after = ~0ull, value_cycle = 0;
  size_t base = w.held.size();
  const size_t new_store = base + 3;
  w.cluster(kEast).write(STALE_OLD_OFF, 8, STALE_OLD_WORD);
  w.cluster(kEast).write(STALE_NEW_OFF, 8, STALE_NEW_WORD);
  w.on_request = [&](unsigned, const Packet &p) {
    const Flit &r = p[0];
    if (!store_to(w, r, kEast)) return;
    if (offset_of(r) == STALE_AFTER_OFF) after = r.get(kWdata, 64);
    if (offset_of(r) != STALE_VALUE_OFF) return;
    value = r.get(kWdata, 64);
    value_cycle = tb.cycle;
    if (w.held.size() <= new_store || !w.held[new_store].delivered)
      tb.error("stale reset: the FENCE ended while the new store's acknowledgment was held (loaded %#" PRIx64 ")",
               value);
  };

  if (!start_thread(tb, words, 1) || !wait_held(tb, w, base + 2, "the first run's load and store")) return;
  if (!cluster_reset(tb, w) || !start_thread(tb, words, 2)) return;
  if (!wait_held(tb, w, base + 4, "the second run's load and store")) return;
  for (size_t i = 0; i < 4; i++) {
    const Flit &r = w.held[base + i].request;
    unsigned op = i % 2 ? OP_STORE : OP_LOAD;
    uint64_t off = (i < 2 ? STALE_OLD_OFF : STALE_NEW_OFF) + (i % 2) * STALE_STORE_GAP;
    if (!request_to(w, r, kEast, op) || offset_of(r) != off)
      tb.error("stale reset: held answer %zu is not for the %s at %#" PRIx64 ": %s", base + i,
               op == OP_LOAD ? "load" : "store", off, describe(r).c_str());
  }
  RetTag old_load = RetTag::of(w.held[base].request), new_load = RetTag::of(w.held[base + 2].request);
  tb.note("stale reset: load slot, generation and epoch %u %u %u before the reset, %u %u %u after it", old_load.slot,
          old_load.gen, old_load.epoch, new_load.slot, new_load.gen, new_load.epoch);

  tb.note("stale reset: old answers sent %" PRIu64 " cycles after their requests", tb.cycle - w.held[base].arrived);
  w.release(base);
  w.release(base + 1, 4);
  if (!wait_delivered(tb, w, base, base + 2)) return;
  for (int i = 0; i < 400; i++) tb.step();
  w.release(base + 2);
  w.release(new_store, 4);
  if (!tb.run_until([&] { return value_cycle != 0 && after != ~0ull; }, 4000, "the stores after the FENCE")) return;
  for (int i = 0; i < 32; i++) tb.step();
  if (value != STALE_NEW_WORD) tb.error("stale reset: the new load returned %#" PRIx64, value);
  if (after != 0) tb.error("stale reset: msterr %#" PRIx64 " after the FENCE", after);
  w.expected_err_mesh = 2;
  check_err_mesh(tb, w, "old load answer and acknowledgment dropped");
  wait_pass(tb);
  stop_thread(tb);
}

int stale_reset(Tb &tb) {
  MeshWorld &w = mesh_world(tb);
  w.hold = [&](const Flit &r) {
    uint64_t off = offset_of(r) & ~(uint64_t)STALE_STORE_GAP;
    bool word = off == STALE_OLD_OFF || off == STALE_NEW_OFF;
    return line_to(w, r, kEast) || (word && (request_to(w, r, kEast, OP_LOAD) || store_to(w, r, kEast)));
  };
  if (!start(tb, w, kResetTick)) return 1;

  // the block engine first, because the thread's count assertion can end the run
  reset_block(tb, w);
  if (!tb.watchdog_fired) reset_thread(tb, w);
  if (!wait_quiet(tb, w, "the neighbors to settle")) return 1;
  w.finish();
  printf("stale reset: %zu answers held and sent after the cluster reset\n", w.held.size());
  return tb.errors ? 1 : 0;
}

ScenarioRegistration stale_epoch_registration("stale_epoch", stale_epoch);
ScenarioRegistration stale_line_registration("stale_line", stale_line);
ScenarioRegistration stale_reset_registration("stale_reset", stale_reset);

}  // namespace

}  // namespace alp
