#include "alp_mesh_world.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

namespace alp {

namespace {

constexpr uint64_t kOffsetMask = (1ull << 21) - 1;
constexpr unsigned kTagLsb = 21;
constexpr uint64_t kLineBytes = 64;
constexpr unsigned kTrafficIds = 4;

bool answer_due(Expect e) { return e == Expect::kData || e == Expect::kError || e == Expect::kDataOrError; }

uint64_t mask_of(unsigned width) { return width >= 64 ? ~0ull : (1ull << width) - 1; }

const char *kind_name(unsigned kind) {
  static const char *names[] = {"request", "response", "line write", "line write ack"};
  return kind < 4 ? names[kind] : "unknown kind";
}

}  // namespace

uint64_t Flit::get(unsigned msb, unsigned width) const {
  uint64_t out = 0;
  for (unsigned b = 0; b < width; b++) {
    unsigned bit = msb - width + 1 + b;
    uint64_t word = bit >= 64 ? hi : lo;
    out |= ((word >> (bit % 64)) & 1) << b;
  }
  return out;
}

void Flit::set(unsigned msb, unsigned width, uint64_t value) {
  for (unsigned b = 0; b < width; b++) {
    unsigned bit = msb - width + 1 + b;
    uint64_t &word = bit >= 64 ? hi : lo;
    uint64_t m = 1ull << (bit % 64);
    word = ((value >> b) & 1) ? (word | m) : (word & ~m);
  }
}

bool Flit::operator<(const Flit &o) const {
  if (hi != o.hi) return hi < o.hi;
  if (lo != o.lo) return lo < o.lo;
  if (vc != o.vc) return vc < o.vc;
  if (poison != o.poison) return poison < o.poison;
  if (head != o.head) return head < o.head;
  return tail < o.tail;
}

uint64_t parity(uint64_t v) { return (uint64_t)__builtin_parityll(v); }

unsigned ret_parity(const Flit &f) { return (unsigned)parity(f.get(kSrc, kRetFieldsW)); }

// kind and dst, then every body bit below the return fields
unsigned hdr_parity(const Flit &f) {
  uint64_t body_hi = f.get(kBodyTop, kBodyTop + 1 - 64);
  return (unsigned)(parity(f.get(kKind, kKindW + kClusterW)) ^ parity(body_hi) ^ parity(f.lo));
}

void seal(Flit &f) {
  f.set(kHdrPar, 1, hdr_parity(f));
  f.set(kRetPar, 1, ret_parity(f));
}

std::string describe(const Flit &f) {
  char text[200];
  snprintf(text, sizeof text, "%s%s vc %u poison %u data %016" PRIx64 "_%016" PRIx64 " (%s dst %u src %u id %u)",
           f.head ? "H" : "-", f.tail ? "T" : "-", f.vc, f.poison, f.hi, f.lo,
           kind_name((unsigned)f.get(kKind, kKindW)), (unsigned)f.get(kDst, kClusterW),
           (unsigned)f.get(kSrc, kClusterW), (unsigned)f.get(kId, kIdW));
  return text;
}

void RetTag::put(Flit &f) const {
  f.set(kSrc, kClusterW, src);
  f.set(kId, kIdW, id);
  f.set(kSlot, kSlotW, slot);
  f.set(kGen, kGenW, gen);
  f.set(kEpoch, kEpochW, epoch);
  f.set(kRun, kRunW, run);
}

RetTag RetTag::of(const Flit &f) {
  RetTag t;
  t.src = (unsigned)f.get(kSrc, kClusterW);
  t.id = (unsigned)f.get(kId, kIdW);
  t.slot = (unsigned)f.get(kSlot, kSlotW);
  t.gen = (unsigned)f.get(kGen, kGenW);
  t.epoch = (unsigned)f.get(kEpoch, kEpochW);
  t.run = (unsigned)f.get(kRun, kRunW);
  return t;
}

// a tail flit with both poison bits set and every data bit one
bool ends_in_error_tail(const Packet &p) {
  const Flit &last = p.back();
  return p.size() > 1 && last.tail && last.poison == 3 && last.hi == ~0ull && last.lo == ~0ull;
}

unsigned cluster_x(unsigned id) { return id & 3; }
unsigned cluster_y(unsigned id) { return id >> 2; }

uint64_t amo_apply(unsigned amo, unsigned bytes, uint64_t old, uint64_t operand) {
  uint64_t m = mask_of(8 * bytes);
  old &= m;
  operand &= m;
  unsigned shift = 64 - 8 * bytes;
  int64_t so = (int64_t)(old << shift) >> shift, sv = (int64_t)(operand << shift) >> shift;
  uint64_t r = 0;
  switch (amo) {
    case AMO_SWAP: r = operand; break;
    case AMO_ADD: r = old + operand; break;
    case AMO_XOR: r = old ^ operand; break;
    case AMO_AND: r = old & operand; break;
    case AMO_OR: r = old | operand; break;
    case AMO_MIN: r = so < sv ? old : operand; break;
    case AMO_MAX: r = so > sv ? old : operand; break;
    case AMO_MINU: r = old < operand ? old : operand; break;
    default: r = old > operand ? old : operand; break;
  }
  return r & m;
}

uint64_t WorldCluster::read(uint64_t offset, unsigned bytes) const {
  uint64_t v = 0;
  for (unsigned b = 0; b < bytes; b++) {
    auto it = memory.find(offset + b);
    v |= (uint64_t)(it == memory.end() ? 0 : it->second) << (8 * b);
  }
  return v;
}

void WorldCluster::write(uint64_t offset, unsigned bytes, uint64_t value) {
  for (unsigned b = 0; b < bytes; b++) memory[offset + b] = (uint8_t)(value >> (8 * b));
}

MeshWorld::MeshWorld(Tb &tb) : tb_(tb) {
  // the neighbors' memory is as large as the cluster's until a scenario reads MEM_SIZE
  mem_size = uint64_t{tb.cfg.banks} * tb.cfg.bank_bytes;
  for (unsigned d = 0; d < kMeshDirs; d++) links_.emplace_back(new MeshLink(tb, *this, d));
  for (unsigned c = 0; c < kMeshClusters; c++) {
    clusters_[c].id = c;
    clusters_[c].inject_dir = route(c);
  }
  uint64_t word = plusarg_u64("mesh_watch", ~0ull);
  watching_ = word != ~0ull;
  watch_word_ = word & ~7ull;
}

// a trace line for every packet that touches the watched word
void MeshWorld::watch(const char *what, unsigned cluster, const Flit &f, uint64_t extra) {
  if (!watching_) return;
  unsigned kind = (unsigned)f.get(kKind, kKindW);
  uint64_t first = 0, bytes = 8;
  if (kind == PKT_REQ) {
    first = f.get(kAddr, kAddrW) & kOffsetMask;
    bytes = 1ull << f.get(kSize, kSizeW);
  } else if (kind == PKT_LINE) {
    first = f.get(kLine, kLineW) * kLineBytes;
    bytes = kLineBytes;
  }
  uint64_t word = watch_word_ & kOffsetMask;
  if (cluster != (watch_word_ >> 32) || first + bytes <= word || first >= word + 8) return;
  tb_.note("watch: %s %#" PRIx64 ": %s src %u id %u slot %u gen %u epoch %u op %u amo %u offset %#" PRIx64
           " bytes %u wdata %#" PRIx64,
           what, extra, kind_name(kind), (unsigned)f.get(kSrc, kClusterW), (unsigned)f.get(kId, kIdW),
           (unsigned)f.get(kSlot, kSlotW), (unsigned)f.get(kGen, kGenW), (unsigned)f.get(kEpoch, kEpochW),
           (unsigned)f.get(kOp, kOpW), (unsigned)f.get(kAmo, kAmoW), first, (unsigned)bytes, f.get(kWdata, 64));
}

// XY routing from the cluster under test: columns first, then rows
unsigned MeshWorld::route(unsigned dst) const {
  if (cluster_x(dst) > cluster_x(own)) return kDirE;
  if (cluster_x(dst) < cluster_x(own)) return kDirW;
  if (cluster_y(dst) > cluster_y(own)) return kDirS;
  if (cluster_y(dst) < cluster_y(own)) return kDirN;
  return kMeshDirs;
}

// a flit that came in from north or south never turns east or west, and none turns back
bool MeshWorld::xy_turn(unsigned in, unsigned out) const {
  if (out >= kMeshDirs || in == out) return false;
  return !((in == kDirN || in == kDirS) && (out == kDirE || out == kDirW));
}

void MeshWorld::drive() {
  watch_reset();
  while (!heap_.empty() && heap_.front().ready <= tb_.cycle) {
    std::pop_heap(heap_.begin(), heap_.end());
    Pending p = heap_.back();
    heap_.pop_back();
    perform(p);
  }
  while (!releases_.empty() && releases_.begin()->first <= tb_.cycle) {
    const HeldAnswer &a = held[releases_.begin()->second];
    releases_.erase(releases_.begin());
    send_toward(a.dir, a.answer);
  }
  for (auto &t : traffic_) step_traffic(t.first);
  for (auto &l : links_) l->drive(tb_.dut);
}

void MeshWorld::sample() {
  for (auto &l : links_) l->sample(tb_.dut);
}

void MeshWorld::send_toward(unsigned dir, const Packet &p) {
  packets_out++;
  links_[dir]->send(p);
}

void MeshWorld::answer(unsigned dir, const Flit &request, uint64_t arrived, const Packet &p) {
  if (!hold || !hold(request)) {
    send_toward(dir, p);
    return;
  }
  HeldAnswer a;
  a.request = request;
  a.answer = p;
  a.dir = dir;
  a.arrived = arrived;
  held.push_back(a);
  tb_.note("mesh %u: answer %zu held: %s", dir, held.size() - 1, describe(p[0]).c_str());
}

void MeshWorld::release(size_t index, uint64_t delay, const std::function<void(Flit &)> &edit) {
  HeldAnswer &a = held.at(index);
  if (a.released) {
    tb_.error("mesh: held answer %zu released twice", index);
    return;
  }
  a.released = true;
  if (edit) {
    edit(a.answer[0]);
    seal(a.answer[0]);
  }
  releases_.insert({tb_.cycle + delay, index});
}

// the cluster took the last flit of a packet; a released answer is delivered by the first match
void MeshWorld::packet_taken(unsigned dir, const Packet &p) {
  watch("taken by the cluster on link", (unsigned)p[0].get(kDst, kClusterW), p[0], dir);
  for (size_t i = 0; i < held.size(); i++) {
    HeldAnswer &a = held[i];
    if (a.released && !a.delivered && a.dir == dir && a.answer == p) {
      a.delivered = tb_.cycle;
      tb_.note("mesh %u: held answer %zu delivered, %" PRIu64 " cycles after its request", dir, i,
               tb_.cycle - a.arrived);
      return;
    }
  }
}

void MeshWorld::check_route(unsigned dir, const Flit &f, const char *what) {
  unsigned dst = (unsigned)f.get(kDst, kClusterW);
  if (route(dst) != dir) tb_.error("mesh %u: %s for cluster %u left on the wrong link (XY gives %u)", dir, what, dst, route(dst));
}

// a request is performed after a random latency, but one requester's accesses to one word,
// its own or sent through the cluster, keep their order of arrival, which the requester's
// expected values assume
void MeshWorld::schedule(unsigned dir, const Packet &p, const char *what) {
  const Flit &h = p[0];
  unsigned dst = (unsigned)h.get(kDst, kClusterW);
  Pending q{tb_.cycle + latency_min + tb_.rnd(latency_max - latency_min + 1), seq_++, dst, dir, p, tb_.cycle};
  uint64_t word = (uint64_t)dst << 32 | (h.get(kAddr, kAddrW) & kOffsetMask & ~7ull);
  uint64_t who = h.get(kSrc, kClusterW) << 8 | h.get(kId, kIdW);
  uint64_t &last = word_ready_[{word, who}];
  q.ready = std::max(q.ready, last + 1);
  last = q.ready;
  watch(what, dst, h, q.ready);
  heap_.push_back(q);
  std::push_heap(heap_.begin(), heap_.end());
}

void MeshWorld::receive(unsigned dir, const Packet &p) {
  packets_in++;
  const Flit &h = p[0];
  unsigned kind = (unsigned)h.get(kKind, kKindW);
  unsigned dst = (unsigned)h.get(kDst, kClusterW);

  // a packet that the harness sent through the cluster arrives exactly as it was sent
  auto it = in_transit_.find(p);
  if (it != in_transit_.end()) {
    in_transit_.erase(it);
    forwarded++;
    check_route(dir, h, "forwarded packet");

    // packets of one source on one VC and path leave in the order they were sent
    std::deque<Flit> &order = transit_order_[order_key(h)];
    auto sent = std::find(order.begin(), order.end(), h);
    if (sent != order.end()) {
      if (sent != order.begin())
        tb_.error("mesh %u: forwarded packet overtook %zu sent before it on VC %u: %s", dir,
                  (size_t)(sent - order.begin()), h.vc, describe(h).c_str());
      order.erase(sent);
    }
    if (kind == PKT_REQ) {
      schedule(dir, p, "forwarded request arrived, due at cycle");
    } else if (kind == PKT_LINE) {
      answer_line_write(dir, p);
    } else {
      answer_response(dir, h);
    }
    return;
  }

  if (h.get(kUndeliv, 1)) tb_.error("mesh %u: packet with undeliv set left the cluster: %s", dir, describe(h).c_str());
  if (h.get(kHdrPar, 1) != hdr_parity(h) || h.get(kRetPar, 1) != ret_parity(h))
    tb_.error("mesh %u: packet with bad parity left the cluster: %s", dir, describe(h).c_str());
  check_route(dir, h, kind_name(kind));
  if (on_request && (kind == PKT_REQ || kind == PKT_LINE)) on_request(dir, p);
  unsigned id = (unsigned)h.get(kId, kIdW);
  switch (kind) {
    case PKT_REQ: {
      if (p.size() != 1 || !h.head || !h.tail) tb_.error("mesh %u: request is not one flit", dir);
      if (h.vc != (id & 1)) tb_.error("mesh %u: request of thread %u on VC %u", dir, id, h.vc);
      if (h.get(kSrc, kClusterW) != own) tb_.error("mesh %u: request src %u, not the cluster id", dir, (unsigned)h.get(kSrc, kClusterW));
      if (dst == own) tb_.error("mesh %u: request for the own cluster left it", dir);
      schedule(dir, p, "request of the cluster arrived, due at cycle");
      break;
    }
    case PKT_RSP:
    case PKT_LINE_ACK:
      if (p.size() != 1) tb_.error("mesh %u: %s is not one flit", dir, kind_name(kind));
      if (h.vc != 2 + (id & 1) && kind == PKT_RSP) tb_.error("mesh %u: response for id %u on VC %u", dir, id, h.vc);
      if (h.vc != 2 && kind == PKT_LINE_ACK) tb_.error("mesh %u: line write ack on VC %u", dir, h.vc);
      answer_response(dir, h);
      break;
    case PKT_LINE:
      if (h.vc != 0) tb_.error("mesh %u: line write on VC %u", dir, h.vc);
      answer_line_write(dir, p);
      break;
    default:
      tb_.error("mesh %u: packet of unknown kind left the cluster: %s", dir, describe(h).c_str());
  }
}

Packet MeshWorld::respond(unsigned cluster, const Flit &req, bool ack, bool poison, bool err, uint64_t data) {
  Flit f;
  f.head = f.tail = true;
  unsigned id = (unsigned)req.get(kId, kIdW);
  unsigned kind = (unsigned)req.get(kKind, kKindW) == PKT_LINE ? PKT_LINE_ACK : PKT_RSP;
  f.vc = kind == PKT_LINE_ACK ? 2 : 2 + (id & 1);
  f.set(kKind, kKindW, kind);
  f.set(kDst, kClusterW, req.get(kSrc, kClusterW));
  RetTag::of(req).put(f);
  f.set(kAck, 1, ack);
  f.set(kPoison, 1, poison);
  f.set(kErr, 1, err);
  f.set(kRdata, 64, data);
  seal(f);

  // a corrupting cluster spoils every answer in one of four ways, each dropped and counted
  WorldCluster &c = clusters_[cluster];
  if (c.behavior == WorldCluster::Behavior::kCorrupt) {
    static const char *how[] = {"a bad hdr_par", "a bad ret_par", "both parities bad", "undeliv set"};
    unsigned k = (unsigned)(c.responses_corrupted % 4);
    if (k == 0 || k == 2) f.set(kHdrPar, 1, f.get(kHdrPar, 1) ^ 1);
    if (k == 1 || k == 2) f.set(kRetPar, 1, f.get(kRetPar, 1) ^ 1);
    if (k == 3) f.set(kUndeliv, 1, 1);
    c.responses_corrupted++;
    fault_count[std::string("response with ") + how[k]]++;
    expected_err_mesh++;
  }
  return Packet{f};
}

void MeshWorld::perform(const Pending &p) {
  WorldCluster &c = clusters_[p.cluster];
  const Flit &req = p.packet[0];
  unsigned src = (unsigned)req.get(kSrc, kClusterW);
  if (c.behavior == WorldCluster::Behavior::kSilent) {
    c.requests_swallowed++;
    return;
  }
  c.requests_served++;
  unsigned op = (unsigned)req.get(kOp, kOpW);
  unsigned amo = (unsigned)req.get(kAmo, kAmoW);
  unsigned bytes = 1u << req.get(kSize, kSizeW);
  uint64_t addr = req.get(kAddr, kAddrW);
  unsigned tag = (unsigned)(addr >> kTagLsb);
  uint64_t offset = addr & kOffsetMask;
  uint64_t wdata = req.get(kWdata, 64) & mask_of(8 * bytes);
  bool wpoison = req.get(kWpoison, 1);
  uint32_t requester = src << 8 | (unsigned)req.get(kId, kIdW);
  uint64_t line = offset / kLineBytes;
  uint64_t word = offset & ~7ull;
  bool store_like = op == OP_STORE || op >= 5;

  if (tag == kTagPrivate || tag >= kTagReserved || offset >= mem_size || offset % bytes) {
    answer(p.dir, req, p.arrived, respond(p.cluster, req, store_like, !store_like, true, 0));
    return;
  }
  auto clear_line = [&] {
    for (auto it = c.reservations.begin(); it != c.reservations.end();)
      it = it->second == line ? c.reservations.erase(it) : std::next(it);
  };
  auto do_write = [&](uint64_t value, bool poison) {
    c.write(offset, bytes, value);
    if (poison)
      c.poisoned.insert(word);
    else if (bytes == 8)
      c.poisoned.erase(word);
    clear_line();
    if (on_write) on_write(p.cluster, offset, bytes, value, src);
  };
  bool poisoned = c.poisoned.count(word) != 0;
  uint64_t old = c.read(offset, bytes);
  watch("performed, old value", p.cluster, req, old);
  switch (op) {
    case OP_LOAD:
      answer(p.dir, req, p.arrived, respond(p.cluster, req, false, poisoned, false, poisoned ? 0 : old));
      break;
    case OP_STORE:
      do_write(wdata, wpoison);
      answer(p.dir, req, p.arrived, respond(p.cluster, req, true, false, false, 0));
      break;
    case OP_LR:
      c.reservations[requester] = line;
      answer(p.dir, req, p.arrived, respond(p.cluster, req, false, poisoned, false, poisoned ? 0 : old));
      break;
    case OP_SC: {
      auto it = c.reservations.find(requester);
      bool ok = it != c.reservations.end() && it->second == line;
      if (it != c.reservations.end()) c.reservations.erase(it);
      if (ok) do_write(wdata, wpoison);
      answer(p.dir, req, p.arrived, respond(p.cluster, req, false, false, false, ok ? 0 : 1));
      break;
    }
    case OP_AMO:
      do_write(amo_apply(amo, bytes, old, wdata), poisoned);
      answer(p.dir, req, p.arrived, respond(p.cluster, req, false, poisoned, false, poisoned ? 0 : old));
      break;
    default:
      answer(p.dir, req, p.arrived, respond(p.cluster, req, true, false, false, 0));
      break;
  }
}

// a line write from the cluster, or one that the harness sent through it
void MeshWorld::answer_line_write(unsigned dir, const Packet &p) {
  const Flit &h = p[0];
  unsigned dst = (unsigned)h.get(kDst, kClusterW);
  bool error_tail = ends_in_error_tail(p);
  if (error_tail || p.size() != 1 + kLineDataFlits) {
    if (!error_tail) tb_.error("mesh %u: line write of %zu flits", dir, p.size());
    fault_count["line write ended by an error tail at its destination"]++;
    answer(dir, h, tb_.cycle, respond(dst, h, true, false, true, 0));
    return;
  }
  WorldCluster &c = clusters_[dst];
  uint64_t base = h.get(kLine, kLineW) * kLineBytes;
  const Flit &watched = p[1 + (watch_word_ & (kLineBytes - 1)) / 16];
  watch("line write performed, word", dst, h, (watch_word_ >> 3) & 1 ? watched.hi : watched.lo);
  for (unsigned k = 0; k < kLineDataFlits; k++) {
    const Flit &f = p[1 + k];
    for (unsigned w = 0; w < 2; w++) {
      uint64_t off = base + 16 * k + 8 * w;
      c.write(off, 8, w ? f.hi : f.lo);
      if ((f.poison >> w) & 1)
        c.poisoned.insert(off);
      else
        c.poisoned.erase(off);
    }
  }
  answer(dir, h, tb_.cycle, respond(dst, h, true, false, false, 0));
}

void MeshWorld::answer_response(unsigned dir, const Flit &rsp) {
  unsigned requester = (unsigned)rsp.get(kDst, kClusterW);
  WorldCluster &c = clusters_[requester];
  RetTag tag = RetTag::of(rsp);
  if (tag.src != requester)
    tb_.error("mesh %u: answer for cluster %u echoes src %u", dir, requester, tag.src);
  auto it = c.outstanding.find(tag.key());
  if (it == c.outstanding.end()) {
    tb_.error("mesh %u: answer matches no request of cluster %u: %s", dir, requester, describe(rsp).c_str());
    return;
  }
  Outstanding &o = it->second;
  unsigned kind = (unsigned)rsp.get(kKind, kKindW);
  bool ack = rsp.get(kAck, 1), poison = rsp.get(kPoison, 1), err = rsp.get(kErr, 1);
  uint64_t data = rsp.get(kRdata, 64);
  unsigned want_kind = o.kind == PKT_LINE ? PKT_LINE_ACK : PKT_RSP;
  bool store_like = o.op == OP_STORE || o.op > OP_AMO || o.kind == PKT_LINE;
  std::string what = describe(o.request);
  watch("answered with data", (unsigned)o.request.get(kDst, kClusterW), o.request, data);
  if (kind != want_kind) tb_.error("mesh: %s answered by a %s", what.c_str(), kind_name(kind));
  switch (o.expect) {
    case Expect::kNone:
      tb_.error("mesh: %s was answered (%s), and must not be", what.c_str(), describe(rsp).c_str());
      break;
    case Expect::kError:
      if (!err || ack != store_like || poison != !store_like)
        tb_.error("mesh: %s answered ack %d poison %d err %d, expected an error response", what.c_str(), ack, poison,
                  err);
      break;
    case Expect::kAnyOrNone:
      if (ack != store_like || (!err && poison))
        tb_.error("mesh: %s answered ack %d poison %d err %d", what.c_str(), ack, poison, err);
      break;
    case Expect::kData:
    case Expect::kDataOrNone:
      if (err || poison || ack != store_like) {
        tb_.error("mesh: %s answered ack %d poison %d err %d", what.c_str(), ack, poison, err);
      } else if (o.check_value && !store_like && ((data ^ o.value) & mask_of(8 * o.bytes))) {
        tb_.error("mesh: %s returned %#" PRIx64 ", expected %#" PRIx64, what.c_str(), data & mask_of(8 * o.bytes),
                  o.value & mask_of(8 * o.bytes));
      }
      break;
    case Expect::kDataOrError: {
      const ResetWindow &r = resets.at(o.reset - 1);
      if (err) {
        reset_errors++;
        if (ack != store_like || poison != !store_like)
          tb_.error("mesh: %s caught by a cluster reset answered ack %d poison %d err %d, expected its data or an "
                    "error response",
                    what.c_str(), ack, poison, err);
        if (tb_.cycle <= r.start)
          tb_.error("mesh: %s answered with an error in cycle %" PRIu64 ", before the cluster reset began in cycle %" PRIu64,
                    what.c_str(), tb_.cycle, r.start);
        break;
      }
      reset_data++;
      bool late = o.before_reset && r.end && tb_.cycle >= r.end;
      if (poison || ack != store_like) {
        tb_.error("mesh: %s caught by a cluster reset answered ack %d poison %d err %d", what.c_str(), ack, poison, err);
      } else if (late) {
        reset_data_unchecked++;
      } else if (o.check_value && !store_like && ((data ^ o.value) & mask_of(8 * o.bytes))) {
        tb_.error("mesh: %s caught by a cluster reset returned %#" PRIx64 ", expected %#" PRIx64, what.c_str(),
                  data & mask_of(8 * o.bytes), o.value & mask_of(8 * o.bytes));
      }
      break;
    }
  }
  auto done = o.on_answer;
  c.outstanding.erase(it);
  if (done) done(rsp);
}

void MeshWorld::cut_toward_cluster(unsigned dir, const Packet &partial, bool cluster_fell) {
  const Flit &h = partial[0];
  unsigned dst = (unsigned)h.get(kDst, kClusterW);
  tb_.note("mesh %u: %s cut after %zu flits", dir, kind_name((unsigned)h.get(kKind, kKindW)), partial.size());

  // the cluster's link-up falls only in a reset of both, which the scenarios apply with no
  // packet in the mesh
  if (cluster_fell) {
    tb_.error("mesh %u: %s cut by the fall of the cluster's link-up: %s", dir, kind_name((unsigned)h.get(kKind, kKindW)),
              describe(h).c_str());
    drop_transit(RetTag::of(h).key());
    return;
  }
  fault_count["packet cut by the link going down"]++;

  // the router ends it with an error tail, and it travels on to its destination
  if (dst != own) {
    Packet whole;
    for (auto it = in_transit_.begin(); it != in_transit_.end(); ++it)
      if ((*it)[0] == h) {
        whole = *it;
        in_transit_.erase(it);
        break;
      }
    Packet ended(partial);
    Flit tail;
    tail.tail = true;
    tail.vc = h.vc;
    tail.poison = 3;
    tail.hi = tail.lo = ~0ull;
    ended.push_back(tail);
    in_transit_.insert(ended);
    return;
  }
  expected_err_mesh++;
  WorldCluster &c = clusters_[(unsigned)h.get(kSrc, kClusterW)];
  auto it = c.outstanding.find(RetTag::of(h).key());
  if (it != c.outstanding.end()) it->second.expect = h.get(kRetPar, 1) == ret_parity(h) ? Expect::kError : Expect::kNone;
}

void MeshWorld::cut_from_cluster(unsigned dir, const Packet &partial) {
  fault_count["packet from the cluster cut at the link"]++;
  tb_.note("mesh %u: packet from the cluster cut after %zu flits: %s", dir, partial.size(), describe(partial[0]).c_str());
}

Flit MeshWorld::request(unsigned src, unsigned dst, unsigned op, unsigned amo, unsigned bytes, uint64_t addr26,
                        uint64_t data) {
  Flit f;
  f.head = f.tail = true;
  f.set(kKind, kKindW, PKT_REQ);
  f.set(kDst, kClusterW, dst);
  f.set(kSrc, kClusterW, src);
  f.set(kOp, kOpW, op);
  f.set(kAmo, kAmoW, amo);
  f.set(kSize, kSizeW, (uint64_t)__builtin_ctz(bytes));
  f.set(kAddr, kAddrW, addr26);
  f.set(kWdata, 64, data);
  return f;
}

Packet MeshWorld::line_write(unsigned src, unsigned dst, uint32_t line, const uint64_t words[8], unsigned poison_mask) {
  Packet p(1 + kLineDataFlits);
  p[0].head = true;
  p[0].set(kKind, kKindW, PKT_LINE);
  p[0].set(kDst, kClusterW, dst);
  p[0].set(kSrc, kClusterW, src);
  p[0].set(kLine, kLineW, line);
  for (unsigned k = 0; k < kLineDataFlits; k++) {
    Flit &f = p[1 + k];
    f.poison = (poison_mask >> (2 * k)) & 3;
    f.lo = (f.poison & 1) ? 0 : words[2 * k];
    f.hi = (f.poison & 2) ? 0 : words[2 * k + 1];
  }
  p.back().tail = true;
  return p;
}

// the return fields number the requests of one id, so an answer names its request
uint32_t MeshWorld::issue(unsigned src, unsigned dir, Flit head, Outstanding o, const Packet &rest,
                          const std::function<void(Flit &)> &mutate) {
  WorldCluster &c = clusters_[src];
  unsigned id = (unsigned)head.get(kId, kIdW);
  RetTag tag;
  for (unsigned tries = 0; tries < 256; tries++) {
    unsigned n = c.next_tag++ % 256;
    tag = RetTag{src, id, n & 3, (n >> 2) & 3, (n >> 4) & 3, (n >> 6) & 3};
    if (!c.outstanding.count(tag.key())) break;
  }
  tag.put(head);
  unsigned kind = (unsigned)head.get(kKind, kKindW);
  head.vc = kind == PKT_LINE ? 0 : (id & 1);
  seal(head);
  if (mutate) mutate(head);
  Packet p{head};
  for (auto f : rest) {
    f.vc = head.vc;
    p.push_back(f);
  }
  o.request = head;
  o.kind = kind;
  o.issue_cycle = tb_.cycle;
  unsigned dst = (unsigned)head.get(kDst, kClusterW);
  if (dst == own && o.expect == Expect::kData && in_reset_window()) {
    o.expect = Expect::kDataOrError;
    o.reset = (unsigned)resets.size();
    o.before_reset = false;
    auto t = traffic_.find(src);
    if (t != traffic_.end() && o.op != OP_LOAD && o.op != OP_LR)
      t->second.uncertain.insert((uint64_t)dst << 40 | (head.get(kAddr, kAddrW) & kOffsetMask & ~7ull));
  }
  c.outstanding[tag.key()] = o;
  watch("issued, expecting", (unsigned)head.get(kDst, kClusterW), head, o.value);
  if ((unsigned)head.get(kDst, kClusterW) != own) {
    in_transit_.insert(p);
    transit_order_[order_key(head)].push_back(head);
  }
  send_toward(dir, p);
  return tag.key();
}

uint32_t MeshWorld::order_key(const Flit &head) const {
  return (uint32_t)head.get(kSrc, kClusterW) << 8 | head.vc << 4 | route((unsigned)head.get(kDst, kClusterW));
}

// a packet sent toward a cluster that it will never reach
void MeshWorld::drop_transit(uint32_t key) {
  for (auto it = in_transit_.begin(); it != in_transit_.end(); ++it)
    if (RetTag::of((*it)[0]).key() == key) {
      std::deque<Flit> &order = transit_order_[order_key((*it)[0])];
      auto sent = std::find(order.begin(), order.end(), (*it)[0]);
      if (sent != order.end()) order.erase(sent);
      in_transit_.erase(it);
      return;
    }
}

void MeshWorld::start_traffic(unsigned src, const RandomTraffic &t) {
  Traffic &tr = traffic_[src];
  tr.cfg = t;
  tr.issued = 0;
  tr.next_cycle = tb_.cycle;
}

bool MeshWorld::traffic_done() const {
  for (auto &t : traffic_)
    if (t.second.issued < t.second.cfg.requests || t.second.open) return false;
  return true;
}

unsigned MeshWorld::open_requests() const {
  unsigned n = 0;
  for (auto &c : clusters_)
    for (auto &o : c.outstanding) n += answer_due(o.second.expect);
  return n;
}

bool MeshWorld::quiet() const {
  if (!heap_.empty() || !releases_.empty() || open_requests()) return false;
  for (auto &l : links_)
    if (!l->idle()) return false;
  return traffic_done();
}

bool MeshWorld::in_reset_window() const { return !resets.empty() && (!resets.back().end || tb_.cycle < resets.back().end); }

// cluster resets follow the port's i_rst_n
void MeshWorld::watch_reset() {
  bool rst_n = tb_.rst_n;
  if (port_rst_n_ && !rst_n) cluster_reset();
  if (!port_rst_n_ && rst_n && !resets.empty() && !resets.back().end) resets.back().end = tb_.cycle + tb_.reset_latency;
  port_rst_n_ = rst_n;
}

// The cluster under test enters a reset. Its memory reads zero afterwards, and every request to
// it that is still open, or sent before the reset ends, gets its data or an error answer from
// the cluster. The words that such a store may or may not have written are no longer known.
// Packets through the cluster are not touched.
void MeshWorld::cluster_reset() {
  resets.push_back({tb_.cycle + tb_.reset_latency, 0});
  unsigned marked = 0;
  for (auto &c : clusters_)
    for (auto &o : c.outstanding) {
      const Flit &r = o.second.request;
      if (o.second.expect != Expect::kData || r.get(kDst, kClusterW) != own) continue;
      o.second.expect = Expect::kDataOrError;
      o.second.reset = (unsigned)resets.size();
      o.second.before_reset = true;
      marked++;
      auto t = traffic_.find(c.id);
      if (t == traffic_.end() || o.second.op == OP_LOAD) continue;
      uint64_t key = r.get(kDst, kClusterW) << 40 | (r.get(kAddr, kAddrW) & kOffsetMask & ~7ull);
      t->second.uncertain.insert(key);
    }
  for (auto &t : traffic_) {
    for (auto it = t.second.shadow.begin(); it != t.second.shadow.end();)
      it = (it->first >> 40) == own ? t.second.shadow.erase(it) : std::next(it);
    t.second.open = 0;
    t.second.generation++;
    t.second.lr_open.clear();
  }
  expected_err_mesh = 0;
  tb_.note("mesh: cluster reset from cycle %" PRIu64 " with %u requests to the cluster open", resets.back().start,
           marked);
}

// random loads, stores, AMOs and LR/SC pairs of one requester cluster: into the
// cluster's memory, or through it to another cluster of the harness
void MeshWorld::step_traffic(unsigned src) {
  Traffic &tr = traffic_[src];
  const RandomTraffic &cfg = tr.cfg;
  WorldCluster &c = clusters_[src];
  if (paused || tr.issued >= cfg.requests || tb_.cycle < tr.next_cycle || tr.open >= cfg.max_outstanding) return;
  tr.next_cycle = tb_.cycle + tb_.rnd(cfg.gap_max + 1);

  // through the cluster only on turns that XY routing allows, for the request and for its answer
  unsigned target = own;
  if (tb_.rnd(100) < cfg.forward_percent) {
    std::vector<unsigned> legal;
    for (unsigned x = 0; x < kMeshClusters; x++)
      if (x != src && x != own && xy_turn(c.inject_dir, route(x)) && xy_turn(route(x), route(src)) &&
          clusters_[x].behavior == WorldCluster::Behavior::kNormal)
        legal.push_back(x);
    if (!legal.empty()) target = legal[tb_.rnd((unsigned)legal.size())];
  }
  unsigned id = tb_.rnd(kTrafficIds);
  unsigned gen = tr.generation;
  uint64_t part = cfg.region_bytes / kTrafficIds;
  uint64_t base = cfg.region + id * part;
  uint64_t shadow_base = (uint64_t)target << 40;
  auto shadow_read = [&tr, shadow_base](uint64_t off, unsigned bytes) {
    uint64_t v = 0;
    for (unsigned b = 0; b < bytes; b++) {
      auto it = tr.shadow.find(shadow_base | (off + b));
      v |= (uint64_t)(it == tr.shadow.end() ? 0 : it->second) << (8 * b);
    }
    return v;
  };
  auto shadow_write = [&tr, shadow_base](uint64_t off, unsigned bytes, uint64_t v) {
    for (unsigned b = 0; b < bytes; b++) tr.shadow[shadow_base | (off + b)] = (uint8_t)(v >> (8 * b));
    if (bytes == 8) tr.uncertain.erase(shadow_base | off);
  };
  auto known = [&tr, shadow_base](uint64_t off) { return !tr.uncertain.count(shadow_base | (off & ~7ull)); };
  auto addr26 = [](uint64_t off) { return (uint64_t)kTagAll << kTagLsb | off; };

  // word 0 of each id's part is its LR/SC word, and its pairs run one at a time
  unsigned pick = tb_.rnd(100);
  if (pick < 10 && target == own) {
    if (tr.lr_open.count(id)) return;
    tr.lr_open.insert(id);
    uint64_t off = base;
    Outstanding o;
    o.op = OP_LR;
    o.value = shadow_read(off, 8);
    o.check_value = known(off);
    Flit lr = request(src, target, OP_LR, 0, 8, addr26(off), 0);
    lr.set(kId, kIdW, id);
    o.on_answer = [this, src, id, off, gen](const Flit &answer) {
      Traffic &t = traffic_[src];
      if (t.generation != gen) return;
      uint64_t next = answer.get(kRdata, 64) + 1 + tb_.rnd(1000);
      Outstanding s;
      s.op = OP_SC;
      s.check_value = false;
      s.on_answer = [this, src, id, off, next, gen](const Flit &result) {
        Traffic &t2 = traffic_[src];
        if (t2.generation != gen) return;
        lrsc_pairs++;
        if (result.get(kErr, 1) == 0 && (result.get(kRdata, 64) & 1) == 0) {
          for (unsigned b = 0; b < 8; b++) t2.shadow[(uint64_t)own << 40 | (off + b)] = (uint8_t)(next >> (8 * b));
          t2.uncertain.erase((uint64_t)own << 40 | off);
        } else {
          sc_failed++;
        }
        t2.lr_open.erase(id);
        t2.open--;
      };
      Flit sc = request(src, own, OP_SC, 0, 8, (uint64_t)kTagAll << kTagLsb | off, next);
      sc.set(kId, kIdW, id);
      issue(src, clusters_[src].inject_dir, sc, s);
    };
    tr.open++;
    tr.issued++;
    issue(src, c.inject_dir, lr, o);
    return;
  }

  unsigned bytes = 1u << tb_.rnd(4);
  uint64_t words = part / 8;
  uint64_t off = base + 8 * (1 + tb_.rnd((unsigned)(words - 1))) + bytes * tb_.rnd(8 / bytes);
  Outstanding o;
  o.bytes = bytes;
  o.on_answer = [this, src, gen](const Flit &) {
    Traffic &t = traffic_[src];
    if (t.generation == gen) t.open--;
  };
  Flit f;
  if (pick < 40) {
    o.op = OP_LOAD;
    o.value = shadow_read(off, bytes);
    o.check_value = known(off);
    f = request(src, target, OP_LOAD, 0, bytes, addr26(off), 0);
  } else if (pick < 75) {
    uint64_t v = tb_.rng() & mask_of(8 * bytes);
    o.op = OP_STORE;
    shadow_write(off, bytes, v);
    f = request(src, target, OP_STORE, 0, bytes, addr26(off), v);
  } else {
    bytes = tb_.rnd(2) ? 8 : 4;
    off &= ~(uint64_t)(bytes - 1);
    unsigned amo = tb_.rnd(9);
    uint64_t v = tb_.rng() & mask_of(8 * bytes);
    o.op = OP_AMO;
    o.bytes = bytes;
    o.value = shadow_read(off, bytes);
    o.check_value = known(off);
    bool was_known = known(off);
    shadow_write(off, bytes, amo_apply(amo, bytes, o.value, v));
    if (!was_known) tr.uncertain.insert(shadow_base | (off & ~7ull));
    f = request(src, target, OP_AMO, amo, bytes, addr26(off), v);
  }
  f.set(kId, kIdW, id);
  tr.open++;
  tr.issued++;
  issue(src, c.inject_dir, f, o);
}

void MeshWorld::finish() {
  for (auto &c : clusters_)
    for (auto &o : c.outstanding)
      if (answer_due(o.second.expect))
        tb_.error("mesh: %s never answered (issued at cycle %" PRIu64 ")", describe(o.second.request).c_str(),
                  o.second.issue_cycle);
  for (auto &p : in_transit_)
    tb_.error("mesh: packet sent through the cluster never arrived: %s", describe(p[0]).c_str());
  if (!heap_.empty()) tb_.error("mesh: %zu requests still waiting in the harness", heap_.size());
  for (const HeldAnswer &a : held)
    if (!a.delivered)
      tb_.error("mesh: the answer to %s was held and %s", describe(a.request).c_str(),
                a.released ? "never taken by the cluster" : "never sent");
  for (auto &l : links_)
    if (!l->idle()) tb_.error("mesh %u: link not idle at the end", l->dir());
  printf("mesh: %" PRIu64 " packets received, %" PRIu64 " sent, %" PRIu64 " passed through the cluster, %" PRIu64
         " LR/SC pairs (%" PRIu64 " SC failed)\n",
         packets_in, packets_out, forwarded, lrsc_pairs, sc_failed);
  if (!resets.empty())
    printf("mesh: %zu cluster resets, answers to the requests they caught: %" PRIu64 " errors, %" PRIu64
           " data (%" PRIu64 " taken after the reset, not compared)\n",
           resets.size(), reset_errors, reset_data, reset_data_unchecked);
  for (auto &l : links_)
    printf("mesh link %u: %" PRIu64 " flits in, %" PRIu64 " out, %" PRIu64 " cut, link-up falls %" PRIu64
           ", %" PRIu64 " flits after our link-up fell, %" PRIu64 " credits while down\n",
           l->dir(), l->flits_in, l->flits_out, l->cut_in + l->cut_out, l->falls, l->late_flits, l->credits_ignored);
  for (auto &f : fault_count) printf("mesh fault: %s: %" PRIu64 "\n", f.first.c_str(), f.second);
}

MeshWorld &mesh_world(Tb &tb) {
  if (!tb.neighbors.world) tb.neighbors.go_live(0xF);
  return *tb.neighbors.world;
}

}  // namespace alp
