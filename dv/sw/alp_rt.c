#include "alp_rt.h"

struct alp_tcb {
  uint64_t mbar;
  uint64_t phase[4];
  uint64_t spare[3];
};

extern char __image_end[];
extern const struct alp_region __alp_regions_start[];
extern const struct alp_region __alp_regions_end[];

// QEMU barrier and completion state, one line each, reached through the hashed tag
static volatile uint64_t qemu_bar_count[4][8] __attribute__((aligned(64)));
static volatile uint64_t qemu_bar_sense[4][8] __attribute__((aligned(64)));
static volatile uint64_t qemu_done[8] __attribute__((aligned(64)));
static volatile uint64_t qemu_failed[8] __attribute__((aligned(64)));

static inline struct alp_tcb *tcb(void) {
  struct alp_tcb *t;
  __asm__ volatile("mv %0, tp" : "=r"(t));
  return t;
}

// the cluster has no supervisor mode, while the reference's misa shows S
ALP_RT int alp_on_qemu(void) {
  uint64_t misa;
  __asm__ volatile("csrr %0, misa" : "=r"(misa));
  return (misa >> ('S' - 'A')) & 1;
}

ALP_RT uint32_t alp_ctrl_read(unsigned offset) {
  return *(volatile uint32_t *)(uintptr_t)ALP_CTRL_REG((uint64_t)offset);
}

ALP_RT void alp_ctrl_write(unsigned offset, uint32_t value) {
  *(volatile uint32_t *)(uintptr_t)ALP_CTRL_REG((uint64_t)offset) = value;
}

ALP_RT uint32_t alp_thread_mask(void) {
  if (alp_on_qemu()) return 0xffffffffu;
  uint32_t quads = (alp_ctrl_read(ALP_REG_CONFIG) >> ALP_CONFIG_QUADS_SHIFT) & ALP_CONFIG_FIELD_MASK;
  uint32_t defect = alp_ctrl_read(ALP_REG_QUAD_DEFECT);
  uint32_t mask = 0;
  for (unsigned q = 0; q < quads; q++)
    if (!((defect >> q) & 1)) mask |= 0xfu << (4 * q);
  return mask;
}

ALP_RT unsigned alp_num_threads(void) { return (unsigned)__builtin_popcount(alp_thread_mask()); }

// position of a thread among the participants
ALP_RT unsigned alp_rank(unsigned tid) {
  uint32_t below = alp_thread_mask() & ((1u << tid) - 1u);
  return (unsigned)__builtin_popcount(below);
}

ALP_RT unsigned alp_num_slices(void) {
  if (alp_on_qemu()) return 8;
  return (alp_ctrl_read(ALP_REG_CONFIG) >> ALP_CONFIG_SLICES_SHIFT) & ALP_CONFIG_FIELD_MASK;
}

ALP_RT int alp_slice_enabled(unsigned slice) {
  if (alp_on_qemu()) return 1;
  uint32_t subst = alp_ctrl_read(ALP_REG_SLICE_SUBST);
  return slice < alp_num_slices() && ALP_SLICE_SUBST(subst, slice) == slice;
}

ALP_RT uint64_t alp_mem_size(void) {
  if (alp_on_qemu()) return 0x200000;
  return alp_ctrl_read(ALP_REG_MEM_SIZE);
}

ALP_RT uint64_t alp_image_end(void) { return alp_offset(__image_end); }

ALP_RT static void qemu_barrier(unsigned k) {
  volatile uint64_t *count = alp_tag(&qemu_bar_count[k][0], ALP_PTAG_ALL);
  volatile uint64_t *sense = alp_tag(&qemu_bar_sense[k][0], ALP_PTAG_ALL);
  uint64_t my_sense = tcb()->phase[k] ^ 1;
  tcb()->phase[k] = my_sense;
  uint64_t n = alp_num_threads();
  uint64_t arrived = __atomic_fetch_add(count, 1, __ATOMIC_ACQ_REL) + 1;
  if (arrived == n) {
    *count = 0;
    __atomic_store_n(sense, my_sense, __ATOMIC_RELEASE);
  } else {
    while (__atomic_load_n(sense, __ATOMIC_ACQUIRE) != my_sense) {
    }
  }
}

// Arrive by clearing the current-phase bit and setting the next one in the same write,
// then read the held view until the current bit drops. The write and the polling loop
// share one aligned 32-byte block, so the loop is in the prefetch buffer by the time the
// write retires. The branch must not be the last word of the block: fetch would then move
// on to the next block while the branch waits in ID, and the prefetch of the block after
// that would evict the loop. The test takes the read before the last one, which avoids a
// stall on the value it tests.
ALP_RT static void barrier_arrive(unsigned k) {
  struct alp_tcb *t = tcb();
  uint64_t current = 1ull << (2 * k + t->phase[k]);
  uint64_t next = 1ull << (2 * k + (t->phase[k] ^ 1));
  uint64_t value = (t->mbar & ~current) | next;
  t->mbar = value;
  alp_fence();
  __asm__ volatile(
      "j 1f\n"
      ".balign 32\n"
      "1:\n"
      "csrw " ALP_STR(ALP_CSR_MBAR) ", %1\n"
      "2:\n"
      "csrr t0, " ALP_STR(ALP_CSR_MBAR) "\n"
      "csrr t1, " ALP_STR(ALP_CSR_MBAR) "\n"
      "csrr t2, " ALP_STR(ALP_CSR_MBAR) "\n"
      "csrr t3, " ALP_STR(ALP_CSR_MBAR) "\n"
      "and t2, t2, %0\n"
      "bnez t2, 2b\n"
      :
      : "r"(current), "r"(value)
      : "t0", "t1", "t2", "t3", "memory");
  t->phase[k] ^= 1;
  alp_fence();
}

ALP_RT void alp_barrier(unsigned k) {
  if (alp_on_qemu())
    qemu_barrier(k);
  else
    barrier_arrive(k);
}

// the same arrival, kept for programs that ask for the densest polling
ALP_RT void alp_barrier_dense(unsigned k) { alp_barrier(k); }

ALP_RT void alp_flush_range(const volatile void *p, size_t bytes) {
  if (alp_on_qemu()) return;
  uint64_t a = (uint64_t)(uintptr_t)p & ~(uint64_t)(ALP_LINE - 1);
  uint64_t end = (uint64_t)(uintptr_t)p + bytes;
  for (; a < end; a += ALP_LINE) __asm__ volatile("cbo.flush (%0)" ::"r"(a) : "memory");
  alp_fence();
}

ALP_RT void alp_slice_flush(unsigned slice) {
  if (alp_on_qemu()) return;
  *(volatile uint64_t *)(uintptr_t)(ALP_SLICE_REG((uint64_t)slice) + ALP_SLICE_FLUSH) = 1;
  alp_fence();
}

ALP_RT void alp_result(unsigned index, uint64_t value) {
  volatile uint64_t *r = alp_tag((volatile void *)ALP_RESULTS_ADDR, ALP_PTAG_ALL);
  r[index] = value;
  alp_flush_range(&r[index], 8);
}

ALP_RT static void uart_putc(char c) { *(volatile uint8_t *)ALP_QEMU_UART = (uint8_t)c; }

ALP_RT static void uart_hex(uint64_t v, int digits) {
  for (int i = digits - 1; i >= 0; i--) uart_putc("0123456789abcdef"[(v >> (4 * i)) & 0xf]);
}

// hart 0 prints every result region and ends the run once all harts have reported
ALP_RT static void qemu_finish(unsigned tid, uint32_t value) {
  volatile uint64_t *done = alp_tag(&qemu_done[0], ALP_PTAG_ALL);
  volatile uint64_t *failed = alp_tag(&qemu_failed[0], ALP_PTAG_ALL);
  if (value != ALP_MAILBOX_PASS) __atomic_fetch_or(failed, 1, __ATOMIC_ACQ_REL);
  __atomic_fetch_add(done, 1, __ATOMIC_ACQ_REL);
  if (tid != 0)
    for (;;) __asm__ volatile("wfi");
  while (__atomic_load_n(done, __ATOMIC_ACQUIRE) != alp_num_threads()) {
  }
  for (const struct alp_region *r = __alp_regions_start; r < __alp_regions_end; r++) {
    for (uint64_t b = 0; b < r->bytes; b += 4) {
      uart_hex(r->addr + b, 8);
      uart_putc(' ');
      uart_hex(*(volatile uint32_t *)(uintptr_t)(r->addr + b), 8);
      uart_putc('\n');
    }
  }
  uint32_t code = *failed ? 0x13333 : 0x5555;
  *(volatile uint32_t *)ALP_QEMU_FINISHER = code;
  for (;;) __asm__ volatile("wfi");
}

// Each thread leaves minstret here as it reports. The trace tests hold it against the number of
// instructions that the trace shows retired ahead of the labelled read.
uint64_t alp_minstret_seen[ALP_MAX_THREADS] __attribute__((aligned(64)));

ALP_RT void alp_report(uint32_t value) {
  unsigned tid = alp_thread_id();
  if (alp_on_qemu()) qemu_finish(tid, value);
  uint64_t retired;
  __asm__ volatile(
      ".globl alp_minstret_read\n"
      "alp_minstret_read:\n"
      "csrr %0, minstret"
      : "=r"(retired));
  volatile uint64_t *seen = alp_tag(&alp_minstret_seen[tid], ALP_PTAG_ALL);
  *seen = retired;
  alp_flush_range(seen, sizeof *seen);
  alp_ctrl_write(ALP_REG_MAILBOX(tid), value);
}

ALP_RT void alp_trap_report(uint64_t cause, uint64_t epc, uint64_t tval) {
  (void)epc;
  (void)tval;
  alp_report((uint32_t)ALP_MAILBOX_FAIL(ALP_FAIL_TRAP | (cause & 0xff)));
}

ALP_RT void alp_start(unsigned tid) {
  struct alp_tcb *t = tcb();
  t->mbar = 0x55;
  for (unsigned k = 0; k < 4; k++) t->phase[k] = 0;
  int code = alp_main(tid);
  alp_report(code == 0 ? ALP_MAILBOX_PASS : (uint32_t)ALP_MAILBOX_FAIL(code & 0xffff));
}
