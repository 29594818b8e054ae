#include "isa_test.h"

/* the handler counts traps in s9, keeps mcause, mtval and mepc in s10, s11 and s7, and
   resumes at ra after an instruction fault or after the instruction otherwise */
.macro EXPECT_TRAP cause
  CHECK s9, 1
  CHECK s10, \cause
  li s9, 0
  li s10, 0
.endm

  TEST_BEGIN
  la t0, handler
  csrw mtvec, t0
  li s9, 0

  /* a block that arrives with an error faults when executed */
  li a0, POISON_ADDR + 8
  jalr ra, 0(a0)
  EXPECT_TRAP 1
  li t0, POISON_ADDR + 8
  CHECK_REG s11, t0
  CHECK_REG s7, t0

  /* beyond the end of local memory, and outside local memory */
  li a0, 0x801FF800
  jalr ra, 0(a0)
  EXPECT_TRAP 1
  li a0, 0x40000000
  jalr ra, 0(a0)
  EXPECT_TRAP 1
  li a0, 0x100000000 + 0x80000000
  jalr ra, 0(a0)
  EXPECT_TRAP 1

  /* the tag of a local address is ignored for fetch */
  la a0, target
  li t0, 5 << 21
  add a0, a0, t0
  li a1, 0
  jalr ra, 0(a0)
  CHECK a1, 0x33
  CHECK s9, 0

  /* a misaligned jump target faults on the jump */
  la a0, target
  addi a0, a0, 2
1:
  jalr ra, 0(a0)
  EXPECT_TRAP 0
  la t0, 1b
  CHECK_REG s7, t0
  j pass

  .align 2
target:
  li a1, 0x33
  ret

handler:
  addi s9, s9, 1
  csrr s10, mcause
  csrr s11, mtval
  csrr s7, mepc
  li t5, 1
  beq s10, t5, 2f
  addi t5, s7, 4
  csrw mepc, t5
  mret
2:
  csrw mepc, ra
  mret

  TEST_END
