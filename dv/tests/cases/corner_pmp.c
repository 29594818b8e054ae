#include "corner_trap.h"

#define PMP_R 0x01u
#define PMP_RWX 0x07u
#define PMP_NAPOT 0x18u
#define MSTATUS_MPRV (1ull << 17)
#define MSTATUS_MPP (3ull << 11)

static uint64_t target[ALP_THREADS][8] __attribute__((aligned(64)));

static uint64_t napot(uint64_t base, uint64_t bytes) { return (base >> 2) | ((bytes >> 3) - 1); }

static uint64_t store_d(volatile uint64_t *p, uint64_t v) {
  uint64_t at;
  __asm__ volatile(
      "la %0, 1f\n"
      "1: sd %1, 0(%2)\n"
      : "=&r"(at)
      : "r"(v), "r"(p)
      : "memory");
  return at;
}

static uint64_t store_w(volatile uint32_t *p, uint32_t v) {
  uint64_t at;
  __asm__ volatile(
      "la %0, 1f\n"
      "1: sw %1, 0(%2)\n"
      : "=&r"(at)
      : "r"(v), "r"(p)
      : "memory");
  return at;
}

static int expect_store_fault(unsigned tid, uint64_t count_before, uint64_t at, uint64_t addr) {
  struct corner_trap *t = &corner_traps[tid];
  if (corner_trap_count(tid) != count_before + 1) return 1;
  return t->cause != CORNER_CAUSE_STORE_FAULT || t->epc != at || t->tval != addr;
}

// Every thread makes a line in another quad's slice and the control block read-only for its
// own data accesses (PMP through mstatus.MPRV with MPP = U), then stores to both. The stores
// must fault precisely and change nothing; loads of both stay allowed.
int alp_main(unsigned tid) {
  unsigned slices = alp_num_slices();
  unsigned other = (tid / 4 + 1) % slices;
  volatile uint64_t *line = alp_tag(&target[tid][0], ALP_PTAG_SLICE(other));
  volatile uint32_t *mailbox = (volatile uint32_t *)(uintptr_t)ALP_CTRL_REG(ALP_REG_MAILBOX((uint64_t)tid));
  uint64_t seed = 0x9e3700000000ull | tid;
  int errors = 0;
  corner_trap_install(tid);
  line[0] = seed;
  alp_fence();

  uint64_t cfg = (PMP_NAPOT | PMP_R) | (uint64_t)(PMP_NAPOT | PMP_R) << 8 | (uint64_t)(PMP_NAPOT | PMP_RWX) << 16;
  __asm__ volatile("csrw pmpaddr0, %0" ::"r"(napot((uint64_t)(uintptr_t)line, 64)));
  __asm__ volatile("csrw pmpaddr1, %0" ::"r"(napot(ALP_CTRL_BASE, 4096)));
  __asm__ volatile("csrw pmpaddr2, %0" ::"r"(0x3fffffffull));
  __asm__ volatile("csrw pmpcfg0, %0" ::"r"(cfg) : "memory");
  __asm__ volatile("csrc mstatus, %0" ::"r"(MSTATUS_MPP) : "memory");
  __asm__ volatile("csrs mstatus, %0" ::"r"(MSTATUS_MPRV) : "memory");

  uint64_t traps = corner_trap_count(tid);
  uint64_t at = store_d(line, ~seed);
  errors += expect_store_fault(tid, traps, at, (uint64_t)(uintptr_t)line);
  traps = corner_trap_count(tid);
  at = store_w(mailbox, ALP_MAILBOX_FAIL(0xaa));
  errors += expect_store_fault(tid, traps, at, (uint64_t)(uintptr_t)mailbox);
  if (line[0] != seed) errors++;
  if (*mailbox != 0) errors++;

  __asm__ volatile("csrc mstatus, %0" ::"r"(MSTATUS_MPRV) : "memory");
  __asm__ volatile("csrw pmpcfg0, zero" ::: "memory");
  line[1] = seed + 1;
  alp_flush_range(line, 64);
  if (line[0] != seed || line[1] != seed + 1) errors++;
  if (corner_trap_count(tid) != 2) errors++;
  return errors;
}
