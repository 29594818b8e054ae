#include "corner_trap.h"

// mailboxes shared with the harness, which places the tag errors
#define TAGPAR_STEP 20
#define TAGPAR_GO 21
#define TAGPAR_OFFSET 22

#define CLEAN_OLD 0x0c1ea40000000001ull
#define CLEAN_WINDOW 0x7a6e0001u
#define DIRTY_OLD 0x0d1e740000000002ull
#define DIRTY_NEW 0x0d1e74000000d1d1ull
#define LOST_OLD 0x105e000000000003ull
#define LOST_NEW 0x105e00000000e2e2ull

static uint64_t clean_line[8] __attribute__((aligned(64))) = {CLEAN_OLD, 1, 2, 3, 4, 5, 6, 7};
static uint64_t dirty_line[8] __attribute__((aligned(64))) = {8, DIRTY_OLD, 10, 11, 12, 13, 14, 15};
static uint64_t lost_line[8] __attribute__((aligned(64))) = {16, 17, LOST_OLD, 19, 20, 21, 22, 23};

static void cbo_inval(volatile void *p) { __asm__ volatile("cbo.inval (%0)" ::"r"(p) : "memory"); }

// a load whose answer must be poisoned, and the use that must fault; returns the use's address
static uint64_t poisoned_use(volatile void *p) {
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

// every store is acknowledged before the harness looks at the tags
static void ask(unsigned step, const volatile void *line) {
  alp_fence();
  alp_ctrl_write(ALP_REG_MAILBOX(TAGPAR_OFFSET), (uint32_t)alp_offset(line));
  alp_ctrl_write(ALP_REG_MAILBOX(TAGPAR_STEP), step);
  while (alp_ctrl_read(ALP_REG_MAILBOX(TAGPAR_GO)) != step) {
  }
}

// Thread 0 alone keeps three lines in slice 5, where nothing else is placed. The harness
// breaks one tag copy of a clean line, one copy of a dirty line and both copies of a dirty
// line, and each following access must end as the slice chapter's tag rules say.
int alp_main(unsigned tid) {
  if (tid != 0) return 0;
  int errors = 0;
  corner_trap_install(tid);
  volatile uint64_t *clean = alp_tag(clean_line, ALP_PTAG_SLICE(5));
  volatile uint64_t *dirty = alp_tag(dirty_line, ALP_PTAG_SLICE(5));
  volatile uint64_t *lost = alp_tag(lost_line, ALP_PTAG_SLICE(5));
  uint32_t tag_errors = alp_ctrl_read(ALP_REG_ERR_TAG);
  uint32_t uncorrected = alp_ctrl_read(ALP_REG_ERR_UNCORRECTED);

  // clean line: the harness also changes the bank word, which only a refetch can return
  if (clean[0] != CLEAN_OLD) errors |= 1 << 0;
  ask(1, clean);
  if (clean[0] != ((CLEAN_OLD & ~0xffffffffull) | CLEAN_WINDOW)) errors |= 1 << 1;
  if (clean[1] != 1) errors |= 1 << 2;

  // dirty line, one copy bad: written back from the good copy before it is read again
  dirty[1] = DIRTY_NEW;
  ask(2, dirty);
  if (dirty[1] != DIRTY_NEW) errors |= 1 << 3;
  if (dirty[0] != 8) errors |= 1 << 4;
  cbo_inval(dirty);
  alp_fence();
  if (dirty[1] != DIRTY_NEW) errors |= 1 << 5;

  // dirty line, both copies bad: the data is lost and the access that finds it is poisoned
  lost[2] = LOST_NEW;
  ask(3, lost);
  uint64_t at = poisoned_use(&lost[2]);
  struct corner_trap *t = &corner_traps[tid];
  if (corner_trap_count(tid) != 1 || t->cause != CORNER_CAUSE_LOAD_FAULT || t->epc != at || t->tval != 0)
    errors |= 1 << 6;
  if (lost[2] != LOST_OLD) errors |= 1 << 7;
  if (lost[3] != 19) errors |= 1 << 8;

  if (alp_ctrl_read(ALP_REG_ERR_UNCORRECTED) != uncorrected + 1) errors |= 1 << 9;
  if (alp_ctrl_read(ALP_REG_ERR_TAG) < tag_errors + 3) errors |= 1 << 10;
  return errors;
}
