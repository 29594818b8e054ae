#ifndef ALP_MESH_H
#define ALP_MESH_H

#include "alp_rt.h"

#define MESH_W 2

// the host leaves the global phase to join at in this mailbox, 0 after reset
#define MESH_PHASE_MAILBOX 31

// position in the 2 x 2 top, from the cluster id in CONFIG
static inline unsigned mesh_cluster(void) {
  uint32_t id = (alp_ctrl_read(ALP_REG_CONFIG) >> 12) & 0xf;
  return (id >> 2) * MESH_W + (id & 3);
}

static inline void mesh_wait(unsigned cycles) {
  uint64_t until = alp_rdcycle() + cycles;
  while (alp_rdcycle() < until) {
  }
}

// every participant of the own cluster has written a round number at least
// as high as this one
static inline int mesh_check_round(volatile uint64_t (*arrived)[8], uint32_t mask, unsigned round) {
  int errors = 0;
  for (unsigned t = 0; t < ALP_MAX_THREADS; t++) {
    if (!((mask >> t) & 1)) continue;
    volatile uint64_t *other = alp_tag(&arrived[t][0], ALP_TAG_ALL);
    if (*other < round) errors++;
  }
  return errors;
}

// arrive at phase p of barrier k: the thread's own mbar value is kept here,
// since a read returns the held view and not the value written
static inline uint64_t mesh_barrier(unsigned k, unsigned phase, uint64_t own) {
  uint64_t current = 1ull << (2 * k + (phase & 1));
  uint64_t next = 1ull << (2 * k + ((phase & 1) ^ 1));
  uint64_t view;
  own = (own & ~current) | next;
  alp_fence();
  __asm__ volatile("csrw 0x7c0, %0" ::"r"(own) : "memory");
  do {
    __asm__ volatile("csrr %0, 0x7c0" : "=r"(view)::"memory");
  } while (view & current);
  alp_fence();
  return own;
}

#endif
