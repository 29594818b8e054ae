#include "alp_rt.h"

// three vectors of four times the combined 256 KB of the slices
#define PER_THREAD 1344
#define SCALAR 3.0

enum { R_CYCLES, R_BYTES, R_THREADS };

static double triad_a[ALP_MAX_THREADS][PER_THREAD] __attribute__((aligned(64)));
static double triad_b[ALP_MAX_THREADS][PER_THREAD] __attribute__((aligned(64)));
static double triad_c[ALP_MAX_THREADS][PER_THREAD] __attribute__((aligned(64)));

int alp_main(unsigned tid) {
  double *a = triad_a[tid];
  double *b = triad_b[tid];
  double *c = triad_c[tid];
  for (unsigned i = 0; i < PER_THREAD; i++) {
    b[i] = (double)i;
    c[i] = (double)(tid + 1);
  }
  alp_barrier(0);
  uint64_t start = alp_rdcycle();

  // four elements at a time, so that four loads are in flight
  for (unsigned i = 0; i < PER_THREAD; i += 4) {
    double b0 = b[i], b1 = b[i + 1], b2 = b[i + 2], b3 = b[i + 3];
    double c0 = c[i], c1 = c[i + 1], c2 = c[i + 2], c3 = c[i + 3];
    a[i] = b0 + SCALAR * c0;
    a[i + 1] = b1 + SCALAR * c1;
    a[i + 2] = b2 + SCALAR * c2;
    a[i + 3] = b3 + SCALAR * c3;
  }
  alp_fence();
  alp_barrier(0);
  uint64_t end = alp_rdcycle();

  int errors = 0;
  for (unsigned i = 0; i < PER_THREAD; i += 97)
    if (a[i] != (double)i + SCALAR * (tid + 1)) errors++;
  if (alp_rank(tid) == 0) {
    unsigned n = alp_num_threads();
    alp_result(R_CYCLES, end - start);
    alp_result(R_BYTES, 3ull * sizeof(double) * PER_THREAD * n);
    alp_result(R_THREADS, n);
  }
  return errors;
}
