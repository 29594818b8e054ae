#include "perf_common.h"

#define REPEAT "4"
#define REMOTE_OFFSET 0x2000

static uint64_t load_line[8] __attribute__((aligned(64)));
static uint64_t store_line[8] __attribute__((aligned(64)));
static uint64_t atomic_line[8] __attribute__((aligned(64)));

struct window {
  unsigned events[ALP_HPM_COUNTERS];
  uint64_t expected[ALP_HPM_COUNTERS];
};

// skips the trapping instruction, with t6 as its only register
__asm__(
    ".section .text\n"
    ".balign 4\n"
    "perf_skip:\n"
    "csrr t6, mepc\n"
    "addi t6, t6, 4\n"
    "csrw mepc, t6\n"
    "mret\n");
extern char perf_skip[];

static int check(unsigned window, const struct window *w, const struct perf_counts *c) {
  for (unsigned i = 0; i < ALP_HPM_COUNTERS; i++) {
    alp_result(4 * window + i, c->event[i]);
    if (c->event[i] != w->expected[i]) return PERF_FAIL(window, i, c->event[i] > w->expected[i]);
  }
  return 0;
}

// loads, stores, atomics and multiplies of every kind
static int window_memory(void) {
  static const struct window w = {{ALP_EVENT_LOAD, ALP_EVENT_STORE, ALP_EVENT_ATOMIC, ALP_EVENT_MULDIV},
                                  {4 * 9, 4 * 6, 4 * 5, 4 * 13}};
  struct perf_counts c;
  perf_arm(w.events[0], w.events[1], w.events[2], w.events[3]);
  __asm__ volatile(PERF_OPEN
                   ".rept " REPEAT "\n"
                   "ld t0, 0(%0)\n lw t1, 8(%0)\n lh t2, 16(%0)\n lb t3, 24(%0)\n lbu t4, 32(%0)\n"
                   "lhu t5, 40(%0)\n lwu t0, 48(%0)\n fld ft0, 56(%0)\n flw ft1, 8(%0)\n"
                   "sd t0, 0(%1)\n sw t1, 8(%1)\n sh t2, 16(%1)\n sb t3, 24(%1)\n fsd ft0, 32(%1)\n fsw ft1, 40(%1)\n"
                   "amoadd.d t0, t1, (%2)\n amoswap.w t1, t2, (%2)\n lr.d t2, (%2)\n sc.d t3, t2, (%2)\n"
                   "sc.d t4, t2, (%2)\n"
                   "mul t0, t1, t2\n mulh t0, t1, t2\n mulhsu t0, t1, t2\n mulhu t0, t1, t2\n mulw t0, t1, t2\n"
                   "div t0, t1, %3\n divu t0, t1, %3\n rem t0, t1, %3\n remu t0, t1, %3\n divw t0, t1, %3\n"
                   "divuw t0, t1, %3\n remw t0, t1, %3\n remuw t0, t1, %3\n"
                   "add t0, t0, t1\n fadd.d ft0, ft0, ft1\n"
                   ".endr\n" PERF_CLOSE
                   :
                   : "r"(load_line), "r"(store_line), "r"(atomic_line), "r"(7ull)
                   : "t0", "t1", "t2", "t3", "t4", "t5", "t6", "ft0", "ft1", "memory");
  perf_read(&c);
  return check(0, &w, &c);
}

// taken and untaken branches, jumps, and traps that retire nothing
static int window_control(void) {
  static const struct window w = {{ALP_EVENT_TAKEN, ALP_EVENT_TRAP, ALP_EVENT_LOAD, ALP_EVENT_STORE},
                                  {4 * 3, 4 * 5, 4 * 1, 4 * 1}};
  struct perf_counts c;
  uint64_t handler;
  __asm__ volatile("csrr %0, mtvec\n csrw mtvec, %1" : "=&r"(handler) : "r"(perf_skip));
  perf_arm(w.events[0], w.events[1], w.events[2], w.events[3]);
  __asm__ volatile(PERF_OPEN
                   ".rept " REPEAT "\n"
                   "beq zero, zero, 1f\n"
                   "1: bne zero, zero, 2f\n"
                   "2: jal t0, 3f\n"
                   "3: auipc t1, 0\n addi t1, t1, 12\n jalr zero, 0(t1)\n"
                   "ld t2, 0(%0)\n sd t2, 8(%0)\n"
                   "ld t3, 0(zero)\n sd t3, 0(zero)\n ld t3, 1(%0)\n ecall\n ebreak\n"
                   ".endr\n" PERF_CLOSE
                   :
                   : "r"(load_line)
                   : "t0", "t1", "t2", "t3", "t6", "memory");
  perf_read(&c);
  __asm__ volatile("csrw mtvec, %0" ::"r"(handler));
  return check(1, &w, &c);
}

// FP operations, and accesses to another cluster and to the own one through the remote window
static int window_fp_remote(void) {
  static const struct window w = {{ALP_EVENT_FP, ALP_EVENT_REMOTE, ALP_EVENT_LOAD, ALP_EVENT_STORE},
                                  {4 * 15, 4 * 3, 4 * 3, 4 * 2}};
  struct perf_counts c;
  unsigned own = (alp_ctrl_read(ALP_REG_CONFIG) >> ALP_CONFIG_CLUSTER_SHIFT) & ALP_CONFIG_FIELD_MASK;
  uint64_t other = ALP_REMOTE_ADDR((uint64_t)(own ^ 1), (uint64_t)ALP_PTAG_ALL, (uint64_t)REMOTE_OFFSET);
  uint64_t self = ALP_REMOTE_ADDR((uint64_t)own, (uint64_t)ALP_PTAG_ALL, alp_offset(load_line));
  perf_arm(w.events[0], w.events[1], w.events[2], w.events[3]);
  __asm__ volatile("fmv.d.x ft1, %3\n fmv.d.x ft2, %4\n" PERF_OPEN
                   ".rept " REPEAT "\n"
                   "fadd.d ft0, ft1, ft2\n fsub.d ft0, ft1, ft2\n fmul.d ft0, ft1, ft2\n"
                   "fmadd.d ft3, ft0, ft1, ft2\n fdiv.d ft4, ft1, ft2\n fsqrt.d ft4, ft1\n"
                   "fcvt.d.l ft5, t0\n fcvt.l.d t1, ft1\n fmv.x.d t2, ft1\n fmv.d.x ft6, t2\n"
                   "fsgnj.d ft7, ft1, ft2\n feq.d t3, ft1, ft2\n fmin.d ft8, ft1, ft2\n fadd.s ft9, ft1, ft2\n"
                   "fclass.d t4, ft1\n"
                   "fld ft10, 0(%0)\n fsd ft10, 8(%0)\n"
                   "ld t5, 0(%1)\n sd t5, 8(%1)\n amoadd.d t4, t5, (%1)\n"
                   "ld t0, 0(%2)\n"
                   ".endr\n" PERF_CLOSE
                   :
                   : "r"(store_line), "r"(other), "r"(self), "r"(0x4008000000000000ull), "r"(0x3FF8000000000000ull)
                   : "t0", "t1", "t2", "t3", "t4", "t5", "t6", "ft0", "ft1", "ft2", "ft3", "ft4", "ft5", "ft6",
                     "ft7", "ft8", "ft9", "ft10", "memory");
  perf_read(&c);
  return check(2, &w, &c);
}

int alp_main(unsigned tid) {
  if (tid != 0) return 0;
  for (unsigned i = 0; i < 8; i++) load_line[i] = 0x0102030405060708ull * (i + 1);
  int code = window_memory();
  if (!code) code = window_control();
  if (!code) code = window_fp_remote();
  return code;
}
