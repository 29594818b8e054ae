#include "alp_rt_defs.h"

  .section .text.init, "ax"
  .globl _start
_start:
  // the retire monitor names each hart by this first write of mhartid
  csrr a0, mhartid
  andi s0, a0, ALP_THREAD_MASK

  la t0, alp_trap
  csrw mtvec, t0

  // thread control block at the top of the thread's stack slot
  la t0, __stack_top
  slli t1, s0, ALP_STACK_SHIFT
  sub tp, t0, t1
  addi tp, tp, -ALP_TCB_BYTES
  mv sp, tp

  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop

  li t0, ALP_MSTATUS_FS_INITIAL
  csrs mstatus, t0
  csrw fcsr, zero

  mv a0, s0
  call alp_start
1:
  wfi
  j 1b

  .balign 4
  .globl alp_trap
alp_trap:
  csrr a0, mcause
  csrr a1, mepc
  csrr a2, mtval
  la sp, alp_trap_stack_top
  csrr t0, mhartid
  andi t0, t0, ALP_THREAD_MASK
  slli t0, t0, 6
  sub sp, sp, t0
  call alp_trap_report
2:
  wfi
  j 2b
