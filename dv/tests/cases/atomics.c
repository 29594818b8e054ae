#include "alp_rt.h"

#define ITERS 8

// one 64-bit and one 32-bit counter per kind, on lines that every thread hits
struct counters {
  uint64_t d[9];
  uint64_t lrsc_d;
  uint32_t w[9];
  uint32_t lrsc_w;
  uint64_t swap_check[2];
};

enum { K_SWAP, K_ADD, K_XOR, K_AND, K_OR, K_MIN, K_MAX, K_MINU, K_MAXU };

static struct counters counters __attribute__((aligned(64)));
static const uint64_t initial_d[9] = {0, 0, 0, ~0ull, 0, 0x7fffffffffffffffull, 0x8000000000000000ull, ~0ull, 0};
static const uint32_t initial_w[9] = {0, 0, 0, ~0u, 0, 0x7fffffffu, 0x80000000u, ~0u, 0};
static uint64_t swapped[ALP_MAX_THREADS][ITERS] __attribute__((aligned(64)));

ALP_REGION(counters, ALP_PTAG_ALL);

#define AMO_D(op, p, v)                                                               \
  ({                                                                                  \
    uint64_t r_;                                                                      \
    __asm__ volatile(op ".d %0, %2, (%1)" : "=r"(r_) : "r"(p), "r"(v) : "memory"); \
    r_;                                                                               \
  })
#define AMO_W(op, p, v)                                                               \
  ({                                                                                  \
    uint64_t r_;                                                                      \
    __asm__ volatile(op ".w %0, %2, (%1)" : "=r"(r_) : "r"(p), "r"(v) : "memory"); \
    r_;                                                                               \
  })

static uint64_t mix(uint64_t x) {
  x ^= x >> 31;
  x *= 0x7fb5d329728ea185ull;
  x ^= x >> 27;
  x *= 0x81dadef4bc2dd44dull;
  x ^= x >> 33;
  return x;
}

int alp_main(unsigned tid) {
  struct counters *c = alp_tag(&counters, ALP_PTAG_ALL);
  uint64_t *mine = alp_tag(&swapped[tid][0], ALP_PTAG_ALL);
  if (alp_rank(tid) == 0) {
    for (unsigned k = 0; k < 9; k++) {
      c->d[k] = initial_d[k];
      c->w[k] = initial_w[k];
    }
  }
  alp_barrier(0);
  for (unsigned k = 0; k < ITERS; k++) {
    uint64_t v = mix((uint64_t)tid << 8 | k);
    int64_t w = (int32_t)v;
    mine[k] = AMO_D("amoswap", &c->d[K_SWAP], v);
    AMO_D("amoadd", &c->d[K_ADD], v);
    AMO_D("amoxor", &c->d[K_XOR], v);
    AMO_D("amoand", &c->d[K_AND], v | 0xffff0000ffff0000ull);
    AMO_D("amoor", &c->d[K_OR], v & 0x0000ffff0000ffffull);
    AMO_D("amomin", &c->d[K_MIN], v);
    AMO_D("amomax", &c->d[K_MAX], v);
    AMO_D("amominu", &c->d[K_MINU], v);
    AMO_D("amomaxu", &c->d[K_MAXU], v);
    AMO_W("amoswap", &c->w[K_SWAP], w);
    AMO_W("amoadd", &c->w[K_ADD], w);
    AMO_W("amoxor", &c->w[K_XOR], w);
    AMO_W("amoand", &c->w[K_AND], w | 0xffff0000);
    AMO_W("amoor", &c->w[K_OR], w & 0x0000ffff);
    AMO_W("amomin", &c->w[K_MIN], w);
    AMO_W("amomax", &c->w[K_MAX], w);
    AMO_W("amominu", &c->w[K_MINU], w);
    AMO_W("amomaxu", &c->w[K_MAXU], w);

    // increments by LR/SC, retried until the SC succeeds
    uint64_t tmp, fail;
    __asm__ volatile(
        "1: lr.d %0, (%2)\n"
        "addi %0, %0, 1\n"
        "sc.d %1, %0, (%2)\n"
        "bnez %1, 1b\n"
        : "=&r"(tmp), "=&r"(fail)
        : "r"(&c->lrsc_d)
        : "memory");
    __asm__ volatile(
        "1: lr.w.aq %0, (%2)\n"
        "addiw %0, %0, 1\n"
        "sc.w.rl %1, %0, (%2)\n"
        "bnez %1, 1b\n"
        : "=&r"(tmp), "=&r"(fail)
        : "r"(&c->lrsc_w)
        : "memory");
  }
  alp_flush_range(mine, ITERS * sizeof(uint64_t));
  alp_barrier(0);

  // every value swapped in comes back out exactly once, or is the last one left
  int errors = 0;
  if (alp_rank(tid) == 0) {
    uint32_t mask = alp_thread_mask();
    uint64_t sum_out = c->d[K_SWAP], xor_out = c->d[K_SWAP];
    uint64_t sum_in = 0, xor_in = 0;
    for (unsigned t = 0; t < ALP_MAX_THREADS; t++) {
      if (!((mask >> t) & 1)) continue;
      uint64_t *r = alp_tag(&swapped[t][0], ALP_PTAG_ALL);
      for (unsigned k = 0; k < ITERS; k++) {
        uint64_t v = mix((uint64_t)t << 8 | k);
        sum_in += v;
        xor_in ^= v;
        sum_out += r[k];
        xor_out ^= r[k];
      }
    }
    if (sum_in != sum_out || xor_in != xor_out) errors++;
    c->swap_check[0] = sum_out;
    c->swap_check[1] = xor_out;
    alp_flush_range(c, sizeof(*c));
  }
  return errors;
}
