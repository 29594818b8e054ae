#include "perf_common.h"

// bounds of the cycle events, from the latencies that the design states:
// local hit load-to-use 4, FPU pipe 7 cycles from issue, integer divide 9 plus the dividend's
// significant bits, a slice miss at least 10 cycles and its load-to-use at most 24, and hits
// to one slice taken one a cycle, in which a waiting request is served within 64 cycles
#define CHAIN 32
#define FP_CHAIN 16
#define DIVIDES 8
#define DIVIDEND 0xFFFF
#define DIVIDE_CYCLES (9 + 16)
#define FENCES 8
#define COLD_BLOCKS 8
#define WFIS 4
#define HOT_STORES 16
#define FAIRNESS_LIMIT 64
#define QUIET_CYCLES 1000

struct bound {
  unsigned event;
  uint64_t low;
  uint64_t high;
};

static uint64_t chain_word[8] __attribute__((aligned(64)));
static uint64_t fence_lines[FENCES][8] __attribute__((aligned(64)));
static uint64_t hot_lines[ALP_MAX_THREADS][8] __attribute__((aligned(64)));
static uint64_t wait_table[ALP_MAX_THREADS][8] __attribute__((aligned(64)));

// every count within its bounds, and none above the window's cycles
static int check(unsigned window, const struct bound b[ALP_HPM_COUNTERS], const struct perf_counts *c) {
  for (unsigned i = 0; i < ALP_HPM_COUNTERS; i++) {
    if (alp_thread_id() == 0) alp_result(4 * window + i, c->event[i]);
    if (c->event[i] < b[i].low) return PERF_FAIL(window, i, 0);
    if (c->event[i] > b[i].high || c->event[i] > c->cycles) return PERF_FAIL(window, i, 1);
  }
  return 0;
}

static void arm(const struct bound b[ALP_HPM_COUNTERS]) { perf_arm(b[0].event, b[1].event, b[2].event, b[3].event); }

#define REP(n) ".rept " ALP_STR(n) "\n"
#define ANY ~0ull

// dependent loads that hit in the own slice
static int window_load_chain(void) {
  static const struct bound b[] = {{ALP_EVENT_STALL_LOAD, CHAIN * 3 - 3, CHAIN * 3 + 8},
                                   {ALP_EVENT_LOAD, CHAIN, CHAIN},
                                   {ALP_EVENT_STALL_FPU, 0, 0},
                                   {ALP_EVENT_TAKEN, 0, 0}};
  struct perf_counts c;
  uint64_t p = (uint64_t)(uintptr_t)chain_word;
  chain_word[0] = p;
  __asm__ volatile("ld t0, 0(%0)\n fence rw, rw" ::"r"(p) : "t0", "memory");
  arm(b);
  __asm__ volatile("mv t0, %0\n" PERF_OPEN REP(CHAIN) "ld t0, 0(t0)\n .endr\n add t1, t0, zero\n" PERF_CLOSE
                   :
                   : "r"(p)
                   : "t0", "t1", "t6", "memory");
  perf_read(&c);
  return check(0, b, &c);
}

// dependent FP adds
static int window_fp_chain(void) {
  static const struct bound b[] = {{ALP_EVENT_STALL_FPU, FP_CHAIN * 6, (FP_CHAIN + 1) * 16},
                                   {ALP_EVENT_FP, FP_CHAIN + 1, FP_CHAIN + 1},
                                   {ALP_EVENT_STALL_LOAD, 0, 0},
                                   {ALP_EVENT_MULDIV, 0, 0}};
  struct perf_counts c;
  __asm__ volatile("fmv.d.x ft0, %0\n fmv.d.x ft1, %0\n fmv.x.d t0, ft1" ::"r"(0x3FF0000000000000ull)
                   : "t0", "ft0", "ft1");
  arm(b);
  __asm__ volatile(PERF_OPEN REP(FP_CHAIN) "fadd.d ft0, ft0, ft1\n .endr\n fmv.x.d t1, ft0\n" PERF_CLOSE
                   :
                   :
                   : "t1", "t6", "ft0", "ft1");
  perf_read(&c);
  return check(1, b, &c);
}

// dependent integer divides of a 16-bit dividend
static int window_divide_chain(void) {
  static const struct bound b[] = {{ALP_EVENT_STALL_FPU, DIVIDES * (DIVIDE_CYCLES - 5), (DIVIDES + 1) * 48},
                                   {ALP_EVENT_MULDIV, DIVIDES, DIVIDES},
                                   {ALP_EVENT_FP, 0, 0},
                                   {ALP_EVENT_STALL_LOAD, 0, 0}};
  struct perf_counts c;
  arm(b);
  __asm__ volatile("li t0, " ALP_STR(DIVIDEND) "\n li t2, 1\n" PERF_OPEN REP(DIVIDES) "div t0, t0, t2\n .endr\n"
                   "add t1, t0, zero\n" PERF_CLOSE
                   :
                   :
                   : "t0", "t1", "t2", "t6");
  perf_read(&c);
  return check(2, b, &c);
}

// fences behind loads that miss
static int window_fences(void) {
  static const struct bound b[] = {{ALP_EVENT_ORDER, FENCES * 6, FENCES * 32},
                                   {ALP_EVENT_LOAD, FENCES, FENCES},
                                   {ALP_EVENT_STALL_LOAD, 0, FENCES},
                                   {ALP_EVENT_MEM_WAIT, 0, ANY}};
  struct perf_counts c;
  alp_flush_range(fence_lines, sizeof fence_lines);
  arm(b);
  __asm__ volatile(PERF_OPEN
                   "ld t0, 0(%0)\n fence rw, rw\n ld t1, 64(%0)\n fence rw, rw\n"
                   "ld t2, 128(%0)\n fence rw, rw\n ld t3, 192(%0)\n fence rw, rw\n"
                   "ld t4, 256(%0)\n fence rw, rw\n ld t5, 320(%0)\n fence rw, rw\n"
                   "ld a6, 384(%0)\n fence rw, rw\n ld a7, 448(%0)\n fence rw, rw\n" PERF_CLOSE
                   :
                   : "r"(fence_lines)
                   : "t0", "t1", "t2", "t3", "t4", "t5", "a6", "a7", "t6", "memory");
  perf_read(&c);
  return check(3, b, &c);
}

// jumps into code that was never fetched
static int window_cold_fetch(void) {
  static const struct bound b[] = {{ALP_EVENT_FETCH_EMPTY, COLD_BLOCKS * 4, ANY},
                                   {ALP_EVENT_TAKEN, COLD_BLOCKS, COLD_BLOCKS},
                                   {ALP_EVENT_WFI, 0, 0},
                                   {ALP_EVENT_TRAP, 0, 0}};
  struct perf_counts c;
  arm(b);
  __asm__ volatile(PERF_OPEN
                   "j 1f\n .balign 256\n 1: j 2f\n .balign 256\n 2: j 3f\n .balign 256\n 3: j 4f\n .balign 256\n"
                   "4: j 5f\n .balign 256\n 5: j 6f\n .balign 256\n 6: j 7f\n .balign 256\n 7: j 8f\n .balign 256\n"
                   "8:\n" PERF_CLOSE
                   :
                   :
                   : "t6");
  perf_read(&c);
  return check(4, b, &c);
}

// WFI woken by the thread's own software interrupt, which it raises just before
static int window_wfi(unsigned tid) {
  static const struct bound b[] = {{ALP_EVENT_WFI, WFIS * 2, ANY},
                                   {ALP_EVENT_STORE, 2 * WFIS, 2 * WFIS},
                                   {ALP_EVENT_TRAP, 0, 0},
                                   {ALP_EVENT_ORDER, 0, 0}};
  struct perf_counts c;
  __asm__ volatile("csrc mstatus, %0\n csrs mie, %0" ::"r"(8));
  arm(b);
  __asm__ volatile(PERF_OPEN REP(WFIS)
                   "sw %2, 0(%0)\n wfi\n sw %2, 0(%1)\n"
                   "1: csrr t0, mip\n andi t0, t0, 8\n bnez t0, 1b\n"
                   ".endr\n" PERF_CLOSE
                   :
                   : "r"(ALP_CTRL_REG((uintptr_t)ALP_REG_MSIP_SET)), "r"(ALP_CTRL_REG((uintptr_t)ALP_REG_MSIP_CLEAR)),
                     "r"(1u << tid)
                   : "t0", "t6", "memory");
  perf_read(&c);
  __asm__ volatile("csrc mie, %0" ::"r"(8));
  return check(5, b, &c);
}

// every thread stores into a line of its own in slice 0, all at once
static int window_contention(unsigned tid) {
  static const struct bound b[] = {{ALP_EVENT_MEM_WAIT, 0, HOT_STORES * FAIRNESS_LIMIT},
                                   {ALP_EVENT_STORE, HOT_STORES, HOT_STORES},
                                   {ALP_EVENT_ORDER, 0, 0},
                                   {ALP_EVENT_LOAD, 0, 0}};
  struct perf_counts c;
  volatile uint64_t *hot = alp_tag(hot_lines[tid], ALP_PTAG_SLICE(0));
  volatile uint64_t *table = alp_tag(wait_table, ALP_PTAG_SLICE(1));
  arm(b);
  alp_barrier(1);
  __asm__ volatile(PERF_OPEN REP(HOT_STORES) "sd %1, 0(%0)\n .endr\n" PERF_CLOSE
                   :
                   : "r"(hot), "r"((uint64_t)tid)
                   : "t6", "memory");
  perf_read(&c);
  int code = check(6, b, &c);
  table[8 * tid] = c.event[0];
  alp_barrier(1);
  if (tid != 0 || code) return code;

  // Acceptance is one a cycle, so the k-th thread to finish waited for (k - 1) * HOT_STORES
  // stores of others; a quarter of that sum allows for the skew of the barrier release.
  unsigned threads = alp_num_threads();
  uint64_t sum = 0;
  uint64_t most = 0;
  for (unsigned t = 0; t < ALP_MAX_THREADS; t++) {
    if (!((alp_thread_mask() >> t) & 1)) continue;
    sum += table[8 * t];
    if (table[8 * t] > most) most = table[8 * t];
  }
  alp_result(28, sum);
  alp_result(29, most);
  if (sum < (uint64_t)HOT_STORES * threads * (threads - 1) / 8) return PERF_FAIL(7, 0, 0);
  return 0;
}

int alp_main(unsigned tid) {
  int code = 0;

  // The contention lines are brought in first, and thread 0 starts its windows once the
  // others have gone on to poll the next barrier, so that no other access meets its own.
  *(volatile uint64_t *)alp_tag(hot_lines[tid], ALP_PTAG_SLICE(0)) = tid;
  alp_fence();
  alp_barrier(0);
  if (tid == 0) {
    uint64_t until = alp_rdcycle() + QUIET_CYCLES;
    while (alp_rdcycle() < until) {
    }
    code = window_load_chain();
    if (!code) code = window_fp_chain();
    if (!code) code = window_divide_chain();
    if (!code) code = window_fences();
    if (!code) code = window_cold_fetch();
    if (!code) code = window_wfi(tid);
  }
  // every thread takes part, also after a failure, so that none waits at the barrier
  int contention = window_contention(tid);
  return code ? code : contention;
}
