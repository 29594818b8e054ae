#include <cinttypes>
#include <cstdio>
#include <vector>

#include "alp_tb.h"
#include "alp_trace_decode.h"

namespace alp {

namespace {

constexpr uint64_t kSettleLimit = 40000;
constexpr uint64_t kQuietCycles = 600;
constexpr uint64_t kStopLimit = 20000;
constexpr unsigned kHostReads = 12;
constexpr uint64_t kTimeSlackCycles = 16;

// polls TRACE_WPTR until it has not moved for a while: the thread is parked or tracing stopped
void wait_quiet(Tb &tb) {
  uint64_t start = tb.cycle, moved = tb.cycle;
  uint32_t last = tb.reg_read(ALP_REG_TRACE_WPTR);
  while (tb.cycle - start < kSettleLimit && tb.cycle - moved < kQuietCycles && !tb.watchdog_fired) {
    for (int i = 0; i < 64; i++) tb.step();
    uint32_t now = tb.reg_read(ALP_REG_TRACE_WPTR);
    if (now != last) moved = tb.cycle;
    last = now;
  }
}

// records at random read pointers, read again and compared with the first full read
void host_reads(Tb &tb, const TraceBuffer &buffer, const char *what) {
  if (buffer.raw.empty()) return;
  for (unsigned i = 0; i < kHostReads; i++) {
    unsigned k = tb.rnd((unsigned)buffer.raw.size());
    unsigned index = (buffer.first + k) % ALP_TRACE_RECORDS;
    tb.reg_write(ALP_REG_TRACE_RPTR, index);
    uint32_t lo = tb.reg_read(ALP_REG_TRACE_DATA_LO);
    uint32_t again = tb.reg_read(ALP_REG_TRACE_DATA_LO);
    uint32_t rptr = tb.reg_read(ALP_REG_TRACE_RPTR);
    uint32_t hi = tb.reg_read(ALP_REG_TRACE_DATA_HI);
    uint32_t after = tb.reg_read(ALP_REG_TRACE_RPTR);
    uint64_t raw = (uint64_t)hi << 32 | lo;
    if (lo != again || rptr != index)
      tb.error("%s: TRACE_DATA_LO read at %#x moved the pointer to %#x or changed to %#x", what, index, rptr, again);
    if (raw != buffer.raw[k])
      tb.error("%s: record %#x reads %#" PRIx64 " the second time, %#" PRIx64 " the first", what, index, raw,
               buffer.raw[k]);
    if (after != (index + 1) % ALP_TRACE_RECORDS)
      tb.error("%s: TRACE_RPTR reads %#x after a TRACE_DATA_HI read at %#x", what, after, index);
  }

  // bits above the index are ignored, and the read-only registers ignore writes
  tb.reg_write(ALP_REG_TRACE_RPTR, 0xFFFFFFFF);
  uint32_t rptr = tb.reg_read(ALP_REG_TRACE_RPTR);
  if (rptr != ALP_TRACE_PTR_MASK) tb.error("%s: TRACE_RPTR reads %#x after a write of all ones", what, rptr);
  uint32_t wptr = tb.reg_read(ALP_REG_TRACE_WPTR);
  uint32_t status = tb.reg_read(ALP_REG_TRACE_STATUS);
  tb.reg_write(ALP_REG_TRACE_WPTR, wptr ^ 0x155);
  tb.reg_write(ALP_REG_TRACE_STATUS, ~status);
  if (tb.reg_read(ALP_REG_TRACE_WPTR) != wptr || tb.reg_read(ALP_REG_TRACE_STATUS) != status)
    tb.error("%s: a write changed TRACE_WPTR or TRACE_STATUS", what);
}

// One thread runs the tight loop so that exactly total records are emitted, in wrap or stop
// mode. The buffer must hold the newest (wrap) or the oldest (stop) of the predicted records.
void edge_round(Tb &tb, const ProgramImage &image, unsigned total, bool stop_mode, bool stall) {
  char what[48];
  snprintf(what, sizeof what, "trace edge %s %s %u", stall ? "stall" : "drop", stop_mode ? "stop" : "wrap", total);
  std::vector<uint64_t> iterations(tb.cfg.threads(), 1);
  iterations[0] = total - 1;
  if (!trace_boot(tb, image, iterations)) return;
  trace_check_reset_values(tb, what);
  tb.reg_write(REG_BOOT_PC, (uint32_t)image.symbol("trace_tight_entry"));

  TraceSession session;
  uint32_t ctrl = (stall ? ALP_TRACE_STALL : 0) | (stop_mode ? ALP_TRACE_STOP_FULL : 0);
  trace_enable(tb, session, ctrl, 0x1);
  tb.reg_write(REG_RUN_START, 0x1);
  wait_quiet(tb);
  uint32_t status = tb.reg_read(ALP_REG_TRACE_STATUS);
  std::vector<TraceExpect> expect = trace_loop_records(image, "tight", total - 1);
  unsigned capacity = ALP_TRACE_RECORDS;
  if (stop_mode && total > capacity && !(status & ALP_TRACE_STOPPED))
    tb.error("%s: %u records in stop mode and TRACE_STATUS reads %#x, not stopped by itself", what, total, status);
  trace_disable(tb, session, kStopLimit);

  TraceBuffer buffer;
  if (!trace_read_buffer(tb, buffer)) return;
  uint32_t irq = tb.reg_read(ALP_REG_IRQ_STATUS);
  unsigned held = (unsigned)buffer.raw.size();
  bool wrapped = buffer.status & ALP_TRACE_WRAPPED;
  bool full = buffer.status & ALP_TRACE_FULL;
  printf("%s: WPTR %#x, STATUS %#x, IRQ_STATUS %#x, %u records held\n", what, buffer.wptr, buffer.status, irq, held);

  // where the held records start among the predicted ones
  size_t offset = 0;
  if (!stop_mode) {
    uint32_t wptr = total % capacity;
    if (buffer.wptr != wptr) tb.error("%s: TRACE_WPTR reads %#x, expected %#x", what, buffer.wptr, wptr);
    // With exactly 1,024 records the pointer is back at 0, and only a flag tells them from none.
    if (total == capacity && !wrapped && !full)
      tb.error("%s: TRACE_STATUS %#x tells 1,024 records from none by no flag", what, buffer.status);
    if (total != capacity && wrapped != (total > capacity)) tb.error("%s: wrapped flag %u", what, wrapped);
    unsigned first;
    unsigned valid = total > capacity ? trace_valid_records(ALP_TRACE_WRAPPED, wptr, &first) : total;
    if (held != valid) tb.error("%s: %u records held, expected %u", what, held, valid);
    offset = total - valid;
  } else {
    if (wrapped) tb.error("%s: the wrapped flag is set in stop mode", what);
    if (held > total) tb.error("%s: %u records held of %u emitted", what, held, total);
    if (held < total && !full) tb.error("%s: %u of %u records held and TRACE_STATUS is not full", what, held, total);
    if (total + ALP_TRACE_ROW_RECORDS <= capacity / 2 && held != total)
      tb.error("%s: %u records held, expected all %u", what, held, total);
  }
  if (!(irq & ALP_IRQ_TRACE_STOPPED)) tb.error("%s: IRQ_STATUS %#x without the stopped bit", what, irq);
  if (full != ((irq & ALP_IRQ_TRACE_FULL) != 0))
    tb.error("%s: IRQ_STATUS %#x and TRACE_STATUS %#x disagree on full", what, irq, buffer.status);
  if (stop_mode && held < total && !(irq & ALP_IRQ_TRACE_FULL))
    tb.error("%s: IRQ_STATUS %#x without the full bit, %u of %u records held", what, irq, held, total);

  // a buffer that filled in stop mode ends with the CLOSE of the stop, checked by the decoder
  unsigned bad = 0;
  for (size_t i = 0; i < buffer.raw.size() && offset + i < expect.size(); i++) {
    TraceRecord r = trace_unpack(buffer.raw[i], (unsigned)((buffer.first + i) % capacity));
    const TraceExpect &e = expect[offset + i];
    if (r.thread == 0 && trace_matches(r, e)) continue;
    if (stop_mode && held < total && i + 1 == held && r.thread == 0 && r.kind == ALP_TRC_CLOSE) continue;
    if (++bad <= 4)
      tb.error("%s: record %u is %s, expected %s count %u target %#" PRIx64, what, r.index, trace_describe(r).c_str(),
               trace_kind_name(e.kind), e.count, e.pc);
  }
  if (!bad) {
    TraceDecoder decoder(image);
    decoder.decode(buffer);
    for (const auto &p : decoder.problems) tb.error("%s: %s", what, p.c_str());
  }
  host_reads(tb, buffer, what);
  tb.reg_write(ALP_REG_IRQ_STATUS, ALP_IRQ_TRACE_FULL | ALP_IRQ_TRACE_STOPPED);
  if (tb.reg_read(ALP_REG_IRQ_STATUS) & (ALP_IRQ_TRACE_FULL | ALP_IRQ_TRACE_STOPPED))
    tb.error("%s: the trace bits of IRQ_STATUS did not clear", what);
}

// Every thread loops in drop mode while tracing stays enabled, so rows are partly filled and
// records are lost. A cluster reset then clears the registers, and a short trace after it
// holds only its own records.
void reset_round(Tb &tb, const ProgramImage &image) {
  const char *what = "trace reset";
  uint32_t all = tb.cfg.threads() >= 32 ? 0xFFFFFFFFu : (1u << tb.cfg.threads()) - 1;
  std::vector<uint64_t> iterations(tb.cfg.threads(), 203);
  if (!trace_boot(tb, image, iterations)) return;
  tb.reg_write(REG_BOOT_PC, (uint32_t)image.symbol("trace_tight_entry"));
  TraceSession session;
  trace_enable(tb, session, 0, all);
  tb.reg_write(REG_RUN_START, all);
  for (int i = 0; i < 300; i++) tb.step();
  uint32_t wptr = tb.reg_read(ALP_REG_TRACE_WPTR);
  uint32_t lost = tb.reg_read(ALP_REG_TRACE_LOST);
  uint32_t status = tb.reg_read(ALP_REG_TRACE_STATUS);
  printf("%s: WPTR %#x, LOST %u, STATUS %#x at the reset\n", what, wptr, lost, status);
  if (!(status & ALP_TRACE_ACTIVE)) tb.error("%s: TRACE_STATUS %#x is not active while tracing", what, status);

  tb.rst_n = false;
  for (int i = 0; i < 16; i++) tb.step();
  tb.rst_n = true;
  for (unsigned i = 0; i < 2 * tb.reset_latency + 4; i++) tb.step();
  trace_check_reset_values(tb, what);
  if (!wait_memory(tb)) return;

  std::vector<uint32_t> words = read_words(plusarg_str("image", ""));
  std::vector<uint64_t> short_run(tb.cfg.threads(), 1);
  short_run[0] = 6;
  if (!load_image(tb, words)) return;
  std::vector<uint32_t> counts;
  for (uint64_t n : short_run) {
    counts.push_back((uint32_t)n);
    counts.push_back(0);
  }
  direct_write(tb, (uint32_t)(image.symbol("trace_iterations") & ALP_OFFSET_MASK), counts);
  tb.reg_write(REG_BOOT_PC, (uint32_t)image.symbol("trace_tight_entry"));
  trace_enable(tb, session, ALP_TRACE_STALL, 0x1);
  tb.reg_write(REG_RUN_START, 0x1);
  wait_quiet(tb);
  trace_disable(tb, session, kStopLimit);
  TraceBuffer buffer;
  if (!trace_read_buffer(tb, buffer)) return;
  std::vector<TraceExpect> expect = trace_loop_records(image, "tight", short_run[0]);
  if (buffer.raw.size() != expect.size() || buffer.lost != 0)
    tb.error("%s: %zu records and LOST %u after the reset, expected %zu and 0", what, buffer.raw.size(), buffer.lost,
             expect.size());
  for (size_t i = 0; i < buffer.raw.size() && i < expect.size(); i++) {
    TraceRecord r = trace_unpack(buffer.raw[i], (unsigned)i);
    if (!trace_matches(r, expect[i]))
      tb.error("%s: record %zu is %s, expected %s count %u target %#" PRIx64, what, i, trace_describe(r).c_str(),
               trace_kind_name(expect[i].kind), expect[i].count, expect[i].pc);
  }
}

// One thread runs 4,200 instructions without a branch and waits in WFI for longer than the
// delta field counts: SYNC, SEQ after 4,096, then TIME and the CLOSE of the disable.
void seq_round(Tb &tb, const ProgramImage &image) {
  const char *what = "trace seq";
  if (!trace_boot(tb, image, {})) return;
  uint64_t entry = image.symbol("trace_straight_entry");
  uint64_t park = image.symbol("trace_straight_park");
  tb.reg_write(REG_BOOT_PC, (uint32_t)entry);
  TraceSession session;
  trace_enable(tb, session, ALP_TRACE_STALL, 0x1);
  // the straight run takes about 5,000 cycles, and the thread then waits for more than 8,192
  tb.reg_write(REG_RUN_START, 0x1);
  for (int i = 0; i < 20000; i++) tb.step();
  trace_disable(tb, session, kStopLimit);
  TraceBuffer buffer;
  TraceDecoder decoder(image);
  if (!trace_collect(tb, image, session, buffer, decoder, "seq")) return;
  unsigned total = (unsigned)((park - entry) / 4);
  const TraceExpect expect[] = {{ALP_TRC_SYNC, ALP_TRC_SYNC_START, entry},
                                {ALP_TRC_SEQ, ALP_TRC_SEQ_COUNT, entry + 4 * ALP_TRC_SEQ_COUNT},
                                {ALP_TRC_CLOSE, total - ALP_TRC_SEQ_COUNT, park}};
  std::vector<TraceRecord> got;
  for (size_t i = 0; i < buffer.raw.size(); i++) {
    TraceRecord r = trace_unpack(buffer.raw[i], (unsigned)i);
    printf("%s: record %zu %s\n", what, i, trace_describe(r).c_str());
    if (r.kind == ALP_TRC_TIME) {
      if (got.size() != 2) tb.error("%s: a TIME record after %zu records, expected one before the CLOSE", what, got.size());
      continue;
    }
    got.push_back(r);
  }
  if (decoder.kinds[ALP_TRC_TIME] != 1) tb.error("%s: %u TIME records, expected 1", what, decoder.kinds[ALP_TRC_TIME]);
  if (got.size() != 3) tb.error("%s: %zu records besides TIME, expected 3", what, got.size());
  for (size_t i = 0; i < got.size() && i < 3; i++)
    if (!trace_matches(got[i], expect[i]))
      tb.error("%s: record %zu is %s, expected %s count %u target %#" PRIx64, what, i, trace_describe(got[i]).c_str(),
               trace_kind_name(expect[i].kind), expect[i].count, expect[i].pc);
  const TraceThread &th = decoder.threads[0];
  uint64_t span = session.disable_cycle - session.enable_cycle;
  if (!th.times.empty() && th.times.back() + kTimeSlackCycles < span)
    tb.error("%s: the CLOSE of the disable is at %" PRIu64 " cycles after the enable, the disable at %" PRIu64, what,
             th.times.back(), span);
}

int scenario_trace_edge(Tb &tb) {
  ProgramImage image;
  if (!trace_program(tb, image)) return 1;
  struct Round {
    unsigned total;
    bool stop;
    bool stall;
  };
  const Round rounds[] = {{1023, false, true}, {1024, false, true}, {1025, false, true}, {1030, false, false},
                          {400, true, true},   {1024, true, true},  {1100, true, false}};
  for (const Round &r : rounds) edge_round(tb, image, r.total, r.stop, r.stall);
  seq_round(tb, image);
  reset_round(tb, image);
  return tb.errors ? 1 : 0;
}

ScenarioRegistration trace_edge_registration("trace_edge", scenario_trace_edge);

}  // namespace

}  // namespace alp
