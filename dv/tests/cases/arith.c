#include "alp_rt.h"
#include "arith_model.h"

// Carry sweeps and random operands through the multiplier and the FPU pipe's add on every
// thread, each result checked against the integer models of arith_model.h.

#ifndef ARITH_RANDOM
#define ARITH_RANDOM 128
#endif

enum { R_PRODUCTS, R_SUMS, R_ERRORS, R_FIRST_CASE, R_FIRST_A, R_FIRST_B, R_FIRST_C, R_FIRST_GOT, R_FIRST_WANT, R_CYCLES };

// case numbers: group in bits 23:20, the case's index below, details of a failure above
enum { G_MUL_CHAIN = 1, G_MUL_ONES, G_MUL_RANDOM, G_ADD_DISTANCE, G_ADD_TRAILING, G_FUSED_RUNS, G_FP_RANDOM };

#define FAR_FIRST 0x0123456789ABCDEFull
#define FAR_SECOND 0x1111111111111111ull

struct tally {
  uint64_t products, sums, errors;
  uint64_t first[6];
} __attribute__((aligned(64)));

// written and read through a shared tag, because the default tag keeps a copy per quad
static struct tally tallies[ALP_THREADS];
// The model's calls nest deeper than the runtime's 1 KB stack per thread, so the sweeps run on
// stacks of their own.
static uint64_t sweep_stacks[ALP_THREADS][512] __attribute__((aligned(64)));
static uint64_t far_words[8] __attribute__((aligned(64)));

struct share {
  unsigned rank, threads, variant, mode;
  struct tally tally;
  const volatile uint64_t *far;
};

// a thread takes every threads-th case of a sweep, starting at its rank
#define FOR_MINE(s, i, count) for (unsigned i = (s)->rank; i < (unsigned)(count); i += (s)->threads)

static unsigned cycle_count(unsigned *counter, unsigned limit) {
  unsigned n = *counter;
  *counter = n + 1 == limit ? 0 : n + 1;
  return n;
}

// random bits of a case from its group and index, by xorshift rounds
static uint64_t mix(uint64_t key) {
  uint64_t x = key ^ 0x9E3779B97F4A7C15ull;
  for (unsigned r = 0; r < 3; r++) {
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    x += 0xD1B54A32D192ED03ull;
  }
  return x;
}

static uint64_t ones(unsigned k) { return k >= 64 ? ~0ull : (1ull << k) - 1; }

// a value below limit from the bits under mask, mask + 1 at least limit
static unsigned draw(uint64_t *bits, unsigned limit, unsigned mask, unsigned width) {
  for (;;) {
    unsigned v = (unsigned)*bits & mask;
    *bits = (*bits >> width) | (*bits << (64 - width));
    if (v < limit) return v;
    *bits = mix(*bits);
  }
}

static void record(struct share *s, uint64_t id, uint64_t a, uint64_t b, uint64_t c, uint64_t got,
                   uint64_t want) {
  struct tally *t = &s->tally;
  if (t->errors++ != 0) return;
  t->first[0] = id;
  t->first[1] = a;
  t->first[2] = b;
  t->first[3] = c;
  t->first[4] = got;
  t->first[5] = want;
}

// multiplies

static __attribute__((noinline)) void dut_mul_stream(uint64_t a, uint64_t b, uint64_t *r) {
  __asm__ volatile(
      "mul %0, %5, %6\n"
      "mulh %1, %5, %6\n"
      "mulhsu %2, %5, %6\n"
      "mulhu %3, %5, %6\n"
      "mulw %4, %5, %6\n"
      : "=&r"(r[0]), "=&r"(r[1]), "=&r"(r[2]), "=&r"(r[3]), "=&r"(r[4])
      : "r"(a), "r"(b));
}

// two loads from another quad's slice answer while the products take the same write port
static __attribute__((noinline)) void dut_mul_loads(uint64_t a, uint64_t b, const volatile uint64_t *far,
                                                    uint64_t *r) {
  uint64_t first, second;
  __asm__ volatile(
      "ld %5, 0(%9)\n"
      "mulhu %3, %7, %8\n"
      "ld %6, 8(%9)\n"
      "mul %0, %7, %8\n"
      "mulw %4, %7, %8\n"
      "mulh %1, %7, %8\n"
      "add %5, %5, %6\n"
      "mulhsu %2, %7, %8\n"
      "add %5, %5, %0\n"
      "sub %5, %5, %0\n"
      : "=&r"(r[0]), "=&r"(r[1]), "=&r"(r[2]), "=&r"(r[3]), "=&r"(r[4]), "=&r"(first), "=&r"(second)
      : "r"(a), "r"(b), "r"(far)
      : "memory");
  r[5] = first;
}

// each product feeds the next multiply as it is written
static __attribute__((noinline)) void dut_mul_chain(uint64_t a, uint64_t b, uint64_t *r) {
  __asm__ volatile(
      "mulhsu %0, %5, %6\n"
      "mul %1, %0, %6\n"
      "mulh %2, %1, %5\n"
      "mulw %3, %2, %1\n"
      "mulhu %4, %3, %5\n"
      : "=&r"(r[0]), "=&r"(r[1]), "=&r"(r[2]), "=&r"(r[3]), "=&r"(r[4])
      : "r"(a), "r"(b));
}

static void check_mul(struct share *s, uint64_t id, uint64_t a, uint64_t b) {
  uint64_t got[6], want[5], forms[5];
  unsigned variant = cycle_count(&s->variant, 4);
  if (variant == 0) {
    dut_mul_stream(a, b, got);
  } else if (variant == 1) {
    dut_mul_loads(a, b, s->far, got);
    if (got[5] != FAR_FIRST + FAR_SECOND) record(s, id | 0xFull << 24, a, b, 0, got[5], FAR_FIRST + FAR_SECOND);
  } else if (variant == 2) {
    dut_mul_chain(a, b, got);
  } else {
    dut_mul_stream(b, a, got);
  }

  if (variant == 2) {
    ref_mul_forms(a, b, forms);
    want[0] = forms[REF_MULHSU];
    ref_mul_forms(want[0], b, forms);
    want[1] = forms[REF_MUL];
    ref_mul_forms(want[1], a, forms);
    want[2] = forms[REF_MULH];
    ref_mul_forms(want[2], want[1], forms);
    want[3] = forms[REF_MULW];
    ref_mul_forms(want[3], a, forms);
    want[4] = forms[REF_MULHU];
  } else {
    ref_mul_forms(variant == 3 ? b : a, variant == 3 ? a : b, want);
  }

  for (unsigned f = 0; f < 5; f++) {
    s->tally.products++;
    if (got[f] != want[f]) record(s, id | (uint64_t)(variant << 4 | f) << 24, a, b, 0, got[f], want[f]);
  }
}

static uint64_t negate_if(uint64_t x, unsigned negate) { return negate ? ~x + 1 : x; }

static void mul_sweeps(struct share *s) {
  // (2^k - 1)(2^j + 1) carries from bit j to bit k + j, in every sign
  FOR_MINE(s, i, 127 << 2) {
    unsigned end = 1 + (i >> 2), k = (end + 1) >> 1, j = end - k;
    uint64_t x = ones(k), y = (j < 64 ? 1ull << j : 0) + 1;
    check_mul(s, (uint64_t)G_MUL_CHAIN << 20 | i, negate_if(x, i & 1), negate_if(y, i & 2));
  }

  // 2^k - 1 beside 1 and beside itself
  FOR_MINE(s, i, 65 << 3) {
    uint64_t x = ones(i >> 3), y = i & 4 ? x : 1;
    check_mul(s, (uint64_t)G_MUL_ONES << 20 | i, negate_if(x, i & 1), negate_if(y, i & 2));
  }

  // random operands, some of them runs of ones
  FOR_MINE(s, i, ARITH_RANDOM) {
    uint64_t bits = mix((uint64_t)G_MUL_RANDOM << 32 | i);
    uint64_t a = mix(bits), b = mix(bits + 1);
    if ((i & 3) == 1) a = ones(draw(&bits, 65, 127, 7)) << draw(&bits, 64, 63, 6);
    if ((i & 3) == 2) b = ~(ones(draw(&bits, 65, 127, 7)) << draw(&bits, 64, 63, 6));
    check_mul(s, (uint64_t)G_MUL_RANDOM << 20 | i, a, b);
  }
}

// FADD, FSUB and the fused forms in every rounding mode; operands go in and out as raw bits

#define FP_ADD(name, insn, rm)                                                        \
  static uint64_t name(uint64_t a, uint64_t b, uint64_t c, unsigned *flags) {         \
    uint64_t r, f;                                                                    \
    (void)c;                                                                          \
    __asm__ volatile("fmv.d.x ft0, %2\n"                                              \
                     "fmv.d.x ft1, %3\n"                                              \
                     "fsflags zero\n" insn " ft2, ft0, ft1, " rm "\n"                \
                     "fmv.x.d %0, ft2\n"                                              \
                     "frflags %1\n"                                                   \
                     : "=r"(r), "=r"(f)                                               \
                     : "r"(a), "r"(b)                                                 \
                     : "ft0", "ft1", "ft2");                                          \
    *flags = (unsigned)f;                                                             \
    return r;                                                                         \
  }

#define FP_FUSED(name, insn, rm)                                                      \
  static uint64_t name(uint64_t a, uint64_t b, uint64_t c, unsigned *flags) {         \
    uint64_t r, f;                                                                    \
    __asm__ volatile("fmv.d.x ft0, %2\n"                                              \
                     "fmv.d.x ft1, %3\n"                                              \
                     "fmv.d.x ft3, %4\n"                                              \
                     "fsflags zero\n" insn " ft2, ft0, ft1, ft3, " rm "\n"           \
                     "fmv.x.d %0, ft2\n"                                              \
                     "frflags %1\n"                                                   \
                     : "=r"(r), "=r"(f)                                               \
                     : "r"(a), "r"(b), "r"(c)                                         \
                     : "ft0", "ft1", "ft2", "ft3");                                   \
    *flags = (unsigned)f;                                                             \
    return r;                                                                         \
  }

#define MODES(kind, name, insn)                                                                \
  kind(name##_rne, insn, "rne") kind(name##_rtz, insn, "rtz") kind(name##_rdn, insn, "rdn") \
      kind(name##_rup, insn, "rup") kind(name##_rmm, insn, "rmm")
#define ROW(name) {name##_rne, name##_rtz, name##_rdn, name##_rup, name##_rmm}

MODES(FP_ADD, fadd_s, "fadd.s")
MODES(FP_ADD, fsub_s, "fsub.s")
MODES(FP_FUSED, fmadd_s, "fmadd.s")
MODES(FP_FUSED, fmsub_s, "fmsub.s")
MODES(FP_FUSED, fnmsub_s, "fnmsub.s")
MODES(FP_FUSED, fnmadd_s, "fnmadd.s")
MODES(FP_ADD, fadd_d, "fadd.d")
MODES(FP_ADD, fsub_d, "fsub.d")
MODES(FP_FUSED, fmadd_d, "fmadd.d")
MODES(FP_FUSED, fmsub_d, "fmsub.d")
MODES(FP_FUSED, fnmsub_d, "fnmsub.d")
MODES(FP_FUSED, fnmadd_d, "fnmadd.d")

typedef uint64_t (*dut_fp_fn)(uint64_t, uint64_t, uint64_t, unsigned *);

static const dut_fp_fn dut_fp[2][6][5] = {
    {ROW(fadd_s), ROW(fsub_s), ROW(fmadd_s), ROW(fmsub_s), ROW(fnmsub_s), ROW(fnmadd_s)},
    {ROW(fadd_d), ROW(fsub_d), ROW(fmadd_d), ROW(fmsub_d), ROW(fnmsub_d), ROW(fnmadd_d)},
};

static void check_fp(struct share *s, uint64_t id, int dbl, int op, uint64_t a, uint64_t b, uint64_t c) {
  int rm = (int)cycle_count(&s->mode, 5);
  unsigned got_flags, want_flags;
  uint64_t got = dut_fp[dbl][op][rm](a, b, c, &got_flags);
  uint64_t want = ref_fp(dbl, op, a, b, c, rm, &want_flags);
  s->tally.sums++;
  if (got != want || got_flags != want_flags) {
    uint64_t detail = (uint64_t)(dbl << 7 | op << 4 | rm) << 40 | (uint64_t)(got_flags << 8 | want_flags) << 24;
    record(s, id | detail, a, b, c, got, want);
  }
}

// sign * sig * 2^lsb, sig a normal significand with its leading one at bit precision - 1
static uint64_t fp_bits(int dbl, unsigned sign, int lsb, uint64_t sig) {
  const struct ref_format *f = dbl ? &ref_double : &ref_single;
  const int fraction_bits = f->precision - 1;
  uint64_t biased = (uint64_t)(lsb + f->bias + fraction_bits);
  return ref_pack(f, (int)sign, biased, sig & ones((unsigned)fraction_bits));
}

static uint64_t fp_one(int dbl) { return fp_bits(dbl, 0, dbl ? -52 : -23, dbl ? 1ull << 52 : 1ull << 23); }

// a and b with b's top distance places below a's; the fused forms take a * 1.0 + b
static void check_pair(struct share *s, uint64_t id, int dbl, int op, unsigned signs, uint64_t a_sig,
                       uint64_t b_sig, int distance) {
  const int lsb = dbl ? -51 : -22;
  uint64_t a = fp_bits(dbl, signs & 1, lsb, a_sig), b = fp_bits(dbl, signs >> 1 & 1, lsb - distance, b_sig);
  if (op >= REF_FMADD)
    check_fp(s, id, dbl, op, a, fp_one(dbl), b);
  else
    check_fp(s, id, dbl, op, a, b, 0);
}

static uint64_t run_significand(uint64_t *bits, unsigned p) {
  uint64_t sig = 1ull << (p - 1);
  unsigned runs = 1 + draw(bits, 3, 3, 2);
  for (unsigned r = 0; r < runs; r++) sig |= ones(1 + draw(bits, p - 1, 63, 6)) << draw(bits, p - 1, 63, 6);
  return sig & ones(p);
}

#define SHAPES(one, all)                                                                                 \
  {{(one), (all)}, {(all), (one)}, {(all), (all)}, {(one), (one)}, {(one) + 1, (all)}, {(all), (one) + 1}, \
   {(one) + 1, (one)}, {(one), (one) + 1}}

static const uint64_t shapes[2][8][2] = {SHAPES(1ull << 23, (1ull << 24) - 1), SHAPES(1ull << 52, (1ull << 53) - 1)};

static void fp_sweeps(struct share *s, int dbl) {
  const unsigned p = dbl ? 53 : 24;
  const uint64_t one = 1ull << (p - 1);
  const int low = -(int)(2 * p + 8), high = (int)(3 * p + 8);
  const uint64_t tag = (uint64_t)dbl << 19;

  // every distance between the significands, added and subtracted, the shapes and sign pairs
  // taken in turn
  FOR_MINE(s, i, (high - low + 1) << 1) {
    unsigned shape = (i >> 1) & 7, signs = (i + (i >> 3)) & 3;
    check_pair(s, (uint64_t)G_ADD_DISTANCE << 20 | tag | i, dbl, (int)(i & 1), signs, shapes[dbl][shape][0],
               shapes[dbl][shape][1], low + (int)(i >> 1));
  }

  // k trailing ones against a one at and around the lowest of them, in both orders
  FOR_MINE(s, i, p << 3) {
    unsigned k = i >> 3, signs = (i >> 1) & 3;
    int distance = (int)p - 2 + (int)(i >> 1 & 3);
    if (i & 1)
      check_pair(s, (uint64_t)G_ADD_TRAILING << 20 | tag | i, dbl, (int)(i >> 2 & 1), signs, one, one | ones(k),
                 -distance);
    else
      check_pair(s, (uint64_t)G_ADD_TRAILING << 20 | tag | i, dbl, (int)(i >> 2 & 1), signs, one | ones(k), one,
                 distance);
  }

  // products (2^u + 1)(2^v - 1) with ones at [0, v) and [u, u + v), and a one at a run's start
  FOR_MINE(s, i, (p - 1) << 2) {
    unsigned u = 1 + (i >> 2), v = i & 2 ? u : (u + 1) >> 1;
    uint64_t bits = mix((uint64_t)G_FUSED_RUNS << 32 | tag | i);
    int lsb = (int)(p - 1 - u) + (int)(p - v) - 2 * (int)(p - 1);
    int place = i & 1 ? lsb + (int)u : lsb;
    uint64_t a = fp_bits(dbl, bits & 1, -(int)(p - 1), ((1ull << u) + 1) << (p - 1 - u));
    uint64_t b = fp_bits(dbl, bits >> 1 & 1, -(int)(p - 1), ((1ull << v) - 1) << (p - v));
    uint64_t c = fp_bits(dbl, bits >> 2 & 1, place - (int)(p - 1), one);
    check_fp(s, (uint64_t)G_FUSED_RUNS << 20 | tag | i, dbl, REF_FMADD + (int)(bits >> 3 & 3), a, b, c);
  }

  // random runs of ones at random distances, through every operation
  FOR_MINE(s, i, ARITH_RANDOM) {
    uint64_t bits = mix((uint64_t)G_FP_RANDOM << 32 | tag | i);
    uint64_t a_sig = run_significand(&bits, p), b_sig = run_significand(&bits, p);
    int distance = low + (int)draw(&bits, (unsigned)(high - low + 1), 511, 9);
    unsigned signs = draw(&bits, 4, 3, 2);
    int op = (int)draw(&bits, 6, 7, 3);
    check_pair(s, (uint64_t)G_FP_RANDOM << 20 | tag | i, dbl, op, signs, a_sig, b_sig, distance);
  }
}

static void sweep(struct share *s) {
  mul_sweeps(s);
  fp_sweeps(s, 0);
  fp_sweeps(s, 1);
}

static void sweep_on_own_stack(struct share *s, uint64_t *top) {
  register struct share *argument __asm__("a0") = s;
  __asm__ volatile(
      "mv s1, sp\n"
      "mv sp, %1\n"
      "jalr %2\n"
      "mv sp, s1\n"
      : "+r"(argument)
      : "r"(top), "r"(sweep)
      : "s1", "ra", "t0", "t1", "t2", "t3", "t4", "t5", "t6", "a1", "a2", "a3", "a4", "a5", "a6", "a7", "ft0",
        "ft1", "ft2", "ft3", "ft4", "ft5", "ft6", "ft7", "ft8", "ft9", "ft10", "ft11", "fa0", "fa1", "fa2", "fa3",
        "fa4", "fa5", "fa6", "fa7", "memory");
}

int alp_main(unsigned tid) {
  struct share s;
  struct tally *shared = alp_tag(tallies, ALP_PTAG_ALL);
  uint64_t start = alp_rdcycle();
  s.rank = alp_rank(tid);
  s.threads = alp_num_threads();
  s.variant = s.rank & 3;
  s.mode = s.rank < 5 ? s.rank : 0;
  s.tally.products = s.tally.sums = s.tally.errors = 0;
  s.far = alp_tag(far_words, ALP_PTAG_SLICE(1));

  if (s.rank == 0) {
    volatile uint64_t *far = alp_tag(far_words, ALP_PTAG_SLICE(1));
    far[0] = FAR_FIRST;
    far[1] = FAR_SECOND;
    alp_fence();
  }
  alp_barrier(0);

  sweep_on_own_stack(&s, &sweep_stacks[tid][512]);

  shared[tid] = s.tally;
  alp_fence();
  alp_barrier(0);
  if (s.rank == 0) {
    uint64_t products = 0, sums = 0, errors = 0;
    const struct tally *first = 0;
    for (unsigned t = 0; t < ALP_THREADS; t++) {
      if (!(alp_thread_mask() >> t & 1)) continue;
      products += shared[t].products;
      sums += shared[t].sums;
      errors += shared[t].errors;
      if (!first && shared[t].errors) first = &shared[t];
    }
    alp_result(R_PRODUCTS, products);
    alp_result(R_SUMS, sums);
    alp_result(R_ERRORS, errors);
    for (unsigned i = 0; i < 6; i++) alp_result(R_FIRST_CASE + i, first ? first->first[i] : 0);
    alp_result(R_CYCLES, alp_rdcycle() - start);
  }
  return s.tally.errors != 0;
}
