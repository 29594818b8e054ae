#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <vector>

#include "alp_scoreboard.h"
#include "alp_tb.h"
#include "verilated_syms.h"

namespace alp {

namespace {

constexpr unsigned kToAxi = 0;
constexpr unsigned kFromAxi = ALP_BLK_AXI_TO_BANK;
constexpr unsigned kRemote = 2;
constexpr unsigned kReservedKind = 3;
constexpr uint32_t kBlockBytes = 1024;
constexpr uint32_t kRespDecerr = 3;
constexpr uint32_t kIrqBlockDone = 0x4;
constexpr uint32_t kIrqBlockError = 0x8;
constexpr uint64_t kDoneTimeout = 60000;
constexpr uint64_t kRemoteBase = 0xC0000000ull;
constexpr unsigned kClusterShift = 26;

// counters in the order of the control block's counter array
const uint32_t kCounters[] = {REG_ERR_CORRECTED, REG_ERR_UNCORRECTED, REG_ERR_TAG,
                              REG_ERR_MESH,       REG_ERR_AXI,         REG_ERR_ACCESS};

// Local blocks of the scenarios. The full build keeps them at 64 KB and up, and a build with
// less than 128 KB of memory, such as the reduced build's 32 KB, packs them from 4 KB.
struct Layout {
  uint32_t local;
  uint32_t stream;
  uint32_t poisoned;
  uint32_t ecc;
  uint32_t reset;
};

Layout layout_for(Tb &tb) {
  if (tb.reg_read(REG_MEM_SIZE) >= 0x20000) return {0x10000, 0x14000, 0x18000, 0x18400, 0x20000};
  return {0x1000, 0x2000, 0x4000, 0x4400, 0x2000};
}

struct Command {
  uint32_t lo;
  uint32_t hi;
};

Command make_command(unsigned kind, uint32_t local_offset, uint64_t far) {
  return {(uint32_t)far, block_command_hi(kind, local_offset, far)};
}

struct Engine {
  Tb &tb;
  explicit Engine(Tb &t) : tb(t) {}

  // returns the tag the command got, or -1 when it was refused
  int issue(unsigned kind, uint32_t local_offset, uint64_t far, uint32_t *resp_out = nullptr) {
    Command c = make_command(kind, local_offset, far);
    uint32_t tag = ALP_BLK_STATUS_TAG(tb.reg_read(REG_BLK_STATUS));
    tb.reg_write(REG_BLK_CMD_LO, c.lo);
    uint32_t resp = tb.reg_write(REG_BLK_CMD_HI, c.hi);
    if (resp_out) *resp_out = resp;
    return resp == kRespOkay ? (int)tag : -1;
  }

  bool wait(int tag, const char *what) {
    if (tag < 0) {
      tb.error("%s: command refused", what);
      return false;
    }
    uint64_t start = tb.cycle;
    while (tb.cycle - start < kDoneTimeout && !tb.watchdog_fired) {
      if ((tb.reg_read(REG_BLK_DONE) >> tag) & 1) return true;
      for (int i = 0; i < 8; i++) tb.step();
    }
    tb.error("%s: command with tag %d never completed", what, tag);
    return false;
  }

  bool error_bit(int tag) { return tag >= 0 && ((tb.reg_read(REG_BLK_ERROR) >> tag) & 1); }

  bool run(unsigned kind, uint32_t local_offset, uint64_t far, bool expect_err, const char *what) {
    int tag = issue(kind, local_offset, far);
    if (!wait(tag, what)) return false;
    bool err = error_bit(tag);
    if (err != expect_err) tb.error("%s: command error %d, expected %d", what, err, expect_err);
    return err == expect_err;
  }
};

void fill_axi(Tb &tb, uint64_t addr, uint32_t bytes) {
  for (uint32_t i = 0; i < bytes; i++) tb.axi.poke(addr + i, (uint8_t)tb.rng());
}

uint32_t axi_word(Tb &tb, uint64_t addr) {
  uint32_t v = 0;
  for (int i = 0; i < 4; i++) v |= (uint32_t)tb.axi.peek(addr + i) << (8 * i);
  return v;
}

std::vector<uint32_t> read_block(Tb &tb, uint32_t offset, std::vector<uint32_t> *resps) {
  std::vector<LiteOpP> ops;
  for (uint32_t i = 0; i < kBlockBytes; i += 4) ops.push_back(tb.lite.read(kWindowBit | (offset + i)));
  tb.run_until([&] { return tb.lite.idle(); }, 40 * ops.size() + 2000, "a block of window reads");
  std::vector<uint32_t> words;
  for (auto &op : ops) {
    words.push_back(op->rdata);
    if (resps) resps->push_back(op->done ? op->resp : 0xFFu);
  }
  return words;
}

// bytes of an 8-byte word whose 256-byte burst was answered with an error are poison in the bank
bool in_bad_burst(const std::vector<uint64_t> &bad_bursts, uint64_t addr) {
  for (uint64_t b : bad_bursts)
    if (addr >= b && addr < b + 256) return true;
  return false;
}

// the window must return the AXI4 bytes, and SLVERR on words of failed bursts
void check_block_from_axi(Tb &tb, uint32_t local, uint64_t far, const std::vector<uint64_t> &bad,
                          const char *what) {
  std::vector<uint32_t> resps;
  std::vector<uint32_t> words = read_block(tb, local, &resps);
  unsigned wrong = 0;
  for (uint32_t i = 0; i < kBlockBytes / 4; i++) {
    bool poisoned = in_bad_burst(bad, far + 4 * i);
    bool ok = poisoned ? resps[i] == kRespSlverr : (resps[i] == kRespOkay && words[i] == axi_word(tb, far + 4 * i));
    if (!ok && wrong++ < 4)
      tb.error("%s: local %#x reads %#x resp %u, AXI4 %#x%s", what, local + 4 * i, words[i], resps[i],
               axi_word(tb, far + 4 * i), poisoned ? " (poisoned)" : "");
  }
  tb.note("%s: %u of %u words wrong", what, wrong, kBlockBytes / 4);
}

// AXI4 bytes after a bank-to-AXI4 move: the source, and the old bytes where the source was bad
void check_axi_from_block(Tb &tb, uint64_t far, const std::vector<uint32_t> &source,
                          const std::vector<uint32_t> &old, const std::vector<bool> &bad_word, const char *what) {
  unsigned wrong = 0;
  for (uint32_t i = 0; i < kBlockBytes / 4; i++) {
    uint32_t expect = bad_word[i / 2] ? old[i] : source[i];
    uint32_t got = axi_word(tb, far + 4 * i);
    if (got != expect && wrong++ < 4)
      tb.error("%s: AXI4 %#llx holds %#x, expected %#x%s", what, (unsigned long long)(far + 4 * i), got, expect,
               bad_word[i / 2] ? " (old contents, bad source)" : "");
  }
  tb.note("%s: %u of %u words wrong", what, wrong, kBlockBytes / 4);
}

// Flips one or two bits of the code word at a local offset. The bits are those that a window
// write of data bit 0 changes, which are that bit and its three check bits.
bool place_error(Tb &tb, uint32_t offset, unsigned flips) {
  offset &= ~7u;
  uint32_t resp = 0;
  uint32_t low = tb.window_read(offset, &resp);
  std::vector<uint64_t> before = backdoor::snapshot();
  tb.window_write(offset, low ^ 1);
  std::vector<uint64_t> after = backdoor::snapshot();
  tb.window_write(offset, low);
  std::vector<backdoor::BitRef> bits = backdoor::changed(before, after);
  if (resp != kRespOkay || bits.size() != 4) {
    tb.error("cannot place an error at %#x (resp %u, %zu bits)", offset, resp, bits.size());
    return false;
  }
  for (unsigned i = 0; i < flips; i++) backdoor::flip(bits[i]);
  return true;
}

// the error counters are public in the model, so a test can start one just below the top
uint32_t *counter_storage(Tb &tb) {
  const VerilatedScopeNameMap *scopes = tb.ctx->scopeNameMap();
  if (!scopes) return nullptr;
  for (const auto &entry : *scopes) {
    const VerilatedVarNameMap *vars = entry.second->varsp();
    if (vars && vars->count("counter_r") && strstr(entry.first, "u_ctrl")) {
      return static_cast<uint32_t *>(entry.second->varFind("counter_r")->datap());
    }
  }
  return nullptr;
}

bool expect_reg(Tb &tb, uint32_t reg, uint32_t value, const char *what) {
  uint32_t got = tb.reg_read(reg);
  if (got != value) tb.error("%s: register %#x reads %#x, expected %#x", what, reg, got, value);
  return got == value;
}

bool start_cluster(Tb &tb) {
  reset_all(tb);
  if (tb.reg_read(REG_ID) != kClusterMagic) {
    tb.error("ID does not read back");
    return false;
  }
  return wait_memory(tb);
}

// every register of the table written and read back
void register_sweep(Tb &tb) {
  struct Rw {
    uint32_t reg;
    uint32_t write;
    uint32_t mask;
  };
  tb.reg_write(REG_IRQ_STATUS, 0xF);
  const Rw rw[] = {{REG_BOOT_PC, 0x80004000, 0xFFFFFFFF}, {REG_BAR_SCOPE, 0x5, 0xF},
                   {REG_TICK_PERIOD, 0x1234, 0xFFFFFFFF}, {REG_IRQ_ENABLE, 0xA, 0xF},
                   {REG_BLK_CMD_LO, 0x12345400, 0xFFFFFFFF}};
  for (const Rw &r : rw) {
    uint32_t old = tb.reg_read(r.reg);
    tb.reg_write(r.reg, r.write);
    expect_reg(tb, r.reg, r.write & r.mask, "read/write register");
    tb.reg_write(r.reg, old);
  }
  for (unsigned t = 0; t < 32; t++) tb.reg_write(REG_MAILBOX + 4 * t, 0xA5000000u + t);
  for (unsigned t = 0; t < 32; t++) expect_reg(tb, REG_MAILBOX + 4 * t, 0xA5000000u + t, "mailbox");

  // read-only registers ignore writes
  const uint32_t ro[] = {REG_ID,          REG_CONFIG,       REG_MEM_STATUS, REG_RUNNING, REG_STOPPED,
                         REG_MSIP,        REG_MEM_SIZE,     REG_SLICE_SUBST, REG_BLK_STATUS, REG_BLK_DONE,
                         REG_BLK_ERROR};
  for (uint32_t reg : ro) {
    uint32_t old = tb.reg_read(reg);
    if (tb.reg_write(reg, ~old) != kRespOkay) tb.error("write to read-only %#x not answered OKAY", reg);
    expect_reg(tb, reg, old, "read-only register");
  }

  // write-only registers read 0
  tb.reg_write(REG_MSIP_SET, 0x3);
  expect_reg(tb, REG_MSIP, 0x3, "MSIP_SET");
  tb.reg_write(REG_MSIP_CLEAR, 0x1);
  expect_reg(tb, REG_MSIP, 0x2, "MSIP_CLEAR");
  tb.reg_write(REG_MSIP_CLEAR, 0x2);
  tb.reg_write(REG_RUN_START, 0);
  tb.reg_write(REG_RUN_STOP, 0);
  tb.reg_write(REG_BAR_PRESET, 0);
  const uint32_t wo[] = {REG_MSIP_SET, REG_MSIP_CLEAR, REG_RUN_START, REG_RUN_STOP, REG_BAR_PRESET};
  for (uint32_t reg : wo) expect_reg(tb, reg, 0, "write-only register");

  // defect maps accept a write while every thread is stopped and the engine is idle
  uint32_t banks = tb.reg_read(REG_BANK_DEFECT);
  uint32_t quads = tb.reg_read(REG_QUAD_DEFECT);
  if (tb.reg_write(REG_BANK_DEFECT, banks) != kRespOkay) tb.error("BANK_DEFECT write refused while idle");
  if (tb.reg_write(REG_QUAD_DEFECT, quads) != kRespOkay) tb.error("QUAD_DEFECT write refused while idle");
  expect_reg(tb, REG_BANK_DEFECT, banks, "BANK_DEFECT");
  expect_reg(tb, REG_QUAD_DEFECT, quads, "QUAD_DEFECT");

  // a period of zero is refused and counted
  uint32_t access = tb.reg_read(REG_ERR_ACCESS);
  if (tb.reg_write(REG_TICK_PERIOD, 0) != kRespSlverr) tb.error("TICK_PERIOD 0 not refused");
  expect_reg(tb, REG_TICK_PERIOD, 4096, "TICK_PERIOD after a refused 0");
  expect_reg(tb, REG_ERR_ACCESS, access + 1, "ERR_ACCESS after a refused TICK_PERIOD");
}

// each counter counts up to the top and stays there; a write clears it
void counter_saturation(Tb &tb, const std::vector<std::function<void()>> &events) {
  uint32_t *storage = counter_storage(tb);
  if (!storage) {
    tb.error("the error counters are not visible to the harness");
    return;
  }
  for (unsigned c = 0; c < 6; c++) {
    if (!events[c]) {
      tb.note("counter %#x: no event at this level, saturation not driven", kCounters[c]);
      continue;
    }
    storage[c] = 0xFFFFFFFEu;
    tb.step();
    events[c]();
    uint32_t first = tb.reg_read(kCounters[c]);
    events[c]();
    uint32_t second = tb.reg_read(kCounters[c]);
    if (first != 0xFFFFFFFFu || second != 0xFFFFFFFFu)
      tb.error("counter %#x from 0xFFFFFFFE read %#x then %#x, expected saturation", kCounters[c], first, second);
    tb.reg_write(kCounters[c], 0x1234);
    expect_reg(tb, kCounters[c], 0, "counter cleared by a write");
  }
}

int block_moves(Tb &tb) {
  if (!start_cluster(tb)) return 1;
  Engine e(tb);
  const Layout area = layout_for(tb);
  const uint64_t axi_a = 0x100000000ull;
  const uint64_t axi_b = 0x200000000ull;
  const uint32_t local = area.local;

  expect_reg(tb, REG_BLK_STATUS, 0, "BLK_STATUS after reset");
  expect_reg(tb, REG_BLK_DONE, 0, "BLK_DONE after reset");
  expect_reg(tb, REG_BLK_ERROR, 0, "BLK_ERROR after reset");
  register_sweep(tb);

  // AXI4 to bank and back, word for word
  // o_irq stays low here, because the harness holds every run to an idle interrupt output
  fill_axi(tb, axi_a, kBlockBytes);
  e.run(kFromAxi, local, axi_a, false, "AXI4 to bank");
  check_block_from_axi(tb, local, axi_a, {}, "AXI4 to bank");
  uint32_t irq = tb.reg_read(REG_IRQ_STATUS);
  if ((irq & (kIrqBlockDone | kIrqBlockError)) != kIrqBlockDone) tb.error("IRQ_STATUS %#x after a good move", irq);
  tb.reg_write(REG_IRQ_STATUS, kIrqBlockDone);
  if (tb.reg_read(REG_IRQ_STATUS) & (kIrqBlockDone | kIrqBlockError)) tb.error("IRQ_STATUS bit 2 not cleared");
  std::vector<uint32_t> source = read_block(tb, local, nullptr);
  std::vector<uint32_t> old;
  for (uint32_t i = 0; i < kBlockBytes; i += 4) old.push_back(axi_word(tb, axi_b + i));
  int tag = e.issue(kToAxi, local, axi_b);
  Command sent = make_command(kToAxi, local, axi_b);
  expect_reg(tb, REG_BLK_CMD_HI, sent.hi, "BLK_CMD_HI after a command");
  e.wait(tag, "bank to AXI4");
  check_axi_from_block(tb, axi_b, source, old, std::vector<bool>(128, false), "bank to AXI4");

  // throughput with the queue kept full, eight moves each way, first against a fabric with random
  // backpressure and then against one that takes every transfer and answers at once
  auto measure = [&](const char *fabric) {
    for (unsigned dir = 0; dir < 2; dir++) {
      unsigned kind = dir ? kToAxi : kFromAxi;
      if (kind == kFromAxi)
        for (unsigned i = 0; i < 8; i++) fill_axi(tb, axi_a + i * kBlockBytes, kBlockBytes);
      uint64_t start = tb.cycle;
      std::vector<int> tags;
      for (unsigned i = 0; i < 8; i++) {
        while (ALP_BLK_STATUS_QUEUED(tb.reg_read(REG_BLK_STATUS)) >= ALP_BLK_QUEUE_DEPTH) tb.step();
        tags.push_back(e.issue(kind, area.stream + i * kBlockBytes, (dir ? axi_b : axi_a) + i * kBlockBytes));
      }
      for (int t : tags) e.wait(t, "throughput move");
      uint64_t cycles = tb.cycle - start;
      printf("block throughput, %s: %s %.2f bytes/cycle (8 KB in %" PRIu64 " cycles)\n", fabric,
             dir ? "bank to AXI4" : "AXI4 to bank", 8.0 * kBlockBytes / cycles, cycles);
      for (int t : tags)
        if (e.error_bit(t)) tb.error("throughput move %d ended with an error", t);
    }
    for (unsigned i = 0; i < 8; i++) {
      std::vector<uint32_t> words = read_block(tb, area.stream + i * kBlockBytes, nullptr);
      for (uint32_t w = 0; w < kBlockBytes / 4; w++) {
        if (words[w] != axi_word(tb, axi_a + i * kBlockBytes + 4 * w)) {
          tb.error("throughput move %u, %s: word %u differs from its source", i, fabric, w);
          break;
        }
        if (words[w] != axi_word(tb, axi_b + i * kBlockBytes + 4 * w)) {
          tb.error("throughput move %u back, %s: word %u differs", i, fabric, w);
          break;
        }
      }
    }
  };
  measure("random backpressure");
  tb.axi.ready_percent = 100;
  tb.axi.response_delay_max = 0;
  tb.axi.beat_gap_max = 0;
  measure("fabric keeping up");
  tb.axi.ready_percent = 70;
  tb.axi.response_delay_max = 24;
  tb.axi.beat_gap_max = 3;

  // a DECERR on the second read burst poisons its 256 bytes in the bank
  uint32_t axi_errs = tb.reg_read(REG_ERR_AXI);
  uint32_t uncorrected = tb.reg_read(REG_ERR_UNCORRECTED);
  const uint64_t axi_c = 0x300000000ull;
  const uint32_t poisoned_local = area.poisoned;
  fill_axi(tb, axi_c, kBlockBytes);
  tb.axi.forced_resp[axi_c + 256] = kRespDecerr;
  e.run(kFromAxi, poisoned_local, axi_c, true, "AXI4 to bank with DECERR");
  tb.axi.forced_resp.clear();
  check_block_from_axi(tb, poisoned_local, axi_c, {axi_c + 256}, "AXI4 to bank with DECERR");
  expect_reg(tb, REG_ERR_AXI, axi_errs + 1, "ERR_AXI after a DECERR burst");
  irq = tb.reg_read(REG_IRQ_STATUS);
  if ((irq & kIrqBlockError) == 0) tb.error("IRQ_STATUS %#x lacks the block error bit", irq);
  tb.reg_write(REG_IRQ_STATUS, 0xF);

  // the poisoned block as a source: those bytes are not written toward AXI4
  const uint64_t axi_d = 0x400000000ull;
  fill_axi(tb, axi_d, kBlockBytes);
  std::vector<uint32_t> d_old;
  for (uint32_t i = 0; i < kBlockBytes; i += 4) d_old.push_back(axi_word(tb, axi_d + i));
  std::vector<uint32_t> c_words;
  for (uint32_t i = 0; i < kBlockBytes; i += 4) c_words.push_back(axi_word(tb, axi_c + i));
  std::vector<bool> bad(128, false);
  for (unsigned w = 32; w < 64; w++) bad[w] = true;
  e.run(kToAxi, poisoned_local, axi_d, true, "bank to AXI4 from poison");
  check_axi_from_block(tb, axi_d, c_words, d_old, bad, "bank to AXI4 from poison");
  expect_reg(tb, REG_ERR_UNCORRECTED, uncorrected, "ERR_UNCORRECTED after poison read back");

  // corrected and uncorrectable words in the source
  uint32_t corrected = tb.reg_read(REG_ERR_CORRECTED);
  const uint32_t ecc_local = area.ecc;
  e.run(kFromAxi, ecc_local, axi_a, false, "ECC source load");
  std::vector<uint32_t> ecc_source = read_block(tb, ecc_local, nullptr);
  bool placed = place_error(tb, ecc_local + 0x48, 1) && place_error(tb, ecc_local + 0x210, 2);
  if (placed) {
    const uint64_t axi_e = 0x500000000ull;
    fill_axi(tb, axi_e, kBlockBytes);
    std::vector<uint32_t> e_old;
    for (uint32_t i = 0; i < kBlockBytes; i += 4) e_old.push_back(axi_word(tb, axi_e + i));
    std::vector<bool> ecc_bad(128, false);
    ecc_bad[0x210 / 8] = true;
    e.run(kToAxi, ecc_local, axi_e, true, "bank to AXI4 with ECC errors");
    check_axi_from_block(tb, axi_e, ecc_source, e_old, ecc_bad, "bank to AXI4 with ECC errors");
    expect_reg(tb, REG_ERR_CORRECTED, corrected + 1, "ERR_CORRECTED after one single-bit error");
    expect_reg(tb, REG_ERR_UNCORRECTED, uncorrected + 1, "ERR_UNCORRECTED after one double-bit error");
  }

  // a SLVERR on a write burst
  axi_errs = tb.reg_read(REG_ERR_AXI);
  const uint64_t axi_f = 0x600000000ull;
  tb.axi.forced_resp[axi_f + 512] = kRespSlverr;
  e.run(kToAxi, local, axi_f, true, "bank to AXI4 with SLVERR");
  tb.axi.forced_resp.clear();
  expect_reg(tb, REG_ERR_AXI, axi_errs + 1, "ERR_AXI after a SLVERR write");

  // a full queue, a reserved kind and a block beyond MEM_SIZE are refused and counted
  uint32_t access = tb.reg_read(REG_ERR_ACCESS);
  tb.axi.ready_percent = 0;
  std::vector<int> held;
  for (unsigned i = 0; i < 4; i++) held.push_back(e.issue(kToAxi, local, axi_b + i * kBlockBytes));
  for (int t : held)
    if (t < 0) tb.error("command refused with fewer than four in the queue");
  uint32_t status = tb.reg_read(REG_BLK_STATUS);
  if (ALP_BLK_STATUS_QUEUED(status) != ALP_BLK_QUEUE_DEPTH || !(status & ALP_BLK_STATUS_BUSY)) tb.error("BLK_STATUS %#x with four commands queued", status);
  uint32_t resp = 0;
  if (e.issue(kFromAxi, local, axi_a, &resp) >= 0 || resp != kRespSlverr)
    tb.error("fifth command answered %u, expected SLVERR", resp);
  if (tb.reg_write(REG_BANK_DEFECT, 0) != kRespSlverr) tb.error("BANK_DEFECT write accepted while the engine is busy");
  tb.axi.ready_percent = 70;
  for (int t : held) e.wait(t, "queued move");
  if (e.issue(kReservedKind, local, axi_a, &resp) >= 0) tb.error("reserved kind accepted");
  // with the top bank defective the last blocks lie beyond MEM_SIZE
  uint32_t banks = tb.reg_read(REG_BANK_DEFECT);
  tb.reg_write(REG_BANK_DEFECT, banks | 1u << (tb.cfg.banks - 1));
  uint32_t mem_size = tb.reg_read(REG_MEM_SIZE);
  if (e.issue(kFromAxi, mem_size, axi_a, &resp) >= 0) tb.error("block at MEM_SIZE accepted");
  tb.reg_write(REG_BANK_DEFECT, banks);
  expect_reg(tb, REG_ERR_ACCESS, access + 4, "ERR_ACCESS after four refusals");

  // every error counter from just below the top, each ECC event on a clean word of its own
  e.run(kFromAxi, ecc_local, axi_a, false, "ECC block restored");
  uint32_t next_word = 0x100;
  std::vector<std::function<void()>> events(6);
  events[0] = [&] {
    next_word += 8;
    if (place_error(tb, ecc_local + next_word, 1)) e.run(kToAxi, ecc_local, axi_b, false, "corrected event");
  };
  events[1] = [&] {
    next_word += 8;
    if (place_error(tb, ecc_local + next_word, 2)) e.run(kToAxi, ecc_local, axi_b, true, "uncorrected event");
  };
  events[4] = [&] {
    tb.axi.forced_resp[axi_f] = kRespSlverr;
    e.run(kToAxi, local, axi_f, true, "AXI error event");
    tb.axi.forced_resp.clear();
  };
  events[5] = [&] { tb.reg_write(REG_TICK_PERIOD, 0); };
  counter_saturation(tb, events);

  printf("block moves: %" PRIu64 " bursts written, %" PRIu64 " read, %zu answered with errors\n", tb.axi.bursts_written,
         tb.axi.bursts_read, tb.axi.error_bursts.size());
  return tb.errors ? 1 : 0;
}

// the program image comes from AXI4 memory through the engine, then runs as usual
int block_boot(Tb &tb) {
  std::vector<uint32_t> words = read_words(plusarg_str("image", ""));
  if (words.empty()) {
    tb.error("no program image");
    return 1;
  }
  if (!start_cluster(tb)) return 1;
  Engine e(tb);
  const uint64_t image_axi = 0x7000000000ull;
  uint32_t bytes = (uint32_t)words.size() * 4;
  uint32_t blocks = (bytes + kBlockBytes - 1) / kBlockBytes;
  for (uint32_t i = 0; i < blocks * kBlockBytes / 4; i++) {
    uint32_t w = i < words.size() ? words[i] : 0;
    for (int b = 0; b < 4; b++) tb.axi.poke(image_axi + 4 * i + b, (uint8_t)(w >> (8 * b)));
  }
  uint64_t start = tb.cycle;
  std::vector<int> tags;
  for (uint32_t b = 0; b < blocks; b++) {
    while (ALP_BLK_STATUS_QUEUED(tb.reg_read(REG_BLK_STATUS)) >= ALP_BLK_QUEUE_DEPTH) tb.step();
    tags.push_back(e.issue(kFromAxi, b * kBlockBytes, image_axi + b * kBlockBytes));
  }
  for (int t : tags) {
    e.wait(t, "boot load");
    if (e.error_bit(t)) tb.error("boot load block with tag %d ended with an error", t);
  }
  tb.note("boot load of %u blocks through the block engine in %" PRIu64 " cycles", blocks, tb.cycle - start);
  std::vector<LiteOpP> reads;
  for (size_t i = 0; i < words.size(); i++) reads.push_back(tb.lite.read(kWindowBit | (uint32_t)(4 * i)));
  tb.run_until([&] { return tb.lite.idle(); }, 40 * words.size() + 1000, "the image read-back");
  unsigned wrong = 0;
  std::vector<unsigned> per_burst((words.size() + 63) / 64, 0);
  for (size_t i = 0; i < words.size(); i++)
    if (reads[i]->rdata != words[i] || reads[i]->resp != kRespOkay) {
      per_burst[i / 64]++;
      if (wrong++ < 4) tb.error("image word %zu reads %#x, loaded %#x", i, reads[i]->rdata, words[i]);
    }
  for (size_t b = 0; b < per_burst.size(); b++)
    if (per_burst[b]) tb.note("burst %zu of the image: %u words wrong", b, per_burst[b]);
  if (wrong) return 1;

  // The slice scoreboard learns memory contents from window writes only, so the checked image
  // is written once more, unchanged, through the window.
  for (size_t i = 0; i < words.size(); i++) tb.lite.write(kWindowBit | (uint32_t)(4 * i), words[i]);
  tb.run_until([&] { return tb.lite.idle(); }, 40 * words.size() + 1000, "the image rewrite");

  uint32_t start_mask = (uint32_t)plusarg_u64("threads", 0xFFFFFFFF) & (tb.cfg.threads() >= 32 ? 0xFFFFFFFFu : (1u << tb.cfg.threads()) - 1);
  tb.reg_write(REG_BOOT_PC, (uint32_t)kLocalBase);
  tb.reg_write(REG_BAR_PRESET, 0x55);
  tb.retire.set_participants(start_mask, 0x55);
  tb.reg_write(REG_RUN_START, start_mask);
  uint64_t run_start = tb.cycle;
  uint32_t passed = 0;
  while (passed != start_mask && !tb.watchdog_fired && tb.errors == 0) {
    for (unsigned t = 0; t < 32; t++) {
      if (!(((start_mask & ~passed) >> t) & 1)) continue;
      uint32_t v = tb.reg_read(REG_MAILBOX + 4 * t);
      if (v == kMailboxPass) passed |= 1u << t;
      else if (v != 0) tb.error("thread %u wrote %#x to its mailbox", t, v);
    }
    for (int i = 0; i < 64; i++) tb.step();
  }
  tb.watchdog_fired = false;
  tb.budget = tb.cycle + 200000;
  tb.reg_write(REG_RUN_STOP, start_mask);
  tb.run_until([&] { return (tb.reg_read(REG_STOPPED) & start_mask) == start_mask; }, 20000, "the threads to stop");
  tb.retire.finish();
  std::string checks = plusarg_str("checks", "");
  if (!checks.empty()) check_memory(tb, checks);
  printf("run: %" PRIu64 " cycles to the last report, threads passed %#x of %#x\n", tb.cycle - run_start, passed,
         start_mask);
  return tb.errors ? 1 : 0;
}

// one reset while a burst is open; cluster resets clear the engine, fabric resets fail the move
void reset_in_burst(Tb &tb, Engine &e, bool cluster, bool read_burst, uint32_t local) {
  const char *what = cluster ? (read_burst ? "cluster reset in a read burst" : "cluster reset in a write burst")
                             : (read_burst ? "fabric reset in a read burst" : "fabric reset in a write burst");
  const uint64_t axi_src = 0x100000000ull;
  const uint64_t axi_dst = 0x100010000ull;
  fill_axi(tb, axi_src, kBlockBytes);
  tb.axi.ready_percent = 40;
  unsigned beats = 0;
  bool watching = true;
  tb.committers.push_back([&] {
    if (!watching) return;
    if (read_burst && tb.dut->i_axi_rvalid && tb.dut->o_axi_rready) beats++;
    if (!read_burst && tb.dut->o_axi_wvalid && tb.dut->i_axi_wready) beats++;
  });
  int tag = e.issue(read_burst ? kFromAxi : kToAxi, local, read_burst ? axi_src : axi_dst);
  if (tag < 0) tb.error("%s: command refused", what);
  unsigned cut = 5 + tb.rnd(6);
  tb.run_until([&] { return beats >= cut; }, 20000, "beats of the burst");
  watching = false;
  tb.committers.pop_back();
  if (read_burst ? tb.dut->i_axi_rlast : tb.dut->o_axi_wlast) tb.step();
  uint32_t axi_errs = tb.reg_read(REG_ERR_AXI);
  tb.note("%s after %u beats", what, beats);

  // the command is written so that it reaches the control block in the first cycle after the reset
  Command next = make_command(kFromAxi, local + kBlockBytes, axi_src);
  if (cluster) {
    tb.rst_n = false;
    for (int i = 0; i < 12; i++) tb.step();
    if (next.lo != 0) tb.error("%s: probe command needs a low word", what);
    unsigned saved = tb.lite.valid_delay_max;
    tb.lite.valid_delay_max = 0;
    LiteOpP op = tb.lite.write(REG_BLK_CMD_HI, next.hi);
    tb.step();
    tb.rst_n = true;
    uint64_t release = tb.cycle;
    tb.lite.valid_delay_max = saved;
    tb.run_until([&] { return op->done; }, 4000, "the first command after the reset");
    if (!op->done || op->resp != kRespOkay) tb.error("%s: first command refused", what);
    if (op->accept_cycle > release + 1 + tb.reset_latency)
      tb.error("%s: first command accepted %" PRIu64 " cycles after the reset", what, op->accept_cycle - release);
  } else {
    tb.reg_write(REG_BLK_CMD_LO, next.lo);
    tb.axi_rst_n = false;
    for (int i = 0; i < 12; i++) tb.step();
    unsigned saved = tb.lite.valid_delay_max;
    tb.lite.valid_delay_max = 0;
    tb.axi_rst_n = true;
    LiteOpP op = tb.lite.write(REG_BLK_CMD_HI, next.hi);
    tb.step();
    if (!tb.dut->i_lite_awvalid && !op->accepted) tb.error("%s: command not presented in the first cycle", what);
    tb.lite.valid_delay_max = saved;
    tb.run_until([&] { return op->done; }, 4000, "the first command after the reset");
    if (!op->done || op->resp != kRespOkay) tb.error("%s: first command refused", what);
    if (!e.wait(tag, what)) return;
    if (!e.error_bit(tag)) tb.error("%s: the interrupted move ended without an error", what);
    if (tb.reg_read(REG_ERR_AXI) <= axi_errs) tb.error("%s: ERR_AXI did not count the failed burst", what);
  }
  int next_tag = cluster ? 0 : (tag + 1) & 0xF;
  e.wait(next_tag, what);
  if (e.error_bit(next_tag)) tb.error("%s: the move after the reset ended with an error", what);
  check_block_from_axi(tb, local + kBlockBytes, axi_src, {}, what);
  tb.axi.ready_percent = 70;
}

int block_reset(Tb &tb) {
  if (!start_cluster(tb)) return 1;
  Engine e(tb);
  const uint32_t local = layout_for(tb).reset;
  for (bool cluster : {true, false})
    for (bool read_burst : {true, false}) reset_in_burst(tb, e, cluster, read_burst, local);
  printf("block reset: %" PRIu64 " bursts written, %" PRIu64 " read\n", tb.axi.bursts_written, tb.axi.bursts_read);
  return tb.errors ? 1 : 0;
}

// a move toward a neighbor whose link is down: every line write comes back undeliverable
int block_remote_down(Tb &tb) {
  if (!start_cluster(tb)) return 1;
  Engine e(tb);
  uint32_t mesh = tb.reg_read(REG_ERR_MESH);
  uint64_t far = kRemoteBase | (uint64_t)1 << kClusterShift | 0x8000;
  const uint32_t local = layout_for(tb).local;
  e.run(kRemote, local, far, true, "bank to a cluster behind a down link");
  uint32_t counted = tb.reg_read(REG_ERR_MESH) - mesh;
  printf("block remote: ERR_MESH counted %u for 16 undeliverable line writes\n", counted);
  if (counted != 32) tb.error("ERR_MESH counted %u, expected 16 drops and 16 failed line writes", counted);

  // the same move from just below the top of ERR_MESH
  uint32_t *storage = counter_storage(tb);
  if (storage) {
    storage[3] = 0xFFFFFFF0u;
    tb.step();
    e.run(kRemote, local, far, true, "line writes into a saturating ERR_MESH");
    expect_reg(tb, REG_ERR_MESH, 0xFFFFFFFFu, "ERR_MESH saturated");
  } else {
    tb.error("the error counters are not visible to the harness");
  }
  return tb.errors ? 1 : 0;
}

ScenarioRegistration reg_moves("block_moves", block_moves);
ScenarioRegistration reg_boot("block_boot", block_boot);
ScenarioRegistration reg_reset("block_reset", block_reset);
ScenarioRegistration reg_remote("block_remote_down", block_remote_down);

}  // namespace

}  // namespace alp
