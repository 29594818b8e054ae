#include "isa_test.h"

/* expect a trap: the handler counts it in s9, keeps mcause in s10 and skips the instruction */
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
  li s10, 0
  li s8, POISON_ADDR

  /* a poisoned load raises nothing until its value is used */
  ld a0, 0(s8)
  nop
  CHECK s9, 0
  add a1, a0, a0
  EXPECT_TRAP 5

  /* writing the register clears its poison */
  ld a0, 8(s8)
  li a0, 6
  add a1, a0, a0
  CHECK a1, 12

  /* a full store of a poisoned register writes poison instead of faulting */
  la s7, buffer
  ld a2, 16(s8)
  sd a2, 0(s7)
  CHECK s9, 0
  ld a3, 0(s7)
  mv a4, a3
  EXPECT_TRAP 5

  /* a full store of a clean value overwrites the poison */
  li a5, 99
  sd a5, 0(s7)
  ld a3, 0(s7)
  CHECK a3, 99

  /* narrower stores of poison fault */
  ld a2, 24(s8)
  sw a2, 8(s7)
  EXPECT_TRAP 5
  sb a2, 8(s7)
  EXPECT_TRAP 5

  /* a poisoned base address faults even for sd */
  ld a2, 32(s8)
  sd zero, 0(a2)
  EXPECT_TRAP 5

  /* branches and jumps on poison fault */
  ld a2, 40(s8)
  beqz a2, fail
  EXPECT_TRAP 5

  /* FP: fsd of a poisoned register is a save, other uses fault */
  li t0, 1 << 13
  csrs mstatus, t0
  fld f1, 48(s8)
  fsd f1, 16(s7)
  CHECK s9, 0
  fmv.x.d a6, f1
  EXPECT_TRAP 5
  fadd.d f2, f1, f1
  EXPECT_TRAP 5
  fsw f1, 24(s7)
  EXPECT_TRAP 5

  /* an AMO on poisoned memory returns poison and writes nothing */
  li s6, POISON_ADDR + 64
  li t1, 1
  amoadd.d a7, t1, (s6)
  add t2, a7, a7
  EXPECT_TRAP 5

  /* a trap handler saves a poisoned register with sd */
  ld a0, 56(s8)
  li s5, 1
  ecall
  EXPECT_TRAP 11
  ld t3, 32(s7)
  mv t4, t3
  EXPECT_TRAP 5

  /* csrrw moves poison into mscratch and back without faulting */
  ld t5, 72(s8)
  csrrw t5, mscratch, t5
  CHECK s9, 0
  add t4, t5, t5
  CHECK s9, 0
  csrrw t4, mscratch, zero
  CHECK s9, 0
  add t3, t4, t4
  EXPECT_TRAP 5
  csrr t3, mscratch
  CHECK t3, 0

  /* any other CSR write of poison faults */
  ld t5, 80(s8)
  csrw mepc, t5
  EXPECT_TRAP 5
  j pass

  .align 2
handler:
  /* the first store of the handler saves a0, which may be poisoned */
  la t6, save
  sd a0, 0(t6)
  beqz s5, 1f
  la t6, buffer
  sd a0, 32(t6)
  li s5, 0
1:
  addi s9, s9, 1
  csrr s10, mcause
  csrr t6, mepc
  addi t6, t6, 4
  csrw mepc, t6
  la t6, save
  ld a0, 0(t6)
  mret

  TEST_END

  .data
  .align 3
buffer:
  .dword 0, 0, 0, 0, 0, 0
save:
  .dword 0
