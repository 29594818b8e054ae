#include <cinttypes>
#include <cstdio>
#include <memory>

#include "alp_tb.h"
#include "alp_trace_decode.h"

namespace alp {

namespace {

constexpr uint64_t kStopLimit = 20000;

// the retired count of every thread up to its minstret read, against the value it stored there
void check_minstret(Tb &tb, const ProgramImage &image, const TraceDecoder &decoder, uint32_t mask, uint64_t boot_pc) {
  uint64_t read_pc = image.symbol("alp_minstret_read");
  uint64_t slots = image.symbol("alp_minstret_seen");
  if (!read_pc || !slots) {
    tb.error("trace run: the program has no alp_minstret_read or alp_minstret_seen");
    return;
  }
  std::vector<uint32_t> offsets;
  for (unsigned t = 0; t < 32; t++) {
    offsets.push_back((uint32_t)(slots & ALP_OFFSET_MASK) + 8 * t);
    offsets.push_back((uint32_t)(slots & ALP_OFFSET_MASK) + 8 * t + 4);
  }
  std::vector<uint32_t> words = memory_read(tb, offsets);
  unsigned checked = 0, short_of = 0;
  for (unsigned t = 0; t < 32; t++) {
    if (!(mask >> t & 1)) continue;
    uint64_t minstret = (uint64_t)words[2 * t + 1] << 32 | words[2 * t];
    auto it = decoder.threads.find(t);
    if (it == decoder.threads.end()) {
      tb.error("trace run: thread %u is traced but has no record", t);
      continue;
    }
    const TraceThread &th = it->second;
    if (th.stretches.empty() || th.stretches[0].sync_count != ALP_TRC_SYNC_START ||
        th.stretches[0].first_pc != boot_pc) {
      tb.error("trace run: thread %u does not start with a SYNC count 1 at the boot pc %#" PRIx64, t, boot_pc);
      continue;
    }
    const TraceStretch &s = th.stretches[0];
    bool found = false;
    for (size_t i = s.begin; i < s.end; i++) {
      if (th.pcs[i] != read_pc) continue;
      found = true;
      if (i - s.begin != minstret)
        tb.error("trace run: thread %u retired %zu instructions ahead of its minstret read, which returned %" PRIu64,
                 t, i - s.begin, minstret);
      break;
    }
    if (found)
      checked++;
    else
      short_of++;
  }
  printf("trace run: minstret of %u threads matched, %u traces ended before the read\n", checked, short_of);
  if (plusarg_u64("trace_full_runs", 0) && short_of)
    tb.error("trace run: %u traced threads have no complete trace up to their minstret read", short_of);
}

// The traps of the trap program, in order: cause, interrupt, trapping label or none, handler.
void check_traps(Tb &tb, const ProgramImage &image, const TraceDecoder &decoder, uint32_t mask) {
  struct Trap {
    unsigned cause;
    bool interrupt;
    const char *epc;
    const char *handler;
  };
  const Trap expect[] = {
      {11, false, "trace_ecall_1", "trace_vectors"},      {3, false, "trace_ebreak_1", "trace_vectors"},
      {2, false, "trace_illegal_1", "trace_vectors"},     {5, false, "trace_fault_1", "trace_vectors"},
      {3, true, nullptr, "trace_vector_msi"},             {11, false, "trace_ecall_2", "trace_direct_handler"},
      {3, true, nullptr, "trace_direct_handler"},
  };
  const size_t count = sizeof expect / sizeof expect[0];
  for (unsigned t = 0; t < 32; t++) {
    if (!(mask >> t & 1)) continue;
    auto it = decoder.threads.find(t);
    if (it == decoder.threads.end()) continue;
    const std::vector<TraceTrap> &traps = it->second.traps;
    if (traps.size() != count) {
      tb.error("trace traps: thread %u took %zu traps, the program takes %zu", t, traps.size(), count);
      continue;
    }
    for (size_t i = 0; i < count; i++) {
      const Trap &e = expect[i];
      const TraceTrap &got = traps[i];
      uint64_t epc = e.epc ? image.symbol(e.epc) : got.epc;
      uint64_t handler = image.symbol(e.handler);
      if (got.cause != e.cause || got.interrupt != e.interrupt || got.epc != epc || got.handler != handler)
        tb.error("trace traps: thread %u trap %zu has cause %u%s at %#" PRIx64 " into %#" PRIx64
                 ", expected cause %u%s at %#" PRIx64 " into %s at %#" PRIx64,
                 t, i, got.cause, got.interrupt ? " (interrupt)" : "", got.epc, got.handler, e.cause,
                 e.interrupt ? " (interrupt)" : "", epc, e.handler, handler);
    }
  }
}

// The reading thread's copy of the buffer against the host's own read of it.
void check_copy(Tb &tb, const ProgramImage &image, const TraceBuffer &buffer) {
  uint32_t head = (uint32_t)(image.symbol("trace_copy_head") & ALP_OFFSET_MASK);
  uint32_t copy = (uint32_t)(image.symbol("trace_copy") & ALP_OFFSET_MASK);
  std::vector<uint32_t> offsets;
  for (unsigned i = 0; i < 8; i++) offsets.push_back(head + 4 * i);
  std::vector<uint32_t> words = memory_read(tb, offsets);
  uint32_t status = words[0], wptr = words[2], count = words[4], irq = words[6];
  printf("trace stopfull: the thread read STATUS %#x, WPTR %#x, IRQ_STATUS %#x and %u records\n", status, wptr,
         irq, count);
  if (!(status & ALP_TRACE_STOPPED) || !(status & ALP_TRACE_FULL))
    tb.error("trace stopfull: the thread saw TRACE_STATUS %#x, expected stopped and full", status);
  if (!(irq & ALP_IRQ_TRACE_STOPPED) || !(irq & ALP_IRQ_TRACE_FULL))
    tb.error("trace stopfull: the thread saw IRQ_STATUS %#x, expected the trace full and stopped bits", irq);
  if (wptr != buffer.wptr || count != buffer.raw.size())
    tb.error("trace stopfull: the thread saw WPTR %#x and %u records, the host %#x and %zu", wptr, count, buffer.wptr,
             buffer.raw.size());
  offsets.clear();
  for (unsigned i = 0; i < 2 * count && i < 2 * ALP_TRACE_RECORDS; i++) offsets.push_back(copy + 4 * i);
  words = memory_read(tb, offsets);
  unsigned bad = 0;
  for (size_t i = 0; i < buffer.raw.size() && 2 * i + 1 < words.size(); i++) {
    uint64_t mine = (uint64_t)words[2 * i + 1] << 32 | words[2 * i];
    if (mine != buffer.raw[i] && ++bad <= 4)
      tb.error("trace stopfull: record %zu reads %#" PRIx64 " by the thread, %#" PRIx64 " by the host", i, mine,
               buffer.raw[i]);
  }
}

// Polls TRACE_WPTR while the program runs and disables tracing once it reaches a threshold,
// so that a wrap-mode buffer keeps every thread's first records.
struct DisableAt {
  Tb &tb;
  std::shared_ptr<TraceSession> session;
  uint32_t threshold = 0;
  bool armed = false;
  bool done = false;
  uint64_t next = 0;
  LiteOpP poll, write;

  void tick() {
    if (!armed || done) return;
    if (write) {
      if (!write->done) return;
      session->disable_cycle = write->accept_cycle;
      done = true;
      tb.note("trace run: tracing disabled at TRACE_WPTR %#x", poll->rdata);
      return;
    }
    if (!poll) {
      if (tb.cycle >= next) poll = tb.lite.read(ALP_REG_TRACE_WPTR);
      return;
    }
    if (!poll->done) return;
    if ((poll->rdata & ALP_TRACE_PTR_MASK) >= threshold) {
      write = tb.lite.write(ALP_REG_TRACE_CTRL, session->ctrl & ~(uint32_t)ALP_TRACE_ENABLE);
      return;
    }
    poll.reset();
    next = tb.cycle + 16;
  }
};

// A program run with tracing enabled before the threads start. Once the threads are stopped,
// tracing is disabled and the buffer is read, rebuilt and checked against the image.
int scenario_trace_run(Tb &tb) {
  auto image = std::make_shared<ProgramImage>();
  if (!trace_program(tb, *image)) return 1;
  auto session = std::make_shared<TraceSession>();
  uint32_t ctrl = (uint32_t)plusarg_u64("trace_ctrl", ALP_TRACE_STALL | ALP_TRACE_STOP_FULL);
  uint32_t mask = (uint32_t)plusarg_u64("trace_mask", 0xFFFFFFFF);
  if (tb.cfg.threads() < 32) mask &= (1u << tb.cfg.threads()) - 1;
  auto limit = std::make_shared<DisableAt>(DisableAt{tb, session});
  limit->threshold = (uint32_t)plusarg_u64("trace_disable_at", 0);
  bool irq_enable = plusarg_u64("trace_irq", 0) != 0;
  tb.before_start.push_back([&tb, session, ctrl, mask, limit, irq_enable] {
    tb.reg_write(ALP_REG_IRQ_STATUS, 0xFFFFFFFF);
    if (irq_enable) tb.reg_write(ALP_REG_IRQ_ENABLE, ALP_IRQ_TRACE_FULL | ALP_IRQ_TRACE_STOPPED);
    trace_enable(tb, *session, ctrl, mask);
    limit->armed = limit->threshold != 0;
  });
  tb.committers.push_back([limit] { limit->tick(); });
  int rc = scenario_run(tb);
  if (!session->enable_cycle) return 1;

  tb.watchdog_fired = false;
  tb.budget = tb.cycle + 400000;
  trace_disable(tb, *session, kStopLimit);
  uint32_t irq = tb.reg_read(ALP_REG_IRQ_STATUS);
  if (!(irq & ALP_IRQ_TRACE_STOPPED)) tb.error("trace run: IRQ_STATUS %#x without the trace stopped bit", irq);
  if (irq_enable) {
    for (int i = 0; i < 4; i++) tb.step();
    if (!tb.dut->o_irq) tb.error("trace run: o_irq is low with the trace bits enabled and IRQ_STATUS %#x", irq);
    tb.reg_write(ALP_REG_IRQ_STATUS, ALP_IRQ_TRACE_FULL | ALP_IRQ_TRACE_STOPPED);
    tb.reg_write(ALP_REG_IRQ_ENABLE, 0);
  }

  TraceBuffer buffer;
  TraceDecoder decoder(*image);
  if (!trace_collect(tb, *image, *session, buffer, decoder, "run")) return 1;
  if (ctrl & ALP_TRACE_STALL) {
    if (buffer.lost) tb.error("trace run: TRACE_LOST reads %u in stall mode", buffer.lost);
    for (const auto &entry : decoder.threads)
      if (entry.second.syncs[ALP_TRC_SYNC_LOST])
        tb.error("trace run: thread %u has a SYNC count 2 in stall mode", entry.first);
  }
  if ((buffer.status & ALP_TRACE_FULL) && !(irq & ALP_IRQ_TRACE_FULL))
    tb.error("trace run: TRACE_STATUS reports full and IRQ_STATUS %#x has no trace full bit", irq);

  if (image->has_symbol("trace_vectors")) check_traps(tb, *image, decoder, mask);
  if (image->has_symbol("trace_copy")) check_copy(tb, *image, buffer);
  uint64_t boot_pc = plusarg_u64("boot_pc", kLocalBase);
  if (plusarg_u64("trace_minstret", 1)) check_minstret(tb, *image, decoder, mask, boot_pc);
  std::string dir = plusarg_str("trace_pcs", "");
  if (!dir.empty()) trace_write_pcs(tb, decoder, dir);
  return rc || tb.errors ? 1 : 0;
}

// The decoder alone, on a file of records (one hexadecimal record a line) and the +elf program.
int scenario_trace_decode(Tb &tb) {
  ProgramImage image;
  if (!trace_program(tb, image)) return 1;
  std::string path = plusarg_str("trace_records", "");
  FILE *f = fopen(path.c_str(), "r");
  if (!f) {
    tb.error("trace decode: cannot read %s", path.c_str());
    return 1;
  }
  std::vector<uint64_t> raw;
  unsigned long long value;
  while (fscanf(f, "%llx", &value) == 1) raw.push_back(value);
  fclose(f);
  TraceDecoder decoder(image);
  decoder.decode(raw, 0, false);
  for (const auto &p : decoder.problems) tb.error("trace decode: %s", p.c_str());
  printf("trace decode: %u records of %zu threads, %zu problems\n", decoder.records, decoder.threads.size(),
         decoder.problems.size());
  std::string dir = plusarg_str("trace_pcs", "");
  if (!dir.empty()) trace_write_pcs(tb, decoder, dir);
  return tb.errors ? 1 : 0;
}

ScenarioRegistration trace_run_registration("trace_run", scenario_trace_run);
ScenarioRegistration trace_decode_registration("trace_decode", scenario_trace_decode);

}  // namespace

}  // namespace alp
