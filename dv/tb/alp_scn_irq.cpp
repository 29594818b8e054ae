#include <cinttypes>
#include <cstdio>
#include <functional>

#include "alp_mesh_world.h"
#include "alp_scoreboard.h"

namespace alp {

namespace {

constexpr uint32_t kIrqUncorrected = 1u << 0;
constexpr uint32_t kIrqMeshDrop = 1u << 1;
constexpr uint32_t kIrqBlockDone = 1u << 2;
constexpr uint32_t kIrqBlockError = 1u << 3;

// o_irq is a register behind IRQ_STATUS and IRQ_ENABLE, and the write response leaves the
// control block a cycle or two after the write took effect
constexpr uint64_t kFollowCycles = 4;
constexpr uint64_t kQuietCycles = 40;
constexpr uint64_t kEventLimit = 6000;

constexpr uint32_t kBlockLocal = 0x20000;
constexpr uint64_t kBlockAxi = 0x40000;
constexpr uint32_t kBlockBytes = 1024;

// A double-bit error in the code word of a local offset, placed by flipping the macro bits
// that a window write of data bit 0 changes, and told to the scoreboard.
bool place_uncorrectable(Tb &tb, uint32_t offset) {
  tb.window_write(offset, 0x600DF00D);
  std::vector<uint64_t> before = backdoor::snapshot();
  tb.window_write(offset, 0x600DF00C);
  std::vector<uint64_t> after = backdoor::snapshot();
  tb.window_write(offset, 0x600DF00D);
  std::vector<backdoor::BitRef> bits = backdoor::changed(before, after);
  if (bits.size() != 4) {
    tb.error("irq: data bit 0 at %#x moved %zu macro bits, expected 4", offset, bits.size());
    return false;
  }
  backdoor::flip(bits[0]);
  backdoor::flip(bits[1]);
  scoreboard::inject_bank_poison(0, offset);
  return true;
}

struct IrqTest {
  Tb &tb;
  MeshWorld &world;
  uint64_t high_cycles = 0;
  unsigned events = 0;
  unsigned mesh_drops = 0;
  unsigned axi_errors = 0;
  unsigned uncorrected = 0;
  unsigned commands = 0;
  uint64_t worst_rise = 0;

  bool wait_irq(bool level, uint64_t limit, const char *what) {
    uint64_t start = tb.cycle;
    while (bool(tb.dut->o_irq) != level) {
      if (tb.cycle - start >= limit || tb.watchdog_fired) {
        tb.error("irq: o_irq did not %s within %" PRIu64 " cycles %s", level ? "rise" : "fall", limit, what);
        return false;
      }
      tb.step();
    }
    if (level) worst_rise = std::max(worst_rise, tb.cycle - start);
    return true;
  }

  bool stays_low(uint64_t cycles, const char *what) {
    uint64_t before = high_cycles;
    for (uint64_t i = 0; i < cycles; i++) tb.step();
    if (high_cycles != before) {
      tb.error("irq: o_irq high for %" PRIu64 " cycles %s", high_cycles - before, what);
      return false;
    }
    return true;
  }

  uint32_t status() { return tb.reg_read(REG_IRQ_STATUS); }

  // the window read that finds the error is the event
  bool uncorrectable(uint32_t offset) {
    uint32_t resp = 0;
    if (!place_uncorrectable(tb, offset)) return false;
    tb.window_read(offset, &resp);
    if (resp != kRespSlverr) tb.error("irq: window read of an uncorrectable word at %#x answered %u", offset, resp);
    uncorrected++;
    return true;
  }

  // a request from the south neighbor with a bad header parity, dropped and answered with an error
  bool mesh_drop() {
    Flit head = world.request(4, world.own, OP_LOAD, 0, 8, (uint64_t)kTagAll << 21 | 0x190000, 0);
    Outstanding o;
    o.expect = Expect::kError;
    o.op = OP_LOAD;
    o.check_value = false;
    world.expected_err_mesh++;
    mesh_drops++;
    uint32_t key =
        world.issue(4, kDirS, head, o, {}, [](Flit &f) { f.set(kHdrPar, 1, f.get(kHdrPar, 1) ^ 1); });
    return tb.run_until([&] { return !world.cluster(4).outstanding.count(key); }, kEventLimit,
                        "the error answer to a bad request");
  }

  // a move from the banks to the AXI4 memory, whose first burst may be answered SLVERR
  bool block_move(bool fail) {
    uint32_t tag = ALP_BLK_STATUS_TAG(tb.reg_read(REG_BLK_STATUS));
    uint64_t far = kBlockAxi + (uint64_t)commands * kBlockBytes;
    uint32_t local = kBlockLocal + commands * kBlockBytes;
    commands++;
    if (fail) {
      tb.axi.forced_resp[far] = kRespSlverr;
      axi_errors++;
    }
    tb.reg_write(REG_BLK_CMD_LO, (uint32_t)far);
    uint32_t resp = tb.reg_write(REG_BLK_CMD_HI, block_command_hi(ALP_BLK_BANK_TO_AXI, local, far));
    if (resp != kRespOkay) {
      tb.error("irq: block command refused (%u)", resp);
      return false;
    }
    uint64_t start = tb.cycle;
    while (!((tb.reg_read(REG_BLK_DONE) >> tag) & 1)) {
      if (tb.cycle - start > kEventLimit || tb.watchdog_fired) {
        tb.error("irq: block command %u never completed", tag);
        return false;
      }
      for (int i = 0; i < 16; i++) tb.step();
    }
    bool error = (tb.reg_read(REG_BLK_ERROR) >> tag) & 1;
    if (error != fail) tb.error("irq: BLK_ERROR bit %u reads %d, expected %d", tag, error, fail);
    return true;
  }

  // Each source in turn: its event with the source masked (every other one enabled), the
  // enable raising o_irq, the clear lowering it, then the event with the source enabled.
  void source(const char *name, uint32_t bits, const std::function<bool()> &cause) {
    tb.note("irq: source %s", name);
    if (status() != 0) tb.error("irq: IRQ_STATUS not clear before %s", name);
    tb.reg_write(REG_IRQ_ENABLE, 0xF & ~bits);
    if (!cause()) return;
    events++;
    stays_low(kQuietCycles, (std::string("after ") + name + " with its source masked").c_str());
    uint32_t seen = status();
    if (seen != bits) tb.error("irq: IRQ_STATUS reads %#x after %s, expected %#x", seen, name, bits);

    tb.reg_write(REG_IRQ_ENABLE, bits);
    wait_irq(true, kFollowCycles, "after the enable of a pending source");
    tb.reg_write(REG_IRQ_STATUS, bits);
    wait_irq(false, kFollowCycles, "after IRQ_STATUS was cleared");
    if (status() != 0) tb.error("irq: IRQ_STATUS not clear after a write of %#x", bits);
    stays_low(kQuietCycles, "after the clear");

    if (!cause()) return;
    events++;
    wait_irq(true, kEventLimit, (std::string("after ") + name).c_str());
    seen = status();
    if (seen != bits) tb.error("irq: IRQ_STATUS reads %#x after %s, expected %#x", seen, name, bits);
    if (!tb.dut->o_irq) tb.error("irq: o_irq fell before IRQ_STATUS was cleared");
    tb.reg_write(REG_IRQ_STATUS, bits);
    wait_irq(false, kFollowCycles, "after IRQ_STATUS was cleared");
    tb.reg_write(REG_IRQ_ENABLE, 0);
    stays_low(kQuietCycles, "with every source disabled");
    printf("irq: %s raised and cleared IRQ_STATUS %#x\n", name, bits);
  }

  void counters() {
    struct {
      const char *name;
      uint32_t reg;
      unsigned expect;
    } table[] = {{"ERR_UNCORRECTED", REG_ERR_UNCORRECTED, uncorrected},
                 {"ERR_MESH", REG_ERR_MESH, mesh_drops},
                 {"ERR_AXI", REG_ERR_AXI, axi_errors}};
    for (auto &c : table) {
      uint32_t v = tb.reg_read(c.reg);
      printf("irq: %s %u\n", c.name, v);
      if (v != c.expect) tb.error("irq: %s reads %u, expected %u", c.name, v, c.expect);
    }
  }
};

int scenario_irq(Tb &tb) {
  MeshWorld &world = mesh_world(tb);
  auto test = std::make_shared<IrqTest>(IrqTest{tb, world});
  tb.committers.push_back([&tb, test] {
    if (tb.dut->o_irq) test->high_cycles++;
  });
  if (!boot(tb, world)) return 1;
  if (tb.dut->o_irq || tb.reg_read(REG_IRQ_ENABLE) != 0 || tb.reg_read(REG_IRQ_STATUS) != 0)
    tb.error("irq: not idle after reset");

  uint32_t word = 0x10000;
  test->source("uncorrectable window read", kIrqUncorrected, [&] {
    word += 0x40;
    return test->uncorrectable(word);
  });
  test->source("mesh drop", kIrqMeshDrop, [&] { return test->mesh_drop(); });
  test->source("block done", kIrqBlockDone, [&] { return test->block_move(false); });
  test->source("block error", kIrqBlockDone | kIrqBlockError, [&] { return test->block_move(true); });

  test->counters();
  check_err_mesh(tb, world, "end");
  world.finish();
  printf("irq: %u events, o_irq high for %" PRIu64 " cycles, rise at most %" PRIu64
         " cycles after its cause was seen, %" PRIu64 " cycles raised in all\n",
         test->events, test->high_cycles, test->worst_rise, tb.irq.raised_cycles);
  if (test->events != 8) tb.error("irq: %u of 8 events caused", test->events);
  return tb.errors ? 1 : 0;
}

// the thread waits for the host's step in the mailbox of a thread that never starts
constexpr uint32_t kGo = REG_MAILBOX + 4 * 16;
constexpr uint64_t kThreadEventLimit = 20000;

// The thread raises each event with its own load, and the host answers from the ports while
// the program runs: o_irq rises, IRQ_STATUS holds exactly the event's bit, a write of that bit
// lowers o_irq, and only then is the thread let go on to the next event.
struct ThreadIrq {
  enum class State { kIdle, kWaitRise, kReadStatus, kClear, kWaitFall, kReadClear, kGo, kDone };

  Tb &tb;
  State state = State::kIdle;
  unsigned step = 0;
  uint32_t expect = 0;
  uint64_t since = 0;
  LiteOpP op;
  unsigned raised = 0;

  static constexpr uint32_t kBits[2] = {kIrqUncorrected, kIrqMeshDrop};
  static constexpr const char *kNames[2] = {"uncorrectable word under a load", "undeliverable remote load"};

  void begin(unsigned next) {
    step = next;
    expect = kBits[step];
    since = tb.cycle;
    state = State::kWaitRise;
  }

  void sample() {
    bool irq = tb.dut->o_irq;
    switch (state) {
      case State::kIdle:
        break;
      case State::kDone:
        if (irq) {
          tb.error("irq thread: o_irq high with no event pending");
          state = State::kIdle;
        }
        break;
      case State::kWaitRise:
        if (irq) {
          tb.note("irq thread: o_irq rose %" PRIu64 " cycles after the %s was allowed", tb.cycle - since,
                  kNames[step]);
          raised++;
          op = tb.lite.read(REG_IRQ_STATUS);
          state = State::kReadStatus;
        } else if (tb.cycle - since > kThreadEventLimit) {
          tb.error("irq thread: o_irq did not rise within %" PRIu64 " cycles for the %s", kThreadEventLimit,
                   kNames[step]);
          state = State::kDone;
        }
        break;
      case State::kReadStatus:
        if (!irq) tb.error("irq thread: o_irq fell before IRQ_STATUS was cleared");
        if (op->done) {
          if (op->resp != kRespOkay || op->rdata != expect)
            tb.error("irq thread: IRQ_STATUS reads %#x (resp %u) after the %s, expected %#x", op->rdata, op->resp,
                     kNames[step], expect);
          op = tb.lite.write(REG_IRQ_STATUS, expect);
          state = State::kClear;
        }
        break;
      case State::kClear:
        if (op->done) {
          since = tb.cycle;
          state = State::kWaitFall;
        }
        break;
      case State::kWaitFall:
        if (!irq) {
          op = tb.lite.read(REG_IRQ_STATUS);
          state = State::kReadClear;
        } else if (tb.cycle - since > kFollowCycles) {
          tb.error("irq thread: o_irq still high %" PRIu64 " cycles after IRQ_STATUS was cleared", kFollowCycles);
          state = State::kDone;
        }
        break;
      case State::kReadClear:
        if (irq) tb.error("irq thread: o_irq rose again after the clear");
        if (op->done) {
          if (op->rdata != 0) tb.error("irq thread: IRQ_STATUS reads %#x after the clear", op->rdata);
          printf("irq thread: %s raised o_irq with IRQ_STATUS %#x, cleared\n", kNames[step], expect);
          op = tb.lite.write(kGo, step + 1);
          state = State::kGo;
        }
        break;
      case State::kGo:
        if (irq) tb.error("irq thread: o_irq high before the thread was let go on");
        if (op->done) {
          if (step + 1 < 2)
            begin(step + 1);
          else
            state = State::kDone;
        }
        break;
    }
  }
};

int irq_thread(Tb &tb) {
  auto test = std::make_shared<ThreadIrq>(ThreadIrq{tb});
  tb.before_start.push_back([&tb, test] {
    auto table = program_symbols(tb);
    uint32_t poisoned = symbol_offset(tb, table, "irq_poisoned");
    if (!poisoned || !place_uncorrectable(tb, poisoned)) return;
    tb.reg_write(REG_ERR_UNCORRECTED, 0);
    tb.reg_write(REG_ERR_MESH, 0);
    if (tb.reg_read(REG_IRQ_STATUS) != 0 || tb.dut->o_irq) tb.error("irq thread: an interrupt pending before start");
    tb.reg_write(REG_IRQ_ENABLE, kIrqUncorrected | kIrqMeshDrop);
    test->begin(0);
  });
  tb.samplers.push_back([test] { test->sample(); });
  int rc = scenario_run(tb);

  if (test->state != ThreadIrq::State::kDone || test->raised != 2)
    tb.error("irq thread: %u of 2 interrupts raised and cleared", test->raised);
  uint32_t uncorrected = tb.reg_read(REG_ERR_UNCORRECTED);
  uint32_t mesh = tb.reg_read(REG_ERR_MESH);
  printf("irq thread: ERR_UNCORRECTED %u, ERR_MESH %u\n", uncorrected, mesh);
  if (uncorrected != 1) tb.error("irq thread: ERR_UNCORRECTED reads %u, expected 1", uncorrected);
  if (mesh != 1) tb.error("irq thread: ERR_MESH reads %u, expected 1", mesh);
  return rc || tb.errors ? 1 : 0;
}

ScenarioRegistration irq_registration("irq", scenario_irq);
ScenarioRegistration irq_thread_registration("irq_thread", irq_thread);

}  // namespace

}  // namespace alp
