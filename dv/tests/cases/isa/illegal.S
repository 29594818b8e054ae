#include "isa_test.h"

/* every word below is reserved; each must trap as an illegal instruction with mtval
   holding the word, and the handler continues after it */

  TEST_BEGIN
  la t0, handler
  csrw mtvec, t0
  li t0, 1 << 13
  csrs mstatus, t0
  li s9, 0
  la s7, expected
  /* AMO with an unknown funct5 */
  .word 0x28b5362f
  CHECK s9, 1
  /* AMO with a byte width */
  .word 0x08b5062f
  CHECK s9, 2
  /* LR with rs2 set */
  .word 0x1015362f
  CHECK s9, 3
  /* cbo with an unknown operation */
  .word 0x0035200f
  CHECK s9, 4
  /* cbo with rd set */
  .word 0x0015228f
  CHECK s9, 5
  /* MISC-MEM funct3 7 */
  .word 0x0000700f
  CHECK s9, 6
  /* SYSTEM funct3 0 with an unknown immediate */
  .word 0x7ff00073
  CHECK s9, 7
  /* SYSTEM funct3 4 */
  .word 0x34054673
  CHECK s9, 8
  /* fsgnj funct3 3 */
  .word 0x2220b1d3
  CHECK s9, 9
  /* FP compare funct3 3 */
  .word 0xa220b653
  CHECK s9, 10
  /* fmv.x.d funct3 2 */
  .word 0xe200a653
  CHECK s9, 11
  /* unknown OP-FP funct7 */
  .word 0x622081d3
  CHECK s9, 12
  /* fmin funct3 2 */
  .word 0x2a20a1d3
  CHECK s9, 13
  /* half-precision fadd */
  .word 0x042081d3
  CHECK s9, 14
  /* fadd with rm 5 */
  .word 0x0220d1d3
  CHECK s9, 15
  /* fcvt.w.d with rs2 4 */
  .word 0xc2409653
  CHECK s9, 16
  /* fmadd with rm 6 */
  .word 0x1a20e1c3
  CHECK s9, 17
  /* flq */
  .word 0x00054187
  CHECK s9, 18
  /* LOAD funct3 7 */
  .word 0x00057603
  CHECK s9, 19
  /* STORE funct3 4 */
  .word 0x00b54023
  CHECK s9, 20
  /* BRANCH funct3 2 */
  .word 0x00b52463
  CHECK s9, 21
  /* JALR funct3 1 */
  .word 0x000510e7
  CHECK s9, 22
  /* sll with bit 30 */
  .word 0x40b51633
  CHECK s9, 23
  /* slliw with shamt bit 5 */
  .word 0x0205161b
  CHECK s9, 24
  /* srai with an unknown funct6 */
  .word 0x20355613
  CHECK s9, 25
  /* unknown opcode */
  .word 0x0000007f
  CHECK s9, 26
  /* all zeros */
  .word 0x00000000
  CHECK s9, 27
  /* OP-32 funct3 2 */
  .word 0x00b5263b
  CHECK s9, 28
  /* mulhw */
  .word 0x02b5163b
  CHECK s9, 29
  /* fsqrt with rs2 set */
  .word 0x5a1081d3
  CHECK s9, 30
  /* a dynamic rounding mode with frm holding a reserved value */
  csrwi frm, 5
  .word 0x0220f1d3
  CHECK s9, 31
  csrwi frm, 0
  .word 0x0220f1d3
  CHECK s9, 31
  j pass

  .align 2
handler:
  csrr t5, mcause
  li t6, 2
  bne t5, t6, fail
  csrr t5, mtval
  lwu t6, 0(s7)
  bne t5, t6, fail
  addi s7, s7, 4
  addi s9, s9, 1
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  mret

  TEST_END

  .data
  .align 2
expected:
  .word 0x28b5362f
  .word 0x08b5062f
  .word 0x1015362f
  .word 0x0035200f
  .word 0x0015228f
  .word 0x0000700f
  .word 0x7ff00073
  .word 0x34054673
  .word 0x2220b1d3
  .word 0xa220b653
  .word 0xe200a653
  .word 0x622081d3
  .word 0x2a20a1d3
  .word 0x042081d3
  .word 0x0220d1d3
  .word 0xc2409653
  .word 0x1a20e1c3
  .word 0x00054187
  .word 0x00057603
  .word 0x00b54023
  .word 0x00b52463
  .word 0x000510e7
  .word 0x40b51633
  .word 0x0205161b
  .word 0x20355613
  .word 0x0000007f
  .word 0x00000000
  .word 0x00b5263b
  .word 0x02b5163b
  .word 0x5a1081d3
  .word 0x0220f1d3
