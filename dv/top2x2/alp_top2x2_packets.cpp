#include <cinttypes>
#include <cstdio>

#include "alp_top2x2_tb.h"

namespace mesh {

namespace {

// flit_t on the wrapper's packed port: data, then poison, vc, tail and head above it
constexpr unsigned kFlitBits = 134;
constexpr unsigned kFlitPoisonLsb = 128;
constexpr unsigned kFlitVcLsb = 130;
constexpr unsigned kFlitHeadBit = 133;

// head fields by their top bit, from bit 127 down
constexpr unsigned kKind = 124, kKindW = 3;
constexpr unsigned kDst = 121, kClusterW = 4;
constexpr unsigned kSrc = 117;
constexpr unsigned kRetLsb = 101, kRetW = 17;
constexpr unsigned kOp = 100, kOpW = 4;
constexpr unsigned kAck = 100, kPoison = 99, kErr = 98;

enum Kind : unsigned { KIND_REQUEST = 0, KIND_RESPONSE = 1, KIND_LINE = 2, KIND_LINE_ACK = 3 };
enum Op : unsigned { OP_STORE = 1, OP_CBO_CLEAN = 5 };

constexpr uint64_t kDrainCycles = 2000;
constexpr unsigned kPrinted = 8;

struct Flit {
  uint64_t lo = 0, hi = 0;
  unsigned vc = 0, poison = 0;
  bool head = false;
  uint64_t field(unsigned msb, unsigned width) const {
    unsigned lsb = msb + 1 - width;
    uint64_t word = lsb >= 64 ? hi >> (lsb - 64) : lo >> lsb | (lsb ? hi << (64 - lsb) : 0);
    return width >= 64 ? word : word & ((1ull << width) - 1);
  }
};

Flit flit_at(const Valp_top2x2 *d, unsigned c, unsigned dir) {
  unsigned base = (c * kDirs + dir) * kFlitBits;
  Flit f;
  f.lo = get_bits(d->o_mesh_flit, base, 64);
  f.hi = get_bits(d->o_mesh_flit, base + 64, 64);
  f.poison = (unsigned)get_bits(d->o_mesh_flit, base + kFlitPoisonLsb, 2);
  f.vc = (unsigned)get_bits(d->o_mesh_flit, base + kFlitVcLsb, 2);
  f.head = get_bits(d->o_mesh_flit, base + kFlitHeadBit, 1);
  return f;
}

// cluster c of the wrapper sits at x = c % 2, y = c / 2, with id y * 4 + x
unsigned id_of(unsigned c) { return (c / kMeshW) * 4 + c % kMeshW; }

int index_of(unsigned id) {
  unsigned x = id % 4, y = id / 4;
  return x < kMeshW && y < kMeshH ? (int)(y * kMeshW + x) : -1;
}

int neighbor(unsigned c, unsigned dir) {
  unsigned x = c % kMeshW, y = c / kMeshW;
  switch (dir) {
    case 0:
      return y > 0 ? (int)(c - kMeshW) : -1;
    case 1:
      return x + 1 < kMeshW ? (int)(c + 1) : -1;
    case 2:
      return y + 1 < kMeshH ? (int)(c + kMeshW) : -1;
    default:
      return x > 0 ? (int)(c - 1) : -1;
  }
}

bool is_answer(unsigned kind) { return kind == KIND_RESPONSE || kind == KIND_LINE_ACK; }

// A request and its answer share the return fields, and a store's acknowledgment can carry the
// same fields as a load's response, so the key also holds the class of the answer: a line
// write acknowledgment, an acknowledgment (store or cbo) or a response with data.
constexpr unsigned kClassW = 2;

unsigned answer_class(const Flit &f) {
  unsigned kind = (unsigned)f.field(kKind, kKindW);
  if (kind == KIND_LINE || kind == KIND_LINE_ACK) return 2;
  if (kind == KIND_RESPONSE) return (unsigned)f.field(kAck, 1);
  unsigned op = (unsigned)f.field(kOp, kOpW);
  return op == OP_STORE || op >= OP_CBO_CLEAN ? 1 : 0;
}

uint64_t match_key(const Flit &f) {
  return (uint64_t)answer_class(f) << kRetW | f.field(kRetLsb + kRetW - 1, kRetW);
}

uint64_t routed_key(const Flit &f) { return f.field(kDst, kClusterW) << (kRetW + kClassW) | match_key(f); }

std::string describe(const Flit &f) {
  static const char *kinds[] = {"request", "response", "line write", "line write ack"};
  unsigned kind = (unsigned)f.field(kKind, kKindW);
  char body[48];
  if (is_answer(kind))
    snprintf(body, sizeof body, "ack %u poison %u err %u", (unsigned)f.field(kAck, 1), (unsigned)f.field(kPoison, 1),
             (unsigned)f.field(kErr, 1));
  else
    snprintf(body, sizeof body, "op %u", (unsigned)f.field(kOp, kOpW));
  char text[160];
  snprintf(text, sizeof text, "%s dst %u src %u return fields %#" PRIx64 " %s", kind < 4 ? kinds[kind] : "unknown",
           (unsigned)f.field(kDst, kClusterW), (unsigned)f.field(kSrc, kClusterW), f.field(kRetLsb + kRetW - 1, kRetW),
           body);
  return text;
}

}  // namespace

void Packets::sample() {
  const Valp_top2x2 *d = tb_.dut;
  if (!tb_.checking) return;
  for (unsigned c = 0; c < kClusters; c++)
    for (unsigned dir = 0; dir < kDirs; dir++) {
      int peer = neighbor(c, dir);
      if (peer < 0 || !get_bits(d->o_mesh_valid, c * kDirs + dir, 1)) continue;
      Flit f = flit_at(d, c, dir);
      if (!f.head) continue;
      unsigned n = (unsigned)peer;
      unsigned kind = (unsigned)f.field(kKind, kKindW);
      unsigned dst = (unsigned)f.field(kDst, kClusterW);
      Content content{f.hi, f.lo, f.vc};

      // sent by c, or passing through it
      auto passing = transit_[c].find(content);
      if (passing != transit_[c].end()) {
        transit_[c].erase(passing);
        forwarded_++;
        if (!is_answer(kind)) crossings_[c].push_back(tb_.cycle);
      } else if (kind == KIND_REQUEST || kind == KIND_LINE) {
        if (f.field(kSrc, kClusterW) != id_of(c)) tb_.error("packets: cluster %u sent %s", c, describe(f).c_str());
        flying_.insert({routed_key(f), Open{c, (unsigned)f.field(kOp, kOpW), tb_.cycle}});
        sent_++;
      } else if (is_answer(kind)) {
        int requester = index_of((unsigned)f.field(kSrc, kClusterW));
        auto it = open_[c].find(match_key(f));
        while (it != open_[c].end() && it->first == match_key(f) && (int)it->second.requester != requester) ++it;
        if (requester < 0 || it == open_[c].end() || it->first != match_key(f)) {
          tb_.error("packets: cluster %u sent an answer to no open request, %s", c, describe(f).c_str());
        } else {
          Answer a;
          a.target = c;
          a.requester = (unsigned)requester;
          a.kind = kind == KIND_RESPONSE ? (unsigned)KIND_REQUEST : (unsigned)KIND_LINE;
          a.op = it->second.op;
          a.ack = f.field(kAck, 1);
          a.poison = f.field(kPoison, 1);
          a.err = f.field(kErr, 1);
          a.arrived = it->second.cycle;
          a.answered = tb_.cycle;
          open_[c].erase(it);
          answers[c]++;
          errors[c] += a.err;
          answered_++;
          if (on_answer) on_answer(a);
        }
        returning_.insert({routed_key(f), Open{c, 0, tb_.cycle}});
      } else {
        tb_.error("packets: cluster %u sent %s", c, describe(f).c_str());
      }

      // a receiver whose link-up toward the sender is low drops the flit
      if (!get_bits(d->o_mesh_link_up, n * kDirs + (dir + 2) % kDirs, 1)) {
        dropped_++;
        continue;
      }
      if (index_of(dst) != (int)n) {
        transit_[n].insert(content);
        continue;
      }
      auto &from = is_answer(kind) ? returning_ : flying_;
      auto it = from.find(routed_key(f));
      if (it == from.end()) {
        tb_.error("packets: %s reached cluster %u without having been sent", describe(f).c_str(), n);
        continue;
      }
      Open o = it->second;
      from.erase(it);
      if (is_answer(kind)) {
        delivered_++;
      } else {
        arrived_++;
        open_[n].insert({match_key(f), Open{o.requester, o.op, tb_.cycle}});
      }
    }
}

// packets still on their way get time to arrive, and then nothing may be open
void Packets::finish() {
  if (finished_) return;
  finished_ = true;
  auto pending = [&] {
    size_t n = flying_.size() + returning_.size();
    for (auto &o : open_) n += o.size();
    return n;
  };
  uint64_t end = tb_.cycle + kDrainCycles;
  while (pending() && tb_.cycle < end && !tb_.watchdog_fired) tb_.step();
  unsigned printed = 0;
  for (auto &f : flying_)
    if (printed++ < kPrinted)
      tb_.error("packets: a request or line write of cluster %u sent at cycle %" PRIu64 " never reached its target",
                f.second.requester, f.second.cycle);
  for (unsigned c = 0; c < kClusters; c++)
    for (auto &o : open_[c])
      if (printed++ < kPrinted)
        tb_.error("packets: cluster %u never answered the request or line write of cluster %u that arrived at cycle %" PRIu64,
                  c, o.second.requester, o.second.cycle);
  for (auto &r : returning_)
    if (printed++ < kPrinted)
      tb_.error("packets: an answer of cluster %u sent at cycle %" PRIu64 " never reached its requester", r.second.requester,
                r.second.cycle);
  if (pending()) tb_.error("packets: %zu packets lost or unanswered", pending());
  if (arrived_ != delivered_)
    tb_.error("packets: %" PRIu64 " requests and line writes entered their target and %" PRIu64
              " answers entered their requester",
              arrived_, delivered_);
  printf("packets: %" PRIu64 " requests and line writes sent over the links, %" PRIu64 " entered their target, %" PRIu64
         " answered, %" PRIu64 " answers back at their requester, %" PRIu64 " heads forwarded, %" PRIu64
         " dropped at a receiver, %zu open\n",
         sent_, arrived_, answered_, delivered_, forwarded_, dropped_, pending());
}

Hooks::~Hooks() {
  tb.packets.on_answer = nullptr;
  tb.samplers.clear();
}

}  // namespace mesh
