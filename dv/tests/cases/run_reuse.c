#include "corner_trap.h"
#include "run_layout.h"

static volatile uint64_t *remote(uint64_t offset) {
  return (volatile uint64_t *)(uintptr_t)ALP_REMOTE_ADDR((uint64_t)RUN_NEIGHBOR, (uint64_t)ALP_PTAG_ALL, offset);
}

// a load whose answer must be poisoned, and the use that must fault; returns the use's address
static uint64_t poisoned_use(volatile uint64_t *p) {
  uint64_t at;
  __asm__ volatile(
      "la %0, 1f\n"
      "ld t0, 0(%1)\n"
      "1: add t1, t0, zero\n"
      "li t0, 0\n"
      : "=&r"(at)
      : "r"(p)
      : "t0", "t1", "memory");
  return at;
}

static void report(unsigned box, uint64_t value) { alp_ctrl_write(ALP_REG_MAILBOX(box), (uint32_t)value); }

// no run: both requests are answered with errors by the own mesh interface
static int no_run(unsigned tid, volatile uint64_t *word) {
  corner_trap_install(tid);
  corner_msterr_clear();
  uint64_t at = poisoned_use(word);
  struct corner_trap *t = &corner_traps[tid];
  report(RUN_TRAPS_MAILBOX, corner_trap_count(tid));
  report(RUN_CAUSE_MAILBOX, t->cause);
  report(RUN_TVAL_MAILBOX, t->tval);
  report(RUN_EPC_MAILBOX, t->epc == at);
  word[RUN_STORE_GAP / 8] = 0x5707E;
  alp_fence();
  report(RUN_MSTERR_MAILBOX, corner_msterr());
  return 0;
}

// The host sets the mode and the word of each run. Every mode that reaches the neighbor
// takes the same path up to its load and store, so that they get the same load slot,
// generation and store epoch in every run.
int alp_main(unsigned tid) {
  uint32_t mode = alp_ctrl_read(ALP_REG_MAILBOX(RUN_MODE_MAILBOX));
  uint32_t offset = alp_ctrl_read(ALP_REG_MAILBOX(RUN_OFFSET_MAILBOX));
  volatile uint64_t *word = remote(offset);
  if (mode == RUN_MODE_NONE) return no_run(tid, word);
  uint64_t value = *word;
  word[RUN_STORE_GAP / 8] = offset;
  if (mode == RUN_MODE_HOLD)
    for (;;) {
    }
  alp_fence();
  uint64_t after = corner_msterr();
  *remote(RUN_VALUE_OFF) = value;
  *remote(RUN_AFTER_OFF) = after;
  return 0;
}
