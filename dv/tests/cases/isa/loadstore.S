#include "isa_test.h"

/* private, one of all eight, one of a pair and a named slice */
#define PRIV LOCAL(0, 0x100000)
#define ALL LOCAL(1, 0x100100)
#define PAIR LOCAL(5, 0x100200)
#define NAMED LOCAL(0xB, 0x100300)

.macro SIZES base
  li s0, \base
  li a0, 0x8877665544332211
  sd a0, 0(s0)
  ld a1, 0(s0)
  CHECK_REG a1, a0
  lb a1, 7(s0)
  CHECK a1, 0xffffffffffffff88
  lbu a1, 7(s0)
  CHECK a1, 0x88
  lb a1, 1(s0)
  CHECK a1, 0x22
  lh a1, 6(s0)
  CHECK a1, 0xffffffffffff8877
  lhu a1, 6(s0)
  CHECK a1, 0x8877
  lh a1, 2(s0)
  CHECK a1, 0x4433
  lw a1, 4(s0)
  CHECK a1, 0xffffffff88776655
  lwu a1, 4(s0)
  CHECK a1, 0x88776655
  lw a1, 0(s0)
  CHECK a1, 0x44332211
  li a2, 0xAB
  sb a2, 3(s0)
  li a2, 0xCDEF
  sh a2, 4(s0)
  li a2, 0x01020304
  sw a2, 8(s0)
  ld a1, 0(s0)
  CHECK a1, 0x8877CDEFAB332211
  lwu a1, 8(s0)
  CHECK a1, 0x01020304
  sd zero, 16(s0)
  sb a2, 23(s0)
  ld a1, 16(s0)
  CHECK a1, 0x0400000000000000
.endm

  TEST_BEGIN
  SIZES PRIV
  SIZES ALL
  SIZES PAIR
  SIZES NAMED

  /* every placement tag, including one for the disabled slice 7 */
  li s0, LOCAL(0, 0x140000)
  li t1, 1 << 21
  li t2, 16
  li a0, 0
1:
  sd a0, 0(s0)
  ld a1, 0(s0)
  bne a0, a1, fail
  sd a0, 64 * 29(s0)
  ld a1, 64 * 29(s0)
  bne a0, a1, fail
  add s0, s0, t1
  addi a0, a0, 1
  bne a0, t2, 1b
  addi gp, gp, 1

  /* the own cluster's remote address is local memory */
  csrr t0, mhartid
  srli t0, t0, 5
  slli t0, t0, 26
  li t1, 0xC0000000 + (1 << 21) + 0x100400
  add s1, t0, t1
  li a0, 0x1122334455667788
  sd a0, 0(s1)
  li s2, ALL + 0x300
  ld a1, 0(s2)
  CHECK_REG a1, a0

  /* many loads in flight: more than the four slots */
  li s0, PRIV + 0x800
  li a0, 1
  sd a0, 0(s0)
  li a0, 2
  sd a0, 8(s0)
  li a0, 3
  sd a0, 16(s0)
  li a0, 4
  sd a0, 24(s0)
  li a0, 5
  sd a0, 32(s0)
  li a0, 6
  sd a0, 40(s0)
  ld a1, 0(s0)
  ld a2, 8(s0)
  ld a3, 16(s0)
  ld a4, 24(s0)
  ld a5, 32(s0)
  ld a6, 40(s0)
  add a7, a1, a2
  add a7, a7, a3
  add a7, a7, a4
  add a7, a7, a5
  add a7, a7, a6
  CHECK a7, 21

  /* load after store to one address, back to back */
  li a0, 77
  sd a0, 48(s0)
  ld a1, 48(s0)
  CHECK a1, 77
  sw a0, 56(s0)
  lw a1, 56(s0)
  sd a1, 64(s0)
  ld a2, 64(s0)
  CHECK a2, 77

  /* load data used as the next address */
  la t0, pointer
  ld t1, 0(t0)
  ld t2, 0(t1)
  ld t3, 8(t2)
  CHECK t3, 0x99

  /* store data from a load in flight */
  la t0, table
  ld t1, 0(t0)
  sd t1, 16(t0)
  ld t2, 16(t0)
  CHECK_REG t2, t1

  /* write-after-write on a load destination */
  ld a0, 0(t0)
  li a0, 3
  CHECK a0, 3
  ld a0, 8(t0)
  ld a0, 0(t0)
  CHECK a0, 0x1234

  /* scratchpad window of slice 2 and of the own slice */
  li s3, 0x40000000 + (2 << 15) + (7 << 12) + 0x40
  li a0, 0x5A5A5A5A
  sw a0, 0(s3)
  lw a1, 0(s3)
  CHECK a1, 0x5A5A5A5A
  li s4, 0x40040000 + (7 << 12) + 0x80
  sd a0, 0(s4)
  ld a1, 0(s4)
  CHECK a1, 0x5A5A5A5A

  /* control block: mailbox of another thread reads back */
  li s5, MAILBOX_BASE + 4 * 30
  li a0, 0x12345678
  sw a0, 0(s5)
  lw a1, 0(s5)
  CHECK a1, 0x12345678
  li s5, CTRL_BASE
  lw a1, 0(s5)
  CHECK a1, 0x414C0101

  /* slice register window answers */
  li s6, 0x40080000 + (1 << 12) + 0x10
  ld a1, 0(s6)
  sd a1, 8(s6)

  /* local offsets at or above MEM_SIZE fault */
  la t0, handler
  csrw mtvec, t0
  li s9, 0
  li s7, MEM_END
  ld a1, 0(s7)
  CHECK s9, 1
  CHECK s10, 5
  sw a1, -4(s7)
  CHECK s9, 1
  li s7, MEM_END + (3 << 21) + 0x400
  sw a1, 0(s7)
  CHECK s9, 2
  CHECK s10, 7

  /* reserved tags, unmapped addresses and bits 63:32 fault */
  li s7, LOCAL(16, 0x100000)
  ld a1, 0(s7)
  CHECK s9, 3
  li s7, 0x20000000
  ld a1, 0(s7)
  CHECK s9, 4
  li s7, 0x180000000
  sd a1, 0(s7)
  CHECK s9, 5
  CHECK s10, 7

  /* scratchpad and register windows of a disabled slice fault, and so do non-word
     accesses to the control block */
  li s7, 0x40000000 + (7 << 15)
  lw a1, 0(s7)
  CHECK s9, 6
  li s7, 0x40080000 + (7 << 12)
  sd a1, 0(s7)
  CHECK s9, 7
  li s7, CTRL_BASE
  ld a1, 0(s7)
  CHECK s9, 8
  sh a1, 0(s7)
  CHECK s9, 9
  CHECK s10, 7
  amoadd.w a1, a1, (s7)
  CHECK s9, 10

  /* misaligned accesses */
  la s7, table
  lw a1, 2(s7)
  CHECK s9, 11
  CHECK s10, 4
  sh a1, 1(s7)
  CHECK s9, 12
  CHECK s10, 6
  addi t0, s7, 4
  amoswap.d a1, a1, (t0)
  CHECK s9, 13
  CHECK s10, 6
  lr.w a1, (t0)
  lbu a1, 3(s7)
  CHECK s9, 13
  j pass

handler:
  addi s9, s9, 1
  csrr s10, mcause
  csrr t6, mepc
  addi t6, t6, 4
  csrw mepc, t6
  mret

  TEST_END

  .data
  .align 3
pointer:
  .dword pointer + 8
  .dword table
table:
  .dword 0x1234
  .dword 0x99
  .dword 0
