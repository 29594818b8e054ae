#include "alp_rt.h"

#define PER_THREAD 32
#define STREAM_N (ALP_THREADS * PER_THREAD)
#define SCALAR 3.0

static double stream_a[STREAM_N] __attribute__((aligned(64)));
static double stream_b[STREAM_N] __attribute__((aligned(64)));
static double stream_c[STREAM_N] __attribute__((aligned(64)));

ALP_REGION(stream_a, ALP_PTAG_PRIVATE);
ALP_REGION(stream_b, ALP_PTAG_PRIVATE);
ALP_REGION(stream_c, ALP_PTAG_PRIVATE);

// every thread works on its own lines, placed in its own quad's slice
int alp_main(unsigned tid) {
  unsigned first = tid * PER_THREAD;
  double *a = &stream_a[first];
  double *b = &stream_b[first];
  double *c = &stream_c[first];
  for (unsigned i = 0; i < PER_THREAD; i++) {
    a[i] = (double)(first + i);
    b[i] = 2.0 * (first + i) + 1.0;
    c[i] = 0.5 * (first + i);
  }
  alp_barrier(0);
  for (unsigned i = 0; i < PER_THREAD; i++) c[i] = a[i];
  alp_barrier(0);
  for (unsigned i = 0; i < PER_THREAD; i++) b[i] = SCALAR * c[i];
  alp_barrier(0);
  for (unsigned i = 0; i < PER_THREAD; i++) c[i] = a[i] + b[i];
  alp_barrier(0);
  for (unsigned i = 0; i < PER_THREAD; i++) a[i] = b[i] + SCALAR * c[i];
  alp_barrier(0);

  int errors = 0;
  for (unsigned i = 0; i < PER_THREAD; i++) {
    double x = (double)(first + i);
    if (c[i] != 4.0 * x || b[i] != 3.0 * x || a[i] != 15.0 * x) errors++;
  }
  alp_flush_range(a, PER_THREAD * sizeof(double));
  alp_flush_range(b, PER_THREAD * sizeof(double));
  alp_flush_range(c, PER_THREAD * sizeof(double));
  return errors;
}
