#ifndef ALP_TB_H
#define ALP_TB_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../sw/alp_regs.h"
#include "Valp_cluster.h"
#include "verilated.h"

namespace alp {

constexpr uint32_t kClusterMagic = ALP_ID_VALUE;
constexpr uint32_t kWindowBit = ALP_LITE_WINDOW;
constexpr uint32_t kRespOkay = 0;
constexpr uint32_t kRespSlverr = 2;
constexpr uint64_t kLocalBase = ALP_LOCAL_BASE;
// cycles from i_rst_n at the port to the units' own reset
constexpr unsigned kResetLatency = 2;

// control register offsets, from the header that software is given
enum Reg : uint32_t {
  REG_ID = ALP_REG_ID,
  REG_CONFIG = ALP_REG_CONFIG,
  REG_BOOT_PC = ALP_REG_BOOT_PC,
  REG_MEM_STATUS = ALP_REG_MEM_STATUS,
  REG_RUN_START = ALP_REG_RUN_START,
  REG_RUN_STOP = ALP_REG_RUN_STOP,
  REG_RUNNING = ALP_REG_RUNNING,
  REG_STOPPED = ALP_REG_STOPPED,
  REG_MSIP_SET = ALP_REG_MSIP_SET,
  REG_MSIP_CLEAR = ALP_REG_MSIP_CLEAR,
  REG_MSIP = ALP_REG_MSIP,
  REG_BANK_DEFECT = ALP_REG_BANK_DEFECT,
  REG_QUAD_DEFECT = ALP_REG_QUAD_DEFECT,
  REG_MEM_SIZE = ALP_REG_MEM_SIZE,
  REG_SLICE_SUBST = ALP_REG_SLICE_SUBST,
  REG_BAR_SCOPE = ALP_REG_BAR_SCOPE,
  REG_BAR_PRESET = ALP_REG_BAR_PRESET,
  REG_TICK_PERIOD = ALP_REG_TICK_PERIOD,
  REG_IRQ_ENABLE = ALP_REG_IRQ_ENABLE,
  REG_IRQ_STATUS = ALP_REG_IRQ_STATUS,
  REG_ERR_CORRECTED = ALP_REG_ERR_CORRECTED,
  REG_ERR_UNCORRECTED = ALP_REG_ERR_UNCORRECTED,
  REG_ERR_TAG = ALP_REG_ERR_TAG,
  REG_ERR_MESH = ALP_REG_ERR_MESH,
  REG_ERR_AXI = ALP_REG_ERR_AXI,
  REG_ERR_ACCESS = ALP_REG_ERR_ACCESS,
  REG_BLK_CMD_LO = ALP_REG_BLK_CMD_LO,
  REG_BLK_CMD_HI = ALP_REG_BLK_CMD_HI,
  REG_BLK_STATUS = ALP_REG_BLK_STATUS,
  REG_BLK_DONE = ALP_REG_BLK_DONE,
  REG_BLK_ERROR = ALP_REG_BLK_ERROR,
  REG_TRACE_CTRL = ALP_REG_TRACE_CTRL,
  REG_TRACE_MASK = ALP_REG_TRACE_MASK,
  REG_TRACE_STATUS = ALP_REG_TRACE_STATUS,
  REG_TRACE_WPTR = ALP_REG_TRACE_WPTR,
  REG_TRACE_LOST = ALP_REG_TRACE_LOST,
  REG_TRACE_RPTR = ALP_REG_TRACE_RPTR,
  REG_TRACE_DATA_LO = ALP_REG_TRACE_DATA_LO,
  REG_TRACE_DATA_HI = ALP_REG_TRACE_DATA_HI,
  REG_MAILBOX = ALP_REG_MAILBOX(0),
};

constexpr uint32_t kMailboxPass = ALP_MAILBOX_PASS;
constexpr uint32_t kMailboxFailMask = 0xFFFF0000;
constexpr uint32_t kMailboxFail = ALP_MAILBOX_FAIL(0);

// the upper word of a block command, as the register header encodes it
inline uint32_t block_command_hi(unsigned kind, uint32_t local, uint64_t far) {
  return (uint32_t)ALP_BLK_CMD_HI((uint32_t)kind, local, (uint32_t)(far >> 32));
}

// sizes of one build, as the specification gives them
struct Config {
  std::string name;
  unsigned quads;
  unsigned slices;
  unsigned banks;
  uint32_t bank_bytes;
  unsigned threads() const { return quads * 4; }
};

class Tb;

// AXI4-Lite master on the control port
struct LiteOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  bool aw_done = false;
  bool w_done = false;
  bool accepted = false;
  bool done = false;
  bool dropped = false;
  uint32_t rdata = 0;
  uint32_t resp = 0;
  uint64_t accept_cycle = 0;
  uint64_t shown_cycle = 0;
  uint64_t done_cycle = 0;
};
using LiteOpP = std::shared_ptr<LiteOp>;

class LiteDriver {
 public:
  explicit LiteDriver(Tb &tb) : tb_(tb) {}
  LiteOpP write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  LiteOpP read(uint32_t addr);
  void drive();
  void sample();
  void commit();
  void fabric_reset();
  bool idle() const;
  unsigned outstanding() const;
  unsigned max_outstanding = 4;
  // reads and writes may be open at once, as a host that orders neither may have them
  bool mixed = false;
  unsigned ready_percent = 80;
  unsigned valid_delay_max = 2;
  uint64_t accepted_total = 0;
  uint64_t answered_total = 0;

 private:
  void start_next();
  Tb &tb_;
  std::deque<LiteOpP> pending_;
  LiteOpP aw_, w_, ar_;
  unsigned aw_delay_ = 0, w_delay_ = 0, ar_delay_ = 0;
  std::deque<LiteOpP> wait_b_, wait_r_;
  bool bready_ = false, rready_ = false;
  bool fire_aw_ = false, fire_w_ = false, fire_ar_ = false, fire_b_ = false, fire_r_ = false;
  bool prev_bvalid_stall_ = false, prev_rvalid_stall_ = false;
  uint32_t prev_bresp_ = 0, prev_rresp_ = 0, prev_rdata_ = 0;
  uint32_t cur_bresp_ = 0, cur_rresp_ = 0, cur_rdata_ = 0;
};

// AXI4 slave memory on the master port: random delays, responses out of order across IDs,
// injected error responses and protocol checks
class AxiMemory {
 public:
  explicit AxiMemory(Tb &tb) : tb_(tb) {}
  void drive();
  void sample();
  void commit();
  void fabric_reset();
  uint8_t peek(uint64_t addr) const;
  void poke(uint64_t addr, uint8_t value) { mem_[addr] = value; }
  bool written(uint64_t addr) const { return mem_.count(addr) != 0; }
  uint64_t bursts_written = 0;
  uint64_t bursts_read = 0;
  // a burst that starts at an address of this map gets its response code (2 SLVERR, 3 DECERR),
  // on every beat of a read; others get one at random with the percentages below
  std::map<uint64_t, uint32_t> forced_resp;
  unsigned write_error_percent = 0;
  unsigned read_error_percent = 0;
  unsigned ready_percent = 70;
  unsigned response_delay_max = 24;
  unsigned beat_gap_max = 3;
  // a held channel takes or offers nothing until released; an offered response stays up
  bool hold_aw = false, hold_w = false, hold_ar = false, hold_b = false, hold_r = false;
  // performs a write when its response is taken, as a fabric that answers late does
  bool write_at_response = false;
  // write beats taken ahead of their address, at most; WREADY stays low at the limit
  unsigned early_beats_max = ~0u;
  bool idle() const;
  unsigned open_write_bursts() const { return (unsigned)aw_q_.size(); }
  unsigned early_beats() const { return (unsigned)w_early_.size(); }
  // beats taken, and beats that the taken write addresses ask for
  uint64_t write_beats = 0;
  uint64_t write_beats_addressed = 0;
  // start address, direction and response code of every burst answered with an error
  struct ErrorBurst {
    uint64_t addr;
    bool write;
    uint32_t resp;
    unsigned first_bad_beat;
  };
  std::vector<ErrorBurst> error_bursts;

 private:
  struct Burst {
    uint32_t id;
    uint64_t addr;
    unsigned len;
    unsigned size;
    unsigned beats_done = 0;
    uint64_t ready_cycle = 0;
    uint32_t resp = 0;
    unsigned first_bad_beat = 0;
    std::vector<std::pair<uint64_t, uint8_t>> staged;
  };
  uint32_t pick_resp(Burst &b, bool write);
  int pick_ready(const std::deque<Burst> &q) const;
  Tb &tb_;
  std::map<uint64_t, uint8_t> mem_;
  std::deque<Burst> aw_q_, b_q_, ar_q_;
  int b_cur_ = -1, r_cur_ = -1;
  std::deque<std::vector<uint32_t>> w_early_;
  bool awready_ = false, wready_ = false, arready_ = false;
  bool fire_aw_ = false, fire_w_ = false, fire_ar_ = false, fire_b_ = false, fire_r_ = false;
  bool b_valid_ = false, r_valid_ = false;
  struct Held {
    bool valid = false;
    std::vector<uint32_t> payload;
  } hold_aw_, hold_w_, hold_ar_;
};

class MeshWorld;

// mesh and barrier tree neighbors, and the port rules during reset. Links in
// live mode are flit-level models with credits and link-up (+mesh_live mask).
class Neighbors {
 public:
  enum class Mode { kDown, kUpNoCredit, kLive };
  explicit Neighbors(Tb &tb) : tb_(tb) {}
  void configure(uint32_t up_mask);
  void go_live(uint32_t live_mask);
  void drive();
  void check();
  Mode mode[4] = {Mode::kDown, Mode::kDown, Mode::kDown, Mode::kDown};
  uint64_t flits_seen = 0;
  // falls of the cluster's mesh link-up outputs, and those of them in a cluster reset alone
  uint64_t link_up_falls = 0;
  uint64_t link_up_falls_in_cluster_reset = 0;
  std::shared_ptr<MeshWorld> world;

 private:
  Tb &tb_;
  unsigned bar_link_up_ = 0;
  unsigned mesh_link_up_ = 0;
  // the neighbors' link-up of the last cycles, one byte per cycle
  uint64_t neighbor_up_history_ = 0;
};

// per-thread retire trace: commit logs and the invariants seen there
class RetireMonitor {
 public:
  explicit RetireMonitor(Tb &tb) : tb_(tb) {}
  bool attach();
  void sample();
  void set_participants(uint32_t mask, uint8_t preset);
  // a cluster reset loses the results still owed and the stores the checks knew
  void cluster_reset();
  void finish();
  void write_logs(const std::string &dir);
  unsigned threads_found() const { return (unsigned)harts_.size(); }
  uint64_t retired_total() const;
  // threads that have arrived at phase n of barrier k, and those of them that read its release
  unsigned arrived(unsigned k, unsigned n) const;
  unsigned released(unsigned k, unsigned n) const;
  int worst_barrier_release = -1;
  int worst_barrier_release_low = -1;
  unsigned barrier_episodes = 0;
  std::string worst_barrier_detail;
  bool keep_logs = false;
  bool order_check = true;
  uint64_t loads_checked = 0;

 private:
  struct Signal {
    void *data = nullptr;
    int vltype = 0;
    uint64_t bits(unsigned lsb, unsigned width) const;
  };
  // what a load must return, as far as the thread's own earlier stores tell
  struct Expect {
    bool check = false;
    uint64_t value = 0;
    uint64_t mask = 0;
    uint64_t pc = 0;
    uint64_t addr = 0;
  };
  struct Hart {
    std::string scope;
    int hart_id = -1;
    Signal retire_valid, retire_pc, retire_insn, retire_trap;
    Signal wb_valid, wb_rd, wb_fp, wb_data, wb_poison;
    uint64_t x[32] = {}, f[32] = {};
    bool x_poison[32] = {}, f_poison[32] = {};
    bool x_known[32] = {true}, f_known[32] = {};
    std::map<unsigned, std::deque<Expect>> pending;
    std::map<uint64_t, uint8_t> memory;
    uint64_t retired = 0, traps = 0;
    uint64_t mbar = 0;
    unsigned arrivals[4] = {};
    bool waiting[4] = {};
    uint64_t last_unreleased_read[4] = {};
    std::string log;
  };
  struct Episode {
    uint64_t last_arrival = 0;
    unsigned arrived = 0;
    std::map<int, std::pair<uint64_t, uint64_t>> seen;
  };
  Expect memory_access(Hart &h, uint32_t insn, uint64_t pc);
  void check_load(Hart &h, const Expect &e, uint64_t value, bool poison);
  void barrier_write(Hart &h, uint64_t value);
  void barrier_read(Hart &h, uint64_t value);
  Hart *by_id(int id);
  Tb &tb_;
  std::vector<Hart> harts_;
  uint32_t participants_ = 0;
  std::map<std::pair<unsigned, unsigned>, Episode> episodes_;
};

// o_irq may rise only while a source is enabled, as far as the AXI4-Lite writes of
// IRQ_ENABLE tell; the interrupt tests check the rest
class IrqWatch {
 public:
  explicit IrqWatch(Tb &tb) : tb_(tb) {}
  void sample();
  uint32_t enabled() const { return enable_; }
  uint64_t raised_cycles = 0;

 private:
  Tb &tb_;
  uint32_t enable_ = 0;
  uint32_t recent_ = 0;
  unsigned recent_left_ = 0;
  std::deque<std::pair<uint32_t, uint32_t>> writes_;
};

class Tb {
 public:
  Tb(VerilatedContext *ctx, const Config &cfg, uint64_t seed);
  ~Tb();
  void step();
  bool run_until(const std::function<bool()> &cond, uint64_t limit, const char *what);
  void error(const char *fmt, ...) __attribute__((format(printf, 2, 3)));
  void note(const char *fmt, ...) __attribute__((format(printf, 2, 3)));
  uint32_t reg_read(uint32_t offset, uint32_t *resp = nullptr);
  uint32_t reg_write(uint32_t offset, uint32_t value);
  uint32_t window_read(uint32_t offset, uint32_t *resp = nullptr);
  uint32_t window_write(uint32_t offset, uint32_t value);
  unsigned rnd(unsigned n) { return n ? (unsigned)(rng() % n) : 0; }

  VerilatedContext *ctx;
  Valp_cluster *dut;
  // image loads and memory read-back go through the window (+load=window) or straight to the banks
  bool window_load = false;
  Config cfg;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  uint64_t budget = 0;
  bool watchdog_fired = false;
  int errors = 0;
  bool rst_n = false;
  bool axi_rst_n = false;
  unsigned rst_cycles = 0;
  unsigned axi_rst_cycles = 0;
  // i_rst_n as the units see it, reset_latency cycles after the port. Before power-up the
  // units' view is unknown and taken as out of reset.
  unsigned reset_latency = 0;
  bool unit_rst_n = true;
  unsigned unit_rst_cycles = 0;
  uint64_t rst_history = ~0ull;
  // the mesh fabric's own reset, from a reset of both, seen with the same latency
  bool mesh_rst_n = true;
  unsigned mesh_rst_cycles = 0;
  uint64_t both_history = ~0ull;
  // both resets have been released once: a reset of both is then the reset of the whole mesh,
  // which a scenario with live mesh neighbors never applies again. With every link down the
  // cluster is a mesh of its own, which it may reset again.
  bool both_released = false;
  bool both_reported = false;
  // the units' flops and their reset are random until the first reset has reached them
  bool powered_up() const { return cycle > reset_latency; }
  LiteDriver lite;
  AxiMemory axi;
  Neighbors neighbors;
  RetireMonitor retire;
  IrqWatch irq;
  // extra drivers and monitors of a scenario: drive before the falling edge,
  // sample after it, commit after the rising edge
  std::vector<std::function<void()>> drivers, samplers, committers;
  // before_start runs once memory is loaded and before RUN_START, finishers once the scenario is over
  std::vector<std::function<void()>> before_start, finishers;
};

// scenarios beyond the built-in ones register themselves by name from their own file
using ScenarioFn = std::function<int(Tb &)>;
std::map<std::string, ScenarioFn> &scenario_table();
struct ScenarioRegistration {
  ScenarioRegistration(const std::string &name, ScenarioFn fn) { scenario_table()[name] = std::move(fn); }
};

// monitors that attach themselves to every run from their own file
using AttachFn = std::function<void(Tb &)>;
std::vector<AttachFn> &attach_table();
struct AttachRegistration {
  explicit AttachRegistration(AttachFn fn) { attach_table().push_back(std::move(fn)); }
};

// shared helpers of the program flow, for scenarios in other files
int scenario_run(Tb &tb);
Config config_by_name(const std::string &name);
void reset_all(Tb &tb);
bool wait_memory(Tb &tb);
std::vector<uint32_t> read_words(const std::string &path);
bool load_image(Tb &tb, const std::vector<uint32_t> &words);
int check_memory(Tb &tb, const std::string &path);

// local memory straight through the bank macros, once the power-up sweep is done; reads
// report an uncorrectable or poisoned word as an error and return 0 for it
bool direct_write(Tb &tb, uint32_t offset, const std::vector<uint32_t> &words);
std::vector<uint32_t> direct_read(Tb &tb, uint32_t offset, unsigned count);
std::vector<uint32_t> direct_read(Tb &tb, const std::vector<uint32_t> &offsets);
// through the window or straight to the banks, as tb.window_load selects
std::vector<uint32_t> memory_read(Tb &tb, const std::vector<uint32_t> &offsets);

// symbols of the program image, and the local offset of one of them
std::map<std::string, uint64_t> program_symbols(Tb &tb);
uint32_t symbol_offset(Tb &tb, const std::map<std::string, uint64_t> &table, const char *name);

uint64_t plusarg_u64(const char *name, uint64_t dflt);
std::string plusarg_str(const char *name, const std::string &dflt);

}  // namespace alp

#endif
