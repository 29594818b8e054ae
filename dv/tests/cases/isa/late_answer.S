#include "isa_test.h"

#define REMOTE(cluster, tag, offset) (0xC0000000 + ((cluster) << 26) + ((tag) << 21) + (offset))
#define ROUNDS 8

/* a load answered around its timeout completes either with its data or with poison */
.macro USE reg, value
  li s9, 0
  mv t0, \reg
  bnez s9, 1f
  CHECK t0, \value
1:
  add s8, s8, s9
.endm

  TEST_BEGIN
  la t0, handler
  csrw mtvec, t0
  li s8, 0

  li s1, REMOTE(REMOTE_SERVED_CLUSTER, 1, 0x300)
  li t0, 0x1111
  sd t0, 0(s1)
  li t0, 0x2222
  sd t0, 8(s1)
  li t0, 0x3333
  sd t0, 16(s1)
  li t0, 0x4444
  sd t0, 24(s1)
  fence

  /* four loads time out together and take the write port in turn, while their late
     answers arrive */
  li s0, REMOTE(REMOTE_LATE_CLUSTER, 1, 0x300)
  li s7, ROUNDS
2:
  ld a1, 0(s0)
  ld a2, 8(s0)
  ld a3, 16(s0)
  ld a4, 24(s0)
  USE a1, 0x1111
  USE a2, 0x2222
  USE a3, 0x3333
  USE a4, 0x4444
  addi s7, s7, -1
  bnez s7, 2b

  /* the slots are free again and a later load gets its own data */
  ld a5, 8(s1)
  CHECK a5, 0x2222
  beqz s8, fail
  j pass

  .align 2
handler:
  csrr t6, mcause
  addi t6, t6, -5
  bnez t6, fail
  addi s9, s9, 1
  csrr t6, mepc
  addi t6, t6, 4
  csrw mepc, t6
  mret

  TEST_END
