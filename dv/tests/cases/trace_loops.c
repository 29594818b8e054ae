#include "alp_rt.h"

// Entry points that the trace scenarios set as BOOT_PC. Each thread loads its iteration count
// from trace_iterations, which the host writes before the start, runs its loop and then waits
// in WFI with interrupts disabled, so that it retires nothing more. A count of zero is not
// allowed, since the loop would then run 2^64 times.
uint64_t trace_iterations[ALP_MAX_THREADS] __attribute__((aligned(64))) = {1};

// one taken branch every two instructions
__asm__(
    "  .text\n"
    "  .balign 64\n"
    "  .globl trace_tight_entry\n"
    "trace_tight_entry:\n"
    "  csrr t0, mhartid\n"
    "  andi t0, t0, 31\n"
    "  slli t0, t0, 3\n"
    "  la t1, trace_iterations\n"
    "  add t1, t1, t0\n"
    "  ld t2, 0(t1)\n"
    "  .globl trace_tight_loop\n"
    "trace_tight_loop:\n"
    "  addi t2, t2, -1\n"
    "  bnez t2, trace_tight_loop\n"
    "  .globl trace_tight_park\n"
    "trace_tight_park:\n"
    "  wfi\n"
    "  j trace_tight_park\n");

// eight instructions an iteration
__asm__(
    "  .text\n"
    "  .balign 64\n"
    "  .globl trace_slow_entry\n"
    "trace_slow_entry:\n"
    "  csrr t0, mhartid\n"
    "  andi t0, t0, 31\n"
    "  slli t0, t0, 3\n"
    "  la t1, trace_iterations\n"
    "  add t1, t1, t0\n"
    "  ld t2, 0(t1)\n"
    "  .globl trace_slow_loop\n"
    "trace_slow_loop:\n"
    "  addi t2, t2, -1\n"
    "  addi t3, t3, 1\n"
    "  addi t4, t4, 1\n"
    "  addi t5, t5, 1\n"
    "  addi t3, t3, 1\n"
    "  addi t4, t4, 1\n"
    "  addi t5, t5, 1\n"
    "  bnez t2, trace_slow_loop\n"
    "  .globl trace_slow_park\n"
    "trace_slow_park:\n"
    "  wfi\n"
    "  j trace_slow_park\n");

// every iteration writes the count left into the thread's mailbox, which the host reads
__asm__(
    "  .text\n"
    "  .balign 64\n"
    "  .globl trace_count_entry\n"
    "trace_count_entry:\n"
    "  csrr t0, mhartid\n"
    "  andi t0, t0, 31\n"
    "  slli t4, t0, 2\n"
    "  li t3, " ALP_STR(ALP_CTRL_BASE) " + " ALP_STR(ALP_REG_MAILBOX(0)) "\n"
    "  add t3, t3, t4\n"
    "  slli t0, t0, 3\n"
    "  la t1, trace_iterations\n"
    "  add t1, t1, t0\n"
    "  ld t2, 0(t1)\n"
    "  .globl trace_count_loop\n"
    "trace_count_loop:\n"
    "  addi t2, t2, -1\n"
    "  .globl trace_count_store\n"
    "trace_count_store:\n"
    "  sw t2, 0(t3)\n"
    "  addi t5, t5, 1\n"
    "  addi t5, t5, 1\n"
    "  bnez t2, trace_count_loop\n"
    "  .globl trace_count_park\n"
    "trace_count_park:\n"
    "  wfi\n"
    "  j trace_count_park\n");

// straight-line code, long enough for a SEQ record
__asm__(
    "  .text\n"
    "  .balign 64\n"
    "  .globl trace_straight_entry\n"
    "trace_straight_entry:\n"
    "  .rept 4200\n"
    "  addi t3, t3, 1\n"
    "  .endr\n"
    "  .globl trace_straight_park\n"
    "trace_straight_park:\n"
    "  wfi\n"
    "  j trace_straight_park\n");

int alp_main(unsigned tid) {
  (void)tid;
  return 0;
}
