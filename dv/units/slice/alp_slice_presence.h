#pragma once

#include <cstdint>
#include <map>
#include <set>

// Which lines a slice holds, as far as its requests and its memory port tell. A load, LR or
// AMO expects the missed bit set when its line is absent or being fetched at acceptance, and
// clear when its line was fetched long enough ago and nothing could have removed it since.
// Evictions and walker steps are not visible on the ports, so every other case is left open.
// Times are the cycles of the handshakes on the ports.
class SlicePresence {
 public:
  enum Outcome { kOpen = -1, kHit = 0, kMiss = 1 };

  // a fill beat can wait in the fill queue while the response queue is full
  static constexpr uint64_t kFillSettle = 100;

  void reset() {
    lines_.clear();
    tainted_.clear();
    walks_open_ = 0;
    walked_ = false;
    walk_last_ = 0;
  }

  void read_issued(uint32_t line, uint64_t now) {
    Line &l = lines_[line];
    l.absent = false;
    l.read = true;
    l.read_at = now;
    l.filling = true;
  }

  void beat_arrived(uint32_t line, bool second, uint64_t now) {
    Line &l = lines_[line];
    if (second) {
      l.filling = false;
      l.filled_at = now;
    }
  }

  // classifies a load, LR or AMO before the request is counted as open
  Outcome classify(uint32_t line, uint64_t now) {
    Line &l = lines_[line];
    if (tainted_.count(line & kSetMask)) {
      return kOpen;
    }
    // the MSHR of the last read lives until its fill is written
    if (l.read && l.read_at <= now && (l.filling || now <= l.filled_at + 1)) {
      return kMiss;
    }
    if (l.absent) {
      return kMiss;
    }
    return settled(line, l, now) ? kHit : kOpen;
  }

  // A load, LR, AMO, store or SC that finds its line settled hits and leaves no MSHR or
  // replay-queue entry behind, so it does not unsettle the line. Returns that case, which the
  // caller passes back at the answer. removes: cbo.flush or cbo.inval of the line.
  bool opened(uint32_t line, bool may_wait, bool removes, uint64_t now) {
    Line &l = lines_[line];
    bool hits = !may_wait && !removes && !tainted_.count(line & kSetMask) && settled(line, l, now);
    l.open++;
    l.open_waiting += hits ? 0 : 1;
    l.removing += removes ? 1 : 0;
    return hits;
  }

  void closed(uint32_t line, bool hit, bool removes, uint64_t accepted_at, uint64_t now) {
    Line &l = lines_[line];
    l.open--;
    if (!hit) {
      l.open_waiting--;
      l.closed = true;
      l.closed_at = now;
    }
    if (removes) {
      l.removing--;
      l.removed = true;
      l.removed_at = now;
      if (!(l.read && l.read_at > accepted_at)) {
        l.absent = true;
      }
    }
  }

  // FLUSH writes and PARTITION writes that raise k
  void walk_opened() { walks_open_++; }

  void walk_closed(bool flush, uint64_t accepted_at, uint64_t now) {
    walks_open_--;
    walked_ = true;
    walk_last_ = now;
    if (!flush) {
      return;
    }
    for (auto &[line, l] : lines_) {
      if (!l.read || (l.read_at <= accepted_at && !l.filling && l.filled_at + kFillSettle <= accepted_at)) {
        l.absent = true;
      }
    }
  }

  // a tag error may remove any line of its set
  void taint(unsigned set) { tainted_.insert(set & kSetMask); }

 private:
  static constexpr uint32_t kSetMask = 63;

  struct Line {
    bool absent = true;
    bool read = false;
    uint64_t read_at = 0;
    bool filling = false;
    uint64_t filled_at = 0;
    unsigned open = 0;
    unsigned open_waiting = 0;
    bool closed = false;
    uint64_t closed_at = 0;
    unsigned removing = 0;
    bool removed = false;
    uint64_t removed_at = 0;
  };

  bool settled(uint32_t line, const Line &l, uint64_t now) const {
    if (!l.read || l.filling || l.filled_at + kFillSettle > now) {
      return false;
    }
    // the MSHR is released once no request of the line that could miss is left
    if (l.open_waiting != 0 || (l.closed && l.closed_at + 3 > now)) {
      return false;
    }
    if (l.removing != 0 || (l.removed && l.removed_at >= l.read_at)) {
      return false;
    }
    if (walks_open_ != 0 || (walked_ && walk_last_ >= l.read_at)) {
      return false;
    }
    // a miss to another line of the set may have chosen this line as its victim
    for (const auto &[other, o] : lines_) {
      if (other == line || (other & kSetMask) != (line & kSetMask)) {
        continue;
      }
      if (o.open_waiting != 0 || (o.closed && o.closed_at >= l.read_at)) {
        return false;
      }
    }
    return true;
  }

  std::map<uint32_t, Line> lines_;
  std::set<uint32_t> tainted_;
  unsigned walks_open_ = 0;
  bool walked_ = false;
  uint64_t walk_last_ = 0;
};
