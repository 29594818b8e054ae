#include "csr_common.h"

  .text
  .globl _start
_start:
  TEST_INIT
  la s0, area

  // entry 0: area + 0..63 read-only; entry 7: local memory for U
  NAPOT_AT t0, area, 64
  csrw pmpaddr0, t0
  li t0, PMP_NAPOT | PMP_R
  csrw pmpcfg0, t0
  PMP_USER_LOCAL

  // M mode ignores the unlocked entry
  sw zero, 0(s0)
  EXPECT_NO_TRAP 1

  // MPRV with MPP=U: loads and stores are checked as U
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, MSTATUS_MPRV
  csrs mstatus, t0
  lw a0, 0(s0)
  EXPECT_NO_TRAP 2
store_as_user:
  sw a0, 4(s0)
  EXPECT_TRAP_AT CAUSE_STORE_ACCESS, store_as_user, 3
  // the handler's mret put MPP back to U, so MPRV still applies
store_again:
  sw a0, 4(s0)
  EXPECT_TRAP_AT CAUSE_STORE_ACCESS, store_again, 4
  li a1, 0x40100000
load_as_user:
  lw a0, 0(a1)
  EXPECT_TRAP_AT CAUSE_LOAD_ACCESS, load_as_user, 5
amo_as_user:
  amoswap.w a0, a0, (s0)
  EXPECT_TRAP_AT CAUSE_STORE_ACCESS, amo_as_user, 6
  // fetch keeps the real privilege, and ordinary memory passes entry 7
  la a2, scratch
  sd a0, 0(a2)
  EXPECT_NO_TRAP 7

  // MPRV with MPP=M: machine rights
  li t0, MSTATUS_MPP
  csrs mstatus, t0
  sw a0, 8(s0)
  lw a0, 0(a1)
  EXPECT_NO_TRAP 8

  // mret to U clears MPRV
  ENTER_USER user_code
user_code:
  lw a0, 0(s0)
  BACK_TO_M
  csrr a0, mstatus
  li t0, MSTATUS_MPRV
  and a0, a0, t0
  CHECK_EQ a0, 0, 9
  sw a0, 12(s0)
  EXPECT_NO_TRAP 10

  CHECK_EQ s11, 5, 11
  j test_pass

  TEST_FOOTER

  .data
  .balign 64
area:
  .space 64
scratch:
  .space 64
