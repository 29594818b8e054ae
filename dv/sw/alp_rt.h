#ifndef ALP_RT_H
#define ALP_RT_H

#include <stddef.h>
#include <stdint.h>

#include "alp_rt_defs.h"

#define ALP_LINE ((unsigned)ALP_LINE_BYTES)
#define ALP_TAG_BITS ((uint64_t)ALP_PTAG_MASK << ALP_PTAG_SHIFT)

// a constant of the register header inside an asm string
#define ALP_STR(x) ALP_STR_(x)
#define ALP_STR_(x) #x

struct alp_region {
  uint64_t addr;
  uint64_t bytes;
};

// a result area that the final memory comparison reads, at the given tag
#define ALP_REGION(name, tag)                                            \
  static const struct alp_region alp_region_##name                       \
      __attribute__((section(".alp_regions"), used)) = {                 \
          (uint64_t)(uintptr_t) & name + ((uint64_t)(tag) << ALP_PTAG_SHIFT), \
          sizeof(name)}

#define ALP_RT __attribute__((section(".text.alp_rt"), noinline))

static inline void *alp_tag(const volatile void *p, unsigned tag) {
  uint64_t a = (uint64_t)(uintptr_t)p;
  a = (a & ~ALP_TAG_BITS) | ((uint64_t)tag << ALP_PTAG_SHIFT);
  return (void *)(uintptr_t)a;
}

static inline uint64_t alp_offset(const volatile void *p) {
  return (uint64_t)(uintptr_t)p & ALP_OFFSET_MASK;
}

static inline unsigned alp_thread_id(void) {
  uint64_t h;
  __asm__ volatile("csrr %0, mhartid" : "=r"(h));
  return (unsigned)(h & ALP_THREAD_MASK);
}

static inline uint64_t alp_rdcycle(void) {
  uint64_t c;
  __asm__ volatile("rdcycle %0" : "=r"(c));
  return c;
}

// The cost of a back-to-back rdcycle pair, the least of eight. A single pair can straddle a
// fetch or a stall and read several cycles more, which would hide as much of a timed wait.
static inline uint64_t alp_rdcycle_cost(void) {
  uint64_t least = ~0ull;
  for (unsigned s = 0; s < 8; s++) {
    uint64_t first, second;
    __asm__ volatile(
        ".balign 32\n"
        "rdcycle %0\n"
        "rdcycle %1\n"
        : "=&r"(first), "=&r"(second));
    if (second - first < least) least = second - first;
  }
  return least;
}

static inline void alp_fence(void) { __asm__ volatile("fence rw, rw" ::: "memory"); }

// provided by every test program; returns 0 for a pass, else a failure code
int alp_main(unsigned tid);

int alp_on_qemu(void);
uint32_t alp_ctrl_read(unsigned offset);
void alp_ctrl_write(unsigned offset, uint32_t value);
uint32_t alp_thread_mask(void);
unsigned alp_num_threads(void);
unsigned alp_rank(unsigned tid);
unsigned alp_num_slices(void);
int alp_slice_enabled(unsigned slice);
uint64_t alp_mem_size(void);
uint64_t alp_image_end(void);
void alp_barrier(unsigned k);
void alp_barrier_dense(unsigned k);
void alp_flush_range(const volatile void *p, size_t bytes);
void alp_slice_flush(unsigned slice);
void alp_result(unsigned index, uint64_t value);
void alp_report(uint32_t value);

#endif
