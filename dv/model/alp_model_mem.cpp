#include "alp_model_mem.h"

#include <algorithm>

namespace alp {

namespace {

uint64_t byte_mask(uint8_t bytes) {
  uint64_t mask = 0;
  for (unsigned b = 0; b < 8; b++) {
    if ((bytes >> b) & 1) {
      mask |= uint64_t{0xFF} << (8 * b);
    }
  }
  return mask;
}

Value known_part(Value v, uint8_t wild) {
  if (v.poison) {
    return Value{0, true};
  }
  return Value{v.data & ~byte_mask(wild), false};
}

}  // namespace

void ValueSet::assign(Value v) {
  values_.assign(1, v);
  wild_ = 0;
}

void ValueSet::add(Value v) {
  if (wild_ == 0xFF) {
    return;
  }
  v = known_part(v, wild_);
  if (contains(v)) {
    return;
  }
  if (values_.size() >= kLimit) {
    set_any();
    return;
  }
  values_.push_back(v);
}

void ValueSet::set_wild(uint8_t bytes) {
  uint8_t wild = wild_ | bytes;
  if (wild == 0xFF) {
    set_any();
    return;
  }
  std::vector<Value> old;
  old.swap(values_);
  wild_ = wild;
  for (const Value &v : old) {
    add(v);
  }
}

void ValueSet::merge(const ValueSet &other) {
  set_wild(other.wild_);
  if (wild_ == 0xFF) {
    return;
  }
  for (const Value &v : other.values_) {
    add(v);
  }
}

bool ValueSet::contains(Value v) const {
  if (wild_ == 0xFF) {
    return true;
  }
  v = known_part(v, wild_);
  return std::find(values_.begin(), values_.end(), v) != values_.end();
}

uint64_t size_mask(unsigned size) {
  return size >= kSizeD ? ~uint64_t{0} : (uint64_t{1} << (8u << size)) - 1;
}

uint64_t extract(uint64_t word, unsigned byte, unsigned size) {
  return (word >> (8 * byte)) & size_mask(size);
}

uint64_t merge_bytes(uint64_t word, unsigned byte, unsigned size, uint64_t wdata) {
  uint64_t mask = size_mask(size) << (8 * byte);
  return (word & ~mask) | ((wdata << (8 * byte)) & mask);
}

uint64_t amo_compute(Amo amo, unsigned size, uint64_t old_value, uint64_t operand) {
  uint64_t mask = size_mask(size);
  uint64_t a = old_value & mask;
  uint64_t b = operand & mask;
  int64_t sa = size == kSizeW ? static_cast<int32_t>(a) : static_cast<int64_t>(a);
  int64_t sb = size == kSizeW ? static_cast<int32_t>(b) : static_cast<int64_t>(b);
  uint64_t result = 0;
  switch (amo) {
    case Amo::kSwap: result = b; break;
    case Amo::kAdd: result = a + b; break;
    case Amo::kXor: result = a ^ b; break;
    case Amo::kAnd: result = a & b; break;
    case Amo::kOr: result = a | b; break;
    case Amo::kMin: result = sa < sb ? a : b; break;
    case Amo::kMax: result = sa > sb ? a : b; break;
    case Amo::kMinu: result = a < b ? a : b; break;
    case Amo::kMaxu: result = a > b ? a : b; break;
  }
  return result & mask;
}

namespace {

Expect ack_expect(bool err) {
  Expect e;
  e.ack = true;
  Outcome o;
  o.err = err;
  o.check_data = false;
  e.outcomes.push_back(o);
  return e;
}

bool is_ack_op(Op op);

// a request the slice refuses: an error acknowledgment, or poison for an answer with data
Expect error_expect(const Request &req) {
  Expect e;
  e.ack = is_ack_op(req.op);
  Outcome o;
  o.err = true;
  o.check_data = false;
  o.poison = !e.ack;
  o.check_poison = !e.ack;
  o.check_err = e.ack;
  e.outcomes.push_back(o);
  return e;
}

Expect unchecked(const Request &req) {
  Expect e;
  e.checked = false;
  e.ack = req.op == Op::kStore || req.op == Op::kCboClean || req.op == Op::kCboFlush ||
          req.op == Op::kCboInval;
  return e;
}

void add_outcome(Expect &e, const Outcome &o) {
  for (const Outcome &have : e.outcomes) {
    if (have.poison == o.poison && have.err == o.err && have.check_err == o.check_err &&
        have.check_data == o.check_data && (have.poison || have.data == o.data)) {
      return;
    }
  }
  e.outcomes.push_back(o);
}

// the data outcomes of reading `size` bytes at `byte` of every candidate
void read_outcomes(Expect &e, const ValueSet &set, unsigned byte, unsigned size) {
  uint8_t touched = static_cast<uint8_t>(((1u << (1u << size)) - 1) << byte);
  if (set.wild() & touched) {
    Outcome clean;
    clean.check_data = false;
    add_outcome(e, clean);
    Outcome poisoned;
    poisoned.poison = true;
    poisoned.check_err = false;
    add_outcome(e, poisoned);
    return;
  }
  for (const Value &v : set.values()) {
    Outcome o;
    if (v.poison) {
      o.poison = true;
      o.check_err = false;
    } else {
      o.data = extract(v.data, byte, size);
    }
    add_outcome(e, o);
  }
}

Value store_value(Value old, unsigned byte, unsigned size, uint64_t wdata, bool wpoison) {
  if (size == kSizeD) {
    return Value{wdata, wpoison};
  }
  if (old.poison) {
    return old;
  }
  return Value{merge_bytes(old.data, byte, size, wdata), false};
}

bool is_ack_op(Op op) {
  return op == Op::kStore || op == Op::kCboClean || op == Op::kCboFlush || op == Op::kCboInval;
}

}  // namespace

MemModel::MemModel(const Config &cfg, MemOptions options) : cfg_(cfg), options_(options) {}

MemModel::Line &MemModel::line_for(unsigned slice, uint32_t line) {
  Line &state = lines_[line];
  uint8_t self = static_cast<uint8_t>(1u << slice);
  state.flush_marks &= static_cast<uint8_t>(~self);

  // another slice may hold its own copy, so any of the copies or the bank may answer
  if (state.holders & ~self) {
    for (Cell &cell : state.words) {
      cell.cur.merge(cell.bank);
      cell.bank = cell.cur;
    }
  }
  return state;
}

void MemModel::write_word(Cell &cell, const std::vector<Value> &next) {
  cell.cur.assign(next.front());
  for (const Value &v : next) {
    cell.cur.add(v);
  }
  cell.bank.merge(cell.cur);
}

Resv MemModel::resv_state(const Slice &slice, const Request &req, uint32_t line) const {
  const Reservation &r = req.src.mesh ? slice.mesh[req.src.mesh_index()] : slice.local[req.src.id & 31];
  if (r.state == Resv::kNone || r.line != line) {
    return Resv::kNone;
  }
  if (!req.src.mesh) {
    return r.state;
  }
  uint64_t lifetime = options_.mesh_resv_lifetime;
  if (lifetime == 0) {
    return Resv::kMaybe;
  }
  uint64_t age = req.cycle - r.cycle;
  if (age > lifetime + options_.mesh_resv_slack) {
    return Resv::kNone;
  }
  if (r.state == Resv::kValid && age + options_.mesh_resv_slack < lifetime) {
    return Resv::kValid;
  }
  return Resv::kMaybe;
}

void MemModel::set_resv(Slice &slice, const Request &req, uint32_t line) {
  if (!req.src.mesh) {
    slice.local[req.src.id & 31] = Reservation{Resv::kValid, line, req.cycle, Resv::kValid, false};
    return;
  }
  uint64_t lifetime = options_.mesh_resv_lifetime;
  auto expired = [&](const Reservation &r) {
    return lifetime != 0 && req.cycle - r.cycle > lifetime + options_.mesh_resv_slack;
  };

  // a cleared or ended entry may be free at once or only when it expires, so count it taken
  unsigned taken = 0;
  for (unsigned id = 0; id < slice.mesh.size(); id++) {
    const Reservation &r = slice.mesh[id];
    if (id != req.src.mesh_index() && r.entry != Resv::kNone && !expired(r)) {
      taken++;
    }
  }

  // a full table is never certain, because a later request to another line may clear an
  // entry before this LR executes
  Reservation &own = slice.mesh[req.src.mesh_index()];
  Resv state = lifetime != 0 && taken < kMeshResv ? Resv::kValid : Resv::kMaybe;
  own = Reservation{state, line, req.cycle, state, false};

  // an LR still open may execute after this one and then find the entries taken
  unsigned all = 0;
  for (const Reservation &r : slice.mesh) {
    all += (r.entry != Resv::kNone && !expired(r)) ? 1 : 0;
  }
  if (all <= kMeshResv) {
    return;
  }
  for (Reservation &r : slice.mesh) {
    if (&r != &own && !r.answered && r.entry == Resv::kValid && !expired(r)) {
      r.entry = Resv::kMaybe;
      if (r.state == Resv::kValid) {
        r.state = Resv::kMaybe;
      }
    }
  }
}

void MemModel::clear_resv(unsigned slice, uint32_t line, bool certain) {
  Slice &s = slices_[slice];
  auto clear = [&](Reservation &r) {
    if (r.state != Resv::kNone && r.line == line) {
      r.state = certain ? Resv::kNone : Resv::kMaybe;
    }
  };
  for (Reservation &r : s.local) {
    clear(r);
  }
  for (Reservation &r : s.mesh) {
    clear(r);
  }
}

Expect MemModel::apply(unsigned slice, const Request &req) {
  switch (req.space) {
    case Space::kMem: return apply_mem(slice, req);
    case Space::kScratch: return apply_scratch(slice, req);
    case Space::kSliceReg: return apply_reg(slice, req);
    default: return unchecked(req);
  }
}

void MemModel::answered(unsigned slice, const Request &req) {
  if (req.space != Space::kMem) {
    return;
  }
  Reservation &r = slices_[slice].mesh[req.src.mesh_index()];
  if (req.op == Op::kLr && req.src.mesh && r.cycle == req.cycle) {
    r.answered = true;
  }
  auto it = lines_.find((req.addr & kOffsetMask) / kLineBytes);
  if (it == lines_.end()) {
    return;
  }
  Line &state = it->second;
  if (state.open[slice] > 0) {
    state.open[slice]--;
  }
  if ((req.op == Op::kCboFlush || req.op == Op::kCboInval) && state.dropping[slice] > 0) {
    state.dropping[slice]--;
  }
}

Expect MemModel::apply_mem(unsigned slice, const Request &req) {
  uint32_t offset = req.addr & kOffsetMask;
  uint32_t line = offset / kLineBytes;
  unsigned index = (offset / 8) % (kLineBytes / 8);
  unsigned byte = offset % 8;
  unsigned size = req.size;
  bool atomic = req.op == Op::kLr || req.op == Op::kSc || req.op == Op::kAmo;
  if ((offset & ((1u << size) - 1)) != 0 || (atomic && size < kSizeW)) {
    return unchecked(req);
  }
  Slice &s = slices_[slice];
  if (s.lost_set >= 0 && static_cast<uint32_t>(s.lost_set) == line % kSliceSets) {
    s.lost_set = -1;
    return error_expect(req);
  }
  uint8_t self = static_cast<uint8_t>(1u << slice);
  Line &state = line_for(slice, line);
  state.open[slice]++;
  bool sole = (state.holders & ~self) == 0;
  Cell &cell = state.words[index];
  Expect e;
  e.ack = is_ack_op(req.op);
  // a line that a cbo.flush finds dirty stays valid until the eviction the cbo queued, so the
  // line counts as absent only once every cbo.flush and cbo.inval of it has been answered
  e.missed = (req.op == Op::kLoad || req.op == Op::kLr || req.op == Op::kAmo) && !(state.holders & self) &&
             state.dropping[slice] == 0;

  // a partly known word is given up by any write of some of its bytes
  bool partial_write = (req.op == Op::kStore && size != kSizeD) || req.op == Op::kSc || req.op == Op::kAmo;
  if (partial_write && cell.cur.any()) {
    cell.cur.set_any();
  }

  switch (req.op) {
    case Op::kLoad:
    case Op::kLr: {
      read_outcomes(e, cell.cur, byte, size);
      if (req.op == Op::kLr) {
        set_resv(s, req, line);
      }
      state.holders |= self;
      break;
    }
    case Op::kStore: {
      if (size == kSizeD) {
        write_word(cell, {Value{req.wdata, req.wpoison}});
      } else if (!cell.cur.any()) {
        std::vector<Value> next;
        for (const Value &v : cell.cur.values()) {
          next.push_back(store_value(v, byte, size, req.wdata, false));
        }
        write_word(cell, next);
      }
      clear_resv(slice, line, true);
      state.holders |= self;
      e.outcomes.push_back(ack_expect(false).outcomes.front());
      break;
    }
    case Op::kSc: {
      Resv resv = resv_state(s, req, line);
      Outcome success;
      success.data = 0;
      Outcome failure;
      failure.data = 1;
      std::vector<Value> next;
      if (resv != Resv::kNone && !cell.cur.any()) {
        for (const Value &v : cell.cur.values()) {
          next.push_back(store_value(v, byte, size, req.wdata, false));
        }
      }
      if (resv == Resv::kValid) {
        e.outcomes.push_back(success);
        if (cell.cur.any()) {
          // stays unknown
        } else {
          write_word(cell, next);
        }
        clear_resv(slice, line, true);
      } else if (resv == Resv::kMaybe) {
        e.outcomes.push_back(success);
        e.outcomes.push_back(failure);
        for (const Value &v : next) {
          cell.cur.add(v);
        }
        cell.bank.merge(cell.cur);
        clear_resv(slice, line, false);
      } else {
        e.outcomes.push_back(failure);
      }
      Reservation &own = req.src.mesh ? s.mesh[req.src.mesh_index()] : s.local[req.src.id & 31];
      own.state = Resv::kNone;
      state.holders |= self;
      break;
    }
    case Op::kAmo: {
      read_outcomes(e, cell.cur, byte, size);
      if (!cell.cur.any()) {
        std::vector<Value> next;
        for (const Value &v : cell.cur.values()) {
          if (v.poison) {
            next.push_back(v);
          } else {
            uint64_t old = extract(v.data, byte, size);
            uint64_t value = amo_compute(req.amo, size, old, req.wdata);
            next.push_back(Value{merge_bytes(v.data, byte, size, value), false});
          }
        }
        write_word(cell, next);
      }
      // an amo on poison writes nothing, and whether it still clears reservations is open
      bool poisoned = cell.cur.any() || cell.cur.contains(Value{0, true});
      clear_resv(slice, line, !poisoned);
      state.holders |= self;
      break;
    }
    case Op::kCboClean:
    case Op::kCboFlush:
    case Op::kCboInval: {
      bool discard = req.op == Op::kCboInval && options_.inval_may_discard;
      for (Cell &c : state.words) {
        if (discard) {
          c.cur.merge(c.bank);
        }
        if (sole) {
          c.bank = c.cur;
        } else {
          c.bank.merge(c.cur);
        }
      }
      if (req.op == Op::kCboClean) {
        state.holders |= self;
      } else {
        state.holders &= static_cast<uint8_t>(~self);
        state.dropping[slice]++;
      }
      e.outcomes.push_back(ack_expect(false).outcomes.front());
      break;
    }
  }
  return e;
}

Expect MemModel::apply_scratch(unsigned slice, const Request &req) {
  Slice &s = slices_[slice];
  unsigned way = (req.addr >> 12) & 7;
  unsigned byte_in_way = req.addr & 0xFFF;
  unsigned index = byte_in_way / 8;
  unsigned byte = byte_in_way % 8;
  unsigned size = req.size;
  bool atomic = req.op == Op::kLr || req.op == Op::kSc || req.op == Op::kAmo;
  if ((byte_in_way & ((1u << size) - 1)) != 0 || (atomic && size < kSizeW)) {
    return unchecked(req);
  }
  bool valid = s.k > 0 && way >= kSliceWays - s.k;
  Value &word = s.scratch[way][index];

  Expect e;
  Outcome poisoned;
  poisoned.poison = true;
  poisoned.check_err = false;
  switch (req.op) {
    case Op::kLoad:
      if (valid) {
        read_outcomes(e, ValueSet{word}, byte, size);
      } else {
        e.outcomes.push_back(poisoned);
      }
      break;
    case Op::kStore:
      if (valid) {
        word = store_value(word, byte, size, req.wdata, req.wpoison);
      }
      e = ack_expect(!valid);
      break;
    case Op::kAmo:
      if (!valid) {
        e.outcomes.push_back(poisoned);
        break;
      }
      read_outcomes(e, ValueSet{word}, byte, size);
      if (!word.poison) {
        uint64_t value = amo_compute(req.amo, size, extract(word.data, byte, size), req.wdata);
        word.data = merge_bytes(word.data, byte, size, value);
      }
      break;
    case Op::kCboClean:
    case Op::kCboFlush:
    case Op::kCboInval:
      // acknowledged and nothing else; a stale one may also be refused
      e = ack_expect(false);
      e.outcomes.front().check_err = valid;
      break;
    default:
      // a reservation of a scratchpad address is not specified
      if (!valid) {
        e.outcomes.push_back(poisoned);
        break;
      }
      return unchecked(req);
  }
  if (!s.open_k.empty()) {
    e.checked = false;
  }
  return e;
}

Expect MemModel::apply_reg(unsigned slice, const Request &req) {
  Slice &s = slices_[slice];
  uint32_t offset = req.addr & 0xFFF;
  bool plain = req.op == Op::kLoad || req.op == Op::kStore;
  if (!plain || (req.size != kSizeW && req.size != kSizeD)) {
    return error_expect(req);
  }
  uint8_t self = static_cast<uint8_t>(1u << slice);
  Expect e;

  if (req.op == Op::kStore && offset == kRegPartition) {
    unsigned next = static_cast<unsigned>(req.wdata & 7);
    for (unsigned way = kSliceWays - next; way < kSliceWays; way++) {
      bool was_taken = s.k > 0 && way >= kSliceWays - s.k;
      if (!was_taken) {
        s.scratch[way].fill(Value{});
      }
    }
    s.k = next;
    s.open_k.push_back(next);
    s.walker_pending++;
    return ack_expect(false);
  }
  if (req.op == Op::kStore && offset == kRegFlush) {
    // the walk overlaps later requests, so the bank is known only at the acknowledgment, and
    // only for lines without an open request
    for (auto &[line, state] : lines_) {
      if ((state.holders & self) && state.open[slice] == 0) {
        state.flush_marks |= self;
      }
    }
    s.walker_pending++;
    s.flush_pending++;
    return ack_expect(false);
  }
  // a read may pass PARTITION writes that wait for the walker
  std::vector<unsigned> ks{s.done_k};
  for (unsigned k : s.open_k) {
    if (std::find(ks.begin(), ks.end(), k) == ks.end()) {
      ks.push_back(k);
    }
  }
  if (req.op == Op::kLoad && offset == kRegPartition) {
    for (unsigned k : ks) {
      Outcome o;
      o.data = k;
      e.outcomes.push_back(o);
    }
    return e;
  }
  if (req.op == Op::kLoad && offset == kRegStatus) {
    for (unsigned k : ks) {
      for (unsigned busy = 0; busy < (s.walker_pending > 0 ? 2u : 1u); busy++) {
        Outcome o;
        o.data = (uint64_t{k} << 4) | busy;
        e.outcomes.push_back(o);
      }
    }
    return e;
  }
  return error_expect(req);
}

void MemModel::walker_done(unsigned slice, bool partition) {
  Slice &s = slices_[slice];
  if (s.walker_pending > 0) {
    s.walker_pending--;
  }
  if (partition && !s.open_k.empty()) {
    s.done_k = s.open_k.front();
    s.open_k.pop_front();
  }
  if (!partition && s.flush_pending > 0 && --s.flush_pending == 0) {
    uint8_t self = static_cast<uint8_t>(1u << slice);
    for (auto &[line, state] : lines_) {
      if (!(state.flush_marks & self)) {
        continue;
      }
      bool sole = (state.holders & ~self) == 0;
      for (Cell &c : state.words) {
        if (sole) {
          c.bank = c.cur;
        } else {
          c.bank.merge(c.cur);
        }
      }
      state.holders &= static_cast<uint8_t>(~self);
      state.flush_marks &= static_cast<uint8_t>(~self);
    }
  }
}

void MemModel::forget(uint32_t offset) {
  Cell &cell = lines_[offset / kLineBytes].words[(offset / 8) % 8];
  cell.cur.set_any();
  cell.bank.set_any();
}

void MemModel::tag_lost(unsigned slice, uint32_t offset) {
  Line &state = lines_[offset / kLineBytes];
  for (Cell &cell : state.words) {
    cell.cur.merge(cell.bank);
  }
  state.holders &= static_cast<uint8_t>(~(1u << slice));
  slices_[slice].lost_set = static_cast<int>((offset / kLineBytes) % kSliceSets);
}

void MemModel::window_write(uint32_t offset, uint64_t data, uint8_t byte_mask) {
  Line &state = lines_[offset / kLineBytes];
  Cell &cell = state.words[(offset / 8) % 8];
  uint64_t mask = 0;
  for (unsigned b = 0; b < 8; b++) {
    if ((byte_mask >> b) & 1) {
      mask |= uint64_t{0xFF} << (8 * b);
    }
  }

  // bytes that nothing fixed before stay unknown outside the written ones
  ValueSet next;
  uint8_t wild = cell.bank.wild() & static_cast<uint8_t>(~byte_mask);
  std::vector<Value> old = cell.bank.values();
  if (old.empty()) {
    old.push_back(Value{});
  }
  bool first = true;
  for (const Value &v : old) {
    Value w = mask == ~uint64_t{0} ? Value{data, false}
              : v.poison           ? v
                                   : Value{(v.data & ~mask) | (data & mask), false};
    if (first) {
      next.assign(w);
      first = false;
    } else {
      next.add(w);
    }
  }
  next.set_wild(wild);
  if (state.holders == 0) {
    cell.cur = next;
    cell.bank = next;
  } else {
    // a slice still holding the line may write it back over the window's data
    ValueSet bank = next;
    bank.merge(cell.cur);
    cell.cur.merge(next);
    cell.bank = bank;
  }
}

ValueSet MemModel::window_read(uint32_t offset) const {
  auto it = lines_.find(offset / kLineBytes);
  if (it == lines_.end()) {
    return ValueSet{};
  }
  const Cell &cell = it->second.words[(offset / 8) % 8];
  ValueSet set = cell.bank;
  if (it->second.holders != 0) {
    set.merge(cell.cur);
  }
  return set;
}

void MemModel::inject_bank_poison(uint32_t offset) {
  Line &state = lines_[offset / kLineBytes];
  Cell &cell = state.words[(offset / 8) % 8];
  Value poison{0, true};
  cell.bank.add(poison);
  cell.cur.add(poison);
}

ValueSet MemModel::word(uint32_t offset) const {
  auto it = lines_.find(offset / kLineBytes);
  if (it == lines_.end()) {
    return ValueSet{};
  }
  return it->second.words[(offset / 8) % 8].cur;
}

ValueSet MemModel::bank_word(uint32_t offset) const {
  auto it = lines_.find(offset / kLineBytes);
  if (it == lines_.end()) {
    return ValueSet{};
  }
  return it->second.words[(offset / 8) % 8].bank;
}

std::vector<uint32_t> MemModel::touched_lines() const {
  std::vector<uint32_t> lines;
  for (const auto &[line, state] : lines_) {
    lines.push_back(line);
  }
  std::sort(lines.begin(), lines.end());
  return lines;
}

MemModel::Access MemModel::thread_access(unsigned thread, uint64_t addr, Request req) {
  Access access;
  access.place = place(cfg_, thread, addr, req.size);
  if (access.place.fault || access.place.misaligned || access.place.target != Target::kSlice) {
    access.expect = unchecked(req);
    return access;
  }
  req.space = access.place.space;
  req.addr = static_cast<uint32_t>(addr);
  access.applied = true;
  access.request = req;
  access.expect = apply(access.place.slice, req);
  return access;
}

}  // namespace alp
