#include "csr_common.h"

// entry 0: area + 0..63 read-only, locked
// entry 1: off, lower bound of entry 2 at area + 256
// entry 2: area + 256..511 read/write, TOR, locked
// entry 3: area + 512..575 read/write (NAPOT), unlocked
// entry 4: area + 512..575 no access, locked, behind entry 3
#define CFG_VALUE 0x000000981B8B0099

  .text
  .globl _start
_start:
  TEST_INIT
  la s0, area

  NAPOT_AT t0, area, 64
  csrw pmpaddr0, t0
  TOR_AT t0, area, 256
  csrw pmpaddr1, t0
  TOR_AT t0, area, 512
  csrw pmpaddr2, t0
  la t0, area + 512
  srli t0, t0, 2
  ori t0, t0, 7
  csrw pmpaddr3, t0
  csrw pmpaddr4, t0
  li t0, CFG_VALUE
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  CHECK_EQ t1, CFG_VALUE, 1

  // a locked entry binds M mode
  lw a0, 0(s0)
  EXPECT_NO_TRAP 2
store_locked:
  sw a0, 8(s0)
  EXPECT_TRAP_AT CAUSE_STORE_ACCESS, store_locked, 3
  addi a1, s0, 8
  bne s9, a1, fail_mtval
  sd a0, 256(s0)
  ld a0, 504(s0)
  EXPECT_NO_TRAP 4

  // the lowest matching entry decides, and entry 3 is unlocked
  sw a0, 512(s0)
  EXPECT_NO_TRAP 5

  // locked configuration and addresses ignore writes
  csrr a2, pmpaddr0
  li a0, -1
  csrw pmpaddr0, a0
  csrr a3, pmpaddr0
  bne a2, a3, fail_6
  csrr a2, pmpaddr2
  csrw pmpaddr2, zero
  csrr a3, pmpaddr2
  bne a2, a3, fail_7
  // pmpaddr1 is the bound of a locked TOR entry
  csrr a2, pmpaddr1
  csrw pmpaddr1, zero
  csrr a3, pmpaddr1
  bne a2, a3, fail_8
  li a0, 0xFF
  csrc pmpcfg0, a0
  li a0, 0x0000FFFFFFFF0000
  csrc pmpcfg0, a0
  csrr t1, pmpcfg0
  CHECK_EQ t1, 0x00000098008B0099, 9
  // unlocked pmpaddr3 still takes writes
  csrw pmpaddr3, zero
  csrr a3, pmpaddr3
  CHECK_EQ a3, 0, 10

  // with entry 3 gone, the locked entry 4 denies M
store_behind:
  sw a0, 512(s0)
  EXPECT_TRAP_AT CAUSE_STORE_ACCESS, store_behind, 11
load_behind:
  lw a0, 520(s0)
  EXPECT_TRAP_AT CAUSE_LOAD_ACCESS, load_behind, 12

  // M mode without a matching entry is allowed
  sw a0, 1024(s0)
  EXPECT_NO_TRAP 13

  CHECK_EQ s11, 3, 14
  j test_pass

fail_6:
  FAIL 6
fail_7:
  FAIL 7
fail_8:
  FAIL 8
fail_mtval:
  FAIL 15

  TEST_FOOTER

  .data
  .balign 1024
area:
  .space 1024
  .space 64
