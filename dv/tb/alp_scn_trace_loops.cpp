#include <cinttypes>
#include <cstdio>
#include <vector>

#include "alp_tb.h"
#include "alp_trace_decode.h"

namespace alp {

namespace {

constexpr uint64_t kStopLimit = 20000;
constexpr uint64_t kRunLimit = 60000;
// cycles between an accepted register write and the record that it causes, or back
constexpr uint64_t kEventSlack = 64;

uint32_t all_threads(Tb &tb) { return tb.cfg.threads() >= 32 ? 0xFFFFFFFFu : (1u << tb.cfg.threads()) - 1; }

void run_cycles(Tb &tb, uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !tb.watchdog_fired; i++) tb.step();
}

void step_to(Tb &tb, uint64_t cycle) {
  while (tb.cycle < cycle && !tb.watchdog_fired) tb.step();
}

// executions of the instruction at pc among a stretch's rebuilt pcs
uint64_t executions(const TraceThread &t, const TraceStretch &s, uint64_t pc) {
  uint64_t n = 0;
  for (size_t i = s.begin; i < s.end; i++) n += t.pcs[i] == pc;
  return n;
}

// waits until every thread of mask has written 0 to its mailbox, the end of the count loop
bool wait_counted(Tb &tb, uint32_t mask) {
  uint64_t start = tb.cycle;
  while (tb.cycle - start < kRunLimit && !tb.watchdog_fired) {
    bool done = true;
    for (unsigned t = 0; t < 32 && done; t++)
      if (mask >> t & 1) done = tb.reg_read(REG_MAILBOX + 4 * t) == 0;
    if (done) return true;
    run_cycles(tb, 128);
  }
  tb.error("trace: the count loops of threads %#x did not finish", mask);
  return false;
}

void report(Tb &tb, const TraceDecoder &decoder, const char *what) {
  for (const auto &p : decoder.problems) tb.error("%s: %s", what, p.c_str());
}

// Every thread runs the tight loop in drop mode. Each thread emits iterations + 1 records, so
// the records that are missing from the buffer were lost, and TRACE_LOST must count them.
int scenario_trace_drop(Tb &tb) {
  const char *what = "trace drop";
  ProgramImage image;
  if (!trace_program(tb, image)) return 1;
  uint64_t iterations = plusarg_u64("trace_iterations", 28);
  uint32_t all = all_threads(tb);
  if ((iterations + 1) * tb.cfg.threads() > ALP_TRACE_RECORDS) tb.error("%s: the records would wrap", what);
  std::vector<uint64_t> counts(tb.cfg.threads(), iterations);
  if (!trace_boot(tb, image, counts)) return 1;
  tb.reg_write(REG_BOOT_PC, (uint32_t)image.symbol("trace_tight_entry"));
  TraceSession session;
  trace_enable(tb, session, 0, all);
  tb.reg_write(REG_RUN_START, all);
  run_cycles(tb, 40 * iterations + 2000);
  trace_disable(tb, session, kStopLimit);

  TraceBuffer buffer;
  TraceDecoder decoder(image);
  if (!trace_collect(tb, image, session, buffer, decoder, "drop")) return 1;
  std::vector<TraceExpect> expect = trace_loop_records(image, "tight", iterations);
  uint64_t missing_all = 0, missing_plain = 0, syncs_lost = 0;
  unsigned threads_lost = 0;
  for (unsigned t = 0; t < tb.cfg.threads(); t++) {
    auto it = decoder.threads.find(t);
    if (it == decoder.threads.end()) {
      tb.error("%s: thread %u has no record", what, t);
      continue;
    }
    const TraceThread &th = it->second;
    unsigned time = th.kinds[ALP_TRC_TIME];
    unsigned sync_lost = th.syncs[ALP_TRC_SYNC_LOST];
    unsigned written = (unsigned)th.records.size() - time;
    if (written > expect.size() + sync_lost)
      tb.error("%s: thread %u wrote %u records, at most %zu can be emitted", what, t, written, expect.size());
    unsigned plain = written - sync_lost;
    if (plain > expect.size()) continue;
    missing_all += written < expect.size() ? expect.size() - written : 0;
    missing_plain += expect.size() - plain;
    syncs_lost += sync_lost;
    threads_lost += sync_lost != 0;
    if (plain < expect.size() && !sync_lost && trace_matches(th.records.back(), expect.back()))
      tb.error("%s: thread %u is missing %zu records and has no SYNC count 2", what, t, expect.size() - plain);
    if (!trace_matches(th.records.front(), expect.front()))
      tb.error("%s: thread %u starts with %s", what, t, trace_describe(th.records.front()).c_str());
    // After a loss near the end the CLOSE counts from the SYNC count 2 ahead of it, and a
    // thread that still owes its SYNC when tracing stops forms no CLOSE at all.
    const TraceRecord &last = th.records.back();
    bool owed = sync_lost && plain < expect.size() && last.kind != ALP_TRC_CLOSE;
    if (!owed && (last.kind != ALP_TRC_CLOSE || last.pc() != expect.back().pc ||
                  (!sync_lost && !trace_matches(last, expect.back()))))
      tb.error("%s: thread %u ends with %s, not the CLOSE at the park", what, t, trace_describe(last).c_str());
  }
  printf("%s: TRACE_LOST %u, %" PRIu64 " records missing besides the syncs, %" PRIu64
         " counting them, %" PRIu64 " SYNC count 2 in %u threads\n",
         what, buffer.lost, missing_plain, missing_all, syncs_lost, threads_lost);
  // a SYNC count 2 is a record of its own, so the records missing besides them are the lost ones
  if (buffer.lost != missing_plain)
    tb.error("%s: TRACE_LOST reads %u, %" PRIu64 " of the predicted records are missing", what, buffer.lost,
             missing_plain);
  if (buffer.lost && !syncs_lost) tb.error("%s: TRACE_LOST %u and no SYNC count 2", what, buffer.lost);
  if (!syncs_lost) tb.error("%s: no record was lost, so drop mode went untested", what);

  tb.reg_write(ALP_REG_TRACE_LOST, 0);
  uint32_t cleared = tb.reg_read(ALP_REG_TRACE_LOST);
  if (cleared != 0) tb.error("%s: TRACE_LOST reads %u after a write", what, cleared);
  return tb.errors ? 1 : 0;
}

// A thread is stopped in the middle of its count loop while the other threads keep the queues
// busy, and started again at once. Its trace closes where it stopped and starts again at the boot
// pc, and its first stretch holds exactly the stores that reached its mailbox.
int scenario_trace_restart(Tb &tb) {
  const char *what = "trace restart";
  ProgramImage image;
  if (!trace_program(tb, image)) return 1;
  uint64_t iterations = plusarg_u64("trace_iterations", 80);
  unsigned victim = (unsigned)plusarg_u64("trace_victim", 2) % tb.cfg.threads();
  uint32_t all = all_threads(tb);
  std::vector<uint64_t> counts(tb.cfg.threads(), iterations);
  if (!trace_boot(tb, image, counts)) return 1;
  uint64_t entry = image.symbol("trace_count_entry");
  uint64_t store = image.symbol("trace_count_store");
  tb.reg_write(REG_BOOT_PC, (uint32_t)entry);
  for (unsigned t = 0; t < 32; t++)
    if (all >> t & 1) tb.reg_write(REG_MAILBOX + 4 * t, 0xFFFFFFFF);
  TraceSession session;
  trace_enable(tb, session, ALP_TRACE_STALL, all);
  tb.reg_write(REG_RUN_START, all);

  // stop the victim a third of the way through its loop
  uint64_t start = tb.cycle;
  while (tb.cycle - start < kRunLimit && !tb.watchdog_fired) {
    uint32_t left = tb.reg_read(REG_MAILBOX + 4 * victim);
    if (left <= 2 * iterations / 3) break;
    run_cycles(tb, 8);
  }
  LiteOpP stop = tb.lite.write(REG_RUN_STOP, 1u << victim);
  tb.run_until([&] { return stop->done; }, 4000, "RUN_STOP");
  tb.run_until([&] { return (tb.reg_read(REG_STOPPED) >> victim & 1) != 0; }, kStopLimit, "the victim's stop");
  uint64_t stopped = tb.cycle;
  uint32_t left = tb.reg_read(REG_MAILBOX + 4 * victim);
  tb.reg_write(REG_MAILBOX + 4 * victim, 0xFFFFFFFF);
  LiteOpP restart = tb.lite.write(REG_RUN_START, 1u << victim);
  tb.run_until([&] { return restart->done; }, 4000, "RUN_START");
  wait_counted(tb, all);
  run_cycles(tb, 500);
  trace_disable(tb, session, kStopLimit);

  TraceBuffer buffer;
  TraceDecoder decoder(image);
  if (!trace_collect(tb, image, session, buffer, decoder, "restart")) return 1;
  printf("%s: thread %u stopped with %u iterations left of %" PRIu64 "\n", what, victim, left, iterations);
  uint64_t park = image.symbol("trace_count_park");
  for (unsigned t = 0; t < tb.cfg.threads(); t++) {
    const TraceThread &th = decoder.threads[t];
    size_t want = t == victim ? 2 : 1;
    if (th.stretches.size() != want) {
      tb.error("%s: thread %u has %zu stretches, expected %zu", what, t, th.stretches.size(), want);
      continue;
    }
    for (size_t k = 0; k < want; k++) {
      const TraceStretch &s = th.stretches[k];
      uint64_t stores = executions(th, s, store);
      uint64_t expect_stores = t == victim && k == 0 ? iterations - left : iterations;
      if (s.sync_count != ALP_TRC_SYNC_START || s.first_pc != entry)
        tb.error("%s: thread %u stretch %zu starts with SYNC count %u at %#" PRIx64 ", not count 1 at the boot pc", what,
                 t, k, s.sync_count, s.first_pc);
      if (!s.closed) tb.error("%s: thread %u stretch %zu has no CLOSE", what, t, k);
      if (stores != expect_stores)
        tb.error("%s: thread %u stretch %zu holds %" PRIu64 " mailbox stores, the mailbox counted %" PRIu64, what, t, k,
                 stores, expect_stores);
      if (k + 1 == want && th.next_pc != park)
        tb.error("%s: thread %u closes at %#" PRIx64 ", expected the park at %#" PRIx64, what, t, th.next_pc, park);
    }
    if (t != victim) continue;

    // the CLOSE falls between the stop request and the stop, the SYNC after the start
    const TraceStretch &second = th.stretches[1];
    for (size_t i = 0; i < th.records.size(); i++) {
      const TraceRecord &r = th.records[i];
      uint64_t when = session.enable_cycle + th.times[i];
      if (r.kind == ALP_TRC_CLOSE && i + 1 < th.records.size() &&
          (when + kEventSlack < stop->accept_cycle || when > stopped + kEventSlack))
        tb.error("%s: the stop's CLOSE is at cycle %" PRIu64 ", the stop was asked at %" PRIu64 " and seen at %" PRIu64,
                 what, when, stop->accept_cycle, stopped);
      if (r.kind == ALP_TRC_SYNC && r.index == second.sync_record && when + kEventSlack < restart->accept_cycle)
        tb.error("%s: the SYNC of the restart is at cycle %" PRIu64 ", before the start at %" PRIu64, what, when,
                 restart->accept_cycle);
    }
  }
  return tb.errors ? 1 : 0;
}

// Mask and mode changes while the threads run the slow loop: thread 1 is masked off and on
// again, the mode goes from stall to drop and back, and thread 3 is masked off for good.
int scenario_trace_modes(Tb &tb) {
  const char *what = "trace modes";
  ProgramImage image;
  if (!trace_program(tb, image)) return 1;
  uint64_t iterations = plusarg_u64("trace_iterations", 100);
  uint32_t all = all_threads(tb);
  std::vector<uint64_t> counts(tb.cfg.threads(), iterations);
  if (!trace_boot(tb, image, counts)) return 1;
  tb.reg_write(REG_BOOT_PC, (uint32_t)image.symbol("trace_slow_entry"));
  TraceSession session;
  trace_enable(tb, session, ALP_TRACE_STALL, all);
  tb.reg_write(REG_RUN_START, all);
  uint64_t t0 = tb.cycle;

  struct Change {
    uint64_t at;
    uint32_t offset;
    uint32_t value;
    uint64_t accepted;
  };
  std::vector<Change> changes = {
      {150, ALP_REG_TRACE_MASK, all & ~0x2u, 0},
      {300, ALP_REG_TRACE_MASK, all, 0},
      {350, ALP_REG_TRACE_CTRL, ALP_TRACE_ENABLE, 0},
      {450, ALP_REG_TRACE_CTRL, ALP_TRACE_ENABLE | ALP_TRACE_STALL, 0},
      {500, ALP_REG_TRACE_MASK, all & ~0x8u, 0},
  };
  for (auto &c : changes) {
    step_to(tb, t0 + c.at);
    LiteOpP op = tb.lite.write(c.offset, c.value);
    tb.run_until([&] { return op->done; }, 4000, "a trace register write");
    c.accepted = op->accept_cycle;
  }
  run_cycles(tb, 40 * iterations + 3000);
  trace_disable(tb, session, kStopLimit);

  TraceBuffer buffer;
  TraceDecoder decoder(image);
  if (!trace_collect(tb, image, session, buffer, decoder, "modes")) return 1;
  uint64_t branch = image.symbol("trace_slow_park") - 4;
  auto near = [&](uint64_t time, uint64_t accepted) {
    uint64_t when = session.enable_cycle + time;
    return when + kEventSlack >= accepted && when <= accepted + kEventSlack;
  };
  for (unsigned t = 0; t < tb.cfg.threads(); t++) {
    const TraceThread &th = decoder.threads[t];
    if (th.records.empty()) {
      tb.error("%s: thread %u has no record", what, t);
      continue;
    }
    if (t == 1) {
      if (th.stretches.size() != 2 || !th.stretches[0].closed || th.stretches[1].sync_count != ALP_TRC_SYNC_ENABLE) {
        tb.error("%s: thread 1 has %zu stretches, expected a closed one and one from a SYNC count 0", what,
                 th.stretches.size());
        continue;
      }
      for (size_t i = 0; i < th.records.size(); i++) {
        const TraceRecord &r = th.records[i];
        if (r.kind == ALP_TRC_CLOSE && i + 1 < th.records.size() && !near(th.times[i], changes[0].accepted))
          tb.error("%s: thread 1 closes at cycle %" PRIu64 ", its mask bit cleared at %" PRIu64, what,
                   session.enable_cycle + th.times[i], changes[0].accepted);
        if (r.kind == ALP_TRC_SYNC && r.count == ALP_TRC_SYNC_ENABLE && !near(th.times[i], changes[1].accepted))
          tb.error("%s: thread 1 syncs at cycle %" PRIu64 ", its mask bit set at %" PRIu64, what,
                   session.enable_cycle + th.times[i], changes[1].accepted);
      }
    }
    if (t == 3) {
      if (th.records.back().kind != ALP_TRC_CLOSE || !near(th.times.back(), changes[4].accepted))
        tb.error("%s: thread 3's last record is %s at cycle %" PRIu64 ", expected a CLOSE as its mask bit cleared at %" PRIu64,
                 what, trace_describe(th.records.back()).c_str(), session.enable_cycle + th.times.back(),
                 changes[4].accepted);
      continue;
    }
    if (th.records.back().kind != ALP_TRC_CLOSE || !near(th.times.back(), session.disable_cycle))
      tb.error("%s: thread %u's last record is %s at cycle %" PRIu64 ", expected the CLOSE of the disable at %" PRIu64,
               what, t, trace_describe(th.records.back()).c_str(), session.enable_cycle + th.times.back(),
               session.disable_cycle);

    // without a loss, every iteration's branch was seen
    if (t != 1 && th.stretches.size() == 1 && executions(th, th.stretches[0], branch) != iterations)
      tb.error("%s: thread %u's trace shows %" PRIu64 " loop branches, the loop runs %" PRIu64, what, t,
               executions(th, th.stretches[0], branch), iterations);
  }
  return tb.errors ? 1 : 0;
}

ScenarioRegistration trace_drop_registration("trace_drop", scenario_trace_drop);
ScenarioRegistration trace_restart_registration("trace_restart", scenario_trace_restart);
ScenarioRegistration trace_modes_registration("trace_modes", scenario_trace_modes);

}  // namespace

}  // namespace alp
