#include "alp_rt.h"

#define CHAIN 64
#define STRIDE 8

// results: cycles for CHAIN dependent loads, then the rdcycle overhead, per kind
enum { R_LOCAL, R_REMOTE = 2, R_MISS = 4, R_COUNT = 6 };

static uint64_t local_chain[CHAIN] __attribute__((aligned(64)));
static uint64_t remote_chain[CHAIN] __attribute__((aligned(64)));

// every element on a line of its own, flushed before the chase so that every load misses
static uint64_t miss_chain[CHAIN * STRIDE] __attribute__((aligned(64)));

static void link(uint64_t *chain, unsigned tag, unsigned stride) {
  uint64_t *c = alp_tag(chain, tag);
  for (unsigned i = 0; i < CHAIN; i++) c[i * stride] = (uint64_t)(uintptr_t)&c[((i + 1) % CHAIN) * stride];
}

#define LD1 "ld %0, 0(%0)\n"
#define LD8 LD1 LD1 LD1 LD1 LD1 LD1 LD1 LD1
#define LD64 LD8 LD8 LD8 LD8 LD8 LD8 LD8 LD8

static uint64_t chase(uint64_t p, uint64_t *overhead) {
  uint64_t start, end;
  *overhead = alp_rdcycle_cost();
  __asm__ volatile(
      "rdcycle %1\n" LD64
      "addi %2, %0, 0\n"
      "rdcycle %2\n"
      : "+r"(p), "=&r"(start), "=&r"(end)
      :
      : "memory");
  return end - start;
}

int alp_main(unsigned tid) {
  if (tid != 0) return 0;
  uint64_t overhead;

  // local hits: the chain is read once to bring it into the own slice
  link(local_chain, ALP_PTAG_PRIVATE, 1);
  chase((uint64_t)(uintptr_t)local_chain, &overhead);
  alp_result(R_LOCAL, chase((uint64_t)(uintptr_t)local_chain, &overhead));
  alp_result(R_LOCAL + 1, overhead);

  // remote hits in slice 1, which belongs to quad 1
  link(remote_chain, ALP_PTAG_SLICE(1), 1);
  uint64_t remote = (uint64_t)(uintptr_t)alp_tag(remote_chain, ALP_PTAG_SLICE(1));
  chase(remote, &overhead);
  alp_result(R_REMOTE, chase(remote, &overhead));
  alp_result(R_REMOTE + 1, overhead);

  // misses to the own bank
  uint64_t *m = alp_tag(miss_chain, ALP_PTAG_PRIVATE);
  for (unsigned i = 0; i < CHAIN; i++) m[i * STRIDE] = (uint64_t)(uintptr_t)&m[((i + 1) % CHAIN) * STRIDE];
  alp_flush_range(m, sizeof(miss_chain));
  alp_result(R_MISS, chase((uint64_t)(uintptr_t)m, &overhead));
  alp_result(R_MISS + 1, overhead);
  return 0;
}
