#include "csr_common.h"

  .text
  .globl _start
_start:
  TEST_INIT

  // FS is off after start: FP CSRs and instructions are illegal
  csrr a0, mstatus
  li t0, MSTATUS_FS
  and a0, a0, t0
  CHECK_EQ a0, 0, 1
fflags_off:
  csrr a0, fflags
  EXPECT_TRAP_AT CAUSE_ILLEGAL, fflags_off, 2
fcsr_off:
  csrw fcsr, zero
  EXPECT_TRAP_AT CAUSE_ILLEGAL, fcsr_off, 3
fmv_off:
  fmv.d.x f1, zero
  EXPECT_TRAP_AT CAUSE_ILLEGAL, fmv_off, 4

  // Initial, then Dirty on the first FP register write
  li t0, MSTATUS_FS_INITIAL
  csrs mstatus, t0
  csrr a0, fflags
  EXPECT_NO_TRAP 5
  CHECK_EQ a0, 0, 6
  li a0, 0x3FF0000000000000
  fmv.d.x f1, a0
  csrr a1, mstatus
  srli a2, a1, 13
  andi a2, a2, 3
  CHECK_EQ a2, 3, 7
  bgez a1, fail_8

  // Clean, then Dirty again from a sign injection
  li t0, MSTATUS_FS
  csrc mstatus, t0
  li t0, 0x4000
  csrs mstatus, t0
  csrr a1, mstatus
  bltz a1, fail_9
  fsgnjn.d f2, f1, f1
  csrr a1, mstatus
  srli a2, a1, 13
  andi a2, a2, 3
  CHECK_EQ a2, 3, 10

  // fcsr is frm and fflags
  li a0, 0xE5
  fscsr a0
  frrm a1
  CHECK_EQ a1, 7, 11
  frflags a1
  CHECK_EQ a1, 5, 12
  csrwi fflags, 0
  frcsr a1
  CHECK_EQ a1, 0xE0, 13
  csrsi fflags, 3
  csrci frm, 4
  frcsr a1
  CHECK_EQ a1, 0x63, 14
  csrw fcsr, zero

  // flags of FP operations accumulate
  li a0, 0x3FF0000000000000
  fmv.d.x f1, a0
  fmv.d.x f2, zero
  fdiv.d f3, f1, f2
  frflags a1
  CHECK_EQ a1, FFLAGS_DZ, 15
  li a0, 0x3C30000000000000
  fmv.d.x f4, a0
  fadd.d f5, f1, f4
  frflags a1
  CHECK_EQ a1, FFLAGS_DZ | FFLAGS_NX, 16
  li a0, 0xBFF0000000000000
  fmv.d.x f6, a0
  fsqrt.d f7, f6
  fadd.d f8, f1, f1
  frflags a1
  CHECK_EQ a1, FFLAGS_DZ | FFLAGS_NX | FFLAGS_NV, 17
  // fsflags swaps
  fsflags a2, zero
  CHECK_EQ a2, FFLAGS_DZ | FFLAGS_NX | FFLAGS_NV, 18
  frflags a1
  CHECK_EQ a1, 0, 19

  // turning FS off makes FP illegal again
  li t0, MSTATUS_FS
  csrc mstatus, t0
fadd_off:
  fadd.d f1, f1, f1
  EXPECT_TRAP_AT CAUSE_ILLEGAL, fadd_off, 20

  CHECK_EQ s11, 4, 21
  j test_pass

fail_8:
  FAIL 8
fail_9:
  FAIL 9

  TEST_FOOTER
