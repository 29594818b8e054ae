#include "alp_tb.h"

#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <sstream>

namespace alp {

namespace {

constexpr uint64_t kRegTimeout = 4000;
constexpr unsigned kPrintedErrors = 30;
constexpr uint8_t kBarrierPreset = 0x55;
constexpr uint32_t kResultsOffset = 0x100;
// IRQ_ENABLE bits 5:0, the trace's two sources included
constexpr uint32_t kIrqSources = 0x3F;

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

Tb::Tb(VerilatedContext *context, const Config &config, uint64_t seed)
    : ctx(context),
      dut(new Valp_cluster(context)),
      cfg(config),
      rng(seed),
      lite(*this),
      axi(*this),
      neighbors(*this),
      retire(*this),
      irq(*this) {}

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
  // an RTL assertion can end the run at once, so errors must not wait in the buffer
  fflush(stdout);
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

void Tb::step() {
  rst_history = rst_history << 1 | rst_n;
  unit_rst_n = (rst_history >> reset_latency) & 1;
  both_history = both_history << 1 | (rst_n || axi_rst_n);
  if (rst_n && axi_rst_n) both_released = true;
  if (both_released && !rst_n && !axi_rst_n && neighbors.world && !both_reported) {
    both_reported = true;
    error("reset: both resets low together after power-up with live mesh neighbors, which only the reset of the "
          "whole mesh may do");
  }
  mesh_rst_n = (both_history >> reset_latency) & 1;
  ctx->assertOn(powered_up());
  dut->i_rst_n = rst_n;
  dut->i_axi_rst_n = axi_rst_n;
  lite.drive();
  axi.drive();
  neighbors.drive();
  for (auto &fn : drivers) fn();
  dut->i_clk = 0;
  dut->eval();

  lite.sample();
  axi.sample();
  neighbors.check();
  irq.sample();
  if (unit_rst_n && powered_up()) retire.sample();
  for (auto &fn : samplers) fn();

  dut->i_clk = 1;
  dut->eval();
  ctx->timeInc(1);
  lite.commit();
  axi.commit();
  for (auto &fn : committers) fn();
  if (!axi_rst_n) lite.fabric_reset();

  cycle++;
  rst_cycles = rst_n ? 0 : rst_cycles + 1;
  unit_rst_cycles = unit_rst_n ? 0 : unit_rst_cycles + 1;
  mesh_rst_cycles = mesh_rst_n ? 0 : mesh_rst_cycles + 1;
  axi_rst_cycles = axi_rst_n ? 0 : axi_rst_cycles + 1;
  if (budget && cycle >= budget && !watchdog_fired) {
    watchdog_fired = true;
    error("watchdog: the run exceeded its budget of %" PRIu64 " cycles", budget);
  }
}

void IrqWatch::sample() {
  Valp_cluster *d = tb_.dut;
  if (!tb_.unit_rst_n || !tb_.powered_up()) {
    enable_ = recent_ = 0;
    writes_.clear();
    return;
  }
  if (!tb_.axi_rst_n) {
    for (auto &w : writes_) enable_ |= w.second;
    writes_.clear();
    return;
  }
  uint32_t allowed = enable_ | recent_;
  for (auto &w : writes_)
    if (w.first == REG_IRQ_ENABLE) allowed |= w.second;
  if (d->o_irq) raised_cycles++;
  if (d->o_irq && !(allowed & kIrqSources)) tb_.error("irq: o_irq raised with no interrupt source enabled");

  // a disabled source may still show for the cycle that o_irq takes to follow
  if (recent_left_ && !--recent_left_) recent_ = 0;
  if (d->i_lite_awvalid && d->o_lite_awready) writes_.push_back({d->i_lite_awaddr, d->i_lite_wdata});
  if (d->o_lite_bvalid && d->i_lite_bready && !writes_.empty()) {
    auto w = writes_.front();
    writes_.pop_front();
    if (w.first == REG_IRQ_ENABLE && d->o_lite_bresp == kRespOkay) {
      recent_ = enable_;
      recent_left_ = 3;
      enable_ = w.second & kIrqSources;
    }
  }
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

uint32_t Tb::reg_read(uint32_t offset, uint32_t *resp) {
  LiteOpP op = lite.read(offset);
  run_until([&] { return op->done; }, kRegTimeout, "a register read");
  if (resp) *resp = op->done ? op->resp : 0xFFFFFFFFu;
  return op->rdata;
}

uint32_t Tb::reg_write(uint32_t offset, uint32_t value) {
  LiteOpP op = lite.write(offset, value);
  run_until([&] { return op->done; }, kRegTimeout, "a register write");
  return op->done ? op->resp : 0xFFFFFFFFu;
}

uint32_t Tb::window_read(uint32_t offset, uint32_t *resp) { return reg_read(kWindowBit | offset, resp); }

uint32_t Tb::window_write(uint32_t offset, uint32_t value) { return reg_write(kWindowBit | offset, value); }

std::map<std::string, ScenarioFn> &scenario_table() {
  static std::map<std::string, ScenarioFn> table;
  return table;
}

std::vector<AttachFn> &attach_table() {
  static std::vector<AttachFn> table;
  return table;
}


Config config_by_name(const std::string &name) {
  if (name == "reduced") return {"reduced", 2, 2, 2, 16384};
  return {"full", 8, 8, 8, 262144};
}

// slice s is served by itself if enabled, else by the next enabled slice above it
uint32_t expected_subst(const Config &cfg, uint32_t quad_defect) {
  uint32_t table = 0;
  for (unsigned s = 0; s < 8; s++) {
    unsigned serve = s;
    for (unsigned step = 0; step < 8; step++) {
      unsigned c = (s + step) % 8;
      if (c < cfg.slices && c < cfg.quads && !((quad_defect >> c) & 1)) {
        serve = c;
        break;
      }
    }
    table |= serve << (ALP_SLICE_SUBST_BITS * s);
  }
  return table;
}

void reset_all(Tb &tb) {
  tb.rst_n = false;
  tb.axi_rst_n = false;
  for (int i = 0; i < 8; i++) tb.step();
  tb.axi_rst_n = true;
  tb.step();
  tb.rst_n = true;
  tb.step();
}

bool check_identity(Tb &tb) {
  uint32_t resp;
  uint32_t id = tb.reg_read(REG_ID, &resp);
  if (resp != kRespOkay || id != kClusterMagic) {
    tb.error("ID read %#x resp %u, expected %#x OKAY", id, resp, kClusterMagic);
    return false;
  }
  uint32_t config = tb.reg_read(REG_CONFIG);
  uint32_t expect = tb.cfg.quads << ALP_CONFIG_QUADS_SHIFT | tb.cfg.slices << ALP_CONFIG_SLICES_SHIFT |
                    tb.cfg.banks << ALP_CONFIG_BANKS_SHIFT;
  if (config != expect) tb.error("CONFIG read %#x, expected %#x", config, expect);
  return true;
}

bool wait_memory(Tb &tb) {
  uint64_t limit = 8 * 8192 + 20000;
  uint64_t start = tb.cycle;
  while (tb.cycle - start < limit && !tb.watchdog_fired) {
    if (tb.reg_read(REG_MEM_STATUS) & 1) return true;
    for (int i = 0; i < 32; i++) tb.step();
  }
  tb.error("MEM_STATUS[0] never set");
  return false;
}

std::vector<uint32_t> read_words(const std::string &path) {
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

bool load_image(Tb &tb, const std::vector<uint32_t> &words) {
  if (!tb.window_load) {
    if (!direct_write(tb, 0, words)) return false;
    std::vector<uint32_t> back = direct_read(tb, 0, (unsigned)words.size());
    for (size_t i = 0; i < words.size(); i++)
      if (back[i] != words[i]) {
        tb.error("image word at %#zx reads %#x straight from the banks, loaded %#x", 4 * i, back[i], words[i]);
        return false;
      }
    return true;
  }

  std::vector<LiteOpP> ops;
  for (size_t i = 0; i < words.size(); i++) ops.push_back(tb.lite.write(kWindowBit | (uint32_t)(4 * i), words[i]));
  if (!tb.run_until([&] { return tb.lite.idle(); }, 40 * words.size() + 1000, "the image load")) return false;
  for (size_t i = 0; i < ops.size(); i++)
    if (ops[i]->resp != kRespOkay) {
      tb.error("window write at %#zx answered %u", 4 * i, ops[i]->resp);
      return false;
    }
  // read back both ends of the image
  size_t n = words.size();
  for (size_t i = 0; i < n; i++) {
    if (i == 16 && n > 32) i = n - 16;
    uint32_t resp;
    uint32_t v = tb.window_read((uint32_t)(4 * i), &resp);
    if (resp != kRespOkay || v != words[i]) {
      tb.error("image word at %#zx reads %#x resp %u, loaded %#x", 4 * i, v, resp, words[i]);
      return false;
    }
  }
  return true;
}

// checks file: one "offset value" pair of hex numbers per line
int check_memory(Tb &tb, const std::string &path) {
  std::ifstream in(path);
  if (!in) {
    tb.error("cannot read the checks file %s", path.c_str());
    return 0;
  }
  std::string line;
  std::vector<std::pair<uint32_t, uint32_t>> expect;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream ls(line);
    std::string a, v;
    ls >> a >> v;
    expect.push_back({(uint32_t)std::stoul(a, nullptr, 16), (uint32_t)std::stoul(v, nullptr, 16)});
  }
  std::vector<uint32_t> offsets;
  for (auto &e : expect) offsets.push_back(e.first);
  int errors_before = tb.errors;
  std::vector<uint32_t> values = memory_read(tb, offsets);
  int bad = tb.errors - errors_before;
  for (size_t i = 0; i < expect.size(); i++) {
    if (values[i] == expect[i].second) continue;
    bad++;
    tb.error("memory at offset %#x reads %#x, expected %#x", expect[i].first, values[i], expect[i].second);
  }
  tb.note("memory check: %zu words, %d wrong", expect.size(), bad);
  return (int)expect.size();
}

// regions file: "offset bytes" per line; writes "offset value" lines
void dump_memory(Tb &tb, const std::string &regions, const std::string &out_path) {
  std::ifstream in(regions);
  std::ofstream out(out_path);
  if (!in || !out) {
    tb.error("cannot dump memory from %s to %s", regions.c_str(), out_path.c_str());
    return;
  }
  std::string line;
  while (std::getline(in, line)) {
    std::istringstream ls(line);
    std::string a, n;
    if (!(ls >> a >> n)) continue;
    uint32_t base = (uint32_t)std::stoul(a, nullptr, 16);
    uint32_t bytes = (uint32_t)std::stoul(n, nullptr, 16);
    std::vector<uint32_t> offsets;
    for (uint32_t b = 0; b < bytes; b += 4) offsets.push_back(base + b);
    std::vector<uint32_t> values = memory_read(tb, offsets);
    for (size_t i = 0; i < values.size(); i++) {
      char text[40];
      snprintf(text, sizeof text, "%08x %08x\n", offsets[i], values[i]);
      out << text;
    }
  }
}

int scenario_run(Tb &tb) {
  std::string image = plusarg_str("image", "");
  std::vector<uint32_t> words = read_words(image);
  if (words.empty()) {
    tb.error("no program image (+image=%s)", image.c_str());
    return 1;
  }
  reset_all(tb);
  if (!check_identity(tb) || !wait_memory(tb)) return 1;

  // defect maps before boot
  uint32_t bank_defect = (uint32_t)plusarg_u64("bank_defect", 0);
  uint32_t quad_defect = (uint32_t)plusarg_u64("quad_defect", 0);
  uint32_t absent_banks = ((1u << 8) - 1) & ~((1u << tb.cfg.banks) - 1);
  uint32_t absent_quads = ((1u << 8) - 1) & ~((1u << tb.cfg.quads) - 1);
  if (bank_defect && tb.reg_write(REG_BANK_DEFECT, bank_defect) != kRespOkay)
    tb.error("BANK_DEFECT write refused while every thread is stopped");
  if (quad_defect && tb.reg_write(REG_QUAD_DEFECT, quad_defect) != kRespOkay)
    tb.error("QUAD_DEFECT write refused while every thread is stopped");
  uint32_t banks = tb.reg_read(REG_BANK_DEFECT);
  uint32_t quads = tb.reg_read(REG_QUAD_DEFECT);
  if ((banks & 0xFF) != (bank_defect | absent_banks)) tb.error("BANK_DEFECT reads %#x", banks);
  if ((quads & 0xFF) != (quad_defect | absent_quads)) tb.error("QUAD_DEFECT reads %#x", quads);
  unsigned good_banks = (unsigned)__builtin_popcount(~(bank_defect | absent_banks) & 0xFF);
  uint32_t mem_size = tb.reg_read(REG_MEM_SIZE);
  if (mem_size != good_banks * tb.cfg.bank_bytes)
    tb.error("MEM_SIZE reads %#x, expected %#x", mem_size, good_banks * tb.cfg.bank_bytes);
  uint32_t subst = tb.reg_read(REG_SLICE_SUBST);
  if (subst != expected_subst(tb.cfg, quad_defect))
    tb.error("SLICE_SUBST reads %#x, expected %#x", subst, expected_subst(tb.cfg, quad_defect));
  tb.note("memory ready, MEM_SIZE %#x, loading %zu words", mem_size, words.size());

  if (!load_image(tb, words)) return 1;

  uint32_t enabled = 0;
  for (unsigned q = 0; q < tb.cfg.quads; q++)
    if (!((quad_defect >> q) & 1)) enabled |= 0xFu << (4 * q);
  uint32_t start_mask = (uint32_t)plusarg_u64("threads", 0xFFFFFFFF) & enabled;
  uint32_t boot_pc = (uint32_t)plusarg_u64("boot_pc", kLocalBase);
  for (auto &fn : tb.before_start) fn();
  tb.reg_write(REG_BOOT_PC, boot_pc);
  tb.reg_write(REG_BAR_PRESET, kBarrierPreset);
  tb.retire.set_participants(start_mask, kBarrierPreset);
  uint64_t start_cycle = tb.cycle;
  tb.reg_write(REG_RUN_START, start_mask);
  tb.note("started threads %#x at %#x", start_mask, boot_pc);

  // mailbox polling
  uint32_t passed = 0;
  bool failed = false;
  while (!failed && passed != start_mask && !tb.watchdog_fired) {
    std::vector<std::pair<unsigned, LiteOpP>> polls;
    for (unsigned t = 0; t < 32; t++)
      if (((start_mask & ~passed) >> t) & 1) polls.push_back({t, tb.lite.read(REG_MAILBOX + 4 * t)});
    tb.run_until([&] { return tb.lite.idle(); }, kRegTimeout * polls.size(), "mailbox polls");
    for (auto &p : polls) {
      uint32_t v = p.second->rdata;
      if (!p.second->done) continue;
      if (v == kMailboxPass) {
        passed |= 1u << p.first;
      } else if ((v & kMailboxFailMask) == kMailboxFail) {
        tb.error("thread %u reported failure %#x", p.first, v);
        failed = true;
      } else if (v != 0) {
        tb.error("thread %u wrote %#x to its mailbox", p.first, v);
        failed = true;
      }
    }
    for (int i = 0; i < 64 && !tb.watchdog_fired; i++) tb.step();
  }
  uint64_t run_cycles = tb.cycle - start_cycle;
  if (passed == start_mask) tb.note("every thread passed, %" PRIu64 " cycles after start", run_cycles);
  if (tb.watchdog_fired) tb.note("threads passed so far: %#x of %#x", passed, start_mask);

  tb.watchdog_fired = false;
  tb.budget = tb.cycle + 200000;
  tb.reg_write(REG_RUN_STOP, start_mask);
  uint64_t stop_start = tb.cycle;
  while (!tb.watchdog_fired && tb.cycle - stop_start < 20000) {
    if ((tb.reg_read(REG_STOPPED) & start_mask) == start_mask) break;
    for (int i = 0; i < 16; i++) tb.step();
  }
  if ((tb.reg_read(REG_STOPPED) & start_mask) != start_mask) tb.error("threads did not stop");
  tb.retire.finish();

  unsigned results = (unsigned)plusarg_u64("results", 0);
  std::vector<uint32_t> result_offsets;
  for (unsigned i = 0; i < 2 * results; i++) result_offsets.push_back(kResultsOffset + 4 * i);
  std::vector<uint32_t> result_words = memory_read(tb, result_offsets);
  for (unsigned i = 0; i < results; i++)
    printf("result[%u] = %" PRIu64 "\n", i, (uint64_t)result_words[2 * i + 1] << 32 | result_words[2 * i]);
  std::string checks = plusarg_str("checks", "");
  if (!checks.empty()) check_memory(tb, checks);
  std::string dump = plusarg_str("dump", "");
  if (!dump.empty()) dump_memory(tb, dump, plusarg_str("dump_out", "memory.txt"));
  std::string logs = plusarg_str("commitlog", "");
  if (!logs.empty()) tb.retire.write_logs(logs);

  if (tb.retire.barrier_episodes)
    printf("barrier release: %d cycles (no less than %d) over %u episodes\n", tb.retire.worst_barrier_release,
           tb.retire.worst_barrier_release_low, tb.retire.barrier_episodes);
  if (tb.retire.barrier_episodes) printf("barrier worst episode: %s\n", tb.retire.worst_barrier_detail.c_str());
  printf("run: %" PRIu64 " cycles to the last report, %" PRIu64 " instructions retired, %" PRIu64
         " loads checked against the thread's own stores\n",
         run_cycles, tb.retire.retired_total(), tb.retire.loads_checked);
  return tb.errors ? 1 : 0;
}

// window words of the reset scenarios, inside the reduced build's 32 KB
constexpr uint32_t kResetTraffic = 0x4000;
constexpr uint32_t kResetProbe = 0x5040;

// a mix of register and window traffic, some of it in flight when a reset hits
std::vector<LiteOpP> traffic(Tb &tb, unsigned count) {
  std::vector<LiteOpP> ops;
  for (unsigned i = 0; i < count; i++) {
    switch (tb.rnd(4)) {
      case 0:
        ops.push_back(tb.lite.write(REG_MAILBOX + 4 * (8 + tb.rnd(8)), (uint32_t)tb.rng()));
        break;
      case 1:
        ops.push_back(tb.lite.read(REG_ID));
        break;
      case 2:
        ops.push_back(tb.lite.write(kWindowBit | (kResetTraffic + 4 * tb.rnd(256)), (uint32_t)tb.rng()));
        break;
      default:
        ops.push_back(tb.lite.read(kWindowBit | (kResetTraffic + 4 * tb.rnd(256))));
        break;
    }
  }
  return ops;
}

bool in_flight(const std::vector<LiteOpP> &ops) {
  for (auto &op : ops)
    if (op->accepted && !op->done) return true;
  return false;
}

int scenario_reset(Tb &tb, bool cluster) {
  const char *which = cluster ? "cluster reset" : "fabric reset";
  unsigned refused = 0;
  reset_all(tb);
  if (!check_identity(tb) || !wait_memory(tb)) return 1;
  const uint32_t marker = 0x5A5A1234;
  tb.reg_write(REG_MAILBOX + 4 * 5, marker);
  tb.reg_write(REG_BOOT_PC, 0x80001000);

  for (unsigned round = 0; round < 3; round++) {
    std::vector<LiteOpP> ops = traffic(tb, 48);
    if (!tb.run_until([&] { return in_flight(ops) && tb.rnd(4) == 0; }, 20000, "traffic in flight")) return 1;
    uint64_t reset_cycle = tb.cycle;
    tb.note("%s with %u transfers outstanding", which, tb.lite.outstanding());
    if (cluster)
      tb.rst_n = false;
    else
      tb.axi_rst_n = false;
    for (int i = 0; i < 16; i++) tb.step();

    // leave reset with a transfer already presented in the first cycle
    LiteOpP probe;
    if (cluster) {
      tb.run_until([&] { return tb.dut->i_lite_awvalid || tb.dut->i_lite_arvalid; }, 4000,
                   "a transfer presented in reset");
      tb.rst_n = true;
    } else {
      tb.axi_rst_n = true;
      unsigned saved = tb.lite.valid_delay_max;
      tb.lite.valid_delay_max = 0;
      probe = tb.lite.read(REG_MAILBOX + 4 * 5);
      tb.step();
      tb.lite.valid_delay_max = saved;
      if (!tb.dut->i_lite_arvalid) tb.error("%s: probe not presented in the first cycle", which);
    }
    uint64_t release_cycle = tb.cycle;
    if (cluster) {
      reset_cycle += tb.reset_latency;
      release_cycle += tb.reset_latency;
    }
    tb.run_until([&] { return tb.lite.idle(); }, 40000, "the traffic after reset");

    // what each transfer was answered
    for (auto &op : ops) {
      if (!op->done) {
        tb.error("%s: a transfer got no response", which);
        continue;
      }
      if (op->dropped) {
        if (cluster) tb.error("%s: a transfer was dropped", which);
        if (op->accepted) refused++;
        continue;
      }
      if (op->accept_cycle >= reset_cycle && op->accept_cycle < release_cycle)
        tb.error("%s: a transfer was accepted during the reset", which);
      bool before = op->accept_cycle < reset_cycle;
      if (cluster && before && op->shown_cycle > reset_cycle) {
        if (op->resp != kRespSlverr)
          tb.error("%s: a transfer accepted before the reset was answered %u, expected SLVERR", which, op->resp);
        refused++;
      }
      if (!before && op->resp != kRespOkay)
        tb.error("%s: a transfer at %#x after the reset was answered %u", which, op->addr, op->resp);
      if (!before && !op->write && op->addr == REG_ID && op->rdata != kClusterMagic)
        tb.error("%s: ID read %#x after the reset", which, op->rdata);
    }
    if (probe && (!probe->done || probe->dropped || probe->resp != kRespOkay || probe->rdata != marker))
      tb.error("%s: first-cycle read of MAILBOX[5] gave %#x resp %u, expected %#x", which, probe->rdata, probe->resp,
               marker);

    // state after the reset
    if (cluster) {
      if (tb.reg_read(REG_MAILBOX + 4 * 5) != 0) tb.error("%s: MAILBOX[5] kept its value", which);
      if (tb.reg_read(REG_BOOT_PC) != kLocalBase) tb.error("%s: BOOT_PC not at its reset value", which);
      uint32_t all = tb.cfg.threads() >= 32 ? 0xFFFFFFFFu : (1u << tb.cfg.threads()) - 1;
      if ((tb.reg_read(REG_STOPPED) & all) != all) tb.error("%s: threads not stopped", which);
      if (!wait_memory(tb)) return 1;
      tb.reg_write(REG_MAILBOX + 4 * 5, marker);
      tb.reg_write(REG_BOOT_PC, 0x80001000);
    } else {
      if (tb.reg_read(REG_BOOT_PC) != 0x80001000) tb.error("%s: BOOT_PC lost its value", which);
    }
    uint32_t resp;
    tb.window_write(kResetProbe, 0xC0FFEE00 + round);
    uint32_t v = tb.window_read(kResetProbe, &resp);
    if (v != 0xC0FFEE00 + round || resp != kRespOkay)
      tb.error("%s: window round trip after the reset read %#x resp %u", which, v, resp);
  }
  printf("%s: %" PRIu64 " transfers accepted, %" PRIu64 " answered, %u cut by the reset\n", which,
         tb.lite.accepted_total, tb.lite.answered_total, refused);
  if (refused == 0) tb.error("%s: no transfer was in flight at any reset", which);
  return tb.errors ? 1 : 0;
}

ScenarioRegistration run_entry("run", scenario_run);
ScenarioRegistration reset_cluster_entry("reset_cluster", [](Tb &tb) { return scenario_reset(tb, true); });
ScenarioRegistration reset_fabric_entry("reset_fabric", [](Tb &tb) { return scenario_reset(tb, false); });

}  // namespace alp

int main(int argc, char **argv) {
  using namespace alp;
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  std::string name = plusarg_str("name", "top");
  Config cfg = config_by_name(plusarg_str("config", "full"));
  Tb tb(ctx.get(), cfg, plusarg_u64("seed", 1));
  tb.budget = plusarg_u64("max_cycles", 2000000);
  tb.reset_latency = (unsigned)plusarg_u64("reset_latency", kResetLatency);
  tb.retire.keep_logs = !plusarg_str("commitlog", "").empty();
  tb.neighbors.configure((uint32_t)plusarg_u64("mesh_up", 0));
  tb.retire.order_check = plusarg_u64("order_check", 1) != 0;
  std::string load = plusarg_str("load", "direct");
  tb.window_load = load == "window";
  if (load != "window" && load != "direct") tb.error("+load=%s, expected direct or window", load.c_str());
  std::string scenario = plusarg_str("scenario", "run");

  // settle the model once so that the public scopes exist
  tb.dut->i_clk = 0;
  tb.dut->eval();
  unsigned traced = 0;
  if (tb.retire.attach()) traced = tb.retire.threads_found();
  if (scenario == "run" && traced != cfg.threads())
    tb.error("retire trace found in %u thread scopes, expected %u", traced, cfg.threads());

  for (auto &fn : attach_table()) fn(tb);

  int rc = 1;
  if (scenario_table().count(scenario))
    rc = scenario_table()[scenario](tb);
  else
    tb.error("unknown scenario %s", scenario.c_str());
  for (auto &fn : tb.finishers) fn();
  if (tb.errors) rc = 1;
  printf("%s %s: %s after %" PRIu64 " cycles (%d errors)\n", rc ? "FAIL" : "PASS", name.c_str(), cfg.name.c_str(),
         tb.cycle, tb.errors);
  return rc;
}
