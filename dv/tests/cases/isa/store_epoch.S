#include "isa_test.h"

#define REMOTE(cluster, tag, offset) (0xC0000000 + ((cluster) << 26) + ((tag) << 21) + (offset))
#define CSR_MSTERR 0x7C1

  TEST_BEGIN
  li a0, 0x0123456789ABCDEF

  /* a store answered after its timeout: the fence passes once the count is cleared */
  li s0, REMOTE(REMOTE_LATE_CLUSTER, 1, 0x200)
  sd a0, 0(s0)
  fence
  csrr t0, CSR_MSTERR
  CHECK t0, 1
  csrw CSR_MSTERR, zero

  /* The first store's acknowledgment of the old epoch arrives while the second store
     waits. It must not count, so the fence waits for the second timeout. */
  sd a0, 8(s0)
  fence
  csrr t0, CSR_MSTERR
  CHECK t0, 1
  csrw CSR_MSTERR, zero

  /* a store after the timeout is waited for */
  li s1, REMOTE(REMOTE_SERVED_CLUSTER, 1, 0x200)
  li a1, 0x55AA
  sd a1, 16(s1)
  fence
  ld t1, 16(s1)
  CHECK_REG t1, a1
  csrr t0, CSR_MSTERR
  CHECK t0, 0

  /* wait for the last late answer before the report */
  li t0, 300
1:
  addi t0, t0, -1
  bnez t0, 1b
  ld t1, 8(s1)
  CHECK_REG t1, a0
  j pass

  TEST_END
