#include "isa_test.h"

#define CSR_MENVCFG 0x30A
#define LINE LOCAL(1, 0x130000)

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

  /* machine mode: every operation is allowed, on any byte of the line */
  li s0, LINE
  li a0, 0x77
  sd a0, 0(s0)
  cbo.clean (s0)
  addi s1, s0, 13
  cbo.flush (s1)
  cbo.inval (s0)
  fence
  CHECK s9, 0
  ld a1, 0(s0)
  CHECK a1, 0x77

  /* outside local memory the operations do nothing, unmapped addresses fault */
  li s2, 0x40100000
  cbo.clean (s2)
  CHECK s9, 0
  li s3, 0x20000000
  cbo.flush (s3)
  EXPECT_TRAP 7

  /* user mode: menvcfg controls every operation; PMP entry 0 opens all memory */
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1F
  csrw pmpcfg0, t0
  csrw CSR_MENVCFG, zero
  li s11, 0
  call to_user
  cbo.clean (s0)
  ecall
  EXPECT_TRAP 2
  li s11, 1
  call to_user
  cbo.inval (s0)
  ecall
  EXPECT_TRAP 2

  li t0, (1 << 6) | (1 << 4)
  csrw CSR_MENVCFG, t0
  call to_user
  cbo.clean (s0)
  cbo.flush (s0)
  cbo.inval (s0)
  ecall
  CHECK s9, 1
  CHECK s10, 8
  li s9, 0
  li s10, 0

  j pass

  /* continue at the return address in user mode */
to_user:
  li t0, 3 << 11
  csrc mstatus, t0
  csrw mepc, ra
  mret

  .align 2
handler:
  csrr t6, mcause
  li t5, 8
  beq t6, t5, 1f
  /* a fault in user mode: record it and skip the instruction */
  addi s9, s9, 1
  mv s10, t6
  csrr t6, mepc
  addi t6, t6, 4
  csrw mepc, t6
  mret
1:
  /* ecall from user mode returns to machine mode after it */
  bnez s9, 2f
  addi s9, s9, 1
  mv s10, t6
2:
  csrr t6, mepc
  addi t6, t6, 4
  li t5, 3 << 11
  csrs mstatus, t5
  csrw mepc, t6
  mret

  TEST_END
