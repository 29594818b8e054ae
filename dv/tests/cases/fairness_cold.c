#include "alp_rt.h"

#define PROBE 3
#define SAMPLES 100
#define TARGET 64
#define SETTLE 300
#define SPACINGS 4
#define LINE_WORDS 8
#define HOT_SET 8
#define PROBE_SET 36
#define WORD_FILL 0xA5A5A5A5u
#define SWAP_LOW 0x5EEDu

enum { P_LOAD, P_STORE, P_LRSC, P_AMO_LINE, P_AMO_WORD, P_AMO_OWN, PHASES };
enum { R_WORST = 0, R_RUN = PHASES, R_OVERHEAD = PHASES + PHASES * SPACINGS, R_ERRORS };

struct record {
  uint64_t count;
  uint64_t errors;
  uint64_t sum[4];
  uint64_t last;
};

struct control {
  uint64_t flag[LINE_WORDS];
  struct record record[ALP_THREADS];
};

// line n in set n: the hot line of each phase and the probe's lines
static uint64_t page[(PROBE_SET + 2) * LINE_WORDS] __attribute__((aligned(4096)));

// flag and records of the phases in the far slice and of the phase in the probe's own slice
static struct control controls[2] __attribute__((aligned(64)));

static unsigned hot_slice(unsigned p) { return p == P_AMO_OWN ? PROBE / 4 : alp_num_slices() - 1; }

static volatile uint64_t *hot_line(unsigned p) {
  return alp_tag(&page[(HOT_SET + p) * LINE_WORDS], ALP_PTAG_SLICE(hot_slice(p)));
}

static volatile uint64_t *probe_line(unsigned p) {
  unsigned own = p == P_AMO_OWN;
  return alp_tag(&page[(PROBE_SET + own) * LINE_WORDS], ALP_PTAG_SLICE(hot_slice(p)));
}

// The flag must sit in another slice than the hot line, and the reduced build has two.
static volatile struct control *control(unsigned p) {
  unsigned own = p == P_AMO_OWN;
  return alp_tag(&controls[own], ALP_PTAG_SLICE(hot_slice(p) == 1 ? 0 : 1));
}

static uint64_t run_value(unsigned run) { return 2 * run + 1; }
static uint64_t stop_value(unsigned run) { return 2 * run + 2; }

static uint64_t fill(unsigned p, unsigned i) { return (uint64_t)(p + 1) << 48 | 0xF111000u | i; }

static uint64_t initial(unsigned p, unsigned i) {
  if (p == P_LOAD) return fill(p, i);
  if (p == P_LRSC) return i ? fill(p, i) : 0;
  if (p == P_AMO_WORD) return i ? fill(p, i) : WORD_FILL;
  return 0;
}

static uint64_t add_operand(unsigned tid) { return tid + 1; }
static uint64_t swap_operand(unsigned tid) { return (uint64_t)(tid + 1) << 32 | SWAP_LOW; }

static int streams(uint32_t mask, unsigned t) { return t != PROBE && t < ALP_THREADS && ((mask >> t) & 1); }

// Each round of a stream begins with the flag's load and then idles for a number of turns
// of a short loop, which sets the spacing of the thread's requests.
#define IDLE                 \
  "mv t6, %[idle]\n"         \
  "2:\n"                     \
  "beqz t6, 3f\n"            \
  "addi t6, t6, -1\n"        \
  "j 2b\n"                   \
  "3:\n"

// 20 loads a round, four in flight, words 0 to 3 three times and 4 to 7 twice
static void load_phase(volatile uint64_t *line, volatile uint64_t *flag, uint64_t run, uint64_t idle,
                       struct record *r) {
  uint64_t sum = 0, rounds = 0;
  __asm__ volatile(
      "1:\n"
      "ld t5, 0(%[flag])\n"
      IDLE
      "ld t0, 0(%[line])\n"
      "ld t1, 8(%[line])\n"
      "ld t2, 16(%[line])\n"
      "ld t3, 24(%[line])\n"
      ".rept 2\n"
      "add %[sum], %[sum], t0\n"
      "ld t0, 32(%[line])\n"
      "add %[sum], %[sum], t1\n"
      "ld t1, 40(%[line])\n"
      "add %[sum], %[sum], t2\n"
      "ld t2, 48(%[line])\n"
      "add %[sum], %[sum], t3\n"
      "ld t3, 56(%[line])\n"
      "add %[sum], %[sum], t0\n"
      "ld t0, 0(%[line])\n"
      "add %[sum], %[sum], t1\n"
      "ld t1, 8(%[line])\n"
      "add %[sum], %[sum], t2\n"
      "ld t2, 16(%[line])\n"
      "add %[sum], %[sum], t3\n"
      "ld t3, 24(%[line])\n"
      ".endr\n"
      "add %[sum], %[sum], t0\n"
      "add %[sum], %[sum], t1\n"
      "add %[sum], %[sum], t2\n"
      "add %[sum], %[sum], t3\n"
      "addi %[rounds], %[rounds], 1\n"
      "beq t5, %[run], 1b\n"
      : [sum] "+&r"(sum), [rounds] "+&r"(rounds)
      : [line] "r"(line), [flag] "r"(flag), [run] "r"(run), [idle] "r"(idle)
      : "t0", "t1", "t2", "t3", "t5", "t6", "memory");
  r->count = rounds;
  r->sum[0] = sum;
}

// Owner marks of the four halfwords of word j in their upper bytes, 0 where no thread stores.
static uint64_t owner_marks(unsigned j, uint32_t mask) {
  uint64_t marks = 0;
  for (unsigned h = 0; h < 4; h++)
    if (streams(mask, 4 * j + h)) marks |= (uint64_t)(4 * j + h + 1) << (16 * h + 8);
  return marks;
}

// Each halfword of a loaded word is 0 or a value that its owner stored. The check has no
// branch, because a taken branch costs a fetch and would thin out the stream.
#define INLINE static inline __attribute__((always_inline))

INLINE uint64_t half_bad(uint64_t word, uint64_t marks, unsigned h) {
  uint64_t half = (word >> (16 * h)) & 0xffff;
  uint64_t mark = (marks >> (16 * h)) & 0xff00;
  return (half != 0) & (((half & 0xff00) != mark) | (mark == 0));
}

INLINE uint64_t halves_bad(uint64_t word, uint64_t marks) {
  return half_bad(word, marks, 0) + half_bad(word, marks, 1) + half_bad(word, marks, 2) +
         half_bad(word, marks, 3);
}

// 16 stores to the thread's own halfword a round, between loads of it and of other words
static void store_phase(volatile uint64_t *line, volatile uint64_t *flag, uint64_t run, uint64_t idle,
                        unsigned tid, uint32_t mask, struct record *r) {
  volatile uint16_t *own = (volatile uint16_t *)line + tid;
  uint64_t base = (uint64_t)(tid + 1) << 8, n = 0, rounds = 0, errors = 0;
  uint64_t marks[LINE_WORDS];
  for (unsigned j = 0; j < LINE_WORDS; j++) marks[j] = owner_marks(j, mask);
  for (;;) {
    uint64_t f = flag[0];
    unsigned j0 = rounds % 8, j1 = (rounds + 3) % 8, j2 = (rounds + 5) % 8;
    uint64_t a, b, c, d, e;
    __asm__ volatile(
        IDLE
        ".irp k, 1, 2, 3, 4, 5, 6, 7, 8\n"
        "addi t0, %[n], \\k\n"
        "andi t0, t0, 255\n"
        "or t0, t0, %[base]\n"
        "sh t0, 0(%[own])\n"
        ".endr\n"
        "ld %[a], 0(%[p0])\n"
        "lhu %[c], 0(%[own])\n"
        "ld %[b], 0(%[p1])\n"
        ".irp k, 9, 10, 11, 12, 13, 14, 15, 16\n"
        "addi t0, %[n], \\k\n"
        "andi t0, t0, 255\n"
        "or t0, t0, %[base]\n"
        "sh t0, 0(%[own])\n"
        ".endr\n"
        "ld %[e], 0(%[p2])\n"
        "lhu %[d], 0(%[own])\n"
        : [a] "=&r"(a), [b] "=&r"(b), [c] "=&r"(c), [d] "=&r"(d), [e] "=&r"(e)
        : [own] "r"(own), [p0] "r"(line + j0), [p1] "r"(line + j1), [p2] "r"(line + j2), [n] "r"(n),
          [base] "r"(base), [idle] "r"(idle)
        : "t0", "t6", "memory");
    errors += (c != (base | ((n + 8) & 0xff))) + (d != (base | ((n + 16) & 0xff)));
    errors += halves_bad(a, marks[j0]) + halves_bad(b, marks[j1]) + halves_bad(e, marks[j2]);
    n += 16;
    rounds++;
    if (f != run) break;
  }
  r->errors = errors;
  r->count = n;
  r->last = base | (n & 0xff);
}

// LR/SC increments of word 0, each behind loads of words 1 and 2, which must hold their start
// values. The values that a thread writes must rise.
static void lrsc_phase(volatile uint64_t *line, volatile uint64_t *flag, uint64_t run, uint64_t idle,
                       struct record *r) {
  uint64_t done = 0, last = 0, bad = 0, one = fill(P_LRSC, 1), two = fill(P_LRSC, 2);
  __asm__ volatile(
      "1:\n"
      "ld t5, 0(%[flag])\n"
      IDLE
      "ld t3, 8(%[word])\n"
      "ld t4, 16(%[word])\n"
      "lr.d t0, (%[word])\n"
      "addi t0, t0, 1\n"
      "sc.d t1, t0, (%[word])\n"
      "xor t3, t3, %[one]\n"
      "xor t4, t4, %[two]\n"
      "or t3, t3, t4\n"
      "snez t3, t3\n"
      "add %[bad], %[bad], t3\n"
      "bnez t1, 4f\n"
      "addi %[done], %[done], 1\n"
      "sltu t2, %[last], t0\n"
      "xori t2, t2, 1\n"
      "add %[bad], %[bad], t2\n"
      "mv %[last], t0\n"
      "4:\n"
      "beq t5, %[run], 1b\n"
      : [done] "+&r"(done), [last] "+&r"(last), [bad] "+&r"(bad)
      : [word] "r"(line), [flag] "r"(flag), [run] "r"(run), [idle] "r"(idle), [one] "r"(one), [two] "r"(two)
      : "t0", "t1", "t2", "t3", "t4", "t5", "t6", "memory");
  r->errors = bad;
  r->count = done;
  r->last = last;
}

// amoadd.d to the even words and amoswap.d to the odd ones, a round over the line twice,
// with the old values of the swaps summed per word
static void amo_line_phase(volatile uint64_t *line, volatile uint64_t *flag, uint64_t run, uint64_t idle,
                           unsigned tid, struct record *r) {
  uint64_t add = add_operand(tid), swap = swap_operand(tid), rounds = 0;
  uint64_t s0 = 0, s1 = 0, s2 = 0, s3 = 0;
  __asm__ volatile(
      "li a4, 0\n"
      "li a5, 0\n"
      "li a6, 0\n"
      "li a7, 0\n"
      "addi t0, %[line], 8\n"
      "addi t1, %[line], 16\n"
      "addi t2, %[line], 24\n"
      "addi t3, %[line], 32\n"
      "addi t4, %[line], 40\n"
      "addi a2, %[line], 48\n"
      "addi a3, %[line], 56\n"
      "1:\n"
      "ld t5, 0(%[flag])\n"
      IDLE
      ".rept 2\n"
      "amoadd.d x0, %[add], (%[line])\n"
      "add %[s0], %[s0], a4\n"
      "amoswap.d a4, %[swap], (t0)\n"
      "amoadd.d x0, %[add], (t1)\n"
      "add %[s1], %[s1], a5\n"
      "amoswap.d a5, %[swap], (t2)\n"
      "amoadd.d x0, %[add], (t3)\n"
      "add %[s2], %[s2], a6\n"
      "amoswap.d a6, %[swap], (t4)\n"
      "amoadd.d x0, %[add], (a2)\n"
      "add %[s3], %[s3], a7\n"
      "amoswap.d a7, %[swap], (a3)\n"
      ".endr\n"
      "addi %[rounds], %[rounds], 1\n"
      "beq t5, %[run], 1b\n"
      "add %[s0], %[s0], a4\n"
      "add %[s1], %[s1], a5\n"
      "add %[s2], %[s2], a6\n"
      "add %[s3], %[s3], a7\n"
      : [rounds] "+&r"(rounds), [s0] "+&r"(s0), [s1] "+&r"(s1), [s2] "+&r"(s2), [s3] "+&r"(s3)
      : [line] "r"(line), [flag] "r"(flag), [run] "r"(run), [idle] "r"(idle), [add] "r"(add), [swap] "r"(swap)
      : "t0", "t1", "t2", "t3", "t4", "t5", "t6", "a2", "a3", "a4", "a5", "a6", "a7", "memory");
  r->count = 2 * rounds;
  r->sum[0] = s0;
  r->sum[1] = s1;
  r->sum[2] = s2;
  r->sum[3] = s3;
}

// amoadd.w of 1 to the upper half of word 0, four in flight, each old value above the last
static void amo_word_phase(volatile uint64_t *line, volatile uint64_t *flag, uint64_t run, uint64_t idle,
                           struct record *r) {
  volatile uint32_t *word = (volatile uint32_t *)line + 1;
  uint64_t n = 0, low = 0, bad = 0, one = 1;
  __asm__ volatile(
      "amoadd.w t0, %[one], (%[word])\n"
      "amoadd.w t1, %[one], (%[word])\n"
      "amoadd.w t2, %[one], (%[word])\n"
      "amoadd.w t3, %[one], (%[word])\n"
      "1:\n"
      "ld t5, 0(%[flag])\n"
      IDLE
      ".rept 4\n"
      ".irp r, t0, t1, t2, t3\n"
      "sltu t4, \\r, %[low]\n"
      "add %[bad], %[bad], t4\n"
      "addi %[low], \\r, 1\n"
      "amoadd.w \\r, %[one], (%[word])\n"
      ".endr\n"
      ".endr\n"
      "addi %[n], %[n], 16\n"
      "beq t5, %[run], 1b\n"
      ".irp r, t0, t1, t2, t3\n"
      "sltu t4, \\r, %[low]\n"
      "add %[bad], %[bad], t4\n"
      "addi %[low], \\r, 1\n"
      ".endr\n"
      : [n] "+&r"(n), [low] "+&r"(low), [bad] "+&r"(bad)
      : [word] "r"(word), [flag] "r"(flag), [run] "r"(run), [idle] "r"(idle), [one] "r"(one)
      : "t0", "t1", "t2", "t3", "t4", "t5", "t6", "memory");
  r->errors = bad;
  r->count = n + 4;
  r->last = low;
}

static int stream(unsigned p, unsigned spacing, unsigned tid, uint32_t mask) {
  volatile struct control *c = control(p);
  volatile uint64_t *line = hot_line(p);
  uint64_t run = run_value(p * SPACINGS + spacing);
  struct record r = {0};
  while (c->flag[0] < run) {
  }
  if (p == P_LOAD)
    load_phase(line, c->flag, run, spacing, &r);
  else if (p == P_STORE)
    store_phase(line, c->flag, run, spacing, tid, mask, &r);
  else if (p == P_LRSC)
    lrsc_phase(line, c->flag, run, spacing, &r);
  else if (p == P_AMO_WORD)
    amo_word_phase(line, c->flag, run, spacing, &r);
  else
    amo_line_phase(line, c->flag, run, spacing, tid, &r);
  volatile struct record *out = &c->record[tid];
  out->count = r.count;
  out->errors = r.errors;
  for (unsigned k = 0; k < 4; k++) out->sum[k] = r.sum[k];
  out->last = r.last;
  alp_fence();
  return r.errors ? 1 << (8 + p) : 0;
}

// the hot line written to its start values and flushed, the probe's line brought in
static void prepare(unsigned p) {
  volatile uint64_t *line = hot_line(p);
  for (unsigned i = 0; i < LINE_WORDS; i++) line[i] = initial(p, i);
  __asm__ volatile("cbo.flush (%0)" ::"r"(line) : "memory");
  alp_fence();
  (void)probe_line(p)[0];
  alp_fence();
}

static uint64_t worst_wait(volatile uint64_t *line, uint64_t overhead) {
  uint64_t worst = 0;
  for (unsigned s = 0; s < SAMPLES; s++) {
    uint64_t start, end, value;
    __asm__ volatile(
        ".balign 32\n"
        "rdcycle %0\n"
        "ld %2, 0(%3)\n"
        "addi %2, %2, 1\n"
        "rdcycle %1\n"
        : "=&r"(start), "=&r"(end), "=&r"(value)
        : "r"(line)
        : "memory");
    uint64_t wait = end - start - overhead;
    if (wait > worst) worst = wait;
  }
  return worst;
}

static uint64_t time_phase(unsigned p, unsigned spacing, uint64_t overhead) {
  volatile struct control *c = control(p);
  unsigned run = p * SPACINGS + spacing;
  c->flag[0] = run_value(run);
  alp_fence();
  uint64_t settle = alp_rdcycle() + SETTLE;
  while (alp_rdcycle() < settle) {
  }
  uint64_t worst = worst_wait(probe_line(p), overhead);
  c->flag[0] = stop_value(run);
  alp_fence();
  return worst;
}

// the hot line against the records of the threads that streamed
static int check(unsigned p, uint32_t mask) {
  volatile struct control *c = control(p);
  volatile uint64_t *line = hot_line(p);
  volatile uint16_t *halves = (volatile uint16_t *)line;
  uint64_t count = 0, adds = 0, swaps = 0, errors = 0;
  uint64_t old[4] = {0, 0, 0, 0};
  uint64_t round = 0;
  for (unsigned i = 0; i < LINE_WORDS; i++) round += (i < 4 ? 3 : 2) * fill(p, i);

  for (unsigned t = 0; t < ALP_THREADS; t++) {
    if (!streams(mask, t)) continue;
    volatile struct record *r = &c->record[t];
    count += r->count;
    errors += r->errors;
    adds += r->count * add_operand(t);
    swaps += r->count * swap_operand(t);
    for (unsigned k = 0; k < 4; k++) old[k] += r->sum[k];
    if (p == P_LOAD) errors += r->sum[0] != r->count * round;
    if (p == P_STORE) errors += halves[t] != r->last;
  }

  if (p == P_LRSC && count == 0) errors++;
  if (p == P_STORE) {
    for (unsigned t = 0; t < ALP_LINE / 2; t++)
      if (!streams(mask, t)) errors += halves[t] != 0;
  } else {
    for (unsigned i = 0; i < LINE_WORDS; i++) {
      uint64_t expect = initial(p, i);
      if (p == P_LRSC && i == 0) expect = count;
      if (p == P_AMO_WORD && i == 0) expect = count << 32 | WORD_FILL;
      if ((p == P_AMO_LINE || p == P_AMO_OWN) && i % 2 == 0) expect = adds;
      if ((p == P_AMO_LINE || p == P_AMO_OWN) && i % 2 == 1) expect = swaps - old[i / 2];
      errors += line[i] != expect;
    }
  }
  return errors ? 1 << (8 + p) : 0;
}

// Every run starts with the hot line out of the slice, so the first requests of the other
// threads fill the MSHR queue and the rest wait in the replay queue. The probe times its
// own hit in the same slice once the stream has settled. Each phase runs at four spacings
// of the threads' requests, because whether the stream keeps the replay queue busy
// depends on its timing.
int alp_main(unsigned tid) {
  uint32_t mask = alp_thread_mask();
  uint64_t overhead = 0, worst[PHASES] = {0};
  int errors = 0;
  if (tid == PROBE) {
    overhead = alp_rdcycle_cost();
    probe_line(P_LOAD)[0] = 1;
    probe_line(P_AMO_OWN)[0] = 2;
    alp_fence();
  }
  alp_barrier(0);

  for (unsigned p = 0; p < PHASES; p++) {
    for (unsigned s = 0; s < SPACINGS; s++) {
      if (tid == PROBE) prepare(p);
      alp_barrier(0);
      if (tid == PROBE) {
        uint64_t w = time_phase(p, s, overhead);
        alp_result(R_RUN + p * SPACINGS + s, w);
        if (w > worst[p]) worst[p] = w;
      } else {
        errors |= stream(p, s, tid, mask);
      }
      alp_barrier(0);
      if (tid == PROBE) errors |= check(p, mask);
    }
    if (tid == PROBE) {
      alp_result(R_WORST + p, worst[p]);
      if (worst[p] > TARGET) errors |= 1 << p;
    }
  }

  if (tid == PROBE) {
    alp_result(R_OVERHEAD, overhead);
    alp_result(R_ERRORS, (uint64_t)errors);
  }
  return errors;
}
