#pragma once

#include <array>
#include <cstdint>
#include <deque>

#include "alp_model_types.h"

namespace alp {

// mbar of every thread and the cluster OR; one call of step() per clock cycle
class BarrierModel {
 public:
  explicit BarrierModel(unsigned delay = 3);

  void set_enabled(uint32_t mask) { enabled_ = mask; }
  // a CSR write of thread t in the current cycle
  void write(unsigned thread, uint8_t value);
  // stopping a thread clears its mbar
  void stop(unsigned thread);
  // BAR_PRESET: loaded into mbar of every stopped, enabled thread
  void preset(uint8_t value, uint32_t stopped);

  // the held view that a read of mbar by thread t returns in the current cycle
  uint8_t read(unsigned thread) const;
  // the OR that threads see in the current cycle
  uint8_t visible_or() const;
  uint8_t mbar(unsigned thread) const { return mbar_[thread]; }

  void step();
  uint64_t cycle() const { return cycle_; }

 private:
  uint8_t current_or() const;

  unsigned delay_;
  uint32_t enabled_ = 0xFFFF'FFFFu;
  uint64_t cycle_ = 0;
  std::array<uint8_t, kMaxThreads> mbar_{};
  // bits written 0 that still read 1, and the cycle from which the OR may clear them
  std::array<uint8_t, kMaxThreads> hold_{};
  std::array<std::array<uint64_t, 8>, kMaxThreads> hold_from_{};
  // OR of the end of each past cycle, newest at the back
  std::deque<uint8_t> history_;
};

}  // namespace alp
