#include "isa_test.h"

/* A straight run of 512 instructions takes 514 cycles. The fetch unit must neither request
   a block it holds nor one in flight, or it refetches ahead of the pc and stalls at every
   block boundary (about 580 cycles here). */
#define STREAM_LENGTH 512
#define STREAM_CYCLES 544

  TEST_BEGIN
  li t1, 0
  fence.i
  csrr s0, mcycle
  .balign 32
  .rept STREAM_LENGTH
  addi t1, t1, 1
  .endr
  csrr s1, mcycle
  CHECK t1, STREAM_LENGTH

  sub s2, s1, s0
  addi gp, gp, 1
  li t6, STREAM_CYCLES
  bgeu s2, t6, fail
  j pass

  TEST_END
