#include "alp_rt.h"

#define ROUNDS 12

static uint64_t arrived[ALP_MAX_THREADS][8] __attribute__((aligned(64)));

// threads arrive with different delays, and after each release every participant
// must show the round it arrived for.
int alp_main(unsigned tid) {
  uint32_t mask = alp_thread_mask();
  int errors = 0;
  for (unsigned round = 1; round <= ROUNDS; round++) {
    unsigned delay = (tid * 7 + round * 13) % 41;
    uint64_t until = alp_rdcycle() + delay;
    while (alp_rdcycle() < until) {
    }
    volatile uint64_t *mine = alp_tag(&arrived[tid][0], ALP_PTAG_ALL);
    *mine = round;
    unsigned k = (round % 3 == 0) ? 2 : 0;
    alp_barrier_dense(k);
    for (unsigned t = 0; t < ALP_MAX_THREADS; t++) {
      if (!((mask >> t) & 1)) continue;
      volatile uint64_t *other = alp_tag(&arrived[t][0], ALP_PTAG_ALL);
      if (*other < round) errors++;
    }
  }
  return errors;
}
