#include "csr_common.h"

#define CLEAN_SP 0x80100000

  .text
  .globl _start
_start:
  TEST_INIT
  la t0, swap_handler
  csrw mtvec, t0
  la t0, handler_frame
  csrw mscratch, t0

  // sp takes a poisoned value; nothing faults until it is used
  li t0, POISON_ADDR
  ld sp, 0(t0)

  // the handler swaps the poisoned sp out through mscratch and back
ecall_poisoned:
  ecall
  EXPECT_TRAP_AT CAUSE_ECALL_M, ecall_poisoned, 1

  // the handler stored the poisoned sp with sd, which writes poison
  li a0, 0x77
use_poisoned_sp:
  addi a0, sp, 8
  EXPECT_TRAP_AT CAUSE_LOAD_ACCESS, use_poisoned_sp, 2
  CHECK_EQ a0, 0x77, 3
  CHECK_EQ sp, CLEAN_SP, 4
  la t0, handler_frame
  csrr t1, mscratch
  bne t0, t1, fail_5

  la t2, handler_frame
  ld t1, 16(t2)
use_saved_copy:
  add a0, t1, zero
  EXPECT_TRAP_AT CAUSE_LOAD_ACCESS, use_saved_copy, 6
  CHECK_EQ a0, 0x77, 7

  CHECK_EQ s11, 3, 8
  la t0, trap_handler
  csrw mtvec, t0
  j test_pass

fail_5:
  FAIL 5

  .balign 4
swap_handler:
  csrrw sp, mscratch, sp
  sd t0, 0(sp)
  sd t1, 8(sp)
  csrr t0, mscratch
  sd t0, 16(sp)
  csrr s10, mcause
  csrr s8, mepc
  addi s11, s11, 1
  addi t1, s8, 4
  csrw mepc, t1
  // after a poison fault, hand back a clean sp
  li t1, CAUSE_LOAD_ACCESS
  bne s10, t1, swap_return
  li t1, CLEAN_SP
  csrw mscratch, t1
swap_return:
  ld t1, 8(sp)
  ld t0, 0(sp)
  csrrw sp, mscratch, sp
  mret

  TEST_FOOTER

  .data
  .balign 64
handler_frame:
  .space 64
