#include "isa_test.h"

#define REMOTE(cluster, tag, offset) (0xC0000000 + ((cluster) << 26) + ((tag) << 21) + (offset))
#define CSR_MSTERR 0x7C1

  TEST_BEGIN
  la t0, handler
  csrw mtvec, t0
  li t0, 8
  csrw mie, t0
  li s9, 0
  li s4, 0

  /* own MSIP bit */
  csrr t0, mhartid
  andi t0, t0, 31
  li s2, 1
  sll s2, s2, t0
  li s1, MSIP_SET

  /* the fence waits for an unanswered remote store and takes the interrupt meanwhile */
  li s0, REMOTE(REMOTE_SILENT_CLUSTER, 1, 0x100)
  sd zero, 0(s0)
  csrsi mstatus, 8
  rdcycle s3
  sw s2, 0(s1)
waiting_fence:
  fence
  csrci mstatus, 8
  CHECK s9, 1
  la t0, waiting_fence
  CHECK_REG s4, t0
  sub t1, s5, s3
  sltiu t1, t1, 40
  CHECK t1, 1

  /* the fence ran again after the return and waited for the timeout */
  csrr t0, CSR_MSTERR
  CHECK t0, 1
  csrw CSR_MSTERR, zero
  j pass

  .align 2
handler:
  rdcycle s5
  csrr t6, mcause
  bgez t6, fail
  addi s9, s9, 1
  csrr s4, mepc
  li t6, MSIP_CLEAR
  sw s2, 0(t6)
  /* wait until the clear has taken effect, so that the interrupt is not taken twice */
1:
  csrr t6, mip
  andi t6, t6, 8
  bnez t6, 1b
  mret

  TEST_END
