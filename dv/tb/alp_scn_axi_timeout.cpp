#include <cinttypes>
#include <algorithm>
#include <cstdio>
#include <vector>

#include "alp_tb.h"

namespace alp {

namespace {
constexpr uint32_t kIrqBlockError = 0x8;

constexpr unsigned kToAxi = 0;
constexpr unsigned kFromAxi = ALP_BLK_AXI_TO_BANK;
constexpr uint32_t kBlockBytes = 1024;
constexpr unsigned kBursts = 4;
constexpr unsigned kBurstBytes = 256;

// a command without a handshake fails between 2 and 3 tick periods plus 64 cycles after its
// start or its last handshake; the slack covers the BLK_DONE polls
constexpr uint32_t kTickPeriod = 128;
constexpr uint64_t kTimeoutEarliest = 2 * kTickPeriod;
constexpr uint64_t kTimeoutLatest = 3 * kTickPeriod + 64;
constexpr uint64_t kPollSlack = 200;
constexpr uint64_t kTimeoutLimit = kTimeoutLatest + kPollSlack;
constexpr uint64_t kDrainLimit = 20000;
constexpr uint64_t kLateGap = 100;

enum class Channel { kAw, kW, kB, kAr, kR };

const char *channel_name(Channel c) {
  static const char *names[] = {"AWREADY", "WREADY", "BVALID", "ARREADY", "RVALID"};
  return names[(int)c];
}

// handshakes on the master port, and the hold of one channel after a set count
struct Bus {
  Tb &tb;
  explicit Bus(Tb &t) : tb(t) {}
  uint64_t aw = 0, w = 0, b = 0, ar = 0, r = 0;
  uint64_t last_progress = 0;
  uint64_t watch_from = UINT64_MAX;
  uint64_t beats_since_watch = 0;
  bool armed = false;
  Channel channel = Channel::kAw;
  uint64_t hold_at = 0;

  uint64_t count(Channel c) const {
    switch (c) {
      case Channel::kAw: return aw;
      case Channel::kW: return w;
      case Channel::kB: return b;
      case Channel::kAr: return ar;
      default: return r;
    }
  }

  void hold(Channel c, bool on) {
    switch (c) {
      case Channel::kAw: tb.axi.hold_aw = on; break;
      case Channel::kW: tb.axi.hold_w = on; break;
      case Channel::kB: tb.axi.hold_b = on; break;
      case Channel::kAr: tb.axi.hold_ar = on; break;
      default: tb.axi.hold_r = on; break;
    }
  }

  void arm(Channel c, unsigned after) {
    channel = c;
    hold_at = count(c) + after;
    armed = true;
  }

  void sample() {
    Valp_cluster *d = tb.dut;
    if (!tb.axi_rst_n) return;
    bool fire_aw = d->o_axi_awvalid && d->i_axi_awready;
    bool fire_w = d->o_axi_wvalid && d->i_axi_wready;
    bool fire_b = d->i_axi_bvalid && d->o_axi_bready;
    bool fire_ar = d->o_axi_arvalid && d->i_axi_arready;
    bool fire_r = d->i_axi_rvalid && d->o_axi_rready;

    // each burst position keeps its ID, and every burst is 16 beats of 16 bytes
    if (fire_aw) check_burst("AW", d->o_axi_awid, d->o_axi_awaddr, d->o_axi_awlen, d->o_axi_awsize);
    if (fire_ar) check_burst("AR", d->o_axi_arid, d->o_axi_araddr, d->o_axi_arlen, d->o_axi_arsize);
    // only the beat that was offered at the timeout may still carry data
    if (fire_w && tb.cycle >= watch_from) {
      if (d->o_axi_wstrb && beats_since_watch)
        tb.error("axi timeout: write beat with WSTRB %#x after the command had completed", d->o_axi_wstrb);
      beats_since_watch++;
    }
    aw += fire_aw;
    w += fire_w;
    b += fire_b;
    ar += fire_ar;
    r += fire_r;
    if (fire_aw || fire_w || fire_b || fire_ar || fire_r) last_progress = tb.cycle;
    if (armed && count(channel) >= hold_at) {
      hold(channel, true);
      armed = false;
    }
  }

  void check_burst(const char *ch, unsigned id, uint64_t addr, unsigned len, unsigned size) {
    unsigned position = (unsigned)((addr / kBurstBytes) % kBursts);
    if (id != position) tb.error("axi timeout: %s burst at %#" PRIx64 " has ID %u, expected %u", ch, addr, id, position);
    if (len != 15 || size != 4) tb.error("axi timeout: %s burst with length %u and size %u", ch, len + 1, size);
  }
};

struct Engine {
  Tb &tb;
  explicit Engine(Tb &t) : tb(t) {}

  int issue(unsigned kind, uint32_t local, uint64_t far) {
    uint32_t tag = ALP_BLK_STATUS_TAG(tb.reg_read(REG_BLK_STATUS));
    tb.reg_write(REG_BLK_CMD_LO, (uint32_t)far);
    if (tb.reg_write(REG_BLK_CMD_HI, block_command_hi(kind, local, far)) != kRespOkay) {
      tb.error("axi timeout: command refused");
      return -1;
    }
    return (int)tag;
  }

  bool done(int tag) { return tag >= 0 && ((tb.reg_read(REG_BLK_DONE) >> tag) & 1); }
  bool failed(int tag) { return tag >= 0 && ((tb.reg_read(REG_BLK_ERROR) >> tag) & 1); }

  // polls BLK_DONE and returns the cycle that saw the completion, 0 when none came in time
  uint64_t wait(int tag, uint64_t limit, const char *what) {
    uint64_t start = tb.cycle;
    while (tag >= 0 && tb.cycle - start < limit && !tb.watchdog_fired) {
      if (done(tag)) return tb.cycle;
      for (int i = 0; i < 4; i++) tb.step();
    }
    tb.error("%s: command %d did not complete within %" PRIu64 " cycles", what, tag, limit);
    return 0;
  }

  bool idle() { return !(tb.reg_read(REG_BLK_STATUS) & ALP_BLK_STATUS_BUSY); }
};

void fill_axi(Tb &tb, uint64_t addr, uint32_t bytes) {
  for (uint32_t i = 0; i < bytes; i++) tb.axi.poke(addr + i, (uint8_t)tb.rng());
}

std::vector<uint8_t> axi_bytes(Tb &tb, uint64_t addr, uint32_t bytes) {
  std::vector<uint8_t> out;
  for (uint32_t i = 0; i < bytes; i++) out.push_back(tb.axi.peek(addr + i));
  return out;
}

std::vector<uint8_t> bank_bytes(Tb &tb, uint32_t local) {
  std::vector<LiteOpP> ops;
  for (uint32_t i = 0; i < kBlockBytes; i += 4) ops.push_back(tb.lite.read(kWindowBit | (local + i)));
  tb.run_until([&] { return tb.lite.idle(); }, 40 * ops.size() + 2000, "a block of window reads");
  std::vector<uint8_t> out;
  for (auto &op : ops)
    for (int b = 0; b < 4; b++) out.push_back(op->resp == kRespOkay ? (uint8_t)(op->rdata >> (8 * b)) : 0xEE);
  return out;
}

bool same(Tb &tb, const std::vector<uint8_t> &got, const std::vector<uint8_t> &want, const char *what) {
  for (size_t i = 0; i < got.size(); i++)
    if (got[i] != want[i]) {
      tb.error("%s: byte %zu reads %#x, expected %#x", what, i, got[i], want[i]);
      return false;
    }
  return true;
}

// each 16-byte beat (or 32-byte row) holds its old contents or the command's data
bool old_or_new(Tb &tb, const std::vector<uint8_t> &got, const std::vector<uint8_t> &old_data,
                const std::vector<uint8_t> &new_data, unsigned unit, const char *what) {
  for (size_t at = 0; at < got.size(); at += unit) {
    bool is_old = std::equal(got.begin() + at, got.begin() + at + unit, old_data.begin() + at);
    bool is_new = std::equal(got.begin() + at, got.begin() + at + unit, new_data.begin() + at);
    if (!is_old && !is_new) {
      tb.error("%s: bytes %zu to %zu hold neither the old contents nor the command's data", what, at, at + unit - 1);
      return false;
    }
  }
  return true;
}

// the registers a late answer must leave alone
struct Status {
  uint32_t done, error, err_axi, irq;
  bool operator!=(const Status &o) const {
    return done != o.done || error != o.error || err_axi != o.err_axi || irq != o.irq;
  }
};

Status status(Tb &tb) {
  return {tb.reg_read(REG_BLK_DONE), tb.reg_read(REG_BLK_ERROR), tb.reg_read(REG_ERR_AXI), tb.reg_read(REG_IRQ_STATUS)};
}

bool drain(Tb &tb, Engine &e, const char *what) {
  bool ok = tb.run_until([&] { return tb.axi.idle(); }, kDrainLimit, what);
  for (int i = 0; i < 64; i++) tb.step();
  if (!e.idle()) {
    tb.error("%s: BLK_STATUS still busy with the bus idle", what);
    ok = false;
  }
  if (tb.axi.open_write_bursts()) {
    tb.error("%s: %u write bursts left without their last beat", what, tb.axi.open_write_bursts());
    ok = false;
  }
  return ok && tb.axi.idle();
}

struct Case {
  const char *name;
  Channel channel;
  unsigned after;
  bool newer_while_late;
};

const Case kCases[] = {
    {"AWREADY withheld after the first address", Channel::kAw, 1, false},
    {"WREADY withheld inside the first burst", Channel::kW, 5, false},
    {"BVALID withheld after the first response", Channel::kB, 1, true},
    {"ARREADY withheld after the first address", Channel::kAr, 1, false},
    {"RVALID withheld inside a read burst", Channel::kR, 5, true},
};

constexpr uint32_t kLocalOld = 0x30000;
constexpr uint32_t kLocalNew = 0x30400;

// One command stalls on one channel and must fail in time. The late answers then change
// nothing, and the next command to the same place keeps its own data.
void run_case(Tb &tb, Engine &e, Bus &bus, const Case &c, unsigned index) {
  bool write = c.channel == Channel::kAw || c.channel == Channel::kW || c.channel == Channel::kB;
  uint64_t far_old = 0x1000000ull * (index + 1);
  uint64_t far_new = far_old + 0x10000;
  tb.note("axi timeout: %s", c.name);

  // the fabric performs a write only when it answers, so a late response is a late write
  tb.axi.write_at_response = c.channel == Channel::kB;
  fill_axi(tb, far_old, kBlockBytes);
  fill_axi(tb, far_new, kBlockBytes);
  if (write) {
    int load = e.issue(kFromAxi, kLocalNew, far_new);
    if (e.wait(load, 4000, "the newer command's source") && e.failed(load)) tb.error("%s: source load failed", c.name);
  }
  std::vector<uint8_t> bank_before = bank_bytes(tb, kLocalOld);
  std::vector<uint8_t> axi_before = axi_bytes(tb, far_old, kBlockBytes);
  tb.reg_write(REG_IRQ_STATUS, 0xF);
  Status before = status(tb);

  bus.arm(c.channel, c.after);
  int tag = e.issue(write ? kToAxi : kFromAxi, kLocalOld, far_old);
  uint64_t seen = e.wait(tag, kTimeoutLimit + 4000, c.name);
  if (!seen) {
    bus.hold(c.channel, false);
    drain(tb, e, c.name);
    return;
  }
  bus.watch_from = seen;
  bus.beats_since_watch = 0;
  uint64_t stall = seen - bus.last_progress;
  printf("axi timeout: %s: failed %" PRIu64 " cycles after the last handshake (from %" PRIu64 " to %" PRIu64
         ", and up to %" PRIu64 " more for the polls)\n",
         c.name, stall, kTimeoutEarliest, kTimeoutLatest, kPollSlack);
  if (stall > kTimeoutLimit) tb.error("%s: completion %" PRIu64 " cycles after the last handshake", c.name, stall);
  if (stall < kTimeoutEarliest)
    tb.error("%s: completion only %" PRIu64 " cycles after the last handshake", c.name, stall);
  if (!e.failed(tag)) tb.error("%s: the command completed without an error", c.name);
  Status after = status(tb);
  if (after.err_axi != before.err_axi + 1)
    tb.error("%s: ERR_AXI went from %u to %u, expected one count", c.name, before.err_axi, after.err_axi);
  if (!(after.irq & kIrqBlockError)) tb.error("%s: IRQ_STATUS %#x lacks the block error bit", c.name, after.irq);
  std::vector<uint8_t> bank_failed = bank_bytes(tb, kLocalOld);
  if (!write) old_or_new(tb, bank_failed, bank_before, axi_before, 32, "bank rows of the failed read");

  if (!c.newer_while_late) {
    bus.hold(c.channel, false);
    if (!drain(tb, e, c.name)) return;
    if (status(tb) != after) tb.error("%s: the late answers changed the block status or a counter", c.name);
    same(tb, bank_bytes(tb, kLocalOld), write ? bank_before : bank_failed, "bank after the late answers");
    if (write)
      old_or_new(tb, axi_bytes(tb, far_old, kBlockBytes), axi_before, bank_before, 16, "AXI4 after the late answers");
  }

  // the newer command to the same place, with the old answers still owed when newer_while_late
  uint32_t source = write ? kLocalNew : kLocalOld;
  uint64_t far = write ? far_old : far_new;
  bus.watch_from = UINT64_MAX;
  int newer = e.issue(write ? kToAxi : kFromAxi, source, far);
  if (c.newer_while_late) {
    for (uint64_t i = 0; i < kLateGap; i++) tb.step();
    bus.hold(c.channel, false);
  }
  if (!e.wait(newer, kTimeoutLimit + 4000, "the newer command")) return;
  if (e.failed(newer)) tb.error("%s: the newer command failed", c.name);
  if (!drain(tb, e, c.name)) return;
  Status last = status(tb);
  if (((last.error >> tag) & 1) == 0 || last.err_axi != after.err_axi)
    tb.error("%s: late answers changed the old command's status (BLK_ERROR %#x, ERR_AXI %u)", c.name, last.error,
             last.err_axi);
  if (write) {
    same(tb, axi_bytes(tb, far_old, kBlockBytes), bank_bytes(tb, kLocalNew), "AXI4 after the newer write");
    same(tb, bank_bytes(tb, kLocalOld), bank_before, "source block of the failed write");
  } else {
    same(tb, bank_bytes(tb, kLocalOld), axi_bytes(tb, far_new, kBlockBytes), "bank after the newer read");
  }
  tb.axi.write_at_response = false;
}

// a fabric that stops answering: every new command must still end, with an error
void dead_fabric(Tb &tb, Engine &e, Bus &bus) {
  const unsigned commands = 8;
  uint32_t err_axi = tb.reg_read(REG_ERR_AXI);
  bus.hold(Channel::kAw, true);
  bus.hold(Channel::kW, true);
  bus.hold(Channel::kB, true);
  bus.hold(Channel::kAr, true);
  bus.hold(Channel::kR, true);
  unsigned at_once = 0;
  for (unsigned i = 0; i < commands; i++) {
    unsigned kind = i % 2 ? kFromAxi : kToAxi;
    uint64_t start = tb.cycle;
    int tag = e.issue(kind, kLocalOld, 0x7000000ull + i * kBlockBytes);
    uint64_t seen = e.wait(tag, kTimeoutLimit + kTickPeriod, "a command to a dead fabric");
    if (!seen) return;
    if (!e.failed(tag)) tb.error("dead fabric: command %u completed without an error", i);
    if (seen - start < kTickPeriod) at_once++;
  }
  if (e.idle()) tb.error("dead fabric: BLK_STATUS[8] clear with answers still owed");
  uint32_t counted = tb.reg_read(REG_ERR_AXI) - err_axi;
  printf("axi timeout: dead fabric: %u commands failed, %u of them at once, ERR_AXI counted %u\n", commands, at_once,
         counted);
  if (counted != commands) tb.error("dead fabric: ERR_AXI counted %u for %u failed commands", counted, commands);

  // the fabric comes back: what is owed drains, and moves work again
  bus.hold(Channel::kAw, false);
  bus.hold(Channel::kW, false);
  bus.hold(Channel::kB, false);
  bus.hold(Channel::kAr, false);
  bus.hold(Channel::kR, false);
  bus.watch_from = tb.cycle;
  bus.beats_since_watch = 0;
  if (!drain(tb, e, "the dead fabric's return")) return;
  bus.watch_from = UINT64_MAX;
  fill_axi(tb, 0x7100000ull, kBlockBytes);
  int tag = e.issue(kFromAxi, kLocalNew, 0x7100000ull);
  if (e.wait(tag, 4000, "a move after the fabric returned") && e.failed(tag)) tb.error("move after the return failed");
  same(tb, bank_bytes(tb, kLocalNew), axi_bytes(tb, 0x7100000ull, kBlockBytes), "bank after the fabric returned");
}

int axi_timeout(Tb &tb) {
  reset_all(tb);
  if (tb.reg_read(REG_ID) != kClusterMagic) {
    tb.error("ID does not read back");
    return 1;
  }
  if (!wait_memory(tb)) return 1;
  tb.reg_write(REG_TICK_PERIOD, kTickPeriod);
  Engine e(tb);
  Bus bus(tb);
  tb.samplers.push_back([&] { bus.sample(); });
  tb.axi.ready_percent = 90;
  tb.axi.response_delay_max = 8;

  // known contents in both local blocks
  fill_axi(tb, 0x100000, 2 * kBlockBytes);
  int first = e.issue(kFromAxi, kLocalOld, 0x100000);
  int second = e.issue(kFromAxi, kLocalNew, 0x100000 + kBlockBytes);
  e.wait(first, 4000, "setup");
  e.wait(second, 4000, "setup");
  if (e.failed(first) || e.failed(second)) tb.error("setup moves failed");

  for (unsigned i = 0; i < sizeof kCases / sizeof kCases[0] && !tb.watchdog_fired; i++) run_case(tb, e, bus, kCases[i], i);
  if (!tb.watchdog_fired) dead_fabric(tb, e, bus);
  printf("axi timeout: %" PRIu64 " addresses, %" PRIu64 " write beats, %" PRIu64 " responses, %" PRIu64
         " read beats on the bus\n",
         bus.aw + bus.ar, bus.w, bus.b, bus.r);
  tb.samplers.clear();
  return tb.errors ? 1 : 0;
}

ScenarioRegistration reg_timeout("axi_timeout", axi_timeout);

}  // namespace

}  // namespace alp
