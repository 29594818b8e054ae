#include "alp_rt.h"

static uint64_t lines[ALP_THREADS][2][8] __attribute__((aligned(64)));

static void cbo_clean(volatile void *p) { __asm__ volatile("cbo.clean (%0)" ::"r"(p) : "memory"); }
static void cbo_flush(volatile void *p) { __asm__ volatile("cbo.flush (%0)" ::"r"(p) : "memory"); }
static void cbo_inval(volatile void *p) { __asm__ volatile("cbo.inval (%0)" ::"r"(p) : "memory"); }

// One offset is reached through two named-slice tags, so that the second slice reads what
// the bank holds. Every thread uses its own lines, with the home slice pair rotated by thread.
int alp_main(unsigned tid) {
  int errors = 0;
  unsigned slices = alp_num_slices();
  unsigned first = tid % slices;
  unsigned second = (tid + 1) % slices;
  uint64_t base = 0xc0b0000000000000ull | ((uint64_t)tid << 32);

  for (unsigned i = 0; i < 2; i++) {
    volatile uint64_t *a = alp_tag(&lines[tid][i][0], ALP_PTAG_SLICE(first));
    volatile uint64_t *b = alp_tag(&lines[tid][i][0], ALP_PTAG_SLICE(second));
    uint64_t v1 = base + 0x10 * i + 1, v2 = base + 0x10 * i + 2, v3 = base + 0x10 * i + 3;

    // clean: the bank holds the data and the first slice keeps its copy
    a[0] = v1;
    a[7] = ~v1;
    cbo_clean(a);
    alp_fence();
    if (b[0] != v1 || b[7] != ~v1 || a[0] != v1) errors++;

    // the second slice writes the bank behind the first slice's copy, which an eviction may drop
    b[0] = v2;
    cbo_flush(b);
    alp_fence();
    uint64_t stale = a[0];
    if (stale != v1 && stale != v2) errors++;

    // inval drops the stale copy, and the next load reads the bank
    cbo_inval(a);
    alp_fence();
    if (a[0] != v2 || a[7] != ~v1) errors++;

    // inval of a dirty line may discard the store or write it back first
    a[0] = v3;
    cbo_inval(a);
    alp_fence();
    uint64_t seen = a[0];
    if (seen != v2 && seen != v3) errors++;
    cbo_flush(a);
    cbo_flush(b);
    alp_fence();
  }
  return errors;
}
