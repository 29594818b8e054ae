#include "alp_rt.h"

#define SAMPLES 100
#define PROBE 31
#define TARGET 64
#define SETTLE 200
#define SET_LINES 4
#define PAGE_WORDS 512
#define LINE_WORDS 8
#define GROUPS 4

enum { MIX_AMO, MIX_AMO_STORE, MIX_LRSC, MIX_ONE_WORD, MIX_WORD_DENSE, MIX_SET, MIXES };
enum { R_OVERHEAD = MIXES, R_SAMPLES, R_WORD_DENSE_AMOS, R_SET_AMOS };
enum { DENSE_MIXES = MIXES - MIX_WORD_DENSE };

// lines by their set in four pages of local memory, the probe's own line in set 36
enum {
  FLAG_SET = 3,
  COUNTER_SET = 4,
  HOT_SET = 5,
  ENTERED_SET = 37,
  RECORD_SET = 41,
  WORD_SET = 60,
  LINES_SET = 62,
};

static uint64_t pages[SET_LINES][PAGE_WORDS] __attribute__((aligned(4096)));

static uint64_t *set_line(unsigned page, unsigned set) { return &pages[page][set * LINE_WORDS]; }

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

// amoadd.d and amoswap.d back to back on one word, four in flight, until the mix changes. The
// flag is loaded at the top of each round and tested at its end, so that no AMO waits for it.
// Returns the sum of the old values that the swaps returned, and the rounds in *rounds.
static uint64_t dense(volatile uint64_t *word, volatile uint64_t *mix, uint64_t m, uint64_t add, uint64_t swap,
                      uint64_t *rounds) {
  uint64_t sum = 0, n = 0;
  __asm__ volatile(
      "li t1, 0\n"
      "li t3, 0\n"
      "1:\n"
      "ld t5, 0(%[mix])\n"
      ".rept " ALP_STR(GROUPS) "\n"
      "amoadd.d t0, %[add], (%[word])\n"
      "add %[sum], %[sum], t1\n"
      "amoswap.d t1, %[swap], (%[word])\n"
      "amoadd.d t2, %[add], (%[word])\n"
      "add %[sum], %[sum], t3\n"
      "amoswap.d t3, %[swap], (%[word])\n"
      ".endr\n"
      "addi %[n], %[n], 1\n"
      "beq t5, %[m], 1b\n"
      "add %[sum], %[sum], t1\n"
      "add %[sum], %[sum], t3\n"
      : [sum] "+&r"(sum), [n] "+&r"(n)
      : [word] "r"(word), [mix] "r"(mix), [m] "r"(m), [add] "r"(add), [swap] "r"(swap)
      : "t0", "t1", "t2", "t3", "t5", "memory");
  *rounds = n;
  return sum;
}

static uint64_t operand_add(unsigned tid) { return tid + 1; }
static uint64_t operand_swap(unsigned tid) { return (uint64_t)(tid + 1) << 32 | 0x5EED; }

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

// Each word that the dense mixes share must hold the sum of what every AMO added: an add its
// operand, a swap its value less the old value it returned.
static int dense_check(volatile uint64_t *const targets[DENSE_MIXES][SET_LINES], uint64_t amos[DENSE_MIXES]) {
  int errors = 0;
  for (unsigned d = 0; d < DENSE_MIXES; d++) {
    uint64_t expect[SET_LINES] = {0};
    amos[d] = 0;
    for (unsigned t = 0; t < PROBE; t++) {
      volatile uint64_t *r = alp_tag(set_line(0, RECORD_SET) + 4 * t + 2 * d, ALP_PTAG_SLICE(2));
      uint64_t amos_each = r[0] * GROUPS * 2;
      expect[d ? t % SET_LINES : 0] += amos_each * (operand_add(t) + operand_swap(t)) - r[1];
      amos[d] += 2 * amos_each;
    }
    for (unsigned k = 0; k < (d ? SET_LINES : 1); k++)
      if (*targets[d][k] != expect[k]) errors++;
  }
  return errors;
}

// The fairness measurement of fairness.c with AMOs, AMOs and stores, and LR/SC as the
// traffic of the 31 other threads to their own lines of slice 0, with AMOs of all of them to
// one word of slice 0, and with amoadd.d and amoswap.d back to back, first all to one word
// and then to one of four lines of one set. The last three mixes are judged by their
// performance targets alone.
int alp_main(unsigned tid) {
  volatile uint64_t *line = alp_tag(set_line(0, HOT_SET + tid), ALP_PTAG_SLICE(0));
  volatile uint64_t *mix = alp_tag(set_line(0, FLAG_SET), ALP_PTAG_SLICE(2));
  volatile uint64_t *word = alp_tag(set_line(0, COUNTER_SET), ALP_PTAG_SLICE(0));
  volatile uint64_t *in_mix = alp_tag(set_line(0, ENTERED_SET), ALP_PTAG_SLICE(2));
  int errors = 0;

  volatile uint64_t *targets[DENSE_MIXES][SET_LINES];
  for (unsigned k = 0; k < SET_LINES; k++) {
    targets[0][k] = alp_tag(set_line(0, WORD_SET), ALP_PTAG_SLICE(0));
    targets[1][k] = alp_tag(set_line(k, LINES_SET), ALP_PTAG_SLICE(0));
  }
  line[0] = tid;
  if (tid == PROBE) {
    *mix = MIX_AMO;
    for (unsigned k = 0; k < SET_LINES; k++) {
      *targets[0][k] = 0;
      *targets[1][k] = 0;
    }
  }
  alp_fence();
  alp_barrier(0);

  if (tid == PROBE) {
    uint64_t overhead = alp_rdcycle_cost();
    for (unsigned m = 0; m < MIXES; m++) {
      *mix = m;
      alp_fence();
      // a dense mix is timed only once every other thread runs it
      if (m >= MIX_WORD_DENSE)
        for (unsigned t = 0; t < PROBE; t++)
          while (in_mix[t] != m) {
          }
      uint64_t settle = alp_rdcycle() + SETTLE;
      while (alp_rdcycle() < settle) {
      }
      uint64_t worst = worst_wait(line, overhead);
      alp_result(m, worst);
      if (worst > TARGET && m < MIX_ONE_WORD) errors |= 1 << m;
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
      else if (m < MIXES) {
        unsigned d = m - MIX_WORD_DENSE;
        uint64_t rounds, sum;
        in_mix[tid] = m;
        sum = dense(targets[d][tid % SET_LINES], mix, m, operand_add(tid), operand_swap(tid), &rounds);
        volatile uint64_t *r = alp_tag(set_line(0, RECORD_SET) + 4 * tid + 2 * d, ALP_PTAG_SLICE(2));
        r[0] = rounds;
        r[1] = sum;
      } else
        break;
    }
  }
  alp_barrier(0);

  if (tid == PROBE) {
    uint64_t amos[DENSE_MIXES];
    if (dense_check(targets, amos)) errors |= 1 << MIXES;
    alp_result(R_WORD_DENSE_AMOS, amos[0]);
    alp_result(R_SET_AMOS, amos[1]);
  }
  return errors;
}
