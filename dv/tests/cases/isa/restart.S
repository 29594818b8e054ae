#include "isa_test.h"

#define CSR_MBAR 0x7C0
#define REMOTE_SERVED (0xC0000000 + (5 << 26) + (1 << 21) + 0x3000)

  TEST_BEGIN
  la s0, runs
  ld s1, 0(s0)
  addi s1, s1, 1
  sd s1, 0(s0)
  fence
  li t0, 2
  beq s1, t0, second_run

  /* first run: leave state behind, put requests in flight and ask for a stop */
  li t0, 0x1234
  csrw mscratch, t0
  csrwi CSR_MBAR, 0x3
  li t0, 1 << 13
  csrs mstatus, t0
  li s2, REMOTE_SERVED
  sd s1, 0(s2)
  ld a0, 8(s2)
  fmv.d.x f1, s1
  fdiv.d f2, f1, f1
  MAILBOX_ADDR t0, t1
  li t1, RESTART_CODE
  sw t1, 0(t0)
1:
  j 1b

second_run:
  /* the start reset the CSRs but not mbar, which holds the preset */
  csrr t0, mscratch
  CHECK t0, 0
  csrr t0, mstatus
  li t1, 3 << 13
  and t0, t0, t1
  CHECK t0, 0
  li t2, 20
2:
  csrr t0, CSR_MBAR
  addi t2, t2, -1
  bnez t2, 2b
  CHECK t0, 0x5A
  li s2, REMOTE_SERVED
  ld a1, 0(s2)
  CHECK a1, 1
  j pass

  TEST_END

  .data
  .align 3
runs:
  .dword 0
