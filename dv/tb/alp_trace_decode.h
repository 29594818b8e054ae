#ifndef ALP_TRACE_DECODE_H
#define ALP_TRACE_DECODE_H

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "../../sw/alp_regs.h"

namespace alp {

class Tb;

struct TraceRecord {
  unsigned index = 0;
  unsigned thread = 0;
  unsigned kind = 0;
  unsigned count = 0;
  unsigned delta = 0;
  uint32_t target = 0;
  uint64_t raw = 0;
  uint64_t pc() const { return (uint64_t)target << ALP_TRC_TARGET_PC_SHIFT; }
};

TraceRecord trace_unpack(uint64_t raw, unsigned index);
const char *trace_kind_name(unsigned kind);

// instruction words of the executable sections of an ELF file
class ProgramImage {
 public:
  bool load_elf(const std::string &path, std::string *why);
  bool has(uint64_t pc) const;
  uint32_t insn(uint64_t pc) const;
  uint64_t symbol(const std::string &name) const;
  bool has_symbol(const std::string &name) const { return symbols_.count(name) != 0; }

 private:
  struct Section {
    uint64_t base;
    std::vector<uint32_t> words;
  };
  std::vector<Section> sections_;
  std::map<std::string, uint64_t> symbols_;
};

// the buffer as the control registers show it once tracing has stopped, oldest record first
struct TraceBuffer {
  uint32_t ctrl = 0;
  uint32_t status = 0;
  uint32_t wptr = 0;
  uint32_t lost = 0;
  uint32_t rptr_after = 0;
  unsigned first = 0;
  std::vector<uint64_t> raw;
};

// reads every valid record through TRACE_RPTR and TRACE_DATA; false if a register access failed
bool trace_read_buffer(Tb &tb, TraceBuffer &buffer);
// records that the buffer holds, and the index of the oldest, from the pointer and the flags
unsigned trace_valid_records(uint32_t status, uint32_t wptr, unsigned *first);

struct TraceStretch {
  unsigned sync_count = 0;
  unsigned sync_record = 0;
  uint64_t first_pc = 0;
  size_t begin = 0;
  size_t end = 0;
  bool closed = false;
};

struct TraceTrap {
  unsigned record = 0;
  uint64_t epc = 0;
  unsigned cause = 0;
  bool interrupt = false;
  uint64_t handler = 0;
  size_t retired_before = 0;
};

// one thread's records in buffer order and what was rebuilt from them
struct TraceThread {
  std::vector<TraceRecord> records;
  std::vector<uint64_t> times;
  std::vector<uint64_t> pcs;
  std::vector<TraceStretch> stretches;
  std::vector<TraceTrap> traps;
  unsigned kinds[8] = {};
  unsigned syncs[3] = {};
  unsigned skipped = 0;
  bool open = false;
  bool trap_pending = false;
  bool counted_before = false;
  uint64_t next_pc = 0;
  uint64_t time = 0;
  uint64_t counted_time = 0;
  TraceRecord trap;
};

class TraceDecoder {
 public:
  explicit TraceDecoder(const ProgramImage &image) : image_(image) {}
  // With skip_unsynced, records of a thread ahead of its first SYNC are passed over, because
  // the rows that a wrap overwrote held the start of their stretch.
  void decode(const std::vector<uint64_t> &raw, unsigned first_index, bool skip_unsynced);
  void decode(const TraceBuffer &buffer);
  std::map<unsigned, TraceThread> threads;
  std::vector<std::string> problems;
  unsigned kinds[8] = {};
  unsigned records = 0;

 private:
  void step(TraceThread &t, const TraceRecord &r, bool skip_unsynced);
  bool add_run(TraceThread &t, const TraceRecord &r, unsigned n, bool last_transfers);
  void problem(const TraceRecord &r, const char *fmt, ...) __attribute__((format(printf, 3, 4)));
  const ProgramImage &image_;
};

// one tracing session as the host runs it, with the cycles in which its writes were accepted
struct TraceSession {
  uint32_t ctrl = 0;
  uint32_t mask = 0;
  uint64_t enable_cycle = 0;
  uint64_t disable_cycle = 0;
  uint64_t stopped_cycle = 0;
};

// writes TRACE_MASK and then TRACE_CTRL with the enable bit
bool trace_enable(Tb &tb, TraceSession &session, uint32_t ctrl, uint32_t mask);
// clears the enable bit, unless the session's disable was written already, and waits for
// TRACE_STATUS to report stopped
bool trace_disable(Tb &tb, TraceSession &session, uint64_t limit);
// the ELF beside the +image binary
bool trace_program(Tb &tb, ProgramImage &image);
// reads and decodes the buffer and reports every problem of the rebuild as an error, named by what
bool trace_collect(Tb &tb, const ProgramImage &image, const TraceSession &session, TraceBuffer &buffer,
                   TraceDecoder &decoder, const char *what);
// the rebuilt pcs of every thread, one file per thread
void trace_write_pcs(Tb &tb, const TraceDecoder &decoder, const std::string &dir);

// a record as the specification predicts it, compared without its delta
struct TraceExpect {
  unsigned kind;
  unsigned count;
  uint64_t pc;
};
// The records of one thread that runs a loop entry of the loop program: started traced, loop
// taken iterations - 1 times, then parked in WFI until tracing is disabled.
std::vector<TraceExpect> trace_loop_records(const ProgramImage &image, const std::string &loop, uint64_t iterations);
bool trace_matches(const TraceRecord &r, const TraceExpect &e);
std::string trace_describe(const TraceRecord &r);

// A cluster with the +image program loaded and every thread stopped, or false. The loop
// programs read their iteration counts from trace_iterations, written here.
bool trace_boot(Tb &tb, const ProgramImage &image, const std::vector<uint64_t> &iterations);
// every trace register and the trace interrupt bits at their reset values
void trace_check_reset_values(Tb &tb, const char *what);

// instruction classes that the rebuild rule depends on
bool insn_is_branch(uint32_t insn);
bool insn_is_jal(uint32_t insn);
bool insn_is_jalr(uint32_t insn);
bool insn_is_mret(uint32_t insn);
bool insn_traps(uint32_t insn);
uint64_t insn_static_target(uint32_t insn, uint64_t pc);

}  // namespace alp

#endif
