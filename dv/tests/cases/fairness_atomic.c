#include "alp_rt.h"

#define SAMPLES 100
#define PROBE 31
#define TARGET 64
#define SETTLE 200

enum { MIX_AMO, MIX_AMO_STORE, MIX_LRSC, MIX_ONE_WORD, MIXES };
enum { R_OVERHEAD = MIXES, R_SAMPLES };

static uint64_t hot[ALP_MAX_THREADS][8] __attribute__((aligned(64)));
static uint64_t mix_flag[8] __attribute__((aligned(64)));
static uint64_t counter[8] __attribute__((aligned(64)));

// sixteen AMOs to the thread's own line, four in flight
static void amo(volatile uint64_t *line, uint64_t value) {
  __asm__ volatile(
      "addi t4, %0, 16\n"
      "addi t5, %0, 32\n"
      "addi t6, %0, 48\n"
      ".rept 4\n"
      "amoadd.d t0, %1, (%0)\n"
      "amoswap.d t1, %1, (t4)\n"
      "amoadd.d t2, %1, (t5)\n"
      "amoswap.d t3, %1, (t6)\n"
      ".endr\n"
      :
      : "r"(line), "r"(value)
      : "t0", "t1", "t2", "t3", "t4", "t5", "t6", "memory");
}

// AMOs alternating with stores
static void amo_store(volatile uint64_t *line, uint64_t value) {
  __asm__ volatile(
      "addi t4, %0, 16\n"
      "addi t5, %0, 32\n"
      "addi t6, %0, 48\n"
      ".rept 2\n"
      "amoadd.d t0, %1, (%0)\n"
      "sd %1, 8(%0)\n"
      "amoswap.d t1, %1, (t4)\n"
      "sd %1, 24(%0)\n"
      "amoadd.d t2, %1, (t5)\n"
      "sd %1, 40(%0)\n"
      "amoswap.d t3, %1, (t6)\n"
      "sd %1, 56(%0)\n"
      ".endr\n"
      :
      : "r"(line), "r"(value)
      : "t0", "t1", "t2", "t3", "t4", "t5", "t6", "memory");
}

// LR/SC pairs between AMOs and stores
static void lrsc(volatile uint64_t *line, uint64_t value) {
  __asm__ volatile(
      "addi t4, %0, 16\n"
      "addi t5, %0, 32\n"
      ".rept 4\n"
      "lr.d t0, (%0)\n"
      "sc.d t1, %1, (%0)\n"
      "amoadd.d t2, %1, (t4)\n"
      "amoswap.d t3, %1, (t5)\n"
      "sd %1, 56(%0)\n"
      ".endr\n"
      :
      : "r"(line), "r"(value)
      : "t0", "t1", "t2", "t3", "t4", "t5", "memory");
}

// AMOs of every thread to one word, as on a shared counter
static void one_word(volatile uint64_t *word, uint64_t value) {
  __asm__ volatile(
      ".rept 16\n"
      "amoadd.d t0, %1, (%0)\n"
      ".endr\n"
      :
      : "r"(word), "r"(value)
      : "t0", "memory");
}

static uint64_t worst_wait(volatile uint64_t *line, uint64_t overhead) {
  uint64_t worst = 0;
  for (unsigned s = 0; s < SAMPLES; s++) {
    uint64_t start, end, value;
    __asm__ volatile(
        "rdcycle %0\n"
        "ld %2, 0(%3)\n"
        "addi %2, %2, 1\n"
        "rdcycle %1\n"
        : "=&r"(start), "=&r"(end), "=&r"(value)
        : "r"(line)
        : "memory");
    uint64_t wait = end - start - overhead;
    if (wait > worst) worst = wait;
  }
  return worst;
}

// The fairness measurement of fairness.c with AMOs, AMOs and stores, and LR/SC as the
// traffic of the 31 other threads to their own lines of slice 0, and with AMOs of all of them
// to one word of slice 0. The one-word mix is judged by its performance target alone.
int alp_main(unsigned tid) {
  volatile uint64_t *line = alp_tag(&hot[tid][0], ALP_PTAG_SLICE(0));
  volatile uint64_t *mix = alp_tag(mix_flag, ALP_PTAG_SLICE(2));
  volatile uint64_t *word = alp_tag(counter, ALP_PTAG_SLICE(0));
  int errors = 0;
  line[0] = tid;
  if (tid == PROBE) *mix = MIX_AMO;
  alp_fence();
  alp_barrier(0);

  if (tid == PROBE) {
    uint64_t first, second;
    __asm__ volatile("rdcycle %0\nrdcycle %1\n" : "=r"(first), "=r"(second));
    uint64_t overhead = second - first;
    for (unsigned m = 0; m < MIXES; m++) {
      *mix = m;
      alp_fence();
      uint64_t settle = alp_rdcycle() + SETTLE;
      while (alp_rdcycle() < settle) {
      }
      uint64_t worst = worst_wait(line, overhead);
      alp_result(m, worst);
      if (worst > TARGET && m != MIX_ONE_WORD) errors |= 1 << m;
    }
    *mix = MIXES;
    alp_fence();
    alp_result(R_OVERHEAD, overhead);
    alp_result(R_SAMPLES, SAMPLES);
  } else {
    for (;;) {
      uint64_t m = *mix;
      if (m == MIX_AMO)
        amo(line, tid);
      else if (m == MIX_AMO_STORE)
        amo_store(line, tid);
      else if (m == MIX_LRSC)
        lrsc(line, tid);
      else if (m == MIX_ONE_WORD)
        one_word(word, tid);
      else
        break;
    }
  }
  alp_barrier(0);
  return errors;
}
