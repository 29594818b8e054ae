#include "alp_mesh.h"

#define CHAIN_OFF 0x7400
#define LATENCY_MAILBOX 16

#define CHASE4 "ld %0, 0(%0)\n\tld %0, 0(%0)\n\tld %0, 0(%0)\n\tld %0, 0(%0)\n\t"
#define CHASE32 CHASE4 CHASE4 CHASE4 CHASE4 CHASE4 CHASE4 CHASE4 CHASE4
#define CHAIN 32

// 32 dependent loads through a ring of lines in cluster k, and one use of the last
static uint64_t chase(unsigned k) {
  for (unsigned i = 0; i < CHAIN; i++)
    *mesh_remote(k, CHAIN_OFF + 64 * i) = (uint64_t)(uintptr_t)mesh_remote(k, CHAIN_OFF + 64 * ((i + 1) % CHAIN));
  alp_fence();
  uint64_t p = (uint64_t)(uintptr_t)mesh_remote(k, CHAIN_OFF), start, end;
  __asm__ volatile("rdcycle %1\n\t" CHASE32 "add %0, %0, zero\n\trdcycle %2"
                   : "+r"(p), "=&r"(start), "=&r"(end)::"memory");
  return end - start;
}

// thread 0 of (0,0) alone: one hop east, and two hops to (1,1)
int alp_main(unsigned tid) {
  if (mesh_cluster() != 0 || tid != 0) return 0;
  uint64_t one = chase(1), two = chase(3), a, b;
  __asm__ volatile("rdcycle %0\n\trdcycle %1" : "=r"(a), "=r"(b));
  alp_ctrl_write(ALP_REG_MAILBOX(LATENCY_MAILBOX), (uint32_t)one);
  alp_ctrl_write(ALP_REG_MAILBOX(LATENCY_MAILBOX + 1), (uint32_t)two);
  alp_ctrl_write(ALP_REG_MAILBOX(LATENCY_MAILBOX + 2), (uint32_t)(b - a));
  alp_ctrl_write(ALP_REG_MAILBOX(LATENCY_MAILBOX + 3), CHAIN);
  return 0;
}
