#include "csr_common.h"

// entry 0: area + 0..255 read-only (NAPOT)
// entry 2: area + 512..767 no access (TOR above entry 1, which is off)
// entry 3: area + 0..1023 read/write (NAPOT), behind entries 0 and 2
// entry 4: the 32-byte block of no_exec, read-only
// entry 7: local memory, read/write/execute
#define CFG_VALUE 0x1F0000191B080019

  .text
  .globl _start
_start:
  TEST_INIT
  la s0, area

  NAPOT_AT t0, area, 256
  csrw pmpaddr0, t0
  TOR_AT t0, area, 512
  csrw pmpaddr1, t0
  TOR_AT t0, area, 768
  csrw pmpaddr2, t0
  NAPOT_AT t0, area, 1024
  csrw pmpaddr3, t0
  NAPOT_AT t0, no_exec, 32
  csrw pmpaddr4, t0
  li t0, NAPOT(LOCAL_BASE, LOCAL_SIZE)
  csrw pmpaddr7, t0
  li t0, CFG_VALUE
  csrw pmpcfg0, t0
  csrr t1, pmpcfg0
  bne t0, t1, fail_1

  // unlocked entries do not bind M mode
  lw a0, 512(s0)
  sw a0, 0(s0)
  li a1, 0x40100000
  lw a0, 0(a1)
  EXPECT_NO_TRAP 2

  ENTER_USER user_code
user_code:
  // read-only entry 0 wins over entry 3
  lw a0, 0(s0)
  lb a0, 255(s0)
  EXPECT_NO_TRAP 3
store_read_only:
  sw a0, 4(s0)
  EXPECT_TRAP_AT CAUSE_STORE_ACCESS, store_read_only, 4
  addi a1, s0, 4
  bne s9, a1, fail_mtval
amo_read_only:
  amoadd.w a0, a0, (s0)
  EXPECT_TRAP_AT CAUSE_STORE_ACCESS, amo_read_only, 5

  // an SC without a reservation is checked like a store and leaves rd alone
  li a2, 7
sc_read_only:
  sc.d a2, a0, (s0)
  EXPECT_TRAP_AT CAUSE_STORE_ACCESS, sc_read_only, 16
  bne s9, s0, fail_mtval
  CHECK_EQ a2, 7, 17
  addi a1, s0, 512
sc_no_access:
  sc.w a2, a0, (a1)
  EXPECT_TRAP_AT CAUSE_STORE_ACCESS, sc_no_access, 18
  bne s9, a1, fail_mtval
  CHECK_EQ a2, 7, 19

  // entry 3 alone
  sw a0, 256(s0)
  lw a0, 508(s0)
  sb a0, 511(s0)
  sd a0, 768(s0)
  ld a0, 1016(s0)
  EXPECT_NO_TRAP 6

  // TOR entry 2 without permissions, at both of its ends
load_tor_low:
  lb a0, 512(s0)
  EXPECT_TRAP_AT CAUSE_LOAD_ACCESS, load_tor_low, 7
  addi a1, s0, 512
  bne s9, a1, fail_mtval
load_tor_high:
  ld a0, 760(s0)
  EXPECT_TRAP_AT CAUSE_LOAD_ACCESS, load_tor_high, 8
store_tor:
  sh a0, 700(s0)
  EXPECT_TRAP_AT CAUSE_STORE_ACCESS, store_tor, 9

  // no entry matches: U is denied
  li a1, 0x40100000
load_unmatched:
  lw a0, 0(a1)
  EXPECT_TRAP_AT CAUSE_LOAD_ACCESS, load_unmatched, 10
  bne s9, a1, fail_mtval
  addi a1, s0, 1024
  lw a0, 0(a1)
  EXPECT_NO_TRAP 11

  // fetch from a block without X
  la a1, no_exec
  jalr ra, 0(a1)
  EXPECT_TRAP CAUSE_FETCH_ACCESS, 12
  bne s8, a1, fail_mtval
  bne s9, a1, fail_mtval
  // the same block is readable
  lw a0, 0(a1)
  EXPECT_NO_TRAP 13

  BACK_TO_M
  CHECK_EQ s11, 10, 14
  j test_pass

fail_1:
  FAIL 1
fail_mtval:
  FAIL 15

  .balign 32
no_exec:
  ret
  .balign 32

  TEST_FOOTER

  .data
  .balign 1024
area:
  .space 1024
  .space 64
