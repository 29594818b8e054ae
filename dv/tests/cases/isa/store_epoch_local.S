#include "isa_test.h"

#define REMOTE(cluster, tag, offset) (0xC0000000 + ((cluster) << 26) + ((tag) << 21) + (offset))
#define CSR_MSTERR 0x7C1
#define SLICE_REG_BASE 0x40080000
#define SLICE_FLUSH 0x008
/* the testbench acknowledges a FLUSH write 320 cycles after it, five tick periods */
#define FLUSH_CYCLES 320

  TEST_BEGIN
  li a0, 0x0123456789ABCDEF
  li s0, REMOTE(REMOTE_SERVED_CLUSTER, 1, 0x200)
  li s1, REMOTE(REMOTE_HELD_CLUSTER, 1, 0x200)

  /* FLUSH register of the own slice */
  csrr t0, mhartid
  andi t0, t0, 31
  srli t0, t0, 2
  slli t0, t0, 12
  li s2, SLICE_REG_BASE + SLICE_FLUSH
  add s2, s2, t0

  /* A remote store answered at once, then a FLUSH answered after five ticks. Nothing
     expires, and the fence waits for the FLUSH. */
  csrw CSR_MSTERR, zero
  sd a0, 0(s0)
  rdcycle s3
  sw zero, 0(s2)
  fence
  rdcycle s4
  sub s4, s4, s3
  li t1, FLUSH_CYCLES
  addi gp, gp, 1
  bltu s4, t1, fail
  csrr t0, CSR_MSTERR
  CHECK t0, 0
  ld t1, 0(s0)
  CHECK_REG t1, a0

  /* A remote store that expires while a FLUSH is outstanding. The fence after the expiry
     still waits for the FLUSH, whose acknowledgment is not stale. */
  sd a0, 8(s1)
  rdcycle s3
  sw zero, 0(s2)
1:
  csrr t0, CSR_MSTERR
  beqz t0, 1b
  rdcycle s4
  sub s4, s4, s3
  li t1, FLUSH_CYCLES
  addi gp, gp, 1
  bgeu s4, t1, fail
  fence
  rdcycle s4
  sub s4, s4, s3
  addi gp, gp, 1
  bltu s4, t1, fail
  csrw CSR_MSTERR, zero

  /* a remote store of the new epoch is counted and waited for */
  li a1, 0x55AA
  sd a1, 16(s0)
  fence
  ld t1, 16(s0)
  CHECK_REG t1, a1
  csrr t0, CSR_MSTERR
  CHECK t0, 0

  /* the held acknowledgment arrives late and is the only stale one */
  li t1, RELEASE_ALL
  lw t0, 0(t1)
  li t0, 200
2:
  addi t0, t0, -1
  bnez t0, 2b
  j pass

  TEST_END
