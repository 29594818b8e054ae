#include "alp_rt.h"

#define MSTATUS_MIE 0x8
#define MIE_MSIE 0x8

void trace_traps_run(void);
void trace_direct_handler(void);

// the base of the second phase's handler, loaded from memory into mtvec
uint64_t trace_handler_base = (uint64_t)(uintptr_t)trace_direct_handler;
// interrupts taken, written by the handlers, a line per thread
volatile uint64_t trace_irq_seen[ALP_MAX_THREADS][8] __attribute__((aligned(64)));

// Vectored table: every exception enters at the base, interrupt cause c at base + 4c. The
// exception handlers step over the trapping instruction, the interrupt handlers clear MSIP.
__asm__(
    "  .text\n"
    "  .balign 256\n"
    "  .globl trace_vectors\n"
    "trace_vectors:\n"
    "  j trace_exception\n"
    "  j trace_unexpected\n"
    "  j trace_unexpected\n"
    "  .globl trace_vector_msi\n"
    "trace_vector_msi:\n"
    "  j trace_interrupt\n"
    "  j trace_unexpected\n"
    "  j trace_unexpected\n"
    "  j trace_unexpected\n"
    "  j trace_unexpected\n"

    "trace_exception:\n"
    "  csrr t6, mepc\n"
    "  addi t6, t6, 4\n"
    "  csrw mepc, t6\n"
    "  mret\n"

    // t1, t4 and t5 hold the control base, the thread's counter and its MSIP bit while
    // interrupts are enabled, so the handler uses them and changes only t6.
    "trace_interrupt:\n"
    "  sw t5, " ALP_STR(ALP_REG_MSIP_CLEAR) "(t1)\n"
    // the clear reaches MSIP after the store retires, so wait for it before the MRET
    "trace_msip_wait:\n"
    "  lw t6, " ALP_STR(ALP_REG_MSIP) "(t1)\n"
    "  and t6, t6, t5\n"
    "  bnez t6, trace_msip_wait\n"
    "  ld t6, 0(t4)\n"
    "  addi t6, t6, 1\n"
    "  sd t6, 0(t4)\n"
    "  mret\n"

    "trace_unexpected:\n"
    "  j alp_trap\n"

    // direct mode: one entry for both, told apart by mcause
    "  .balign 4\n"
    "  .globl trace_direct_handler\n"
    "trace_direct_handler:\n"
    "  csrr t6, mcause\n"
    "  bltz t6, trace_interrupt\n"
    "  j trace_exception\n");

// Traps of every kind in a fixed order; each one's label names the trapping instruction.
__asm__(
    "  .text\n"
    "  .balign 4\n"
    "  .globl trace_traps_run\n"
    "trace_traps_run:\n"
    "  la t0, trace_vectors\n"
    "  ori t0, t0, 1\n"
    "  csrw mtvec, t0\n"
    "  .globl trace_ecall_1\n"
    "trace_ecall_1:\n"
    "  ecall\n"
    "  .globl trace_ebreak_1\n"
    "trace_ebreak_1:\n"
    "  ebreak\n"
    "  .globl trace_illegal_1\n"
    "trace_illegal_1:\n"
    "  .word 0\n"
    "  li t1, " ALP_STR(ALP_CTRL_BASE) "\n"
    "  .globl trace_fault_1\n"
    "trace_fault_1:\n"
    "  lb t2, 0(t1)\n"

    // a software interrupt to the thread itself, through the vector
    "  csrr t2, mhartid\n"
    "  andi t2, t2, 31\n"
    "  slli t3, t2, 6\n"
    "  la t4, trace_irq_seen\n"
    "  add t4, t4, t3\n"
    "  li t5, 1\n"
    "  sll t5, t5, t2\n"
    "  li t3, " ALP_STR(MIE_MSIE) "\n"
    "  csrs mie, t3\n"
    "  csrsi mstatus, " ALP_STR(MSTATUS_MIE) "\n"
    "  sw t5, " ALP_STR(ALP_REG_MSIP_SET) "(t1)\n"
    "1:\n"
    "  ld t3, 0(t4)\n"
    "  beqz t3, 1b\n"
    "  csrci mstatus, " ALP_STR(MSTATUS_MIE) "\n"

    // the handler base loaded from memory, in direct mode
    "  la t0, trace_handler_base\n"
    "  ld t0, 0(t0)\n"
    "  csrw mtvec, t0\n"
    "  .globl trace_ecall_2\n"
    "trace_ecall_2:\n"
    "  ecall\n"
    "  csrsi mstatus, " ALP_STR(MSTATUS_MIE) "\n"
    "  sw t5, " ALP_STR(ALP_REG_MSIP_SET) "(t1)\n"
    "2:\n"
    "  ld t3, 0(t4)\n"
    "  addi t3, t3, -2\n"
    "  bnez t3, 2b\n"
    "  csrci mstatus, " ALP_STR(MSTATUS_MIE) "\n"
    "  li t3, " ALP_STR(MIE_MSIE) "\n"
    "  csrc mie, t3\n"
    "  la t0, alp_trap\n"
    "  csrw mtvec, t0\n"
    "  ret\n");

int alp_main(unsigned tid) {
  trace_traps_run();
  return trace_irq_seen[tid][0] == 2 ? 0 : 1;
}
