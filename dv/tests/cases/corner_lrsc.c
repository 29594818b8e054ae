#include "alp_rt.h"

#define ROUNDS 10

static uint64_t target[2][8] __attribute__((aligned(64)));

enum action { STORE_SAME_WORD, STORE_OTHER_WORD, AMO_SAME_LINE, NOTHING, STORE_OTHER_LINE };

static uint64_t lr(volatile uint64_t *p) {
  uint64_t v;
  __asm__ volatile("lr.d %0, (%1)" : "=r"(v) : "r"(p) : "memory");
  return v;
}

static uint64_t sc(volatile uint64_t *p, uint64_t v) {
  uint64_t rc;
  __asm__ volatile("sc.d %0, %2, (%1)" : "=r"(rc) : "r"(p), "r"(v) : "memory");
  return rc;
}

// The first thread of the first quad holds a reservation across two barriers. In between,
// the first thread of the next quad stores to the line, or leaves it alone.
int alp_main(unsigned tid) {
  uint32_t mask = alp_thread_mask();
  unsigned holder = (unsigned)__builtin_ctz(mask);
  unsigned other = holder + 4;
  if (!((mask >> other) & 1)) return 0x51;
  volatile uint64_t *word = alp_tag(&target[0][0], ALP_PTAG_ALL);
  volatile uint64_t *far = alp_tag(&target[1][0], ALP_PTAG_ALL);
  int errors = 0;

  for (unsigned round = 0; round < ROUNDS; round++) {
    enum action act = (enum action)(round % 5);
    uint64_t seen = 0;
    if (tid == holder) seen = lr(word);
    alp_barrier(1);
    if (tid == other) {
      uint64_t v = 0x5c000000ull + round;
      switch (act) {
        case STORE_SAME_WORD: word[0] = v; break;
        case STORE_OTHER_WORD: word[3] = v; break;
        case AMO_SAME_LINE: __atomic_fetch_add(&word[5], 1, __ATOMIC_RELAXED); break;
        case STORE_OTHER_LINE: far[0] = v; break;
        default: break;
      }
      alp_fence();
    }
    alp_barrier(1);
    if (tid == holder) {
      uint64_t rc = sc(word, seen + 0x100);
      uint64_t after = word[0];
      int broken = act == STORE_SAME_WORD || act == STORE_OTHER_WORD || act == AMO_SAME_LINE;
      if (broken) {
        if (rc == 0) errors++;
        if (after != (act == STORE_SAME_WORD ? 0x5c000000ull + round : seen)) errors++;
      } else {
        if (rc != 0) errors++;
        if (after != seen + 0x100) errors++;
      }
    }
    alp_barrier(1);
  }
  return errors;
}
