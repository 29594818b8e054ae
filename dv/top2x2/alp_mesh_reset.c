#include "alp_mesh.h"

#define ROUNDS 12
#define ROOT_CYCLES 300

static volatile uint64_t arrived[ALP_MAX_THREADS][8] __attribute__((aligned(64)));

// (0,0) arrives last in every round, which leaves the testbench a window in
// which the other clusters have arrived and it has not. A cluster that joins
// after a reset starts at the phase that the host leaves in its mailbox.
int alp_main(unsigned tid) {
  unsigned cluster = mesh_cluster();
  unsigned phase = alp_ctrl_read(ALP_REG_MAILBOX(MESH_PHASE_MAILBOX));
  uint64_t own = (phase & 1) ? 0xaa : 0x55;
  uint32_t mask = alp_thread_mask();
  int errors = 0;
  for (unsigned round = phase + 1; round <= ROUNDS; round++) {
    mesh_wait(cluster == 0 ? ROOT_CYCLES : (tid * 5) % 23);
    volatile uint64_t *mine = alp_tag(&arrived[tid][0], ALP_PTAG_ALL);
    *mine = round;
    own = mesh_barrier(0, phase++, own);
    errors += mesh_check_round(arrived, mask, round);
  }
  return errors;
}
