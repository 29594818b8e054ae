#include "isa_test.h"

.macro BR_TAKEN op, a, b
  li a0, \a
  li a1, \b
  li a2, 0
  \op a0, a1, 1f
  li a2, 1
1:
  CHECK a2, 0
.endm

.macro BR_NOT_TAKEN op, a, b
  li a0, \a
  li a1, \b
  li a2, 0
  \op a0, a1, 1f
  li a2, 1
1:
  CHECK a2, 1
.endm

  TEST_BEGIN
  BR_TAKEN beq, 5, 5
  BR_NOT_TAKEN beq, 5, 6
  BR_TAKEN bne, -1, 1
  BR_NOT_TAKEN bne, 7, 7
  BR_TAKEN blt, -3, 2
  BR_NOT_TAKEN blt, 2, -3
  BR_NOT_TAKEN blt, 4, 4
  BR_TAKEN bge, 2, -3
  BR_TAKEN bge, 4, 4
  BR_NOT_TAKEN bge, -3, 2
  BR_TAKEN bltu, 2, -3
  BR_NOT_TAKEN bltu, -3, 2
  BR_TAKEN bgeu, -3, 2
  BR_TAKEN bgeu, 0, 0
  BR_NOT_TAKEN bgeu, 2, -3

  /* backward branch loop that stays inside the prefetch buffer */
  li a0, 0
  li a1, 100
3:
  addi a0, a0, 2
  addi a1, a1, -1
  bnez a1, 3b
  CHECK a0, 200

  /* the loop above runs from the prefetch buffer: two cycles of taken-branch penalty and
     no fetch per iteration, so 200 iterations of three instructions stay below 6 cycles each */
  li a1, 200
  .align 5
  rdcycle s0
4:
  addi a0, a0, 1
  addi a1, a1, -1
  bnez a1, 4b
  rdcycle s1
  sub s2, s1, s0
  li t0, 200 * 6
  bgeu s2, t0, fail
  addi gp, gp, 1

  /* jal and jalr link values */
  jal ra, 4f
5:
  j 6f
4:
  la t0, 5b
  CHECK_REG ra, t0
  ret
6:
  la t1, 7f
  jalr t2, 8(t1)
  j fail
7:
  j fail
  j fail
  la t0, 7b
  addi t0, t0, -4
  CHECK_REG t2, t0

  /* jalr clears bit 0 of the target and may use its own link register as base */
  la t1, 9f
  addi t1, t1, 1
  jalr t1, 0(t1)
9:
  la t0, 9b
  CHECK_REG t1, t0

  /* far jump out of the buffer and back */
  call far_function
  CHECK a0, 0x55

  /* a branch that depends on a load and a multiply */
  la t0, value
  ld a0, 0(t0)
  beqz a0, fail
  li a1, 3
  mul a2, a0, a1
  li a3, 126
  bne a2, a3, fail
  addi gp, gp, 1

  /* counted loop over calls */
  li s0, 10
  li s1, 0
10:
  call far_function
  add s1, s1, a0
  addi s0, s0, -1
  bnez s0, 10b
  CHECK s1, 0x352

  j pass

  .align 8
far_function:
  li a0, 0x55
  ret

  TEST_END

  .data
value:
  .dword 42
