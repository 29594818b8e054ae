#ifndef ALP_TOP2X2_TB_H
#define ALP_TOP2X2_TB_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "../../sw/alp_regs.h"
#include "Valp_top2x2.h"
#include "verilated.h"

namespace mesh {

constexpr unsigned kMeshW = 2;
constexpr unsigned kMeshH = 2;
constexpr unsigned kClusters = kMeshW * kMeshH;
constexpr unsigned kDirs = 4;
// cycles from a cluster's i_rst_n to its units' reset
constexpr unsigned kResetLatency = 2;
constexpr unsigned kThreads = 8;
constexpr unsigned kBarriers = 4;

constexpr uint32_t kWindowBit = ALP_LITE_WINDOW;
constexpr uint32_t kRespOkay = 0;

enum Reg : uint32_t {
  REG_ID = ALP_REG_ID,
  REG_CONFIG = ALP_REG_CONFIG,
  REG_MEM_STATUS = ALP_REG_MEM_STATUS,
  REG_RUN_START = ALP_REG_RUN_START,
  REG_RUN_STOP = ALP_REG_RUN_STOP,
  REG_STOPPED = ALP_REG_STOPPED,
  REG_BANK_DEFECT = ALP_REG_BANK_DEFECT,
  REG_BAR_SCOPE = ALP_REG_BAR_SCOPE,
  REG_BAR_PRESET = ALP_REG_BAR_PRESET,
  REG_MAILBOX = ALP_REG_MAILBOX(0),
};

// bit fields of the wrapper's packed per-cluster ports
template <typename T>
uint64_t get_bits(const T &v, unsigned lsb, unsigned width) {
  uint64_t word = (uint64_t)v >> lsb;
  return width >= 64 ? word : word & ((1ull << width) - 1);
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N> &v, unsigned lsb, unsigned width) {
  uint64_t out = 0;
  for (unsigned b = 0; b < width; b++) out |= (uint64_t)((v[(lsb + b) / 32] >> ((lsb + b) % 32)) & 1) << b;
  return out;
}

template <typename T>
void set_bits(T &v, unsigned lsb, unsigned width, uint64_t value) {
  uint64_t mask = (width >= 64 ? ~0ull : (1ull << width) - 1) << lsb;
  v = (T)(((uint64_t)v & ~mask) | ((value << lsb) & mask));
}

template <std::size_t N>
void set_bits(VlWide<N> &v, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned b = 0; b < width; b++) {
    unsigned bit = lsb + b;
    uint32_t m = 1u << (bit % 32);
    if ((value >> b) & 1)
      v[bit / 32] |= m;
    else
      v[bit / 32] &= ~m;
  }
}

class Tb;

struct LiteOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  bool aw_done = false;
  bool w_done = false;
  bool accepted = false;
  bool done = false;
  uint32_t rdata = 0;
  uint32_t resp = 0;
};
using LiteOpP = std::shared_ptr<LiteOp>;

// AXI4-Lite master of one cluster, with random VALID delays and READY
class Lite {
 public:
  Lite(Tb &tb, unsigned cluster) : tb_(tb), c_(cluster) {}
  LiteOpP write(uint32_t addr, uint32_t data);
  LiteOpP read(uint32_t addr);
  void drive();
  void sample();
  void commit();
  bool idle() const;

 private:
  void start_next();
  Tb &tb_;
  unsigned c_;
  std::deque<LiteOpP> pending_, wait_b_, wait_r_;
  LiteOpP wr_, rd_;
  unsigned wr_delay_ = 0, rd_delay_ = 0;
  bool bready_ = false, rready_ = false;
  bool fire_aw_ = false, fire_w_ = false, fire_ar_ = false, fire_b_ = false, fire_r_ = false;
  bool hold_b_ = false, hold_r_ = false;
  uint32_t last_bresp_ = 0, last_rresp_ = 0, last_rdata_ = 0;
};

// retire trace of every thread of the four clusters, with the barrier invariant
class Monitor {
 public:
  explicit Monitor(Tb &tb) : tb_(tb) {}
  bool attach();
  void sample();
  void participate(unsigned barrier, unsigned cluster, uint32_t threads, bool global);
  void restart(unsigned cluster, uint8_t preset);
  void restart_barrier(unsigned barrier);
  unsigned arrived(unsigned barrier, unsigned cluster, unsigned phase) const;
  unsigned released_reads(unsigned barrier) const;
  void finish();
  unsigned harts_in(unsigned cluster) const;

  struct Figure {
    int high = -1;
    int low = -1;
    unsigned episodes = 0;
    std::string worst;
  };
  Figure global_release, local_release;
  std::map<unsigned, Figure> global_by_last_cluster;

 private:
  struct Signal {
    void *data = nullptr;
    int vltype = 0;
    uint64_t bits(unsigned lsb, unsigned width) const;
  };
  struct Hart {
    std::string scope;
    unsigned cluster = 0;
    int thread = -1;
    Signal retire_valid, retire_insn, retire_trap;
    Signal wb_valid, wb_rd, wb_fp, wb_data;
    uint64_t x[32] = {};
    uint64_t mbar = 0;
    unsigned arrivals[kBarriers] = {};
    bool waiting[kBarriers] = {};
    uint64_t last_unreleased_read[kBarriers] = {};
  };
  struct Episode {
    uint64_t last_arrival = 0;
    unsigned last_cluster = 0;
    unsigned arrived = 0;
    std::map<unsigned, std::pair<uint64_t, uint64_t>> seen;
  };
  bool member(unsigned barrier, const Hart &h) const;
  int group(unsigned barrier, const Hart &h) const;
  unsigned members(unsigned barrier, int group) const;
  void barrier_write(Hart &h, uint64_t value);
  void barrier_read(Hart &h, uint64_t value);
  static unsigned key(const Hart &h) { return h.cluster * 32 + (unsigned)h.thread; }
  Tb &tb_;
  std::vector<Hart> harts_;
  uint32_t participants_[kBarriers][kClusters] = {};
  bool global_[kBarriers] = {};
  std::map<std::tuple<unsigned, int, unsigned>, Episode> episodes_;
  unsigned released_[kBarriers] = {};
};

// Every packet on the inner links, followed from the cluster that sends it to the one it is
// for. A head that leaves a cluster and did not arrive there in transit was sent by that
// cluster. A request or line write is open from its arrival at its target until the target
// sends an answer with the same return fields, which must come exactly once and reach the
// requester, so that the requests that entered their target and the answers that entered
// their requester end equal in number.
class Packets {
 public:
  struct Answer {
    unsigned target = 0;
    unsigned requester = 0;
    unsigned kind = 0;
    unsigned op = 0;
    bool ack = false;
    bool poison = false;
    bool err = false;
    uint64_t arrived = 0;
    uint64_t answered = 0;
  };
  explicit Packets(Tb &tb) : tb_(tb) {}
  void sample();
  void finish();
  // cycles in which a request or line write crossed cluster c on its way to another one
  const std::vector<uint64_t> &crossings(unsigned c) const { return crossings_[c]; }
  std::function<void(const Answer &)> on_answer;
  unsigned answers[kClusters] = {};
  unsigned errors[kClusters] = {};

 private:
  struct Open {
    unsigned requester = 0;
    unsigned op = 0;
    uint64_t cycle = 0;
  };
  using Content = std::tuple<uint64_t, uint64_t, unsigned>;
  Tb &tb_;
  std::multiset<Content> transit_[kClusters];
  std::multimap<uint64_t, Open> flying_, open_[kClusters], returning_;
  std::vector<uint64_t> crossings_[kClusters];
  uint64_t sent_ = 0, arrived_ = 0, answered_ = 0, delivered_ = 0, forwarded_ = 0, dropped_ = 0;
  bool finished_ = false;
};

// a scenario's hooks into the packet monitor and the samplers, taken off when it returns
struct Hooks {
  explicit Hooks(Tb &tb) : tb(tb) {}
  ~Hooks();
  Tb &tb;
};

class Tb {
 public:
  Tb(VerilatedContext *ctx, uint64_t seed);
  ~Tb();
  void step();
  void steps(unsigned n);
  bool run_until(const std::function<bool()> &cond, uint64_t limit, const char *what);
  bool wait_ops(const std::vector<LiteOpP> &ops, const char *what);
  void error(const char *fmt, ...) __attribute__((format(printf, 2, 3)));
  void note(const char *fmt, ...) __attribute__((format(printf, 2, 3)));
  uint32_t reg_read(unsigned c, uint32_t offset, uint32_t *resp = nullptr);
  uint32_t reg_write(unsigned c, uint32_t offset, uint32_t value);
  unsigned rnd(unsigned n) { return n ? (unsigned)(rng() % n) : 0; }
  bool checking = false;
  bool links_checked = false;
  // image loads go through the window, or else straight to the bank macros
  bool window_load = false;

  VerilatedContext *ctx;
  Valp_top2x2 *dut;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  uint64_t budget = 0;
  bool watchdog_fired = false;
  int errors = 0;
  bool axi_rst_n = false;
  bool rst_n[kClusters] = {};
  // a cluster's reset as its units see it, two cycles after its i_rst_n (the reset latency)
  bool unit_rst_n[kClusters] = {true, true, true, true};
  uint64_t rst_history[kClusters] = {~0ull, ~0ull, ~0ull, ~0ull};
  unsigned rst_cycles[kClusters] = {};
  // a cluster's mesh fabric reset, from a reset of both, seen with the same latency
  bool mesh_rst_n[kClusters] = {true, true, true, true};
  uint64_t both_history[kClusters] = {~0ull, ~0ull, ~0ull, ~0ull};
  unsigned mesh_rst_cycles[kClusters] = {};
  uint32_t mesh_link_up = 0;
  bool mesh_links_up = false;
  // every reset has been released once: a reset of both is then the reset of the whole mesh,
  // which a scenario never applies again
  bool all_released = false;
  bool both_reported = false;
  unsigned axi_rst_cycles = 0;
  uint64_t fabric_release_cycle = 0;
  uint32_t bar_link_seen = 0;
  std::vector<std::unique_ptr<Lite>> lite;
  Monitor monitor;
  Packets packets{*this};
  // drivers of a scenario: sample after the falling edge, commit after the rising edge
  std::vector<std::function<void()>> samplers, committers;
};

uint64_t plusarg_u64(const char *name, uint64_t dflt);
std::string plusarg_str(const char *name, const std::string &dflt);

// scenarios of other files, by the name that +scenario gives
using Scenario = std::function<int(Tb &, const std::vector<uint32_t> &)>;
std::map<std::string, Scenario> &scenarios();
struct ScenarioEntry {
  ScenarioEntry(const std::string &name, Scenario fn) { scenarios()[name] = std::move(fn); }
};

// steps of the program flow
void each_write(Tb &tb, uint32_t clusters, uint32_t offset, uint32_t value);
bool wait_memory(Tb &tb, unsigned c);
bool load_image(Tb &tb, uint32_t clusters, const std::vector<uint32_t> &words);
bool boot(Tb &tb, const std::vector<uint32_t> &image, const uint32_t scope[kClusters]);
void start(Tb &tb, uint32_t clusters);
bool wait_pass(Tb &tb, uint32_t clusters, uint64_t limit);
void stop(Tb &tb, uint32_t clusters);
void reset_cluster(Tb &tb, unsigned c, unsigned cycles);

// the reference model at the slices and the control block of every cluster
void scoreboard_attach(Tb &tb);
void scoreboard_finish(Tb &tb);

}  // namespace mesh

#endif
