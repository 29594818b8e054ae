#include "alp_rt.h"

#define ROUNDS 4

static uint64_t arrived[4][ALP_MAX_THREADS] __attribute__((aligned(64)));

// Every barrier through both phases twice. Threads arrive with different delays, and after
// a release every enabled thread must show the round, while the threads of a removed quad
// never run and never write.
int alp_main(unsigned tid) {
  uint32_t mask = alp_thread_mask();
  int errors = 0;

  uint32_t running = alp_ctrl_read(ALP_REG_RUNNING);
  if ((running & ~mask) != 0) errors++;
  if (!((running >> tid) & 1)) errors++;

  for (unsigned round = 1; round <= ROUNDS; round++) {
    for (unsigned k = 0; k < 4; k++) {
      unsigned delay = (tid * 11 + round * 7 + k * 5) % 37;
      uint64_t until = alp_rdcycle() + delay;
      while (alp_rdcycle() < until) {
      }
      volatile uint64_t *mine = alp_tag(&arrived[k][tid], ALP_PTAG_ALL);
      *mine = round;
      alp_barrier(k);
      for (unsigned t = 0; t < ALP_MAX_THREADS; t++) {
        volatile uint64_t *slot = alp_tag(&arrived[k][t], ALP_PTAG_ALL);
        uint64_t seen = *slot;
        if ((mask >> t) & 1) {
          if (seen < round) errors++;
        } else if (seen != 0) {
          errors++;
        }
      }
    }
  }
  return errors;
}
