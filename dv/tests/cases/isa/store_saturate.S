#include "isa_test.h"

#define REMOTE(cluster, tag, offset) (0xC0000000 + ((cluster) << 26) + ((tag) << 21) + (offset))
#define CSR_MSTERR 0x7C1
#define STORES 100

  TEST_BEGIN
  li s0, REMOTE(REMOTE_SLOW_CLUSTER, 1, 0x1000)
  li s1, REMOTE(REMOTE_SERVED_CLUSTER, 1, 0x1000)

  /* back-to-back stores answered after 100 cycles fill the store counter */
  li t2, 0x77
  .set offset, 0
  .rept STORES
  sd t2, offset(s0)
  .set offset, offset + 8
  .endr
  fence
  csrr t0, CSR_MSTERR
  CHECK t0, 0
  ld t1, 0(s1)
  CHECK t1, 0x77
  ld t1, 8 * (STORES - 1)(s1)
  CHECK t1, 0x77
  ld t1, 8 * STORES(s1)
  CHECK t1, 0
  j pass

  TEST_END
