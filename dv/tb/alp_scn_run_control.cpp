#include <cinttypes>
#include <cstdio>
#include <memory>
#include <vector>

#include "alp_tb.h"

namespace alp {

namespace {
constexpr uint32_t kResultsOffset = 0x100;
constexpr uint32_t kStopRelease = 0x5AFE0001;
constexpr uint32_t kContendRelease = 0x5AFE0002;
constexpr unsigned kContendWrites = 12;
constexpr uint64_t kStopLimit = 20000;

uint32_t enabled_threads(Tb &tb) {
  uint32_t quad_defect = (uint32_t)plusarg_u64("quad_defect", 0);
  uint32_t mask = 0;
  for (unsigned q = 0; q < tb.cfg.quads; q++)
    if (!((quad_defect >> q) & 1)) mask |= 0xFu << (4 * q);
  return mask & (uint32_t)plusarg_u64("threads", 0xFFFFFFFF);
}

uint64_t window_u64(Tb &tb, uint32_t offset) {
  uint32_t lo = tb.window_read(offset);
  uint32_t hi = tb.window_read(offset + 4);
  return (uint64_t)hi << 32 | lo;
}

// Stops random groups of threads in the middle of their atomics and starts them again. The
// host does it from the committer, so the mailbox polling of the program run goes on.
struct StopStart {
  Tb &tb;
  enum class State { kIdle, kWait, kStopping, kStarting, kReleasing, kDone };
  State state = State::kIdle;
  unsigned rounds = 0;
  unsigned rounds_wanted = 8;
  uint32_t threads = 0;
  uint32_t group = 0;
  uint64_t next = 0;
  uint64_t stop_cycle = 0;
  uint64_t stops = 0;
  uint64_t worst_stop = 0;
  LiteOpP op;

  void tick() {
    switch (state) {
      case State::kIdle:
      case State::kDone:
        return;
      case State::kWait:
        if (tb.cycle < next) return;
        group = 0;
        while (!group)
          for (unsigned t = 0; t < 32; t++)
            if (((threads >> t) & 1) && tb.rnd(3) == 0) group |= 1u << t;
        stops += __builtin_popcount(group);
        tb.lite.write(REG_RUN_STOP, group);
        op = tb.lite.read(REG_STOPPED);
        stop_cycle = tb.cycle;
        state = State::kStopping;
        return;
      case State::kStopping:
        if (!op->done) return;
        if ((op->rdata & group) == group) {
          worst_stop = std::max(worst_stop, tb.cycle - stop_cycle);
          op = tb.lite.read(REG_RUNNING);
          state = State::kStarting;
          return;
        }
        if (tb.cycle - stop_cycle > kStopLimit) {
          tb.error("run control: threads %#x not stopped %" PRIu64 " cycles after RUN_STOP (STOPPED %#x)", group,
                   kStopLimit, op->rdata);
          state = State::kDone;
          return;
        }
        op = tb.lite.read(REG_STOPPED);
        return;
      case State::kStarting:
        if (!op->done) return;
        if (op->rdata & group) tb.error("run control: RUNNING %#x while threads %#x are stopped", op->rdata, group);
        tb.lite.write(REG_RUN_START, group);
        rounds++;
        if (rounds < rounds_wanted) {
          next = tb.cycle + 200 + tb.rnd(1500);
          state = State::kWait;
        } else {
          state = State::kReleasing;
          next = tb.cycle + 200;
        }
        return;
      case State::kReleasing:
        if (tb.cycle < next) return;
        tb.lite.write(REG_BLK_CMD_LO, kStopRelease);
        state = State::kDone;
        return;
    }
  }
};

int scenario_stop_atomics(Tb &tb) {
  auto run = std::make_shared<StopStart>(StopStart{tb});
  run->rounds_wanted = (unsigned)plusarg_u64("stop_rounds", 8);
  tb.before_start.push_back([&tb, run] {
    run->threads = enabled_threads(tb);
    run->next = tb.cycle + 400 + tb.rnd(400);
    run->state = StopStart::State::kWait;
  });
  tb.committers.push_back([run] { run->tick(); });
  int rc = scenario_run(tb);
  if (run->state != StopStart::State::kDone || run->rounds != run->rounds_wanted)
    tb.error("run control: %u of %u stop rounds done", run->rounds, run->rounds_wanted);

  // the excess of each total is at most one update per stop
  const char *names[] = {"amoadd.d", "amoadd.w", "lr/sc"};
  for (unsigned i = 0; i < 3; i++) {
    uint64_t extra = window_u64(tb, kResultsOffset + 8 * i);
    printf("run control: %s total exceeds the rounds by %" PRIu64 " after %" PRIu64 " stops\n", names[i], extra,
           run->stops);
    if (extra > run->stops) tb.error("run control: %s total exceeds the rounds by %" PRIu64 ", more than %" PRIu64
                                     " stops allow", names[i], extra, run->stops);
  }
  printf("run control: %u rounds, %" PRIu64 " thread stops, slowest stop %" PRIu64 " cycles\n", run->rounds,
         run->stops, run->worst_stop);
  return rc || tb.errors ? 1 : 0;
}

// Host writes of QUAD_DEFECT and reads of ERR_ACCESS while every thread writes QUAD_DEFECT too.
struct Contend {
  Tb &tb;
  bool armed = false;
  bool released = false;
  unsigned issued = 0;
  unsigned wanted = 48;
  uint64_t next = 0;
  std::vector<LiteOpP> writes, reads;

  void tick() {
    if (!armed || released || tb.cycle < next) return;
    if (issued == wanted) {
      tb.lite.write(REG_BLK_CMD_LO, kContendRelease);
      released = true;
      return;
    }
    writes.push_back(tb.lite.write(REG_QUAD_DEFECT, 0x10u << (issued & 3)));
    reads.push_back(tb.lite.read(REG_ERR_ACCESS));
    issued++;
    next = tb.cycle + tb.rnd(24);
  }
};

int scenario_ctrl_contend(Tb &tb) {
  auto host = std::make_shared<Contend>(Contend{tb});
  uint32_t threads = enabled_threads(tb);
  tb.before_start.push_back([&tb, host] {
    host->armed = true;
    host->next = tb.cycle + 40;
  });
  tb.committers.push_back([host] { host->tick(); });
  int rc = scenario_run(tb);

  unsigned refused = 0;
  for (auto &w : host->writes) {
    if (w->done && w->resp == kRespSlverr) {
      refused++;
      continue;
    }
    tb.error("run control: host QUAD_DEFECT write while threads run answered %u, expected SLVERR", w->resp);
  }
  uint32_t last = 0;
  uint64_t total = (uint64_t)__builtin_popcount(threads) * kContendWrites + host->writes.size();
  for (auto &r : host->reads) {
    if (r->rdata < last || r->rdata > total)
      tb.error("run control: host read ERR_ACCESS %u after %u, with %" PRIu64 " refusals in all", r->rdata, last,
               total);
    last = r->rdata;
  }
  uint32_t counted = tb.reg_read(REG_ERR_ACCESS);
  uint32_t quads = tb.reg_read(REG_QUAD_DEFECT);
  uint32_t absent = 0xFFu & ~((1u << tb.cfg.quads) - 1);
  uint32_t msip = tb.reg_read(REG_MSIP);
  printf("run control: ERR_ACCESS %u for %" PRIu64 " refused writes (%u from the host), QUAD_DEFECT %#x, MSIP %#x\n",
         counted, total, refused, quads, msip);
  if (counted != total) tb.error("run control: ERR_ACCESS reads %u, expected %" PRIu64, counted, total);
  if (quads != absent) tb.error("run control: QUAD_DEFECT reads %#x after refused writes, expected %#x", quads, absent);
  if (msip != 0) tb.error("run control: MSIP reads %#x, expected 0", msip);
  if (!host->released) tb.error("run control: the host never released the threads after its %u writes", host->wanted);
  return rc || tb.errors ? 1 : 0;
}

ScenarioRegistration stop_atomics_registration("stop_atomics", scenario_stop_atomics);
ScenarioRegistration ctrl_contend_registration("ctrl_contend", scenario_ctrl_contend);

}  // namespace

}  // namespace alp
