#include "isa_test.h"

#define CSR_MBAR 0x7C0
#define DENSE_TURNS 32
#define SPIN_CYCLES 400

/* Cycle bounds per turn of each loop, the target in the prefetch buffer throughout. The
   dense loop is 15 instructions closed by a backward branch, which is predicted in ID and
   leaves one bubble. The spin loop is a CSR read and a branch on its value, which waits one
   cycle in ID for the read while its target is fetched. */
#define DENSE_BOUND 16
#define SPIN_BOUND 3
/* a forward branch taken in EX costs two bubbles, the closing branch one */
#define FORWARD_TURNS 32
#define FORWARD_BOUND 6
/* the call, the loop exit and the return around each timed loop */
#define CALL_CYCLES 24

/* the figures go to mailbox words 8 to 13 for the testbench log */
#define REPORT_BASE (MAILBOX_BASE + 32)

  TEST_BEGIN
  li s8, REPORT_BASE

  /* warm the buffer with one pass, then time the dense loop */
  li t1, 1
  jal ra, dense
  li t1, DENSE_TURNS
  rdcycle s0
  jal ra, dense
  rdcycle s1
  sub s2, s1, s0
  sw s2, 0(s8)
  li t2, DENSE_TURNS
  sw t2, 4(s8)
  li t3, (DENSE_BOUND * DENSE_TURNS + CALL_CYCLES)
  addi gp, gp, 1
  bgtu s2, t3, fail

  /* spin on the cycle counter, counting turns with instret */
  rdcycle t2
  addi t2, t2, 40
  jal ra, spin
  rdcycle t2
  addi t2, t2, SPIN_CYCLES
  rdinstret s4
  rdcycle s0
  jal ra, spin
  rdcycle s1
  rdinstret s5
  sub s2, s1, s0
  sub s6, s5, s4
  addi s6, s6, -4
  srli s6, s6, 1
  sw s2, 8(s8)
  sw s6, 12(s8)
  addi gp, gp, 1
  beqz s6, fail
  li t3, SPIN_BOUND
  mul t4, s6, t3
  addi t4, t4, CALL_CYCLES
  bgtu s2, t4, fail

  /* a forward branch inside the loop */
  li t1, 1
  jal ra, forward
  li t1, FORWARD_TURNS
  rdcycle s0
  jal ra, forward
  rdcycle s1
  sub s2, s1, s0
  sw s2, 16(s8)
  li t2, FORWARD_TURNS
  sw t2, 20(s8)
  li t3, (FORWARD_BOUND * FORWARD_TURNS + CALL_CYCLES)
  addi gp, gp, 1
  bgtu s2, t3, fail
  j pass

  .balign 64
dense:
  .rept 13
  csrr t0, CSR_MBAR
  .endr
  addi t1, t1, -1
  bnez t1, dense
  ret

  .balign 64
spin:
  csrr t0, mcycle
  bltu t0, t2, spin
  ret

  .balign 64
forward:
  addi t1, t1, -1
  beq zero, zero, 1f
  nop
1:
  bnez t1, forward
  ret

  TEST_END
