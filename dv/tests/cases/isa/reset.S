#include "isa_test.h"

/* the testbench resets the thread in the middle of the first run and starts it again */
#define CSR_MBAR 0x7C0
#define REMOTE_SERVED (0xC0000000 + (5 << 26) + (1 << 21) + 0x4000)

  TEST_BEGIN
  la s0, runs
  ld s1, 0(s0)
  addi s1, s1, 1
  sd s1, 0(s0)
  li t0, 2
  beq s1, t0, second_run

  /* first run: traffic of every kind until the reset */
  csrwi CSR_MBAR, 0x3
  li t0, 0x777
  csrw mscratch, t0
  li t0, 1 << 13
  csrs mstatus, t0
  li s2, REMOTE_SERVED
  la s3, buffer
  li s4, 7
1:
  ld a0, 0(s2)
  sd s4, 8(s2)
  ld a1, 0(s3)
  sd a1, 8(s3)
  amoadd.d a2, s4, (s3)
  div a3, a1, s4
  fcvt.d.l f1, a1
  fdiv.d f2, f1, f1
  j 1b

second_run:
  /* reset leaves mbar clear and every CSR at its reset value */
  csrr t0, mscratch
  CHECK t0, 0
  li t2, 10
2:
  csrr t0, CSR_MBAR
  addi t2, t2, -1
  bnez t2, 2b
  CHECK t0, 0
  la s3, buffer
  li t1, 5
  sd t1, 16(s3)
  ld t2, 16(s3)
  CHECK t2, 5
  li t0, 1 << 13
  csrs mstatus, t0
  li t1, 9
  li t2, 3
  div t3, t1, t2
  CHECK t3, 3
  fcvt.d.l f1, t1
  fcvt.l.d t4, f1
  CHECK t4, 9
  j pass

  TEST_END

  .data
  .align 3
runs:
  .dword 0
buffer:
  .dword 1, 0, 0
