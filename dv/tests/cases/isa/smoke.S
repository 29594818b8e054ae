#include "isa_test.h"

  TEST_BEGIN
  li a0, 5
  addi a1, a0, 7
  CHECK a1, 12
  la a2, data
  sd a1, 0(a2)
  ld a3, 0(a2)
  CHECK a3, 12
  addi a4, a3, 1
  CHECK a4, 13
  j pass

  TEST_END

  .data
data:
  .dword 0
