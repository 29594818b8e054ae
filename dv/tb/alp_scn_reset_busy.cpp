#include <cinttypes>
#include <cstdio>
#include <vector>

#include "alp_mesh_world.h"

namespace alp {

namespace {
constexpr unsigned kKindToAxi = ALP_BLK_BANK_TO_AXI;
constexpr unsigned kKindFromAxi = ALP_BLK_AXI_TO_BANK;
constexpr uint32_t kBlockBytes = 1024;
constexpr unsigned kMoves = 4;
constexpr uint64_t kFarBase = 0x200000;
constexpr unsigned kResetCycles = 16;
constexpr uint64_t kBusyLimit = 20000;
constexpr uint64_t kIdleLimit = 40000;
constexpr uint64_t kRunLimit = 300000;
constexpr uint8_t kPreset = 0x55;

struct ResetBusy {
  Tb &tb;
  MeshWorld &w;

  uint32_t area() const { return (uint32_t)(w.mem_size / 4); }

  bool issue(unsigned kind, uint32_t local, uint64_t far) {
    tb.reg_write(REG_BLK_CMD_LO, (uint32_t)far);
    uint32_t hi = block_command_hi(kind, local, far);
    uint32_t resp = tb.reg_write(REG_BLK_CMD_HI, hi);
    if (resp != kRespOkay) tb.error("reset busy: block command %#x refused (%u)", hi, resp);
    return resp == kRespOkay;
  }

  bool wait_idle(const char *what) {
    uint64_t start = tb.cycle;
    uint32_t status = 0;
    while (((status = tb.reg_read(REG_BLK_STATUS)) & 0x1F0) != 0) {
      if (tb.cycle - start > kIdleLimit || tb.watchdog_fired) {
        tb.error("reset busy: BLK_STATUS %#x %s, never idle", status, what);
        return false;
      }
      for (int i = 0; i < 16; i++) tb.step();
    }
    return true;
  }

  uint32_t axi_word(uint64_t addr) const {
    uint32_t v = 0;
    for (int i = 0; i < 4; i++) v |= (uint32_t)tb.axi.peek(addr + i) << (8 * i);
    return v;
  }

  void expect_reg(uint32_t reg, uint32_t value, const char *what) {
    uint32_t got = tb.reg_read(reg);
    if (got != value) tb.error("reset busy: %s reads %#x after the reset, expected %#x", what, got, value);
  }

  // a good pair of moves after the reset: AXI4 into the area and back out again
  void moves_after() {
    uint64_t in = kFarBase + 8 * kBlockBytes, out = kFarBase + 12 * kBlockBytes;
    for (uint32_t b = 0; b < kBlockBytes; b++) tb.axi.poke(in + b, (uint8_t)tb.rng());
    uint32_t tag = ALP_BLK_STATUS_TAG(tb.reg_read(REG_BLK_STATUS));
    if (!issue(kKindFromAxi, area(), in) || !issue(kKindToAxi, area(), out)) return;
    uint32_t both = 1u << tag | 1u << ((tag + 1) & 0xF);
    uint64_t start = tb.cycle;
    while ((tb.reg_read(REG_BLK_DONE) & both) != both) {
      if (tb.cycle - start > kIdleLimit || tb.watchdog_fired) {
        tb.error("reset busy: the moves after the reset never completed");
        return;
      }
      for (int i = 0; i < 16; i++) tb.step();
    }
    if (tb.reg_read(REG_BLK_ERROR) & both) tb.error("reset busy: a move after the reset ended with an error");
    unsigned wrong = 0;
    for (uint32_t i = 0; i < kBlockBytes / 4; i++) {
      uint32_t resp = 0;
      uint32_t v = tb.window_read(area() + 4 * i, &resp);
      if ((v != axi_word(in + 4 * i) || resp != kRespOkay || axi_word(out + 4 * i) != v) && wrong++ < 4)
        tb.error("reset busy: word %u after the moves: bank %#x resp %u, source %#x, copy %#x", i, v, resp,
                 axi_word(in + 4 * i), axi_word(out + 4 * i));
    }
    tb.note("reset busy: moves after the reset done, %u words wrong", wrong);
  }

  bool rerun(const std::vector<uint32_t> &words) {
    if (!load_image(tb, words)) return false;
    uint32_t threads = tb.cfg.threads() >= 32 ? 0xFFFFFFFFu : (1u << tb.cfg.threads()) - 1;
    tb.reg_write(REG_BOOT_PC, (uint32_t)kLocalBase);
    tb.reg_write(REG_BAR_PRESET, kPreset);
    tb.retire.set_participants(threads, kPreset);
    uint64_t start = tb.cycle;
    tb.reg_write(REG_RUN_START, threads);
    uint32_t passed = 0;
    while (passed != threads && tb.cycle - start < kRunLimit && !tb.watchdog_fired) {
      for (unsigned t = 0; t < 32; t++) {
        if (!((threads >> t) & 1) || ((passed >> t) & 1)) continue;
        uint32_t v = tb.reg_read(REG_MAILBOX + 4 * t);
        if (v == kMailboxPass) {
          passed |= 1u << t;
        } else if (v != 0) {
          tb.error("reset busy: thread %u reported %#x in the rerun", t, v);
          return false;
        }
      }
      for (int i = 0; i < 256; i++) tb.step();
    }
    if (passed != threads) tb.error("reset busy: threads passed %#x of %#x in the rerun", passed, threads);
    tb.note("reset busy: rerun passed %" PRIu64 " cycles after its start", tb.cycle - start);
    tb.reg_write(REG_RUN_STOP, threads);
    tb.run_until([&] { return (tb.reg_read(REG_STOPPED) & threads) == threads; }, 20000, "the threads to stop");
    tb.retire.finish();
    std::string checks = plusarg_str("checks", "");
    if (!checks.empty()) check_memory(tb, checks);
    return passed == threads;
  }
};

// A cluster reset while block moves and mesh traffic are in flight, then the same cluster
// must move blocks, carry mesh traffic and run a program as after power-up. The mesh links
// stay up, and every request sent to the cluster is answered once.
int scenario_reset_busy(Tb &tb) {
  MeshWorld &w = mesh_world(tb);
  ResetBusy r{tb, w};
  std::vector<uint32_t> words = read_words(plusarg_str("image", ""));
  if (words.empty()) {
    tb.error("no program image");
    return 1;
  }
  if (!boot(tb, w)) return 1;

  start_traffic(w, 400, 25);
  tb.axi.ready_percent = 25;
  tb.axi.response_delay_max = 80;
  for (unsigned k = 0; k < kMoves; k++) {
    uint64_t far = kFarBase + k * kBlockBytes;
    for (uint32_t b = 0; b < kBlockBytes; b++) tb.axi.poke(far + b, (uint8_t)tb.rng());
    if (!r.issue(k % 2 ? kKindToAxi : kKindFromAxi, r.area() + k * kBlockBytes, far)) return 1;
  }
  uint64_t start = tb.cycle;
  if (!tb.run_until([&] { return tb.cycle - start > 300 && w.open_requests() >= 6 && !tb.axi.idle(); }, kBusyLimit,
                    "mesh requests and AXI4 bursts in flight"))
    return 1;
  unsigned in_flight = w.open_requests();
  unsigned bursts = tb.axi.open_write_bursts();
  uint64_t falls = tb.neighbors.link_up_falls;
  tb.note("reset busy: cluster reset with %u mesh requests open and %u write bursts open", in_flight, bursts);
  tb.rst_n = false;
  for (unsigned i = 0; i < kResetCycles; i++) tb.step();
  tb.rst_n = true;
  tb.axi.ready_percent = 70;
  tb.axi.response_delay_max = 24;

  if (!wait_memory(tb)) return 1;
  r.expect_reg(REG_STOPPED, 0xFFFFFFFF, "STOPPED");
  r.expect_reg(REG_RUNNING, 0, "RUNNING");
  r.expect_reg(REG_BOOT_PC, (uint32_t)kLocalBase, "BOOT_PC");
  r.expect_reg(REG_TICK_PERIOD, 0x1000, "TICK_PERIOD");
  r.expect_reg(REG_BLK_DONE, 0, "BLK_DONE");
  r.expect_reg(REG_BLK_ERROR, 0, "BLK_ERROR");
  r.expect_reg(REG_ERR_AXI, 0, "ERR_AXI");
  r.expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS");
  if (!r.wait_idle("after the reset")) return 1;
  r.expect_reg(REG_BLK_STATUS, 0, "BLK_STATUS");

  // the sweep cleared the blocks, and no late AXI4 answer may land in them
  unsigned dirty = 0;
  for (uint32_t i = 0; i < kMoves * kBlockBytes / 4; i++) {
    uint32_t resp = 0;
    uint32_t v = tb.window_read(r.area() + 4 * i, &resp);
    if ((v != 0 || resp != kRespOkay) && dirty++ < 4)
      tb.error("reset busy: block word %#x reads %#x resp %u after the reset, expected 0", r.area() + 4 * i, v, resp);
  }
  for (int i = 0; i < 2000; i++) tb.step();
  for (uint32_t i = 0; i < kMoves * kBlockBytes / 4; i += 7) {
    uint32_t resp = 0;
    uint32_t v = tb.window_read(r.area() + 4 * i, &resp);
    if ((v != 0 || resp != kRespOkay) && dirty++ < 4)
      tb.error("reset busy: block word %#x reads %#x resp %u later on, expected 0", r.area() + 4 * i, v, resp);
  }

  if (!wait_quiet(tb, w, "the mesh traffic of before the reset")) {
    w.finish();
    return 1;
  }
  start_traffic(w, 100, 25);
  if (!wait_quiet(tb, w, "the mesh traffic after the reset")) return 1;
  if (tb.neighbors.link_up_falls != falls) tb.error("reset busy: a mesh link-up fell in the cluster reset");
  r.moves_after();
  w.finish();
  check_err_mesh(tb, w, "after the reset");

  if (!r.rerun(words)) return 1;
  printf("reset busy: %u mesh requests and %u write bursts open at the reset, blocks cleared, rerun passed\n",
         in_flight, bursts);
  return tb.errors ? 1 : 0;
}

ScenarioRegistration reset_busy_registration("reset_busy", scenario_reset_busy);

}  // namespace

}  // namespace alp
