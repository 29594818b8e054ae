#include "alp_mesh.h"

static volatile uint64_t arrived[ALP_MAX_THREADS][8] __attribute__((aligned(64)));

// barrier 1 has local scope, and each cluster runs its own number of rounds
// at its own pace
int alp_main(unsigned tid) {
  unsigned cluster = mesh_cluster();
  unsigned rounds = 6 + 3 * cluster;
  uint32_t mask = alp_thread_mask();
  int errors = 0;
  for (unsigned round = 1; round <= rounds; round++) {
    mesh_wait((tid * 11 + round * 7 + cluster * 5) % 37);
    volatile uint64_t *mine = alp_tag(&arrived[tid][0], ALP_PTAG_ALL);
    *mine = round;
    alp_barrier_dense(1);
    errors += mesh_check_round(arrived, mask, round);
  }
  return errors;
}
