#include <cinttypes>
#include <cstdio>

#include "alp_top2x2_tb.h"

namespace mesh {

namespace {

constexpr uint8_t kPreset = 0x55;
constexpr uint32_t kAllThreads = (1u << kThreads) - 1;
constexpr uint32_t kAllClusters = 0xF;
constexpr uint32_t kTickPeriod = 256;
constexpr unsigned kRunMailbox = 30;
constexpr unsigned kRounds = 16;
constexpr unsigned kClusterReset = 16;
constexpr uint64_t kRunLimit = 400000;

// (1,0) resets after a few global releases, at a cycle drawn from the seed
constexpr unsigned kVictim = 1;
constexpr unsigned kReleasesBeforeReset = 3 * kClusters * kThreads;

// Global barriers restart from software after a cluster reset inside the mesh: every
// participating thread is stopped, every cluster is preset, and only then are threads started.
int scenario_restart(Tb &tb, const std::vector<uint32_t> &image) {
  const uint32_t scope[kClusters] = {1, 1, 1, 1};
  if (!boot(tb, image, scope)) return 1;
  for (unsigned c = 0; c < kClusters; c++) tb.monitor.participate(0, c, kAllThreads, true);
  each_write(tb, kAllClusters, REG_MAILBOX + 4 * kRunMailbox, 1);

  // a short tick, so that a stop never waits long for a lost answer
  each_write(tb, kAllClusters, ALP_REG_TICK_PERIOD, kTickPeriod);
  start(tb, kAllClusters);

  if (!tb.run_until([&] { return tb.monitor.released_reads(0) >= kReleasesBeforeReset; }, 100000,
                    "the first global releases"))
    return 1;
  tb.steps(tb.rnd(400));
  unsigned released = tb.monitor.released_reads(0);
  reset_cluster(tb, kVictim, kClusterReset);

  // stop every participant, then bring the reset cluster back with its image and scope
  stop(tb, kAllClusters);
  unsigned stopped_at = tb.monitor.released_reads(0);
  for (unsigned c = 0; c < kClusters; c++)
    for (unsigned t = 0; t < kThreads; t++) {
      uint32_t v = tb.reg_read(c, REG_MAILBOX + 4 * t);
      if (v != 0) tb.error("cluster %u thread %u reported %#x in the interrupted run", c, t, v);
    }
  if (!wait_memory(tb, kVictim) || !load_image(tb, 1u << kVictim, image)) return 1;
  each_write(tb, 1u << kVictim, REG_BAR_SCOPE, 1);
  each_write(tb, 1u << kVictim, ALP_REG_TICK_PERIOD, kTickPeriod);
  if (tb.reg_read(kVictim, REG_BAR_SCOPE) != 1) tb.error("BAR_SCOPE of (1,0) does not read back");

  // every preset is written before any thread starts
  each_write(tb, kAllClusters, REG_BAR_PRESET, kPreset);
  each_write(tb, kAllClusters, REG_MAILBOX + 4 * kRunMailbox, 2);
  tb.monitor.restart_barrier(0);
  start(tb, kAllClusters);
  wait_pass(tb, kAllClusters, kRunLimit);
  stop(tb, kAllClusters);
  tb.monitor.finish();

  const Monitor::Figure &f = tb.monitor.global_release;
  if (f.episodes != kRounds) tb.error("restart: %u complete episodes after the restart, expected %u", f.episodes, kRounds);
  if (f.high >= 0)
    printf("release global after a software restart: %d cycles (no less than %d) over %u episodes\n", f.high, f.low,
           f.episodes);
  printf("restart: (1,0) reset after %u thread releases, %u releases in all after the restart\n", released,
         tb.monitor.released_reads(0) - stopped_at);
  return tb.errors ? 1 : 0;
}

ScenarioEntry restart_entry("restart", scenario_restart);

}  // namespace

}  // namespace mesh
