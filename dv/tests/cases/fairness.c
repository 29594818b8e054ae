#include "alp_rt.h"

#define SAMPLES 64
#define PROBE 31

enum { R_WORST, R_OVERHEAD, R_TOTAL, R_SAMPLES };

static uint64_t hot[ALP_MAX_THREADS][8] __attribute__((aligned(64)));
static uint64_t stop_flag[8] __attribute__((aligned(64)));

// sixteen loads and stores to the thread's own line, four loads in flight
static void hammer(volatile uint64_t *line) {
  __asm__ volatile(
      ".rept 4\n"
      "ld t0, 0(%0)\n"
      "sd t0, 8(%0)\n"
      "ld t1, 16(%0)\n"
      "sd t1, 24(%0)\n"
      "ld t2, 32(%0)\n"
      "sd t2, 40(%0)\n"
      "ld t3, 48(%0)\n"
      "sd t3, 56(%0)\n"
      ".endr\n"
      :
      : "r"(line)
      : "t0", "t1", "t2", "t3", "memory");
}

int alp_main(unsigned tid) {
  volatile uint64_t *line = alp_tag(&hot[tid][0], ALP_PTAG_SLICE(0));
  volatile uint64_t *stop = alp_tag(stop_flag, ALP_PTAG_SLICE(2));
  line[0] = tid;
  alp_barrier(0);

  if (tid == PROBE) {
    uint64_t worst = 0, total = 0;
    uint64_t overhead = alp_rdcycle_cost();
    uint64_t settle = alp_rdcycle() + 200;
    while (alp_rdcycle() < settle) {
    }
    for (unsigned s = 0; s < SAMPLES; s++) {
      uint64_t start, end, value;
      __asm__ volatile(
          "rdcycle %0\n"
          "ld %2, 0(%3)\n"
          "addi %2, %2, 1\n"
          "rdcycle %1\n"
          : "=&r"(start), "=&r"(end), "=&r"(value)
          : "r"(line)
          : "memory");
      uint64_t wait = end - start - overhead;
      total += wait;
      if (wait > worst) worst = wait;
    }
    *stop = 1;
    alp_fence();
    alp_result(R_WORST, worst);
    alp_result(R_OVERHEAD, overhead);
    alp_result(R_TOTAL, total);
    alp_result(R_SAMPLES, SAMPLES);
  } else {
    while (!*stop) hammer(line);
  }
  alp_barrier(0);
  return 0;
}
