#ifndef CSR_COMMON_H
#define CSR_COMMON_H

#ifndef MAILBOX_BASE
#define MAILBOX_BASE 0x40100100
#endif
#ifndef CTRL_MSIP_SET
#define CTRL_MSIP_SET 0x40100020
#endif
#ifndef CTRL_MSIP_CLEAR
#define CTRL_MSIP_CLEAR 0x40100024
#endif

// a region whose loads return poisoned data
#ifndef POISON_ADDR
#define POISON_ADDR 0x801FF000
#endif

// local memory that the programs run from
#define LOCAL_BASE 0x80000000
#define LOCAL_SIZE 0x200000

#define TEST_PASS 0x600D
#define TEST_FAIL 0xBAD00000

// a7 value of an ecall from U that asks to continue in M
#define ECALL_TO_M 0x4D4D

#define MSTATUS_MIE 0x8
#define MSTATUS_MPIE 0x80
#define MSTATUS_MPP 0x1800
#define MSTATUS_FS 0x6000
#define MSTATUS_FS_INITIAL 0x2000
#define MSTATUS_MPRV 0x20000
#define MSTATUS_TW 0x200000
#define MIE_MSIE 0x8

#define COUNTEREN_CY 0x1
#define COUNTEREN_TM 0x2
#define COUNTEREN_IR 0x4

#define FFLAGS_NX 0x01
#define FFLAGS_DZ 0x08
#define FFLAGS_NV 0x10

#define CAUSE_FETCH_MISALIGNED 0
#define CAUSE_FETCH_ACCESS 1
#define CAUSE_ILLEGAL 2
#define CAUSE_BREAKPOINT 3
#define CAUSE_LOAD_MISALIGNED 4
#define CAUSE_LOAD_ACCESS 5
#define CAUSE_STORE_MISALIGNED 6
#define CAUSE_STORE_ACCESS 7
#define CAUSE_ECALL_U 8
#define CAUSE_ECALL_M 11
#define CAUSE_MSI 0x8000000000000003

#define PMP_R 0x01
#define PMP_W 0x02
#define PMP_X 0x04
#define PMP_TOR 0x08
#define PMP_NAPOT 0x18
#define PMP_L 0x80

// pmpaddr of a NAPOT region, base aligned to size
#define NAPOT(base, size) (((base) >> 2) | (((size) >> 3) - 1))

// The trap handler owns t5, t6 and s8-s11: s11 counts traps, s10, s9 and s8
// hold mcause, mtval and mepc of the last one.

.macro TEST_INIT
  la t0, trap_handler
  csrw mtvec, t0
  li s11, 0
  li s10, -1
  li s9, 0
  li s8, 0
.endm

.macro FAIL code
  li a0, \code
  j test_fail
.endm

.macro CHECK_EQ reg, value, code
  li t6, \value
  beq \reg, t6, .Lcheck_ok\@
  FAIL \code
.Lcheck_ok\@:
.endm

.macro CHECK_NE reg, value, code
  li t6, \value
  bne \reg, t6, .Lcheck_ok\@
  FAIL \code
.Lcheck_ok\@:
.endm

// the last trap had this cause; clears it for the next check
.macro EXPECT_TRAP cause, code
  CHECK_EQ s10, \cause, \code
  li s10, -1
.endm

// the last trap had this cause and was taken at label
.macro EXPECT_TRAP_AT cause, label, code
  la t6, \label
  beq s8, t6, .Lpc_ok\@
  FAIL \code
.Lpc_ok\@:
  EXPECT_TRAP \cause, \code
.endm

.macro EXPECT_NO_TRAP code
  CHECK_EQ s10, -1, \code
.endm

// leaves U mode through an ecall that the handler turns into a return to M
.macro BACK_TO_M
  li a7, ECALL_TO_M
  ecall
  li a7, 0
  li s10, -1
.endm

// mret to U at label
.macro ENTER_USER label
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  la t0, \label
  csrw mepc, t0
  mret
.endm

// pmpaddr of a NAPOT region at a label, into reg
.macro NAPOT_AT reg, label, size
  la \reg, \label
  srli \reg, \reg, 2
  ori \reg, \reg, ((\size) >> 3) - 1
.endm

// pmpaddr of a TOR bound at label + offset, into reg
.macro TOR_AT reg, label, offset
  la \reg, \label
  addi \reg, \reg, \offset
  srli \reg, \reg, 2
.endm

// entry 7 lets U mode run anywhere in local memory, behind every other entry
.macro PMP_USER_LOCAL
  li t0, NAPOT(LOCAL_BASE, LOCAL_SIZE)
  csrw pmpaddr7, t0
  li t0, (PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 56
  csrs pmpcfg0, t0
.endm

.macro TEST_FOOTER
test_pass:
  li a1, TEST_PASS
  j test_report
test_fail:
  li a1, TEST_FAIL
  or a1, a1, a0
test_report:
  // a report from U mode first returns to M
  li a7, ECALL_TO_M
  ecall
  li t0, MSTATUS_MPRV
  csrc mstatus, t0
  csrr t0, mhartid
  andi t0, t0, 31
  slli t0, t0, 2
  li t1, MAILBOX_BASE
  add t0, t0, t1
  sw a1, 0(t0)
  fence
test_idle:
  wfi
  j test_idle

  // 256-byte aligned, so the same entry serves vectored mode
  .balign 256
trap_handler:
  csrr s10, mcause
  csrr s9, mtval
  csrr s8, mepc
  addi s11, s11, 1
  bltz s10, trap_interrupt
  li t6, CAUSE_FETCH_ACCESS
  beq s10, t6, trap_fetch_fault
  li t6, CAUSE_ECALL_U
  bne s10, t6, trap_skip
  li t6, ECALL_TO_M
  bne a7, t6, trap_skip
  li t6, MSTATUS_MPP
  csrs mstatus, t6
trap_skip:
  addi t6, s8, 4
  csrw mepc, t6
  mret
  // a fetch fault comes from a jalr, so resume at its link address
trap_fetch_fault:
  csrw mepc, ra
  mret
  // leave MSIP pending and mask it instead, so that the handler returns once
trap_interrupt:
  li t6, MIE_MSIE
  csrc mie, t6
  mret
.endm

#endif
