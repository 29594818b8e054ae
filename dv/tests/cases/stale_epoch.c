#include "alp_rt.h"
#include "stale_layout.h"

static volatile uint64_t *remote(unsigned cluster, uint64_t offset) {
  return (volatile uint64_t *)(uintptr_t)ALP_REMOTE_ADDR((uint64_t)cluster, (uint64_t)ALP_PTAG_ALL, offset);
}

static uint64_t msterr_swap_zero(void) {
  uint64_t value;
  __asm__ volatile("csrr %0, " ALP_STR(ALP_CSR_MSTERR) "\n"
                   "csrw " ALP_STR(ALP_CSR_MSTERR) ", zero"
                   : "=r"(value)
                   :
                   : "memory");
  return value;
}

static void spin(unsigned turns) {
  __asm__ volatile(
      "1: addi %0, %0, -1\n"
      "bnez %0, 1b"
      : "+r"(turns)
      :
      : "memory");
}

// Each store to the east cluster waits for an acknowledgment that the harness holds, so the
// count expires and the epoch advances. After four expiries the store to the south cluster
// has the epoch of the first store again, and the harness sends the old acknowledgments
// while the FENCE waits. The store after the FENCE carries msterr to the east cluster.
int alp_main(unsigned tid) {
  if (tid != 0) return 0;
  int errors = 0;
  for (unsigned i = 0; i < STALE_EXPIRIES; i++) {
    *remote(STALE_EAST_CLUSTER, STALE_EPOCH_OFF + 8 * i) = 0xE0C0 + i;
    spin(STALE_SPIN_TURNS);
    if (msterr_swap_zero() != ALP_MSTERR_STORE) errors |= 1 << i;
  }
  *remote(STALE_SOUTH_CLUSTER, STALE_FENCE_OFF) = 0xFE4CE;
  alp_fence();
  uint64_t after;
  __asm__ volatile("csrr %0, " ALP_STR(ALP_CSR_MSTERR) : "=r"(after)::"memory");
  *remote(STALE_EAST_CLUSTER, STALE_MSTERR_OFF) = after;
  return errors;
}
