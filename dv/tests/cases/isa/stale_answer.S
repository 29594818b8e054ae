#include "isa_test.h"

#define REMOTE(cluster, tag, offset) (0xC0000000 + ((cluster) << 26) + ((tag) << 21) + (offset))
#define STALE_CLUSTER 3
#define ROUNDS 12

/* A load to the stale cluster times out and its slot is quarantined. Its answer is held back
   until the slot has been taken again past a generation wrap, and must then be dropped
   while a newer load waits in the same slot. */

  TEST_BEGIN
  li s1, REMOTE(REMOTE_SLOW_CLUSTER, 1, 0x400)
  li t0, 0x5151
  sd t0, 0(s1)
  fence

  li s0, REMOTE(STALE_CLUSTER, 1, 0x300)
  ld a1, 0(s0)

  /* the timeout takes up to three ticks and the quarantine seven more */
  csrr s2, cycle
  addi s2, s2, 900
1:
  csrr t0, cycle
  bltu t0, s2, 1b

  /* one slow load at a time, so that each takes the lowest slot again */
  li s7, ROUNDS
2:
  ld a2, 0(s1)
  CHECK a2, 0x5151
  addi s7, s7, -1
  bnez s7, 2b

  li a1, 0
  fence
  j pass

  TEST_END
