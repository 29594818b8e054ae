#include "csr_common.h"

#define REMOTE(cluster, tag, offset) (0xC0000000 + ((cluster) << 26) + ((tag) << 21) + (offset))
#define CSR_MSTERR 0x7C1
#define SERVED_CLUSTER 5
#define HELD_CLUSTER 8
#define RELEASE_ONE 0x401000F0
#define RELEASE_AT_EXPIRY 0x401000F4
#define RELEASE_ALL 0x401000F8
#define STORE_EPOCHS 16

// stores a0 to the held cluster and waits for the expiry of the store count
.macro STORE_EXPIRE offset
  sd a0, \offset(s0)
.Lwait\@:
  csrr t0, CSR_MSTERR
  beqz t0, .Lwait\@
  csrw CSR_MSTERR, zero
.endm

  .text
  .globl _start
_start:
  TEST_INIT
  li a0, 0x0123456789ABCDEF
  li s0, REMOTE(HELD_CLUSTER, 1, 0x200)
  li s1, REMOTE(SERVED_CLUSTER, 1, 0x200)

  // The acknowledgment that arrives in the cycle of the expiry is absorbed, so the first
  // epoch owes nothing and is not counted as stale.
  li t1, RELEASE_AT_EXPIRY
  lw t0, 0(t1)
  STORE_EXPIRE 0

  // every other epoch expires with its acknowledgment held
  li s2, STORE_EPOCHS - 1
1:
  STORE_EXPIRE 8
  addi s2, s2, -1
  bnez s2, 1b

  // the first epoch is free again
  sd a0, 0(s1)
  fence
  ld a1, 0(s1)
  bne a1, a0, fail_2
  csrr t0, CSR_MSTERR
  CHECK_EQ t0, 0, 3
  EXPECT_NO_TRAP 4

  // an expiry that finds every other epoch owed leaves no epoch to count remote stores in
  STORE_EXPIRE 16
store_lost:
  sd a0, 8(s1)
  EXPECT_TRAP_AT CAUSE_STORE_ACCESS, store_lost, 5
  addi a2, s1, 8
  bne s9, a2, fail_mtval
store_lost_word:
  sw a0, 16(s1)
  EXPECT_TRAP_AT CAUSE_STORE_ACCESS, store_lost_word, 6
  addi a2, s1, 16
  bne s9, a2, fail_mtval
  // stores and cbo operations in the own cluster go on, and so do loads, fences and a remote cbo
  la a2, line
  li a3, 0x3C3C
  sd a3, 0(a2)
  cbo.clean (a2)
  li t1, CTRL_MSIP_CLEAR
  sw zero, 0(t1)
  cbo.clean (s1)
  fence
  ld a1, 0(a2)
  bne a1, a3, fail_2
  ld a1, 0(s1)
  bne a1, a0, fail_2
  EXPECT_NO_TRAP 7

  // one late acknowledgment drains its epoch, which takes stores again
  li t1, RELEASE_ONE
  lw t0, 0(t1)
  li t0, 100
2:
  addi t0, t0, -1
  bnez t0, 2b
  li a3, 0x5A5A
  sd a3, 8(s1)
  fence
  ld a1, 8(s1)
  bne a1, a3, fail_2
  csrr t0, CSR_MSTERR
  CHECK_EQ t0, 0, 8
  EXPECT_NO_TRAP 9
  CHECK_EQ s11, 2, 10

  // the rest arrive late and are dropped
  li t1, RELEASE_ALL
  lw t0, 0(t1)
  li t0, 200
3:
  addi t0, t0, -1
  bnez t0, 3b
  j test_pass

fail_2:
  FAIL 2
fail_mtval:
  FAIL 11

  TEST_FOOTER

  .data
  .balign 64
line:
  .space 64
