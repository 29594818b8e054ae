#ifndef ALP_SCOREBOARD_H
#define ALP_SCOREBOARD_H

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

// The reference model is kept out of this header, because its alp::Config is not the
// harness's alp::Config. Everything below only names plain types.
namespace alp::scoreboard {

// one request at a slice entry, as the monitor saw it
struct Access {
  unsigned cluster = 0;
  unsigned slice = 0;
  unsigned op = 0;
  unsigned size = 0;
  unsigned space = 0;
  uint32_t addr = 0;
  uint64_t wdata = 0;
  bool mesh = false;
  unsigned source = 0;
  uint64_t cycle = 0;
};

struct Totals {
  uint64_t applied = 0;
  uint64_t killed = 0;
  uint64_t answered = 0;
  uint64_t unchecked = 0;
  uint64_t shared_lines = 0;
  uint64_t shared_lines_many_threads = 0;
  uint64_t routing_checked = 0;
  uint64_t window_writes = 0;
  uint64_t window_reads = 0;
  uint64_t register_reads = 0;
  uint64_t thread_register_reads = 0;
  uint64_t lines_forgotten = 0;
  uint64_t misses_checked = 0;
};

// a register write that a thread sent to the control block
struct CtrlWrite {
  unsigned cluster = 0;
  unsigned thread = 0;
  uint32_t reg = 0;
  uint32_t value = 0;
};

// Instances are numbered in the order in which their monitors attached.
unsigned instances();
int instance_by_cluster(unsigned cluster);
Totals totals(unsigned instance);
unsigned open_requests(unsigned instance);
// memory loads applied at a slice and not yet answered
unsigned open_loads(unsigned instance, unsigned slice);

// where errors go, and a line for every accepted request a test wants to follow
void set_error_sink(std::function<void(const std::string &)> sink);
void set_access_watch(std::function<void(const Access &)> watch);
// a request that a slice accepted and that was killed in the following cycle
void set_kill_watch(std::function<void(const Access &)> watch);
// called in the cycle a thread's register write reaches the control block; the callee must
// not step the model
void set_ctrl_watch(std::function<void(const CtrlWrite &)> watch);

// words that the harness placed in the banks past the window, learned as window writes
void loaded(unsigned instance, uint32_t offset, uint64_t data, uint8_t byte_mask);
// a double-bit error or poison that a test placed in a bank word by the backdoor
void inject_bank_poison(unsigned instance, uint32_t offset);
// bank words written past the slices and the window (mesh line writes, the block engine),
// which the model then leaves unchecked
void forget(unsigned instance, uint32_t offset, uint32_t bytes);
// both tag copies of the dirty way that holds the line at this slice were made to fail
void tag_lost(unsigned instance, unsigned slice, uint32_t offset);

// the final check after every thread has stopped: nothing applied may still be open
void finish(unsigned instance);
std::string summary(unsigned instance);

}  // namespace alp::scoreboard

// bank backdoor through the macro models
namespace alp::backdoor {

struct BitRef {
  unsigned ram = 0;
  unsigned index = 0;
  unsigned bit = 0;
};

unsigned rams();
std::string ram_path(unsigned ram);
// every bit of every bank macro, to be compared before and after a window write
std::vector<uint64_t> snapshot();
std::vector<BitRef> changed(const std::vector<uint64_t> &before, const std::vector<uint64_t> &after);
void flip(const BitRef &ref);
// one 64-bit chunk of one macro word
uint64_t peek(unsigned ram, unsigned index, unsigned chunk);
void poke(unsigned ram, unsigned index, unsigned chunk, uint64_t value);

}  // namespace alp::backdoor

// both tag copies of every slice, numbered in the order their backdoors attached
namespace alp::tags {

constexpr unsigned kSets = 64;
constexpr unsigned kWays = 8;

struct Entry {
  bool valid = false;
  bool dirty = false;
  bool flip_waiting = false;
  uint16_t copy[2] = {};
};

unsigned slices();
std::string slice_path(unsigned slice);
Entry entry(unsigned slice, unsigned set, unsigned way);
// takes effect at the next clock edge
void flip(unsigned slice, unsigned set, unsigned way, unsigned copy, unsigned bit);

}  // namespace alp::tags

#endif
