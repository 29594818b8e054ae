#include "isa_test.h"

/* dependent instructions right behind loads from the own slice; the testbench reports the distance */
#define PRIV LOCAL(0, 0x120000)

  TEST_BEGIN
  li s0, PRIV
  li t0, 21
  sd t0, 0(s0)
  sw t0, 8(s0)
  fence
  li s1, 8
  li s2, 0
1:
  ld a0, 0(s0)
  add a1, a0, a0
  lw a2, 8(s0)
  addi a3, a2, 1
  add s2, s2, a1
  add s2, s2, a3
  addi s1, s1, -1
  bnez s1, 1b
  CHECK s2, 8 * 64

  /* pointer chasing through the own slice: each load uses the one before */
  la s3, chain
  ld s3, 0(s3)
  ld s3, 0(s3)
  ld s3, 0(s3)
  ld s3, 0(s3)
  ld a0, 0(s3)
  CHECK a0, 0x77
  j pass

  TEST_END

  .data
  .align 3
chain:
  .dword chain + 8
  .dword chain + 16
  .dword chain + 24
  .dword chain + 32
  .dword 0x77
