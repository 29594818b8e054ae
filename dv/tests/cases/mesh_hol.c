#include "alp_rt.h"
#include "mesh_hol.h"

static uint64_t hot[ALP_MAX_THREADS][8] __attribute__((aligned(64)));

static volatile uint64_t *remote(unsigned cluster, uint64_t off) {
  uint64_t addr = (uint64_t)ALP_REMOTE_ADDR((uint64_t)cluster, (uint64_t)ALP_PTAG_ALL, off);
  return (volatile uint64_t *)(uintptr_t)addr;
}

static unsigned mailbox(unsigned index) { return alp_ctrl_read(ALP_REG_MAILBOX(index)); }

static void pause(unsigned cycles) {
  uint64_t until = alp_rdcycle() + cycles;
  while (alp_rdcycle() < until) {
  }
}

static void wait_gate(unsigned phase) {
  while (mailbox(HOL_GATE_MAILBOX) < phase) pause(40);
}

static void done(unsigned tid, unsigned phase) {
  alp_fence();
  *remote(HOL_REPORT_CLUSTER, HOL_DONE_OFF + 8 * tid) = phase;
  alp_fence();
}

static volatile uint64_t *data(unsigned index) {
  return remote(HOL_DATA_CLUSTER, HOL_DATA_OFF + 8 * (index % HOL_DATA_WORDS));
}

// load-to-use of single loads to the east neighbor, worst and best
static int probe(unsigned tid, unsigned first, uint64_t *worst, uint64_t *best) {
  uint64_t overhead = alp_rdcycle_cost();
  int errors = 0;
  *worst = 0;
  *best = ~0ull;
  for (unsigned i = 0; i < HOL_PROBE_LOADS; i++) {
    unsigned index = first + tid * HOL_PROBE_LOADS + i;
    uint64_t start, end, value;
    __asm__ volatile(
        "rdcycle %0\n"
        "ld %2, 0(%3)\n"
        "addi %2, %2, 0\n"
        "rdcycle %1\n"
        : "=&r"(start), "=&r"(end), "=&r"(value)
        : "r"(data(index))
        : "memory");
    uint64_t wait = end - start - overhead;
    if (wait > *worst) *worst = wait;
    if (wait < *best) *best = wait;
    errors += value != HOL_PATTERN(index % HOL_DATA_WORDS);
  }
  return errors;
}

// four loads in flight per turn, each checked
static int flood(unsigned tid) {
  int errors = 0;
  for (unsigned turn = 0; turn < HOL_FLOOD_TURNS; turn++) {
    unsigned index = tid * 4 * HOL_FLOOD_TURNS + 4 * turn;
    uint64_t v0, v1, v2, v3;
    __asm__ volatile(
        "ld %0, 0(%4)\n"
        "ld %1, 0(%5)\n"
        "ld %2, 0(%6)\n"
        "ld %3, 0(%7)\n"
        : "=&r"(v0), "=&r"(v1), "=&r"(v2), "=&r"(v3)
        : "r"(data(index)), "r"(data(index + 1)), "r"(data(index + 2)), "r"(data(index + 3))
        : "memory");
    errors += v0 != HOL_PATTERN(index % HOL_DATA_WORDS);
    errors += v1 != HOL_PATTERN((index + 1) % HOL_DATA_WORDS);
    errors += v2 != HOL_PATTERN((index + 2) % HOL_DATA_WORDS);
    errors += v3 != HOL_PATTERN((index + 3) % HOL_DATA_WORDS);
  }
  return errors;
}

// loads and stores to the thread's own line in slice 0, four loads in flight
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
  int errors = 0;
  uint64_t value;

  wait_gate(HOL_PHASE_WARM);
  value = *data(tid);
  errors += value != HOL_PATTERN(tid);
  done(tid, HOL_PHASE_WARM);

  wait_gate(HOL_PHASE_IDLE);
  uint32_t flooders = mailbox(HOL_FLOOD_MAILBOX);
  uint32_t probes = mailbox(HOL_PROBE_MAILBOX);
  int is_probe = (probes >> tid) & 1;
  int is_flooder = (flooders >> tid) & 1;
  volatile uint64_t *figures = remote(HOL_REPORT_CLUSTER, HOL_FIGURE_OFF + 8 * HOL_FIG_WORDS * tid);
  uint64_t worst, best;
  if (is_probe) {
    errors += probe(tid, 0, &worst, &best);
    figures[HOL_FIG_IDLE_WORST] = worst;
    figures[HOL_FIG_IDLE_BEST] = best;
  }
  done(tid, HOL_PHASE_IDLE);

  wait_gate(HOL_PHASE_FLOOD);
  if (is_flooder) {
    errors += flood(tid);
  } else if (is_probe) {
    wait_gate(HOL_PHASE_PROBE);
    errors += probe(tid, HOL_DATA_WORDS / 2, &worst, &best);
    figures[HOL_FIG_STALL_WORST] = worst;
    figures[HOL_FIG_STALL_BEST] = best;
  }
  done(tid, HOL_PHASE_FLOOD);

  wait_gate(HOL_PHASE_HAMMER);
  volatile uint64_t *line = alp_tag(&hot[tid][0], ALP_PTAG_SLICE(0));
  while (mailbox(HOL_GATE_MAILBOX) < HOL_PHASE_QUIET)
    for (unsigned i = 0; i < 8; i++) hammer(line);
  done(tid, HOL_PHASE_HAMMER);

  wait_gate(HOL_PHASE_END);
  return errors;
}
