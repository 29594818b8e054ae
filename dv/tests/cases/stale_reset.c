#include "alp_rt.h"
#include "stale_layout.h"

static volatile uint64_t *remote(unsigned cluster, uint64_t offset) {
  return (volatile uint64_t *)(uintptr_t)ALP_REMOTE_ADDR((uint64_t)cluster, (uint64_t)ALP_PTAG_ALL, offset);
}

// The host names the run in a mailbox. Both runs take the same path up to the remote load, so
// that it gets the same load slot and generation in each. The harness holds the answers of the
// first run, resets the cluster in its spin and sends them during the second run. The
// loaded value and msterr after the FENCE go to the east cluster.
int alp_main(unsigned tid) {
  if (tid != 0) return 0;
  uint32_t run = alp_ctrl_read(ALP_REG_MAILBOX(STALE_RUN_MAILBOX));
  volatile uint64_t *word = remote(STALE_EAST_CLUSTER, run == 1 ? STALE_OLD_OFF : STALE_NEW_OFF);
  uint64_t value = *word;
  word[STALE_STORE_GAP / 8] = run;
  if (run == 1)
    for (;;) {
    }
  alp_fence();
  uint64_t after;
  __asm__ volatile("csrr %0, " ALP_STR(ALP_CSR_MSTERR) : "=r"(after)::"memory");
  *remote(STALE_EAST_CLUSTER, STALE_VALUE_OFF) = value;
  *remote(STALE_EAST_CLUSTER, STALE_AFTER_OFF) = after;
  return value != STALE_NEW_WORD || after != 0;
}
