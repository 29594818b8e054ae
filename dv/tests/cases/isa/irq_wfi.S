#include "csr_common.h"

// waits up to 64 iterations for the trap count to reach n
.macro WAIT_TRAPS n, code
  li t1, 64
.Lwait\@:
  li t6, \n
  beq s11, t6, .Lwait_done\@
  addi t1, t1, -1
  bnez t1, .Lwait\@
  FAIL \code
.Lwait_done\@:
.endm

.macro MSIP_WRITE address
  csrr a1, mhartid
  andi a1, a1, 31
  li a2, 1
  sll a2, a2, a1
  li a0, \address
  sw a2, 0(a0)
  fence
.endm

  .text
  .globl _start
_start:
  TEST_INIT
  PMP_USER_LOCAL
  li s7, 0

  // pending while MSIE is clear: mip shows it and nothing is taken
  MSIP_WRITE CTRL_MSIP_SET
  li t1, 64
wait_pending:
  csrr a0, mip
  andi a0, a0, MIE_MSIE
  bnez a0, pending
  addi t1, t1, -1
  bnez t1, wait_pending
  FAIL 1
pending:
  EXPECT_NO_TRAP 2

  // MSIE without MIE in M: wfi wakes and nothing is taken
  csrci mstatus, MSTATUS_MIE
  li t0, MIE_MSIE
  csrs mie, t0
  wfi
  nop
  nop
  EXPECT_NO_TRAP 3
  CHECK_EQ s11, 0, 4

  // MIE set: taken at once, direct mode; the handler masks MSIE
  csrsi mstatus, MSTATUS_MIE
  WAIT_TRAPS 1, 5
  CHECK_EQ s10, CAUSE_MSI, 6
  csrr a0, mstatus
  andi a0, a0, MSTATUS_MIE
  CHECK_EQ a0, MSTATUS_MIE, 7
  csrr a0, mie
  CHECK_EQ a0, 0, 8

  // vectored mode: the interrupt enters at base + 4 * 3
  la t0, vector_table
  ori t0, t0, 1
  csrw mtvec, t0
  li t0, MIE_MSIE
  csrs mie, t0
  WAIT_TRAPS 2, 9
  CHECK_EQ s7, 1, 10
  CHECK_EQ s10, CAUSE_MSI, 11
  // exceptions still enter at base
ecall_vectored:
  ecall
  EXPECT_TRAP_AT CAUSE_ECALL_M, ecall_vectored, 12
  CHECK_EQ s7, 1, 13
  la t0, trap_handler
  csrw mtvec, t0

  // U mode takes it with MIE clear
  csrci mstatus, MSTATUS_MIE
  li t0, MSTATUS_MPIE
  csrc mstatus, t0
  li t0, MIE_MSIE
  csrs mie, t0
  li s10, -1
  ENTER_USER user_code
user_code:
  WAIT_TRAPS 4, 14
  CHECK_EQ s10, CAUSE_MSI, 15
  BACK_TO_M

  // cleared through the control block
  MSIP_WRITE CTRL_MSIP_CLEAR
  li t1, 64
wait_clear:
  csrr a0, mip
  andi a0, a0, MIE_MSIE
  beqz a0, cleared
  addi t1, t1, -1
  bnez t1, wait_clear
  FAIL 16
cleared:
  li t0, MIE_MSIE
  csrs mie, t0
  csrsi mstatus, MSTATUS_MIE
  nop
  nop
  csrci mstatus, MSTATUS_MIE
  CHECK_EQ s11, 5, 17
  csrw mie, zero
  j test_pass

  .balign 256
vector_table:
  j trap_handler
  j trap_handler
  j trap_handler
  j vectored_msi
vectored_msi:
  addi s7, s7, 1
  j trap_handler

  TEST_FOOTER
