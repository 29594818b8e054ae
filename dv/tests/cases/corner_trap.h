#ifndef CORNER_TRAP_H
#define CORNER_TRAP_H

#include "alp_rt.h"

// what the last expected trap of a thread left, and how many were taken
struct corner_trap {
  uint64_t cause;
  uint64_t epc;
  uint64_t tval;
  uint64_t count;
  uint64_t scratch;
};

static struct corner_trap corner_traps[ALP_MAX_THREADS] __attribute__((aligned(64)));

// Records the trap and resumes after the faulting instruction (the programs are built
// without compressed instructions). mscratch holds the record, so no register is lost.
__asm__(
    "  .section .text.corner_trap, \"ax\"\n"
    "  .balign 4\n"
    "corner_trap_entry:\n"
    "  csrrw t6, mscratch, t6\n"
    "  sd t5, 32(t6)\n"
    "  csrr t5, mcause\n"
    "  sd t5, 0(t6)\n"
    "  csrr t5, mepc\n"
    "  sd t5, 8(t6)\n"
    "  addi t5, t5, 4\n"
    "  csrw mepc, t5\n"
    "  csrr t5, mtval\n"
    "  sd t5, 16(t6)\n"
    "  ld t5, 24(t6)\n"
    "  addi t5, t5, 1\n"
    "  sd t5, 24(t6)\n"
    "  ld t5, 32(t6)\n"
    "  csrrw t6, mscratch, t6\n"
    "  mret\n"
    "  .text\n");

extern char corner_trap_entry[];

static inline void corner_trap_install(unsigned tid) {
  struct corner_trap *t = &corner_traps[tid];
  t->count = 0;
  __asm__ volatile("csrw mscratch, %0" ::"r"(t) : "memory");
  __asm__ volatile("csrw mtvec, %0" ::"r"(corner_trap_entry) : "memory");
}

static inline uint64_t corner_trap_count(unsigned tid) {
  return *(volatile uint64_t *)&corner_traps[tid].count;
}

static inline uint64_t corner_msterr(void) {
  uint64_t v;
  __asm__ volatile("csrr %0, " ALP_STR(ALP_CSR_MSTERR) : "=r"(v));
  return v;
}

static inline void corner_msterr_clear(void) { __asm__ volatile("csrw " ALP_STR(ALP_CSR_MSTERR) ", zero" ::: "memory"); }

#define CORNER_CAUSE_LOAD_FAULT 5
#define CORNER_CAUSE_STORE_FAULT 7

#endif
