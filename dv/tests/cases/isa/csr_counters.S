#include "csr_common.h"

  .text
  .globl _start
_start:
  TEST_INIT

  // cycle and time advance
  csrr a0, cycle
  csrr a1, cycle
  bleu a1, a0, fail_1
  csrr a0, time
  csrr a1, mcycle
  bleu a1, a0, fail_2

  // instret counts every retired instruction, the reading one included
  csrr a0, instret
  nop
  nop
  nop
  csrr a1, instret
  mul a3, a1, a1
  addi a3, a3, 1
  csrr a2, minstret
  sub a1, a1, a0
  CHECK_EQ a1, 4, 3
  sub a2, a2, a0
  CHECK_EQ a2, 7, 4

  // a write replaces the increment of the writing instruction
  li a0, 1000
  csrw minstret, a0
  csrr a1, minstret
  nop
  csrr a2, instret
  CHECK_EQ a1, 1000, 5
  CHECK_EQ a2, 1002, 6
  csrw mcycle, zero
  csrr a1, mcycle
  li a2, 16
  bgeu a1, a2, fail_7

  // user access needs the mcounteren bit of each counter
  PMP_USER_LOCAL
  csrw mcounteren, zero
  ENTER_USER user_none
user_none:
cycle_denied:
  csrr a0, cycle
  EXPECT_TRAP_AT CAUSE_ILLEGAL, cycle_denied, 8
time_denied:
  csrr a0, time
  EXPECT_TRAP_AT CAUSE_ILLEGAL, time_denied, 9
instret_denied:
  csrr a0, instret
  EXPECT_TRAP_AT CAUSE_ILLEGAL, instret_denied, 10
  BACK_TO_M

  li t0, COUNTEREN_CY
  csrw mcounteren, t0
  ENTER_USER user_cycle
user_cycle:
  csrr a0, cycle
  EXPECT_NO_TRAP 11
time_denied_2:
  csrr a0, time
  EXPECT_TRAP_AT CAUSE_ILLEGAL, time_denied_2, 12
instret_denied_2:
  csrr a0, instret
  EXPECT_TRAP_AT CAUSE_ILLEGAL, instret_denied_2, 13
  BACK_TO_M

  li t0, COUNTEREN_CY | COUNTEREN_TM | COUNTEREN_IR
  csrw mcounteren, t0
  csrr t0, mcounteren
  CHECK_EQ t0, 7, 14
  ENTER_USER user_all
user_all:
  csrr a0, cycle
  csrr a1, time
  csrr a2, instret
  csrr a3, instret
  EXPECT_NO_TRAP 15
  sub a3, a3, a2
  CHECK_EQ a3, 1, 16
  // machine counters stay machine-only
mcycle_denied:
  csrr a0, mcycle
  EXPECT_TRAP_AT CAUSE_ILLEGAL, mcycle_denied, 17
  BACK_TO_M

  CHECK_EQ s11, 9, 18
  j test_pass

fail_1:
  FAIL 1
fail_2:
  FAIL 2
fail_7:
  FAIL 7

  TEST_FOOTER
