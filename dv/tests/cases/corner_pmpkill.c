#include "corner_trap.h"

#define PMP_R 0x01u
#define PMP_RWX 0x07u
#define PMP_NAPOT 0x18u
#define MSTATUS_MPRV (1ull << 17)
#define MSTATUS_MPP (3ull << 11)

#define QUADS 8
#define ROUNDS 32
#define WINDOW 640
#define STEP 40
#define UNTOUCHED 0x5a5a000000000000ull
#define RD_MARK 0x0123456789abcdefull

// words of a target line
#define W_COUNT 0
#define W_RESV 1
#define W_STORE_W 2
#define W_STORE_R 3
#define W_KEEP 7

// Quad q's killer (thread 4q) may only read line 0 of its entry, on slice q, and line 1, on
// slice q + 1. Thread 4q + 1 reserves line 0 of quad q, thread 4q + 2 line 1 of quad q - 1,
// and thread 4q + 3 writes both lines of slice q - 1.
uint64_t pmpkill_lines[QUADS][2][8] __attribute__((aligned(64)));
static uint64_t sc_wins[ALP_MAX_THREADS][8] __attribute__((aligned(64)));

static volatile uint64_t *line_of(unsigned quad, unsigned which) {
  return alp_tag(&pmpkill_lines[quad][which][0], ALP_PTAG_SLICE((quad + which) % QUADS));
}

static uint64_t napot(uint64_t base, uint64_t bytes) { return (base >> 2) | ((bytes >> 3) - 1); }

static inline void wait_until(uint64_t cycle) {
  while (alp_rdcycle() < cycle) {
  }
}

static inline void pause(unsigned steps) {
  for (unsigned k = 0; k < steps; k++) __asm__ volatile("nop");
}

// each helper returns the pc of the instruction that must fault, and leaves rd in *rd
static uint64_t killed_store(volatile uint64_t *p, uint64_t v) {
  uint64_t at;
  __asm__ volatile(
      "la %0, 1f\n"
      "1: sd %1, 0(%2)\n"
      : "=&r"(at)
      : "r"(v), "r"(p)
      : "memory");
  return at;
}

static uint64_t killed_amo(volatile uint64_t *p, uint64_t v, uint64_t *rd) {
  uint64_t at, out = RD_MARK;
  __asm__ volatile(
      "la %0, 1f\n"
      "1: amoadd.d %1, %2, (%3)\n"
      : "=&r"(at), "+r"(out)
      : "r"(v), "r"(p)
      : "memory");
  *rd = out;
  return at;
}

// the LR is allowed and sets the thread's reservation, so the SC is sent and then killed
static uint64_t killed_sc(volatile uint64_t *p, uint64_t v, uint64_t *rd) {
  uint64_t at, seen, out = RD_MARK;
  __asm__ volatile(
      "lr.d %2, (%4)\n"
      "la %0, 1f\n"
      "1: sc.d %1, %3, (%4)\n"
      : "=&r"(at), "+r"(out), "=&r"(seen)
      : "r"(v), "r"(p)
      : "memory");
  *rd = out;
  return at;
}

static int fault_ok(unsigned tid, uint64_t count_before, uint64_t at, volatile uint64_t *addr) {
  struct corner_trap *t = &corner_traps[tid];
  if (corner_trap_count(tid) != count_before + 1) return 1;
  return t->cause != CORNER_CAUSE_STORE_FAULT || t->epc != at || t->tval != (uint64_t)(uintptr_t)addr;
}

static int kill_round(unsigned tid, unsigned round) {
  int errors = 0;
  for (unsigned which = 0; which < 2; which++) {
    volatile uint64_t *line = line_of(tid / 4, which);
    uint64_t junk = 0xdead000000000000ull | ((uint64_t)round << 8) | which;
    uint64_t rd, traps, at;

    traps = corner_trap_count(tid);
    at = killed_store(&line[W_KEEP], junk);
    errors += fault_ok(tid, traps, at, &line[W_KEEP]);

    traps = corner_trap_count(tid);
    at = killed_amo(&line[W_COUNT], 0x10000, &rd);
    errors += fault_ok(tid, traps, at, &line[W_COUNT]) + (rd != RD_MARK);

    traps = corner_trap_count(tid);
    at = killed_sc(&line[W_RESV], junk, &rd);
    errors += fault_ok(tid, traps, at, &line[W_RESV]) + (rd != RD_MARK);

    traps = corner_trap_count(tid);
    at = killed_store(&line[W_RESV], junk);
    errors += fault_ok(tid, traps, at, &line[W_RESV]);
  }
  return errors;
}

static void killer_enter(unsigned tid) {
  volatile uint64_t *own = line_of(tid / 4, 0);
  volatile uint64_t *other = line_of(tid / 4, 1);
  uint64_t cfg = (PMP_NAPOT | PMP_R) | (uint64_t)(PMP_NAPOT | PMP_R) << 8 | (uint64_t)(PMP_NAPOT | PMP_RWX) << 16;
  __asm__ volatile("csrw pmpaddr0, %0" ::"r"(napot((uint64_t)(uintptr_t)own, 64)));
  __asm__ volatile("csrw pmpaddr1, %0" ::"r"(napot((uint64_t)(uintptr_t)other, 64)));
  __asm__ volatile("csrw pmpaddr2, %0" ::"r"(0x3fffffffull));
  __asm__ volatile("csrw pmpcfg0, %0" ::"r"(cfg) : "memory");
  __asm__ volatile("csrc mstatus, %0" ::"r"(MSTATUS_MPP) : "memory");
  __asm__ volatile("csrs mstatus, %0" ::"r"(MSTATUS_MPRV) : "memory");
}

static void killer_leave(void) {
  __asm__ volatile("csrc mstatus, %0" ::"r"(MSTATUS_MPRV) : "memory");
  __asm__ volatile("csrw pmpcfg0, zero" ::: "memory");
}

// In even rounds the line is reserved across the window and only loads and the killed
// requests reach it, so the SC must succeed. In odd rounds both legal threads add to the
// count and store their own word, at a time that moves across the killer's sequence.
static int reserver_round(unsigned tid, volatile uint64_t *line, unsigned round, uint64_t start) {
  if (round & 1) {
    wait_until(start + STEP * ((round / 2) % 8));
    __asm__ volatile("amoadd.d zero, %1, (%0)" : : "r"(&line[W_COUNT]), "r"(1ull) : "memory");
    line[W_STORE_R] = round;
    return 0;
  }
  uint64_t seen, failed;
  __asm__ volatile("lr.d %0, (%1)" : "=r"(seen) : "r"(&line[W_RESV]) : "memory");
  wait_until(start + WINDOW);
  __asm__ volatile("sc.d %0, %2, (%1)" : "=r"(failed) : "r"(&line[W_RESV]), "r"(seen + 1) : "memory");
  if (failed) return 1;
  sc_wins[tid][0]++;
  return 0;
}

static void writer_round(volatile uint64_t *first, volatile uint64_t *second, unsigned round, uint64_t start) {
  if (round & 1) {
    wait_until(start + STEP * ((round / 2 + 3) % 8));
    __asm__ volatile("amoadd.d zero, %1, (%0)" : : "r"(&first[W_COUNT]), "r"(1ull) : "memory");
    __asm__ volatile("amoadd.d zero, %1, (%0)" : : "r"(&second[W_COUNT]), "r"(1ull) : "memory");
    first[W_STORE_W] = round;
    second[W_STORE_W] = round;
    return;
  }
  uint64_t sum = 0;
  for (unsigned k = 0; k < WINDOW / STEP; k++) {
    wait_until(start + STEP * k + round % 8);
    sum += first[W_COUNT] + first[W_RESV] + second[W_COUNT] + second[W_RESV];
  }
  __asm__ volatile("" : : "r"(sum));
}

static int check_line(volatile uint64_t *line, unsigned quad, unsigned which) {
  int errors = 0;
  uint64_t base = UNTOUCHED | (quad << 4) | which;
  errors += line[W_COUNT] != base + ROUNDS;
  errors += line[W_RESV] != base + ROUNDS / 2;
  errors += line[W_STORE_W] != ROUNDS - 1;
  errors += line[W_STORE_R] != ROUNDS - 1;
  for (unsigned w = 4; w < 8; w++) errors += line[w] != base + w;
  return errors;
}

int alp_main(unsigned tid) {
  unsigned quad = tid / 4, role = tid % 4;
  unsigned prev = (quad + QUADS - 1) % QUADS;
  int errors = 0;
  if (alp_thread_mask() != 0xffffffffu) return 0x51;
  corner_trap_install(tid);

  // the reserver of each line writes its starting values
  volatile uint64_t *mine = role == 1 ? line_of(quad, 0) : role == 2 ? line_of(prev, 1) : 0;
  if (mine) {
    uint64_t base = UNTOUCHED | ((role == 1 ? quad : prev) << 4) | (role == 1 ? 0 : 1);
    mine[W_COUNT] = base;
    mine[W_RESV] = base;
    mine[W_STORE_W] = 0;
    mine[W_STORE_R] = 0;
    for (unsigned w = 4; w < 8; w++) mine[w] = base + w;
    sc_wins[tid][0] = 0;
  }
  alp_fence();
  alp_barrier(0);

  if (role == 0) killer_enter(tid);
  for (unsigned round = 0; round < ROUNDS; round++) {
    alp_barrier(0);
    uint64_t start = alp_rdcycle();
    if (role == 0) {
      pause(round % 8);
      errors += kill_round(tid, round);
    } else if (role == 3) {
      writer_round(line_of(prev, 0), line_of((quad + QUADS - 2) % QUADS, 1), round, start);
    } else {
      errors += reserver_round(tid, mine, round, start);
    }
  }
  if (role == 0) killer_leave();
  alp_fence();
  alp_barrier(0);

  if (role == 0) {
    errors += corner_trap_count(tid) != 8 * ROUNDS;
    errors += check_line(line_of(quad, 0), quad, 0);
    errors += check_line(line_of(quad, 1), quad, 1);
  }
  if (mine) errors += sc_wins[tid][0] != ROUNDS / 2;
  alp_barrier(0);
  return errors;
}
