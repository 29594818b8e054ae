#include "alp_mesh.h"

#define ROUNDS 16

// the host numbers the runs in this mailbox, so that counters left by an
// interrupted run never pass for arrivals of the current one
#define MESH_RUN_MAILBOX 30

// the stamp of every thread of every cluster, kept in the memory of each cluster
static volatile uint64_t arrived[4][ALP_MAX_THREADS] __attribute__((aligned(64)));

int alp_main(unsigned tid) {
  unsigned cluster = mesh_cluster();
  uint64_t run = alp_ctrl_read(ALP_REG_MAILBOX(MESH_RUN_MAILBOX));
  uint32_t mask = alp_thread_mask();
  uint64_t own = 0x55;
  int errors = 0;
  for (unsigned round = 1; round <= ROUNDS; round++) {
    mesh_wait((tid * 7 + round * 13 + cluster * 29) % 41);
    uint64_t stamp = run << 32 | round;
    for (unsigned c = 0; c < 4; c++) *mesh_remote(c, alp_offset(&arrived[cluster][tid])) = stamp;
    own = mesh_barrier(0, round - 1, own);

    // every participant of every cluster stamped this round before it arrived
    for (unsigned c = 0; c < 4; c++)
      for (unsigned t = 0; t < ALP_MAX_THREADS; t++) {
        if (!((mask >> t) & 1)) continue;
        volatile uint64_t *other = alp_tag(&arrived[c][t], ALP_PTAG_ALL);
        if (*other < stamp) errors++;
      }
  }
  return errors;
}
