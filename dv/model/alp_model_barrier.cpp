#include "alp_model_barrier.h"

namespace alp {

BarrierModel::BarrierModel(unsigned delay) : delay_(delay), history_(delay, 0) {}

void BarrierModel::write(unsigned thread, uint8_t value) {
  uint8_t falling = mbar_[thread] & ~value;
  for (unsigned bit = 0; bit < 8; bit++) {
    if ((falling >> bit) & 1) {
      hold_[thread] |= static_cast<uint8_t>(1u << bit);
      hold_from_[thread][bit] = cycle_ + delay_;
    }
  }
  hold_[thread] &= static_cast<uint8_t>(~value);
  mbar_[thread] = value;
}

void BarrierModel::stop(unsigned thread) {
  mbar_[thread] = 0;
  hold_[thread] = 0;
}

void BarrierModel::preset(uint8_t value, uint32_t stopped) {
  for (unsigned t = 0; t < kMaxThreads; t++) {
    if (((stopped & enabled_) >> t) & 1) {
      mbar_[t] = value;
      hold_[t] = 0;
    }
  }
}

uint8_t BarrierModel::current_or() const {
  uint8_t value = 0;
  for (unsigned t = 0; t < kMaxThreads; t++) {
    if ((enabled_ >> t) & 1) {
      value |= mbar_[t];
    }
  }
  return value;
}

uint8_t BarrierModel::visible_or() const { return history_.front(); }

uint8_t BarrierModel::read(unsigned thread) const {
  uint8_t seen = visible_or();
  uint8_t value = mbar_[thread] & seen;
  for (unsigned bit = 0; bit < 8; bit++) {
    bool held = (hold_[thread] >> bit) & 1;
    bool cleared = cycle_ >= hold_from_[thread][bit] && !((seen >> bit) & 1);
    if (held && !cleared) {
      value |= static_cast<uint8_t>(1u << bit);
    }
  }
  return value;
}

void BarrierModel::step() {
  uint8_t seen = visible_or();
  for (unsigned t = 0; t < kMaxThreads; t++) {
    for (unsigned bit = 0; bit < 8; bit++) {
      if (((hold_[t] >> bit) & 1) && cycle_ >= hold_from_[t][bit] && !((seen >> bit) & 1)) {
        hold_[t] &= static_cast<uint8_t>(~(1u << bit));
      }
    }
  }
  history_.push_back(current_or());
  history_.pop_front();
  cycle_++;
}

}  // namespace alp
