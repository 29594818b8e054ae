#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Valp_thread_mul.h"
#include "verilated.h"

namespace {

using u128 = unsigned __int128;
using s128 = __int128;

enum Form { MUL, MULH, MULHSU, MULHU, MULW, FORMS };
const char* const kFormNames[FORMS] = {"mul", "mulh", "mulhsu", "mulhu", "mulw"};

struct Op {
  bool valid = false;
  Form form = MUL;
  uint64_t a = 0;
  uint64_t b = 0;
  unsigned group = 0;
};

uint64_t reference(Form form, uint64_t a, uint64_t b) {
  switch (form) {
    case MUL:
      return uint64_t(u128(a) * u128(b));
    case MULH:
      return uint64_t(u128(s128(int64_t(a)) * s128(int64_t(b))) >> 64);
    case MULHSU:
      return uint64_t(u128(s128(int64_t(a)) * s128(u128(b))) >> 64);
    case MULHU:
      return uint64_t((u128(a) * u128(b)) >> 64);
    default:
      return uint64_t(int64_t(int32_t(uint32_t(a) * uint32_t(b))));
  }
}

uint64_t ones(unsigned k) { return k >= 64 ? ~0ull : (1ull << k) - 1; }
uint64_t bit(unsigned k) { return k >= 64 ? 0 : 1ull << k; }

enum Group { CARRY, DIGITS, RANDOM, GROUPS };
const char* const kGroupNames[GROUPS] = {"carry sweep", "digit sweep", "random"};

// The product register shows the product of the multiply that left WB one cycle earlier. A
// hold keeps EX and MEM and sends a bubble to WB.
class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(int(seed));
    dut_ = std::make_unique<Valp_thread_mul>(context_.get());
    dut_->i_rst_n = 0;
    dut_->i_hold = 0;
    dut_->i_valid = 0;
    for (int i = 0; i < 4; i++) clock();
    dut_->i_rst_n = 1;
  }

  void offer(const Op& op) { queue_.push_back(op); }

  // drives the queue through the pipeline, with holds drawn at the given percentage and
  // bubbles between operations; a held multiply stays in EX as it does in the thread
  void run(unsigned hold_percent, unsigned bubble_percent, bool change_held) {
    size_t next = 0;
    unsigned hold_left = 0;
    while (next < queue_.size() || mem_.valid || wb_.valid) {
      Op ex;
      if (next < queue_.size() && (rng_() % 100) >= bubble_percent) ex = queue_[next];
      if (hold_left == 0 && (rng_() % 100) < hold_percent) hold_left = 1 + unsigned(rng_() % 4);
      const bool hold = hold_left > 0;
      if (hold_left) hold_left--;
      if (hold && change_held && ex.valid) {
        // the unit must ignore what EX offers while it is held
        dut_->i_a = rng_();
        dut_->i_b = rng_();
      }
      step(ex, hold, change_held);
      if (!hold && ex.valid) next++;
    }
    queue_.clear();
  }

  bool report() const {
    bool pass = errors_ == 0;
    std::printf("mul sweep: %" PRIu64 " cycles, %" PRIu64 " products checked, %" PRIu64 " held cycles, %" PRIu64
                " errors\n",
                cycles_, checks_, held_, errors_);
    for (unsigned g = 0; g < GROUPS; g++) {
      std::printf("  %-12s", kGroupNames[g]);
      for (unsigned f = 0; f < FORMS; f++) {
        std::printf(" %s %" PRIu64, kFormNames[f], per_form_[g][f]);
        if (per_form_[g][f] == 0) pass = false;
      }
      std::printf("\n");
    }
    if (held_ == 0) pass = false;
    return pass;
  }

 private:
  void clock() {
    dut_->i_clk = 0;
    dut_->eval();
    dut_->i_clk = 1;
    dut_->eval();
  }

  void step(const Op& ex, bool hold, bool change_held) {
    dut_->i_hold = hold;
    dut_->i_valid = ex.valid;
    dut_->i_funct3 = ex.form == MULW ? 0 : unsigned(ex.form);
    dut_->i_word = ex.form == MULW;
    if (!(hold && change_held && ex.valid)) {
      dut_->i_a = ex.valid ? ex.a : rng_();
      dut_->i_b = ex.valid ? ex.b : rng_();
    }
    clock();
    cycles_++;
    held_ += hold;

    const Op product = wb_;
    if (hold) {
      wb_ = Op();
    } else {
      wb_ = mem_;
      mem_ = ex;
    }
    if (!product.valid) return;

    checks_++;
    per_form_[product.group][product.form]++;
    const uint64_t expected = reference(product.form, product.a, product.b);
    if (dut_->o_result != expected) {
      if (errors_ < 12) {
        std::printf("FAIL %s %s a %016" PRIx64 " b %016" PRIx64 ": got %016" PRIx64 " expected %016" PRIx64
                    " (cycle %" PRIu64 ")\n",
                    kGroupNames[product.group], kFormNames[product.form], product.a, product.b,
                    uint64_t(dut_->o_result), expected, cycles_);
      }
      errors_++;
    }
  }

  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Valp_thread_mul> dut_;
  std::vector<Op> queue_;
  Op mem_, wb_;
  uint64_t cycles_ = 0, checks_ = 0, held_ = 0, errors_ = 0;
  uint64_t per_form_[GROUPS][FORMS] = {};
};

// every form, with the operands and their negations in both orders
void offer_signed(Bench& bench, uint64_t x, uint64_t y, unsigned group, bool both_orders) {
  const uint64_t xs[2] = {x, ~x + 1};
  const uint64_t ys[2] = {y, ~y + 1};
  for (unsigned f = 0; f < FORMS; f++) {
    for (unsigned s = 0; s < 4; s++) {
      const uint64_t a = xs[s & 1], b = ys[s >> 1];
      bench.offer({true, Form(f), a, b, group});
      if (both_orders) bench.offer({true, Form(f), b, a, group});
    }
  }
}

uint64_t run_value(std::mt19937_64& rng) {
  const unsigned length = 1 + unsigned(rng() % 64);
  const unsigned position = unsigned(rng() % 64);
  uint64_t v = ones(length) << position;
  if (rng() % 3 == 0) v |= ones(1 + unsigned(rng() % 64)) << unsigned(rng() % 64);
  return v;
}

uint64_t random_operand(std::mt19937_64& rng) {
  static const uint64_t edges[] = {0, 1, 2, ~0ull, ~0ull - 1, 1ull << 63, (1ull << 63) - 1, (1ull << 63) + 1,
                                   0xFFFFFFFFull, 0x80000000ull, 0x7FFFFFFFull, 0xFFFFFFFF80000000ull};
  switch (rng() % 8) {
    case 0:
      return edges[rng() % (sizeof(edges) / sizeof(edges[0]))];
    case 1:
    case 2:
      return run_value(rng);
    case 3:
      return ~run_value(rng);
    case 4:
      return rng() & (0xFFFFull << (16 * (rng() % 4)));
    default:
      return rng();
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  uint64_t random_ops = 400000;
  for (int i = 1; i < argc; i++) {
    const std::string a = argv[i];
    if (a.rfind("+seed=", 0) == 0) seed = std::strtoull(a.c_str() + 6, nullptr, 0);
    if (a.rfind("+random=", 0) == 0) random_ops = std::strtoull(a.c_str() + 8, nullptr, 0);
  }
  Bench bench(seed);
  std::mt19937_64 rng(seed * 0x9E3779B97F4A7C15ull + 11);

  // carry chains: (2^k - 1)(2^j + 1) carries from bit j to bit k + j, and the other
  // families end their chains or their single bits at every position of both halves
  for (unsigned k = 0; k <= 64; k++) {
    for (unsigned j = 0; j <= 64; j++) {
      offer_signed(bench, ones(k), bit(j) + 1, CARRY, true);
      offer_signed(bench, ones(k), ones(j), CARRY, false);
      offer_signed(bench, bit(k), bit(j), CARRY, false);
    }
    bench.run(20, 10, k % 2);
  }
  for (unsigned k = 0; k <= 64; k++) {
    offer_signed(bench, ones(k), 1, CARRY, true);
    offer_signed(bench, ones(k) << (64 - k), ones(k) << (64 - k), CARRY, false);
  }
  bench.run(20, 10, false);

  // every 16-bit digit from a set of edge values, against random partners from the same set
  static const uint64_t digits[] = {0x0000, 0x0001, 0x7FFF, 0x8000, 0xFFFF, 0xFFFE};
  const unsigned n = sizeof(digits) / sizeof(digits[0]);
  const unsigned values = n * n * n * n;
  auto digit_value = [&](unsigned i) {
    return digits[i % n] | digits[(i / n) % n] << 16 | digits[(i / (n * n)) % n] << 32 |
           digits[(i / (n * n * n)) % n] << 48;
  };
  for (unsigned i = 0; i < values; i++) {
    for (unsigned p = 0; p < 4; p++) {
      const uint64_t a = digit_value(i), b = digit_value(unsigned(rng() % values));
      for (unsigned f = 0; f < FORMS; f++) bench.offer({true, Form(f), a, b, DIGITS});
    }
    if (i % 64 == 63) bench.run(20, 10, i % 128 == 127);
  }
  bench.run(20, 10, false);

  // random stream, word forms with random upper halves
  for (uint64_t i = 0; i < random_ops; i++) {
    Op op{true, Form(rng() % FORMS), random_operand(rng), random_operand(rng), RANDOM};
    bench.offer(op);
    if (i % 4096 == 4095) bench.run(unsigned(rng() % 40), unsigned(rng() % 30), i % 8192 == 8191);
  }
  bench.run(25, 15, true);

  const bool pass = bench.report();
  std::printf("%s: mul sweep\n", pass ? "PASS" : "FAIL");
  return pass ? 0 : 1;
}
