#include "alp_rt.h"

// quad 1 streams to slice 2, which belongs to quad 2
#define QUAD 1
#define SLICE 2
#define LINES 32
#define WORDS (LINES * 8)

// One request a cycle, less the start skew of the four threads and the last answers after
// the FENCE, which are a few dozen cycles against 1,024 requests. A path at one request every
// two cycles gives about 500.
#define MIN_RATE 900

enum { R_STORES, R_STORE_CYCLES, R_STORE_RATE, R_LOADS, R_LOAD_CYCLES, R_LOAD_RATE };

static uint64_t block[4][WORDS] __attribute__((aligned(64)));
static uint64_t stamps[4][8] __attribute__((aligned(64)));

// eight stores to one line per pass, so that the loop stays in the prefetch buffer
static void store_stream(volatile uint64_t *p, uint64_t value) {
  __asm__ volatile(
      "li t0, %2\n"
      "1:\n"
      "sd %1, 0(%0)\n"
      "sd %1, 8(%0)\n"
      "sd %1, 16(%0)\n"
      "sd %1, 24(%0)\n"
      "sd %1, 32(%0)\n"
      "sd %1, 40(%0)\n"
      "sd %1, 48(%0)\n"
      "sd %1, 56(%0)\n"
      "addi %0, %0, 64\n"
      "addi t0, t0, -1\n"
      "bnez t0, 1b\n"
      : "+r"(p)
      : "r"(value), "i"(LINES)
      : "t0", "memory");
}

// eight loads to four registers, so that four loads are in flight
static uint64_t load_stream(volatile uint64_t *p) {
  uint64_t sum;
  __asm__ volatile(
      "li t0, %2\n"
      "li %1, 0\n"
      "1:\n"
      "ld t1, 0(%0)\n"
      "ld t2, 8(%0)\n"
      "ld t3, 16(%0)\n"
      "ld t4, 24(%0)\n"
      "ld t1, 32(%0)\n"
      "ld t2, 40(%0)\n"
      "ld t3, 48(%0)\n"
      "ld t4, 56(%0)\n"
      "addi %0, %0, 64\n"
      "addi t0, t0, -1\n"
      "bnez t0, 1b\n"
      "add %1, t1, t2\n"
      "add %1, %1, t3\n"
      "add %1, %1, t4\n"
      : "+r"(p), "=&r"(sum)
      : "i"(LINES)
      : "t0", "t1", "t2", "t3", "t4", "memory");
  return sum;
}

static void stamp(volatile uint64_t *s, unsigned slot, uint64_t start) {
  uint64_t end = alp_rdcycle();
  s[2 * slot] = start;
  s[2 * slot + 1] = end;
}

// requests per 1000 cycles from the first start to the last end over the four threads
static uint64_t report(unsigned slot, unsigned index) {
  uint64_t first = ~0ull, last = 0;
  for (unsigned j = 0; j < 4; j++) {
    volatile uint64_t *s = alp_tag(stamps[j], ALP_PTAG_SLICE(3));
    if (s[2 * slot] < first) first = s[2 * slot];
    if (s[2 * slot + 1] > last) last = s[2 * slot + 1];
  }
  uint64_t requests = 4ull * WORDS;
  uint64_t rate = requests * 1000 / (last - first);
  alp_result(index, requests);
  alp_result(index + 1, last - first);
  alp_result(index + 2, rate);
  return rate;
}

int alp_main(unsigned tid) {
  int mine = (tid / 4 == QUAD);
  unsigned j = tid % 4;
  volatile uint64_t *p = alp_tag(block[j], ALP_PTAG_SLICE(SLICE));
  volatile uint64_t *s = alp_tag(stamps[j], ALP_PTAG_SLICE(3));
  int errors = 0;

  // first pass brings the lines into the slice and the code into the I-cache
  if (mine) {
    store_stream(p, 0);
    (void)load_stream(p);
    alp_fence();
  }
  alp_barrier(0);

  if (mine) {
    uint64_t start = alp_rdcycle();
    store_stream(p, tid + 1);
    alp_fence();
    stamp(s, 0, start);
  }
  alp_barrier(0);

  if (mine) {
    uint64_t start = alp_rdcycle();
    uint64_t sum = load_stream(p);
    alp_fence();
    stamp(s, 1, start);
    if (sum != 4 * (uint64_t)(tid + 1)) errors++;
  }
  alp_barrier(0);

  if (tid == 4 * QUAD) {
    if (report(0, R_STORES) < MIN_RATE) errors++;
    if (report(1, R_LOADS) < MIN_RATE) errors++;
  }
  return errors;
}
