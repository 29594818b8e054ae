#include "alp_rt.h"
#include "mesh_layout.h"

#define POLL_GAP 150
#define FLAG_GAP 20

#define AMO(op, p, v)                                                             \
  ({                                                                              \
    uint64_t r_;                                                                  \
    __asm__ volatile(op " %0, %2, (%1)" : "=r"(r_) : "r"(p), "r"(v) : "memory"); \
    r_;                                                                           \
  })

static const unsigned own_clusters[MESH_OWN_CLUSTERS] = {1, 4, 5};

static inline volatile uint64_t *remote(unsigned cluster, uint64_t off) {
  return (volatile uint64_t *)(uintptr_t)ALP_REMOTE_ADDR((uint64_t)cluster, (uint64_t)ALP_PTAG_ALL, off);
}

static uint64_t mix(uint64_t x) {
  x ^= x >> 31;
  x *= 0x7fb5d329728ea185ull;
  x ^= x >> 27;
  x *= 0x81dadef4bc2dd44dull;
  x ^= x >> 33;
  return x;
}

static void pause_cycles(unsigned cycles) {
  uint64_t until = alp_rdcycle() + cycles;
  while (alp_rdcycle() < until) {
  }
}

static void wait_gate(unsigned phase) {
  volatile uint64_t *gate = remote(MESH_GATE_CLUSTER, MESH_GATE_OFF);
  while (*gate < phase) pause_cycles(POLL_GAP);
}

static void done(unsigned tid, unsigned phase) {
  *remote(MESH_GATE_CLUSTER, MESH_DONE_OFF + 8 * tid) = phase;
  alp_fence();
}

static uint64_t lrsc_add(volatile uint64_t *p, uint64_t add) {
  uint64_t old, fail;
  do {
    __asm__ volatile("lr.d %0, (%1)" : "=r"(old) : "r"(p) : "memory");
    __asm__ volatile("sc.d %0, %2, (%1)" : "=r"(fail) : "r"(p), "r"(old + add) : "memory");
  } while (fail);
  return old;
}

// the poisoned result moves to memory through the store data, which does not
// trap, and the register is overwritten before anything else reads it
static void load_to(volatile uint64_t *from, volatile uint64_t *to) {
  __asm__ volatile("ld t0, 0(%0)\n\tsd t0, 0(%1)\n\tli t0, 0" ::"r"(from), "r"(to) : "t0", "memory");
}

static unsigned take_store_error(void) {
  uint64_t v;
  __asm__ volatile("csrr %0, " ALP_STR(ALP_CSR_MSTERR) "\n\tcsrw " ALP_STR(ALP_CSR_MSTERR) ", zero" : "=r"(v)::"memory");
  return (unsigned)(v & 1);
}

static uint64_t pattern(unsigned tid, unsigned round, unsigned cluster) {
  return mix((uint64_t)tid << 16 | round << 8 | cluster);
}

static int own_words(unsigned tid, unsigned round, unsigned k, uint64_t state[3]) {
  volatile uint64_t *base = remote(own_clusters[k], MESH_OWN_OFF + 256 * tid);
  volatile uint32_t *u32 = (volatile uint32_t *)base;
  volatile int32_t *s32 = (volatile int32_t *)base;
  volatile uint16_t *u16 = (volatile uint16_t *)base;
  volatile int16_t *s16 = (volatile int16_t *)base;
  volatile uint8_t *u8 = (volatile uint8_t *)base;
  volatile int8_t *s8 = (volatile int8_t *)base;
  uint64_t v = pattern(tid, round, own_clusters[k]);
  int errors = 0;

  // every size stored and read back
  base[0] = v;
  u32[2] = (uint32_t)(v >> 8);
  u16[8] = (uint16_t)(v >> 24);
  u8[24] = (uint8_t)(v >> 40);
  u8[25] = (uint8_t)(v >> 48);
  errors += base[0] != v;
  errors += s32[2] != (int32_t)(v >> 8);
  errors += u32[2] != (uint32_t)(v >> 8);
  errors += s16[8] != (int16_t)(v >> 24);
  errors += u16[8] != (uint16_t)(v >> 24);
  errors += u8[24] != (uint8_t)(v >> 40);
  errors += s8[25] != (int8_t)(v >> 48);

  // one 64-bit and one 32-bit AMO, a different kind each round
  uint64_t old;
  switch ((round + k) % 3) {
    case 0:
      old = AMO("amoadd.d", &base[4], v);
      errors += old != state[0];
      state[0] += v;
      break;
    case 1:
      old = AMO("amoxor.d", &base[4], v);
      errors += old != state[0];
      state[0] ^= v;
      break;
    default:
      old = AMO("amomaxu.d", &base[4], v);
      errors += old != state[0];
      state[0] = old > v ? old : v;
      break;
  }
  int32_t cur = (int32_t)state[1];
  int32_t w = (int32_t)(v >> 16);
  int32_t next;
  switch ((round + k) % 3) {
    case 0:
      old = AMO("amoswap.w", &base[5], (int64_t)w);
      next = w;
      break;
    case 1:
      old = AMO("amomin.w", &base[5], (int64_t)w);
      next = cur < w ? cur : w;
      break;
    default:
      old = AMO("amoor.w", &base[5], (int64_t)w);
      next = cur | w;
      break;
  }
  errors += (int64_t)old != (int64_t)cur;
  state[1] = (uint32_t)next;

  old = lrsc_add(&base[6], v | 1);
  errors += old != state[2];
  state[2] += v | 1;
  return errors;
}

static int traffic(unsigned tid) {
  uint64_t state[MESH_OWN_CLUSTERS][3] = {{0}};
  unsigned partner = tid ^ 1;
  int errors = 0;
  for (unsigned round = 0; round < MESH_ROUNDS; round++) {
    for (unsigned k = 0; k < MESH_OWN_CLUSTERS; k++) errors += own_words(tid, round, k, state[k]);
    AMO("amoadd.d", remote(MESH_AMO_CLUSTER, MESH_AMO_OFF), 1);
    lrsc_add(remote(MESH_LRSC_CLUSTER, MESH_LRSC_OFF), 1);

    // data, FENCE, flag; the partner reads the flag, then the data, which is never older
    *remote(MESH_DATA_CLUSTER, MESH_FENCE_OFF + 64 * tid) = (uint64_t)tid << 32 | (round + 1);
    alp_fence();
    *remote(MESH_FLAG_CLUSTER, MESH_FENCE_OFF + 64 * tid) = round + 1;
    if ((alp_thread_mask() >> partner) & 1) {
      volatile uint64_t *flag = remote(MESH_FLAG_CLUSTER, MESH_FENCE_OFF + 64 * partner);
      uint64_t seen;
      while ((seen = *flag) < round + 1) pause_cycles(FLAG_GAP);
      alp_fence();
      uint64_t data = *remote(MESH_DATA_CLUSTER, MESH_FENCE_OFF + 64 * partner);
      errors += (data >> 32) != partner || (uint32_t)data < seen;
    }
  }
  return errors;
}

static int final_check(unsigned tid) {
  int errors = 0;
  for (unsigned k = 0; k < MESH_OWN_CLUSTERS; k++)
    errors += *remote(own_clusters[k], MESH_OWN_OFF + 256 * tid) != pattern(tid, MESH_ROUNDS - 1, own_clusters[k]);
  return errors;
}

static int failed(unsigned phase, int errors) { return (int)(phase << 8 | (errors > 255 ? 255 : errors)); }

int alp_main(unsigned tid) {
  uint64_t poison_off = MESH_POISON_OFF(alp_mem_size()) + 64 * tid;
  volatile uint64_t *poison = alp_tag((void *)(uintptr_t)(ALP_LOCAL_BASE + poison_off), ALP_PTAG_ALL);
  unsigned report = 0;
  int errors;

  wait_gate(MESH_PHASE_TRAFFIC);
  errors = take_store_error() + traffic(tid) + take_store_error();
  if (errors) return failed(MESH_PHASE_TRAFFIC, errors);
  done(tid, MESH_PHASE_TRAFFIC);

  // a neighbor that never answers, then one whose answers are all spoiled
  wait_gate(MESH_PHASE_FAULTS);
  load_to(remote(MESH_DEAD_CLUSTER, MESH_OWN_OFF + 256 * tid), &poison[MESH_POISON_DEAD]);
  *remote(MESH_DEAD_CLUSTER, MESH_OWN_OFF + 256 * tid + 8) = tid;
  alp_fence();
  if (take_store_error()) report |= MESH_REPORT_DEAD;
  load_to(remote(MESH_CORRUPT_CLUSTER, MESH_OWN_OFF + 256 * tid), &poison[MESH_POISON_CORRUPT]);
  *remote(MESH_CORRUPT_CLUSTER, MESH_OWN_OFF + 256 * tid + 8) = tid;
  alp_fence();
  if (take_store_error()) report |= MESH_REPORT_CORRUPT;
  done(tid, MESH_PHASE_FAULTS);

  // the east link is down, so both become undeliverable
  wait_gate(MESH_PHASE_LINK_DOWN);
  load_to(remote(MESH_DOWN_LOAD_CLUSTER, MESH_OWN_OFF + 256 * tid + 56), &poison[MESH_POISON_DOWN]);
  *remote(MESH_DOWN_STORE_CLUSTER, MESH_OWN_OFF + 256 * tid + 8) = tid;
  alp_fence();
  if (take_store_error()) report |= MESH_REPORT_DOWN;
  alp_flush_range(poison, ALP_LINE);
  *remote(MESH_GATE_CLUSTER, MESH_REPORT_OFF + 8 * tid) = report;
  done(tid, MESH_PHASE_LINK_DOWN);

  wait_gate(MESH_PHASE_FINAL);
  errors = final_check(tid);
  return errors ? failed(MESH_PHASE_FINAL, errors) : 0;
}
