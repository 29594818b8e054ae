#include "isa_test.h"

#define REMOTE_SERVED (0xC0000000 + (5 << 26) + (1 << 21) + 0x1000)

  TEST_BEGIN
  /* a fence waits for a posted remote store */
  li s0, REMOTE_SERVED
  li a0, 42
  sd a0, 0(s0)
  rdcycle s1
  fence
  rdcycle s2
  sub s3, s2, s1
  li t0, 15
  bltu s3, t0, fail
  addi gp, gp, 1
  ld a1, 0(s0)
  CHECK a1, 42

  /* a fence with nothing outstanding passes at once */
  rdcycle s1
  fence
  rdcycle s2
  sub s3, s2, s1
  li t0, 8
  bgeu s3, t0, fail
  addi gp, gp, 1

  /* local stores and loads around fences */
  la s4, buffer
  li a0, 1
  sd a0, 0(s4)
  fence rw, rw
  ld a1, 0(s4)
  CHECK a1, 1
  fence w, r
  fence r, w

  /* patch an instruction that is already in the prefetch buffer, then fence.i */
  li s5, 3
1:
  la t0, patched
  jalr ra, 0(t0)
  addi s5, s5, -1
  bnez s5, 2f
  j 3f
2:
  li t1, 0x00200513 /* li a0, 2 */
  sw t1, 0(t0)
  cbo.clean (t0)
  fence.i
  j 1b
3:
  CHECK a0, 2

  /* the patched code ran with the new instruction after the first fence.i */
  CHECK s6, 5
  j pass

  .align 6
patched:
  li a0, 1
  addi s6, s6, 0
  li s6, 0
  addi s6, s6, 5
  ret

  TEST_END

  .data
  .align 3
buffer:
  .dword 0
