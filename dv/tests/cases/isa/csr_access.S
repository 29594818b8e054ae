#include "csr_common.h"

  .text
  .globl _start
_start:
  TEST_INIT

  // identification
  csrr a0, misa
  CHECK_EQ a0, 0x8000000000101129, 1
  csrr a0, mvendorid
  CHECK_EQ a0, 0, 2
  csrr a0, marchid
  CHECK_EQ a0, 0, 3
  csrr a0, mimpid
  CHECK_EQ a0, 0, 4
  csrw misa, zero
  csrr a0, misa
  CHECK_EQ a0, 0x8000000000101129, 5

  // mstatus fields that exist without S mode
  li a0, -1
  csrw mstatus, a0
  csrr a1, mstatus
  CHECK_EQ a1, 0x8000000200227888, 6
  csrw mstatus, zero
  csrr a1, mstatus
  CHECK_EQ a1, 0x0000000200000000, 7
  // MPP written with S keeps its value
  li a0, 0x800
  csrw mstatus, a0
  csrr a1, mstatus
  CHECK_EQ a1, 0x0000000200000000, 8
  csrwi mstatus, 0

  // read, set and clear semantics
  li a0, 0x1234
  csrrw a1, mscratch, a0
  li a0, 0xF0
  csrrs a1, mscratch, a0
  CHECK_EQ a1, 0x1234, 9
  csrrci a1, mscratch, 0x4
  CHECK_EQ a1, 0x12F4, 10
  csrr a1, mscratch
  CHECK_EQ a1, 0x12F0, 11
  csrrsi a1, mscratch, 0
  CHECK_EQ a1, 0x12F0, 12

  // mtvec keeps its value for reserved modes
  la a0, trap_handler
  ori a1, a0, 1
  csrw mtvec, a1
  csrr a2, mtvec
  bne a1, a2, fail_13
  ori a3, a0, 2
  csrw mtvec, a3
  csrr a2, mtvec
  bne a1, a2, fail_14
  csrw mtvec, a0

  // mepc drops bits 1:0, mcause and mtval hold what is written
  li a0, 0x80000007
  csrw mepc, a0
  csrr a1, mepc
  CHECK_EQ a1, 0x80000004, 15
  li a0, 0x8000000000000003
  csrw mcause, a0
  csrr a1, mcause
  CHECK_EQ a1, 0x8000000000000003, 16
  li a0, 0x0123456789ABCDEF
  csrw mtval, a0
  csrr a1, mtval
  CHECK_EQ a1, 0x0123456789ABCDEF, 17

  // only the software interrupt exists
  li a0, -1
  csrw mie, a0
  csrr a1, mie
  CHECK_EQ a1, MIE_MSIE, 18
  csrw mie, zero
  csrw mip, a0
  csrr a1, mip
  CHECK_EQ a1, 0, 19

  // cache-block controls
  li a0, 0xF0
  csrw menvcfg, a0
  csrr a1, menvcfg
  andi a1, a1, 0xF0
  CHECK_EQ a1, 0x70, 20
  li a0, 0x20
  csrw menvcfg, a0
  csrr a1, menvcfg
  andi a1, a1, 0xF0
  CHECK_EQ a1, 0x30, 21
  csrw menvcfg, zero

  // unknown, missing and read-only CSRs
illegal_custom:
  csrr a0, 0x7FF
  EXPECT_TRAP_AT CAUSE_ILLEGAL, illegal_custom, 22
illegal_sstatus:
  csrr a0, sstatus
  EXPECT_TRAP_AT CAUSE_ILLEGAL, illegal_sstatus, 23
illegal_pmpcfg1:
  csrr a0, 0x3A1
  EXPECT_TRAP_AT CAUSE_ILLEGAL, illegal_pmpcfg1, 24
illegal_hartid:
  csrw mhartid, zero
  EXPECT_TRAP_AT CAUSE_ILLEGAL, illegal_hartid, 25
illegal_cycle:
  csrrwi a0, cycle, 1
  EXPECT_TRAP_AT CAUSE_ILLEGAL, illegal_cycle, 26
  // no write, so a read-only CSR is fine
  csrrs a0, mhartid, zero
  csrrci a0, cycle, 0
  EXPECT_NO_TRAP 27
  CHECK_EQ s11, 5, 28

  // a faulting CSR write changes nothing
  li a0, 0x55
  csrw mscratch, a0
illegal_rd:
  csrrw a0, 0x7FF, zero
  EXPECT_TRAP_AT CAUSE_ILLEGAL, illegal_rd, 29
  CHECK_EQ a0, 0x55, 30

  // custom CSRs are machine read/write
  csrw 0x7C1, zero
  csrr a0, 0x7C1
  CHECK_EQ a0, 0, 31

  j test_pass

fail_13:
  FAIL 13
fail_14:
  FAIL 14

  TEST_FOOTER
