#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

#include "../slice/alp_slice_presence.h"
#include "Valp_slice.h"
#include "Valp_slice___024root.h"

enum Op { LOAD = 0, STORE = 1, LR = 2, SC = 3, AMO = 4, CBO_CLEAN = 5, CBO_FLUSH = 6, CBO_INVAL = 7 };
enum Amo { SWAP = 0, ADD, XOR, AND, OR, MIN, MAX, MINU, MAXU };
enum Space { MEM = 0, SCRATCH = 1, SLICE_REG = 2 };

struct Req {
  int op = LOAD;
  int amo = 0;
  int size = 3;
  int space = MEM;
  uint32_t addr = 0;
  uint64_t wdata = 0;
  bool wpoison = false;
  int src = 0;  // {mesh, id}
};

struct Rsp {
  int dst = 0;
  bool ack = false;
  int tag = 0;
  uint64_t data = 0;
  bool poison = false;
  bool err = false;
  bool missed = false;
};

struct Expect {
  int id = 0;
  Req req;
  Rsp rsp;
  bool check_data = true;
  // expected missed bit, open where the line's presence is unknown
  SlicePresence::Outcome missed = SlicePresence::kHit;
  bool settled_hit = false;
  bool missed_seen = false;
  bool walks = false;
  uint64_t accept_cycle = 0;
  uint64_t rsp_cycle = 0;
  bool done = false;
};

struct RawWord {
  uint64_t data;
  uint8_t check;
};

struct Word {
  uint64_t data;
  bool poison;
};

struct MemOp {
  bool we;
  uint32_t row;
  int id;
  RawWord words[4];
  uint64_t ready;
};

// independent (72,64) code: data bit i takes the i-th byte of weight 3, then weight 5
struct Ecc {
  uint8_t col[64];
  Ecc();
  uint8_t check(uint64_t d) const;
  RawWord encode(uint64_t d, bool poison) const;
  // returns 0 clean, 1 corrected, 2 uncorrectable, 3 poison
  int decode(RawWord w, uint64_t &d) const;
};

class SliceTb {
 public:
  explicit SliceTb(uint32_t seed);
  ~SliceTb();

  // bench control
  void reset();
  void step();
  void idle(int n);
  bool drain(int limit = 20000);
  int issue(const Req &r, bool kill = false);
  const Expect &result(int id) const { return *expects_.at(id); }
  bool quiet();
  void dump();
  bool poison_next = false;
  void forget_line(uint32_t offset);

  // memory contents
  void preload_line(uint32_t offset);
  void bank_flip(uint32_t offset, int bit);
  RawWord bank_raw(uint32_t offset);
  Word logical(uint32_t offset);
  bool bank_matches(uint32_t offset);

  // checks
  void fail(const std::string &msg);
  void expect_true(bool cond, const std::string &msg) {
    if (!cond) fail(msg);
  }
  int errors() const { return errors_; }

  // knobs
  int rsp_ready_pct = 100;
  int mreq_ready_pct = 100;
  int mem_delay_min = 2;
  int mem_delay_max = 6;
  int write_ack_extra = 0;
  bool hold_writes = false;
  unsigned held_banks = 0xFF;  // banks whose writes hold_writes holds
  int k_target = 0;
  int k_scratch = 0;
  int slice_id = 0;

  // error pulses seen
  int corrected = 0;
  int uncorrected = 0;
  int tag_errors = 0;

  // bank activity
  std::vector<uint64_t> write_ack_cycles;
  std::map<uint32_t, uint64_t> last_write_ack;  // line -> cycle

  uint64_t cycle = 0;
  std::unique_ptr<Valp_slice> top;
  Ecc ecc;
  std::mt19937_64 rng;
  SlicePresence presence;

  // tag injection through the public tag copies
  void tag_flip(int set, int way, int copy, int bit);
  bool tag_valid(int set, int way);
  bool tag_dirty(int set, int way);
  // data-way ram injection through the public macro storage, bit of the 288-bit row
  void ram_flip(int way, int row, int bit);
  uint64_t ram_read(int way, int row, int col);
  int walker_set() { return int(top->rootp->alp_slice__DOT__walk_set); }
  bool walker_busy() { return top->rootp->alp_slice__DOT__walk_busy; }

  std::string test_name;

  // path counters, printed with +stats
  std::map<std::string, uint64_t> stats;

  // reads of the first row of each line since reset
  std::map<uint32_t, int> line_reads;

  // called once a cycle before the clock edge, with the inputs of the cycle applied
  std::function<void()> probe;

 private:
  void apply(Expect &e);
  VlUnpacked<QData, 128> &ram_col(int way, int col);
  void on_response(const Rsp &r);
  void mem_cycle();
  RawWord &raw_ref(uint32_t widx);
  Word &word_ref(uint32_t widx);
  uint32_t key_of(const Req &r) const;

  std::unordered_map<uint32_t, RawWord> bank_;
  std::unordered_map<uint32_t, Word> ref_;
  Word scratch_[8][512];
  std::deque<MemOp> bank_q_[8];
  std::map<int, std::unique_ptr<Expect>> expects_;
  std::vector<Expect *> outstanding_;
  int next_id_ = 0;
  int next_tag_ = 0;
  int kill_next_ = 0;
  bool rq_pass_popped_ = false;
  int errors_ = 0;

  // reservations
  bool resv_valid_[32] = {};
  uint32_t resv_key_[32] = {};
  bool mesh_valid_[4] = {};
  int mesh_id_[4] = {};
  uint32_t mesh_key_[4] = {};
  uint64_t mesh_expire_[4] = {};
};
