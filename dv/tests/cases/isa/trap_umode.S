#include "csr_common.h"

  .text
  .globl _start
_start:
  TEST_INIT
  PMP_USER_LOCAL

  // mret to U takes MIE from MPIE and leaves MPP at U
  li t0, MSTATUS_MPIE
  csrs mstatus, t0
  ENTER_USER user_start
user_start:
ecall_user:
  ecall
  EXPECT_TRAP_AT CAUSE_ECALL_U, ecall_user, 1

  // machine CSRs, mret and wfi with TW are illegal in U
csr_user:
  csrr a0, mstatus
  EXPECT_TRAP_AT CAUSE_ILLEGAL, csr_user, 2
scratch_user:
  csrw mscratch, zero
  EXPECT_TRAP_AT CAUSE_ILLEGAL, scratch_user, 3
mbar_user:
  csrr a0, 0x7C0
  EXPECT_TRAP_AT CAUSE_ILLEGAL, mbar_user, 4
mret_user:
  mret
  EXPECT_TRAP_AT CAUSE_ILLEGAL, mret_user, 5
hartid_user:
  csrr a0, mhartid
  EXPECT_TRAP_AT CAUSE_ILLEGAL, hartid_user, 6

  // ordinary work is unaffected
  la a0, buffer
  li a1, 0x5A5A
  sd a1, 0(a0)
  ld a2, 0(a0)
  CHECK_EQ a2, 0x5A5A, 7
  amoadd.d a3, a1, (a0)
  ld a2, 0(a0)
  CHECK_EQ a2, 0xB4B4, 8
  fence
  fence.i
  EXPECT_NO_TRAP 9
ebreak_user:
  ebreak
  EXPECT_TRAP_AT CAUSE_BREAKPOINT, ebreak_user, 10
  BACK_TO_M

  // after the round trip MIE came back from MPIE and MPP is U again
  csrr a0, mstatus
  li t0, MSTATUS_MPP | MSTATUS_MPIE | MSTATUS_MIE
  and a0, a0, t0
  CHECK_EQ a0, MSTATUS_MPIE | MSTATUS_MIE, 11

  // with TW set, wfi in U traps at once
  li t0, MSTATUS_TW
  csrs mstatus, t0
  ENTER_USER user_tw
user_tw:
wfi_user:
  wfi
  EXPECT_TRAP_AT CAUSE_ILLEGAL, wfi_user, 12
  BACK_TO_M
  li t0, MSTATUS_TW
  csrc mstatus, t0

  // wfi in M with an interrupt pending but not enabled returns at once
  csrci mstatus, MSTATUS_MIE
  li a0, CTRL_MSIP_SET
  csrr a1, mhartid
  andi a1, a1, 31
  li a2, 1
  sll a2, a2, a1
  sw a2, 0(a0)
  fence
  li t0, MIE_MSIE
  csrs mie, t0
  wfi
  csrc mie, t0
  li a0, CTRL_MSIP_CLEAR
  sw a2, 0(a0)
  fence
  EXPECT_NO_TRAP 13

  CHECK_EQ s11, 10, 14
  j test_pass

  TEST_FOOTER

  .data
  .balign 8
buffer:
  .dword 0
