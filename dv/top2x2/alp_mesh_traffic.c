#include "alp_mesh.h"

#define ROUNDS 3
#define CLUSTERS 4
#define SLOT_OFF 0x6000
#define FENCE_OFF 0x6800
#define COUNT_OFF 0x7000
#define LRSC_OFF 0x7040
#define ARRIVE_OFF 0x7080
#define FLAG_GAP 20

// every thread works on its own words in every cluster, its own one included
// through the remote address, and all of them meet on shared counters
int alp_main(unsigned tid) {
  unsigned c = mesh_cluster();
  unsigned me = c * ALP_THREADS + tid;
  unsigned total = CLUSTERS * ALP_THREADS;
  uint64_t state[CLUSTERS][3] = {{0}};
  int errors = 0;

  for (unsigned round = 0; round < ROUNDS; round++) {
    for (unsigned k = 0; k < CLUSTERS; k++) {
      uint64_t v = mesh_mix((uint64_t)me << 16 | round << 8 | k);
      errors += mesh_words(mesh_remote(k, SLOT_OFF + 64 * me), v, round + k, state[k]);
      MESH_AMO("amoadd.d", mesh_remote(k, COUNT_OFF), 1);
      mesh_lrsc_add(mesh_remote(k, LRSC_OFF), 1);
    }

    // data and flag in two other clusters; the thread of the same number two
    // clusters on reads the flag, then the data, which is never older
    unsigned data_at = (c + 1) % CLUSTERS, flag_at = (c + 3) % CLUSTERS;
    *mesh_remote(data_at, FENCE_OFF + 64 * me) = (uint64_t)me << 32 | (round + 1);
    alp_fence();
    *mesh_remote(flag_at, FENCE_OFF + 64 * me) = round + 1;
    unsigned p = (c + 2) % CLUSTERS, producer = p * ALP_THREADS + tid;
    volatile uint64_t *flag = mesh_remote((p + 3) % CLUSTERS, FENCE_OFF + 64 * producer);
    uint64_t seen;
    while ((seen = *flag) < round + 1) mesh_wait(FLAG_GAP);
    alp_fence();
    uint64_t data = *mesh_remote((p + 1) % CLUSTERS, FENCE_OFF + 64 * producer);
    errors += (data >> 32) != producer || (uint32_t)data < seen;
  }

  // every thread of the four clusters arrives before the counters are read
  MESH_AMO("amoadd.d", mesh_remote(0, ARRIVE_OFF), 1);
  while (*mesh_remote(0, ARRIVE_OFF) < total) mesh_wait(100);
  errors += *mesh_remote(c, COUNT_OFF) != (uint64_t)total * ROUNDS;
  errors += *mesh_remote(c, LRSC_OFF) != (uint64_t)total * ROUNDS;
  for (unsigned k = 0; k < CLUSTERS; k++)
    errors += *mesh_remote(k, SLOT_OFF + 64 * me) != mesh_mix((uint64_t)me << 16 | (ROUNDS - 1) << 8 | k);
  return errors;
}
