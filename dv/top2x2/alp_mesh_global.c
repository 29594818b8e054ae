#include "alp_mesh.h"

#define ROUNDS 16
#define LATE_CYCLES 200

static volatile uint64_t arrived[ALP_MAX_THREADS][8] __attribute__((aligned(64)));

// every cluster arrives with its own offset, and each round one cluster comes
// last by a wide margin, so that the release is measured from every position
int alp_main(unsigned tid) {
  unsigned cluster = mesh_cluster();
  uint32_t mask = alp_thread_mask();
  int errors = 0;
  for (unsigned round = 1; round <= ROUNDS; round++) {
    unsigned delay = (tid * 7 + round * 13 + cluster * 29) % 41;
    if (round % 4 == cluster) delay += LATE_CYCLES;
    mesh_wait(delay);
    volatile uint64_t *mine = alp_tag(&arrived[tid][0], ALP_PTAG_ALL);
    *mine = round;
    alp_barrier_dense(0);
    errors += mesh_check_round(arrived, mask, round);
  }
  return errors;
}
