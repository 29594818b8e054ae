#include "isa_test.h"

  TEST_BEGIN
  /* mhartid = cluster * 32 + thread */
  csrr a0, mhartid
  li t0, 511
  bgtu a0, t0, fail

  /* cycle and time advance, instret counts exactly */
  rdcycle a1
  rdtime a2
  nop
  nop
  rdcycle a3
  rdtime a4
  bleu a3, a1, fail
  bleu a4, a2, fail
  addi gp, gp, 1

  rdinstret s0
  addi t1, zero, 1
  addi t1, t1, 1
  addi t1, t1, 1
  addi t1, t1, 1
  rdinstret s1
  sub s2, s1, s0
  CHECK s2, 5

  /* instret right behind a load and a store */
  la t2, word
  rdinstret s0
  ld t3, 0(t2)
  sd t3, 8(t2)
  rdinstret s1
  sub s2, s1, s0
  CHECK s2, 3

  /* machine counters match the user views */
  csrr s0, minstret
  csrr s1, instret
  sub s2, s1, s0
  CHECK s2, 1
  csrr s3, mcycle
  bltu s3, a3, fail

  /* a write of mscratch reads back */
  li t0, 0x123456789
  csrw mscratch, t0
  csrr t1, mscratch
  CHECK_REG t1, t0
  csrrw t2, mscratch, zero
  CHECK_REG t2, t0
  csrr t1, mscratch
  CHECK t1, 0

  /* misa reports RV64IMAFD and U */
  csrr t0, misa
  srli t1, t0, 62
  CHECK t1, 2
  li t2, (1 << 0) | (1 << 3) | (1 << 5) | (1 << 8) | (1 << 12) | (1 << 20)
  and t3, t0, t2
  CHECK_REG t3, t2
  j pass

  TEST_END

  .data
  .align 3
word:
  .dword 5
  .dword 0
