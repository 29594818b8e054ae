#include "isa_test.h"

#define SHARED LOCAL(1, 0x110000)

.macro AMO_D op, init, src, result
  li t0, \init
  sd t0, 0(s0)
  li t1, \src
  \op t2, t1, (s0)
  CHECK t2, \init
  ld t3, 0(s0)
  CHECK t3, \result
.endm

.macro AMO_W op, init, src, old, result
  li t0, \init
  sw t0, 0(s0)
  li t1, \src
  \op t2, t1, (s0)
  CHECK t2, \old
  lwu t3, 0(s0)
  CHECK t3, \result
.endm

  TEST_BEGIN
  li s0, SHARED
  AMO_D amoswap.d, 5, 9, 9
  AMO_D amoadd.d, 5, -7, -2
  AMO_D amoxor.d, 0xF0F0, 0xFF00, 0x0FF0
  AMO_D amoand.d, 0xF0F0, 0xFF00, 0xF000
  AMO_D amoor.d, 0xF0F0, 0xFF00, 0xFFF0
  AMO_D amomin.d, -5, 3, -5
  AMO_D amomax.d, -5, 3, 3
  AMO_D amominu.d, -5, 3, 3
  AMO_D amomaxu.d, -5, 3, -5
  AMO_W amoswap.w, 0x80000000, 1, 0xffffffff80000000, 1
  AMO_W amoadd.w, 0x7fffffff, 1, 0x7fffffff, 0x80000000
  AMO_W amoxor.w, 0xF0F0, 0xFF00, 0xF0F0, 0x0FF0
  AMO_W amoand.w, 0xF0F0, 0xFF00, 0xF0F0, 0xF000
  AMO_W amoor.w, 0xF0F0, 0xFF00, 0xF0F0, 0xFFF0
  AMO_W amomin.w, 0xfffffffb, 3, 0xfffffffffffffffb, 0xfffffffb
  AMO_W amomax.w, 0xfffffffb, 3, 0xfffffffffffffffb, 3
  AMO_W amominu.w, 0xfffffffb, 3, 0xfffffffffffffffb, 3
  AMO_W amomaxu.w, 0xfffffffb, 3, 0xfffffffffffffffb, 0xfffffffb

  /* aq and rl forms */
  li t0, 10
  sd t0, 8(s0)
  li t1, 1
  addi a0, s0, 8
  amoadd.d.aq t2, t1, (a0)
  ld t3, 8(s0)
  CHECK t3, 11
  sd t1, 16(s0)
  amoadd.d.rl t2, t1, (a0)
  CHECK t2, 11
  amoadd.d.aqrl t2, t1, (a0)
  ld t3, 16(s0)
  CHECK t3, 1
  ld t3, 8(s0)
  CHECK t3, 13
  amoswap.w.aq t2, t1, (a0)
  sw t1, 4(a0)
  amoswap.w.rl t2, t1, (a0)
  CHECK t2, 1

  /* LR/SC pair succeeds */
  li t0, 100
  sd t0, 24(s0)
  addi a0, s0, 24
  lr.d t1, (a0)
  addi t1, t1, 1
  sc.d t2, t1, (a0)
  CHECK t2, 0
  ld t3, 24(s0)
  CHECK t3, 101

  /* a second SC fails: every SC clears the reservation */
  sc.d t2, t1, (a0)
  CHECK t2, 1

  /* SC without a reservation fails in the thread */
  li t1, 5
  sc.d t2, t1, (a0)
  CHECK t2, 1
  ld t3, 24(s0)
  CHECK t3, 101

  /* SC to another address than the LR fails */
  lr.d t1, (a0)
  addi a1, s0, 32
  sc.d t2, t1, (a1)
  CHECK t2, 1
  sc.d t2, t1, (a0)
  CHECK t2, 1

  /* lr x; lr y; sc x fails, sc y succeeds after a new lr */
  lr.d t1, (a0)
  lr.d t1, (a1)
  sc.d t2, t1, (a0)
  CHECK t2, 1
  lr.w t1, (a1)
  sc.w t2, t1, (a1)
  CHECK t2, 0

  /* a store between LR and SC breaks the reservation at the memory */
  lr.d t1, (a0)
  sd t1, 0(a0)
  sc.d t2, t1, (a0)
  CHECK t2, 1

  /* LR/SC increment loop with acquire and release */
  li t0, 0
  sd t0, 40(s0)
  addi a2, s0, 40
  li s1, 20
1:
  lr.d.aq t1, (a2)
  addi t1, t1, 3
  sc.d.rl t2, t1, (a2)
  bnez t2, 1b
  addi s1, s1, -1
  bnez s1, 1b
  ld t3, 40(s0)
  CHECK t3, 60

  /* AMO results used back to back and as addresses */
  la a3, cell
  la a4, cell2
  sd a4, 0(a3)
  amoadd.d t1, zero, (a3)
  ld t2, 0(t1)
  CHECK t2, 0x4321

  /* AMO with x0 destination */
  li t1, 7
  sd zero, 48(s0)
  addi a5, s0, 48
  amoadd.d zero, t1, (a5)
  ld t3, 48(s0)
  CHECK t3, 7
  j pass

  TEST_END

  .data
  .align 3
cell:
  .dword 0
cell2:
  .dword 0x4321
