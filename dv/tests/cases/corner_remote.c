#include "corner_trap.h"


static uint64_t shared[8] __attribute__((aligned(64)));

static volatile uint64_t *remote(unsigned cluster, unsigned tag, const volatile void *p) {
  return (volatile uint64_t *)(uintptr_t)((uint64_t)ALP_REMOTE_BASE + ((uint64_t)cluster << ALP_CLUSTER_SHIFT) +
                                          ((uint64_t)tag << ALP_PTAG_SHIFT) + alp_offset(p));
}

// a load whose answer must be poisoned, and the use that must fault; returns the use's address
static uint64_t poisoned_use(volatile void *p) {
  uint64_t at;
  __asm__ volatile(
      "la %0, 1f\n"
      "ld t0, 0(%1)\n"
      "1: add t1, t0, zero\n"
      "li t0, 0\n"
      : "=&r"(at)
      : "r"(p)
      : "t0", "t1", "memory");
  return at;
}

// The own cluster id in a remote address is local memory. Another cluster is behind links
// that never come up in this testbench, so its load must answer poison and its store must
// set msterr, whether by an undeliverable packet or by the remote timeout.
int alp_main(unsigned tid) {
  uint32_t mask = alp_thread_mask();
  if (tid != (unsigned)__builtin_ctz(mask)) return 0;
  unsigned own = (alp_ctrl_read(ALP_REG_CONFIG) >> ALP_CONFIG_CLUSTER_SHIFT) & ALP_CONFIG_FIELD_MASK;
  unsigned far = own ^ 1;
  int errors = 0;
  corner_trap_install(tid);

  volatile uint64_t *near = remote(own, ALP_PTAG_ALL, &shared[0]);
  near[2] = 0x0e1e0000ull + own;
  alp_fence();
  if (*(volatile uint64_t *)alp_tag(&shared[2], ALP_PTAG_ALL) != 0x0e1e0000ull + own) errors++;
  if (near[2] != 0x0e1e0000ull + own) errors++;

  uint64_t at = poisoned_use(remote(far, ALP_PTAG_ALL, &shared[0]));
  struct corner_trap *t = &corner_traps[tid];
  if (corner_trap_count(tid) != 1 || t->cause != CORNER_CAUSE_LOAD_FAULT || t->epc != at || t->tval != 0) errors++;

  corner_msterr_clear();
  *remote(far, ALP_PTAG_ALL, &shared[1]) = 1;
  alp_fence();
  if ((corner_msterr() & 1) != 1) errors++;
  corner_msterr_clear();
  if (corner_trap_count(tid) != 1) errors++;
  return errors;
}
