#ifndef PERF_COMMON_H
#define PERF_COMMON_H

#include "alp_rt.h"

#define PERF_INHIBIT_ALL ALP_STR(ALP_COUNTINHIBIT_MASK)
#define PERF_CSR(name) ALP_STR(ALP_CSR_##name)

// counts of one window: the four event counters and mcycle
struct perf_counts {
  uint64_t event[ALP_HPM_COUNTERS];
  uint64_t cycles;
};

// stop every counter, select four events and clear the counts and mcycle
static inline void perf_arm(unsigned e3, unsigned e4, unsigned e5, unsigned e6) {
  __asm__ volatile(
      "li t0, " PERF_INHIBIT_ALL "\n"
      "csrw " PERF_CSR(MCOUNTINHIBIT) ", t0\n"
      "csrw " PERF_CSR(MHPMEVENT3) ", %0\n"
      "csrw " ALP_STR(ALP_CSR_MHPMEVENT(4)) ", %1\n"
      "csrw " ALP_STR(ALP_CSR_MHPMEVENT(5)) ", %2\n"
      "csrw " ALP_STR(ALP_CSR_MHPMEVENT(6)) ", %3\n"
      "csrw " PERF_CSR(MHPMCOUNTER3) ", zero\n"
      "csrw " ALP_STR(ALP_CSR_MHPMCOUNTER(4)) ", zero\n"
      "csrw " ALP_STR(ALP_CSR_MHPMCOUNTER(5)) ", zero\n"
      "csrw " ALP_STR(ALP_CSR_MHPMCOUNTER(6)) ", zero\n"
      "csrw mcycle, zero\n"
      :
      : "r"(e3), "r"(e4), "r"(e5), "r"(e6)
      : "t0");
}

static inline void perf_read(struct perf_counts *c) {
  __asm__ volatile(
      "csrr %0, " PERF_CSR(MHPMCOUNTER3) "\n"
      "csrr %1, " ALP_STR(ALP_CSR_MHPMCOUNTER(4)) "\n"
      "csrr %2, " ALP_STR(ALP_CSR_MHPMCOUNTER(5)) "\n"
      "csrr %3, " ALP_STR(ALP_CSR_MHPMCOUNTER(6)) "\n"
      "csrr %4, mcycle\n"
      : "=r"(c->event[0]), "=r"(c->event[1]), "=r"(c->event[2]), "=r"(c->event[3]), "=r"(c->cycles));
}

// the window of an asm block: counting starts and stops in MEM, so an instruction counts
// when it retires between the two writes
#define PERF_OPEN "csrw " PERF_CSR(MCOUNTINHIBIT) ", zero\n"
#define PERF_CLOSE "li t6, " PERF_INHIBIT_ALL "\ncsrw " PERF_CSR(MCOUNTINHIBIT) ", t6\n"

// failure code: window, counter and kind of check
#define PERF_FAIL(window, counter, upper) (((window) << 8) | ((counter) << 4) | ((upper) ? 2 : 1))

#endif
