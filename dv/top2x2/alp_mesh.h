#ifndef ALP_MESH_H
#define ALP_MESH_H

#include "alp_rt.h"

#define MESH_W 2

// the host leaves the global phase to join at in this mailbox, 0 after reset
#define MESH_PHASE_MAILBOX 31

// position in the 2 x 2 top, from the cluster id in CONFIG
static inline unsigned mesh_cluster(void) {
  uint32_t id = (alp_ctrl_read(ALP_REG_CONFIG) >> ALP_CONFIG_CLUSTER_SHIFT) & ALP_CONFIG_FIELD_MASK;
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
    volatile uint64_t *other = alp_tag(&arrived[t][0], ALP_PTAG_ALL);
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
  __asm__ volatile("csrw " ALP_STR(ALP_CSR_MBAR) ", %0" ::"r"(own) : "memory");
  do {
    __asm__ volatile("csrr %0, " ALP_STR(ALP_CSR_MBAR) : "=r"(view)::"memory");
  } while (view & current);
  alp_fence();
  return own;
}

// the remote address of offset off in the memory of cluster c of the wrapper
static inline volatile uint64_t *mesh_remote(unsigned c, uint64_t off) {
  uint64_t id = (c / MESH_W) * 4 + c % MESH_W;
  return (volatile uint64_t *)(uintptr_t)ALP_REMOTE_ADDR((uint64_t)id, (uint64_t)ALP_PTAG_ALL, off);
}

#define MESH_AMO(op, p, v)                                                        \
  ({                                                                              \
    uint64_t r_;                                                                  \
    __asm__ volatile(op " %0, %2, (%1)" : "=r"(r_) : "r"(p), "r"(v) : "memory"); \
    r_;                                                                           \
  })

static inline uint64_t mesh_mix(uint64_t x) {
  x ^= x >> 31;
  x *= 0x7fb5d329728ea185ull;
  x ^= x >> 27;
  x *= 0x81dadef4bc2dd44dull;
  x ^= x >> 33;
  return x;
}

static inline uint64_t mesh_lrsc_add(volatile uint64_t *p, uint64_t add) {
  uint64_t old, fail;
  do {
    __asm__ volatile("lr.d %0, (%1)" : "=r"(old) : "r"(p) : "memory");
    __asm__ volatile("sc.d %0, %2, (%1)" : "=r"(fail) : "r"(p), "r"(old + add) : "memory");
  } while (fail);
  return old;
}

// a poisoned result reaches memory through the store data, which does not
// trap, and the register is overwritten before anything reads it
static inline void mesh_load_to(volatile uint64_t *from, volatile uint64_t *to) {
  __asm__ volatile("ld t0, 0(%0)\n\tsd t0, 0(%1)\n\tli t0, 0" ::"r"(from), "r"(to) : "t0", "memory");
}

static inline unsigned mesh_take_store_error(void) {
  uint64_t v;
  __asm__ volatile("csrr %0, " ALP_STR(ALP_CSR_MSTERR) "\n\tcsrw " ALP_STR(ALP_CSR_MSTERR) ", zero" : "=r"(v)::"memory");
  return (unsigned)(v & 1);
}

// stores of every size read back, and one AMO of each width and an LR/SC
// increment on the words of one requester; state holds what the words hold
static inline int mesh_words(volatile uint64_t *base, uint64_t v, unsigned turn, uint64_t state[3]) {
  volatile uint32_t *u32 = (volatile uint32_t *)base;
  volatile int32_t *s32 = (volatile int32_t *)base;
  volatile int16_t *s16 = (volatile int16_t *)base;
  volatile uint8_t *u8 = (volatile uint8_t *)base;
  volatile int8_t *s8 = (volatile int8_t *)base;
  int errors = 0;
  base[0] = v;
  u32[2] = (uint32_t)(v >> 8);
  s16[8] = (int16_t)(v >> 24);
  u8[24] = (uint8_t)(v >> 40);
  errors += base[0] != v;
  errors += s32[2] != (int32_t)(v >> 8);
  errors += s16[8] != (int16_t)(v >> 24);
  errors += s8[24] != (int8_t)(v >> 40);

  uint64_t old;
  if (turn % 2) {
    old = MESH_AMO("amoadd.d", &base[4], v);
    errors += old != state[0];
    state[0] += v;
  } else {
    old = MESH_AMO("amoxor.d", &base[4], v);
    errors += old != state[0];
    state[0] ^= v;
  }
  int32_t cur = (int32_t)state[1], w = (int32_t)(v >> 16), next;
  if (turn % 2) {
    old = MESH_AMO("amomax.w", &base[5], (int64_t)w);
    next = cur > w ? cur : w;
  } else {
    old = MESH_AMO("amoswap.w", &base[5], (int64_t)w);
    next = w;
  }
  errors += (int64_t)old != (int64_t)cur;
  state[1] = (uint32_t)next;
  old = mesh_lrsc_add(&base[6], v | 1);
  errors += old != state[2];
  state[2] += v | 1;
  return errors;
}

#endif
