#include "corner_trap.h"

// the host's go step, in the mailbox of a thread that never starts
#define IRQ_GO ALP_REG_MAILBOX(16)

// the testbench places a double-bit error in the first word
uint64_t irq_poisoned[8] __attribute__((aligned(64))) = {1, 2, 3, 4, 5, 6, 7, 8};

// A load whose answer is poisoned and never used, so it raises no fault. The destination is
// overwritten at once, which clears its poison.
static void load_dropped(volatile void *p) {
  __asm__ volatile(
      "ld t0, 0(%0)\n"
      "li t0, 0\n"
      :
      : "r"(p)
      : "t0", "memory");
}

static void wait_go(uint32_t step) {
  while (alp_ctrl_read(IRQ_GO) != step) {
  }
}

// An uncorrectable word under a load of the thread, then a load from another cluster, which
// links that never come up in this testbench make undeliverable. The host checks o_irq and
// IRQ_STATUS after each and clears the bit before it lets the thread go on.
int alp_main(unsigned tid) {
  uint32_t mask = alp_thread_mask();
  if (tid != (unsigned)__builtin_ctz(mask)) return 0;
  unsigned own = (alp_ctrl_read(ALP_REG_CONFIG) >> ALP_CONFIG_CLUSTER_SHIFT) & ALP_CONFIG_FIELD_MASK;
  corner_trap_install(tid);

  load_dropped(alp_tag(&irq_poisoned[0], ALP_PTAG_ALL));
  wait_go(1);

  uint64_t far = (uint64_t)ALP_REMOTE_BASE + ((uint64_t)(own ^ 1) << ALP_CLUSTER_SHIFT) +
                 ((uint64_t)ALP_PTAG_ALL << ALP_PTAG_SHIFT) + alp_offset(&irq_poisoned[4]);
  load_dropped((volatile void *)(uintptr_t)far);
  wait_go(2);
  return corner_trap_count(tid) != 0;
}
