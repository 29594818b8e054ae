#ifndef ISA_TEST_H
#define ISA_TEST_H

#define CTRL_BASE 0x40100000
#define MAILBOX_BASE 0x40100100
#define MSIP_SET 0x40100020
#define MSIP_CLEAR 0x40100024
#define PASS_CODE 0x600D
#define FAIL_CODE 0xBAD00000

/* local memory with a placement tag: 0x8000_0000 + tag << 21 + offset */
#define LOCAL(tag, offset) (0x80000000 + ((tag) << 21) + (offset))

/* 2 KB that the testbench reads back as poisoned, just below the end of local memory */
#define POISON_ADDR 0x801FF000
#define MEM_END 0x801FF800

/* the testbench answers remote cluster 5, never answers cluster 6 and answers every
   other remote cluster but 4 and 7 with errors; a remote timeout tick comes every 64 cycles */
#define REMOTE_SERVED_CLUSTER 5
#define REMOTE_SILENT_CLUSTER 6
/* cluster 4 answers after about 100 cycles; cluster 7 answers stores after 250 cycles and
   loads around the tick that times their slot out */
#define REMOTE_SLOW_CLUSTER 4
#define REMOTE_LATE_CLUSTER 7
/* cluster 8 holds its store acknowledgments until a load from a release address: the oldest
   40 cycles later, the oldest in the next cycle in which the store count expires, or all */
#define REMOTE_HELD_CLUSTER 8
#define RELEASE_ONE 0x401000F0
#define RELEASE_AT_EXPIRY 0x401000F4
#define RELEASE_ALL 0x401000F8

/* a mailbox write of this value asks the testbench for a stop and a new start */
#define RESTART_CODE 0x5707

/* gp counts the checks; a failing program reports the number of the failed check */
.macro TEST_BEGIN
  .section .text.init, "ax"
  .globl _start
_start:
  la t0, default_trap
  csrw mtvec, t0
  li gp, 0
.endm

.macro CHECK reg, value
  addi gp, gp, 1
  li t6, \value
  bne \reg, t6, fail
.endm

.macro CHECK_REG reg, expected
  addi gp, gp, 1
  bne \reg, \expected, fail
.endm

/* mailbox of this hart: MAILBOX_BASE + 4 * (mhartid & 31) */
.macro MAILBOX_ADDR reg, scratch
  csrr \reg, mhartid
  andi \reg, \reg, 31
  slli \reg, \reg, 2
  li \scratch, MAILBOX_BASE
  add \reg, \reg, \scratch
.endm

.macro TEST_END
pass:
  MAILBOX_ADDR t0, t1
  li t1, PASS_CODE
  sw t1, 0(t0)
1:
  wfi
  j 1b

fail:
  MAILBOX_ADDR t0, t1
  li t1, FAIL_CODE
  or t1, t1, gp
  sw t1, 0(t0)
2:
  wfi
  j 2b

  /* unexpected traps fail with the cause in bits 19:12 */
  .align 2
default_trap:
  csrr t5, mcause
  andi t5, t5, 0xFF
  slli t5, t5, 12
  or gp, gp, t5
  j fail
.endm

#endif
