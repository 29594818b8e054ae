#include <cinttypes>
#include <cstdio>
#include <map>
#include <vector>

#include "alp_tb.h"

namespace alp {

bool check_identity(Tb &tb);
uint32_t expected_subst(const Config &cfg, uint32_t quad_defect);

namespace {
constexpr uint32_t kRegSpace = 0x1000;
constexpr uint32_t kMailboxes = 32;

constexpr uint32_t kTickReset = 0x1000;
constexpr uint32_t kAllSubstIdentity = 0x00FAC688;
constexpr unsigned kKindToAxi = ALP_BLK_BANK_TO_AXI;
constexpr unsigned kKindFromAxi = ALP_BLK_AXI_TO_BANK;
constexpr unsigned kKindReserved = 3;
constexpr uint32_t kBlockBytes = 1024;
constexpr unsigned kQueueDepth = ALP_BLK_QUEUE_DEPTH;
constexpr uint64_t kFarBase = 0x100000;
constexpr uint64_t kDoneLimit = 60000;

constexpr uint32_t kIrqBlockDone = ALP_IRQ_BLOCK_DONE;
constexpr uint32_t kIrqBlockError = ALP_IRQ_BLOCK_ERROR;
constexpr uint32_t kIrqTraceFull = ALP_IRQ_TRACE_FULL;
constexpr uint32_t kIrqTraceStopped = ALP_IRQ_TRACE_STOPPED;
constexpr uint32_t kIrqBits = ALP_IRQ_MASK;
constexpr uint32_t kTracePtrMask = ALP_TRACE_PTR_MASK;
constexpr uint64_t kTraceStatusLimit = 2000;

struct RegTest {
  Tb &tb;
  uint32_t access_errors = 0;
  unsigned probes = 0;
  // TRACE_DATA_HI reads since TRACE_RPTR was last written, each of which moves it on by one
  uint32_t trace_reads = 0;

  uint32_t thread_mask() const { return tb.cfg.threads() >= 32 ? 0xFFFFFFFFu : (1u << tb.cfg.threads()) - 1; }
  uint32_t absent_banks() const { return 0xFFu & ~((1u << tb.cfg.banks) - 1); }
  uint32_t absent_quads() const { return 0xFFu & ~((1u << tb.cfg.quads) - 1); }
  uint32_t mem_size(uint32_t bank_defect) const {
    return (uint32_t)__builtin_popcount(~(bank_defect | absent_banks()) & 0xFFu) * tb.cfg.bank_bytes;
  }

  // the whole register space after reset, from the register table
  std::map<uint32_t, uint32_t> reset_map() const {
    std::map<uint32_t, uint32_t> m;
    for (uint32_t off = 0; off < kRegSpace; off += 4) m[off] = 0;
    m[REG_ID] = kClusterMagic;
    m[REG_CONFIG] = tb.cfg.quads << ALP_CONFIG_QUADS_SHIFT | tb.cfg.slices << ALP_CONFIG_SLICES_SHIFT |
                    tb.cfg.banks << ALP_CONFIG_BANKS_SHIFT;
    m[REG_BOOT_PC] = (uint32_t)kLocalBase;
    m[REG_MEM_STATUS] = 1;
    m[REG_STOPPED] = 0xFFFFFFFF;
    m[REG_BANK_DEFECT] = absent_banks();
    m[REG_QUAD_DEFECT] = absent_quads();
    m[REG_MEM_SIZE] = mem_size(0);
    m[REG_SLICE_SUBST] = expected_subst(tb.cfg, 0);
    m[REG_TICK_PERIOD] = kTickReset;
    return m;
  }

  void expect(uint32_t reg, uint32_t value, const char *what) {
    uint32_t resp = 0;
    uint32_t got = tb.reg_read(reg, &resp);
    probes++;
    if (got != value || resp != kRespOkay)
      tb.error("regs: %s: %#05x reads %#x resp %u, expected %#x OKAY", what, reg, got, resp, value);
  }

  void write_ok(uint32_t addr, uint32_t value, const char *what) {
    uint32_t resp = tb.reg_write(addr, value);
    probes++;
    if (resp != kRespOkay) tb.error("regs: %s: write of %#x to %#x answered %u, expected OKAY", what, value, addr, resp);
  }

  // a refused access: SLVERR, and one more in ERR_ACCESS
  void refused(LiteOpP op, const char *what) {
    tb.run_until([&] { return op->done; }, 4000, what);
    probes++;
    access_errors++;
    if (!op->done || op->resp != kRespSlverr)
      tb.error("regs: %s at %#x answered %u, expected SLVERR", what, op->addr, op->done ? op->resp : 0xFFu);
    if (!op->write && op->rdata != 0) tb.error("regs: %s at %#x returned %#x with SLVERR, expected 0", what, op->addr, op->rdata);
  }

  void count_check(const char *when) {
    uint32_t got = tb.reg_read(REG_ERR_ACCESS);
    probes++;
    if (got != access_errors) tb.error("regs: ERR_ACCESS reads %u %s, expected %u", got, when, access_errors);
  }

  // The trace buffer's contents are undefined after reset, so TRACE_DATA may read any value. The
  // map reads TRACE_RPTR before TRACE_DATA_HI, whose read moves the pointer on.
  static bool any_value(uint32_t off) { return off == REG_TRACE_DATA_LO || off == REG_TRACE_DATA_HI; }

  unsigned compare_map(std::map<uint32_t, uint32_t> want, uint32_t alias, const char *what) {
    want[REG_TRACE_RPTR] = trace_reads & kTracePtrMask;
    std::vector<std::pair<uint32_t, LiteOpP>> ops;
    for (auto &w : want) ops.push_back({w.first, tb.lite.read(alias | w.first)});
    tb.run_until([&] { return tb.lite.idle(); }, 40 * ops.size() + 2000, "the register map reads");
    trace_reads++;
    unsigned wrong = 0;
    for (auto &o : ops) {
      probes++;
      uint32_t expect = want.at(o.first);
      bool value_ok = any_value(o.first) || o.second->rdata == expect;
      if (o.second->done && o.second->resp == kRespOkay && value_ok) continue;
      if (wrong++ < 8)
        tb.error("regs: %s: offset %#05x (address %#x) reads %#x resp %u, expected %#x OKAY", what, o.first,
                 alias | o.first, o.second->rdata, o.second->resp, expect);
    }
    tb.note("regs: %s: %zu offsets, %u wrong", what, ops.size(), wrong);
    return wrong;
  }

  // every offset that holds no RW or write-only register, nor a counter or IRQ_STATUS
  static bool passive(uint32_t off) {
    switch (off) {
      case REG_BOOT_PC:
      case REG_RUN_START:
      case REG_RUN_STOP:
      case REG_MSIP_SET:
      case REG_MSIP_CLEAR:
      case REG_BANK_DEFECT:
      case REG_QUAD_DEFECT:
      case REG_BAR_SCOPE:
      case REG_BAR_PRESET:
      case REG_TICK_PERIOD:
      case REG_IRQ_ENABLE:
      case REG_IRQ_STATUS:
      case REG_BLK_CMD_LO:
      case REG_BLK_CMD_HI:
      case REG_TRACE_CTRL:
      case REG_TRACE_MASK:
      case REG_TRACE_LOST:
      case REG_TRACE_RPTR:
        return false;
      default:
        break;
    }
    if (off >= REG_ERR_CORRECTED && off <= REG_ERR_ACCESS) return false;
    if (off >= REG_MAILBOX && off < REG_MAILBOX + 4 * kMailboxes) return false;
    return true;
  }

  void passive_writes(uint32_t value) {
    std::vector<std::pair<uint32_t, LiteOpP>> ops;
    for (uint32_t off = 0; off < kRegSpace; off += 4)
      if (passive(off)) ops.push_back({off, tb.lite.write(off, value)});
    tb.run_until([&] { return tb.lite.idle(); }, 40 * ops.size() + 2000, "writes to read-only and empty offsets");
    for (auto &o : ops) {
      probes++;
      if (!o.second->done || o.second->resp != kRespOkay)
        tb.error("regs: write of %#x to read-only or empty offset %#05x answered %u, expected OKAY", value, o.first,
                 o.second->resp);
    }
  }

  void field_masks() {
    struct Rw {
      uint32_t reg;
      uint32_t write;
      uint32_t read;
    };
    const Rw rw[] = {{REG_BOOT_PC, 0xC0DE0004, 0xC0DE0004}, {REG_BAR_SCOPE, 0xFFFFFFFF, 0xF},
                     {REG_BAR_SCOPE, 0xFFFFFFF0, 0x0},         {REG_TICK_PERIOD, 0xFFFFFFFF, 0xFFFFFFFF},
                     {REG_TICK_PERIOD, 0x1, 0x1},               {REG_IRQ_ENABLE, 0xFFFFFFC0, 0x0},
                     {REG_IRQ_ENABLE, 0xFFFFFFF0, 0x30},       {REG_IRQ_ENABLE, 0xFFFFFFFF, kIrqBits},
                     {REG_BLK_CMD_LO, 0xFFFFFFFF, 0xFFFFFFFF}, {REG_MAILBOX + 4 * 31, 0xFFFFFFFF, 0xFFFFFFFF},
                     {REG_TRACE_CTRL, 0xFFFFFFFE, 0x6},        {REG_TRACE_CTRL, 0x2, 0x2},
                     {REG_TRACE_MASK, 0xFFFFFFFF, thread_mask()}, {REG_TRACE_MASK, 0x5A5A5A5A, 0x5A5A5A5A & thread_mask()},
                     {REG_TRACE_RPTR, 0xFFFFFFFF, kTracePtrMask}, {REG_TRACE_RPTR, 0x12345, 0x345}};
    for (const Rw &r : rw) {
      write_ok(r.reg, r.write, "read/write field");
      expect(r.reg, r.read, "read/write field");
    }
    write_ok(REG_BOOT_PC, (uint32_t)kLocalBase, "restore");
    write_ok(REG_TICK_PERIOD, kTickReset, "restore");
    write_ok(REG_IRQ_ENABLE, 0, "restore");
    write_ok(REG_BLK_CMD_LO, 0, "restore");
    write_ok(REG_MAILBOX + 4 * 31, 0, "restore");
    write_ok(REG_TRACE_CTRL, 0, "restore");
    write_ok(REG_TRACE_MASK, 0, "restore");
    write_ok(REG_TRACE_RPTR, 0, "restore");
    trace_reads = 0;
    for (uint32_t t = 0; t < kMailboxes; t++) write_ok(REG_MAILBOX + 4 * t, 0x3C000000u ^ (t * 0x01010101u), "mailbox");
    for (uint32_t t = 0; t < kMailboxes; t++) expect(REG_MAILBOX + 4 * t, 0x3C000000u ^ (t * 0x01010101u), "mailbox");
    for (uint32_t t = 0; t < kMailboxes; t++) write_ok(REG_MAILBOX + 4 * t, 0, "mailbox");
  }

  void defect_maps() {
    const uint32_t banks[] = {0xFFFFFF00, 0x01, 0x80, 0x5A, 0xFF, 0x00};
    for (uint32_t b : banks) {
      write_ok(REG_BANK_DEFECT, b, "BANK_DEFECT while idle");
      uint32_t map = (b & 0xFF) | absent_banks();
      expect(REG_BANK_DEFECT, map, "BANK_DEFECT");
      expect(REG_MEM_SIZE, mem_size(b & 0xFF), "MEM_SIZE after a BANK_DEFECT write");
    }
    const uint32_t quads[] = {0xFFFFFF00, 0x01, 0x05, 0x80, 0x00};
    for (uint32_t q : quads) {
      write_ok(REG_QUAD_DEFECT, q, "QUAD_DEFECT while idle");
      uint32_t map = (q & 0xFF) | absent_quads();
      expect(REG_QUAD_DEFECT, map, "QUAD_DEFECT");
      expect(REG_SLICE_SUBST, expected_subst(tb.cfg, map), "SLICE_SUBST after a QUAD_DEFECT write");
    }

    // with every quad disabled each slice serves itself, and no thread can start
    write_ok(REG_QUAD_DEFECT, 0xFF, "QUAD_DEFECT of every quad");
    expect(REG_SLICE_SUBST, kAllSubstIdentity, "SLICE_SUBST with every quad disabled");
    write_ok(REG_RUN_START, 0xFFFFFFFF, "RUN_START of disabled quads");
    for (int i = 0; i < 32; i++) tb.step();
    expect(REG_RUNNING, 0, "RUNNING after a start of disabled quads");
    expect(REG_STOPPED, 0xFFFFFFFF, "STOPPED after a start of disabled quads");
    write_ok(REG_QUAD_DEFECT, 0, "QUAD_DEFECT restore");
    expect(REG_SLICE_SUBST, expected_subst(tb.cfg, absent_quads()), "SLICE_SUBST restored");

    // a stop of a stopped thread is ignored
    write_ok(REG_RUN_STOP, 0xFFFFFFFF, "RUN_STOP of stopped threads");
    expect(REG_STOPPED, 0xFFFFFFFF, "STOPPED after a stop of stopped threads");
    expect(REG_RUNNING, 0, "RUNNING after a stop of stopped threads");
  }

  void msip() {
    uint32_t mask = thread_mask();
    write_ok(REG_MSIP_SET, 0xFFFFFFFF, "MSIP_SET");
    expect(REG_MSIP, mask, "MSIP after a set of every bit");
    write_ok(REG_MSIP_CLEAR, 0xFFFF0000, "MSIP_CLEAR");
    expect(REG_MSIP, mask & 0xFFFF, "MSIP after a clear of the upper half");
    write_ok(REG_MSIP_SET, 0x00010000, "MSIP_SET");
    write_ok(REG_MSIP_CLEAR, 0x0000FFFE, "MSIP_CLEAR");
    expect(REG_MSIP, mask & 0x00010001, "MSIP after a set and a clear");
    write_ok(REG_MSIP_CLEAR, 0xFFFFFFFF, "MSIP_CLEAR");
    expect(REG_MSIP, 0, "MSIP after a clear of every bit");
    write_ok(REG_BAR_PRESET, 0xFF, "BAR_PRESET");
    expect(REG_BAR_PRESET, 0, "BAR_PRESET");
  }

  uint32_t trace_status_wait(uint32_t want, const char *what) {
    uint64_t start = tb.cycle;
    uint32_t status = tb.reg_read(REG_TRACE_STATUS);
    while (status != want && tb.cycle - start < kTraceStatusLimit && !tb.watchdog_fired)
      status = tb.reg_read(REG_TRACE_STATUS);
    probes++;
    if (status != want) tb.error("regs: TRACE_STATUS reads %#x %s, expected %#x", status, what, want);
    return status;
  }

  // A trace of no thread: enabled, it is active and TRACE_DATA reads 0 without moving the read
  // pointer; disabled, it stops, raises IRQ_STATUS bit 5 and leaves no record.
  void trace() {
    write_ok(REG_TRACE_RPTR, 7, "TRACE_RPTR");
    write_ok(REG_TRACE_CTRL, 0x1, "TRACE_CTRL enable");
    trace_status_wait(0x1, "after the enable");
    expect(REG_TRACE_CTRL, 0x1, "TRACE_CTRL while tracing");
    expect(REG_TRACE_DATA_LO, 0, "TRACE_DATA_LO while tracing");
    expect(REG_TRACE_DATA_HI, 0, "TRACE_DATA_HI while tracing");
    expect(REG_TRACE_RPTR, 7, "TRACE_RPTR after TRACE_DATA_HI reads while tracing");
    write_ok(REG_TRACE_CTRL, 0x0, "TRACE_CTRL disable");
    trace_status_wait(0x4, "after the disable");
    expect(REG_TRACE_WPTR, 0, "TRACE_WPTR after a trace of no thread");
    expect(REG_TRACE_LOST, 0, "TRACE_LOST after a trace of no thread");
    expect(REG_IRQ_STATUS, kIrqTraceStopped, "IRQ_STATUS after the trace stopped");
    write_ok(REG_IRQ_STATUS, kIrqTraceFull | kIrqTraceStopped, "IRQ_STATUS clear");
    expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after its clear");

    // a stopped trace reads records, and TRACE_DATA_HI moves the pointer on, wrapping
    tb.reg_read(REG_TRACE_DATA_LO);
    tb.reg_read(REG_TRACE_DATA_HI);
    expect(REG_TRACE_RPTR, 8, "TRACE_RPTR after a TRACE_DATA_HI read");
    write_ok(REG_TRACE_RPTR, kTracePtrMask, "TRACE_RPTR at the last record");
    tb.reg_read(REG_TRACE_DATA_HI);
    expect(REG_TRACE_RPTR, 0, "TRACE_RPTR after a read of the last record");
    write_ok(REG_TRACE_LOST, 0xFFFFFFFF, "TRACE_LOST clear");
    expect(REG_TRACE_LOST, 0, "TRACE_LOST after a write");
    expect(REG_TRACE_STATUS, 0x4, "TRACE_STATUS once stopped");
  }

  // The refused window accesses come first, while memory holds the zeros of the sweep, so
  // that a write which should have been refused shows up later as a nonzero word.
  void access_rules() {
    uint32_t top = mem_size(0);
    uint32_t defect = 0;
    if (top == 0x200000) {
      defect = 0x80;
      write_ok(REG_BANK_DEFECT, defect, "BANK_DEFECT for a short memory");
      top = mem_size(defect);
    }
    expect(REG_MEM_SIZE, top, "MEM_SIZE");
    refused(tb.lite.read(kWindowBit | top), "window read at MEM_SIZE");
    refused(tb.lite.write(kWindowBit | (top + 4), 0xDEADBEEF), "window write above MEM_SIZE");
    refused(tb.lite.write(kWindowBit | 0x1FFFFC, 0xDEADBEEF), "window write at the top offset");
    refused(tb.lite.read(kWindowBit | 0x1FFFFC), "window read at the top offset");
    uint32_t block_hi = block_command_hi(kKindFromAxi, top, 0);
    write_ok(REG_BLK_CMD_LO, (uint32_t)kFarBase, "BLK_CMD_LO");
    refused(tb.lite.write(REG_BLK_CMD_HI, block_hi), "block command at MEM_SIZE");
    count_check("after the accesses at MEM_SIZE");
    if (defect) write_ok(REG_BANK_DEFECT, 0, "BANK_DEFECT restore");
    expect(REG_MEM_SIZE, mem_size(0), "MEM_SIZE restored");
    uint32_t resp = 0;
    uint32_t word = tb.window_read(mem_size(0) - 4, &resp);
    if (word != 0 || resp != kRespOkay)
      tb.error("regs: top word reads %#x resp %u after refused writes, expected 0 OKAY", word, resp);
    if (defect) {
      word = tb.window_read(top + 4, &resp);
      if (word != 0 || resp != kRespOkay)
        tb.error("regs: offset %#x reads %#x resp %u after a refused write, expected 0", top + 4, word, resp);
    }

    // partial strobes on a register
    write_ok(REG_MAILBOX + 4 * 3, 0x11111111, "mailbox");
    const uint8_t strobes[] = {0x0, 0x1, 0x3, 0x7, 0x8, 0xE};
    for (uint8_t s : strobes) refused(tb.lite.write(REG_MAILBOX + 4 * 3, 0x22222222, s), "register write with a partial WSTRB");
    expect(REG_MAILBOX + 4 * 3, 0x11111111, "mailbox after partial writes");
    refused(tb.lite.write(REG_BOOT_PC, 0x90000000, 0xC), "BOOT_PC write with a partial WSTRB");
    expect(REG_BOOT_PC, (uint32_t)kLocalBase, "BOOT_PC after a partial write");

    // unaligned addresses
    refused(tb.lite.read(REG_MAILBOX + 4 * 3 + 1), "unaligned register read");
    refused(tb.lite.read(REG_ID + 2), "unaligned register read");
    refused(tb.lite.write(REG_MAILBOX + 4 * 3 + 2, 0x33333333), "unaligned register write");
    refused(tb.lite.write(REG_MAILBOX + 4 * 3 + 3, 0x33333333, 0x1), "unaligned register write");
    expect(REG_MAILBOX + 4 * 3, 0x11111111, "mailbox after unaligned writes");
    const uint32_t word_at = 0x2000;
    write_ok(kWindowBit | word_at, 0x0BADCAFE, "window write");
    refused(tb.lite.write(kWindowBit | (word_at + 1), 0x44444444), "unaligned window write");
    refused(tb.lite.write(kWindowBit | (word_at + 2), 0x44444444, 0x3), "unaligned window write");
    refused(tb.lite.read(kWindowBit | (word_at + 3)), "unaligned window read");
    word = tb.window_read(word_at, &resp);
    if (word != 0x0BADCAFE || resp != kRespOkay)
      tb.error("regs: window word reads %#x resp %u after unaligned writes, expected 0xbadcafe", word, resp);

    // a window write merges its enabled bytes
    LiteOpP merge = tb.lite.write(kWindowBit | word_at, 0x55AA55AA, 0x5);
    tb.run_until([&] { return merge->done; }, 4000, "a partial window write");
    word = tb.window_read(word_at, &resp);
    if (merge->resp != kRespOkay || word != 0x0BAACAAA)
      tb.error("regs: window write with WSTRB 0x5 answered %u and left %#x, expected OKAY and 0xbaacaaa", merge->resp,
               word);

    // a period of zero and the reserved kind
    refused(tb.lite.write(REG_TICK_PERIOD, 0), "TICK_PERIOD write of 0");
    expect(REG_TICK_PERIOD, kTickReset, "TICK_PERIOD after a refused 0");
    uint32_t status = tb.reg_read(REG_BLK_STATUS);
    refused(tb.lite.write(REG_BLK_CMD_HI, block_command_hi(kKindReserved, 1u << 10, 0)), "block command of the reserved kind");
    expect(REG_BLK_STATUS, status, "BLK_STATUS after refused commands");
    expect(REG_BLK_CMD_HI, 0, "BLK_CMD_HI before any accepted command");
    count_check("after the access rule probes");

    // a write of any value clears a counter
    write_ok(REG_ERR_ACCESS, 0x12345678, "ERR_ACCESS clear");
    expect(REG_ERR_ACCESS, 0, "ERR_ACCESS after a write");
    access_errors = 0;
  }

  uint32_t block_hi(unsigned kind, uint32_t local, uint64_t far) const {
    return block_command_hi(kind, local, far);
  }

  bool wait_done(uint32_t mask) {
    uint64_t start = tb.cycle;
    while ((tb.reg_read(REG_BLK_DONE) & mask) != mask) {
      if (tb.cycle - start > kDoneLimit || tb.watchdog_fired) {
        tb.error("regs: block commands %#x not done after %" PRIu64 " cycles", mask, tb.cycle - start);
        return false;
      }
      for (int i = 0; i < 16; i++) tb.step();
    }
    return true;
  }

  bool wait_idle() {
    uint64_t start = tb.cycle;
    while (tb.reg_read(REG_BLK_STATUS) & 0x1F0) {
      if (tb.cycle - start > kDoneLimit || tb.watchdog_fired) {
        tb.error("regs: BLK_STATUS %#x never idle", tb.reg_read(REG_BLK_STATUS));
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

  // Four moves from AXI4 into one bank range fill the queue while the fabric holds its read
  // addresses. The window then works on the same banks while the moves run.
  void block_and_window() {
    uint32_t size = mem_size(0);
    uint32_t area = size / 2;
    uint32_t others = area + kQueueDepth * kBlockBytes;
    const unsigned kOtherWords = 64;
    write_ok(REG_TICK_PERIOD, 0x100000, "a long tick");

    std::vector<uint32_t> old_words(kQueueDepth * kBlockBytes / 4);
    std::vector<LiteOpP> ops;
    for (uint32_t i = 0; i < old_words.size(); i++) {
      old_words[i] = 0xA0000000u | i;
      ops.push_back(tb.lite.write(kWindowBit | (area + 4 * i), old_words[i]));
    }
    std::vector<uint32_t> other_words(kOtherWords);
    for (uint32_t i = 0; i < kOtherWords; i++) {
      other_words[i] = 0x0E000000u | i;
      ops.push_back(tb.lite.write(kWindowBit | (others + 36 * i), other_words[i]));
    }
    tb.run_until([&] { return tb.lite.idle(); }, 40 * ops.size() + 2000, "the window fill");
    for (auto &op : ops)
      if (op->resp != kRespOkay) tb.error("regs: window write at %#x answered %u", op->addr, op->resp);
    for (uint64_t b = 0; b < kQueueDepth * kBlockBytes; b++) tb.axi.poke(kFarBase + b, (uint8_t)tb.rng());

    tb.axi.hold_ar = true;
    uint32_t last_hi = 0;
    for (unsigned k = 0; k < kQueueDepth; k++) {
      uint64_t far = kFarBase + k * kBlockBytes;
      write_ok(REG_BLK_CMD_LO, (uint32_t)far, "BLK_CMD_LO");
      last_hi = block_hi(kKindFromAxi, area + k * kBlockBytes, far);
      write_ok(REG_BLK_CMD_HI, last_hi, "a block command with room in the queue");
    }
    expect(REG_BLK_STATUS, kQueueDepth | kQueueDepth << 4 | ALP_BLK_STATUS_BUSY, "BLK_STATUS with four commands open");
    write_ok(REG_BLK_CMD_LO, (uint32_t)(kFarBase + 8 * kBlockBytes), "BLK_CMD_LO");
    refused(tb.lite.write(REG_BLK_CMD_HI, block_hi(kKindToAxi, area, kFarBase + 8 * kBlockBytes)),
            "a fifth block command");
    expect(REG_BLK_CMD_HI, last_hi, "BLK_CMD_HI after a refused command");
    refused(tb.lite.write(REG_BANK_DEFECT, 0x01), "BANK_DEFECT write while the engine is busy");
    refused(tb.lite.write(REG_QUAD_DEFECT, 0x01), "QUAD_DEFECT write while the engine is busy");
    expect(REG_BANK_DEFECT, absent_banks(), "BANK_DEFECT after a refused write");
    expect(REG_QUAD_DEFECT, absent_quads(), "QUAD_DEFECT after a refused write");
    count_check("with the queue full");

    // window traffic on the same banks while the moves write them, with a slow fabric so
    // that the moves take many window accesses
    tb.axi.ready_percent = 20;
    tb.axi.response_delay_max = 80;
    tb.axi.beat_gap_max = 12;
    tb.axi.hold_ar = false;
    unsigned rounds = 0;
    uint32_t done = 0;
    while ((done & 0xF) != 0xF && rounds < 2000 && !tb.watchdog_fired) {
      std::vector<std::pair<uint32_t, LiteOpP>> reads;
      std::vector<std::pair<unsigned, LiteOpP>> block_reads;
      for (unsigned j = 0; j < 2; j++) {
        unsigned i = tb.rnd(kOtherWords);
        if (tb.rnd(2)) {
          other_words[i] = (uint32_t)tb.rng();
          tb.lite.write(kWindowBit | (others + 36 * i), other_words[i]);
        }
        reads.push_back({other_words[i], tb.lite.read(kWindowBit | (others + 36 * i))});
        unsigned w = tb.rnd((unsigned)old_words.size());
        block_reads.push_back({w, tb.lite.read(kWindowBit | (area + 4 * w))});
      }
      tb.run_until([&] { return tb.lite.idle(); }, 8000, "window traffic during the moves");
      for (auto &r : reads) {
        probes++;
        if (r.second->resp != kRespOkay || r.second->rdata != r.first)
          tb.error("regs: window word %#x reads %#x resp %u during the moves, expected %#x", r.second->addr,
                   r.second->rdata, r.second->resp, r.first);
      }
      for (auto &r : block_reads) {
        probes++;
        uint32_t fresh = axi_word(kFarBase + 4 * r.first);
        uint32_t v = r.second->rdata;
        if (r.second->resp != kRespOkay || (v != old_words[r.first] && v != fresh)) {
          tb.error("regs: block word %#x reads %#x resp %u during its move, expected %#x or %#x",
                   area + 4 * r.first, v, r.second->resp, old_words[r.first], fresh);
        }
      }
      done = tb.reg_read(REG_BLK_DONE);
      rounds++;
    }
    tb.axi.ready_percent = 70;
    tb.axi.response_delay_max = 24;
    tb.axi.beat_gap_max = 3;
    if (!wait_done(0xF)) return;
    tb.note("regs: %u rounds of window traffic while four moves ran", rounds);
    if (rounds < 4) tb.error("regs: only %u rounds of window traffic overlapped the moves", rounds);
    expect(REG_BLK_ERROR, 0, "BLK_ERROR after four good moves");
    wait_idle();
    expect(REG_BLK_STATUS, kQueueDepth, "BLK_STATUS after four moves");

    // each block now holds its AXI4 bytes, and the other words their last values
    ops.clear();
    for (uint32_t i = 0; i < old_words.size(); i++) ops.push_back(tb.lite.read(kWindowBit | (area + 4 * i)));
    tb.run_until([&] { return tb.lite.idle(); }, 40 * ops.size() + 2000, "the block reads");
    unsigned wrong = 0;
    for (uint32_t i = 0; i < ops.size(); i++) {
      probes++;
      if (ops[i]->resp == kRespOkay && ops[i]->rdata == axi_word(kFarBase + 4 * i)) continue;
      if (wrong++ < 4)
        tb.error("regs: block word %#x reads %#x resp %u, AXI4 source %#x", area + 4 * i, ops[i]->rdata, ops[i]->resp,
                 axi_word(kFarBase + 4 * i));
    }
    for (uint32_t i = 0; i < kOtherWords; i++) {
      uint32_t resp = 0;
      uint32_t v = tb.window_read(others + 36 * i, &resp);
      probes++;
      if (v != other_words[i] || resp != kRespOkay)
        tb.error("regs: window word %#x reads %#x after the moves, expected %#x", others + 36 * i, v, other_words[i]);
    }

    // a move back to AXI4 while the window writes beside it
    uint64_t back = kFarBase + 16 * kBlockBytes;
    write_ok(REG_BLK_CMD_LO, (uint32_t)back, "BLK_CMD_LO");
    write_ok(REG_BLK_CMD_HI, block_hi(kKindToAxi, area, back), "a move to AXI4");
    for (uint32_t i = 0; i < kOtherWords; i++) {
      other_words[i] ^= 0xFFFF0000u;
      tb.lite.write(kWindowBit | (others + 36 * i), other_words[i]);
    }
    tb.run_until([&] { return tb.lite.idle(); }, 40 * kOtherWords + 2000, "window writes during a move");
    if (!wait_done(1u << kQueueDepth)) return;
    expect(REG_BLK_ERROR, 0, "BLK_ERROR after a move to AXI4");
    wrong = 0;
    for (uint32_t i = 0; i < kBlockBytes / 4; i++) {
      probes++;
      if (axi_word(back + 4 * i) != axi_word(kFarBase + 4 * i) && wrong++ < 4)
        tb.error("regs: AXI4 word %#llx holds %#x after the move, expected %#x", (unsigned long long)(back + 4 * i),
                 axi_word(back + 4 * i), axi_word(kFarBase + 4 * i));
    }
    expect(REG_BLK_CMD_HI, block_hi(kKindToAxi, area, back), "BLK_CMD_HI after an accepted command");
    count_check("after the moves");

    // IRQ_STATUS is write-one-to-clear
    expect(REG_IRQ_STATUS, kIrqBlockDone, "IRQ_STATUS after good moves");
    write_ok(REG_IRQ_STATUS, 0, "IRQ_STATUS write of 0");
    write_ok(REG_IRQ_STATUS, kIrqBlockError, "IRQ_STATUS write of a clear bit");
    expect(REG_IRQ_STATUS, kIrqBlockDone, "IRQ_STATUS after writes that clear nothing");
    write_ok(REG_IRQ_STATUS, 0xFFFFFFFF, "IRQ_STATUS clear");
    expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after its clear");
    write_ok(REG_TICK_PERIOD, kTickReset, "restore");
    wait_idle();
  }
};

int scenario_regs(Tb &tb) {
  RegTest t{tb};
  reset_all(tb);
  if (!check_identity(tb)) return 1;

  // window accesses made during the sweep wait for it, so the sweep cannot overwrite them
  uint32_t sweep = tb.reg_read(REG_MEM_STATUS);
  if (sweep != 0) tb.error("regs: MEM_STATUS reads %#x right after the reset, expected 0 during the sweep", sweep);
  LiteOpP early_write = tb.lite.write(kWindowBit | 0x40, 0x600DBEEF);
  LiteOpP early_read = tb.lite.read(kWindowBit | 0x40);
  tb.run_until([&] { return early_read->done; }, 8 * 8192 + 20000, "window accesses during the sweep");
  if (early_write->resp != kRespOkay || early_read->resp != kRespOkay || early_read->rdata != 0x600DBEEF)
    tb.error("regs: window write and read during the sweep answered %u and %u with %#x, expected OKAY and 0x600dbeef",
             early_write->resp, early_read->resp, early_read->rdata);
  t.expect(REG_MEM_STATUS, 1, "MEM_STATUS after a window access that waited for the sweep");
  if (!wait_memory(tb)) return 1;
  t.write_ok(kWindowBit | 0x40, 0, "window clear");

  auto map = t.reset_map();
  t.compare_map(map, 0, "reset values");
  t.compare_map(map, 0x1000, "reset values, address bit 12 set");
  t.compare_map(map, 0x1FF000, "reset values, address bits 20:12 set");
  t.count_check("after the reads");

  t.passive_writes(0xFFFFFFFF);
  t.passive_writes(0x5A5A5A5A);
  t.passive_writes(0);
  t.compare_map(map, 0, "after writes to read-only and empty offsets");
  t.count_check("after writes to read-only and empty offsets");

  t.field_masks();
  t.defect_maps();
  t.msip();
  t.compare_map(map, 0, "after the read/write registers were restored");
  t.trace();
  t.access_rules();
  t.block_and_window();
  t.count_check("at the end");

  printf("regs: %u probes of the register space and the access rules, %d errors\n", t.probes, tb.errors);
  return tb.errors ? 1 : 0;
}

ScenarioRegistration regs_registration("regs", scenario_regs);

}  // namespace

}  // namespace alp
