#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Valp_slice_tb_top.h"
#include "alp_refmodel.h"
#include "alp_slice_presence.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

using namespace alp;

constexpr uint32_t kMemRows = 1u << 16;
constexpr unsigned kNumSources = 12;
constexpr unsigned kMaxAcks = 16;
constexpr uint64_t kRequestTimeout = 6000;
constexpr uint64_t kWalkerTimeout = 60000;
constexpr uint64_t kQuarantine = 400;
constexpr size_t kMaxMemOutstanding = 16;
constexpr uint64_t kSlowWrite = 400;

// hot-line mode: sources beside the own quad
constexpr unsigned kHotOtherThreads = 22;
constexpr unsigned kHotMeshSources = 6;
constexpr unsigned kColdLines = 800;

// A stream to the hot lines is measured once the slice has nothing of its own left to do: no
// request of another line open, no memory traffic, no answer held off, and an idle answer port
// since the last held answer, which shows that the response queue is empty. The last fill then
// leaves at most the replays of two MSHR queues (16 requests) and two passes of the replay queue
// (4 entries and 2 requests in flight), each at one every two cycles behind late writes, which
// is 3 + 32 + 24 = 59 cycles. After the settle the slice must take hits one a cycle. The
// fairness target (the 32nd thread served within 64 cycles while 31 saturate one slice) allows
// 64 - 53 - 4 = 7 other cycles beside the 53 grants of the switch bound and the 4 cycles of a
// local hit, so no 64 cycles of the stream may refuse more than 7 offered requests.
constexpr uint64_t kStreamSettle = 64;
constexpr uint64_t kStreamWindow = 64;
constexpr size_t kStreamRefusals = 7;
// a stream that settles for fewer cycles than this has not been checked
constexpr uint64_t kStreamMeasured = 1000;

struct Options {
  uint64_t seed = 1;
  uint64_t cycles = 20000;
  double request_rate = 0.8;
  double kill_rate = 0.05;
  double rsp_ready = 0.7;
  double mreq_ready = 0.8;
  unsigned max_delay = 12;
  double inject_rate = 0.002;
  bool mid_reset = true;
  bool hot = false;
  uint64_t mesh_resv_lifetime = 1024;
  unsigned slice_id = 0;
  bool verbose = false;
  // line whose requests, answers and bank traffic are printed
  int64_t trace_line = -1;
  bool trace_regs = false;
};

// statistics and failures of one run
struct Report {
  unsigned failures = 0;
  std::map<std::string, uint64_t> counts;

  void fail(uint64_t cycle, const std::string &text) {
    failures++;
    if (failures <= 20) {
      std::printf("  FAIL @%llu: %s\n", static_cast<unsigned long long>(cycle), text.c_str());
    }
  }
};

// bit fields of wide Verilator signals
template <typename Wide>
uint64_t get_bits(const Wide &w, unsigned lo, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lo + i;
    value |= static_cast<uint64_t>((w[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

template <typename Wide>
void set_bits(Wide &w, unsigned lo, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lo + i;
    uint32_t mask = 1u << (bit % 32);
    w[bit / 32] = ((value >> i) & 1) ? (w[bit / 32] | mask) : (w[bit / 32] & ~mask);
  }
}

// banks behind the memory port: per-bank order, random delay, one response a cycle
class BankModel {
 public:
  struct Entry {
    bool we = false;
    uint32_t row = 0;
    unsigned id = 0;
    std::array<CodeWord, 4> wdata{};
    uint64_t ready_at = 0;
  };

  BankModel() : words_(kMemRows * 4) {}

  void power_up(std::mt19937_64 &rng) {
    for (CodeWord &cw : words_) {
      cw.data = rng();
      cw.check = static_cast<uint8_t>(rng());
    }
  }

  // the banks write zero code words to every row after reset
  void sweep() {
    for (CodeWord &cw : words_) {
      cw = secded_encode(0);
    }
    for (auto &queue : queues_) {
      queue.clear();
    }
  }

  static unsigned bank_of(uint32_t row) { return (row >> 1) & 7; }

  void push(const Entry &entry) { queues_[bank_of(entry.row)].push_back(entry); }

  size_t size() const {
    size_t n = 0;
    for (const auto &queue : queues_) {
      n += queue.size();
    }
    return n;
  }

  bool idle() const {
    return std::all_of(queues_.begin(), queues_.end(), [](const auto &q) { return q.empty(); });
  }

  // the response of this cycle, if any
  bool respond(uint64_t now, Entry *out, std::array<CodeWord, 4> *rdata) {
    for (unsigned step = 0; step < 8; step++) {
      unsigned bank = (next_ + step) % 8;
      auto &queue = queues_[bank];
      if (queue.empty() || queue.front().ready_at > now) {
        continue;
      }
      *out = queue.front();
      queue.pop_front();
      CodeWord *row = &words_[out->row * 4];
      if (out->we) {
        std::copy(out->wdata.begin(), out->wdata.end(), row);
      } else {
        std::copy(row, row + 4, rdata->begin());
      }
      next_ = (bank + 1) % 8;
      return true;
    }
    return false;
  }

  CodeWord &word(uint32_t offset) { return words_[offset / 8]; }

 private:
  std::vector<CodeWord> words_;
  std::array<std::deque<Entry>, 8> queues_;
  unsigned next_ = 0;
};

struct SourceState {
  Source src;
  bool own = false;
  std::array<bool, 4> slot_busy{};
  std::array<uint8_t, 4> slot_gen{};
  std::set<unsigned> ack_busy;
  unsigned ack_next = 0;
  enum class Lr { kIdle, kLrOut, kHeld, kScOut } lr = Lr::kIdle;
  uint32_t lr_addr = 0;
  unsigned lr_size = kSizeD;
  uint64_t sc_after = 0;
};

enum class Kind { kNormal, kPartition, kFlush };

struct Pending {
  Request req;
  Expect expect;
  uint64_t accepted = 0;
  uint64_t seq = 0;
  unsigned source = 0;
  Kind kind = Kind::kNormal;
  bool ordered = false;
  uint64_t order_key = 0;
  // expected missed bit, open where the testbench cannot tell
  SlicePresence::Outcome missed = SlicePresence::kHit;
  bool settled_hit = false;
  bool walks = false;
  bool stream = false;
};

class SliceBench {
 public:
  explicit SliceBench(const Options &options)
      : opt_(options), rng_(options.seed), top_(std::make_unique<Valp_slice_tb_top>()) {
    model_ = std::make_unique<MemModel>(Config::full(), model_options());
  }

  // mesh reservations live 1024 cycles from their LR; the slack covers the time between
  // acceptance and execution of the LR and the SC
  MemOptions model_options() const {
    MemOptions options;
    options.mesh_resv_lifetime = opt_.mesh_resv_lifetime;
    options.mesh_resv_slack = 300;
    return options;
  }

  bool run();
  bool run_cbo_order();

 private:
  // stimulus
  void build_sources();
  void build_working_set();
  void preload();
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng_) < p; }
  unsigned pick(unsigned n) { return static_cast<unsigned>(rng_() % n); }
  bool generate(unsigned source, Request *req);
  bool generate_random(unsigned source, Request *req);
  uint32_t mem_addr(const SourceState &s, unsigned size, bool atomic_line);
  uint32_t place(const SourceState &s, uint32_t offset);
  bool alloc_tag(SourceState &s, bool ack, Request *req);
  void free_tag(const Request &req, bool quarantine);
  static uint32_t key_of(const Source &src, bool ack, unsigned slot, unsigned gen, unsigned epoch) {
    return (src.key() << 7) | (ack ? 64u : 0u) | (slot << 4) | (gen << 2) | epoch;
  }
  static uint32_t key_of(const Request &req, bool ack) {
    return key_of(req.src, ack, req.slot, req.gen, req.epoch);
  }
  bool traced(const Request &req) const {
    if (req.space == Space::kSliceReg) {
      return opt_.trace_regs;
    }
    return opt_.trace_line >= 0 && req.space == Space::kMem &&
           (req.addr & kOffsetMask) / 64 == static_cast<uint64_t>(opt_.trace_line);
  }
  static bool is_ack(const Request &req) {
    return req.op == Op::kStore || req.op == Op::kCboClean || req.op == Op::kCboFlush ||
           req.op == Op::kCboInval;
  }
  static bool removes_line(const Request &req) {
    return req.space == Space::kMem && (req.op == Op::kCboFlush || req.op == Op::kCboInval);
  }

  // one clock cycle
  void cycle(bool generating);
  void drive_request();
  void accept(const Request &req);
  void check_response();
  void memory_port(bool mreq_fire);
  void inject_error();
  void do_reset(unsigned cycles);
  bool drain(uint64_t limit);
  void final_check();
  void check_timeouts();
  void start();
  uint32_t issue(Op op, uint32_t line);
  uint64_t wait_answer(uint32_t key, uint64_t limit);

  // hot-line mode
  enum class Phase { kChurn, kClosing, kLeadIn, kStream };
  bool generate_hot(unsigned source, Request *req);
  bool hot_request(SourceState &s, Request *r);
  void crowd_request(SourceState &s, Request *r);
  bool is_hot(uint32_t addr) const;
  bool is_stream(const Request &req) const;
  double request_rate() const;
  double rsp_ready_rate() const;
  void next_phase();
  void start_stream();
  void end_stream(bool complete);
  void watch_stream(bool mrsp);
  void forget_missing(const Pending &p);
  std::string hot_names() const;

  Options opt_;
  std::mt19937_64 rng_;
  std::unique_ptr<Valp_slice_tb_top> top_;
  std::unique_ptr<MemModel> model_;
  BankModel bank_;
  SlicePresence presence_;
  Report report_;

  uint64_t now_ = 0;
  uint64_t seq_ = 0;
  uint64_t mreq_hold_until_ = 0;
  std::vector<SourceState> sources_;
  std::vector<uint32_t> lines_;
  std::vector<uint32_t> atomic_lines_;
  std::set<uint32_t> line_set_;

  // request on the port and the one accepted last cycle
  bool presented_ = false;
  Request presented_req_;
  unsigned presented_source_ = 0;
  bool last_fire_ = false;
  bool kill_now_ = false;
  Request last_req_;
  unsigned last_source_ = 0;

  std::unordered_map<uint32_t, Pending> pending_;
  std::map<std::pair<unsigned, uint64_t>, std::deque<uint64_t>> order_;
  std::map<uint32_t, uint64_t> quarantine_;
  std::map<uint32_t, unsigned> open_lines_;
  unsigned scratch_out_ = 0;
  bool follow_pending_ = false;
  Source follow_src_;
  uint32_t follow_line_ = 0;
  bool partition_out_ = false;
  bool flush_out_ = false;

  // previous cycle's outputs, for the hold checks
  bool rsp_stalled_ = false;
  Response stalled_rsp_;
  bool mreq_stalled_ = false;
  BankModel::Entry stalled_mreq_;

  unsigned reset_cycles_ = 0;
  uint64_t err_corrected_ = 0;
  uint64_t err_uncorrected_ = 0;
  uint64_t err_tag_ = 0;
  uint64_t injected_single_ = 0;
  uint64_t injected_double_ = 0;

  // writes to this bank take kSlowWrite cycles; 8 is none
  unsigned slow_bank_ = 8;
  bool directed_ = false;
  std::map<uint32_t, uint64_t> answered_at_;

  Phase phase_ = Phase::kLeadIn;
  uint64_t phase_end_ = 0;
  std::vector<uint32_t> hot_lines_;
  std::vector<uint32_t> hot_words_;
  std::vector<uint32_t> crowd_lines_;
  unsigned crowd_next_ = 0;
  std::vector<uint32_t> cold_lines_;
  unsigned cold_next_ = 0;
  std::set<uint32_t> closing_lines_;
  std::set<uint32_t> closing_keys_;
  unsigned other_open_ = 0;
  uint64_t burst_until_ = 0;
  // acceptance cycles of the open requests that found their line absent, per line
  std::map<uint32_t, std::multiset<uint64_t>> missing_;

  // the stream in progress and its throughput
  bool stream_open_ = false;
  bool rsp_clear_ = false;
  uint64_t stream_start_ = 0;
  uint64_t quiet_from_ = 0;
  uint64_t stream_measured_ = 0;
  uint64_t stream_offered_ = 0;
  uint64_t stream_refused_ = 0;
  size_t stream_worst_ = 0;
  bool stream_failed_ = false;
  std::deque<uint64_t> refusals_;
  size_t hot_worst_ = 0;
};

void SliceBench::build_sources() {
  sources_.clear();
  unsigned quad = opt_.slice_id;
  for (unsigned t = 0; t < 4; t++) {
    SourceState s;
    s.src.id = static_cast<uint8_t>(quad * 4 + t);
    s.own = true;
    sources_.push_back(s);
  }
  std::vector<unsigned> others;
  for (unsigned t = 0; t < 32; t++) {
    if (t / 4 != quad) {
      others.push_back(t);
    }
  }
  std::shuffle(others.begin(), others.end(), rng_);
  unsigned threads = opt_.hot ? kHotOtherThreads : 3;
  for (unsigned i = 0; i < threads; i++) {
    SourceState s;
    s.src.id = static_cast<uint8_t>(others[i]);
    sources_.push_back(s);
  }
  std::vector<unsigned> entries{0, 1, 2, 3, 4, 5, 6, 7};
  std::shuffle(entries.begin(), entries.end(), rng_);
  unsigned mesh = opt_.hot ? kHotMeshSources : kNumSources - 7;
  for (unsigned i = 0; i < mesh; i++) {
    SourceState s;
    s.src.mesh = true;
    s.src.id = static_cast<uint8_t>(entries[i]);
    sources_.push_back(s);
  }
}

// lines that crowd three sets, and some spread over the whole memory
void SliceBench::build_working_set() {
  lines_.clear();
  line_set_.clear();
  std::vector<std::vector<uint32_t>> crowds;
  for (unsigned n = 0; n < 3; n++) {
    uint32_t set = pick(64);
    std::set<uint32_t> tags;
    while (tags.size() < 14) {
      tags.insert(pick(512));
    }
    crowds.emplace_back();
    for (uint32_t tag : tags) {
      line_set_.insert((tag << 6) | set);
      crowds.back().push_back((tag << 6) | set);
    }
  }
  while (line_set_.size() < 42 + 20) {
    line_set_.insert(pick(1u << 15));
  }
  lines_.assign(line_set_.begin(), line_set_.end());
  atomic_lines_.clear();
  for (unsigned n = 0; n < 4; n++) {
    atomic_lines_.push_back(lines_[pick(static_cast<unsigned>(lines_.size()))]);
  }
  if (!opt_.hot) {
    return;
  }

  // one or two hot lines in the first crowded set, or one in each of the first two
  hot_lines_.clear();
  hot_words_.clear();
  hot_lines_.push_back(crowds[0][pick(14)]);
  if (chance(0.5)) {
    std::vector<uint32_t> &other = crowds[chance(0.5) ? 0 : 1];
    uint32_t line = hot_lines_[0];
    while (line == hot_lines_[0]) {
      line = other[pick(14)];
    }
    hot_lines_.push_back(line);
  }
  for (size_t n = 0; n < hot_lines_.size(); n++) {
    hot_words_.push_back(pick(8) * 8);
  }

  // the other lines of the crowded sets in turn, so that each access misses
  crowd_lines_.clear();
  for (unsigned n = 0; n < 14; n++) {
    for (const auto &crowd : crowds) {
      if (std::find(hot_lines_.begin(), hot_lines_.end(), crowd[n]) == hot_lines_.end()) {
        crowd_lines_.push_back(crowd[n]);
      }
    }
  }

  // lines that bursts touch once, so that their misses are known
  cold_lines_.clear();
  while (cold_lines_.size() < kColdLines) {
    uint32_t line = pick(1u << 15);
    if (line_set_.insert(line).second) {
      cold_lines_.push_back(line);
    }
  }
}

// contents a boot load would leave, in the banks and in the model alike
void SliceBench::preload() {
  for (uint32_t line : line_set_) {
    for (unsigned w = 0; w < 8; w++) {
      uint32_t offset = line * 64 + w * 8;
      uint64_t data = chance(0.2) ? 0 : rng_();
      bank_.word(offset) = secded_encode(data);
      model_->window_write(offset, data);
    }
  }
}

uint32_t SliceBench::mem_addr(const SourceState &s, unsigned size, bool atomic_line) {
  uint32_t line = atomic_line ? atomic_lines_[pick(static_cast<unsigned>(atomic_lines_.size()))]
                              : lines_[pick(static_cast<unsigned>(lines_.size()))];
  return place(s, line * 64 + (pick(64) & ~((1u << size) - 1)));
}

uint32_t SliceBench::place(const SourceState &s, uint32_t offset) {
  // tag and window bits above the offset are not the slice's business
  uint32_t tag = pick(16);
  if (s.src.mesh) {
    return kRemoteBase | (pick(16) << 26) | (tag << 21) | offset;
  }
  return kLocalBase | (tag << 21) | offset;
}

bool SliceBench::alloc_tag(SourceState &s, bool ack, Request *req) {
  if (!ack) {
    for (unsigned slot = 0; slot < 4; slot++) {
      if (s.slot_busy[slot]) {
        continue;
      }
      uint8_t gen = s.slot_gen[slot];
      uint8_t epoch = static_cast<uint8_t>(pick(4));
      if (quarantine_.count(key_of(s.src, false, slot, gen, epoch))) {
        continue;
      }
      s.slot_busy[slot] = true;
      s.slot_gen[slot] = (gen + 1) & 3;
      req->slot = static_cast<uint8_t>(slot);
      req->gen = gen;
      req->epoch = epoch;
      return true;
    }
    return false;
  }
  if (s.ack_busy.size() >= kMaxAcks) {
    return false;
  }
  for (unsigned step = 0; step < 64; step++) {
    unsigned tag = (s.ack_next + step) % 64;
    if (s.ack_busy.count(tag) || quarantine_.count(key_of(s.src, true, tag >> 4, (tag >> 2) & 3, tag & 3))) {
      continue;
    }
    s.ack_busy.insert(tag);
    s.ack_next = (tag + 1) % 64;
    req->slot = static_cast<uint8_t>(tag >> 4);
    req->gen = static_cast<uint8_t>((tag >> 2) & 3);
    req->epoch = static_cast<uint8_t>(tag & 3);
    return true;
  }
  return false;
}

void SliceBench::free_tag(const Request &req, bool quarantine) {
  for (SourceState &s : sources_) {
    if (!(s.src == req.src)) {
      continue;
    }
    if (is_ack(req)) {
      s.ack_busy.erase((req.slot << 4) | (req.gen << 2) | req.epoch);
    } else {
      s.slot_busy[req.slot] = false;
    }
  }
  if (quarantine) {
    quarantine_[key_of(req, is_ack(req))] = now_ + kQuarantine;
  }
}

bool SliceBench::generate(unsigned index, Request *req) {
  return opt_.hot ? generate_hot(index, req) : generate_random(index, req);
}

bool SliceBench::generate_random(unsigned index, Request *req) {
  SourceState &s = sources_[index];
  // the request sent last cycle has not updated its source yet
  if (last_fire_ && last_source_ == index) {
    return false;
  }
  Request r;
  r.src = s.src;
  unsigned roll = pick(1000);

  // another source meets a cbo on its line right behind it
  if (follow_pending_ && !(follow_src_ == s.src) && chance(0.5)) {
    follow_pending_ = false;
    r.op = chance(0.5) ? Op::kCboInval : chance(0.5) ? Op::kStore : Op::kLoad;
    r.size = r.op == Op::kCboInval ? kSizeD : static_cast<uint8_t>(pick(4));
    r.addr = (follow_line_ * 64) | kLocalBase | (pick(64) & ~((1u << r.size) - 1));
    if (r.op == Op::kCboInval) {
      r.addr &= ~63u;
    }
    r.wdata = rng_();
  } else if (s.lr == SourceState::Lr::kHeld && now_ >= s.sc_after && chance(0.5)) {
    r.op = Op::kSc;
    r.space = Space::kMem;
    r.size = static_cast<uint8_t>(s.lr_size);
    r.addr = s.lr_addr;
    r.wdata = rng_();
  } else if (roll < 300) {
    r.op = Op::kLoad;
    r.size = static_cast<uint8_t>(pick(4));
    r.addr = mem_addr(s, r.size, chance(0.1));
  } else if (roll < 580) {
    r.op = Op::kStore;
    r.size = static_cast<uint8_t>(pick(4));
    r.addr = mem_addr(s, r.size, chance(0.1));
    r.wdata = rng_();
    r.wpoison = r.size == kSizeD && chance(0.03);
  } else if (roll < 680) {
    r.op = Op::kAmo;
    r.amo = static_cast<Amo>(pick(9));
    r.size = static_cast<uint8_t>(kSizeW + pick(2));
    r.addr = mem_addr(s, r.size, chance(0.5));
    r.wdata = chance(0.3) ? (rng_() & 0xFF) : rng_();
  } else if (roll < 740) {
    if (s.lr != SourceState::Lr::kIdle && s.lr != SourceState::Lr::kHeld) {
      return false;
    }
    r.op = Op::kLr;
    r.size = static_cast<uint8_t>(kSizeW + pick(2));
    r.addr = mem_addr(s, r.size, chance(0.7));
  } else if (roll < 770) {
    r.op = static_cast<Op>(static_cast<unsigned>(Op::kCboClean) + pick(3));
    r.size = kSizeD;
    r.addr = mem_addr(s, kSizeD, false) & ~63u;
  } else if (roll < 960) {
    if (partition_out_ || (last_fire_ && last_req_.space == Space::kSliceReg)) {
      return false;
    }
    r.space = Space::kScratch;
    unsigned kind = pick(100);
    r.op = kind < 45 ? Op::kLoad : kind < 90 ? Op::kStore : kind < 97 ? Op::kAmo : Op::kCboFlush;
    r.size = static_cast<uint8_t>(r.op == Op::kAmo ? kSizeW + pick(2) : pick(4));
    r.amo = static_cast<Amo>(pick(9));
    unsigned k = model_->partition(opt_.slice_id);
    unsigned way = (k > 0 && chance(0.85)) ? 8 - k + pick(k) : pick(8);
    unsigned byte = pick(4096) & ~((1u << r.size) - 1);
    uint32_t base = (s.own && chance(0.5)) ? kOwnScratchBase : (kScratchBase | (opt_.slice_id << 15));
    r.addr = base | (way << 12) | byte;
    r.wdata = rng_();
    r.wpoison = r.op == Op::kStore && r.size == kSizeD && chance(0.03);
  } else if (roll < 975) {
    r.space = Space::kSliceReg;
    r.op = Op::kLoad;
    r.size = static_cast<uint8_t>(kSizeW + pick(2));
    r.addr = kSliceRegBase | (opt_.slice_id << 12) | (chance(0.5) ? kRegStatus : kRegPartition);
  } else if (roll < 978) {
    // accesses the registers refuse
    r.space = Space::kSliceReg;
    static const uint32_t kOffsets[] = {kRegPartition, kRegFlush, kRegStatus, 0x018, 0x800};
    uint32_t offset = kOffsets[pick(5)];
    r.op = chance(0.5) ? Op::kLoad : Op::kStore;
    r.size = static_cast<uint8_t>(pick(4));
    if (offset == kRegFlush && r.op == Op::kStore) {
      r.op = Op::kLoad;
    }
    if (offset == kRegPartition && r.op == Op::kStore && r.size >= kSizeW) {
      r.op = Op::kAmo;
      r.amo = Amo::kOr;
    }
    if (offset == kRegStatus && r.op == Op::kLoad && r.size >= kSizeW) {
      r.op = Op::kStore;
    }
    r.addr = kSliceRegBase | (opt_.slice_id << 12) | offset;
    r.wdata = pick(8);
  } else if (roll < 990) {
    if (partition_out_ || scratch_out_ > 0 ||
        (last_fire_ && (last_req_.space == Space::kScratch || last_req_.space == Space::kSliceReg))) {
      return false;
    }
    r.space = Space::kSliceReg;
    r.op = Op::kStore;
    r.size = static_cast<uint8_t>(kSizeW + pick(2));
    r.addr = kSliceRegBase | (opt_.slice_id << 12) | kRegPartition;
    // two hot lines of one set need two cache ways
    r.wdata = pick(opt_.hot ? 7 : 8);
  } else {
    if (flush_out_ || (last_fire_ && last_req_.space == Space::kSliceReg)) {
      return false;
    }
    r.space = Space::kSliceReg;
    r.op = Op::kStore;
    r.size = static_cast<uint8_t>(kSizeW + pick(2));
    r.addr = kSliceRegBase | (opt_.slice_id << 12) | kRegFlush;
    r.wdata = rng_() & size_mask(r.size);
  }
  if (r.op == Op::kSc && s.lr != SourceState::Lr::kHeld) {
    return false;
  }
  if (!alloc_tag(s, is_ack(r), &r)) {
    return false;
  }
  *req = r;
  return true;
}

bool SliceBench::is_hot(uint32_t addr) const {
  uint32_t line = (addr & kOffsetMask) / 64;
  return std::find(hot_lines_.begin(), hot_lines_.end(), line) != hot_lines_.end();
}

// the requests that the throughput of a stream is measured on
bool SliceBench::is_stream(const Request &req) const {
  return opt_.hot && req.space == Space::kMem && is_hot(req.addr) &&
         (req.op == Op::kLoad || req.op == Op::kStore || req.op == Op::kLr || req.op == Op::kSc ||
          req.op == Op::kAmo);
}

bool SliceBench::generate_hot(unsigned index, Request *req) {
  SourceState &s = sources_[index];
  if (last_fire_ && last_source_ == index) {
    return false;
  }
  Request r;
  r.src = s.src;
  r.space = Space::kMem;
  switch (phase_) {
    case Phase::kChurn: {
      if (now_ >= burst_until_ && chance(0.005)) {
        burst_until_ = now_ + 30 + pick(70);
      }
      unsigned roll = pick(100);
      if (now_ < burst_until_) {
        roll = roll < 85 ? 60 : 30;
      }
      if (roll < 1) {
        r.op = Op::kCboFlush;
        r.size = kSizeD;
        r.addr = place(s, hot_lines_[pick(static_cast<unsigned>(hot_lines_.size()))] * 64);
      } else if (roll < 50) {
        if (!hot_request(s, &r)) {
          return false;
        }
      } else if (roll < 80) {
        crowd_request(s, &r);
      } else {
        return generate_random(index, req);
      }
      break;
    }
    case Phase::kClosing: {
      // one flush of every hot line, then nothing of them until the flushes are answered
      bool flushing = false;
      for (uint32_t line : hot_lines_) {
        bool sent = last_fire_ && last_req_.op == Op::kCboFlush && (last_req_.addr & kOffsetMask) / 64 == line;
        if (!closing_lines_.count(line) && !sent) {
          r.op = Op::kCboFlush;
          r.size = kSizeD;
          r.addr = place(s, line * 64);
          flushing = true;
          break;
        }
      }
      if (!flushing) {
        crowd_request(s, &r);
      }
      break;
    }
    case Phase::kLeadIn:
      if (chance(0.5)) {
        crowd_request(s, &r);
      } else if (!hot_request(s, &r)) {
        return false;
      }
      break;
    case Phase::kStream:
      if (!hot_request(s, &r)) {
        return false;
      }
      break;
  }
  if (!alloc_tag(s, is_ack(r), &r)) {
    return false;
  }
  *req = r;
  return true;
}

// mostly AMOs to one word of a hot line, with loads, stores and LR/SC pairs of the line
bool SliceBench::hot_request(SourceState &s, Request *r) {
  unsigned which = hot_lines_.size() > 1 && chance(0.3) ? 1 : 0;
  uint32_t line = hot_lines_[which];
  if (s.lr == SourceState::Lr::kHeld && now_ >= s.sc_after && is_hot(s.lr_addr) && chance(0.5)) {
    r->op = Op::kSc;
    r->size = static_cast<uint8_t>(s.lr_size);
    r->addr = s.lr_addr;
    r->wdata = rng_();
    return true;
  }
  unsigned roll = pick(100);
  bool lr_free = s.lr == SourceState::Lr::kIdle || s.lr == SourceState::Lr::kHeld;
  if (roll < 45 || (roll >= 88 && !lr_free)) {
    r->op = Op::kAmo;
    r->amo = chance(0.7) ? (chance(0.5) ? Amo::kAdd : Amo::kSwap) : static_cast<Amo>(pick(9));
    r->size = chance(0.8) ? kSizeD : kSizeW;
  } else if (roll < 70) {
    r->op = Op::kLoad;
    r->size = static_cast<uint8_t>(pick(4));
  } else if (roll < 88) {
    r->op = Op::kStore;
    r->size = static_cast<uint8_t>(pick(4));
  } else {
    r->op = Op::kLr;
    r->size = chance(0.8) ? kSizeD : kSizeW;
  }
  uint32_t byte = chance(0.7) ? hot_words_[which] + pick(8) : pick(64);
  byte &= ~((1u << r->size) - 1);
  r->addr = place(s, line * 64 + byte);
  r->wdata = chance(0.5) ? pick(16) : rng_();
  return true;
}

// the next line of the crowded sets, which has most likely been evicted since its last turn,
// or during a burst as often the next cold line
void SliceBench::crowd_request(SourceState &s, Request *r) {
  bool burst = now_ < burst_until_;
  uint32_t line = 0;
  if (burst && chance(0.5)) {
    line = cold_lines_[cold_next_ % cold_lines_.size()];
    cold_next_++;
  } else {
    line = crowd_lines_[crowd_next_ % crowd_lines_.size()];
    crowd_next_++;
  }
  // loads during a burst leave clean victims, which need no eviction before the next miss
  unsigned roll = burst ? pick(60) : pick(100);
  r->op = roll < 55 ? Op::kLoad : roll < 85 ? Op::kStore : Op::kAmo;
  r->size = static_cast<uint8_t>(r->op == Op::kAmo ? kSizeW + pick(2) : pick(4));
  r->amo = static_cast<Amo>(pick(9));
  r->addr = place(s, line * 64 + (pick(64) & ~((1u << r->size) - 1)));
  r->wdata = rng_();
}

void SliceBench::drive_request() {
  auto &t = *top_;
  t.i_req_valid = presented_;
  const Request &r = presented_req_;
  t.i_req_op = static_cast<uint8_t>(r.op);
  t.i_req_amo = static_cast<uint8_t>(r.amo);
  t.i_req_size = r.size;
  t.i_req_space = static_cast<uint8_t>(r.space);
  t.i_req_addr = r.addr;
  t.i_req_wdata = r.wdata;
  t.i_req_wpoison = r.wpoison;
  t.i_req_src_mesh = r.src.mesh;
  t.i_req_src_id = r.src.id;
  t.i_req_slot = r.slot;
  t.i_req_gen = r.gen;
  t.i_req_epoch = r.epoch;
}

// a request that passed its kill cycle
void SliceBench::accept(const Request &req_in) {
  Request req = req_in;
  req.cycle = now_;
  SourceState &s = sources_[last_source_];
  Pending p;
  p.req = req;
  p.accepted = now_;
  p.seq = seq_++;
  p.source = last_source_;
  unsigned k_before = model_->partition(opt_.slice_id);
  p.expect = model_->apply(opt_.slice_id, req);
  if (traced(req)) {
    std::printf("  [%llu] accept %s expect %s\n", static_cast<unsigned long long>(now_),
                to_string(req).c_str(), p.expect.describe().c_str());
  }
  report_.counts[std::string(req.space == Space::kMem ? "mem " : req.space == Space::kScratch ? "scratch " : "reg ") +
                 op_name(req.op)]++;

  if (req.space == Space::kSliceReg && req.op == Op::kStore && req.size >= kSizeW) {
    uint32_t offset = req.addr & 0xFFF;
    p.kind = offset == kRegPartition ? Kind::kPartition : offset == kRegFlush ? Kind::kFlush : Kind::kNormal;
    partition_out_ |= p.kind == Kind::kPartition;
    flush_out_ |= p.kind == Kind::kFlush;
  }
  if (req.space == Space::kScratch) {
    scratch_out_++;
  }
  if (req.space == Space::kMem && (req.op == Op::kCboClean || req.op == Op::kCboFlush)) {
    follow_pending_ = true;
    follow_src_ = req.src;
    follow_line_ = (req.addr & kOffsetMask) / 64;
  }
  if (req.op == Op::kLr) {
    s.lr = SourceState::Lr::kLrOut;
    s.lr_addr = req.addr;
    s.lr_size = req.size;
  } else if (req.op == Op::kSc) {
    s.lr = SourceState::Lr::kScOut;
  }

  // same source, same line: answers in acceptance order; cbo acks wait for the bank
  bool cbo = req.op == Op::kCboClean || req.op == Op::kCboFlush || req.op == Op::kCboInval;
  if (req.space == Space::kMem && !cbo) {
    p.ordered = true;
    p.order_key = (req.addr & kOffsetMask) / 64;
  } else if (req.space == Space::kScratch) {
    p.ordered = true;
    p.order_key = (uint64_t{1} << 32) | ((req.addr & 0x7FFF) / 64);
  }
  if (p.ordered) {
    order_[{req.src.key(), p.order_key}].push_back(p.seq);
  }
  // the handshake was one cycle ago
  if (req.space == Space::kMem) {
    uint32_t line = (req.addr & kOffsetMask) / 64;
    open_lines_[line]++;
    if (req.op == Op::kLoad || req.op == Op::kLr || req.op == Op::kAmo) {
      p.missed = presence_.classify(line, now_ - 1);
    }
    p.settled_hit = presence_.opened(line, req.op == Op::kCboClean, removes_line(req), now_ - 1);
  }
  // a PARTITION write walks only when it raises k
  p.walks = p.kind == Kind::kFlush ||
            (p.kind == Kind::kPartition && (req.wdata & 7) > k_before);
  if (p.walks) {
    presence_.walk_opened();
  }
  uint32_t key = key_of(req, is_ack(req));
  if (opt_.hot) {
    p.stream = is_stream(req);
    other_open_ += p.stream ? 0 : 1;
    if (p.missed == SlicePresence::kMiss) {
      missing_[(req.addr & kOffsetMask) / 64].insert(now_);
    }
    if (phase_ == Phase::kClosing && req.op == Op::kCboFlush && is_hot(req.addr)) {
      closing_lines_.insert((req.addr & kOffsetMask) / 64);
      closing_keys_.insert(key);
    }
    if (req.op == Op::kCboFlush && is_hot(req.addr)) {
      report_.counts["hot line flushes"]++;
    }
  }
  if (pending_.count(key)) {
    report_.fail(now_, "testbench reused a tag");
  }
  pending_[key] = p;
}

void SliceBench::check_response() {
  auto &t = *top_;
  Response rsp;
  rsp.dst.mesh = t.o_rsp_dst_mesh;
  rsp.dst.id = t.o_rsp_dst_id;
  rsp.ack = t.o_rsp_ack;
  rsp.slot = t.o_rsp_slot;
  rsp.gen = t.o_rsp_gen;
  rsp.epoch = t.o_rsp_epoch;
  rsp.data = t.o_rsp_data;
  rsp.poison = t.o_rsp_poison;
  rsp.err = t.o_rsp_err;

  uint32_t key = key_of(rsp.dst, rsp.ack, rsp.slot, rsp.gen, rsp.epoch);
  auto it = pending_.find(key);
  if (it == pending_.end()) {
    report_.fail(now_, std::string(quarantine_.count(key) ? "response to a killed or reset request: "
                                                          : "response without a request: ") +
                           to_string(rsp));
    return;
  }
  Pending &p = it->second;
  if (directed_) {
    answered_at_[key] = now_;
  }
  if (traced(p.req)) {
    std::printf("  [%llu] answer %s\n", static_cast<unsigned long long>(now_), to_string(rsp).c_str());
  }
  std::string why;
  if (!p.expect.matches(rsp, p.req, &why)) {
    report_.fail(now_, to_string(p.req) + " accepted @" + std::to_string(p.accepted) + " -> " +
                           to_string(rsp) + ": " + why);
  }
  bool missed = t.o_rsp_missed;
  bool load_like = p.req.space == Space::kMem &&
                   (p.req.op == Op::kLoad || p.req.op == Op::kLr || p.req.op == Op::kAmo);
  if (p.missed == SlicePresence::kOpen) {
    report_.counts["missed bit open"]++;
  } else {
    report_.counts[p.missed == SlicePresence::kMiss ? "missed bit set"
                   : load_like                      ? "missed bit clear on a hit"
                                                    : "missed bit clear, other"]++;
    if (missed != (p.missed == SlicePresence::kMiss)) {
      report_.fail(now_, to_string(p.req) + " accepted @" + std::to_string(p.accepted) + " -> " +
                             to_string(rsp) + ": missed bit " + std::to_string(missed) + ", expected " +
                             std::to_string(p.missed));
    }
  }
  if (!p.expect.checked) {
    report_.counts["unchecked responses"]++;
  }
  if (p.ordered) {
    auto &queue = order_[{p.req.src.key(), p.order_key}];
    if (queue.empty() || queue.front() != p.seq) {
      report_.fail(now_, "same-source same-line order broken by " + to_string(p.req));
      queue.erase(std::remove(queue.begin(), queue.end(), p.seq), queue.end());
    } else {
      queue.pop_front();
    }
  }

  model_->answered(opt_.slice_id, p.req);
  if (p.req.space == Space::kMem) {
    presence_.closed((p.req.addr & kOffsetMask) / 64, p.settled_hit, removes_line(p.req), p.accepted - 1, now_);
  }
  if (p.walks) {
    presence_.walk_closed(p.kind == Kind::kFlush, p.accepted - 1, now_);
  }
  if (p.req.space == Space::kMem) {
    auto open = open_lines_.find((p.req.addr & kOffsetMask) / 64);
    if (--open->second == 0) {
      open_lines_.erase(open);
    }
  }
  SourceState &s = sources_[p.source];
  if (p.req.op == Op::kLr) {
    // a thread traps on a poisoned lr result and never sends the sc
    s.lr = rsp.poison ? SourceState::Lr::kIdle : SourceState::Lr::kHeld;
    // some mesh pairs wait past the reservation lifetime
    s.sc_after = now_ + (s.src.mesh && chance(0.15) ? 1400 + pick(400) : pick(40));
  } else if (p.req.op == Op::kSc) {
    s.lr = SourceState::Lr::kIdle;
  }
  if (p.kind == Kind::kPartition) {
    model_->walker_done(opt_.slice_id, true);
    partition_out_ = false;
  } else if (p.kind == Kind::kFlush) {
    model_->walker_done(opt_.slice_id, false);
    flush_out_ = false;
  }
  if (p.req.space == Space::kScratch) {
    scratch_out_--;
  }
  if (p.req.op == Op::kSc) {
    report_.counts[rsp.data == 0 ? "sc succeeded" : "sc failed"]++;
  }
  if (p.req.space == Space::kScratch && (rsp.err || rsp.poison)) {
    report_.counts["stale scratchpad"]++;
  }
  if (rsp.poison) {
    report_.counts["poisoned answers"]++;
  }
  if (rsp.err) {
    report_.counts["error answers"]++;
  }
  if (opt_.hot) {
    other_open_ -= p.stream ? 0 : 1;
    forget_missing(p);
  }
  Request req = p.req;
  pending_.erase(it);
  free_tag(req, false);
}

void SliceBench::memory_port(bool mreq_fire) {
  auto &t = *top_;
  if (!mreq_fire) {
    return;
  }
  BankModel::Entry e;
  e.we = t.o_mreq_we;
  e.row = t.o_mreq_row;
  e.id = t.o_mreq_id;
  for (unsigned w = 0; w < 4; w++) {
    e.wdata[w].data = get_bits(t.o_mreq_wdata, 72 * w, 64);
    e.wdata[w].check = static_cast<uint8_t>(get_bits(t.o_mreq_wdata, 72 * w + 64, 8));
  }
  // the banks slow down during a burst of misses, so that the misses pile up
  unsigned delay = now_ < burst_until_ ? std::max(opt_.max_delay, 30u) : opt_.max_delay;
  e.ready_at = now_ + 1 + pick(delay);
  if (e.we && BankModel::bank_of(e.row) == slow_bank_) {
    e.ready_at = now_ + kSlowWrite;
  }
  if (!line_set_.count(e.row / 2)) {
    report_.fail(now_, "memory access to a line no request named, row " + std::to_string(e.row));
  }
  if (opt_.trace_line >= 0 && e.row / 2 == static_cast<uint64_t>(opt_.trace_line)) {
    std::printf("  [%llu] bank %s row 0x%x id %u", static_cast<unsigned long long>(now_),
                e.we ? "write" : "read", e.row, e.id);
    for (unsigned w = 0; e.we && w < 4; w++) {
      std::printf(" %016llx", static_cast<unsigned long long>(e.wdata[w].data));
    }
    std::printf("\n");
  }
  report_.counts[e.we ? "bank writes" : "bank reads"]++;
  if (!e.we && (e.row & 1) == 0) {
    presence_.read_issued(e.row / 2, now_);
  }
  bank_.push(e);
  if (bank_.size() > kMaxMemOutstanding) {
    report_.fail(now_, "more than 16 memory requests outstanding");
  }
}

void SliceBench::inject_error() {
  uint32_t line = lines_[pick(static_cast<unsigned>(lines_.size()))];
  uint32_t offset = line * 64 + pick(8) * 8;
  CodeWord &cw = bank_.word(offset);
  // a request already accepted may read the line before or after the error lands
  if (secded_syndrome(cw) != 0 || open_lines_.count(line)) {
    return;
  }
  unsigned kind = pick(3);
  if (opt_.trace_line >= 0 && line == static_cast<uint64_t>(opt_.trace_line)) {
    std::printf("  [%llu] inject %s at offset 0x%06x\n", static_cast<unsigned long long>(now_),
                kind == 0 ? "single error" : kind == 1 ? "double error" : "poison", offset);
  }
  if (kind == 0) {
    cw = flip_bit(cw, pick(72));
    injected_single_++;
    return;
  }
  CodeWord bad = cw;
  if (kind == 1) {
    unsigned a = pick(72);
    unsigned b = (a + 1 + pick(71)) % 72;
    bad = flip_bit(flip_bit(cw, a), b);
  } else {
    bad.check ^= kPoisonCheck;
  }
  cw = bad;
  injected_double_++;
  model_->inject_bank_poison(offset);
}

void SliceBench::cycle(bool generating) {
  auto &t = *top_;

  if (opt_.hot && generating && t.i_rst_n) {
    next_phase();
  }

  // present a request
  unsigned count = static_cast<unsigned>(sources_.size());
  if (!presented_ && generating && t.i_rst_n && chance(request_rate())) {
    unsigned first = pick(count);
    for (unsigned step = 0; step < count && !presented_; step++) {
      unsigned index = (first + step) % count;
      if (generate(index, &presented_req_)) {
        presented_ = true;
        presented_source_ = index;
      }
    }
  }
  drive_request();
  t.i_req_kill = kill_now_;

  // memory responses
  BankModel::Entry e;
  std::array<CodeWord, 4> rdata{};
  bool mrsp = t.i_rst_n && bank_.respond(now_, &e, &rdata);
  if (mrsp && !e.we) {
    presence_.beat_arrived(e.row / 2, (e.row & 1) != 0, now_);
  }
  t.i_mrsp_valid = mrsp;
  t.i_mrsp_ack = mrsp && e.we;
  t.i_mrsp_id = mrsp ? e.id : 0;
  for (unsigned w = 0; w < 4; w++) {
    set_bits(t.i_mrsp_rdata, 72 * w, 64, mrsp && !e.we ? rdata[w].data : rng_());
    set_bits(t.i_mrsp_rdata, 72 * w + 64, 8, mrsp && !e.we ? rdata[w].check : rng_());
  }
  t.i_mreq_ready = t.i_rst_n && now_ >= mreq_hold_until_ && chance(opt_.mreq_ready);
  t.i_rsp_ready = 0;
  t.i_clk = 0;
  t.eval();

  // the own quad always takes its response
  bool own = !t.o_rsp_dst_mesh && (t.o_rsp_dst_id >> 2) == opt_.slice_id;
  t.i_rsp_ready = own || chance(rsp_ready_rate());
  t.eval();

  bool req_fire = t.i_req_valid && t.o_req_ready;
  bool rsp_fire = t.i_rst_n && t.o_rsp_valid && t.i_rsp_ready;
  bool mreq_fire = t.i_rst_n && t.o_mreq_valid && t.i_mreq_ready;

  if (!t.i_rst_n) {
    if (req_fire) {
      report_.fail(now_, "request accepted during reset");
    }
    // outputs are idle once reset has been seen at one clock edge
    if (reset_cycles_ > 0 && (t.o_rsp_valid || t.o_mreq_valid)) {
      report_.fail(now_, "response or memory request valid during reset");
    }
    reset_cycles_++;
  } else {
    reset_cycles_ = 0;
    // the request accepted last cycle survives unless killed now
    if (last_fire_) {
      if (kill_now_) {
        report_.counts["killed"]++;
        free_tag(last_req_, true);
      } else {
        accept(last_req_);
      }
    }

    // held outputs
    if (rsp_stalled_) {
      Response now_rsp;
      now_rsp.dst.mesh = t.o_rsp_dst_mesh;
      now_rsp.dst.id = t.o_rsp_dst_id;
      now_rsp.slot = t.o_rsp_slot;
      now_rsp.gen = t.o_rsp_gen;
      now_rsp.epoch = t.o_rsp_epoch;
      now_rsp.data = t.o_rsp_data;
      if (!t.o_rsp_valid || !(now_rsp.dst == stalled_rsp_.dst) || now_rsp.slot != stalled_rsp_.slot ||
          now_rsp.gen != stalled_rsp_.gen || now_rsp.epoch != stalled_rsp_.epoch ||
          now_rsp.data != stalled_rsp_.data) {
        report_.fail(now_, "response changed while held off");
      }
    }
    rsp_stalled_ = t.o_rsp_valid && !t.i_rsp_ready;
    if (rsp_stalled_) {
      stalled_rsp_.dst.mesh = t.o_rsp_dst_mesh;
      stalled_rsp_.dst.id = t.o_rsp_dst_id;
      stalled_rsp_.slot = t.o_rsp_slot;
      stalled_rsp_.gen = t.o_rsp_gen;
      stalled_rsp_.epoch = t.o_rsp_epoch;
      stalled_rsp_.data = t.o_rsp_data;
    }
    if (mreq_stalled_ && (!t.o_mreq_valid || t.o_mreq_row != stalled_mreq_.row ||
                          t.o_mreq_we != stalled_mreq_.we || t.o_mreq_id != stalled_mreq_.id)) {
      report_.fail(now_, "memory request changed while held off");
    }
    mreq_stalled_ = t.o_mreq_valid && !t.i_mreq_ready;
    stalled_mreq_.row = t.o_mreq_row;
    stalled_mreq_.we = t.o_mreq_we;
    stalled_mreq_.id = t.o_mreq_id;

    if (rsp_fire) {
      check_response();
    }
    memory_port(mreq_fire);
    err_corrected_ += t.o_err_corrected;
    err_uncorrected_ += t.o_err_uncorrected;
    err_tag_ += t.o_err_tag;
    if (opt_.inject_rate > 0 && chance(opt_.inject_rate)) {
      inject_error();
    }
  }
  if (opt_.hot) {
    watch_stream(mrsp);
  }

  // clock edge
  t.i_clk = 1;
  t.eval();
  now_++;

  last_fire_ = req_fire && t.i_rst_n;
  kill_now_ = false;
  if (last_fire_) {
    last_req_ = presented_req_;
    last_source_ = presented_source_;
    presented_ = false;
    kill_now_ = chance(opt_.kill_rate);
  }
  for (auto it = quarantine_.begin(); it != quarantine_.end();) {
    it = it->second <= now_ ? quarantine_.erase(it) : std::next(it);
  }
  if ((now_ & 255) == 0) {
    check_timeouts();
  }
}

void SliceBench::check_timeouts() {
  for (auto it = pending_.begin(); it != pending_.end();) {
    const Pending &p = it->second;
    uint64_t limit = p.kind == Kind::kNormal ? kRequestTimeout : kWalkerTimeout;
    if (now_ - p.accepted > limit) {
      report_.fail(now_, "no response after " + std::to_string(now_ - p.accepted) + " cycles: " +
                             to_string(p.req));
      if (opt_.hot) {
        other_open_ -= p.stream ? 0 : 1;
        forget_missing(p);
      }
      it = pending_.erase(it);
    } else {
      ++it;
    }
  }
}

// reset in the middle of traffic; every open request is forgotten
void SliceBench::do_reset(unsigned cycles) {
  auto &t = *top_;
  t.i_rst_n = 0;
  for (auto &[key, p] : pending_) {
    quarantine_[key] = now_ + kQuarantine;
  }
  pending_.clear();
  order_.clear();
  open_lines_.clear();
  for (SourceState &s : sources_) {
    s.slot_busy.fill(false);
    s.ack_busy.clear();
    s.lr = SourceState::Lr::kIdle;
  }
  if (last_fire_ && !kill_now_) {
    quarantine_[key_of(last_req_, is_ack(last_req_))] = now_ + kQuarantine;
  }
  last_fire_ = false;
  kill_now_ = false;
  scratch_out_ = 0;
  partition_out_ = false;
  flush_out_ = false;
  other_open_ = 0;
  missing_.clear();
  end_stream(false);
  rsp_stalled_ = false;
  mreq_stalled_ = false;
  // keep a request on the port through reset, so that an acceptance would show
  if (presented_) {
    SourceState &s = sources_[presented_source_];
    if (is_ack(presented_req_)) {
      s.ack_busy.insert((presented_req_.slot << 4) | (presented_req_.gen << 2) | presented_req_.epoch);
    } else {
      s.slot_busy[presented_req_.slot] = true;
    }
  } else {
    for (unsigned index = 0; index < sources_.size() && !presented_; index++) {
      if (generate(index, &presented_req_)) {
        presented_ = true;
        presented_source_ = index;
      }
    }
  }
  for (unsigned n = 0; n < cycles; n++) {
    cycle(false);
  }
  bank_.power_up(rng_);
  bank_.sweep();
  presence_.reset();
  model_ = std::make_unique<MemModel>(Config::full(), model_options());
  preload();
  mreq_hold_until_ = now_ + 50;
  t.i_rst_n = 1;
  // the lines are absent again, so a stream starts at once
  if (opt_.hot) {
    start_stream();
  }
}

bool SliceBench::drain(uint64_t limit) {
  uint64_t start = now_;
  while (now_ - start < limit) {
    cycle(false);
    if (pending_.empty() && !presented_ && !last_fire_) {
      return true;
    }
  }
  return false;
}

// after a flush of the whole slice the banks must hold what the model allows
void SliceBench::final_check() {
  presented_req_ = Request{};
  SourceState &s = sources_[0];
  Request &r = presented_req_;
  r.src = s.src;
  r.op = Op::kStore;
  r.space = Space::kSliceReg;
  r.size = kSizeD;
  r.addr = kSliceRegBase | (opt_.slice_id << 12) | kRegFlush;
  if (!alloc_tag(s, true, &r)) {
    report_.fail(now_, "no tag for the final flush");
    return;
  }
  presented_ = true;
  presented_source_ = 0;
  double kill_rate = opt_.kill_rate;
  opt_.kill_rate = 0;
  if (!drain(kWalkerTimeout)) {
    report_.fail(now_, "final flush not acknowledged");
  }
  opt_.kill_rate = kill_rate;
  for (unsigned n = 0; n < 200 && !bank_.idle(); n++) {
    cycle(false);
  }
  for (unsigned n = 0; n < 100; n++) {
    cycle(false);
  }
  if (!bank_.idle()) {
    report_.fail(now_, "bank queues never emptied");
  }
  unsigned bad = 0;
  for (uint32_t line : line_set_) {
    for (unsigned w = 0; w < 8; w++) {
      uint32_t offset = line * 64 + w * 8;
      EccResult r2 = secded_decode(bank_.word(offset));
      Value v;
      if (r2.status == EccStatus::kPoison || r2.status == EccStatus::kUncorrectable) {
        v.poison = true;
      } else {
        v.data = r2.data;
      }
      ValueSet allowed = model_->bank_word(offset);
      if (!allowed.contains(v)) {
        bad++;
        char text[160];
        std::snprintf(text, sizeof text, "memory offset 0x%06x holds %s0x%016llx after the final flush, expected %s0x%016llx",
                      offset, v.poison ? "poison " : "", static_cast<unsigned long long>(v.data),
                      allowed.values().empty() || !allowed.values()[0].poison ? "" : "poison ",
                      allowed.values().empty() ? 0ull : static_cast<unsigned long long>(allowed.values()[0].data));
        if (bad <= 5) {
          report_.fail(now_, text);
        }
      }
    }
  }
  if (bad > 5) {
    report_.fail(now_, std::to_string(bad) + " memory words differ after the final flush");
  }
}

void SliceBench::start() {
  auto &t = *top_;
  build_sources();
  build_working_set();
  bank_.power_up(rng_);
  t.i_slice_id = opt_.slice_id;
  t.i_rst_n = 0;
  for (unsigned n = 0; n < 8; n++) {
    cycle(false);
  }
  bank_.sweep();
  presence_.reset();
  preload();
  mreq_hold_until_ = now_ + 50;
  t.i_rst_n = 1;
}

bool SliceBench::run() {
  auto &t = *top_;
  start();
  if (opt_.hot) {
    std::printf("  slice %u, %s, request rate %.2f, response ready %.1f, memory ready %.1f, bank delay up to %u, kill rate %.2f\n",
                opt_.slice_id, hot_names().c_str(), opt_.request_rate, opt_.rsp_ready, opt_.mreq_ready,
                opt_.max_delay, opt_.kill_rate);
    start_stream();
  }

  uint64_t reset_at = opt_.mid_reset ? opt_.cycles / 2 + pick(200) : ~uint64_t{0};
  for (uint64_t n = 0; n < opt_.cycles; n++) {
    if (n == reset_at) {
      do_reset(3 + pick(6));
      report_.counts["mid-traffic resets"]++;
    }
    cycle(true);
  }
  end_stream(false);
  if (!drain(kWalkerTimeout)) {
    report_.fail(now_, std::to_string(pending_.size()) + " requests never answered");
    for (const auto &[key, p] : pending_) {
      report_.fail(now_, "open: " + to_string(p.req) + " accepted @" + std::to_string(p.accepted));
    }
  }
  final_check();

  if (injected_single_ + injected_double_ == 0 && (err_corrected_ || err_uncorrected_)) {
    report_.fail(now_, "error counters pulsed without any injected error");
  }
  if (injected_double_ == 0 && err_uncorrected_ > 0) {
    report_.fail(now_, "uncorrectable errors reported without any injected");
  }
  if (err_tag_ > 0) {
    report_.fail(now_, "tag parity errors reported without any injected");
  }
  if (Verilated::gotError()) {
    report_.fail(now_, "an assertion of the slice or the wrapper failed");
  }
  uint64_t answered = 0;
  for (const auto &[name, count] : report_.counts) {
    if (name.rfind("mem ", 0) == 0 || name.rfind("scratch ", 0) == 0 || name.rfind("reg ", 0) == 0) {
      answered += count;
    }
  }
  // events every seed must reach
  std::vector<const char *> events{"sc succeeded", "sc failed", "stale scratchpad", "poisoned answers",
                                   "killed", "bank writes", "reg store", "mem cbo.inval",
                                   "scratch amo", "error answers", "missed bit set", "missed bit clear on a hit"};
  if (opt_.hot) {
    events = {"sc succeeded", "sc failed", "killed", "bank writes", "missed bit set", "missed bit clear on a hit",
              "hot line flushes", "hot streams measured", "cycles with every MSHR taken"};
  }
  for (const char *event : events) {
    if (report_.counts[event] == 0) {
      report_.fail(now_, std::string("never reached: ") + event);
    }
  }
  if (answered < opt_.cycles / 20) {
    report_.fail(now_, "too little traffic accepted: " + std::to_string(answered));
  }
  std::printf("  seed %llu slice %u: %llu cycles, %llu requests, %llu bank reads, %llu bank writes, %llu killed\n",
              static_cast<unsigned long long>(opt_.seed), opt_.slice_id,
              static_cast<unsigned long long>(now_), static_cast<unsigned long long>(answered),
              static_cast<unsigned long long>(report_.counts["bank reads"]),
              static_cast<unsigned long long>(report_.counts["bank writes"]),
              static_cast<unsigned long long>(report_.counts["killed"]));
  std::printf("  missed bit of loads, LR and AMOs checked set %llu, clear %llu, left open %llu\n",
              static_cast<unsigned long long>(report_.counts["missed bit set"]),
              static_cast<unsigned long long>(report_.counts["missed bit clear on a hit"]),
              static_cast<unsigned long long>(report_.counts["missed bit open"]));
  std::printf("  injected %llu single, %llu double or poison; pulses corrected %llu, uncorrected %llu; %llu poisoned answers, %llu unchecked\n",
              static_cast<unsigned long long>(injected_single_),
              static_cast<unsigned long long>(injected_double_),
              static_cast<unsigned long long>(err_corrected_),
              static_cast<unsigned long long>(err_uncorrected_),
              static_cast<unsigned long long>(report_.counts["poisoned answers"]),
              static_cast<unsigned long long>(report_.counts["unchecked responses"]));
  if (opt_.hot) {
    std::printf("  hot streams %llu, %llu measured for %llu cycles: %llu of %llu offered requests refused, at most %zu in %llu cycles\n",
                static_cast<unsigned long long>(report_.counts["hot streams"]),
                static_cast<unsigned long long>(report_.counts["hot streams measured"]),
                static_cast<unsigned long long>(report_.counts["hot cycles measured"]),
                static_cast<unsigned long long>(report_.counts["hot requests refused"]),
                static_cast<unsigned long long>(report_.counts["hot requests offered"]), hot_worst_,
                static_cast<unsigned long long>(kStreamWindow));
    std::printf("  %llu cycles with every MSHR taken, %llu hot line flushes\n",
                static_cast<unsigned long long>(report_.counts["cycles with every MSHR taken"]),
                static_cast<unsigned long long>(report_.counts["hot line flushes"]));
  }
  if (opt_.verbose) {
    for (const auto &[name, count] : report_.counts) {
      std::printf("    %-22s %llu\n", name.c_str(), static_cast<unsigned long long>(count));
    }
  }
  t.final();
  return report_.failures == 0;
}

double SliceBench::request_rate() const {
  bool streaming = opt_.hot && (phase_ == Phase::kLeadIn || phase_ == Phase::kStream || now_ < burst_until_);
  return streaming ? 1.0 : opt_.request_rate;
}

// Answers are held off only between streams and bursts. An answer held in the response queue
// stays there while a stream fills every cycle, and its room rule would then refuse requests.
double SliceBench::rsp_ready_rate() const {
  bool streaming = opt_.hot && (phase_ == Phase::kLeadIn || phase_ == Phase::kStream || now_ < burst_until_);
  return streaming ? 1.0 : opt_.rsp_ready;
}

// stream, churn with misses and flushes, flush of the hot lines, and the next stream
void SliceBench::next_phase() {
  switch (phase_) {
    case Phase::kLeadIn:
      if (now_ >= phase_end_) {
        phase_ = Phase::kStream;
        phase_end_ = now_ + 2000 + pick(2500);
      }
      break;
    case Phase::kStream:
      if (now_ >= phase_end_) {
        end_stream(true);
        phase_ = Phase::kChurn;
        phase_end_ = now_ + 400 + pick(1200);
      }
      break;
    case Phase::kChurn:
      if (now_ >= phase_end_) {
        phase_ = Phase::kClosing;
        closing_lines_.clear();
        closing_keys_.clear();
      }
      break;
    case Phase::kClosing: {
      bool open = std::any_of(closing_keys_.begin(), closing_keys_.end(),
                              [&](uint32_t key) { return pending_.count(key) != 0; });
      if (closing_lines_.size() == hot_lines_.size() && !open) {
        start_stream();
      }
      break;
    }
  }
}

// Every stream starts while its lines are absent, after reset or after their flushes were
// answered. A lead-in of up to 200 cycles is also a burst of misses.
void SliceBench::start_stream() {
  phase_ = Phase::kLeadIn;
  phase_end_ = now_ + (chance(0.3) ? 0 : pick(200));
  burst_until_ = phase_end_;
  stream_open_ = true;
  stream_start_ = now_;
  quiet_from_ = now_;
  stream_measured_ = 0;
  stream_offered_ = 0;
  stream_refused_ = 0;
  stream_worst_ = 0;
  stream_failed_ = false;
  refusals_.clear();
  report_.counts["hot streams"]++;
}

void SliceBench::end_stream(bool complete) {
  if (!stream_open_) {
    return;
  }
  stream_open_ = false;
  std::printf("  hot stream @%llu to %s: %llu cycles, %llu measured, %llu of %llu offered refused, at most %zu in %llu\n",
              static_cast<unsigned long long>(stream_start_), hot_names().c_str(),
              static_cast<unsigned long long>(now_ - stream_start_),
              static_cast<unsigned long long>(stream_measured_), static_cast<unsigned long long>(stream_refused_),
              static_cast<unsigned long long>(stream_offered_), stream_worst_,
              static_cast<unsigned long long>(kStreamWindow));
  if (complete && stream_measured_ < kStreamMeasured) {
    report_.fail(now_, "hot stream @" + std::to_string(stream_start_) + " settled for only " +
                           std::to_string(stream_measured_) + " cycles, so its throughput was not checked");
  }
  report_.counts["hot streams measured"] += stream_measured_ >= kStreamMeasured ? 1 : 0;
  report_.counts["hot cycles measured"] += stream_measured_;
  report_.counts["hot requests offered"] += stream_offered_;
  report_.counts["hot requests refused"] += stream_refused_;
  hot_worst_ = std::max(hot_worst_, stream_worst_);
}

void SliceBench::watch_stream(bool mrsp) {
  auto &t = *top_;
  // an idle answer port shows an empty response queue
  bool held = t.o_rsp_valid && !t.i_rsp_ready;
  if (held || !t.i_rst_n) {
    rsp_clear_ = false;
  } else if (!t.o_rsp_valid) {
    rsp_clear_ = true;
  }

  // With no answer queued, every line with an open missing request past S2 holds an MSHR or
  // waits in the replay queue, so more such lines than MSHRs show that the MSHRs ran out.
  unsigned lines = 0;
  for (const auto &[line, accepted] : missing_) {
    lines += *accepted.begin() + 2 <= now_ ? 1 : 0;
  }
  if (rsp_clear_ && lines > 8) {
    report_.counts["cycles with every MSHR taken"]++;
  }
  bool quiet = stream_open_ && phase_ == Phase::kStream && t.i_rst_n && rsp_clear_ && other_open_ == 0 &&
               !t.o_mreq_valid && !mrsp && bank_.idle() && (!presented_ || is_stream(presented_req_));
  if (!quiet) {
    quiet_from_ = now_ + 1;
    refusals_.clear();
    return;
  }
  if (now_ < quiet_from_ + kStreamSettle) {
    return;
  }

  stream_measured_++;
  if (t.i_req_valid) {
    stream_offered_++;
    if (!t.o_req_ready) {
      stream_refused_++;
      refusals_.push_back(now_);
    }
  }
  while (!refusals_.empty() && refusals_.front() + kStreamWindow <= now_) {
    refusals_.pop_front();
  }
  stream_worst_ = std::max(stream_worst_, refusals_.size());
  if (refusals_.size() > kStreamRefusals && !stream_failed_) {
    stream_failed_ = true;
    report_.fail(now_, "hot stream @" + std::to_string(stream_start_) + " to " + hot_names() + ": " +
                           std::to_string(refusals_.size()) + " of the last " + std::to_string(kStreamWindow) +
                           " cycles refused an offered request, " + std::to_string(now_ - quiet_from_) +
                           " cycles after the last memory traffic, other request or held answer; at most " +
                           std::to_string(kStreamRefusals) + " may be refused while only hits to the hot lines are offered");
  }
}

void SliceBench::forget_missing(const Pending &p) {
  if (p.missed != SlicePresence::kMiss) {
    return;
  }
  auto it = missing_.find((p.req.addr & kOffsetMask) / 64);
  it->second.erase(it->second.find(p.accepted));
  if (it->second.empty()) {
    missing_.erase(it);
  }
}

std::string SliceBench::hot_names() const {
  std::string names;
  for (uint32_t line : hot_lines_) {
    char text[32];
    std::snprintf(text, sizeof text, "%sline 0x%x", names.empty() ? "" : " and ", line);
    names += text;
  }
  return names;
}

// one request of the own quad's first thread to a whole line; returns its tag key
uint32_t SliceBench::issue(Op op, uint32_t line) {
  SourceState &s = sources_[0];
  Request &r = presented_req_;
  r = Request{};
  r.src = s.src;
  r.op = op;
  r.space = Space::kMem;
  r.size = kSizeD;
  r.addr = kLocalBase | (line * 64);
  r.wdata = rng_();
  if (!alloc_tag(s, is_ack(r), &r)) {
    report_.fail(now_, "no tag for a directed request");
  }
  uint32_t key = key_of(r, is_ack(r));
  presented_ = true;
  presented_source_ = 0;
  for (unsigned n = 0; n < 1000 && !pending_.count(key); n++) {
    cycle(false);
  }
  if (!pending_.count(key)) {
    report_.fail(now_, "directed " + to_string(r) + " never accepted");
  }
  return key;
}

// cycles until the request with this key is answered, or limit
uint64_t SliceBench::wait_answer(uint32_t key, uint64_t limit) {
  uint64_t start = now_;
  while (pending_.count(key) && now_ - start < limit) {
    cycle(false);
  }
  return now_ - start;
}

// A cbo answer waits for the write-backs of its own line and for victim entries still
// reserved, never for a captured write-back of another line. The writes to line A's bank are
// slowed down, and the answers for lines C and B must not wait for them.
bool SliceBench::run_cbo_order() {
  directed_ = true;
  opt_.kill_rate = 0;
  opt_.rsp_ready = 1.0;
  opt_.mreq_ready = 1.0;
  opt_.max_delay = 4;
  opt_.inject_rate = 0;
  opt_.mid_reset = false;
  start();

  // three lines in three different banks
  std::vector<uint32_t> picked;
  for (uint32_t line : lines_) {
    bool distinct = std::none_of(picked.begin(), picked.end(), [&](uint32_t other) {
      return BankModel::bank_of(2 * other) == BankModel::bank_of(2 * line);
    });
    if (distinct && picked.size() < 3) {
      picked.push_back(line);
    }
  }
  uint32_t line_a = picked[0];
  uint32_t line_c = picked[1];
  uint32_t line_b = picked[2];
  for (unsigned n = 0; n < 60; n++) {
    cycle(false);
  }

  // make A and C dirty
  for (uint32_t line : {line_a, line_c}) {
    if (wait_answer(issue(Op::kStore, line), 2000) >= 2000) {
      report_.fail(now_, "directed store never answered");
    }
  }
  for (unsigned n = 0; n < 20; n++) {
    cycle(false);
  }

  slow_bank_ = BankModel::bank_of(2 * line_a);
  uint32_t flush_a = issue(Op::kCboFlush, line_a);
  for (unsigned n = 0; n < 20; n++) {
    cycle(false);
  }
  uint64_t issued = now_;
  uint32_t flush_c = issue(Op::kCboFlush, line_c);
  uint32_t clean_b = issue(Op::kCboClean, line_b);
  wait_answer(flush_c, kSlowWrite);
  wait_answer(clean_b, kSlowWrite);
  bool a_open = pending_.count(flush_a) != 0;
  wait_answer(flush_a, 2 * kSlowWrite);
  slow_bank_ = 8;
  auto waited = [&](uint32_t key) {
    return answered_at_.count(key) ? answered_at_[key] - issued : ~uint64_t{0};
  };
  uint64_t wait_c = waited(flush_c);
  uint64_t wait_b = waited(clean_b);
  uint64_t wait_a = waited(flush_a);

  std::printf("  cbo answers %llu (own write-back), %llu (no write-back) and %llu cycles (slow write-back) after the second flush\n",
              static_cast<unsigned long long>(wait_c), static_cast<unsigned long long>(wait_b),
              static_cast<unsigned long long>(wait_a));
  if (!a_open) {
    report_.fail(now_, "cbo.flush answered before its slowed write-back");
  }
  if (wait_c > kSlowWrite / 4) {
    report_.fail(now_, "cbo.flush waited for the write-back of another line");
  }
  if (wait_b > kSlowWrite / 4) {
    report_.fail(now_, "cbo.clean of an absent line waited for a write-back of another line");
  }
  if (!drain(kWalkerTimeout)) {
    report_.fail(now_, "directed requests never answered");
  }
  if (Verilated::gotError()) {
    report_.fail(now_, "an assertion of the slice or the wrapper failed");
  }
  top_->final();
  return report_.failures == 0;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::fatalOnError(false);
  Options base;
  std::vector<uint64_t> seeds;
  std::string coverage_file = "coverage.dat";
  bool cbo_order = false;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) {
      seeds.push_back(std::strtoull(arg.c_str() + 6, nullptr, 0));
    } else if (arg.rfind("+cycles=", 0) == 0) {
      base.cycles = std::strtoull(arg.c_str() + 8, nullptr, 0);
    } else if (arg.rfind("+mesh_resv_lifetime=", 0) == 0) {
      base.mesh_resv_lifetime = std::strtoull(arg.c_str() + 20, nullptr, 0);
    } else if (arg.rfind("+trace_line=", 0) == 0) {
      base.trace_line = static_cast<int64_t>(std::strtoull(arg.c_str() + 12, nullptr, 0));
    } else if (arg.rfind("+coverage_file=", 0) == 0) {
      coverage_file = arg.substr(15);
    } else if (arg == "+trace_regs") {
      base.trace_regs = true;
    } else if (arg == "+verbose") {
      base.verbose = true;
    } else if (arg == "+cbo_order") {
      cbo_order = true;
    } else if (arg == "+hot") {
      base.hot = true;
    }
  }
  if (seeds.empty()) {
    seeds = {1, 2, 3, 4};
  }
  if (cbo_order) {
    Options opt = base;
    opt.seed = seeds[0];
    SliceBench bench(opt);
    bool ok = bench.run_cbo_order();
#if VM_COVERAGE
    Verilated::threadContextp()->coveragep()->write(coverage_file.c_str());
#endif
    std::printf("slice cbo order: %s\n", ok ? "PASS" : "FAIL");
    return ok ? 0 : 1;
  }
  unsigned failed = 0;
  for (uint64_t seed : seeds) {
    Options opt = base;
    opt.seed = seed;
    // each seed stresses a different corner
    std::mt19937_64 knobs(seed * 7919);
    opt.slice_id = static_cast<unsigned>(knobs() % 8);
    opt.request_rate = (knobs() % 2) ? 0.95 : 0.5;
    opt.rsp_ready = std::array<double, 3>{0.3, 0.7, 1.0}[knobs() % 3];
    opt.mreq_ready = (knobs() % 2) ? 0.9 : 0.4;
    opt.max_delay = (knobs() % 2) ? 30 : 4;
    opt.kill_rate = (knobs() % 2) ? 0.1 : 0.02;
    opt.inject_rate = (seed % 3 == 0) ? 0 : 0.002;
    std::printf("slice %sseed %llu\n", opt.hot ? "hot-line " : "", static_cast<unsigned long long>(seed));
    Verilated::gotError(false);
    SliceBench bench(opt);
    bool ok = bench.run();
    std::printf("slice %sseed %llu: %s\n", opt.hot ? "hot-line " : "", static_cast<unsigned long long>(seed),
                ok ? "PASS" : "FAIL");
    failed += ok ? 0 : 1;
  }
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write(coverage_file.c_str());
#endif
  std::printf("slice %s test: %zu seeds, %u failed: %s\n", base.hot ? "hot-line" : "random", seeds.size(),
              failed, failed == 0 ? "PASS" : "FAIL");
  return failed == 0 ? 0 : 1;
}
