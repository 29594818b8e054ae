#include "alp_rt.h"

#define ROUNDS 48
// the harness writes this to BLK_CMD_LO after its last restart
#define RELEASE 0x5afe0001u

static volatile uint64_t amo_total[8] __attribute__((aligned(64)));
static volatile uint32_t word_total[16] __attribute__((aligned(64)));
static volatile uint64_t lrsc_total[8] __attribute__((aligned(64)));
static volatile uint64_t progress[ALP_MAX_THREADS][8] __attribute__((aligned(64)));

static void lrsc_add(volatile uint64_t *p) {
  uint64_t old, fail;
  do {
    __asm__ volatile(
        "lr.d %0, (%2)\n"
        "addi %0, %0, 1\n"
        "sc.d %1, %0, (%2)\n"
        : "=&r"(old), "=&r"(fail)
        : "r"(p)
        : "memory");
  } while (fail);
}

// A stop can fall between an update and the progress store, so a restarted thread may repeat
// the update of that round. Each total therefore ends at or above ROUNDS per thread, and the
// harness bounds the excess by the number of stops.
int alp_main(unsigned tid) {
  volatile uint64_t *amo = alp_tag(amo_total, ALP_PTAG_ALL);
  volatile uint32_t *word = alp_tag(word_total, ALP_PTAG_FOUR(1));
  volatile uint64_t *lrsc = alp_tag(lrsc_total, ALP_PTAG_SLICE(3));
  volatile uint64_t *mine = alp_tag(&progress[tid][0], ALP_PTAG_ALL);

  for (uint64_t i = *mine; i < ROUNDS; i = *mine) {
    __atomic_fetch_add(amo, 1, __ATOMIC_RELAXED);
    __atomic_fetch_add(word, 1, __ATOMIC_RELAXED);
    lrsc_add(lrsc);
    *mine = i + 1;
    alp_fence();
  }

  while (alp_ctrl_read(ALP_REG_BLK_CMD_LO) != RELEASE)
    for (volatile int k = 0; k < 8; k++) {
    }

  uint32_t mask = alp_thread_mask();
  if (tid != (unsigned)__builtin_ctz(mask)) return 0;
  for (unsigned t = 0; t < ALP_MAX_THREADS; t++)
    if ((mask >> t) & 1)
      while (*(volatile uint64_t *)alp_tag(&progress[t][0], ALP_PTAG_ALL) != ROUNDS) {
      }
  uint64_t expect = (uint64_t)ROUNDS * alp_num_threads();
  uint64_t a = *amo, w = *word, l = *lrsc;
  alp_result(0, a - expect);
  alp_result(1, w - expect);
  alp_result(2, l - expect);
  int errors = 0;
  if (a < expect) errors |= 1;
  if (w < expect) errors |= 2;
  if (l < expect) errors |= 4;
  return errors;
}
