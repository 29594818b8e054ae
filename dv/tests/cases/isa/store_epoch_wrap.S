#include "isa_test.h"

#define REMOTE(cluster, tag, offset) (0xC0000000 + ((cluster) << 26) + ((tag) << 21) + (offset))
#define CSR_MSTERR 0x7C1
/* the slow cluster answers after about 100 cycles */
#define FENCE_MIN_CYCLES 90

/* Four stores whose acknowledgments are held each expire, which takes the store epoch
   through four values. The first acknowledgment then arrives while a fence waits for a
   store of the current epoch. It must be dropped and the fence must go on waiting. */

  TEST_BEGIN
  li a0, 0x0123456789ABCDEF
  li s0, REMOTE(REMOTE_HELD_CLUSTER, 1, 0x100)
  li s1, REMOTE(REMOTE_SLOW_CLUSTER, 1, 0x100)

  li s3, 4
1:
  sd a0, 0(s0)
2:
  csrr t0, CSR_MSTERR
  beqz t0, 2b
  csrw CSR_MSTERR, zero
  addi s0, s0, 8
  addi s3, s3, -1
  bnez s3, 1b

  li t1, RELEASE_ONE
  lw t0, 0(t1)
  csrr s4, mcycle
  sd a0, 0(s1)
  fence
  csrr s5, mcycle
  sub s5, s5, s4
  li t1, FENCE_MIN_CYCLES
  addi gp, gp, 1
  bltu s5, t1, fail
  csrr t0, CSR_MSTERR
  CHECK t0, 0
  ld t1, 0(s1)
  CHECK_REG t1, a0

  /* the other three arrive late as well and change nothing */
  li t1, RELEASE_ALL
  lw t0, 0(t1)
  li t0, 200
3:
  addi t0, t0, -1
  bnez t0, 3b
  sd zero, 8(s1)
  fence
  csrr t0, CSR_MSTERR
  CHECK t0, 0
  j pass

  TEST_END
