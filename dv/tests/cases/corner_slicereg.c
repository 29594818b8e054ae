#include "corner_trap.h"

static volatile void *slice_reg(unsigned slice, unsigned reg) {
  return (volatile void *)(uintptr_t)(ALP_SLICE_REG((uint64_t)slice) + reg);
}

// loads whose answer must be poisoned, each followed by the use that must fault
static uint64_t poisoned_ld(volatile void *p) {
  uint64_t at;
  __asm__ volatile("la %0, 1f\nld t0, 0(%1)\n1: add t1, t0, zero\nli t0, 0\n" : "=&r"(at) : "r"(p) : "t0", "t1", "memory");
  return at;
}

static uint64_t poisoned_lw(volatile void *p) {
  uint64_t at;
  __asm__ volatile("la %0, 1f\nlw t0, 0(%1)\n1: add t1, t0, zero\nli t0, 0\n" : "=&r"(at) : "r"(p) : "t0", "t1", "memory");
  return at;
}

static uint64_t poisoned_lh(volatile void *p) {
  uint64_t at;
  __asm__ volatile("la %0, 1f\nlh t0, 0(%1)\n1: add t1, t0, zero\nli t0, 0\n" : "=&r"(at) : "r"(p) : "t0", "t1", "memory");
  return at;
}

static int faulted(unsigned tid, uint64_t count_before, uint64_t at) {
  struct corner_trap *t = &corner_traps[tid];
  return corner_trap_count(tid) == count_before + 1 && t->cause == CORNER_CAUSE_LOAD_FAULT && t->epc == at &&
         t->tval == 0;
}

static int refused_store(volatile void *p, unsigned size) {
  corner_msterr_clear();
  if (size == 2)
    *(volatile uint16_t *)p = 1;
  else
    *(volatile uint64_t *)p = 1;
  alp_fence();
  int refused = (corner_msterr() & 1) == 1;
  corner_msterr_clear();
  return refused;
}

// Slice register accesses that the slice refuses: loads answer poison, stores an error
// acknowledgment.
int alp_main(unsigned tid) {
  uint32_t mask = alp_thread_mask();
  if (tid != (unsigned)__builtin_ctz(mask)) return 0;
  unsigned slice = tid / 4;
  int errors = 0;
  corner_trap_install(tid);

  uint64_t traps = corner_trap_count(tid);
  if (!faulted(tid, traps, poisoned_ld(slice_reg(slice, 0x018)))) errors |= 1 << 0;
  traps = corner_trap_count(tid);
  if (!faulted(tid, traps, poisoned_ld(slice_reg(slice, ALP_SLICE_FLUSH)))) errors |= 1 << 1;
  traps = corner_trap_count(tid);
  if (!faulted(tid, traps, poisoned_lh(slice_reg(slice, ALP_SLICE_PARTITION)))) errors |= 1 << 2;
  traps = corner_trap_count(tid);
  if (!faulted(tid, traps, poisoned_lw(slice_reg(slice, 0x020)))) errors |= 1 << 3;
  if (!refused_store(slice_reg(slice, ALP_SLICE_PARTITION), 2)) errors |= 1 << 4;
  if (!refused_store(slice_reg(slice, 0x018), 8)) errors |= 1 << 5;
  // the refused STATUS write comes last, because the testbench's own-store check would
  // expect a later read of STATUS to return it
  if (!refused_store(slice_reg(slice, ALP_SLICE_STATUS), 8)) errors |= 1 << 6;
  return errors;
}
