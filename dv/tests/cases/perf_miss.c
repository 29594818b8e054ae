#include "alp_rt.h"
#include "perf_miss.h"

static uint64_t perf_lines[PERF_MISS_LINES][ALP_LINE_BYTES / 8] __attribute__((aligned(64)));
uint64_t perf_miss_counts[ALP_MAX_THREADS][PERF_MISS_EVENTS] __attribute__((aligned(64)));

#define INHIBIT_ALL ALP_STR(ALP_COUNTINHIBIT_MASK)

// one access between an open and a closed window; the fence holds the close until the
// answer has been written or dropped
#define WINDOW(body, ...)                                                            \
  __asm__ volatile("csrw " ALP_STR(ALP_CSR_MCOUNTINHIBIT) ", zero\n" body            \
                   "\nfence rw, rw\n"                                                \
                   "li t6, " INHIBIT_ALL "\n"                                        \
                   "csrw " ALP_STR(ALP_CSR_MCOUNTINHIBIT) ", t6\n" __VA_ARGS__ : "t0", "t6", "memory")

static void step(const struct perf_miss_step *s) {
  volatile uint64_t *p = alp_tag(&perf_lines[s->line][s->word], s->tag);
  uint64_t one = 1;
  switch (s->op) {
    case PERF_LD: WINDOW("ld t0, 0(%0)", ::"r"(p)); break;
    case PERF_LW: WINDOW("lw t0, 0(%0)", ::"r"(p)); break;
    case PERF_LD_X0: WINDOW("ld x0, 0(%0)", ::"r"(p)); break;
    case PERF_LR_D: WINDOW("lr.d t0, (%0)", ::"r"(p)); break;
    case PERF_LR_W: WINDOW("lr.w t0, (%0)", ::"r"(p)); break;
    case PERF_AMO_D: WINDOW("amoadd.d t0, %1, (%0)", ::"r"(p), "r"(one)); break;
    case PERF_AMO_W: WINDOW("amoadd.w t0, %1, (%0)", ::"r"(p), "r"(one)); break;
    case PERF_SD: WINDOW("sd %1, 0(%0)", ::"r"(p), "r"(one)); break;
    case PERF_FLUSH: WINDOW("cbo.flush (%0)", ::"r"(p)); break;
    case PERF_CTRL: WINDOW("lw t0, 0(%0)", ::"r"((uintptr_t)ALP_CTRL_REG(ALP_REG_CONFIG))); break;
  }
}

int alp_main(unsigned tid) {
  __asm__ volatile(
      "li t0, " INHIBIT_ALL "\n"
      "csrw " ALP_STR(ALP_CSR_MCOUNTINHIBIT) ", t0\n"
      "li t0, " ALP_STR(ALP_EVENT_MISS) "\n"
      "csrw " ALP_STR(ALP_CSR_MHPMEVENT3) ", t0\n"
      "li t0, " ALP_STR(ALP_EVENT_LOAD) "\n"
      "csrw " ALP_STR(ALP_CSR_MHPMEVENT(4)) ", t0\n"
      "li t0, " ALP_STR(ALP_EVENT_ATOMIC) "\n"
      "csrw " ALP_STR(ALP_CSR_MHPMEVENT(5)) ", t0\n"
      "li t0, " ALP_STR(ALP_EVENT_STORE) "\n"
      "csrw " ALP_STR(ALP_CSR_MHPMEVENT(6)) ", t0\n"
      "csrw " ALP_STR(ALP_CSR_MHPMCOUNTER3) ", zero\n"
      "csrw " ALP_STR(ALP_CSR_MHPMCOUNTER(4)) ", zero\n"
      "csrw " ALP_STR(ALP_CSR_MHPMCOUNTER(5)) ", zero\n"
      "csrw " ALP_STR(ALP_CSR_MHPMCOUNTER(6)) ", zero\n" ::: "t0");

  for (unsigned i = 0; i < PERF_MISS_STEPS; i++) {
    alp_barrier(0);
    if (perf_miss_steps[i].thread == tid) step(&perf_miss_steps[i]);
  }
  alp_barrier(0);

  uint64_t counts[PERF_MISS_EVENTS];
  __asm__ volatile(
      "csrr %0, " ALP_STR(ALP_CSR_MHPMCOUNTER3) "\n"
      "csrr %1, " ALP_STR(ALP_CSR_MHPMCOUNTER(4)) "\n"
      "csrr %2, " ALP_STR(ALP_CSR_MHPMCOUNTER(5)) "\n"
      "csrr %3, " ALP_STR(ALP_CSR_MHPMCOUNTER(6)) "\n"
      : "=r"(counts[0]), "=r"(counts[1]), "=r"(counts[2]), "=r"(counts[3]));
  volatile uint64_t *out = alp_tag(perf_miss_counts[tid], ALP_PTAG_ALL);
  for (unsigned e = 0; e < PERF_MISS_EVENTS; e++) out[e] = counts[e];
  alp_flush_range(out, sizeof(perf_miss_counts[0]));
  return 0;
}
