#include "isa_test.h"

#define CSR_MBAR 0x7C0

/* spin until the held view of mbar reads the expected value */
.macro WAIT_VIEW value
  li t1, \value
  li t2, 100
1:
  csrr t0, CSR_MBAR
  beq t0, t1, 2f
  addi t2, t2, -1
  bnez t2, 1b
  j fail
2:
  addi gp, gp, 1
.endm

  TEST_BEGIN
  csrr t0, CSR_MBAR
  CHECK t0, 0
  csrwi CSR_MBAR, 0x1
  WAIT_VIEW 0x1
  li t3, 0xA5
  csrw CSR_MBAR, t3
  WAIT_VIEW 0xA5
  csrrci t4, CSR_MBAR, 0x5
  WAIT_VIEW 0xA0
  csrw CSR_MBAR, zero
  WAIT_VIEW 0
  j pass

  TEST_END
