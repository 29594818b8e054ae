#include "isa_test.h"

/* the testbench answers cluster 5, never answers cluster 6 and answers others with errors */
#define REMOTE(cluster, tag, offset) (0xC0000000 + ((cluster) << 26) + ((tag) << 21) + (offset))
#define CSR_MSTERR 0x7C1

.macro EXPECT_TRAP cause
  CHECK s9, 1
  CHECK s10, \cause
  li s9, 0
  li s10, 0
.endm

  TEST_BEGIN
  la t0, handler
  csrw mtvec, t0
  li s9, 0
  li s10, 0

  /* loads, stores and AMOs to a remote cluster */
  li s0, REMOTE(5, 1, 0x2000)
  li a0, 0x0102030405060708
  sd a0, 0(s0)
  ld a1, 0(s0)
  CHECK_REG a1, a0
  lw a2, 4(s0)
  CHECK a2, 0x01020304
  li t0, 8
  amoadd.d a3, t0, (s0)
  CHECK_REG a3, a0
  ld a4, 0(s0)
  CHECK a4, 0x0102030405060710
  lr.d a5, (s0)
  sc.d a6, a5, (s0)
  CHECK a6, 0

  /* a load and a local load in flight together */
  la s1, local
  ld a1, 0(s0)
  ld a2, 0(s1)
  add a3, a1, a2
  CHECK a3, 0x0102030405060719
  csrr t0, CSR_MSTERR
  CHECK t0, 0

  /* the own-quad tag on another cluster's address faults */
  li s2, REMOTE(5, 0, 0x2000)
  ld a1, 0(s2)
  EXPECT_TRAP 5
  sd a1, 0(s2)
  EXPECT_TRAP 7

  /* a reserved tag faults */
  li s2, REMOTE(5, 16, 0x2000)
  ld a1, 0(s2)
  EXPECT_TRAP 5

  /* an error answer poisons a load and sets the sticky store error for a store */
  li s3, REMOTE(9, 1, 0x40)
  ld a1, 0(s3)
  mv a2, a1
  EXPECT_TRAP 5
  sd zero, 0(s3)
  fence
  csrr t0, CSR_MSTERR
  CHECK t0, 1
  csrw CSR_MSTERR, zero
  csrr t0, CSR_MSTERR
  CHECK t0, 0

  /* an unanswered load completes with poison after the timeout */
  li s4, REMOTE(6, 1, 0x80)
  ld a1, 0(s4)
  CHECK s9, 0
  mv a2, a1
  EXPECT_TRAP 5

  /* unanswered loads do not block the slots for long: more than four in turn */
  ld a1, 8(s4)
  ld a2, 16(s4)
  ld a3, 24(s4)
  ld a4, 32(s4)
  ld a5, 40(s4)
  li a6, 0
  ld a6, 0(s1)
  CHECK a6, 9

  /* an unanswered store lets a fence pass after the timeout and sets the sticky error */
  sd zero, 0(s4)
  fence
  csrr t0, CSR_MSTERR
  CHECK t0, 1
  csrw CSR_MSTERR, zero

  /* more remote stores in flight than the store counter holds */
  li t2, 100
  mv t3, s0
3:
  sd t2, 64(t3)
  addi t3, t3, 8
  addi t2, t2, -1
  bnez t2, 3b
  fence
  ld t4, 64(s0)
  CHECK t4, 100
  ld t4, 64 + 99 * 8(s0)
  CHECK t4, 1
  csrr t0, CSR_MSTERR
  CHECK t0, 0

  /* stores after the timeout are counted again */
  sd a0, 8(s0)
  fence
  ld t1, 8(s0)
  CHECK_REG t1, a0
  csrr t0, CSR_MSTERR
  CHECK t0, 0
  j pass

  .align 2
handler:
  addi s9, s9, 1
  csrr s10, mcause
  csrr t6, mepc
  addi t6, t6, 4
  csrw mepc, t6
  mret

  TEST_END

  .data
  .align 3
local:
  .dword 9
