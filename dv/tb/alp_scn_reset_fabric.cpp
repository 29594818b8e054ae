#include <cinttypes>
#include <cstdio>
#include <vector>

#include "alp_tb.h"

namespace alp {

namespace {

constexpr uint32_t kRegTickPeriod = 0x048;
constexpr uint32_t kRegErrAxi = 0x090;
constexpr uint32_t kRegBlkCmdLo = 0x0A0;
constexpr uint32_t kRegBlkCmdHi = 0x0A4;
constexpr uint32_t kRegBlkStatus = 0x0A8;
constexpr uint32_t kRegBlkDone = 0x0AC;
constexpr uint32_t kRegBlkError = 0x0B0;
constexpr unsigned kToAxi = 0;
constexpr unsigned kFromAxi = 1;
constexpr uint32_t kBlockBytes = 1024;
constexpr uint32_t kTickPeriod = 128;
constexpr uint64_t kDoneLimit = 20000;
constexpr unsigned kFabricResetCycles = 8;

// local blocks inside the reduced build's 32 KB, clear of each other
constexpr uint32_t kLocalSource = 0x2000;
constexpr uint32_t kLocalTarget = 0x2400;
constexpr uint32_t kLocalSpare = 0x2800;
constexpr uint32_t kWindowA = 0x3000;
constexpr uint32_t kWindowB = 0x3040;
constexpr uint32_t kWindowC = 0x3080;

struct Blocks {
  Tb &tb;

  int issue(unsigned kind, uint32_t local, uint64_t far) {
    uint64_t bits = (uint64_t)kind << 62 | (uint64_t)(local >> 10) << 48 | (far & 0xFFFFFFFFFFFFull);
    uint32_t tag = tb.reg_read(kRegBlkStatus) & 0xF;
    tb.reg_write(kRegBlkCmdLo, (uint32_t)bits);
    uint32_t resp = tb.reg_write(kRegBlkCmdHi, (uint32_t)(bits >> 32));
    if (resp != kRespOkay) {
      tb.error("fabric reset: block command refused (%u)", resp);
      return -1;
    }
    return (int)tag;
  }

  bool wait(int tag, const char *what) {
    uint64_t start = tb.cycle;
    while (tag >= 0 && tb.cycle - start < kDoneLimit && !tb.watchdog_fired) {
      if ((tb.reg_read(kRegBlkDone) >> tag) & 1) return true;
      for (int i = 0; i < 8; i++) tb.step();
    }
    tb.error("fabric reset: %s: command %d never completed", what, tag);
    return false;
  }

  bool failed(int tag) { return (tb.reg_read(kRegBlkError) >> tag) & 1; }

  // a move that must succeed
  bool run(unsigned kind, uint32_t local, uint64_t far, const char *what) {
    int tag = issue(kind, local, far);
    if (!wait(tag, what)) return false;
    if (failed(tag)) {
      tb.error("fabric reset: %s failed", what);
      return false;
    }
    return true;
  }

  bool idle() { return !((tb.reg_read(kRegBlkStatus) >> 8) & 1); }

  bool settle(const char *what) {
    bool ok = tb.run_until([&] { return tb.axi.idle(); }, kDoneLimit, what);
    for (int i = 0; i < 64; i++) tb.step();
    uint64_t start = tb.cycle;
    while (!idle() && tb.cycle - start < kDoneLimit && !tb.watchdog_fired)
      for (int i = 0; i < 16; i++) tb.step();
    if (!idle()) {
      tb.error("fabric reset: %s: BLK_STATUS stays busy", what);
      ok = false;
    }
    return ok && tb.axi.idle();
  }
};

void fill_axi(Tb &tb, uint64_t addr) {
  for (uint32_t i = 0; i < kBlockBytes; i++) tb.axi.poke(addr + i, (uint8_t)tb.rng());
}

std::vector<uint32_t> window_block(Tb &tb, uint32_t local) {
  std::vector<LiteOpP> ops;
  for (uint32_t i = 0; i < kBlockBytes; i += 4) ops.push_back(tb.lite.read(kWindowBit | (local + i)));
  tb.run_until([&] { return tb.lite.idle(); }, 40 * ops.size() + 2000, "a block of window reads");
  std::vector<uint32_t> words;
  for (auto &op : ops) words.push_back(op->resp == kRespOkay ? op->rdata : 0xDEADDEAD);
  return words;
}

uint32_t axi_word(Tb &tb, uint64_t addr) {
  uint32_t v = 0;
  for (int b = 0; b < 4; b++) v |= (uint32_t)tb.axi.peek(addr + b) << (8 * b);
  return v;
}

bool same_as_axi(Tb &tb, uint32_t local, uint64_t far, const char *what) {
  std::vector<uint32_t> words = window_block(tb, local);
  for (uint32_t i = 0; i < kBlockBytes / 4; i++)
    if (words[i] != axi_word(tb, far + 4 * i)) {
      tb.error("fabric reset: %s: local %#x reads %#x, AXI4 %#llx holds %#x", what, local + 4 * i, words[i],
               (unsigned long long)(far + 4 * i), axi_word(tb, far + 4 * i));
      return false;
    }
  return true;
}

void fabric_reset(Tb &tb, unsigned cycles) {
  tb.axi_rst_n = false;
  for (unsigned i = 0; i < cycles; i++) tb.step();
  tb.axi_rst_n = true;
}

// Write beats that the fabric takes after its reset must all belong to addresses it took
// after the reset, so none is left over from a burst that the reset cut.
struct BeatCount {
  Tb &tb;
  uint64_t beats = 0, addressed = 0;
  void mark() {
    beats = tb.axi.write_beats;
    addressed = tb.axi.write_beats_addressed;
  }
  void check(const char *what) {
    uint64_t taken = tb.axi.write_beats - beats, asked = tb.axi.write_beats_addressed - addressed;
    if (taken != asked)
      tb.error("fabric reset: %s: the fabric took %" PRIu64 " write beats after its reset for addresses of %" PRIu64,
               what, taken, asked);
  }
};

// a fabric reset after some beats of a block move: the move fails, nothing of its bursts reaches
// the fabric after the reset, and the next moves work
void cut_burst(Tb &tb, Blocks &b, bool read, uint64_t far, unsigned round) {
  char what[80];
  snprintf(what, sizeof what, "fabric reset in a %s burst, round %u", read ? "read" : "write", round);
  fill_axi(tb, far);
  tb.axi.ready_percent = 40;
  unsigned beats = 0;
  tb.committers.push_back([&] {
    if (read && tb.dut->i_axi_rvalid && tb.dut->o_axi_rready) beats++;
    if (!read && tb.dut->o_axi_wvalid && tb.dut->i_axi_wready) beats++;
  });
  uint32_t err_axi = tb.reg_read(kRegErrAxi);
  int tag = b.issue(read ? kFromAxi : kToAxi, read ? kLocalTarget : kLocalSource, far);
  unsigned cut = 3 + tb.rnd(40);
  tb.run_until([&] { return beats >= cut; }, kDoneLimit, "beats of the move");
  tb.committers.pop_back();
  tb.note("%s after %u beats", what, beats);
  fabric_reset(tb, kFabricResetCycles);
  BeatCount count{tb};
  count.mark();
  tb.axi.ready_percent = 70;
  if (!b.wait(tag, what)) return;
  if (!b.failed(tag)) tb.error("fabric reset: %s: the cut move completed without an error", what);
  if (tb.reg_read(kRegErrAxi) <= err_axi) tb.error("fabric reset: %s: ERR_AXI counted nothing", what);
  if (!b.settle(what)) return;
  count.check(what);

  // later moves both ways, to the same IDs
  uint64_t far_next = far + 0x10000;
  fill_axi(tb, far_next);
  count.mark();
  if (b.run(kFromAxi, kLocalSpare, far_next, "the move from AXI4 after the reset"))
    same_as_axi(tb, kLocalSpare, far_next, "the move from AXI4 after the reset");
  if (b.run(kToAxi, kLocalSpare, far_next + 0x8000, "the move to AXI4 after the reset"))
    same_as_axi(tb, kLocalSpare, far_next + 0x8000, "the move to AXI4 after the reset");
  b.settle(what);
  count.check(what);
}

// A read is accepted, and the fabric resets a few cycles later. The next read, presented in the
// first cycle after the reset, must return its own word. A slow window read is one that waits
// for the memory sweep after a cluster reset.
void cut_read(Tb &tb, unsigned delay, bool first_window, bool second_window, bool slow) {
  const uint32_t first = first_window ? kWindowBit | kWindowA : REG_MAILBOX + 4 * 1;
  const uint32_t second = second_window ? kWindowBit | kWindowB : REG_MAILBOX + 4 * 2;
  const uint32_t second_value = second_window ? 0xB0B0B000u | delay : 0x22220000u | delay;
  if (slow) {
    tb.rst_n = false;
    for (unsigned i = 0; i < 4; i++) tb.step();
    tb.rst_n = true;
    for (unsigned i = 0; i < tb.reset_latency + 4; i++) tb.step();
  }
  if (second_window)
    tb.window_write(kWindowB, second_value);
  else
    tb.reg_write(REG_MAILBOX + 4 * 2, second_value);

  LiteOpP op = tb.lite.read(first);
  if (!tb.run_until([&] { return op->accepted || op->done; }, 4000, "the read to be accepted")) return;
  for (unsigned i = 0; i < delay && !op->done; i++) tb.step();
  bool answered = op->done;
  unsigned saved = tb.lite.valid_delay_max;
  tb.lite.valid_delay_max = 0;
  tb.axi_rst_n = false;
  for (unsigned i = 0; i < 2; i++) tb.step();
  tb.axi_rst_n = true;
  LiteOpP next = tb.lite.read(second);
  tb.step();
  tb.lite.valid_delay_max = saved;
  if (!tb.run_until([&] { return next->done; }, 4000, "the read after the fabric reset")) return;
  if (next->resp != kRespOkay || next->rdata != second_value)
    tb.error("fabric reset %u cycles after a %s%s read was accepted%s: the next %s read gave %#x resp %u, "
             "expected %#x",
             delay, slow ? "slow " : "", first_window ? "window" : "register", answered ? " and answered" : "",
             second_window ? "window" : "register", next->rdata, next->resp, second_value);
  if (slow && !wait_memory(tb)) return;
}

// A window write and a window read are both open when the fabric resets. A register read
// presented in the first cycle after it must return its own word. The write may or may not be
// done, because the fabric reset can cut it before the stage passes it on.
void cut_both(Tb &tb, unsigned delay) {
  const uint32_t value = 0xC0DE0000u | delay;
  const uint32_t mailbox = 0x33330000u | delay;
  const uint32_t old_value = tb.window_read(kWindowC);
  tb.reg_write(REG_MAILBOX + 4 * 3, mailbox);
  tb.lite.mixed = true;
  LiteOpP write = tb.lite.write(kWindowBit | kWindowC, value);
  LiteOpP read = tb.lite.read(kWindowBit | kWindowA);
  if (!tb.run_until([&] { return (write->accepted || write->done) && (read->accepted || read->done); }, 4000,
                    "a window write and read to be accepted"))
    return;
  for (unsigned i = 0; i < delay; i++) tb.step();
  bool answered = write->done && read->done;
  unsigned saved = tb.lite.valid_delay_max;
  tb.lite.valid_delay_max = 0;
  tb.axi_rst_n = false;
  for (unsigned i = 0; i < 3; i++) tb.step();
  tb.axi_rst_n = true;
  LiteOpP next = tb.lite.read(REG_MAILBOX + 4 * 3);
  tb.step();
  tb.lite.valid_delay_max = saved;
  tb.lite.mixed = false;
  if (!tb.run_until([&] { return next->done; }, 4000, "the read after the fabric reset")) return;
  if (next->resp != kRespOkay || next->rdata != mailbox)
    tb.error("fabric reset %u cycles after a window write and read were accepted%s: the next read gave %#x resp %u, "
             "expected %#x",
             delay, answered ? " and answered" : "", next->rdata, next->resp, mailbox);
  uint32_t resp;
  uint32_t word = tb.window_read(kWindowC, &resp);
  if ((word != value && word != old_value) || resp != kRespOkay)
    tb.error("fabric reset %u cycles after a window write was accepted: the word reads %#x resp %u, expected %#x "
             "or the old %#x",
             delay, word, resp, value, old_value);
}

// A write burst times out with its responses owed on IDs 1 to 3 and the fabric, which holds
// them, resets. A new command's responses on those IDs are its own.
void owed_answers(Tb &tb, Blocks &b, bool read, uint64_t far) {
  const char *what = read ? "fabric reset with read beats owed" : "fabric reset with write responses owed";
  fill_axi(tb, far);
  fill_axi(tb, far + 0x10000);
  tb.axi.ready_percent = 90;
  uint64_t seen = 0;
  unsigned hold_after = read ? 5 : 1;
  tb.committers.push_back([&] {
    if (read ? (tb.dut->i_axi_rvalid && tb.dut->o_axi_rready) : (tb.dut->i_axi_bvalid && tb.dut->o_axi_bready))
      seen++;
    if (seen >= hold_after) (read ? tb.axi.hold_r : tb.axi.hold_b) = true;
  });
  uint32_t err_axi = tb.reg_read(kRegErrAxi);
  int tag = b.issue(read ? kFromAxi : kToAxi, read ? kLocalTarget : kLocalSource, far);
  if (!b.wait(tag, what)) return;
  tb.committers.pop_back();
  if (!b.failed(tag)) tb.error("fabric reset: %s: the stalled move completed without an error", what);
  uint32_t err_after = tb.reg_read(kRegErrAxi);
  if (err_after != err_axi + 1)
    tb.error("fabric reset: %s: ERR_AXI went from %u to %u at the timeout, expected one count", what, err_axi,
             err_after);
  if (b.idle()) tb.error("fabric reset: %s: BLK_STATUS[8] clear with answers owed", what);

  // the fabric loses what it owed
  fabric_reset(tb, kFabricResetCycles);
  tb.axi.hold_b = tb.axi.hold_r = false;
  BeatCount count{tb};
  count.mark();
  if (!b.settle(what)) return;

  // three commands on the same IDs
  if (read) {
    if (b.run(kFromAxi, kLocalTarget, far + 0x10000, "the first read after the reset"))
      same_as_axi(tb, kLocalTarget, far + 0x10000, "the first read after the reset");
    if (b.run(kToAxi, kLocalTarget, far + 0x20000, "a write after the reset"))
      same_as_axi(tb, kLocalTarget, far + 0x20000, "a write after the reset");
    if (b.run(kFromAxi, kLocalSpare, far, "a second read after the reset"))
      same_as_axi(tb, kLocalSpare, far, "a second read after the reset");
  } else {
    if (b.run(kToAxi, kLocalSource, far + 0x10000, "the first write after the reset"))
      same_as_axi(tb, kLocalSource, far + 0x10000, "the first write after the reset");
    if (b.run(kToAxi, kLocalSource, far + 0x20000, "a second write after the reset"))
      same_as_axi(tb, kLocalSource, far + 0x20000, "a second write after the reset");
    if (b.run(kFromAxi, kLocalSpare, far + 0x10000, "a read after the reset"))
      same_as_axi(tb, kLocalSpare, far + 0x10000, "a read after the reset");
  }
  b.settle(what);
  count.check(what);
  uint32_t err_end = tb.reg_read(kRegErrAxi);
  if (err_end != err_after)
    tb.error("fabric reset: %s: ERR_AXI went from %u to %u after the reset, expected no count", what, err_after,
             err_end);
}

int reset_fabric_block(Tb &tb) {
  reset_all(tb);
  if (tb.reg_read(REG_ID) != kClusterMagic) {
    tb.error("fabric reset: ID does not read back");
    return 1;
  }
  if (!wait_memory(tb)) return 1;
  tb.reg_write(kRegTickPeriod, kTickPeriod);
  Blocks b{tb};
  const uint64_t source_far = 0x40000000ull;
  fill_axi(tb, source_far);
  if (!b.run(kFromAxi, kLocalSource, source_far, "the source block")) return 1;
  tb.window_write(kWindowA, 0xAAAA5555);
  tb.reg_write(REG_MAILBOX + 4 * 1, 0x11110000);

  for (unsigned round = 0; round < 2 && !tb.watchdog_fired; round++) {
    cut_burst(tb, b, false, 0x50000000ull + round * 0x100000, round);
    cut_burst(tb, b, true, 0x58000000ull + round * 0x100000, round);
  }
  unsigned reads = 0;
  for (unsigned delay = 0; delay < 12 && !tb.watchdog_fired; delay++)
    for (unsigned pair = 0; pair < 4; pair++, reads++) cut_read(tb, delay, pair & 1, pair & 2, false);
  for (unsigned delay = 0; delay < 8 && !tb.watchdog_fired; delay++, reads += 2) cut_both(tb, delay);
  for (unsigned delay : {0u, 4u, 16u, 64u, 200u})
    if (!tb.watchdog_fired) {
      cut_read(tb, delay, true, false, true);
      reads++;
    }
  tb.window_write(kWindowA, 0xAAAA5555);
  tb.reg_write(REG_MAILBOX + 4 * 1, 0x11110000);
  tb.reg_write(kRegTickPeriod, kTickPeriod);
  fill_axi(tb, source_far);
  if (!b.run(kFromAxi, kLocalSource, source_far, "the source block again")) return 1;
  owed_answers(tb, b, false, 0x60000000ull);
  owed_answers(tb, b, true, 0x68000000ull);

  printf("fabric reset: 4 moves cut in mid-burst, %u reads cut, write responses and read beats owed across a reset, "
         "%" PRIu64 " bursts written and %" PRIu64 " read\n",
         reads, tb.axi.bursts_written, tb.axi.bursts_read);
  return tb.errors ? 1 : 0;
}

ScenarioRegistration reg_reset_fabric_block("reset_fabric_block", reset_fabric_block);

}  // namespace

}  // namespace alp
