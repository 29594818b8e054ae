#include "isa_test.h"

/* every access to fflags or fcsr waits for the flags of FP results still in flight */
.macro DIVIDE
  fdiv.d f3, f1, f2
.endm

  TEST_BEGIN
  li t0, 1 << 13
  csrs mstatus, t0
  csrw fcsr, zero
  li t0, 1
  fcvt.d.l f1, t0
  li t0, 3
  fcvt.d.l f2, t0
  fmv.d f4, f1
  frflags a0
  CHECK a0, 0

  /* a read sees the inexact flag of the divide ahead of it */
  DIVIDE
  frflags a0
  CHECK a0, 1

  /* writes without a read are not undone by a late flag */
  DIVIDE
  csrwi fflags, 0
  frflags a0
  CHECK a0, 0

  DIVIDE
  csrw fflags, zero
  frflags a0
  CHECK a0, 0

  DIVIDE
  csrw fcsr, zero
  frcsr a0
  CHECK a0, 0

  DIVIDE
  li t0, 1
  csrc fflags, t0
  frflags a0
  CHECK a0, 0

  DIVIDE
  csrci fcsr, 1
  frcsr a0
  CHECK a0, 0

  /* two divides in flight, then a swap */
  fdiv.d f3, f1, f2
  fdiv.d f5, f4, f2
  fsflags a1, zero
  CHECK a1, 1
  frflags a0
  CHECK a0, 0

  /* the rounding mode alone does not touch the flags */
  DIVIDE
  fsrmi a2, 1
  CHECK a2, 0
  frcsr a0
  CHECK a0, 0x21
  j pass

  TEST_END
