#include "alp_rt.h"

#define PMP_RW 0x03u
#define PMP_RX 0x05u
#define PMP_NAPOT 0x18u
#define MSTATUS_MPP (3ull << 11)
#define SENTINEL 0x5a
#define STORE_VALUE 0x1234
#define NO_TRAP 0xff
#define CAUSE_STORE_MISALIGNED 6
#define CAUSE_STORE_FAULT 7
#define CAUSE_USER_ECALL 8
#define CASES 5

struct trap_log {
  uint64_t saved[2];
  uint64_t count;
  uint64_t spare;
  struct {
    uint64_t cause, epc, tval, spare;
  } trap[8];
};

static struct trap_log traps __attribute__((aligned(64)));
static uint64_t denied[8] __attribute__((aligned(64)));
static uint64_t log_area[8] __attribute__((aligned(64)));

// Records every trap and resumes after the trapping instruction. An ECALL from user mode
// resumes in machine mode, which ends the user-mode part.
__asm__(
    "  .section .text.sc_pmp_trap, \"ax\"\n"
    "  .balign 4\n"
    "sc_pmp_trap:\n"
    "  csrrw t6, mscratch, t6\n"
    "  sd t5, 0(t6)\n"
    "  sd t4, 8(t6)\n"
    "  ld t4, 16(t6)\n"
    "  addi t5, t4, 1\n"
    "  sd t5, 16(t6)\n"
    "  andi t4, t4, 7\n"
    "  slli t4, t4, 5\n"
    "  add t4, t4, t6\n"
    "  csrr t5, mcause\n"
    "  sd t5, 32(t4)\n"
    "  csrr t5, mtval\n"
    "  sd t5, 48(t4)\n"
    "  csrr t5, mepc\n"
    "  sd t5, 40(t4)\n"
    "  addi t5, t5, 4\n"
    "  csrw mepc, t5\n"
    "  csrr t5, mcause\n"
    "  addi t5, t5, -8\n"
    "  bnez t5, 1f\n"
    "  li t5, 0x1800\n"
    "  csrs mstatus, t5\n"
    "1:\n"
    "  ld t4, 8(t6)\n"
    "  ld t5, 0(t6)\n"
    "  csrrw t6, mscratch, t6\n"
    "  mret\n"
    "  .text\n");

// User-mode code, alone in a 256-byte PMP region. s2 holds the denied line, s3 an allowed
// word of the log area, s4 the log area, a1 the store value and t2 the return address.
__asm__(
    "  .section .text.sc_pmp_user, \"ax\"\n"
    "  .balign 256\n"
    "  .option push\n"
    "  .option norelax\n"
    "sc_pmp_user:\n"
    "  li a2, " ALP_STR(SENTINEL) "\n"
    "sc_pmp_allowed:\n"
    "  sc.d a2, a1, (s3)\n"
    "  sd a2, 0(s4)\n"
    "  li a2, " ALP_STR(SENTINEL) "\n"
    "sc_pmp_double:\n"
    "  sc.d a2, a1, (s2)\n"
    "  sd a2, 8(s4)\n"
    "  li a2, " ALP_STR(SENTINEL) "\n"
    "sc_pmp_word:\n"
    "  sc.w a2, a1, (s2)\n"
    "  sd a2, 16(s4)\n"
    "  lr.d t0, (s3)\n"
    "  li a2, " ALP_STR(SENTINEL) "\n"
    "sc_pmp_reserved:\n"
    "  sc.d a2, a1, (s2)\n"
    "  sd a2, 24(s4)\n"
    "  addi t1, s2, 4\n"
    "  li a2, " ALP_STR(SENTINEL) "\n"
    "sc_pmp_misaligned:\n"
    "  sc.d a2, a1, (t1)\n"
    "  sd a2, 32(s4)\n"
    "sc_pmp_ecall:\n"
    "  ecall\n"
    "  jr t2\n"
    "  .option pop\n"
    "  .text\n");

extern char sc_pmp_trap[], sc_pmp_user[], sc_pmp_allowed[], sc_pmp_double[], sc_pmp_word[], sc_pmp_reserved[],
    sc_pmp_misaligned[], sc_pmp_ecall[], alp_trap[];

static uint64_t napot(uint64_t base, uint64_t bytes) { return (base >> 2) | ((bytes >> 3) - 1); }

static uint64_t cause_at(const char *pc, uint64_t *tval) {
  const volatile struct trap_log *t = &traps;
  for (unsigned i = 0; i < t->count && i < 8; i++)
    if (t->trap[i].epc == (uint64_t)(uintptr_t)pc) {
      *tval = t->trap[i].tval;
      return t->trap[i].cause;
    }
  *tval = 0;
  return NO_TRAP;
}

// SCs in user mode under PMP entries that allow only the code and the log area. A store
// conditional is checked as a write whether or not it holds a reservation, so one to the
// denied line traps (cause 7), and a misaligned one traps as misaligned first (cause 6).
int alp_main(unsigned tid) {
  if (tid != 0) return 0;
  const char *pcs[CASES] = {sc_pmp_allowed, sc_pmp_double, sc_pmp_word, sc_pmp_reserved, sc_pmp_misaligned};
  uint64_t line = (uint64_t)(uintptr_t)denied;
  uint64_t causes[CASES] = {NO_TRAP, CAUSE_STORE_FAULT, CAUSE_STORE_FAULT, CAUSE_STORE_FAULT, CAUSE_STORE_MISALIGNED};
  uint64_t tvals[CASES] = {0, line, line, line, line + 4};
  uint64_t results[CASES] = {1, SENTINEL, SENTINEL, SENTINEL, SENTINEL};
  int errors = 0;

  denied[0] = 0xd0d0d0d0d0d0d0d0ull;
  traps.count = 0;
  alp_fence();
  __asm__ volatile("csrw mscratch, %0" ::"r"(&traps) : "memory");
  __asm__ volatile("csrw mtvec, %0" ::"r"(sc_pmp_trap) : "memory");
  uint64_t cfg = (PMP_NAPOT | PMP_RX) | (uint64_t)(PMP_NAPOT | PMP_RW) << 8;
  __asm__ volatile("csrw pmpaddr0, %0" ::"r"(napot((uint64_t)(uintptr_t)sc_pmp_user, 256)));
  __asm__ volatile("csrw pmpaddr1, %0" ::"r"(napot((uint64_t)(uintptr_t)log_area, 64)));
  __asm__ volatile("csrw pmpcfg0, %0" ::"r"(cfg) : "memory");

  __asm__ volatile(
      "mv s2, %[denied]\n"
      "mv s3, %[allowed]\n"
      "mv s4, %[log]\n"
      "li a1, " ALP_STR(STORE_VALUE) "\n"
      "la t2, 1f\n"
      "csrw mepc, %[user]\n"
      "csrc mstatus, %[mpp]\n"
      "mret\n"
      "1:\n"
      :
      : [denied] "r"(denied), [allowed] "r"(&log_area[7]), [log] "r"(log_area), [user] "r"(sc_pmp_user),
        [mpp] "r"(MSTATUS_MPP)
      : "t0", "t1", "t2", "a1", "a2", "s2", "s3", "s4", "memory");

  __asm__ volatile("csrw pmpcfg0, zero" ::: "memory");
  __asm__ volatile("csrw mtvec, %0" ::"r"(alp_trap) : "memory");

  for (unsigned i = 0; i < CASES; i++) {
    uint64_t tval;
    uint64_t cause = cause_at(pcs[i], &tval);
    volatile uint64_t *logged = &log_area[i];
    alp_result(i, *logged);
    alp_result(CASES + i, cause);
    if (*logged != results[i] || cause != causes[i] || (cause != NO_TRAP && tval != tvals[i])) errors |= 1 << i;
  }
  uint64_t tval, count = *(volatile uint64_t *)&traps.count;
  if (count != 5 || cause_at(sc_pmp_ecall, &tval) != CAUSE_USER_ECALL) errors |= 1 << CASES;
  if (*(volatile uint64_t *)&denied[0] != 0xd0d0d0d0d0d0d0d0ull) errors |= 1 << (CASES + 1);
  alp_result(2 * CASES, count);
  return errors;
}
