#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <unordered_map>
#include <vector>

#include "alp_model_place.h"
#include "alp_model_types.h"

namespace alp {

// the values a word may hold when timing leaves a choice, and the bytes that no member fixes
class ValueSet {
 public:
  static constexpr size_t kLimit = 64;

  ValueSet() : values_{Value{}} {}
  explicit ValueSet(Value v) : values_{v} {}

  void assign(Value v);
  void add(Value v);
  void merge(const ValueSet &other);
  bool contains(Value v) const;
  // some byte unknown; every byte unknown
  bool any() const { return wild_ != 0; }
  bool all_wild() const { return wild_ == 0xFF; }
  uint8_t wild() const { return wild_; }
  void set_any() {
    wild_ = 0xFF;
    values_.clear();
  }
  // these bytes may hold anything from now on; members keep zero in them
  void set_wild(uint8_t bytes);
  bool single() const { return wild_ == 0 && values_.size() == 1; }
  const std::vector<Value> &values() const { return values_; }

 private:
  std::vector<Value> values_;
  uint8_t wild_ = 0;
};

enum class Resv : uint8_t { kNone, kValid, kMaybe };

struct MemOptions {
  // cycles a mesh reservation lives; 0 leaves every mesh SC outcome open
  uint64_t mesh_resv_lifetime = 0;
  uint64_t mesh_resv_slack = 8;
  // cbo.inval of a dirty line may discard it or write it back
  bool inval_may_discard = true;
};

// transaction-level model of the slices and banks, applied in slice acceptance order
class MemModel {
 public:
  explicit MemModel(const Config &cfg, MemOptions options = {});

  const Config &config() const { return cfg_; }

  // a request that slice `slice` accepted and that was not killed
  Expect apply(unsigned slice, const Request &req);
  // a PARTITION (partition = true) or FLUSH write of the slice was acknowledged
  void walker_done(unsigned slice, bool partition);
  // the answer to an applied request arrived; a FLUSH covers only lines without open requests
  void answered(unsigned slice, const Request &req);

  // load image written straight to the banks, as the memory window does
  void window_write(uint32_t offset, uint64_t data, uint8_t byte_mask = 0xFF);
  ValueSet window_read(uint32_t offset) const;
  // an uncorrectable error or poison written into a bank word
  void inject_bank_poison(uint32_t offset);
  // a bank word written by a path that the model does not see; any value is allowed from now on
  void forget(uint32_t offset);
  // Both tag copies of the slice's dirty way holding the line failed: the line drops back to
  // the bank's data, and the next request to its set at that slice is refused unperformed.
  void tag_lost(unsigned slice, uint32_t offset);

  // values a slice may return for the word now
  ValueSet word(uint32_t offset) const;
  // values the bank may hold once every slice has been flushed
  ValueSet bank_word(uint32_t offset) const;
  // lines the model has seen, for final checks
  std::vector<uint32_t> touched_lines() const;

  unsigned partition(unsigned slice) const { return slices_[slice].k; }
  bool walker_busy(unsigned slice) const { return slices_[slice].walker_pending > 0; }

  // decode a thread's access and apply it at its home slice
  struct Access {
    Placement place;
    bool applied = false;
    Expect expect;
    // the request as applied, with its space and address filled in
    Request request;
  };
  Access thread_access(unsigned thread, uint64_t addr, Request req);

 private:
  struct Cell {
    ValueSet cur;
    ValueSet bank;
  };
  struct Line {
    uint8_t holders = 0;
    // slices whose open FLUSH will write the line back: held, and untouched since the FLUSH
    uint8_t flush_marks = 0;
    // requests applied and not yet answered, per slice
    std::array<uint16_t, kMaxSlices> open{};
    // cbo.flush and cbo.inval applied and not yet answered, per slice
    std::array<uint8_t, kMaxSlices> dropping{};
    std::array<Cell, kLineBytes / 8> words;
  };
  struct Reservation {
    Resv state = Resv::kNone;
    uint32_t line = 0;
    uint64_t cycle = 0;
    // whether a mesh LR took an entry, which may stay taken until it expires
    Resv entry = Resv::kNone;
    // the LR has answered, so it took or missed its entry before every later LR
    bool answered = false;
  };
  struct Slice {
    unsigned k = 0;
    // k of the last acknowledged PARTITION write, and the writes still open
    unsigned done_k = 0;
    std::deque<unsigned> open_k;
    unsigned walker_pending = 0;
    unsigned flush_pending = 0;
    int lost_set = -1;
    std::array<std::array<Value, kWayWords>, kSliceWays> scratch{};
    std::array<Reservation, kLocalResv> local{};
    std::array<Reservation, kClusters * 32> mesh{};
  };

  Line &line_for(unsigned slice, uint32_t line);
  Expect apply_mem(unsigned slice, const Request &req);
  Expect apply_scratch(unsigned slice, const Request &req);
  Expect apply_reg(unsigned slice, const Request &req);
  void write_word(Cell &cell, const std::vector<Value> &next);
  void clear_resv(unsigned slice, uint32_t line, bool certain);
  Resv resv_state(const Slice &slice, const Request &req, uint32_t line) const;
  void set_resv(Slice &slice, const Request &req, uint32_t line);

  Config cfg_;
  MemOptions options_;
  std::unordered_map<uint32_t, Line> lines_;
  std::array<Slice, kMaxSlices> slices_{};
};

// helpers shared with the testbenches
uint64_t size_mask(unsigned size);
uint64_t extract(uint64_t word, unsigned byte, unsigned size);
uint64_t merge_bytes(uint64_t word, unsigned byte, unsigned size, uint64_t wdata);
uint64_t amo_compute(Amo amo, unsigned size, uint64_t old_value, uint64_t operand);

}  // namespace alp
