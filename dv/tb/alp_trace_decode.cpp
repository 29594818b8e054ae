#include "alp_trace_decode.h"

#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <fstream>

#include "alp_tb.h"

namespace alp {

namespace {

constexpr uint32_t kOpBranch = 0x63;
constexpr uint32_t kOpJal = 0x6F;
constexpr uint32_t kOpJalr = 0x67;
constexpr uint32_t kInsnEcall = 0x00000073;
constexpr uint32_t kInsnEbreak = 0x00100073;
constexpr uint32_t kInsnMret = 0x30200073;
constexpr unsigned kCauseBreakpoint = 3;
constexpr unsigned kCauseEcallM = 11;
constexpr uint64_t kTimeFieldLimit = 1u << 13;
constexpr unsigned kReadBatch = 64;
// cycles between an accepted register write and its effect on the trace
constexpr uint64_t kTimeSlack = 16;

// ELF64 little-endian layouts, as far as they are read here
constexpr uint32_t kShtProgbits = 1;
constexpr uint32_t kShtSymtab = 2;
constexpr uint64_t kShfExecinstr = 4;

template <typename T>
T get(const std::vector<char> &bytes, size_t at) {
  T v{};
  if (at + sizeof(T) <= bytes.size()) memcpy(&v, &bytes[at], sizeof(T));
  return v;
}

int64_t sign_extend(uint64_t value, unsigned bits) { return (int64_t)(value << (64 - bits)) >> (64 - bits); }

uint32_t bits(uint32_t insn, unsigned lsb, unsigned width) { return (insn >> lsb) & ((1u << width) - 1); }

}  // namespace

bool insn_is_branch(uint32_t insn) { return (insn & 0x7F) == kOpBranch; }
bool insn_is_jal(uint32_t insn) { return (insn & 0x7F) == kOpJal; }
bool insn_is_jalr(uint32_t insn) { return (insn & 0x7F) == kOpJalr; }
bool insn_is_mret(uint32_t insn) { return insn == kInsnMret; }
bool insn_traps(uint32_t insn) { return insn == kInsnEcall || insn == kInsnEbreak; }

uint64_t insn_static_target(uint32_t insn, uint64_t pc) {
  if (insn_is_branch(insn)) {
    uint32_t imm = bits(insn, 31, 1) << 12 | bits(insn, 7, 1) << 11 | bits(insn, 25, 6) << 5 | bits(insn, 8, 4) << 1;
    return pc + (uint64_t)sign_extend(imm, 13);
  }
  if (insn_is_jal(insn)) {
    uint32_t imm =
        bits(insn, 31, 1) << 20 | bits(insn, 12, 8) << 12 | bits(insn, 20, 1) << 11 | bits(insn, 21, 10) << 1;
    return pc + (uint64_t)sign_extend(imm, 21);
  }
  return 0;
}

TraceRecord trace_unpack(uint64_t raw, unsigned index) {
  TraceRecord r;
  r.index = index;
  r.raw = raw;
  r.thread = (unsigned)(raw >> ALP_TRC_THREAD_SHIFT) & ALP_TRC_THREAD_MASK;
  r.kind = (unsigned)(raw >> ALP_TRC_KIND_SHIFT) & ALP_TRC_KIND_MASK;
  r.count = (unsigned)(raw >> ALP_TRC_COUNT_SHIFT) & ALP_TRC_COUNT_MASK;
  r.delta = (unsigned)(raw >> ALP_TRC_DELTA_SHIFT) & ALP_TRC_DELTA_MASK;
  r.target = (uint32_t)raw & ALP_TRC_TARGET_MASK;
  return r;
}

const char *trace_kind_name(unsigned kind) {
  static const char *names[8] = {"BRANCH", "TRAP", "HANDLER", "MRET", "SYNC", "SEQ", "CLOSE", "TIME"};
  return names[kind & 7];
}

bool ProgramImage::load_elf(const std::string &path, std::string *why) {
  std::ifstream in(path, std::ios::binary);
  if (!in) {
    *why = "cannot open " + path;
    return false;
  }
  std::vector<char> bytes((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
  if (bytes.size() < 64 || memcmp(bytes.data(), "\x7f" "ELF", 4) != 0 || bytes[4] != 2 || bytes[5] != 1) {
    *why = path + " is not a little-endian ELF64 file";
    return false;
  }
  uint64_t shoff = get<uint64_t>(bytes, 0x28);
  unsigned shentsize = get<uint16_t>(bytes, 0x3A);
  unsigned shnum = get<uint16_t>(bytes, 0x3C);
  auto header = [&](unsigned i) { return shoff + (uint64_t)i * shentsize; };

  for (unsigned i = 0; i < shnum; i++) {
    uint64_t h = header(i);
    uint32_t type = get<uint32_t>(bytes, h + 4);
    uint64_t flags = get<uint64_t>(bytes, h + 8);
    uint64_t addr = get<uint64_t>(bytes, h + 0x10);
    uint64_t offset = get<uint64_t>(bytes, h + 0x18);
    uint64_t size = get<uint64_t>(bytes, h + 0x20);
    uint32_t link = get<uint32_t>(bytes, h + 0x28);
    uint64_t entsize = get<uint64_t>(bytes, h + 0x38);
    if (type == kShtProgbits && (flags & kShfExecinstr) && size) {
      Section s{addr, {}};
      for (uint64_t b = 0; b + 4 <= size; b += 4) s.words.push_back(get<uint32_t>(bytes, offset + b));
      sections_.push_back(std::move(s));
    }
    if (type == kShtSymtab && entsize) {
      uint64_t strings = get<uint64_t>(bytes, header(link) + 0x18);
      for (uint64_t e = 0; e + entsize <= size; e += entsize) {
        uint32_t name = get<uint32_t>(bytes, offset + e);
        uint64_t value = get<uint64_t>(bytes, offset + e + 8);
        if (!name || strings + name >= bytes.size()) continue;
        symbols_[std::string(&bytes[strings + name])] = value;
      }
    }
  }
  if (sections_.empty()) {
    *why = path + " has no executable section";
    return false;
  }
  return true;
}

bool ProgramImage::has(uint64_t pc) const {
  for (const auto &s : sections_)
    if (pc >= s.base && pc < s.base + 4 * s.words.size() && !(pc & 3)) return true;
  return false;
}

uint32_t ProgramImage::insn(uint64_t pc) const {
  for (const auto &s : sections_)
    if (pc >= s.base && pc < s.base + 4 * s.words.size()) return s.words[(pc - s.base) / 4];
  return 0;
}

uint64_t ProgramImage::symbol(const std::string &name) const {
  auto it = symbols_.find(name);
  return it == symbols_.end() ? 0 : it->second;
}

unsigned trace_valid_records(uint32_t status, uint32_t wptr, unsigned *first) {
  wptr &= ALP_TRACE_PTR_MASK;
  // the last partial row of a wrapped buffer overwrote a whole row, so its unused slots hold no record
  if (status & ALP_TRACE_WRAPPED) {
    unsigned aligned = (wptr + ALP_TRACE_ROW_RECORDS - 1) & ~(ALP_TRACE_ROW_RECORDS - 1u);
    *first = aligned % ALP_TRACE_RECORDS;
    return ALP_TRACE_RECORDS - (aligned - wptr);
  }
  *first = 0;
  if (wptr == 0 && (status & ALP_TRACE_FULL)) return ALP_TRACE_RECORDS;
  return wptr;
}

bool trace_read_buffer(Tb &tb, TraceBuffer &buffer) {
  uint32_t resp = kRespOkay, worst = kRespOkay;
  buffer.ctrl = tb.reg_read(ALP_REG_TRACE_CTRL, &resp);
  worst |= resp;
  buffer.status = tb.reg_read(ALP_REG_TRACE_STATUS, &resp);
  worst |= resp;
  buffer.wptr = tb.reg_read(ALP_REG_TRACE_WPTR, &resp);
  worst |= resp;
  buffer.lost = tb.reg_read(ALP_REG_TRACE_LOST, &resp);
  worst |= resp;
  if (buffer.wptr & ~(uint32_t)ALP_TRACE_PTR_MASK) tb.error("trace: TRACE_WPTR reads %#x, above bit 9", buffer.wptr);
  unsigned count = trace_valid_records(buffer.status, buffer.wptr, &buffer.first);
  buffer.raw.clear();
  if (count) worst |= tb.reg_write(ALP_REG_TRACE_RPTR, buffer.first);

  // a TRACE_DATA_HI read moves the pointer on, so the pairs go out in order, a batch at a time
  for (unsigned done = 0; done < count;) {
    unsigned batch = std::min(kReadBatch, count - done);
    std::vector<std::pair<LiteOpP, LiteOpP>> ops;
    for (unsigned i = 0; i < batch; i++)
      ops.push_back({tb.lite.read(ALP_REG_TRACE_DATA_LO), tb.lite.read(ALP_REG_TRACE_DATA_HI)});
    if (!tb.run_until([&] { return tb.lite.idle(); }, 100 * batch + 2000, "trace buffer reads")) return false;
    for (auto &p : ops) {
      worst |= p.first->resp | p.second->resp;
      buffer.raw.push_back((uint64_t)p.second->rdata << 32 | p.first->rdata);
    }
    done += batch;
  }
  buffer.rptr_after = tb.reg_read(ALP_REG_TRACE_RPTR, &resp);
  worst |= resp;
  if (worst != kRespOkay) {
    tb.error("trace: a register access of the buffer read was not answered OKAY");
    return false;
  }
  unsigned expect_rptr = (buffer.first + count) % ALP_TRACE_RECORDS;
  if (count && buffer.rptr_after != expect_rptr)
    tb.error("trace: TRACE_RPTR reads %#x after %u records from %#x, expected %#x", buffer.rptr_after, count,
             buffer.first, expect_rptr);
  return true;
}

void TraceDecoder::problem(const TraceRecord &r, const char *fmt, ...) {
  char text[320];
  va_list ap;
  va_start(ap, fmt);
  vsnprintf(text, sizeof text, fmt, ap);
  va_end(ap);
  char where[96];
  snprintf(where, sizeof where, "record %u (thread %u %s count %u target %#" PRIx64 "): ", r.index, r.thread,
           trace_kind_name(r.kind), r.count, r.pc());
  problems.push_back(std::string(where) + text);
}

void TraceDecoder::decode(const TraceBuffer &buffer) {
  decode(buffer.raw, buffer.first, (buffer.status & ALP_TRACE_WRAPPED) != 0);
}

void TraceDecoder::decode(const std::vector<uint64_t> &raw, unsigned first_index, bool skip_unsynced) {
  for (size_t i = 0; i < raw.size(); i++) {
    TraceRecord r = trace_unpack(raw[i], (unsigned)((first_index + i) % ALP_TRACE_RECORDS));
    records++;
    kinds[r.kind]++;
    step(threads[r.thread], r, skip_unsynced);
  }
  for (auto &entry : threads) {
    TraceThread &t = entry.second;
    if (!t.stretches.empty() && t.open) t.stretches.back().end = t.pcs.size();
    if (t.trap_pending) problem(t.trap, "the buffer ends between a TRAP and its HANDLER");
  }
}

// Adds the n pcs of a record from the next pc on. Every one but a transferring last one must
// fall through, so none of them may be a jump, an MRET, an ECALL or an EBREAK.
bool TraceDecoder::add_run(TraceThread &t, const TraceRecord &r, unsigned n, bool last_transfers) {
  for (unsigned i = 0; i < n; i++) {
    uint64_t pc = t.next_pc + 4ull * i;
    if (!image_.has(pc)) {
      problem(r, "its %u-th instruction at %#" PRIx64 " is outside the program", i + 1, pc);
      return false;
    }
    if (last_transfers && i + 1 == n) break;
    uint32_t insn = image_.insn(pc);
    if (insn_is_jal(insn) || insn_is_jalr(insn) || insn_is_mret(insn) || insn_traps(insn)) {
      problem(r, "its stretch passes the instruction %08x at %#" PRIx64 " that never falls through", insn, pc);
      return false;
    }
  }
  for (unsigned i = 0; i < n; i++) t.pcs.push_back(t.next_pc + 4ull * i);
  return true;
}

void TraceDecoder::step(TraceThread &t, const TraceRecord &r, bool skip_unsynced) {
  if (!t.open && t.stretches.empty() && r.kind != ALP_TRC_SYNC) {
    t.time += r.kind == ALP_TRC_TIME ? r.target : r.delta;
    t.skipped++;
    if (!skip_unsynced) problem(r, "the thread's first record is not a SYNC");
    return;
  }
  t.records.push_back(r);

  // cycle of the record, counted from the enable
  if (r.kind == ALP_TRC_TIME) {
    t.time += r.target;
    if (r.target < kTimeFieldLimit) problem(r, "a TIME record for %u cycles, which fit in the delta field", r.target);
  } else {
    t.time += r.delta;
  }
  t.times.push_back(t.time);
  t.kinds[r.kind]++;

  if (t.trap_pending && r.kind != ALP_TRC_HANDLER) {
    problem(t.trap, "the TRAP is followed by a %s record, not by its HANDLER", trace_kind_name(r.kind));
    t.trap_pending = false;
  }

  bool counted = r.kind == ALP_TRC_BRANCH || r.kind == ALP_TRC_TRAP || r.kind == ALP_TRC_MRET ||
                 r.kind == ALP_TRC_SEQ || r.kind == ALP_TRC_CLOSE;
  // at most one instruction retires a cycle
  if (counted && t.counted_before && r.count > t.time - t.counted_time + 1)
    problem(r, "%u instructions retired in %" PRIu64 " cycles", r.count, t.time - t.counted_time);
  if (counted || r.kind == ALP_TRC_SYNC) {
    t.counted_before = true;
    t.counted_time = t.time;
  }

  switch (r.kind) {
    case ALP_TRC_TIME:
      return;

    case ALP_TRC_SYNC: {
      if (r.count > ALP_TRC_SYNC_LOST) problem(r, "a SYNC with count %u", r.count);
      if (r.count <= ALP_TRC_SYNC_LOST) t.syncs[r.count]++;
      if (t.open && r.count != ALP_TRC_SYNC_LOST)
        problem(r, "a SYNC with count %u while the stretch is open, with no CLOSE ahead of it", r.count);
      if (!image_.has(r.pc())) problem(r, "the SYNC target is outside the program");
      if (t.open) t.stretches.back().end = t.pcs.size();
      TraceStretch s;
      s.sync_count = r.count;
      s.sync_record = r.index;
      s.first_pc = r.pc();
      s.begin = s.end = t.pcs.size();
      t.stretches.push_back(s);
      t.open = true;
      t.next_pc = r.pc();
      return;
    }

    case ALP_TRC_HANDLER: {
      if (!t.trap_pending) {
        problem(r, "a HANDLER without a TRAP ahead of it");
        return;
      }
      t.trap_pending = false;
      if (r.count & ~(unsigned)(ALP_TRC_HANDLER_IRQ | ALP_TRC_HANDLER_CAUSE))
        problem(r, "HANDLER count %#x has bits besides the interrupt flag and the cause", r.count);
      TraceTrap trap;
      trap.record = t.trap.index;
      trap.epc = t.trap.pc();
      trap.interrupt = (r.count & ALP_TRC_HANDLER_IRQ) != 0;
      trap.cause = r.count & ALP_TRC_HANDLER_CAUSE;
      trap.handler = r.pc();
      trap.retired_before = t.pcs.size();
      uint32_t insn = image_.insn(trap.epc);
      if (!trap.interrupt && insn == kInsnEcall && trap.cause != kCauseEcallM)
        problem(r, "the ECALL at %#" PRIx64 " trapped with cause %u", trap.epc, trap.cause);
      if (!trap.interrupt && insn == kInsnEbreak && trap.cause != kCauseBreakpoint)
        problem(r, "the EBREAK at %#" PRIx64 " trapped with cause %u", trap.epc, trap.cause);
      if (!image_.has(trap.handler)) problem(r, "the handler is outside the program");
      t.traps.push_back(trap);
      t.next_pc = trap.handler;
      return;
    }

    default:
      break;
  }

  if (!t.open) {
    problem(r, "a record after the stretch was closed, without a SYNC");
    return;
  }
  unsigned n = r.count;
  switch (r.kind) {
    case ALP_TRC_BRANCH: {
      if (n == 0) {
        problem(r, "a BRANCH that counts no instruction");
        return;
      }
      if (!add_run(t, r, n, true)) return;
      uint64_t pc = t.pcs.back();
      uint32_t insn = image_.insn(pc);
      if (!insn_is_branch(insn) && !insn_is_jal(insn) && !insn_is_jalr(insn))
        problem(r, "its stretch ends at %08x at %#" PRIx64 ", not at a branch or jump", insn, pc);
      else if (!insn_is_jalr(insn) && insn_static_target(insn, pc) != r.pc())
        problem(r, "the %s at %#" PRIx64 " goes to %#" PRIx64, insn_is_jal(insn) ? "JAL" : "branch", pc,
                insn_static_target(insn, pc));
      t.next_pc = r.pc();
      return;
    }
    case ALP_TRC_MRET: {
      if (n == 0) {
        problem(r, "an MRET that counts no instruction");
        return;
      }
      if (!add_run(t, r, n, true)) return;
      uint32_t insn = image_.insn(t.pcs.back());
      if (!insn_is_mret(insn))
        problem(r, "its stretch ends at %08x at %#" PRIx64 ", not at an MRET", insn, t.pcs.back());
      t.next_pc = r.pc();
      return;
    }
    case ALP_TRC_SEQ: {
      if (n != ALP_TRC_SEQ_COUNT) problem(r, "a SEQ after %u instructions, not %u", n, ALP_TRC_SEQ_COUNT);
      if (!add_run(t, r, n, false)) return;
      if (r.pc() != t.pcs.back() + 4) problem(r, "the SEQ target is not the instruction after %#" PRIx64, t.pcs.back());
      t.next_pc = r.pc();
      return;
    }
    case ALP_TRC_TRAP:
    case ALP_TRC_CLOSE: {
      uint64_t start = t.next_pc;
      if (!add_run(t, r, n, false)) return;
      if (r.pc() != start + 4ull * n)
        problem(r, "the %s target is not the instruction after the %u counted from %#" PRIx64,
                trace_kind_name(r.kind), n, start);
      t.next_pc = r.pc();
      if (r.kind == ALP_TRC_TRAP) {
        if (!image_.has(r.pc())) problem(r, "the trapping instruction is outside the program");
        t.trap_pending = true;
        t.trap = r;
      } else {
        t.open = false;
        t.stretches.back().end = t.pcs.size();
        t.stretches.back().closed = true;
      }
      return;
    }
    default:
      return;
  }
}

bool trace_enable(Tb &tb, TraceSession &session, uint32_t ctrl, uint32_t mask) {
  session.ctrl = ctrl | ALP_TRACE_ENABLE;
  session.mask = mask;
  uint32_t resp = tb.reg_write(ALP_REG_TRACE_MASK, mask);
  LiteOpP op = tb.lite.write(ALP_REG_TRACE_CTRL, session.ctrl);
  if (!tb.run_until([&] { return op->done; }, 4000, "the TRACE_CTRL write")) return false;
  session.enable_cycle = op->accept_cycle;
  if ((resp | op->resp) != kRespOkay) {
    tb.error("trace: enable writes answered %u and %u", resp, op->resp);
    return false;
  }
  return true;
}

bool trace_disable(Tb &tb, TraceSession &session, uint64_t limit) {
  if (!session.disable_cycle) {
    LiteOpP op = tb.lite.write(ALP_REG_TRACE_CTRL, session.ctrl & ~(uint32_t)ALP_TRACE_ENABLE);
    if (!tb.run_until([&] { return op->done; }, 4000, "the TRACE_CTRL write")) return false;
    session.disable_cycle = op->accept_cycle;
  }
  uint64_t start = tb.cycle;
  while (tb.cycle - start < limit && !tb.watchdog_fired) {
    uint32_t status = tb.reg_read(ALP_REG_TRACE_STATUS);
    if (status & ALP_TRACE_STOPPED) {
      session.stopped_cycle = tb.cycle;
      if (status & ALP_TRACE_ACTIVE) tb.error("trace: TRACE_STATUS %#x reports active and stopped at once", status);
      return true;
    }
    for (int i = 0; i < 8; i++) tb.step();
  }
  tb.error("trace: not stopped %" PRIu64 " cycles after the enable was cleared", limit);
  return false;
}

bool trace_program(Tb &tb, ProgramImage &image) {
  std::string path = plusarg_str("elf", "");
  if (path.empty()) {
    path = plusarg_str("image", "");
    path = path.substr(0, path.rfind('.')) + ".elf";
  }
  std::string why;
  if (image.load_elf(path, &why)) return true;
  tb.error("trace: %s", why.c_str());
  return false;
}

bool trace_collect(Tb &tb, const ProgramImage &image, const TraceSession &session, TraceBuffer &buffer,
                   TraceDecoder &decoder, const char *what) {
  if (!trace_read_buffer(tb, buffer)) return false;
  decoder.decode(buffer);
  for (const auto &p : decoder.problems) tb.error("%s: %s", what, p.c_str());

  // the deltas add up to no more than the time that tracing was enabled
  uint64_t span = session.disable_cycle > session.enable_cycle ? session.disable_cycle - session.enable_cycle : 0;
  for (const auto &entry : decoder.threads) {
    const TraceThread &t = entry.second;
    if (!(session.mask >> entry.first & 1) && !t.records.empty())
      tb.error("%s: %zu records of thread %u, which TRACE_MASK %#x leaves out", what, t.records.size(), entry.first,
               session.mask);
    if (span && !t.times.empty() && t.times.back() > span + kTimeSlack)
      tb.error("%s: thread %u's deltas add up to %" PRIu64 " cycles, tracing was enabled for %" PRIu64, what,
               entry.first, t.times.back(), span);
  }
  char kinds[160];
  int n = 0;
  for (unsigned k = 0; k < 8; k++)
    n += snprintf(kinds + n, sizeof kinds - n, " %s %u", trace_kind_name(k), decoder.kinds[k]);
  printf("trace %s: %u records from %#x, WPTR %#x, STATUS %#x, LOST %u, %zu threads:%s\n", what, decoder.records,
         buffer.first, buffer.wptr, buffer.status, buffer.lost, decoder.threads.size(), kinds);
  return true;
}

void trace_write_pcs(Tb &tb, const TraceDecoder &decoder, const std::string &dir) {
  for (const auto &entry : decoder.threads) {
    char name[64];
    snprintf(name, sizeof name, "/trace%02u.log", entry.first);
    FILE *f = fopen((dir + name).c_str(), "w");
    if (!f) {
      tb.error("trace: cannot write %s%s", dir.c_str(), name);
      continue;
    }
    const TraceThread &t = entry.second;
    for (const auto &s : t.stretches) {
      fprintf(f, "S %u %016" PRIx64 "\n", s.sync_count, s.first_pc);
      for (size_t i = s.begin; i < s.end; i++) fprintf(f, "R %016" PRIx64 "\n", t.pcs[i]);
      if (s.closed) fprintf(f, "C\n");
    }
    fclose(f);
  }
}

std::vector<TraceExpect> trace_loop_records(const ProgramImage &image, const std::string &loop, uint64_t iterations) {
  uint64_t entry = image.symbol("trace_" + loop + "_entry");
  uint64_t top = image.symbol("trace_" + loop + "_loop");
  uint64_t park = image.symbol("trace_" + loop + "_park");
  uint64_t branch = park - 4;
  unsigned body = (unsigned)((park - top) / 4);
  unsigned first = (unsigned)((branch - entry) / 4) + 1;
  std::vector<TraceExpect> records;
  records.push_back({ALP_TRC_SYNC, ALP_TRC_SYNC_START, entry});
  if (iterations < 2) {
    records.push_back({ALP_TRC_CLOSE, first, park});
    return records;
  }
  records.push_back({ALP_TRC_BRANCH, first, top});
  for (uint64_t i = 2; i < iterations; i++) records.push_back({ALP_TRC_BRANCH, body, top});
  records.push_back({ALP_TRC_CLOSE, body, park});
  return records;
}

bool trace_matches(const TraceRecord &r, const TraceExpect &e) {
  return r.kind == e.kind && r.count == e.count && r.pc() == e.pc;
}

std::string trace_describe(const TraceRecord &r) {
  char text[96];
  snprintf(text, sizeof text, "thread %u %s count %u delta %u target %#" PRIx64, r.thread, trace_kind_name(r.kind),
           r.count, r.delta, r.pc());
  return text;
}

bool trace_boot(Tb &tb, const ProgramImage &image, const std::vector<uint64_t> &iterations) {
  std::vector<uint32_t> words = read_words(plusarg_str("image", ""));
  if (words.empty()) {
    tb.error("trace: no program image (+image)");
    return false;
  }
  reset_all(tb);
  if (!wait_memory(tb) || !load_image(tb, words)) return false;
  if (iterations.empty()) return true;
  uint64_t table = image.symbol("trace_iterations");
  if (!table) {
    tb.error("trace: the program has no trace_iterations");
    return false;
  }
  std::vector<uint32_t> counts;
  for (uint64_t n : iterations) {
    counts.push_back((uint32_t)n);
    counts.push_back((uint32_t)(n >> 32));
  }
  return direct_write(tb, (uint32_t)(table & ALP_OFFSET_MASK), counts);
}

void trace_check_reset_values(Tb &tb, const char *what) {
  const struct {
    uint32_t offset;
    const char *name;
  } registers[] = {{ALP_REG_TRACE_CTRL, "TRACE_CTRL"}, {ALP_REG_TRACE_MASK, "TRACE_MASK"},
                   {ALP_REG_TRACE_STATUS, "TRACE_STATUS"}, {ALP_REG_TRACE_WPTR, "TRACE_WPTR"},
                   {ALP_REG_TRACE_LOST, "TRACE_LOST"}, {ALP_REG_TRACE_RPTR, "TRACE_RPTR"}};
  for (const auto &reg : registers) {
    uint32_t value = tb.reg_read(reg.offset);
    if (value != 0) tb.error("%s: %s reads %#x, expected its reset value 0", what, reg.name, value);
  }
  uint32_t irq = tb.reg_read(ALP_REG_IRQ_STATUS) & (ALP_IRQ_TRACE_FULL | ALP_IRQ_TRACE_STOPPED);
  if (irq) tb.error("%s: IRQ_STATUS has the trace bits %#x set", what, irq);
}

}  // namespace alp
