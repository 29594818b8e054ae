#include "csr_common.h"

// address-map holes and regions that no thread may touch with these accesses
#define UNMAPPED 0x00001000
#define HIGH_ADDR 0x180000000
#define RESERVED_TAG 0x82000000
#define CTRL_ID 0x40100000

  .text
  .globl _start
_start:
  TEST_INIT
  la s0, buffer

  // illegal instructions, ebreak and ecall
illegal_zero:
  .word 0x00000000
  EXPECT_TRAP_AT CAUSE_ILLEGAL, illegal_zero, 1
illegal_ones:
  .word 0xFFFFFFFF
  EXPECT_TRAP_AT CAUSE_ILLEGAL, illegal_ones, 2
breakpoint:
  ebreak
  EXPECT_TRAP_AT CAUSE_BREAKPOINT, breakpoint, 3
ecall_m:
  ecall
  EXPECT_TRAP_AT CAUSE_ECALL_M, ecall_m, 4

  // misaligned loads report the address in mtval
  addi a1, s0, 2
load_word_misaligned:
  lw a0, 0(a1)
  EXPECT_TRAP_AT CAUSE_LOAD_MISALIGNED, load_word_misaligned, 5
  bne s9, a1, fail_mtval
  addi a1, s0, 12
load_double_misaligned:
  ld a0, 0(a1)
  EXPECT_TRAP_AT CAUSE_LOAD_MISALIGNED, load_double_misaligned, 6
  bne s9, a1, fail_mtval
  addi a1, s0, 1
load_half_misaligned:
  lhu a0, 0(a1)
  EXPECT_TRAP_AT CAUSE_LOAD_MISALIGNED, load_half_misaligned, 7

  // misaligned stores and AMOs fault without writing
  li a0, -1
  addi a1, s0, 6
store_word_misaligned:
  sw a0, 0(a1)
  EXPECT_TRAP_AT CAUSE_STORE_MISALIGNED, store_word_misaligned, 8
  bne s9, a1, fail_mtval
  addi a1, s0, 3
store_half_misaligned:
  sh a0, 0(a1)
  EXPECT_TRAP_AT CAUSE_STORE_MISALIGNED, store_half_misaligned, 9
  addi a1, s0, 4
store_double_misaligned:
  sd a0, 0(a1)
  EXPECT_TRAP_AT CAUSE_STORE_MISALIGNED, store_double_misaligned, 10
  addi a1, s0, 2
amo_misaligned:
  amoadd.w a2, a0, (a1)
  EXPECT_TRAP_AT CAUSE_STORE_MISALIGNED, amo_misaligned, 11
  bne s9, a1, fail_mtval
  ld a2, 0(s0)
  CHECK_EQ a2, 0x0123456789ABCDEF, 12
  ld a2, 8(s0)
  CHECK_EQ a2, 0x0011223344556677, 13

  // access faults from the address map
  li a1, UNMAPPED
load_unmapped:
  lw a0, 0(a1)
  EXPECT_TRAP_AT CAUSE_LOAD_ACCESS, load_unmapped, 14
  bne s9, a1, fail_mtval
  li a1, HIGH_ADDR
load_high:
  ld a0, 0(a1)
  EXPECT_TRAP_AT CAUSE_LOAD_ACCESS, load_high, 15
  li a1, RESERVED_TAG
load_reserved_tag:
  ld a0, 0(a1)
  EXPECT_TRAP_AT CAUSE_LOAD_ACCESS, load_reserved_tag, 16
  li a1, CTRL_ID
  // the control block takes 32-bit accesses only
load_ctrl_double:
  ld a0, 0(a1)
  EXPECT_TRAP_AT CAUSE_LOAD_ACCESS, load_ctrl_double, 17
  lw a0, 0(a1)
  EXPECT_NO_TRAP 18
  CHECK_EQ a0, 0x414C0101, 19
  li a1, UNMAPPED
store_unmapped:
  sw a0, 0(a1)
  EXPECT_TRAP_AT CAUSE_STORE_ACCESS, store_unmapped, 20
  bne s9, a1, fail_mtval
  li a1, RESERVED_TAG
store_reserved_tag:
  sd a0, 0(a1)
  EXPECT_TRAP_AT CAUSE_STORE_ACCESS, store_reserved_tag, 21
  li a1, CTRL_ID
store_ctrl_half:
  sh a0, 0(a1)
  EXPECT_TRAP_AT CAUSE_STORE_ACCESS, store_ctrl_half, 22
  li a1, HIGH_ADDR
amo_high:
  amoswap.d a0, a0, (a1)
  EXPECT_TRAP_AT CAUSE_STORE_ACCESS, amo_high, 23

  // fetch outside local memory; the handler resumes at ra
  li a1, CTRL_ID
  jalr ra, 0(a1)
  EXPECT_TRAP CAUSE_FETCH_ACCESS, 24
  bne s8, a1, fail_mtval
  bne s9, a1, fail_mtval
  li a1, UNMAPPED
  jalr ra, 0(a1)
  EXPECT_TRAP CAUSE_FETCH_ACCESS, 25
  bne s8, a1, fail_mtval

  // a jump to a misaligned target traps on the jump and leaves ra alone
  li ra, 0
  la a1, misaligned_target
jump_misaligned:
  jalr ra, 2(a1)
  EXPECT_TRAP_AT CAUSE_FETCH_MISALIGNED, jump_misaligned, 26
  CHECK_EQ ra, 0, 27
  addi a1, a1, 2
  bne s9, a1, fail_mtval

  CHECK_EQ s11, 22, 28
  j test_pass

misaligned_target:
  nop
  FAIL 29

fail_mtval:
  FAIL 30

  TEST_FOOTER

  .data
  .balign 8
buffer:
  .dword 0x0123456789ABCDEF
  .dword 0x0011223344556677
