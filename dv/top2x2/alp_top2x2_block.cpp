#include <cinttypes>
#include <cstdio>

#include "alp_top2x2_tb.h"

namespace mesh {

namespace {


constexpr uint32_t kAllClusters = 0xF;
constexpr unsigned kBlockBytes = ALP_BLK_BYTES;
constexpr unsigned kBlockWords = kBlockBytes / 4;
constexpr unsigned kLines = 16;
constexpr uint64_t kMoveLimit = 20000;
constexpr uint64_t kFailLimit = 40000;
constexpr uint64_t kRunLimit = 400000;
// cycles for a cluster reset to reach every unit before traffic is sent to the cluster
constexpr unsigned kResetSettle = 64;
constexpr uint32_t kGuard = 0x5A5AA5A5;
// the reset value of TICK_PERIOD, two periods of which pass before a line write can time out
constexpr uint32_t kTickPeriod = 0x1000;

// instances 0 and 3 are clusters 0 and 5; the traffic program leaves 0x7400 up free
constexpr unsigned kNear = 0, kFar = 3;
constexpr uint32_t kSourceBlock = 0x7400;
constexpr uint32_t kDestBlock = 0x7800;
constexpr uint32_t kReturnBlock = 0x7C00;

// link directions of the mesh package
constexpr unsigned kDirE = 1;
constexpr unsigned kDirS = 2;

unsigned cluster_id(unsigned c) { return (c / kMeshW) * 4 + c % kMeshW; }

uint32_t pattern(unsigned move, unsigned word) {
  uint32_t x = (move + 1) * 0x9E3779B9u ^ word * 0x85EBCA6Bu;
  x ^= x >> 15;
  x *= 0x2C1B3C6Du;
  return x ^ (x >> 12) ^ word;
}

uint32_t checked_read(Tb &tb, unsigned c, uint32_t offset, const char *what) {
  uint32_t resp;
  uint32_t v = tb.reg_read(c, offset, &resp);
  if (resp != kRespOkay) tb.error("cluster %u: %s read answered %u", c, what, resp);
  return v;
}

uint32_t err_mesh(Tb &tb, unsigned c) { return checked_read(tb, c, ALP_REG_ERR_MESH, "ERR_MESH"); }

bool drain(Tb &tb, const std::vector<LiteOpP> &ops, const char *what) {
  if (!tb.wait_ops(ops, what)) return false;
  for (auto &op : ops)
    if (op->resp != kRespOkay) {
      tb.error("window access at %#x answered %u", op->addr, op->resp);
      return false;
    }
  return true;
}

bool fill_block(Tb &tb, unsigned c, uint32_t offset, unsigned move) {
  std::vector<LiteOpP> ops;
  for (unsigned i = 0; i < kBlockWords; i++) ops.push_back(tb.lite[c]->write(kWindowBit | (offset + 4 * i), pattern(move, i)));
  return drain(tb, ops, "the block fill");
}

// the words just outside a block, the one above only while it lies below MEM_SIZE
std::vector<uint32_t> guard_offsets(uint32_t offset, uint32_t size) {
  std::vector<uint32_t> out{offset - 4};
  if (offset + kBlockBytes < size) out.push_back(offset + kBlockBytes);
  return out;
}

bool write_guards(Tb &tb, unsigned c, uint32_t offset, uint32_t size) {
  std::vector<LiteOpP> ops;
  for (uint32_t g : guard_offsets(offset, size)) ops.push_back(tb.lite[c]->write(kWindowBit | g, kGuard));
  return drain(tb, ops, "the guard writes");
}

// every word against the pattern, and the guard words untouched when size is given
bool compare_block(Tb &tb, unsigned c, uint32_t offset, unsigned move, uint32_t size) {
  std::vector<LiteOpP> ops, guards;
  for (unsigned i = 0; i < kBlockWords; i++) ops.push_back(tb.lite[c]->read(kWindowBit | (offset + 4 * i)));
  if (size)
    for (uint32_t g : guard_offsets(offset, size)) guards.push_back(tb.lite[c]->read(kWindowBit | g));
  std::vector<LiteOpP> all(ops);
  all.insert(all.end(), guards.begin(), guards.end());
  if (!drain(tb, all, "the block read-back")) return false;
  unsigned wrong = 0;
  for (unsigned i = 0; i < kBlockWords; i++)
    if (ops[i]->rdata != pattern(move, i) && wrong++ < 8)
      tb.error("cluster %u: word %#x reads %#x, moved %#x", c, offset + 4 * i, ops[i]->rdata, pattern(move, i));
  for (auto &g : guards)
    if (g->rdata != kGuard) {
      tb.error("cluster %u: guard word %#x reads %#x, written %#x", c, g->addr & ~kWindowBit, g->rdata, kGuard);
      wrong++;
    }
  if (wrong) tb.error("cluster %u: %u wrong words at the block %#x", c, wrong, offset);
  return wrong == 0;
}

struct Move {
  unsigned tag = 0;
  bool done = false;
  bool failed = false;
  bool queued = false;
  uint64_t start = 0;
  uint64_t cycles = 0;
};

// queue one remote move
Move issue_move(Tb &tb, unsigned from, uint32_t local, unsigned to, uint32_t dest) {
  Move m;
  uint32_t status = checked_read(tb, from, ALP_REG_BLK_STATUS, "BLK_STATUS");
  m.tag = ALP_BLK_STATUS_TAG(status);
  if (ALP_BLK_STATUS_QUEUED(status) != 0)
    tb.error("cluster %u: %u block commands open before the move", from, ALP_BLK_STATUS_QUEUED(status));

  uint64_t far = (uint64_t)ALP_REMOTE_BASE | (uint64_t)cluster_id(to) << ALP_CLUSTER_SHIFT | dest;
  uint32_t high = (uint32_t)ALP_BLK_CMD_HI(ALP_BLK_BANK_TO_REMOTE, local, far >> 32);
  m.start = tb.cycle;
  if (tb.reg_write(from, ALP_REG_BLK_CMD_LO, (uint32_t)far) != kRespOkay) tb.error("cluster %u: BLK_CMD_LO refused", from);
  if (tb.reg_write(from, ALP_REG_BLK_CMD_HI, high) != kRespOkay) {
    tb.error("cluster %u: BLK_CMD_HI %#x refused", from, high);
    return m;
  }
  m.queued = true;
  uint32_t next = ALP_BLK_STATUS_TAG(checked_read(tb, from, ALP_REG_BLK_STATUS, "BLK_STATUS"));
  if (next != ((m.tag + 1) & 0xF)) tb.error("cluster %u: tag %u after the command, expected %u", from, next, (m.tag + 1) & 0xF);
  return m;
}

// poll until the move's tag completes
void wait_move(Tb &tb, unsigned from, Move &m, uint64_t limit) {
  if (!m.queued) return;
  while (!tb.watchdog_fired) {
    if (checked_read(tb, from, ALP_REG_BLK_DONE, "BLK_DONE") >> m.tag & 1) {
      m.done = true;
      break;
    }
    if (tb.cycle - m.start > limit) break;
    tb.steps(16);
  }
  m.cycles = tb.cycle - m.start;
  if (!m.done) {
    tb.error("cluster %u: move with tag %u not done after %" PRIu64 " cycles", from, m.tag, m.cycles);
    return;
  }
  m.failed = checked_read(tb, from, ALP_REG_BLK_ERROR, "BLK_ERROR") >> m.tag & 1;
  uint32_t open = checked_read(tb, from, ALP_REG_BLK_STATUS, "BLK_STATUS") >> 4 & 7;
  if (open) tb.error("cluster %u: %u commands open after the last completion", from, open);
}

Move remote_move(Tb &tb, unsigned from, uint32_t local, unsigned to, uint32_t dest, uint64_t limit) {
  Move m = issue_move(tb, from, local, to, dest);
  wait_move(tb, from, m, limit);
  return m;
}

int scenario_block_remote(Tb &tb, const std::vector<uint32_t> &image) {
  const uint32_t scope[kClusters] = {1, 1, 1, 1};
  if (!boot(tb, image, scope)) return 1;
  uint32_t near_size = checked_read(tb, kNear, ALP_REG_MEM_SIZE, "MEM_SIZE");
  uint32_t far_size = checked_read(tb, kFar, ALP_REG_MEM_SIZE, "MEM_SIZE");
  if (near_size <= kReturnBlock || far_size <= kReturnBlock || far_size % kBlockBytes) {
    tb.error("MEM_SIZE %#x and %#x leave no room for the blocks", near_size, far_size);
    return 1;
  }
  uint32_t base[kClusters];
  for (unsigned c = 0; c < kClusters; c++) base[c] = err_mesh(tb, c);

  // clean move
  if (!fill_block(tb, kNear, kSourceBlock, 0) || !write_guards(tb, kFar, kDestBlock, far_size)) return 1;
  Move clean = remote_move(tb, kNear, kSourceBlock, kFar, kDestBlock, kMoveLimit);
  if (!clean.done) return 1;
  if (clean.failed) tb.error("clean move from cluster 0 to cluster 5 completed with BLK_ERROR set");
  bool same = compare_block(tb, kFar, kDestBlock, 0, far_size);
  compare_block(tb, kNear, kSourceBlock, 0, 0);
  for (unsigned c = 0; c < kClusters; c++)
    if (uint32_t n = err_mesh(tb, c) - base[c]) tb.error("cluster %u: ERR_MESH moved by %u on a clean move", c, n);
  printf("block_remote: 1 KB from cluster 0 to cluster 5 in %" PRIu64 " cycles, %s\n", clean.cycles,
         same ? "every word as written" : "words differ");

  // destination at the far cluster's MEM_SIZE
  for (unsigned c = 0; c < kClusters; c++) base[c] = err_mesh(tb, c);
  Move beyond = remote_move(tb, kNear, kSourceBlock, kFar, far_size, kFailLimit);
  if (!beyond.done) return 1;
  if (!beyond.failed) tb.error("move to offset %#x of cluster 5 completed without BLK_ERROR", far_size);
  uint32_t near_count = err_mesh(tb, kNear) - base[kNear];
  uint32_t all_count = 0;
  for (unsigned c = 0; c < kClusters; c++) all_count += err_mesh(tb, c) - base[c];
  if (near_count != kLines || all_count != kLines)
    tb.error("move beyond MEM_SIZE: ERR_MESH moved by %u in cluster 0 and %u in all, expected %u and %u", near_count,
             all_count, kLines, kLines);
  printf("block_remote: move beyond MEM_SIZE failed after %" PRIu64 " cycles, ERR_MESH +%u\n", beyond.cycles,
         near_count);

  // reverse move under traffic
  if (!fill_block(tb, kFar, kReturnBlock, 1) || !write_guards(tb, kNear, kReturnBlock, near_size)) return 1;
  for (unsigned c = 0; c < kClusters; c++) base[c] = err_mesh(tb, c);
  start(tb, kAllClusters);
  tb.steps(2000);
  Move back = remote_move(tb, kFar, kReturnBlock, kNear, kReturnBlock, kMoveLimit);
  if (!back.done) return 1;
  if (back.failed) tb.error("move from cluster 5 to cluster 0 under traffic completed with BLK_ERROR set");
  same = compare_block(tb, kNear, kReturnBlock, 1, near_size);
  if (!wait_pass(tb, kAllClusters, kRunLimit)) return 1;
  stop(tb, kAllClusters);
  for (unsigned c = 0; c < kClusters; c++)
    if (uint32_t n = err_mesh(tb, c) - base[c]) tb.error("cluster %u: ERR_MESH moved by %u under traffic", c, n);
  printf("block_remote: 1 KB from cluster 5 to cluster 0 under traffic in %" PRIu64 " cycles, %s, 32 threads passed\n",
         back.cycles, same ? "every word as written" : "words differ");

  // destination held in reset: its mesh interface answers every line write with an error
  // acknowledgment, which only the sender counts, once for each failed line
  for (unsigned c = 0; c < kClusters; c++) base[c] = err_mesh(tb, c);
  unsigned acks_before = tb.packets.errors[kFar];
  tb.note("cluster 5 held in reset");
  tb.rst_n[kFar] = false;
  tb.steps(kResetSettle);
  Move held = remote_move(tb, kNear, kSourceBlock, kFar, kDestBlock, kMoveLimit);
  if (held.done && !held.failed) tb.error("move to cluster 5 in reset completed without BLK_ERROR");
  uint32_t own = err_mesh(tb, kNear) - base[kNear];
  uint32_t live = 0;
  for (unsigned c = 0; c < kClusters; c++)
    if (c != kFar) live += err_mesh(tb, c) - base[c];
  unsigned acks = tb.packets.errors[kFar] - acks_before;
  if (own != kLines || live != kLines || acks != kLines)
    tb.error("move to a cluster in reset: ERR_MESH moved by %u in cluster 0 and %u in the live clusters, %u error "
             "acknowledgments from cluster 5, expected %u each",
             own, live, acks, kLines);
  tb.rst_n[kFar] = true;
  if (!wait_memory(tb, kFar)) return 1;
  printf("block_remote: move to cluster 5 in reset failed after %" PRIu64
         " cycles, %u error acknowledgments, ERR_MESH +%u live, +%u in cluster 0\n",
         held.cycles, acks, live, own);
  return tb.errors ? 1 : 0;
}

// The receiving cluster resets while a line write of a remote move is on its input link, after
// a head and before its tail. The receiver's mesh interface answers every line that it holds or
// receives in its reset with an error acknowledgment, which only the sender counts, once for
// each failed line. The move must end, failed, and the next move to the same banks must arrive
// whole. Cluster 1 is a neighbor of cluster 0, and cluster 5 is reached through cluster 1.
bool cut_move(Tb &tb, unsigned to, unsigned link_from, unsigned link_dir, unsigned reset_cycles, unsigned round) {
  constexpr unsigned kLineFlits = 5;
  uint32_t size = checked_read(tb, to, ALP_REG_MEM_SIZE, "MEM_SIZE");
  if (!fill_block(tb, kNear, kSourceBlock, 2 + 2 * round)) return false;
  uint32_t base[kClusters];
  for (unsigned c = 0; c < kClusters; c++) base[c] = err_mesh(tb, c);

  // flits of the move on the receiver's input link
  uint64_t flits = 0;
  tb.samplers.push_back([&] { flits += get_bits(tb.dut->o_mesh_valid, link_from * kDirs + link_dir, 1); });
  Move cut = issue_move(tb, kNear, kSourceBlock, to, kDestBlock);
  unsigned at = kLineFlits + 1 + tb.rnd(8 * kLineFlits);
  bool started = tb.run_until([&] { return flits >= at && flits % kLineFlits != 0; }, kMoveLimit,
                              "the line writes of the move to start");
  tb.samplers.pop_back();
  if (!started) return false;
  tb.note("cluster %u reset after %" PRIu64 " flits of the move, in line %" PRIu64, cluster_id(to), flits,
          flits / kLineFlits);
  unsigned acks_before = tb.packets.errors[to];
  reset_cluster(tb, to, reset_cycles);

  // The cut move ends with its error, and nothing stays busy. The lines after the reset are
  // answered after the sweep, so the move ends before any line can time out.
  wait_move(tb, kNear, cut, 2 * kTickPeriod);
  if (!cut.done) return false;
  if (!cut.failed) tb.error("move cut by the reset of cluster %u completed without BLK_ERROR", cluster_id(to));
  uint32_t counted = err_mesh(tb, kNear) - base[kNear];
  unsigned acks = tb.packets.errors[to] - acks_before;
  if (acks < 1 || acks > kLines || counted != acks)
    tb.error("move cut by the reset of cluster %u: ERR_MESH of cluster 0 moved by %u with %u error acknowledgments, "
             "expected as many, 1 to %u",
             cluster_id(to), counted, acks, kLines);
  for (unsigned c = 0; c < kClusters; c++) {
    if (c == kNear) continue;
    uint32_t now = err_mesh(tb, c);
    if (c == to ? now != 0 : now != base[c])
      tb.error("move cut by the reset of cluster %u: ERR_MESH of cluster %u reads %u", cluster_id(to), cluster_id(c), now);
  }
  if (!wait_memory(tb, to)) return false;
  if (!tb.run_until([&] { return !(checked_read(tb, kNear, ALP_REG_BLK_STATUS, "BLK_STATUS") >> 8 & 1); },
                    kFailLimit, "the block engine of cluster 0 to go idle"))
    return false;
  if (checked_read(tb, to, ALP_REG_BLK_STATUS, "BLK_STATUS") >> 8 & 1)
    tb.error("cluster %u: BLK_STATUS busy after its reset and sweep", cluster_id(to));
  printf("block_reset_receiver: cluster %u reset for %u cycles in line %" PRIu64 ", move failed after %" PRIu64
         " cycles, %u error acknowledgments, ERR_MESH +%u\n",
         cluster_id(to), reset_cycles, flits / kLineFlits, cut.cycles, acks, counted);

  // a new move to the same banks once the receiver is back
  if (!fill_block(tb, kNear, kSourceBlock, 3 + 2 * round) || !write_guards(tb, to, kDestBlock, size)) return false;
  for (unsigned c = 0; c < kClusters; c++) base[c] = err_mesh(tb, c);
  Move again = remote_move(tb, kNear, kSourceBlock, to, kDestBlock, kMoveLimit);
  if (!again.done) return false;
  if (again.failed) tb.error("move to cluster %u after its reset completed with BLK_ERROR set", cluster_id(to));
  bool same = compare_block(tb, to, kDestBlock, 3 + 2 * round, size);
  for (unsigned c = 0; c < kClusters; c++)
    if (uint32_t n = err_mesh(tb, c) - base[c])
      tb.error("cluster %u: ERR_MESH moved by %u on the move after the reset", c, n);
  printf("block_reset_receiver: the next move to cluster %u in %" PRIu64 " cycles, %s\n", cluster_id(to),
         again.cycles, same ? "every word as written" : "words differ");
  return true;
}

int scenario_block_reset_receiver(Tb &tb, const std::vector<uint32_t> &image) {
  constexpr unsigned kEastOfNear = 1;
  const uint32_t scope[kClusters] = {1, 1, 1, 1};
  if (!boot(tb, image, scope)) return 1;
  if (tb.reg_read(kNear, ALP_REG_TICK_PERIOD) != kTickPeriod) tb.error("cluster 0: TICK_PERIOD not at its reset value");
  unsigned round = 0;
  for (unsigned cycles : {1u, 16u}) {
    if (!cut_move(tb, kEastOfNear, kNear, kDirE, cycles, round++)) return 1;
    if (!cut_move(tb, kFar, kEastOfNear, kDirS, cycles, round++)) return 1;
  }
  return tb.errors ? 1 : 0;
}

ScenarioEntry block_remote_entry("block_remote", scenario_block_remote);
ScenarioEntry block_reset_receiver_entry("block_reset_receiver", scenario_block_reset_receiver);

}  // namespace

}  // namespace mesh
