#include <cfenv>
#include <cinttypes>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// the same bench drives one thread, or one thread of a quad with the quad's own FPU
#ifdef TB_QUAD
#include "Valp_thread_tb_quad.h"
using Top = Valp_thread_tb_quad;
#else
#include "Valp_thread_tb_single.h"
using Top = Valp_thread_tb_single;
#endif

namespace {

constexpr uint32_t kMemSize = 2u << 20;
constexpr uint64_t kLocalBase = 0x80000000ull;
constexpr uint32_t kPoisonBase = 0x1FF000;  // 2 KB below the end of local memory read poisoned
constexpr uint32_t kMemSizeSeen = 0x1FF800;  // the last 2 KB of offsets are beyond MEM_SIZE
constexpr uint32_t kMailbox = 0x100;
constexpr uint32_t kMsipSet = 0x020;
constexpr uint32_t kMsipClear = 0x024;
constexpr uint32_t kMsip = 0x028;
constexpr unsigned kClusterId = 2;
constexpr unsigned kThreadId = 5;
constexpr unsigned kRemoteServed = 5;  // remote cluster that answers
constexpr unsigned kRemoteSilent = 6;  // remote cluster that never answers
// remote cluster that answers after about 100 cycles, long enough to fill the store counter
constexpr unsigned kRemoteSlow = 4;
constexpr unsigned kSlowLatency = 100;
// remote cluster that answers stores after the store timeout, and loads close to the
// tick that times their slot out
constexpr unsigned kRemoteLate = 7;
constexpr unsigned kLateStoreLatency = 250;
// remote cluster whose load answers are held back until their slot has been reused past a
// generation wrap, long after the timeout and the quarantine
constexpr unsigned kRemoteStale = 3;
constexpr unsigned kStaleReuses = 8;
constexpr uint64_t kStaleData = 0xBAD0BAD0BAD0BAD0ull;
// remote cluster whose store acknowledgments are held until the program releases them with a
// load from one of the release offsets of the control space
constexpr unsigned kRemoteHeld = 8;
constexpr uint32_t kReleaseOne = 0x0F0;  // the oldest, kReleaseDelay cycles later
constexpr uint32_t kReleaseAtExpiry = 0x0F4;  // the oldest, in the next cycle of a store expiry
constexpr uint32_t kReleaseAll = 0x0F8;  // all of them, from kReleaseDelay cycles later on
constexpr unsigned kReleaseDelay = 40;
// a FLUSH write to a slice register window is acknowledged after more than three ticks
constexpr uint32_t kFlushOffset = 0x008;
constexpr unsigned kFlushLatency = 320;
constexpr unsigned kTargetMesh = 9;
constexpr unsigned kGenStoreLocal = 0;
constexpr unsigned kGenStoreRemote = 1;
constexpr unsigned kStoreCountMax = 63;
constexpr unsigned kTickPeriod = 64;
constexpr unsigned kDisabledSlice = 7;
constexpr uint32_t kRestartCode = 0x5707;  // mailbox value that asks for a stop and a restart
constexpr uint32_t kPreset = 0x5A;

enum Mop { MOP_LOAD, MOP_STORE, MOP_LR, MOP_SC, MOP_AMO, MOP_CBO_CLEAN, MOP_CBO_FLUSH, MOP_CBO_INVAL };
enum Space { SPACE_MEM, SPACE_SCRATCH, SPACE_SLICE_REG, SPACE_CTRL, SPACE_REMOTE };

// packed-struct fields, least significant first, as laid out by alp_pkg
struct Field {
  unsigned lsb;
  unsigned width;
};

uint64_t get_bits(const uint32_t* words, Field f) {
  uint64_t v = 0;
  for (unsigned i = 0; i < f.width; i++) {
    unsigned b = f.lsb + i;
    v |= uint64_t((words[b / 32] >> (b % 32)) & 1u) << i;
  }
  return v;
}

void set_bits(uint32_t* words, Field f, uint64_t v) {
  for (unsigned i = 0; i < f.width; i++) {
    unsigned b = f.lsb + i;
    words[b / 32] = (words[b / 32] & ~(1u << (b % 32))) | (uint32_t((v >> i) & 1u) << (b % 32));
  }
}

// creq_t: op amo size space addr wdata wpoison src{mesh,cluster,id} slot gen epoch (MSB first)
struct CreqLayout {
  Field epoch{0, 2}, gen{2, 2}, slot{4, 2}, src_id{6, 5}, src_cluster{11, 4}, src_mesh{15, 1},
      wpoison{16, 1}, wdata{17, 64}, addr{81, 32}, space{113, 3}, size{116, 2}, amo{118, 4}, op{122, 4};
} creq;
// crsp_t: dst{mesh,cluster,id} ack slot gen epoch data poison err missed
struct CrspLayout {
  Field missed{0, 1}, err{1, 1}, poison{2, 1}, data{3, 64}, epoch{67, 2}, gen{69, 2}, slot{71, 2},
      ack{73, 1}, dst_id{74, 5}, dst_cluster{79, 4}, dst_mesh{83, 1};
} crsp;
// trc_evt_t: retire taken mret trap cause_irq cause_code epc target start stop
struct TraceLayout {
  Field stop{0, 1}, start{1, 1}, target{2, 30}, epc{32, 30}, cause_code{62, 6}, cause_irq{68, 1},
      trap{69, 1}, mret{70, 1}, taken{71, 1}, retire{72, 1};
} trc;
// freq_t: op dbl rm ifmt a b c rd rd_fp
struct FreqLayout {
  Field rd_fp{0, 1}, rd{1, 5}, c{6, 64}, b{70, 64}, a{134, 64}, ifmt{198, 2}, rm{200, 3},
      dbl{203, 1}, op{204, 5};
} freq;
// frsp_t: data flags rd rd_fp
struct FrspLayout {
  Field rd_fp{0, 1}, rd{1, 5}, flags{6, 5}, data{11, 64};
} frsp;

struct Request {
  unsigned op, amo, size, space;
  uint32_t addr;
  uint64_t wdata;
  bool wpoison;
  unsigned slot, gen, epoch;
  unsigned tgt;
  uint64_t cycle;
  unsigned stamp;  // store expiries seen before the store was counted
};

struct Response {
  uint64_t due;
  uint64_t sent;
  uint64_t id;
  bool bound;  // a FENCE must wait for it
  bool late_load;
  bool stale;  // held back past the quarantine of its slot
  bool ack;
  bool remote_store;  // counted by store epoch, and may expire
  unsigned slot, gen, epoch;
  unsigned stamp;
  uint64_t data;
  bool poison, err;
};

struct FpuResult {
  uint64_t due;
  uint64_t data;
  unsigned flags, rd;
  bool rd_fp;
};

std::mt19937_64 rng;
unsigned rand_below(unsigned n) { return unsigned(rng() % n); }
bool chance(unsigned percent) { return rand_below(100) < percent; }
// the trace hold and the missed bits draw from their own generator, so that the other
// stimulus of a seed is the same with and without them
std::mt19937_64 side_rng;
bool side_chance(unsigned percent) { return side_rng() % 100 < percent; }

// ------------------------------------------------------------------------------------------
// FPU reference: host arithmetic with RISC-V NaN, saturation and flag rules

constexpr uint32_t kNanS = 0x7FC00000u;
constexpr uint64_t kNanD = 0x7FF8000000000000ull;
enum { FL_NX = 1, FL_UF = 2, FL_OF = 4, FL_DZ = 8, FL_NV = 16 };

float as_f(uint64_t v) {
  uint32_t w = (uint32_t(v >> 32) == 0xFFFFFFFFu) ? uint32_t(v) : kNanS;
  float f;
  memcpy(&f, &w, 4);
  return f;
}
double as_d(uint64_t v) {
  double d;
  memcpy(&d, &v, 8);
  return d;
}
uint64_t box_f(float f) {
  uint32_t w;
  memcpy(&w, &f, 4);
  if (std::isnan(f)) w = kNanS;
  return 0xFFFFFFFF00000000ull | w;
}
uint64_t bits_d(double d) {
  uint64_t v;
  memcpy(&v, &d, 8);
  if (std::isnan(d)) v = kNanD;
  return v;
}
bool is_snan_f(uint64_t v) {
  uint32_t w = (uint32_t(v >> 32) == 0xFFFFFFFFu) ? uint32_t(v) : kNanS;
  return ((w >> 23) & 0xFF) == 0xFF && (w & 0x7FFFFF) && !(w & 0x400000);
}
bool is_snan_d(uint64_t v) {
  return ((v >> 52) & 0x7FF) == 0x7FF && (v & 0xFFFFFFFFFFFFFull) && !(v & (1ull << 51));
}

unsigned host_flags() {
  unsigned f = 0;
  if (fetestexcept(FE_INEXACT)) f |= FL_NX;
  if (fetestexcept(FE_UNDERFLOW)) f |= FL_UF;
  if (fetestexcept(FE_OVERFLOW)) f |= FL_OF;
  if (fetestexcept(FE_DIVBYZERO)) f |= FL_DZ;
  if (fetestexcept(FE_INVALID)) f |= FL_NV;
  return f;
}

void set_round(unsigned rm) {
  static const int modes[] = {FE_TONEAREST, FE_TOWARDZERO, FE_DOWNWARD, FE_UPWARD};
  fesetround(rm < 4 ? modes[rm] : FE_TONEAREST);
}

// round to an integer in the given RISC-V mode; RMM is done by hand
long double round_int(long double x, unsigned rm) {
  if (rm == 4) return roundl(x);
  set_round(rm);
  return nearbyintl(x);
}

uint64_t convert_to_int(long double x, bool nan, unsigned ifmt, unsigned rm, unsigned* flags) {
  const long double lo[] = {-2147483648.0L, 0.0L, -9223372036854775808.0L, 0.0L};
  const long double hi[] = {2147483647.0L, 4294967295.0L, 9223372036854775807.0L,
                            18446744073709551615.0L};
  const uint64_t max[] = {0x7FFFFFFFull, 0xFFFFFFFFull, 0x7FFFFFFFFFFFFFFFull, ~0ull};
  const uint64_t min[] = {0x80000000ull, 0, 0x8000000000000000ull, 0};
  uint64_t r;
  if (nan) {
    *flags = FL_NV;
    r = max[ifmt];
  } else {
    long double y = round_int(x, rm);
    if (y < lo[ifmt]) {
      *flags = FL_NV;
      r = min[ifmt];
    } else if (y > hi[ifmt]) {
      *flags = FL_NV;
      r = max[ifmt];
    } else {
      *flags = (y != x) ? FL_NX : 0;
      if (ifmt & 1) {
        r = uint64_t(y);
      } else {
        r = uint64_t(int64_t(y));
      }
    }
  }
  if (ifmt < 2) r = uint64_t(int64_t(int32_t(uint32_t(r))));
  return r;
}

FpuResult fpu_execute(const uint32_t* w) {
  unsigned op = get_bits(w, freq.op), rm = get_bits(w, freq.rm), ifmt = get_bits(w, freq.ifmt);
  bool dbl = get_bits(w, freq.dbl);
  uint64_t a = get_bits(w, freq.a), b = get_bits(w, freq.b), c = get_bits(w, freq.c);
  FpuResult r{};
  r.rd = get_bits(w, freq.rd);
  r.rd_fp = get_bits(w, freq.rd_fp);
  unsigned flags = 0;
  feclearexcept(FE_ALL_EXCEPT);
  set_round(rm == 4 ? 0 : rm);
  enum { ADD, SUB, MUL, MADD, MSUB, NMSUB, NMADD, MIN, MAX, EQ, LT, LE, F2F, F2I, I2F, DIV, SQRT,
         IDIV, IDIVU, IREM, IREMU };
  switch (op) {
    case ADD: case SUB: case MUL: case DIV: case SQRT: case MADD: case MSUB: case NMSUB:
    case NMADD: {
      if (dbl) {
        double x = as_d(a), y = as_d(b), z = as_d(c), v = 0;
        switch (op) {
          case ADD: v = x + y; break;
          case SUB: v = x - y; break;
          case MUL: v = x * y; break;
          case DIV: v = x / y; break;
          case SQRT: v = sqrt(x); break;
          case MADD: v = fma(x, y, z); break;
          case MSUB: v = fma(x, y, -z); break;
          case NMSUB: v = fma(-x, y, z); break;
          default: v = fma(-x, y, -z); break;
        }
        r.data = bits_d(v);
      } else {
        float x = as_f(a), y = as_f(b), z = as_f(c), v = 0;
        switch (op) {
          case ADD: v = x + y; break;
          case SUB: v = x - y; break;
          case MUL: v = x * y; break;
          case DIV: v = x / y; break;
          case SQRT: v = sqrtf(x); break;
          case MADD: v = fmaf(x, y, z); break;
          case MSUB: v = fmaf(x, y, -z); break;
          case NMSUB: v = fmaf(-x, y, z); break;
          default: v = fmaf(-x, y, -z); break;
        }
        r.data = box_f(v);
      }
      flags = host_flags();
      break;
    }
    case MIN: case MAX: {
      bool snan = dbl ? (is_snan_d(a) || is_snan_d(b)) : (is_snan_f(a) || is_snan_f(b));
      if (dbl) {
        double x = as_d(a), y = as_d(b), v;
        if (std::isnan(x) && std::isnan(y)) v = NAN;
        else if (std::isnan(x)) v = y;
        else if (std::isnan(y)) v = x;
        else if (x == y) v = (op == MIN) == bool(std::signbit(x)) ? x : y;
        else v = (op == MIN) ? (x < y ? x : y) : (x > y ? x : y);
        r.data = bits_d(v);
      } else {
        float x = as_f(a), y = as_f(b), v;
        if (std::isnan(x) && std::isnan(y)) v = NAN;
        else if (std::isnan(x)) v = y;
        else if (std::isnan(y)) v = x;
        else if (x == y) v = (op == MIN) == bool(std::signbit(x)) ? x : y;
        else v = (op == MIN) ? (x < y ? x : y) : (x > y ? x : y);
        r.data = box_f(v);
      }
      flags = snan ? FL_NV : 0;
      break;
    }
    case EQ: case LT: case LE: {
      long double x = dbl ? (long double)as_d(a) : (long double)as_f(a);
      long double y = dbl ? (long double)as_d(b) : (long double)as_f(b);
      bool nan = std::isnan(x) || std::isnan(y);
      bool snan = dbl ? (is_snan_d(a) || is_snan_d(b)) : (is_snan_f(a) || is_snan_f(b));
      if (op == EQ) {
        r.data = !nan && x == y;
        flags = snan ? FL_NV : 0;
      } else {
        r.data = !nan && (op == LT ? x < y : x <= y);
        flags = nan ? FL_NV : 0;
      }
      break;
    }
    case F2F: {
      if (dbl) {
        float x = as_f(a);
        r.data = bits_d(double(x));
        flags = is_snan_f(a) ? FL_NV : 0;
      } else {
        double x = as_d(a);
        float v = float(x);
        r.data = box_f(v);
        flags = host_flags();
      }
      break;
    }
    case F2I: {
      long double x = dbl ? (long double)as_d(a) : (long double)as_f(a);
      r.data = convert_to_int(x, std::isnan(x), ifmt, rm, &flags);
      break;
    }
    case I2F: {
      long double x;
      switch (ifmt) {
        case 0: x = (long double)int32_t(uint32_t(a)); break;
        case 1: x = (long double)uint32_t(a); break;
        case 2: x = (long double)int64_t(a); break;
        default: x = (long double)a; break;
      }
      if (dbl) {
        double v = (rm == 4) ? double(x) : double(x);
        r.data = bits_d(v);
      } else {
        float v = float(x);
        r.data = box_f(v);
      }
      flags = host_flags();
      break;
    }
    default: {
      bool word = (ifmt == 0);
      int64_t sa = word ? int64_t(int32_t(a)) : int64_t(a);
      int64_t sb = word ? int64_t(int32_t(b)) : int64_t(b);
      uint64_t ua = word ? uint64_t(uint32_t(a)) : a;
      uint64_t ub = word ? uint64_t(uint32_t(b)) : b;
      int64_t smin = word ? int64_t(INT32_MIN) : INT64_MIN;
      uint64_t v;
      switch (op) {
        case IDIV: v = (sb == 0) ? ~0ull : (sa == smin && sb == -1) ? uint64_t(sa) : uint64_t(sa / sb); break;
        case IDIVU: v = (ub == 0) ? ~0ull : ua / ub; break;
        case IREM: v = (sb == 0) ? uint64_t(sa) : (sa == smin && sb == -1) ? 0 : uint64_t(sa % sb); break;
        default: v = (ub == 0) ? ua : ua % ub; break;
      }
      if (word) v = uint64_t(int64_t(int32_t(uint32_t(v))));
      r.data = v;
      break;
    }
  }
  fesetround(FE_TONEAREST);
  r.flags = flags;
  return r;
}

// ------------------------------------------------------------------------------------------

class Bench {
 public:
  Bench(const std::string& image, uint64_t seed, uint64_t max_cycles)
      : max_cycles_(max_cycles), mem_(kMemSize, 0), remote_(kMemSize, 0),
        scratch_(8 * 32768, 0), poison_(kMemSize / 8, false), remote_poison_(kMemSize / 8, false) {
    rng.seed(seed);
    side_rng.seed(seed + 1000);
    FILE* f = fopen(image.c_str(), "rb");
    if (!f) {
      fprintf(stderr, "cannot open %s\n", image.c_str());
      exit(2);
    }
    size_t n = fread(mem_.data(), 1, kMemSize, f);
    fclose(f);
    loaded_ = n;
    for (uint32_t a = kPoisonBase; a < kMemSize; a += 8) poison_[a / 8] = true;
    top_ = new Top;
  }

  ~Bench() { delete top_; }

  int run();

 private:
  void drive();
  void sample();
  void perform(const Request& r);
  void clear_in_flight();
  unsigned expected_target(const Request& r);
  void respond(const Request& r, uint64_t data, bool poison, bool err, bool ack);
  uint64_t mem_read(std::vector<uint8_t>& m, uint32_t off, unsigned size);
  void mem_write(std::vector<uint8_t>& m, uint32_t off, unsigned size, uint64_t v);
  void trace();
  void check_trace_event();
  void check_late_writes();
  void check_products();
  void fail(const char* msg) {
    if (!error_) fprintf(stderr, "ERROR cycle %" PRIu64 ": %s\n", cycle_, msg);
    error_ = true;
  }

  Top* top_;
  uint64_t cycle_ = 0;
  uint64_t max_cycles_;
  size_t loaded_;
  bool error_ = false;
  bool done_ = false;
  bool restart_ = false;
  uint32_t result_ = 0;

  std::vector<uint8_t> mem_, remote_, scratch_;
  std::vector<bool> poison_, remote_poison_;
  uint32_t mailbox_[32] = {};
  uint32_t msip_ = 0;
  bool reservation_valid_ = false;
  uint32_t reservation_ = 0;

  // fetch
  std::deque<std::pair<uint64_t, uint32_t>> fetch_q_;
  bool fetch_ready_ = false;

  // requests
  bool req_ready_ = false;
  bool last_handshake_ = false;
  bool last_counted_ = false;
  uint32_t launch_insn_ = 0;
  Request last_req_{};
  std::deque<Response> local_q_, switch_q_;
  // FLUSH acknowledgments of the own slice, taken when the local port is free
  std::vector<Response> slow_local_;
  unsigned wrong_store_gens_ = 0;
  std::vector<Response> delayed_;
  Response lrsp_{}, rsp_{};
  bool lrsp_valid_ = false, rsp_valid_ = false;
  unsigned outstanding_ = 0;
  // requests in flight by epoch and kind, for the FENCE check
  std::vector<Response> in_flight_;
  uint64_t next_id_ = 0;
  unsigned max_stores_ = 0;
  unsigned fences_checked_ = 0;
  unsigned late_in_full_ = 0;
  unsigned late_same_tick_ = 0;
  unsigned late_in_quarantine_ = 0;
  bool aq_pending_ = false;
  unsigned aq_slot_ = 0;

  // answers of the stale cluster, with the later requests that took their slot
  struct Held {
    Response p;
    unsigned reuses;
  };
  std::vector<Held> held_;
  unsigned stale_delivered_ = 0;
  unsigned stale_pulses_ = 0;
  unsigned most_reuses_ = 0;

  // store acknowledgments held for the program, and the expiries of the store count
  std::deque<Response> held_acks_;
  bool release_at_expiry_ = false;
  unsigned expiries_ = 0;
  unsigned expected_stale_acks_ = 0;

  // fpu
  std::deque<FpuResult> fpu_q_;
  bool fpu_req_ready_ = false;

  // mbar view: the barrier OR of this thread alone, three cycles late
  uint32_t mbar_pipe_[3] = {};

  // load-to-use: retire cycle of the last load from the own slice
  uint64_t last_load_retire_ = 0;
  unsigned last_load_rd_ = 0;
  bool last_load_valid_ = false;
  uint64_t best_load_use_ = ~0ull;
  uint64_t best_chase_ = ~0ull;
  uint64_t retired_ = 0;
  unsigned tick_count_ = 0;
  unsigned restarts_ = 0;
  uint64_t traps_ = 0;
  uint64_t fetches_ = 0;
  unsigned resets_ = 0;

  // trace events against the retirements seen in WB one cycle earlier
  bool prev_wb_valid_ = false;
  bool prev_wb_trap_ = false;
  uint64_t prev_wb_pc_ = 0;
  uint32_t prev_wb_insn_ = 0;
  bool prev_start_ = false;
  bool prev_stopped_ = true;
  bool next_pc_known_ = false;
  uint32_t next_pc_ = 0;
  uint64_t evt_retires_ = 0;
  uint64_t evt_traps_ = 0;
  unsigned evt_starts_ = 0;
  unsigned evt_stops_ = 0;
  uint64_t hold_cycles_ = 0;
  unsigned evt_lost_ = 0;

  // late writes of the integer file, in the order of their instructions per register
  struct Operand {
    bool known;
    size_t late;  // index into late_writes_ when the value was still to come
    uint64_t value;
  };
  struct LateWrite {
    bool written;
    uint64_t value;
    long product;  // index into products_, or -1
  };
  struct Product {
    uint64_t due;
    uint64_t pc;
    uint32_t insn;
    Operand source[2];
    bool seen;
    bool checked;
    uint64_t value;
  };
  std::vector<LateWrite> late_writes_;
  std::deque<size_t> late_pending_[32];
  std::vector<Product> products_;
  size_t products_open_ = 0;
  uint64_t shadow_x_[32] = {};
  bool shadow_known_[32] = {true};
  uint64_t products_checked_ = 0;
  uint64_t products_unknown_ = 0;
  uint64_t late_writes_seen_ = 0;

 public:
  bool verbose_ = false;
  bool measure_ = false;
  bool spin_report_ = false;
  bool expect_saturation_ = false;
  bool expect_late_ = false;
  bool expect_stale_ = false;
  bool expect_epochs_ = false;
  bool hold_ = false;
  unsigned irq_period_ = 0;
  uint64_t reset_at_ = 0;
};

// placement written from the address map: tag rules, line hash and slice substitution
unsigned Bench::expected_target(const Request& r) {
  unsigned own_quad = kThreadId >> 2;
  auto subst = [](unsigned slice) { return slice == kDisabledSlice ? 0u : slice; };
  switch (r.space) {
    case SPACE_CTRL:
      return 8;
    case SPACE_REMOTE:
      return 9;
    case SPACE_SLICE_REG:
      return (r.addr >> 12) & 7;
    case SPACE_SCRATCH:
      return ((r.addr & 0xFFFC0000u) == 0x40000000u) ? ((r.addr >> 15) & 7) : own_quad;
    default: {
      unsigned tag = (r.addr >> 21) & 31;
      unsigned line = (r.addr >> 6) & 0x7FFF;
      unsigned hash = 0;
      for (int i = 0; i < 5; i++) hash ^= (line >> (3 * i)) & 7;
      unsigned slice;
      if (tag == 0) slice = own_quad;
      else if (tag == 1) slice = hash;
      else if ((tag >> 1) == 1) slice = ((tag & 1) << 2) | (hash & 3);
      else if ((tag >> 2) == 1) slice = ((tag & 3) << 1) | (hash & 1);
      else slice = tag & 7;
      return subst(slice);
    }
  }
}

void Bench::clear_in_flight() {
  fetch_q_.clear();
  local_q_.clear();
  switch_q_.clear();
  delayed_.clear();
  held_.clear();
  held_acks_.clear();
  slow_local_.clear();
  release_at_expiry_ = false;
  fpu_q_.clear();
  last_handshake_ = false;
  outstanding_ = 0;
  in_flight_.clear();
  aq_pending_ = false;
  reservation_valid_ = false;
  msip_ = 0;
  for (auto& m : mbar_pipe_) m = 0;
  // results in flight are lost, and the register file is no longer known
  for (auto& q : late_pending_) q.clear();
  for (Product& p : products_) p.seen = p.checked = true;
  products_open_ = products_.size();
  for (unsigned r = 1; r < 32; r++) shadow_known_[r] = false;
  // a reset clears the event of the last instruction that left WB
  evt_lost_ += prev_wb_valid_;
  prev_wb_valid_ = false;
  prev_start_ = false;
  prev_stopped_ = true;
  next_pc_known_ = false;
}

uint64_t Bench::mem_read(std::vector<uint8_t>& m, uint32_t off, unsigned size) {
  uint64_t v = 0;
  for (unsigned i = 0; i < (1u << size); i++) v |= uint64_t(m[(off + i) % m.size()]) << (8 * i);
  return v;
}

void Bench::mem_write(std::vector<uint8_t>& m, uint32_t off, unsigned size, uint64_t v) {
  for (unsigned i = 0; i < (1u << size); i++) m[(off + i) % m.size()] = uint8_t(v >> (8 * i));
}

void Bench::respond(const Request& r, uint64_t data, bool poison, bool err, bool ack) {
  Response p{};
  p.ack = ack;
  p.remote_store = ack && (r.tgt == kTargetMesh);
  p.slot = r.slot;
  p.gen = r.gen;
  p.epoch = r.epoch;
  p.stamp = r.stamp;
  unsigned bytes = 1u << r.size;
  p.data = (bytes == 8) ? data : (data & ((1ull << (8 * bytes)) - 1));
  p.poison = poison;
  p.err = err;
  p.sent = r.cycle;
  p.id = next_id_++;
  {
    unsigned cluster = (r.addr >> 26) & 15;
    bool remote = (r.space == SPACE_REMOTE);
    // loads to the late cluster time out by design and are not waited for
    p.late_load = remote && cluster == kRemoteLate && !ack;
    p.stale = remote && cluster == kRemoteStale && !ack;
    p.bound = !p.late_load && !p.stale;
  }
  in_flight_.push_back(p);
  if (ack) {
    unsigned stores = 0;
    for (const Response& q : in_flight_) stores += q.ack;
    if (stores > max_stores_) max_stores_ = stores;
    if (stores > kStoreCountMax) fail("more stores in flight than the store counter holds");
  }
  bool local = (r.tgt == (kThreadId >> 2));
  bool flush = (r.space == SPACE_SLICE_REG) && (r.op == MOP_STORE) && ((r.addr & 0xFFF) == kFlushOffset);
  if (flush) {
    p.due = r.cycle + kFlushLatency;
    if (local) slow_local_.push_back(p);
    else delayed_.push_back(p);
  } else if (local) {
    // the own slice answers in the second cycle after the handshake at the earliest
    p.due = r.cycle + 2 + (chance(70) ? 0 : rand_below(4));
    local_q_.push_back(p);
  } else if (r.space == SPACE_REMOTE) {
    unsigned cluster = (r.addr >> 26) & 15;
    p.due = r.cycle + 20 + rand_below(20);
    if (cluster == kRemoteSlow) {
      p.due = r.cycle + kSlowLatency + rand_below(4);
    } else if (cluster == kRemoteLate && ack) {
      p.due = r.cycle + kLateStoreLatency;
    } else if (cluster == kRemoteLate) {
      // a slot times out at its third tick; answer at that tick or one or two cycles later
      uint64_t third = (r.cycle / kTickPeriod + 2) * kTickPeriod + (kTickPeriod - 1);
      p.due = third + rand_below(3);
    } else if (cluster == kRemoteHeld && ack) {
      held_acks_.push_back(p);
      return;
    } else if (p.stale) {
      // data that no load of the program reads, so a wrong fill shows in its checks
      p.data = kStaleData;
      held_.push_back({p, 0});
      return;
    }
    delayed_.push_back(p);
  } else {
    p.due = r.cycle + 5 + (chance(60) ? 0 : rand_below(6));
    switch_q_.push_back(p);
  }
}

static uint64_t amo_apply(unsigned amo, unsigned size, uint64_t old, uint64_t src) {
  bool word = (size == 2);
  int64_t so = word ? int64_t(int32_t(old)) : int64_t(old);
  int64_t ss = word ? int64_t(int32_t(src)) : int64_t(src);
  uint64_t uo = word ? uint64_t(uint32_t(old)) : old;
  uint64_t us = word ? uint64_t(uint32_t(src)) : src;
  switch (amo) {
    case 0: return src;
    case 1: return old + src;
    case 2: return old ^ src;
    case 3: return old & src;
    case 4: return old | src;
    case 5: return so < ss ? old : src;
    case 6: return so > ss ? old : src;
    case 7: return uo < us ? old : src;
    default: return uo > us ? old : src;
  }
}

void Bench::perform(const Request& r) {
  bool store_type = (r.op == MOP_STORE) || (r.op >= MOP_CBO_CLEAN);
  if (r.space == SPACE_CTRL) {
    uint32_t off = r.addr & 0xFFF;
    if (r.op == MOP_STORE) {
      if (off >= kMailbox && off < kMailbox + 128) {
        unsigned t = (off - kMailbox) / 4;
        mailbox_[t] = uint32_t(r.wdata);
        if (t == kThreadId && uint32_t(r.wdata) == kRestartCode) {
          restart_ = true;
        } else if (t == kThreadId) {
          done_ = true;
          result_ = uint32_t(r.wdata);
        }
      } else if (off == kMsipSet) {
        msip_ |= uint32_t(r.wdata);
      } else if (off == kMsipClear) {
        msip_ &= ~uint32_t(r.wdata);
      }
      respond(r, 0, false, false, true);
    } else {
      uint64_t v = 0;
      if (off == 0) v = 0x414C0101;
      if (off == kReleaseOne && !held_acks_.empty()) {
        held_acks_.front().due = cycle_ + kReleaseDelay;
        delayed_.push_back(held_acks_.front());
        held_acks_.pop_front();
      }
      if (off == kReleaseAtExpiry) release_at_expiry_ = true;
      if (off == kReleaseAll) {
        for (Response& q : held_acks_) {
          q.due = cycle_ + kReleaseDelay;
          delayed_.push_back(q);
        }
        held_acks_.clear();
      }
      else if (off == kMsip) v = msip_;
      else if (off >= kMailbox && off < kMailbox + 128) v = mailbox_[(off - kMailbox) / 4];
      respond(r, v, false, false, false);
    }
    return;
  }
  if (r.space == SPACE_SLICE_REG) {
    respond(r, 0, false, false, store_type);
    return;
  }
  std::vector<uint8_t>* m = &mem_;
  std::vector<bool>* pois = &poison_;
  uint32_t off = r.addr & (kMemSize - 1);
  if (r.space == SPACE_SCRATCH) {
    m = &scratch_;
    pois = nullptr;
    unsigned slice = ((r.addr & 0xFFFC0000u) == 0x40000000u) ? ((r.addr >> 15) & 7) : (kThreadId >> 2);
    off = slice * 32768 + (r.addr & 0x7FFF);
  } else if (r.space == SPACE_REMOTE) {
    unsigned cluster = (r.addr >> 26) & 15;
    if (cluster == kRemoteSilent) return;
    if (cluster != kRemoteServed && cluster != kRemoteSlow && cluster != kRemoteLate &&
        cluster != kRemoteHeld &&
        cluster != kRemoteStale) {
      respond(r, 0, !store_type, store_type, store_type);
      return;
    }
    m = &remote_;
    pois = &remote_poison_;
  }
  bool poisoned = pois && (*pois)[off / 8];
  switch (r.op) {
    case MOP_LOAD:
      respond(r, mem_read(*m, off, r.size), poisoned, false, false);
      break;
    case MOP_STORE:
      mem_write(*m, off, r.size, r.wdata);
      if (pois) (*pois)[off / 8] = (r.size == 3) ? r.wpoison : poisoned;
      if (reservation_valid_ && (reservation_ >> 3) == (r.addr >> 3)) reservation_valid_ = false;
      respond(r, 0, false, false, true);
      break;
    case MOP_LR:
      reservation_valid_ = true;
      reservation_ = r.addr;
      respond(r, mem_read(*m, off, r.size), poisoned, false, false);
      break;
    case MOP_SC:
      if (reservation_valid_ && reservation_ == r.addr && !poisoned) {
        mem_write(*m, off, r.size, r.wdata);
        respond(r, 0, false, false, false);
      } else {
        respond(r, 1, false, false, false);
      }
      reservation_valid_ = false;
      break;
    case MOP_AMO: {
      uint64_t old = mem_read(*m, off, r.size);
      if (!poisoned) mem_write(*m, off, r.size, amo_apply(r.amo, r.size, old, r.wdata));
      respond(r, old, poisoned, false, false);
      break;
    }
    default:
      respond(r, 0, false, false, true);
      break;
  }
}

void Bench::drive() {
  // fetch
  fetch_ready_ = chance(80);
  top_->i_fetch_ready = fetch_ready_;
  top_->i_fetch_rsp_valid = 0;
  if (!fetch_q_.empty() && fetch_q_.front().first <= cycle_) {
    uint32_t row = fetch_q_.front().second;
    uint32_t off = row * 32;
    top_->i_fetch_rsp_valid = 1;
    bool err = false;
    for (unsigned i = 0; i < 8; i++) {
      top_->i_fetch_rsp_data[i] = uint32_t(mem_read(mem_, off + 4 * i, 2));
    }
    // a block in the poisoned region arrives with an error
    err = (off >= kPoisonBase);
    top_->i_fetch_rsp_err = err;
    fetch_q_.pop_front();
  }

  // request port
  req_ready_ = chance(75);
  top_->i_req_ready = req_ready_;

  top_->i_trace_hold = hold_ && side_chance(20);
  hold_cycles_ += top_->i_trace_hold;

  // responses
  lrsp_valid_ = false;
  rsp_valid_ = false;
  {
    size_t best = delayed_.size();
    for (size_t i = 0; i < delayed_.size(); i++) {
      if (delayed_[i].due <= cycle_ && (best == delayed_.size() || delayed_[i].due < delayed_[best].due)) {
        best = i;
      }
    }
    if (best != delayed_.size()) {
      switch_q_.push_back(delayed_[best]);
      delayed_.erase(delayed_.begin() + best);
    }
  }
  // A held answer goes out once its slot has been taken again kStaleReuses times and while a
  // newer load holds the slot, which is the case that a wrapped generation would fill.
  for (size_t i = 0; i < held_.size(); i++) {
    bool newer_waits = false;
    for (const Response& q : in_flight_) {
      if (!q.ack && !q.stale && q.slot == held_[i].p.slot) newer_waits = true;
    }
    if (held_[i].reuses >= kStaleReuses && newer_waits) {
      Response p = held_[i].p;
      p.due = cycle_;
      if (held_[i].reuses > most_reuses_) most_reuses_ = held_[i].reuses;
      switch_q_.push_back(p);
      held_.erase(held_.begin() + i);
      break;
    }
  }
  if (!local_q_.empty() && local_q_.front().due <= cycle_) {
    lrsp_ = local_q_.front();
    local_q_.pop_front();
    lrsp_valid_ = true;
  } else if (!slow_local_.empty() && slow_local_.front().due <= cycle_) {
    lrsp_ = slow_local_.front();
    slow_local_.erase(slow_local_.begin());
    lrsp_valid_ = true;
  }
  // an answer in the cycle of the expiry belongs to the expiring epoch
  if (release_at_expiry_ && top_->o_probe_store_expire && !held_acks_.empty()) {
    Response p = held_acks_.front();
    held_acks_.pop_front();
    p.due = cycle_;
    switch_q_.push_front(p);
    release_at_expiry_ = false;
  }
  if (!switch_q_.empty() && switch_q_.front().due <= cycle_) {
    rsp_ = switch_q_.front();
    switch_q_.pop_front();
    rsp_valid_ = true;
  }
  auto put = [](uint32_t* w, const Response& p) {
    memset(w, 0, 12);
    set_bits(w, crsp.dst_id, kThreadId);
    set_bits(w, crsp.ack, p.ack);
    set_bits(w, crsp.slot, p.slot);
    set_bits(w, crsp.gen, p.gen);
    set_bits(w, crsp.epoch, p.epoch);
    set_bits(w, crsp.data, p.data);
    set_bits(w, crsp.poison, p.poison);
    set_bits(w, crsp.err, p.err);
    set_bits(w, crsp.missed, !p.ack && side_chance(30));
  };
  top_->i_lrsp_valid = lrsp_valid_;
  top_->i_rsp_valid = rsp_valid_;
  put(top_->i_lrsp.data(), lrsp_valid_ ? lrsp_ : Response{});
  put(top_->i_rsp.data(), rsp_valid_ ? rsp_ : Response{});
  for (int k = 0; k < 2; k++) {
    const Response& p = k ? rsp_ : lrsp_;
    bool v = k ? rsp_valid_ : lrsp_valid_;
    if (!v) continue;
    if (outstanding_ == 0) fail("response without a request");
    else outstanding_--;
    for (size_t i = 0; i < in_flight_.size(); i++) {
      if (in_flight_[i].id == p.id) {
        if (in_flight_[i].late_load) {
          unsigned state = (top_->o_probe_late_state >> (2 * p.slot)) & 3;
          if (state == 1) late_same_tick_++;
          else if (state == 2) late_in_full_++;
          else late_in_quarantine_++;
        }
        in_flight_.erase(in_flight_.begin() + i);
        break;
      }
    }
    if (!p.ack) {
      if (aq_pending_ && p.slot == aq_slot_) aq_pending_ = false;
    }
    if (p.stale) stale_delivered_++;
    if (p.remote_store && p.stamp != expiries_) expected_stale_acks_++;
  }

  // fpu
  fpu_req_ready_ = chance(70);
  top_->i_fpu_req_ready = fpu_req_ready_;
  top_->i_fpu_rsp_valid = 0;
  if (!fpu_q_.empty() && fpu_q_.front().due <= cycle_) {
    const FpuResult& r = fpu_q_.front();
    uint32_t* w = top_->i_fpu_rsp.data();
    memset(w, 0, 12);
    set_bits(w, frsp.data, r.data);
    set_bits(w, frsp.flags, r.flags);
    set_bits(w, frsp.rd, r.rd);
    set_bits(w, frsp.rd_fp, r.rd_fp);
    top_->i_fpu_rsp_valid = 1;
  }

  // random software interrupts, cleared by the program through MSIP_CLEAR
  if (irq_period_ && !((msip_ >> kThreadId) & 1) && rand_below(irq_period_) == 0) {
    msip_ |= 1u << kThreadId;
  }
  top_->i_msip = (msip_ >> kThreadId) & 1;
  tick_count_ = (tick_count_ + 1) % kTickPeriod;
  top_->i_tick = (tick_count_ == 0);
  top_->i_mbar_view = mbar_pipe_[2];
}

void Bench::sample() {
  // fetch handshake
  if (top_->o_fetch_valid && fetch_ready_) {
    fetch_q_.push_back({cycle_ + 1 + rand_below(3), uint32_t(top_->o_fetch_addr)});
    fetches_++;
    if (verbose_) printf("%8" PRIu64 "   fetch %05x\n", cycle_, unsigned(top_->o_fetch_addr));
  }

  // the request accepted in the previous cycle is performed unless it is cancelled now
  if (last_handshake_) {
    if (top_->o_req_kill) {
      if (last_counted_) outstanding_--;
      if (aq_pending_ && last_req_.slot == aq_slot_) aq_pending_ = false;
    } else {
      perform(last_req_);
    }
  } else if (top_->o_req_kill) {
    fail("o_req_kill without a handshake in the previous cycle");
  }
  last_handshake_ = false;
  if (top_->o_req_valid && req_ready_) {
    const uint32_t* w = top_->o_req.data();
    Request r{};
    r.op = get_bits(w, creq.op);
    r.amo = get_bits(w, creq.amo);
    r.size = get_bits(w, creq.size);
    r.space = get_bits(w, creq.space);
    r.addr = get_bits(w, creq.addr);
    r.wdata = get_bits(w, creq.wdata);
    r.wpoison = get_bits(w, creq.wpoison);
    r.slot = get_bits(w, creq.slot);
    r.gen = get_bits(w, creq.gen);
    r.epoch = get_bits(w, creq.epoch);
    r.tgt = top_->o_req_tgt;
    // A store-type request marks in gen whether it goes to another cluster, and a remote one
    // carries its store epoch in slot and epoch. A remote one whose epoch differs from the
    // current epoch waited in the launch register across the last expiry.
    bool store_type = (r.op == MOP_STORE || r.op >= MOP_CBO_CLEAN);
    bool remote_store = store_type && (r.tgt == kTargetMesh);
    if (store_type && r.gen != (remote_store ? kGenStoreRemote : kGenStoreLocal)) wrong_store_gens_++;
    r.stamp = expiries_;
    if (remote_store && expiries_ != 0 && ((r.slot << 2) | r.epoch) != unsigned(top_->o_probe_epoch)) {
      r.stamp = expiries_ - 1;
    }
    r.cycle = cycle_;
    // a request that takes a slot must not carry the generation of an answer still held
    if (r.op != MOP_STORE && r.op < MOP_CBO_CLEAN) {
      for (Held& h : held_) {
        if (h.p.slot != r.slot) continue;
        h.reuses++;
        if (h.p.gen == r.gen) fail("a slot reused the generation of an answer still outstanding");
      }
    }
    if (get_bits(w, creq.src_id) != kThreadId || get_bits(w, creq.src_mesh)) fail("bad source");
    if (r.tgt != expected_target(r)) fail("request sent to the wrong target");
    bool atomic = (r.op == MOP_LR) || (r.op == MOP_SC) || (r.op == MOP_AMO);
    if (aq_pending_) fail("request sent while an acquire is outstanding");
    // aq and rl are not in the request: take them from the instruction that launched it
    uint32_t insn = top_->o_probe_launch_valid ? launch_insn_ : top_->o_probe_mem_insn;
    bool aq = atomic && ((insn >> 26) & 1);
    bool rl = atomic && ((insn >> 25) & 1);
    if (rl && outstanding_ != 0) fail(".rl request sent while earlier accesses are outstanding");
    if (aq) {
      aq_pending_ = true;
      aq_slot_ = r.slot;
    }
    // requests to the silent cluster never get an answer and are not counted
    last_counted_ = !((r.space == SPACE_REMOTE) && (((r.addr >> 26) & 15) == kRemoteSilent));
    if (last_counted_) outstanding_++;
    last_req_ = r;
    last_handshake_ = true;
  }
  if (top_->o_req_valid && !top_->o_probe_launch_valid) {
    launch_insn_ = top_->o_probe_mem_insn;
  }

  // fpu
  if (top_->o_fpu_req_valid && fpu_req_ready_) {
    FpuResult r = fpu_execute(top_->o_fpu_req.data());
    r.due = cycle_ + 2 + rand_below(8);
    if (!fpu_q_.empty() && r.due < fpu_q_.back().due) r.due = fpu_q_.back().due;
    fpu_q_.push_back(r);
  }
  if (top_->i_fpu_rsp_valid && top_->o_fpu_rsp_ready) fpu_q_.pop_front();

  if (top_->o_rsp_stale) stale_pulses_++;

  for (int i = 2; i > 0; i--) mbar_pipe_[i] = mbar_pipe_[i - 1];
  mbar_pipe_[0] = top_->o_mbar;
  trace();
  if (top_->o_probe_store_expire) expiries_++;
}

void Bench::trace() {
  if (verbose_) {
    for (int p = 0; p < 2; p++) {
      if ((top_->o_probe_wb_valid >> p) & 1) {
        printf("%8" PRIu64 "   port %d %c%-2u = %016" PRIx64 "%s\n", cycle_, p,
               ((top_->o_probe_wb_fp >> p) & 1) ? 'f' : 'x',
               unsigned((top_->o_probe_wb_rd >> (5 * p)) & 31),
               (uint64_t(top_->o_probe_wb_data[2 * p + 1]) << 32) |
                   top_->o_probe_wb_data[2 * p],
               ((top_->o_probe_wb_poison >> p) & 1) ? " poison" : "");
      }
    }
  }
  check_trace_event();
  check_late_writes();
  if (!top_->o_probe_retire_valid) return;
  uint32_t insn = top_->o_probe_retire_insn;
  bool trap = top_->o_probe_retire_trap;
  if (verbose_) {
    printf("%8" PRIu64 " %016" PRIx64 " %08x%s\n", cycle_,
           uint64_t(top_->o_probe_retire_pc), insn, trap ? " trap" : "");
  }
  if (!trap) retired_++;
  if (trap) traps_++;
  // a FENCE retires only after every load, every local store and every remote store of the
  // current epoch is answered
  if (!trap && (insn & 0x707F) == 0x000F) {
    fences_checked_++;
    for (const Response& q : in_flight_) {
      if (q.bound && (!q.remote_store || q.stamp == expiries_)) {
        fail("FENCE retired before an earlier access was answered");
        break;
      }
    }
  }
  // load-to-use: a dependent instruction retiring right behind a load from the own slice
  unsigned opcode = insn & 0x7F;
  unsigned rs1 = (insn >> 15) & 31, rs2 = (insn >> 20) & 31, rd = (insn >> 7) & 31;
  bool uses = (opcode == 0x33 || opcode == 0x3B) ? (rs1 == last_load_rd_ || rs2 == last_load_rd_)
              : (opcode == 0x13 || opcode == 0x1B || opcode == 0x03) ? (rs1 == last_load_rd_)
                                                                      : false;
  if (last_load_valid_ && !trap && uses) {
    uint64_t d = cycle_ - last_load_retire_;
    if (opcode == 0x03) {
      if (d < best_chase_) best_chase_ = d;
    } else if (d < best_load_use_) {
      best_load_use_ = d;
    }
  }
  last_load_valid_ = false;
  if (!trap && opcode == 0x03 && rd != 0) {
    last_load_valid_ = true;
    last_load_rd_ = rd;
    last_load_retire_ = cycle_;
  }
}

namespace {

enum LateKind { WRITE_IN_ORDER, WRITE_LATE, WRITE_PRODUCT };

// the integer destinations that the second write port fills
LateKind late_kind(uint32_t insn) {
  const unsigned opcode = insn & 0x7F, funct3 = (insn >> 12) & 7, funct7 = insn >> 25;
  switch (opcode) {
    case 0x03:
    case 0x2F:
      return WRITE_LATE;
    case 0x33:
      if (funct7 != 1) return WRITE_IN_ORDER;
      return funct3 < 4 ? WRITE_PRODUCT : WRITE_LATE;
    case 0x3B:
      if (funct7 != 1) return WRITE_IN_ORDER;
      return funct3 == 0 ? WRITE_PRODUCT : WRITE_LATE;
    case 0x53:
      return ((funct7 >> 2) == 0x14 || (funct7 >> 2) == 0x18) ? WRITE_LATE : WRITE_IN_ORDER;
    default:
      return WRITE_IN_ORDER;
  }
}

uint64_t product_of(uint32_t insn, uint64_t a, uint64_t b) {
  using u128 = unsigned __int128;
  using s128 = __int128;
  if ((insn & 0x7F) == 0x3B) return uint64_t(int64_t(int32_t(uint32_t(a) * uint32_t(b))));
  switch ((insn >> 12) & 7) {
    case 0:
      return a * b;
    case 1:
      return uint64_t(u128(s128(int64_t(a)) * s128(int64_t(b))) >> 64);
    case 2:
      return uint64_t(u128(s128(int64_t(a)) * s128(u128(b))) >> 64);
    default:
      return uint64_t((u128(a) * u128(b)) >> 64);
  }
}

}  // namespace

// Every port 1 write of an integer register belongs to the oldest retired load, AMO, LR, SC,
// FPU operation or multiply still owed to that register. A product comes in the cycle after
// its multiply retires, unpoisoned, and equals the product of the values that its sources
// held in program order.
void Bench::check_late_writes() {
  const unsigned valid = top_->o_probe_wb_valid;
  for (unsigned port = 0; port < 2; port++) {
    if (!((valid >> port) & 1) || ((top_->o_probe_wb_fp >> port) & 1)) continue;
    const unsigned rd = unsigned(top_->o_probe_wb_rd >> (5 * port)) & 31;
    const uint64_t data = (uint64_t(top_->o_probe_wb_data[2 * port + 1]) << 32) | top_->o_probe_wb_data[2 * port];
    if (rd == 0) continue;
    if (port == 1) {
      late_writes_seen_++;
      if (late_pending_[rd].empty()) {
        fail("late write of an integer register that no retired instruction owes");
        return;
      }
      LateWrite& w = late_writes_[late_pending_[rd].front()];
      late_pending_[rd].pop_front();
      w.written = true;
      w.value = data;
      if (w.product >= 0) {
        Product& p = products_[size_t(w.product)];
        if (p.due != cycle_) fail("product written in another cycle than the one after its multiply");
        if ((top_->o_probe_wb_poison >> 1) & 1) fail("product written poisoned");
        p.seen = true;
        p.value = data;
      }
    }
    shadow_x_[rd] = data;
    shadow_known_[rd] = true;
  }

  const uint32_t insn = top_->o_probe_retire_insn;
  const unsigned rd = (insn >> 7) & 31;
  if (top_->o_probe_retire_valid && !top_->o_probe_retire_trap && rd != 0) {
    const LateKind kind = late_kind(insn);
    if (kind != WRITE_IN_ORDER) {
      long product = -1;
      if (kind == WRITE_PRODUCT) {
        Product p{};
        p.due = cycle_ + 1;
        p.pc = top_->o_probe_retire_pc;
        p.insn = insn;
        const unsigned sources[2] = {(insn >> 15) & 31, (insn >> 20) & 31};
        for (unsigned i = 0; i < 2; i++) {
          const unsigned r = sources[i];
          if (r != 0 && !late_pending_[r].empty()) {
            p.source[i] = {false, late_pending_[r].back(), 0};
          } else {
            p.source[i] = {r == 0 || shadow_known_[r], 0, r == 0 ? 0 : shadow_x_[r]};
            if (!p.source[i].known) p.source[i].late = SIZE_MAX;
          }
        }
        product = long(products_.size());
        products_.push_back(p);
      }
      late_pending_[rd].push_back(late_writes_.size());
      late_writes_.push_back({false, 0, product});
    }
  }
  check_products();
}

void Bench::check_products() {
  for (size_t i = products_open_; i < products_.size(); i++) {
    Product& p = products_[i];
    if (p.checked) continue;
    if (!p.seen) {
      if (p.due < cycle_) {
        char msg[160];
        snprintf(msg, sizeof msg, "product of %08x at pc %016" PRIx64 " not written in the cycle after it retired",
                 p.insn, p.pc);
        fail(msg);
        p.checked = true;
      }
      continue;
    }
    uint64_t operand[2];
    bool ready = true, unknown = false;
    for (unsigned s = 0; s < 2; s++) {
      const Operand& o = p.source[s];
      if (o.known) {
        operand[s] = o.value;
      } else if (o.late == SIZE_MAX) {
        unknown = true;
      } else if (late_writes_[o.late].written) {
        operand[s] = late_writes_[o.late].value;
      } else {
        ready = false;
      }
    }
    if (!ready) continue;
    p.checked = true;
    if (unknown) {
      products_unknown_++;
      continue;
    }
    products_checked_++;
    const uint64_t expected = product_of(p.insn, operand[0], operand[1]);
    if (p.value != expected) {
      char msg[240];
      snprintf(msg, sizeof msg,
               "product of %08x at pc %016" PRIx64 " is %016" PRIx64 ", expected %016" PRIx64 " from %016" PRIx64
               " and %016" PRIx64,
               p.insn, p.pc, p.value, expected, operand[0], operand[1]);
      fail(msg);
    }
  }
  while (products_open_ < products_.size() && products_[products_open_].checked) products_open_++;
}

// The event register shows what WB did one cycle earlier. The target of a retirement or a
// trap is checked against the pc of the next instruction that reaches WB.
void Bench::check_trace_event() {
  const uint32_t* w = top_->o_trace_evt.data();
  const bool retire = get_bits(w, trc.retire);
  const bool trap = get_bits(w, trc.trap);
  const bool start = get_bits(w, trc.start);
  const bool stop = get_bits(w, trc.stop);
  const bool taken = get_bits(w, trc.taken);
  const bool mret = get_bits(w, trc.mret);
  const uint32_t target = uint32_t(get_bits(w, trc.target));
  const uint32_t word = uint32_t(prev_wb_pc_ >> 2) & 0x3FFFFFFFu;

  if (top_->o_probe_retire_valid) {
    const uint32_t pc_word = uint32_t(top_->o_probe_retire_pc >> 2) & 0x3FFFFFFFu;
    if (next_pc_known_ && pc_word != next_pc_) fail("trace event target is not the next pc");
  }

  if (retire != (prev_wb_valid_ && !prev_wb_trap_)) fail("trace retire event does not match WB");
  if (trap != (prev_wb_valid_ && prev_wb_trap_)) fail("trace trap event does not match WB");
  if (start != prev_start_) fail("trace start event does not match the start");
  if (stop != (top_->o_stopped && !prev_stopped_)) fail("trace stop event does not match the stop");
  if ((taken || mret) && !retire) fail("taken or mret without a retirement");
  if (!retire && !trap && !start && (get_bits(w, trc.target) || get_bits(w, trc.epc))) {
    fail("trace event carries a target without an event");
  }

  if (retire) {
    evt_retires_++;
    const unsigned opcode = prev_wb_insn_ & 0x7F;
    const bool is_mret = prev_wb_insn_ == 0x30200073u;
    const bool jump = opcode == 0x6F || opcode == 0x67;
    const bool branch = opcode == 0x63;
    if (mret != is_mret) fail("trace mret flag wrong");
    if (jump && !taken) fail("jump retired without the taken flag");
    if (!jump && !branch && taken) fail("taken flag on an instruction that does not branch");
    if (branch) {
      const int32_t imm = int32_t(((prev_wb_insn_ >> 31) & 1) << 12 | ((prev_wb_insn_ >> 7) & 1) << 11 |
                                  ((prev_wb_insn_ >> 25) & 0x3F) << 5 | ((prev_wb_insn_ >> 8) & 0xF) << 1) << 19 >> 19;
      if (target != ((word + 1) & 0x3FFFFFFFu) && !taken) fail("branch left the sequence without the taken flag");
      if (target == ((word + 1) & 0x3FFFFFFFu) && imm != 4 && taken) fail("branch taken to the next pc");
    }
    if (!jump && !branch && !is_mret && target != ((word + 1) & 0x3FFFFFFFu)) {
      fail("trace target of a sequential instruction is not pc + 4");
    }
  }
  if (trap) {
    evt_traps_++;
    if (uint32_t(get_bits(w, trc.epc)) != word) fail("trace epc is not the trapping pc");
    const unsigned code = unsigned(get_bits(w, trc.cause_code));
    if (prev_wb_insn_ == 0x00000073u && !get_bits(w, trc.cause_irq) && code != 8 && code != 11) {
      fail("ECALL traced with another cause");
    }
    if (prev_wb_insn_ == 0x00100073u && !get_bits(w, trc.cause_irq) && code != 3) {
      fail("EBREAK traced with another cause");
    }
  }
  if (start) {
    evt_starts_++;
    if (target != ((uint32_t(kLocalBase) >> 2) & 0x3FFFFFFFu)) fail("trace start target is not the boot pc");
  }
  if (stop) evt_stops_++;

  if (retire || trap || start) {
    next_pc_known_ = true;
    next_pc_ = target;
  }
  if (top_->o_probe_retire_valid) next_pc_known_ = false;

  prev_wb_valid_ = top_->o_probe_retire_valid;
  prev_wb_trap_ = top_->o_probe_retire_trap;
  prev_wb_pc_ = top_->o_probe_retire_pc;
  prev_wb_insn_ = top_->o_probe_retire_insn;
  prev_start_ = top_->i_start && top_->o_stopped;
  prev_stopped_ = top_->o_stopped;
}

int Bench::run() {
  top_->i_clk = 0;
  top_->i_rst_n = 0;
  top_->i_cluster_id = kClusterId;
  top_->i_thread_id = kThreadId;
  top_->i_mem_size = kMemSizeSeen;
  uint32_t subst = 0;
  for (unsigned s = 0; s < 8; s++) {
    unsigned to = (s == kDisabledSlice) ? 0 : s;
    subst |= to << (3 * s);
  }
  top_->i_slice_subst = subst;
  top_->i_boot_pc = uint32_t(kLocalBase);
  top_->i_start = 0;
  top_->i_stop = 0;
  top_->i_mbar_preset_valid = 0;
  top_->i_mbar_preset = 0;
  for (int i = 0; i < 5; i++) {
    top_->i_clk = 0;
    top_->eval();
    top_->i_clk = 1;
    top_->eval();
  }
  top_->i_rst_n = 1;
  bool started = false;
  uint64_t done_cycle = 0;
  bool stop_sent = false;
  int restart_state = 0;
  for (cycle_ = 0; cycle_ < max_cycles_; cycle_++) {
    top_->i_clk = 0;
    drive();
    top_->i_start = (cycle_ == 3);
    if (cycle_ == 3) started = true;
    top_->i_stop = done_ && !stop_sent;
    if (done_ && !stop_sent) {
      stop_sent = true;
      done_cycle = cycle_;
    }

    // stop, check the drain, preset mbar and start again at the boot PC
    top_->i_mbar_preset_valid = 0;
    switch (restart_state) {
      case 0:
        if (restart_) {
          top_->i_stop = 1;
          restart_ = false;
          restart_state = 1;
        }
        break;
      case 1:
        if (top_->o_stopped) {
          if (outstanding_ != 0) fail("stopped with requests outstanding");
          if (top_->o_mbar != 0) fail("mbar not cleared by the stop");
          top_->i_mbar_preset_valid = 1;
          top_->i_mbar_preset = kPreset;
          restart_state = 2;
        }
        break;
      case 2:
        top_->i_start = 1;
        restarts_++;
        restart_state = 0;
        break;
    }
    // a reset in mid-traffic: the whole cluster resets, so everything in flight is lost,
    // and the thread is started again in the first cycle after the reset
    if (reset_at_ && cycle_ >= reset_at_ && cycle_ < reset_at_ + 3) {
      top_->i_rst_n = 0;
      top_->i_start = 0;
      top_->i_stop = 0;
      clear_in_flight();
    } else if (reset_at_ && cycle_ == reset_at_ + 3) {
      top_->i_rst_n = 1;
      top_->i_start = 1;
      resets_++;
    }
    top_->eval();
    // the reset is synchronous, so the outputs are idle from the second cycle of it on
    if (top_->i_rst_n) {
      sample();
    } else if (cycle_ > reset_at_ && (top_->o_fetch_valid || top_->o_req_valid || top_->o_fpu_req_valid ||
               top_->o_fpu_rsp_ready || !top_->o_stopped)) {
      fail("thread not idle in reset");
    }
    if (cycle_ == 2 && !top_->o_stopped) fail("thread not stopped after reset");
    top_->i_clk = 1;
    top_->eval();
    if (error_) break;
    // one cycle more after the stop, so that its trace event is seen
    if (stop_sent && top_->o_stopped && prev_stopped_ && cycle_ > done_cycle + 1) break;
  }
  (void)started;
  top_->final();
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
  bool pass = !error_ && done_ && result_ == 0x600D && top_->o_stopped && outstanding_ == 0;
  if (measure_) {
    printf("load-to-use local hit: %" PRIu64 " cycles (target <= 4)%s\n", best_load_use_,
           best_load_use_ <= 4 ? "" : " MISSED");
    printf("load-to-use local hit, load after load: %" PRIu64 " cycles (target <= 4)%s\n",
           best_chase_, best_chase_ <= 4 ? "" : " MISSED");
  }
  if (spin_report_) {
    // the program leaves cycles and turns of its three loops in mailbox words 8 to 13
    printf("spin loop: dense %u cycles for %u turns, csr spin %u cycles for %u turns, "
           "forward branch %u cycles for %u turns\n",
           mailbox_[8], mailbox_[9], mailbox_[10], mailbox_[11], mailbox_[12], mailbox_[13]);
  }
  if (reset_at_ && resets_ == 0) {
    printf("FAIL: the run ended before the reset\n");
    pass = false;
  }
  if (expect_saturation_) {
    printf("most stores in flight: %u (counter holds %u)\n", max_stores_, kStoreCountMax);
    if (max_stores_ < kStoreCountMax) {
      printf("FAIL: the store counter never filled\n");
      pass = false;
    }
  }
  if (expect_late_) {
    printf("late answers: %u at the timeout tick, %u while the poisoned result waits, %u in quarantine\n",
           late_same_tick_, late_in_full_, late_in_quarantine_);
    if (late_in_full_ == 0 || late_in_quarantine_ == 0) {
      printf("FAIL: no late answer met a waiting poisoned result and a quarantined slot\n");
      pass = false;
    }
  }
  if (expect_epochs_) {
    // the program receives no load answer that the thread must drop
    printf("store acknowledgments: %u expiries, %u after the expiry of their epoch, %u counted as stale\n",
           expiries_, expected_stale_acks_, stale_pulses_);
    if (stale_pulses_ != expected_stale_acks_) {
      printf("FAIL: every acknowledgment of an expired epoch must be counted once, and no other\n");
      pass = false;
    }
  }
  if (expect_stale_) {
    // the program receives no other answer that the thread must drop
    printf("stale answers: %u delivered, the last after %u reuses of its slot, %u counted as stale\n",
           stale_delivered_, most_reuses_, stale_pulses_);
    if (stale_delivered_ == 0 || stale_pulses_ != stale_delivered_) {
      printf("FAIL: every held answer must be delivered and counted once\n");
      pass = false;
    }
  }
  if (wrong_store_gens_ != 0) {
    printf("FAIL: %u store-type requests with a gen that does not mark their target\n", wrong_store_gens_);
    pass = false;
  }
  printf("fences checked: %u\n", fences_checked_);
  printf("late integer writes: %" PRIu64 ", products checked: %" PRIu64 ", with a source unknown after a reset: %" PRIu64
         "\n", late_writes_seen_, products_checked_, products_unknown_);
  if (pass && products_open_ != products_.size()) {
    printf("FAIL: %zu products never checked\n", products_.size() - products_open_);
    pass = false;
  }
  printf("trace events: %" PRIu64 " retirements, %" PRIu64 " traps, %u starts, %u stops, %" PRIu64
         " cycles held\n", evt_retires_, evt_traps_, evt_starts_, evt_stops_, hold_cycles_);
  if (evt_retires_ + evt_traps_ + evt_lost_ != retired_ + traps_ || evt_lost_ > resets_) {
    printf("FAIL: trace events do not count every retirement and trap\n");
    pass = false;
  }
  if (pass && evt_stops_ != restarts_ + 1) {
    printf("FAIL: %u stop events for %u stops\n", evt_stops_, restarts_ + 1);
    pass = false;
  }
  if (irq_period_) {
    printf("traps taken: %" PRIu64 "\n", traps_);
    if (traps_ == 0) {
      printf("FAIL: no interrupt was taken\n");
      pass = false;
    }
  }
  if (!done_) {
    printf("FAIL: no mailbox report within %" PRIu64 " cycles\n", max_cycles_);
  } else if (result_ != 0x600D) {
    printf("FAIL: mailbox 0x%08x (check %u)\n", result_, result_ & 0xFFFFF);
  } else if (!top_->o_stopped) {
    printf("FAIL: thread did not stop\n");
  } else if (outstanding_ != 0) {
    printf("FAIL: %u requests without a response\n", outstanding_);
  }
  printf("%s: %" PRIu64 " cycles, %" PRIu64 " instructions retired, %" PRIu64 " fetches\n",
         pass ? "PASS" : "FAIL", cycle_, retired_, fetches_);
  return pass ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string image;
  uint64_t seed = 1;
  uint64_t cycles = 200000;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("+image=", 0) == 0) image = a.substr(7);
    if (a.rfind("+seed=", 0) == 0) seed = strtoull(a.c_str() + 6, nullptr, 0);
    if (a.rfind("+cycles=", 0) == 0) cycles = strtoull(a.c_str() + 8, nullptr, 0);
  }
  if (image.empty()) {
    fprintf(stderr, "usage: tb +image=FILE [+seed=N] [+cycles=N]\n");
    return 2;
  }
  Bench bench(image, seed, cycles);
  for (int i = 1; i < argc; i++) {
    if (std::string(argv[i]) == "+trace") bench.verbose_ = true;
    if (std::string(argv[i]) == "+load_use") bench.measure_ = true;
    if (std::string(argv[i]) == "+spin") bench.spin_report_ = true;
    if (std::string(argv[i]) == "+saturate") bench.expect_saturation_ = true;
    if (std::string(argv[i]) == "+late") bench.expect_late_ = true;
    if (std::string(argv[i]) == "+stale") bench.expect_stale_ = true;
    if (std::string(argv[i]) == "+epochs") bench.expect_epochs_ = true;
    if (std::string(argv[i]) == "+hold") bench.hold_ = true;
    if (std::string(argv[i]).rfind("+irq=", 0) == 0) bench.irq_period_ = atoi(argv[i] + 5);
    if (std::string(argv[i]).rfind("+reset=", 0) == 0) bench.reset_at_ = atoi(argv[i] + 7);
  }
  return bench.run();
}
