#include "corner_trap.h"

#define FMA_TURNS 600

// each on a line of its own; the testbench places a double-bit error in the first word of
// corner_poisoned and a single-bit error in the first word of corner_corrected
double corner_poisoned[8] __attribute__((aligned(64))) = {1.25, 2.5, 3.75, 5.0, 6.25, 7.5, 8.75, 10.0};
double corner_corrected[8] __attribute__((aligned(64))) = {1.5, 3.0, 4.5, 6.0, 7.5, 9.0, 10.5, 12.0};

extern char corner_poison_use[];

// The load misses, so its poisoned answer comes late while the FMA waits on it. The FMA
// must fault precisely and leave its destination alone.
static __attribute__((noinline)) uint64_t poisoned_fma(volatile double *p, uint64_t before) {
  uint64_t after;
  __asm__ volatile(
      "fmv.d.x ft1, %1\n"
      "li t0, 0x4000000000000000\n"
      "fmv.d.x ft2, t0\n"
      "fmv.d.x ft3, t0\n"
      "fld ft0, 0(%2)\n"
      ".globl corner_poison_use\n"
      "corner_poison_use:\n"
      "fmadd.d ft1, ft0, ft2, ft3\n"
      "fmv.d.x ft0, zero\n"
      "fmv.x.d %0, ft1\n"
      : "=r"(after)
      : "r"(before), "r"(p)
      : "t0", "ft0", "ft1", "ft2", "ft3", "memory");
  return after;
}

// four independent chains of exact sums, so the FPU is busy while the poison arrives
static int fma_chains(unsigned tid) {
  double acc[4] = {0.0, 0.0, 0.0, 0.0};
  double step = 0.5 * (double)(tid + 1);
  double one = 1.0;
  for (unsigned i = 0; i < FMA_TURNS; i++)
    for (unsigned j = 0; j < 4; j++) __asm__ volatile("fmadd.d %0, %0, %1, %2" : "+f"(acc[j]) : "f"(one), "f"(step));
  int errors = 0;
  for (unsigned j = 0; j < 4; j++)
    if (acc[j] != step * FMA_TURNS) errors++;
  return errors;
}

int alp_main(unsigned tid) {
  uint32_t mask = alp_thread_mask();
  unsigned owner = (unsigned)__builtin_ctz(mask);
  unsigned quad = owner / 4;
  int errors = 0;
  corner_trap_install(tid);
  alp_barrier(0);

  if (tid == owner) {
    uint64_t wait = alp_rdcycle() + 40;
    while (alp_rdcycle() < wait) {
    }
    volatile double *poisoned = alp_tag(&corner_poisoned[0], ALP_PTAG_ALL);
    uint64_t sentinel = 0x7ff4000000000123ull;
    uint64_t after = poisoned_fma(poisoned, sentinel);
    struct corner_trap *t = &corner_traps[tid];
    if (corner_trap_count(tid) != 1) errors++;
    if (t->cause != CORNER_CAUSE_LOAD_FAULT || t->epc != (uint64_t)(uintptr_t)corner_poison_use || t->tval != 0)
      errors++;
    if (after != sentinel) errors++;

    // the rest of the poisoned line, and the word with the corrected error
    for (unsigned i = 1; i < 8; i++)
      if (poisoned[i] != 1.25 * (double)(i + 1)) errors++;
    volatile double *corrected = alp_tag(&corner_corrected[0], ALP_PTAG_ALL);
    for (unsigned i = 0; i < 8; i++)
      if (corrected[i] != 1.5 * (double)(i + 1)) errors++;
  } else if (tid / 4 == quad) {
    errors += fma_chains(tid);
  }
  if (tid != owner && corner_trap_count(tid) != 0) errors++;
  alp_barrier(0);
  return errors;
}
