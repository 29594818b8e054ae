#include "corner_trap.h"

#define PAGE 4096u
#define PAGES 3u
#define DIRTY_SETS 2u
#define MISS_FIRST 32u
#define MISS_LINES 64u
#define RAISED_K 7u

static uint64_t miss_at[4][MISS_LINES];

static uint64_t mix(uint64_t x) {
  x ^= x >> 31;
  x *= 0x7fb5d329728ea185ull;
  x ^= x >> 27;
  x *= 0x81dadef4bc2dd44dull;
  x ^= x >> 33;
  return x;
}

static uint64_t area_base(void) { return (alp_image_end() + PAGE - 1) & ~(uint64_t)(PAGE - 1); }

static volatile uint64_t *local_word(uint64_t offset, unsigned tag) {
  return (volatile uint64_t *)(uintptr_t)(ALP_LOCAL_BASE + ((uint64_t)tag << ALP_PTAG_SHIFT) + offset);
}

static volatile uint64_t *slice_reg(unsigned slice, unsigned reg) {
  return (volatile uint64_t *)(uintptr_t)(ALP_SLICE_REG((uint64_t)slice) + reg);
}

static volatile uint64_t *scratch(unsigned slice, unsigned way, unsigned byte) {
  return (volatile uint64_t *)(uintptr_t)ALP_SCRATCH_ADDR((uint64_t)slice, (uint64_t)way, byte);
}

static volatile uint64_t *own_scratch(unsigned way, unsigned byte) {
  return (volatile uint64_t *)(uintptr_t)ALP_OWN_SCRATCH_ADDR((uint64_t)way, byte);
}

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

static int expect_fault(unsigned tid, uint64_t count_before, uint64_t at) {
  struct corner_trap *t = &corner_traps[tid];
  if (corner_trap_count(tid) != count_before + 1) return 1;
  if (t->cause != CORNER_CAUSE_LOAD_FAULT || t->epc != at || t->tval != 0) return 1;
  return 0;
}

static uint64_t dirty_value(unsigned page, unsigned set, unsigned word) {
  return mix(0xd1870000ull + page * 64 + set * 8 + word);
}

static int check_dirty(uint64_t base, unsigned tag) {
  int errors = 0;
  for (unsigned page = 0; page < PAGES; page++)
    for (unsigned set = 0; set < DIRTY_SETS; set++)
      for (unsigned w = 0; w < 8; w++)
        if (*local_word(base + page * PAGE + set * 64 + w * 8, tag) != dirty_value(page, set, w)) errors++;
  return errors;
}

// The first thread of quad 0 fills two sets of slice 0 with dirty lines, and raises k to 7
// while the threads of quad 1 have misses open at slice 0. The dirty lines must survive
// in the bank, the taken ways must read zero, and the scratchpad must follow k.
int alp_main(unsigned tid) {
  uint32_t mask = alp_thread_mask();
  unsigned writer = (unsigned)__builtin_ctz(mask);
  uint64_t base = area_base();
  unsigned other = alp_num_slices() > 1 ? 1 : 0;
  int errors = 0;
  if (writer != 0 || !((mask >> 4) & 1)) return 0x51;
  if (base + PAGES * PAGE > alp_mem_size()) return 0x52;
  corner_trap_install(tid);
  if (tid >= 4 && tid < 8)
    for (unsigned i = 0; i < MISS_LINES; i++) {
      unsigned n = (tid - 4) * MISS_LINES + i;
      miss_at[tid - 4][i] = base + (n % PAGES) * PAGE + (MISS_FIRST + (n / PAGES) % 32) * 64;
    }

  if (tid == writer) {
    for (unsigned page = 0; page < PAGES; page++)
      for (unsigned set = 0; set < DIRTY_SETS; set++)
        for (unsigned w = 0; w < 8; w++)
          *local_word(base + page * PAGE + set * 64 + w * 8, ALP_PTAG_SLICE(0)) = dirty_value(page, set, w);
    alp_fence();
  }
  alp_barrier(0);

  // Misses of quad 1 at slice 0, four open per thread, with their addresses ready before the
  // release. Each answer is used before the next miss is sent, so that the four threads never
  // wait for their answers together. Groups of four taken in step left every thread without an
  // open miss at the same moment, and on some seeds the raise arrived then.
  if (tid >= 4 && tid < 8) {
    const uint64_t *at = miss_at[tid - 4];
    uint64_t sum = 0;
    uint64_t v0 = *local_word(at[0], ALP_PTAG_SLICE(0));
    uint64_t v1 = *local_word(at[1], ALP_PTAG_SLICE(0));
    uint64_t v2 = *local_word(at[2], ALP_PTAG_SLICE(0));
    uint64_t v3 = *local_word(at[3], ALP_PTAG_SLICE(0));
    for (unsigned i = 4; i < MISS_LINES; i += 4) {
      __asm__ volatile("add %0, %0, %1" : "+r"(sum) : "r"(v0) : "memory");
      v0 = *local_word(at[i], ALP_PTAG_SLICE(0));
      __asm__ volatile("add %0, %0, %1" : "+r"(sum) : "r"(v1) : "memory");
      v1 = *local_word(at[i + 1], ALP_PTAG_SLICE(0));
      __asm__ volatile("add %0, %0, %1" : "+r"(sum) : "r"(v2) : "memory");
      v2 = *local_word(at[i + 2], ALP_PTAG_SLICE(0));
      __asm__ volatile("add %0, %0, %1" : "+r"(sum) : "r"(v3) : "memory");
      v3 = *local_word(at[i + 3], ALP_PTAG_SLICE(0));
    }
    sum += v0 + v1 + v2 + v3;
    if (sum != 0) errors |= 1 << 0;
  }

  if (tid == writer) {
    uint64_t until = alp_rdcycle() + 60;
    while (alp_rdcycle() < until) {
    }
    *slice_reg(0, ALP_SLICE_PARTITION) = RAISED_K;
    alp_fence();
    uint64_t status = *slice_reg(0, ALP_SLICE_STATUS);
    if ((status & ALP_STATUS_BUSY) != 0 || ((status >> ALP_STATUS_K_SHIFT) & ALP_STATUS_K_MASK) != RAISED_K) errors |= 1 << 1;
    if ((*slice_reg(0, ALP_SLICE_PARTITION) & ALP_PARTITION_K_MASK) != RAISED_K) errors |= 1 << 2;

    // dirty lines, from the remaining way or refetched from the bank; then, once flushed,
    // through another slice
    if (check_dirty(base, ALP_PTAG_SLICE(0))) errors |= 1 << 3;
    for (unsigned page = 0; page < PAGES; page++)
      alp_flush_range(local_word(base + page * PAGE, ALP_PTAG_SLICE(0)), DIRTY_SETS * 64);
    if (other != 0 && check_dirty(base, ALP_PTAG_SLICE(other))) errors |= 1 << 4;

    // taken ways read zero, then hold data through both windows
    for (unsigned way = 8 - RAISED_K; way < 8; way++) {
      if (*scratch(0, way, 0) != 0 || *own_scratch(way, 4096 - 8) != 0) errors |= 1 << 5;
      *scratch(0, way, 8 * way) = mix(way);
      if (*own_scratch(way, 8 * way) != mix(way)) errors |= 1 << 6;
    }
    uint64_t old = __atomic_fetch_add(scratch(0, 7, 64), 5, __ATOMIC_RELAXED);
    if (old != 0 || *own_scratch(7, 64) != 5) errors |= 1 << 7;

    // way 0 is still cache: a load answers poison and a store an error
    uint64_t traps = corner_trap_count(tid);
    if (expect_fault(tid, traps, poisoned_use(scratch(0, 0, 0)))) errors |= 1 << 8;
    corner_msterr_clear();
    *scratch(0, 0, 8) = 1;
    alp_fence();
    if ((corner_msterr() & 1) != 1) errors |= 1 << 9;
    corner_msterr_clear();

    // lowering k gives the ways back to the cache, and the old scratchpad ways are stale
    *slice_reg(0, ALP_SLICE_PARTITION) = 0;
    alp_fence();
    uint64_t status_low = *slice_reg(0, ALP_SLICE_STATUS);
    if ((status_low & ALP_STATUS_BUSY) != 0 || ((status_low >> ALP_STATUS_K_SHIFT) & ALP_STATUS_K_MASK) != 0) errors |= 1 << 10;
    traps = corner_trap_count(tid);
    if (expect_fault(tid, traps, poisoned_use(scratch(0, 7, 0)))) errors |= 1 << 11;
    if (check_dirty(base, ALP_PTAG_SLICE(0))) errors |= 1 << 12;
    if (corner_trap_count(tid) != 2) errors |= 1 << 13;

  } else if (corner_trap_count(tid) != 0) {
    errors |= 1 << 0;
  }
  alp_barrier(0);
  return errors;
}
