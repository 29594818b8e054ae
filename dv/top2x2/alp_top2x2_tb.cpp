#include "alp_top2x2_tb.h"

#include "alp_bank_access.h"
#include "alp_scoreboard.h"

#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <iterator>

namespace mesh {

namespace {

constexpr uint64_t kRegTimeout = 4000;
constexpr unsigned kPrintedErrors = 30;
constexpr uint8_t kPreset = 0x55;
constexpr uint32_t kAllThreads = (1u << kThreads) - 1;
constexpr uint32_t kMagic = ALP_ID_VALUE;
constexpr uint32_t kPass = ALP_MAILBOX_PASS;
constexpr uint32_t kFailMask = 0xFFFF0000;
constexpr uint32_t kFail = ALP_MAILBOX_FAIL(0);
// bank size of the reduced build, which every cluster of the wrapper has
constexpr uint32_t kBankBytes = 16384;
constexpr unsigned kClusterReset = 16;
constexpr int kLinkUpDelay = 16;
constexpr unsigned kPhaseMailbox = 31;
constexpr unsigned kArrivalSettle = 10;
// the last cycles of a cluster's reset-of-both history, in which a neighbor's fabric reset lowers
// the link-up toward it: the reset latency and the router's own cycles
constexpr uint64_t kRecentMask = (1ull << (kResetLatency + 6)) - 1;

// cluster c of the wrapper sits at x = c % 2, y = c / 2
unsigned x_of(unsigned c) { return c % kMeshW; }
unsigned y_of(unsigned c) { return c / kMeshW; }

bool has_neighbor(unsigned c, unsigned d) {
  switch (d) {
    case 0:
      return y_of(c) > 0;
    case 1:
      return x_of(c) < kMeshW - 1;
    case 2:
      return y_of(c) < kMeshH - 1;
    default:
      return x_of(c) > 0;
  }
}

// the cluster beyond link d, or kClusters at an edge
unsigned neighbor_of(unsigned c, unsigned d) {
  if (!has_neighbor(c, d)) return kClusters;
  switch (d) {
    case 0:
      return c - kMeshW;
    case 1:
      return c + 1;
    case 2:
      return c + kMeshW;
    default:
      return c - 1;
  }
}

}  // namespace

uint64_t plusarg_u64(const char *name, uint64_t dflt) {
  std::string key = std::string("+") + name + "=";
  const char *arg = Verilated::commandArgsPlusMatch(key.c_str() + 1);
  if (!arg || !*arg) return dflt;
  return strtoull(arg + key.size(), nullptr, 0);
}

std::string plusarg_str(const char *name, const std::string &dflt) {
  std::string key = std::string("+") + name + "=";
  const char *arg = Verilated::commandArgsPlusMatch(key.c_str() + 1);
  if (!arg || !*arg) return dflt;
  return std::string(arg + key.size());
}

Tb::Tb(VerilatedContext *context, uint64_t seed)
    : ctx(context), dut(new Valp_top2x2(context)), rng(seed), monitor(*this) {
  for (unsigned c = 0; c < kClusters; c++) lite.emplace_back(new Lite(*this, c));
}

Tb::~Tb() {
  dut->final();
  delete dut;
}

void Tb::error(const char *fmt, ...) {
  errors++;
  if (errors > (int)kPrintedErrors) return;
  va_list ap;
  va_start(ap, fmt);
  printf("ERROR [cycle %" PRIu64 "] ", cycle);
  vprintf(fmt, ap);
  printf("\n");
  va_end(ap);
  if (errors == (int)kPrintedErrors) printf("ERROR further errors are counted, not printed\n");
}

void Tb::note(const char *fmt, ...) {
  va_list ap;
  va_start(ap, fmt);
  printf("[cycle %" PRIu64 "] ", cycle);
  vprintf(fmt, ap);
  printf("\n");
  va_end(ap);
  fflush(stdout);
}

// port rules at the wrapper: a cluster whose mesh fabric is in reset sends no flit, credit or
// link-up, mesh link-up rises no earlier than its delay after the fabric reset and falls only
// in the reset of the fabric on either side of the link, so never in a cluster reset alone.
// The masters are idle in a fabric reset, no interrupt, and tree link-up live from its refill
// after a reset of both on, through either reset alone.
void port_checks(Tb &tb) {
  Valp_top2x2 *d = tb.dut;
  if (!tb.checking || tb.cycle <= kResetLatency) {
    tb.mesh_link_up = (uint32_t)get_bits(d->o_mesh_link_up, 0, kClusters * kDirs);
    return;
  }
  for (unsigned c = 0; c < kClusters; c++) {
    if (get_bits(d->o_irq, c, 1)) tb.error("cluster %u: o_irq raised with no interrupt enabled", c);
    if (!tb.axi_rst_n && tb.axi_rst_cycles >= 2 && get_bits(d->o_axi_request, c, 1))
      tb.error("cluster %u: AXI4 master request during the fabric reset", c);
    if (tb.mesh_rst_n[c] || tb.mesh_rst_cycles[c] < 2) continue;
    unsigned mesh_valid = (unsigned)get_bits(d->o_mesh_valid, c * kDirs, kDirs);
    unsigned mesh_up = (unsigned)get_bits(d->o_mesh_link_up, c * kDirs, kDirs);
    unsigned credit = (unsigned)get_bits(d->o_mesh_credit, c * kDirs, kDirs);
    if (mesh_valid) tb.error("cluster %u: flit sent (valid %#x) in a reset of both", c, mesh_valid);
    if (mesh_up) tb.error("cluster %u: mesh link-up %#x in a reset of both", c, mesh_up);
    if (credit) tb.error("cluster %u: mesh credit returned (%#x) in a reset of both", c, credit);
  }
  uint32_t link_up = (uint32_t)get_bits(d->o_mesh_link_up, 0, kClusters * kDirs);
  for (unsigned c = 0; c < kClusters; c++)
    for (unsigned dir = 0; dir < kDirs; dir++) {
      unsigned bit = c * kDirs + dir;
      if (!((tb.mesh_link_up >> bit) & 1) || ((link_up >> bit) & 1)) continue;
      unsigned other = neighbor_of(c, dir);
      if (other >= kClusters) continue;
      bool fabric_reset = !tb.mesh_rst_n[c] || (tb.both_history[other] & kRecentMask) != kRecentMask;
      if (!fabric_reset)
        tb.error("cluster %u: mesh link-up toward %u fell outside a reset of both (cluster resets %d%d%d%d)", c, dir,
                 tb.rst_n[0], tb.rst_n[1], tb.rst_n[2], tb.rst_n[3]);
    }
  tb.mesh_link_up = link_up;

  // the first rise after a reset of both, on every inner link
  uint32_t mesh_inner = 0;
  bool mesh_reset = false;
  for (unsigned c = 0; c < kClusters; c++) {
    mesh_reset |= !tb.mesh_rst_n[c];
    for (unsigned dir = 0; dir < kDirs; dir++)
      if (has_neighbor(c, dir)) mesh_inner |= 1u << (c * kDirs + dir);
  }
  uint32_t inner_up = link_up & mesh_inner;
  int since_release = (int)(tb.cycle - tb.fabric_release_cycle);
  if (mesh_reset) {
    tb.mesh_links_up = false;
  } else if (!tb.mesh_links_up && inner_up == mesh_inner) {
    tb.mesh_links_up = true;
    tb.note("mesh link-up on every inner link %d cycles after the fabric reset", since_release);
  } else if (!tb.mesh_links_up && inner_up && since_release < kLinkUpDelay) {
    tb.error("mesh: link-up %#x only %d cycles after the fabric reset", inner_up, since_release);
  }

  // the tree resets only while both resets are asserted, and refills from the release of either
  bool both = false;
  for (unsigned c = 0; c < kClusters; c++) {
    if (tb.axi_rst_n || tb.unit_rst_n[c]) continue;
    both = true;
    unsigned up = (unsigned)get_bits(d->o_bar_link_up, c * kDirs, kDirs);
    if (tb.axi_rst_cycles >= 2 && tb.rst_cycles[c] >= 2 && up)
      tb.error("barrier: cluster %u link-up %#x in a reset of both", c, up);
  }
  if (both) {
    tb.links_checked = false;
    tb.fabric_release_cycle = tb.cycle + 1;
    return;
  }
  uint32_t inner = 0, seen = 0;
  for (unsigned c = 0; c < kClusters; c++)
    for (unsigned dir = 0; dir < kDirs; dir++) {
      if (!has_neighbor(c, dir)) continue;
      inner |= 1u << (c * kDirs + dir);
      seen |= (uint32_t)get_bits(d->o_bar_link_up, c * kDirs + dir, 1) << (c * kDirs + dir);
    }
  int since = (int)(tb.cycle - tb.fabric_release_cycle);
  if (!tb.links_checked && seen == inner) {
    tb.links_checked = true;
    tb.note("barrier link-up on every inner link %d cycles after the fabric reset (specified %d)", since,
            kLinkUpDelay);
    if (since < kLinkUpDelay || since > kLinkUpDelay + 1)
      tb.error("barrier: link-up %d cycles after the fabric reset, specified %d", since, kLinkUpDelay);
  } else if (!tb.links_checked && seen) {
    if (since < kLinkUpDelay) tb.error("barrier: link-up %#x only %d cycles after the fabric reset", seen, since);
  } else if (tb.links_checked && seen != inner) {
    tb.error("barrier: inner link-up fell to %#x (cluster resets %d%d%d%d)", seen, tb.rst_n[0], tb.rst_n[1],
             tb.rst_n[2], tb.rst_n[3]);
  }
}

void Tb::step() {
  uint8_t resets = 0;
  for (unsigned c = 0; c < kClusters; c++) {
    resets |= (uint8_t)(rst_n[c] << c);
    rst_history[c] = rst_history[c] << 1 | rst_n[c];
    unit_rst_n[c] = (rst_history[c] >> kResetLatency) & 1;
    both_history[c] = both_history[c] << 1 | (rst_n[c] || axi_rst_n);
    mesh_rst_n[c] = (both_history[c] >> kResetLatency) & 1;
  }
  dut->i_rst_n = resets;

  // a reset of both is the reset of the whole mesh, which only the boot applies, to every
  // cluster at once
  unsigned both_low = 0;
  for (unsigned c = 0; c < kClusters; c++) both_low += !rst_n[c] && !axi_rst_n;
  if (axi_rst_n && resets == (1u << kClusters) - 1) all_released = true;
  if (both_low && (both_low != kClusters || all_released) && !both_reported) {
    both_reported = true;
    error("stimulus: both reset ports low in %u clusters%s", both_low,
          all_released ? " after the boot" : ", not in all four");
  }

  // the units' flops and their reset are random until the first reset has reached them
  ctx->assertOn(cycle > kResetLatency);
  dut->i_axi_rst_n = axi_rst_n;
  for (auto &l : lite) l->drive();
  dut->i_clk = 0;
  dut->eval();

  for (auto &l : lite) l->sample();
  port_checks(*this);
  packets.sample();
  monitor.sample();
  for (auto &fn : samplers) fn();

  dut->i_clk = 1;
  dut->eval();
  ctx->timeInc(1);
  for (auto &l : lite) l->commit();

  for (auto &fn : committers) fn();

  cycle++;
  for (unsigned c = 0; c < kClusters; c++) {
    rst_cycles[c] = unit_rst_n[c] ? 0 : rst_cycles[c] + 1;
    mesh_rst_cycles[c] = mesh_rst_n[c] ? 0 : mesh_rst_cycles[c] + 1;
  }
  axi_rst_cycles = axi_rst_n ? 0 : axi_rst_cycles + 1;
  if (budget && cycle >= budget && !watchdog_fired) {
    watchdog_fired = true;
    error("watchdog: the run exceeded its budget of %" PRIu64 " cycles", budget);
  }
}

void Tb::steps(unsigned n) {
  for (unsigned i = 0; i < n && !watchdog_fired; i++) step();
}

bool Tb::run_until(const std::function<bool()> &cond, uint64_t limit, const char *what) {
  uint64_t end = cycle + limit;
  while (!cond()) {
    if (watchdog_fired) return false;
    if (cycle >= end) {
      error("timeout after %" PRIu64 " cycles waiting for %s", limit, what);
      return false;
    }
    step();
  }
  return true;
}

bool Tb::wait_ops(const std::vector<LiteOpP> &ops, const char *what) {
  return run_until(
      [&] {
        for (auto &op : ops)
          if (!op->done) return false;
        return true;
      },
      kRegTimeout + 40 * ops.size(), what);
}

uint32_t Tb::reg_read(unsigned c, uint32_t offset, uint32_t *resp) {
  LiteOpP op = lite[c]->read(offset);
  wait_ops({op}, "a register read");
  if (resp) *resp = op->done ? op->resp : 0xFFFFFFFFu;
  return op->rdata;
}

uint32_t Tb::reg_write(unsigned c, uint32_t offset, uint32_t value) {
  LiteOpP op = lite[c]->write(offset, value);
  wait_ops({op}, "a register write");
  return op->done ? op->resp : 0xFFFFFFFFu;
}

std::map<std::string, Scenario> &scenarios() {
  static std::map<std::string, Scenario> table;
  return table;
}

namespace {

std::vector<uint32_t> read_image(const std::string &path) {
  std::vector<uint32_t> words;
  std::ifstream in(path, std::ios::binary);
  if (!in) return words;
  std::vector<char> bytes((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
  bytes.resize((bytes.size() + 3) & ~size_t(3), 0);
  for (size_t i = 0; i < bytes.size(); i += 4) {
    uint32_t w;
    memcpy(&w, &bytes[i], 4);
    words.push_back(w);
  }
  return words;
}

}  // namespace

// one register access in every listed cluster at once
void each_write(Tb &tb, uint32_t clusters, uint32_t offset, uint32_t value) {
  std::vector<LiteOpP> ops;
  for (unsigned c = 0; c < kClusters; c++)
    if ((clusters >> c) & 1) ops.push_back(tb.lite[c]->write(offset, value));
  tb.wait_ops(ops, "register writes");
  for (auto &op : ops)
    if (op->resp != kRespOkay) tb.error("write of %#x at %#x answered %u", op->data, op->addr, op->resp);
}

bool wait_memory(Tb &tb, unsigned c) {
  uint64_t start = tb.cycle;
  while (tb.cycle - start < 60000 && !tb.watchdog_fired) {
    if (tb.reg_read(c, REG_MEM_STATUS) & 1) return true;
    tb.steps(32);
  }
  tb.error("cluster %u: MEM_STATUS[0] never set", c);
  return false;
}

namespace {

// the memory of cluster c straight through its bank macros, after its power-up sweep
bool direct_load(Tb &tb, unsigned c, const std::vector<uint32_t> &words) {
  int found = -1;
  for (unsigned i = 0; i < alp::bank::clusters(); i++)
    if (alp::bank::cluster_path(i).find("g_cluster[" + std::to_string(c) + "]") != std::string::npos) found = (int)i;
  if (found < 0) {
    tb.error("cluster %u: no bank macros found", c);
    return false;
  }
  if (!tb.rst_n[c] || !(tb.reg_read(c, REG_MEM_STATUS) & ALP_MEM_STATUS_READY)) {
    tb.error("cluster %u: direct load before the power-up sweep has finished", c);
    return false;
  }
  alp::bank::Map map;
  map.banks = (tb.reg_read(c, REG_CONFIG) >> ALP_CONFIG_BANKS_SHIFT) & ALP_CONFIG_FIELD_MASK;
  map.bank_rows = kBankBytes / ALP_ROW_BYTES;
  map.bank_defect = (uint8_t)tb.reg_read(c, REG_BANK_DEFECT);
  std::string why = alp::bank::check((unsigned)found, map);
  if (!why.empty()) {
    tb.error("cluster %u: %s", c, why.c_str());
    return false;
  }
  if (alp::bank::write((unsigned)found, map, 0, words)) tb.error("cluster %u: the image met uncorrectable words", c);

  int instance = alp::scoreboard::instance_by_cluster(y_of(c) * 4 + x_of(c));
  if (instance < 0) tb.error("cluster %u: no scoreboard instance", c);
  for (size_t i = 0; i < words.size() && instance >= 0; i++) {
    unsigned half = (4 * i) & 4;
    alp::scoreboard::loaded((unsigned)instance, (uint32_t)(4 * i) & ~7u, uint64_t{words[i]} << (8 * half),
                            (uint8_t)(0xF << half));
  }
  for (size_t i = 0; i < words.size(); i++) {
    alp::bank::Word w = alp::bank::read((unsigned)found, map, (uint32_t)(4 * i));
    if (w.uncorrectable || w.poison || w.value != words[i]) {
      tb.error("cluster %u: image word at %#zx reads %#x straight from the banks%s, loaded %#x", c, 4 * i, w.value,
               w.uncorrectable || w.poison ? " (uncorrectable)" : "", words[i]);
      return false;
    }
  }
  return tb.errors == 0;
}

}  // namespace

bool load_image(Tb &tb, uint32_t clusters, const std::vector<uint32_t> &words) {
  if (!tb.window_load) {
    for (unsigned c = 0; c < kClusters; c++)
      if (((clusters >> c) & 1) && !direct_load(tb, c, words)) return false;
    return true;
  }

  std::vector<LiteOpP> ops;
  for (size_t i = 0; i < words.size(); i++)
    for (unsigned c = 0; c < kClusters; c++)
      if ((clusters >> c) & 1) ops.push_back(tb.lite[c]->write(kWindowBit | (uint32_t)(4 * i), words[i]));
  if (!tb.run_until(
          [&] {
            for (auto &l : tb.lite)
              if (!l->idle()) return false;
            return true;
          },
          60 * words.size() + 2000, "the image load"))
    return false;
  for (auto &op : ops)
    if (op->resp != kRespOkay) {
      tb.error("window write at %#x answered %u", op->addr, op->resp);
      return false;
    }

  // both ends of the image read back
  std::vector<std::pair<size_t, LiteOpP>> reads;
  size_t n = words.size();
  for (size_t i = 0; i < n; i++) {
    if (i == 16 && n > 32) i = n - 16;
    for (unsigned c = 0; c < kClusters; c++)
      if ((clusters >> c) & 1) reads.push_back({i, tb.lite[c]->read(kWindowBit | (uint32_t)(4 * i))});
  }
  std::vector<LiteOpP> all;
  for (auto &r : reads) all.push_back(r.second);
  tb.wait_ops(all, "the image read-back");
  for (auto &r : reads)
    if (r.second->resp != kRespOkay || r.second->rdata != words[r.first]) {
      tb.error("image word at %#zx reads %#x resp %u, loaded %#x", 4 * r.first, r.second->rdata, r.second->resp,
               words[r.first]);
      return false;
    }
  return true;
}

// fabric and every cluster reset together, then each cluster identified,
// its memory swept, its barrier scope set and the program loaded
bool boot(Tb &tb, const std::vector<uint32_t> &image, const uint32_t scope[kClusters]) {
  tb.axi_rst_n = false;
  for (auto &r : tb.rst_n) r = false;
  tb.steps(2);
  tb.checking = true;
  tb.steps(6);
  tb.axi_rst_n = true;
  tb.fabric_release_cycle = tb.cycle;
  tb.step();
  for (auto &r : tb.rst_n) r = true;
  tb.step();

  std::vector<LiteOpP> ids, configs;
  for (unsigned c = 0; c < kClusters; c++) {
    ids.push_back(tb.lite[c]->read(REG_ID));
    configs.push_back(tb.lite[c]->read(REG_CONFIG));
  }
  tb.wait_ops(ids, "ID reads");
  tb.wait_ops(configs, "CONFIG reads");
  for (unsigned c = 0; c < kClusters; c++) {
    uint32_t expect = 2 | 2 << 4 | 2 << 8 | (y_of(c) << 2 | x_of(c)) << 12;
    if (ids[c]->rdata != kMagic || ids[c]->resp != kRespOkay)
      tb.error("cluster %u: ID reads %#x resp %u", c, ids[c]->rdata, ids[c]->resp);
    if ((configs[c]->rdata & 0xFFFF) != expect)
      tb.error("cluster %u: CONFIG reads %#x, expected %#x", c, configs[c]->rdata, expect);
  }
  for (unsigned c = 0; c < kClusters; c++)
    if (!wait_memory(tb, c)) return false;
  for (unsigned c = 0; c < kClusters; c++) {
    each_write(tb, 1u << c, REG_BAR_SCOPE, scope[c]);
    if (tb.reg_read(c, REG_BAR_SCOPE) != scope[c]) tb.error("cluster %u: BAR_SCOPE does not read back", c);
  }
  each_write(tb, 0xF, REG_BAR_PRESET, kPreset);
  if (!load_image(tb, 0xF, image)) return false;
  tb.note("four clusters booted, %zu words loaded into each", image.size());
  return tb.errors == 0;
}

void start(Tb &tb, uint32_t clusters) {
  for (unsigned c = 0; c < kClusters; c++)
    if ((clusters >> c) & 1) tb.monitor.restart(c, kPreset);
  each_write(tb, clusters, REG_RUN_START, kAllThreads);
  tb.note("threads started in clusters %#x", clusters);
}

// mailboxes of the listed clusters, polled until every thread has passed
bool wait_pass(Tb &tb, uint32_t clusters, uint64_t limit) {
  uint32_t passed[kClusters] = {};
  uint64_t start_cycle = tb.cycle;
  auto done = [&] {
    for (unsigned c = 0; c < kClusters; c++)
      if (((clusters >> c) & 1) && passed[c] != kAllThreads) return false;
    return true;
  };
  while (!done()) {
    if (tb.watchdog_fired) return false;
    if (tb.cycle - start_cycle > limit) {
      tb.error("threads still running after %" PRIu64 " cycles: %#x %#x %#x %#x", limit, passed[0], passed[1],
               passed[2], passed[3]);
      return false;
    }
    std::vector<std::tuple<unsigned, unsigned, LiteOpP>> polls;
    std::vector<LiteOpP> ops;
    for (unsigned c = 0; c < kClusters; c++) {
      if (!((clusters >> c) & 1)) continue;
      for (unsigned t = 0; t < kThreads; t++)
        if (!((passed[c] >> t) & 1)) {
          polls.push_back({c, t, tb.lite[c]->read(REG_MAILBOX + 4 * t)});
          ops.push_back(std::get<2>(polls.back()));
        }
    }
    tb.wait_ops(ops, "mailbox polls");
    for (auto &p : polls) {
      unsigned c = std::get<0>(p), t = std::get<1>(p);
      uint32_t v = std::get<2>(p)->rdata;
      if (v == kPass) {
        passed[c] |= 1u << t;
      } else if ((v & kFailMask) == kFail || v != 0) {
        tb.error("cluster %u thread %u reported %#x", c, t, v);
        return false;
      }
    }
    tb.steps(64);
  }
  tb.note("every thread of clusters %#x passed", clusters);
  return true;
}

void stop(Tb &tb, uint32_t clusters) {
  each_write(tb, clusters, REG_RUN_STOP, kAllThreads);
  for (unsigned c = 0; c < kClusters; c++) {
    if (!((clusters >> c) & 1)) continue;
    tb.run_until([&] { return (tb.reg_read(c, REG_STOPPED) & kAllThreads) == kAllThreads; }, 20000,
                 "the threads to stop");
  }
}

void participate(Tb &tb, unsigned barrier, uint32_t clusters, bool global) {
  for (unsigned c = 0; c < kClusters; c++)
    tb.monitor.participate(barrier, c, ((clusters >> c) & 1) ? kAllThreads : 0, global);
}

namespace {

// the release lies between the last read that still showed the phase and the
// first that showed it released
void report_release(Tb &tb, const Monitor::Figure &f, const char *what, unsigned episodes) {
  if (f.episodes != episodes) tb.error("%s: %u complete episodes measured, expected %u", what, f.episodes, episodes);
  if (f.high < 0) return;
  printf("release %s: %d cycles (no less than %d) over %u episodes\n", what, f.high, f.low, f.episodes);
  printf("release %s worst: %s\n", what, f.worst.c_str());
}

constexpr unsigned kGlobalRounds = 16;
constexpr unsigned kResetRounds = 12;

// the one scenario that boots through the memory window
int scenario_global(Tb &tb, const std::vector<uint32_t> &image) {
  const uint32_t scope[kClusters] = {1, 1, 1, 1};
  tb.window_load = true;
  if (!boot(tb, image, scope)) return 1;
  participate(tb, 0, 0xF, true);
  start(tb, 0xF);
  wait_pass(tb, 0xF, 400000);
  stop(tb, 0xF);
  tb.monitor.finish();
  report_release(tb, tb.monitor.global_release, "global", kGlobalRounds);
  for (auto &entry : tb.monitor.global_by_last_cluster)
    printf("release global, last arrival in (%u,%u): %d cycles (no less than %d) over %u episodes\n",
           x_of(entry.first), y_of(entry.first), entry.second.high, entry.second.low, entry.second.episodes);
  return tb.errors ? 1 : 0;
}

// clusters 0 to 2 run local rounds of barrier 1 at their own pace while
// cluster 3 sits stopped with every current bit preset to 1
int scenario_local(Tb &tb, const std::vector<uint32_t> &image) {
  const uint32_t scope[kClusters] = {1, 1, 1, 1};
  if (!boot(tb, image, scope)) return 1;
  participate(tb, 1, 0x7, false);
  start(tb, 0x7);
  wait_pass(tb, 0x7, 300000);
  stop(tb, 0x7);
  tb.monitor.finish();
  report_release(tb, tb.monitor.local_release, "local", 6 + 9 + 12);
  if (tb.monitor.global_release.episodes) tb.error("local: a global episode was seen");
  return tb.errors ? 1 : 0;
}

}  // namespace

void reset_cluster(Tb &tb, unsigned c, unsigned cycles) {
  tb.note("cluster (%u,%u) reset for %u cycles", x_of(c), y_of(c), cycles);
  tb.rst_n[c] = false;
  tb.steps(cycles);
  tb.rst_n[c] = true;
}

namespace {

// (1,1) has not arrived when it is reset: the others must stay at the barrier,
// and it completes once (1,1) is preset and started again
int scenario_reset_waiting(Tb &tb, const std::vector<uint32_t> &image) {
  const unsigned late = 3;
  const uint32_t scope[kClusters] = {1, 1, 1, 1};
  if (!boot(tb, image, scope)) return 1;
  participate(tb, 0, 0xF, true);
  start(tb, 0x7);
  if (!tb.run_until(
          [&] {
            for (unsigned c = 0; c < 3; c++)
              if (tb.monitor.arrived(0, c, 0) != kThreads) return false;
            return true;
          },
          20000, "the arrival of clusters (0,0), (1,0) and (0,1)"))
    return 1;
  tb.note("24 threads wait at phase 0, cluster (1,1) has not arrived");
  tb.steps(40);
  if (tb.monitor.released_reads(0)) tb.error("reset: barrier released before cluster (1,1) arrived");

  // an ID read waits at the port through the reset and meets its first cycle
  tb.note("cluster (1,1) reset for %u cycles", kClusterReset);
  tb.rst_n[late] = false;
  tb.steps(kClusterReset);
  LiteOpP probe = tb.lite[late]->read(REG_ID);
  tb.steps(4);
  if (probe->accepted) tb.error("reset: (1,1) accepted a read while in reset");
  if (!get_bits(tb.dut->i_lite_arvalid, late, 1)) tb.error("reset: probe read not presented at the reset release");
  tb.rst_n[late] = true;
  tb.wait_ops({probe}, "the first read after the reset");
  if (probe->resp != kRespOkay || probe->rdata != kMagic)
    tb.error("reset: first read after the reset of (1,1) gave %#x resp %u", probe->rdata, probe->resp);
  tb.steps(3000);
  if (tb.monitor.released_reads(0)) tb.error("reset: barrier released after the reset of cluster (1,1)");

  // rejoin: memory swept, program reloaded, scope set, mbar preset
  if (!wait_memory(tb, late)) return 1;
  if ((tb.reg_read(late, REG_STOPPED) & kAllThreads) != kAllThreads) tb.error("reset: (1,1) threads not stopped");
  if (!load_image(tb, 1u << late, image)) return 1;
  each_write(tb, 1u << late, REG_BAR_SCOPE, 1);
  each_write(tb, 1u << late, REG_BAR_PRESET, kPreset);
  tb.steps(300);
  if (tb.monitor.released_reads(0)) tb.error("reset: barrier released by the preset of cluster (1,1)");
  tb.note("cluster (1,1) preset, %u releases so far", tb.monitor.released_reads(0));
  start(tb, 1u << late);
  wait_pass(tb, 0xF, 400000);
  stop(tb, 0xF);
  tb.monitor.finish();
  report_release(tb, tb.monitor.global_release, "global after rejoin", kResetRounds);
  return tb.errors ? 1 : 0;
}

// (1,1) has arrived at phase 1 when it is reset: phase 1 must still release,
// phase 2 must wait for it, and it joins again at phase 2 after its preset
int scenario_reset_arrived(Tb &tb, const std::vector<uint32_t> &image) {
  const unsigned late = 3, root = 0, join_phase = 2;
  const uint32_t scope[kClusters] = {1, 1, 1, 1};
  if (!boot(tb, image, scope)) return 1;
  participate(tb, 0, 0xF, true);
  start(tb, 0xF);
  if (!tb.run_until(
          [&] { return tb.monitor.arrived(0, late, 1) == kThreads && tb.monitor.arrived(0, root, 1) == 0; },
          20000, "(1,1) arrived at phase 1 and (0,0) not"))
    return 1;

  // an arrival reaches the contribution three cycles after its write, and the
  // reset must come later than that to find (1,1) arrived
  tb.steps(kArrivalSettle);
  if (tb.monitor.arrived(0, root, 1)) tb.error("reset: (0,0) arrived before the reset of (1,1)");
  unsigned before = tb.monitor.released_reads(0);
  reset_cluster(tb, late, kClusterReset);

  auto others_at = [&](unsigned phase) {
    for (unsigned c = 0; c < 3; c++)
      if (tb.monitor.arrived(0, c, phase) != kThreads) return false;
    return true;
  };
  if (!tb.run_until([&] { return others_at(join_phase); }, 20000, "the others' arrival at phase 2")) return 1;
  unsigned released = tb.monitor.released_reads(0) - before;
  tb.note("%u threads passed phase 1 without (1,1), all 24 wait at phase 2", released);
  if (released < 3 * kThreads) tb.error("reset: phase 1 not released for every thread after (1,1) had arrived");
  before = tb.monitor.released_reads(0);
  tb.steps(3000);
  if (tb.monitor.released_reads(0) != before) tb.error("reset: phase 2 released without (1,1)");

  if (!wait_memory(tb, late)) return 1;
  if (!load_image(tb, 1u << late, image)) return 1;
  each_write(tb, 1u << late, REG_BAR_SCOPE, 1);
  each_write(tb, 1u << late, REG_MAILBOX + 4 * kPhaseMailbox, join_phase);
  each_write(tb, 1u << late, REG_BAR_PRESET, kPreset);
  tb.steps(300);
  if (tb.monitor.released_reads(0) != before) tb.error("reset: phase 2 released by the preset of (1,1)");
  start(tb, 1u << late);
  wait_pass(tb, 0xF, 400000);
  stop(tb, 0xF);
  tb.monitor.finish();
  report_release(tb, tb.monitor.global_release, "global after an arrived reset", kResetRounds - 1);
  return tb.errors ? 1 : 0;
}

// (0,1) takes no part and forwards for (1,1), and it is reset after (1,1) has
// arrived at a phase
int scenario_reset_forwarder(Tb &tb, const std::vector<uint32_t> &image) {
  const unsigned forwarder = 2, child = 3, root = 0;
  const uint32_t scope[kClusters] = {1, 1, 0, 1};
  const uint32_t members = 0xB;
  if (!boot(tb, image, scope)) return 1;
  participate(tb, 0, members, true);
  start(tb, members);

  // the long reset starts before (0,0) arrives and spans several releases,
  // the short one starts on its arrival and covers the release
  struct Pulse {
    unsigned phase;
    unsigned cycles;
    bool root_arrived;
  };
  const Pulse pulses[] = {{2, 1500, false}, {8, kClusterReset, true}};
  for (const Pulse &pulse : pulses) {
    if (!tb.run_until(
            [&] {
              unsigned root_in = tb.monitor.arrived(0, root, pulse.phase);
              return tb.monitor.arrived(0, child, pulse.phase) == kThreads &&
                     (pulse.root_arrived ? root_in == kThreads : root_in == 0);
            },
            40000, "(1,1) arrived at the chosen phase"))
      return 1;
    unsigned before = tb.monitor.released_reads(0);
    reset_cluster(tb, forwarder, pulse.cycles);
    unsigned during = tb.monitor.released_reads(0) - before;
    tb.note("%u threads saw a release while (0,1) was in reset", during);
    if (during == 0) tb.error("reset: no release while the forwarder was in reset");
  }
  wait_pass(tb, members, 400000);
  stop(tb, members);
  tb.monitor.finish();
  report_release(tb, tb.monitor.global_release, "global through a reset forwarder", kResetRounds);
  return tb.errors ? 1 : 0;
}

ScenarioEntry global_entry("global", scenario_global);
ScenarioEntry local_entry("local", scenario_local);
ScenarioEntry reset_waiting_entry("reset_waiting", scenario_reset_waiting);
ScenarioEntry reset_arrived_entry("reset_arrived", scenario_reset_arrived);
ScenarioEntry reset_forwarder_entry("reset_forwarder", scenario_reset_forwarder);

}  // namespace

}  // namespace mesh

int main(int argc, char **argv) {
  using namespace mesh;
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  std::string scenario = plusarg_str("scenario", "global");
  Tb tb(ctx.get(), plusarg_u64("seed", 1));
  tb.budget = plusarg_u64("max_cycles", 1000000);

  tb.dut->i_clk = 0;
  tb.dut->eval();
  tb.monitor.attach();
  scoreboard_attach(tb);
  for (unsigned c = 0; c < kClusters; c++)
    if (tb.monitor.harts_in(c) != kThreads)
      tb.error("trace: %u thread scopes in cluster %u, expected %u", tb.monitor.harts_in(c), c, kThreads);

  std::string path = plusarg_str("image", "");
  std::vector<uint32_t> image = read_image(path);
  int rc = 1;
  if (image.empty())
    tb.error("no program image (+image=%s)", path.c_str());
  else if (scenarios().count(scenario))
    rc = scenarios()[scenario](tb, image);
  else
    tb.error("unknown scenario %s", scenario.c_str());
  tb.packets.finish();
  scoreboard_finish(tb);
  if (tb.errors) rc = 1;
  printf("%s top2x2-%s after %" PRIu64 " cycles (%d errors)\n", rc ? "FAIL" : "PASS", scenario.c_str(), tb.cycle,
         tb.errors);
  return rc;
}
