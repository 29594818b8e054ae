#include "corner_trap.h"

#define CAUSE_LOAD_MISALIGNED 4
#define CAUSE_STORE_MISALIGNED 6

// one access at a given address, returning the PC of the access for the trap check
#define ACCESS(insn)                                                                         \
  static uint64_t try_##insn(volatile void *p) {                                             \
    uint64_t at;                                                                             \
    __asm__ volatile("la %0, 1f\n1: " #insn " t0, 0(%1)\n" : "=&r"(at) : "r"(p) : "t0", "memory"); \
    return at;                                                                               \
  }

ACCESS(lb)
ACCESS(lbu)
ACCESS(lh)
ACCESS(lhu)
ACCESS(ld)
ACCESS(sb)
ACCESS(sh)
ACCESS(sd)
ACCESS(lw)
ACCESS(sw)

static uint64_t try_amo(volatile void *p) {
  uint64_t at;
  __asm__ volatile("la %0, 1f\nli t0, 1\n1: amoadd.w t1, t0, (%1)\n" : "=&r"(at) : "r"(p) : "t0", "t1", "memory");
  return at;
}

static uint64_t try_lr(volatile void *p) {
  uint64_t at;
  __asm__ volatile("la %0, 1f\n1: lr.w t0, (%1)\n" : "=&r"(at) : "r"(p) : "t0", "memory");
  return at;
}

static uint64_t try_sc(volatile void *p) {
  uint64_t at;
  __asm__ volatile("la %0, 1f\nli t0, 1\n1: sc.w t1, t0, (%1)\n" : "=&r"(at) : "r"(p) : "t0", "t1", "memory");
  return at;
}

static int trapped(unsigned tid, uint64_t before, uint64_t at, uint64_t cause) {
  struct corner_trap *t = &corner_traps[tid];
  return corner_trap_count(tid) == before + 1 && t->cause == cause && t->epc == at;
}

static volatile void *ctrl(unsigned offset) { return (volatile void *)(uintptr_t)(ALP_CTRL_BASE + offset); }

// Thread accesses to the control block other than 32-bit loads and stores must trap before
// they reach it, so neither the register nor ERR_ACCESS may change.
int alp_main(unsigned tid) {
  uint32_t mask = alp_thread_mask();
  if (tid != (unsigned)__builtin_ctz(mask)) return 0;
  int errors = 0;
  corner_trap_install(tid);
  volatile void *cmd = ctrl(ALP_REG_BLK_CMD_LO);
  uint32_t errs = alp_ctrl_read(ALP_REG_ERR_ACCESS);

  // lw sign-extends and lwu zero-extends
  alp_ctrl_write(ALP_REG_BLK_CMD_LO, 0x80000401u);
  alp_fence();
  int64_t word = *(volatile int32_t *)cmd;
  uint64_t uword = *(volatile uint32_t *)cmd;
  if (word != (int64_t)(int32_t)0x80000401u || uword != 0x80000401ull) errors |= 1 << 0;

  struct {
    uint64_t (*fn)(volatile void *);
    uint64_t cause;
  } refused[] = {{try_lb, CORNER_CAUSE_LOAD_FAULT},   {try_lbu, CORNER_CAUSE_LOAD_FAULT},
                 {try_lh, CORNER_CAUSE_LOAD_FAULT},   {try_lhu, CORNER_CAUSE_LOAD_FAULT},
                 {try_ld, CORNER_CAUSE_LOAD_FAULT},   {try_lr, CORNER_CAUSE_LOAD_FAULT},
                 {try_sb, CORNER_CAUSE_STORE_FAULT},  {try_sh, CORNER_CAUSE_STORE_FAULT},
                 {try_sd, CORNER_CAUSE_STORE_FAULT},  {try_amo, CORNER_CAUSE_STORE_FAULT},
                 {try_sc, CORNER_CAUSE_STORE_FAULT}};
  for (unsigned i = 0; i < sizeof refused / sizeof refused[0]; i++) {
    uint64_t before = corner_trap_count(tid);
    if (!trapped(tid, before, refused[i].fn(cmd), refused[i].cause)) errors |= 1 << (1 + i);
  }

  // misaligned 32-bit accesses take the misaligned exception instead
  uint64_t before = corner_trap_count(tid);
  if (!trapped(tid, before, try_lw(ctrl(ALP_REG_BLK_CMD_LO + 2)), CAUSE_LOAD_MISALIGNED)) errors |= 1 << 12;
  before = corner_trap_count(tid);
  if (!trapped(tid, before, try_sw(ctrl(ALP_REG_BLK_CMD_LO + 1)), CAUSE_STORE_MISALIGNED)) errors |= 1 << 13;

  // a cbo is acknowledged and does nothing
  before = corner_trap_count(tid);
  __asm__ volatile("cbo.clean (%0)\ncbo.flush (%0)\ncbo.inval (%0)\n" ::"r"(cmd) : "memory");
  alp_fence();
  if (corner_trap_count(tid) != before) errors |= 1 << 14;

  if (alp_ctrl_read(ALP_REG_BLK_CMD_LO) != 0x80000401u || alp_ctrl_read(ALP_REG_ERR_ACCESS) != errs) errors |= 1 << 15;
  alp_ctrl_write(ALP_REG_BLK_CMD_LO, 0);
  return errors;
}
