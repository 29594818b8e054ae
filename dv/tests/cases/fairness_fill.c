#include "alp_rt.h"

#define SAMPLES 100
#define SPIN 300
#define TARGET 64
#define ROUND_AMOS 8
#define FREE_BASE 0x20000

// Offsets of the word, the probe's line and the flag in local memory. The word and the probe's
// line lie in sets of their own of the hot slice, and the flag's hashed home is another slice.
struct placement {
  unsigned probe;
  unsigned slice;
  uint64_t word;
  uint64_t line;
  uint64_t flag;
};

static const struct placement placements[] = {
    {3, 7, 0x23000, 0x21400, 0x27040},
    {17, 7, 0x24A48, 0x22640, 0x27080},
    {16, 0, 0x25D10, 0x21880, 0x27180},
    {25, 6, 0x26018, 0x21EC0, 0x271C0},
    {26, 3, 0x23F20, 0x22300, 0x27200},
};

#define PHASES (sizeof placements / sizeof placements[0])

// per phase: worst and mean load after the start and after the refill, the add pair's cycles
// and the AMOs performed
enum { R_WORST, R_STEADY, R_REFILL_WORST, R_REFILL_STEADY, R_OVERHEAD, R_AMOS, R_PER_PHASE };

// failure bits of a probe thread, which probes in one phase only
enum { F_START = 1, F_REFILL = 2, F_ADDS = 4, F_WORD = 8, F_LAYOUT = 0x8000 };

struct record {
  uint64_t rounds;
  uint64_t olds;
};

static struct record records[PHASES][ALP_MAX_THREADS] __attribute__((aligned(64)));

static volatile uint64_t *at(uint64_t offset, unsigned tag) {
  return alp_tag((volatile void *)(uintptr_t)(ALP_LOCAL_BASE + offset), tag);
}

static uint64_t operand(unsigned phase, unsigned tid) { return ((uint64_t)(phase + 1) << 40) + tid + 1; }

// Four amoadd.d and amoswap.d pairs to the word, then the flag is loaded and tested. Each swap
// has a register of its own, which is added into the sum one round later, when it has long been
// answered, so the sum costs the stream no wait.
static void amo_stream(volatile uint64_t *word, volatile uint64_t *flag, uint64_t value, struct record *out) {
  register uint64_t a2 __asm__("a2") = value;
  register volatile uint64_t *a3 __asm__("a3") = word;
  register volatile uint64_t *a4 __asm__("a4") = flag;
  uint64_t olds = 0, rounds = 0;
  __asm__ volatile(
      "li a5, 0\n"
      "li a6, 0\n"
      "li a7, 0\n"
      "li t3, 0\n"
      "1:\n"
      "amoadd.d x0, a2, (a3)\n"
      "add %[olds], %[olds], a5\n"
      "amoswap.d a5, a2, (a3)\n"
      "amoadd.d x0, a2, (a3)\n"
      "add %[olds], %[olds], a6\n"
      "amoswap.d a6, a2, (a3)\n"
      "amoadd.d x0, a2, (a3)\n"
      "add %[olds], %[olds], a7\n"
      "amoswap.d a7, a2, (a3)\n"
      "amoadd.d x0, a2, (a3)\n"
      "add %[olds], %[olds], t3\n"
      "amoswap.d t3, a2, (a3)\n"
      "ld t4, 0(a4)\n"
      "addi %[rounds], %[rounds], 1\n"
      "beqz t4, 1b\n"
      "add %[olds], %[olds], a5\n"
      "add %[olds], %[olds], a6\n"
      "add %[olds], %[olds], a7\n"
      "add %[olds], %[olds], t3\n"
      : [olds] "+&r"(olds), [rounds] "+&r"(rounds)
      : "r"(a2), "r"(a3), "r"(a4)
      : "a5", "a6", "a7", "t3", "t4", "memory");
  out->rounds = rounds;
  out->olds = olds;
}

struct timing {
  uint64_t worst;
  uint64_t total;
};

// The four timed instructions open a 32-byte fetch block of their own. The first of them is the
// load, or an add in its place for the cost of the pair of mcycle reads.
#define TIMED_LOOP(first)                  \
  "li %[count], " ALP_STR(SAMPLES) "\n"    \
  "li %[worst], 0\n"                       \
  "li %[total], 0\n"                       \
  "j 1f\n"                                 \
  ".balign 32\n"                           \
  "1:\n"                                   \
  "csrr t5, mcycle\n" first "\n"           \
  "add a1, a0, a0\n"                       \
  "csrr t6, mcycle\n"                      \
  "sub t6, t6, t5\n"                       \
  "add %[total], %[total], t6\n"           \
  "bgeu %[worst], t6, 2f\n"                \
  "mv %[worst], t6\n"                      \
  "2:\n"                                   \
  "addi %[count], %[count], -1\n"          \
  "bnez %[count], 1b\n"

static struct timing time_loads(volatile uint64_t *line) {
  struct timing t;
  uint64_t count;
  __asm__ volatile(TIMED_LOOP("ld a0, 0(%[line])")
                   : [worst] "=&r"(t.worst), [total] "=&r"(t.total), [count] "=&r"(count)
                   : [line] "r"(line)
                   : "t5", "t6", "a0", "a1", "memory");
  return t;
}

static struct timing time_adds(void) {
  struct timing t;
  uint64_t count;
  __asm__ volatile(TIMED_LOOP("add a0, a1, a1")
                   : [worst] "=&r"(t.worst), [total] "=&r"(t.total), [count] "=&r"(count)
                   :
                   : "t5", "t6", "a0", "a1", "memory");
  return t;
}

static void spin(unsigned iterations) {
  __asm__ volatile(
      "1:\n"
      "addi %0, %0, -1\n"
      "bnez %0, 1b\n"
      : "+r"(iterations));
}

static void flush_line(volatile uint64_t *p) {
  __asm__ volatile("cbo.flush (%0)" ::"r"(p) : "memory");
  alp_fence();
}

// The probe's load-to-use is the loaded pair's cycles less the add pair's, plus the add's own
// cycle. It is timed twice: once the stream has run for a while from its start on the absent
// line, and again after the probe has flushed the line in the middle of the stream.
static int probe(unsigned phase, const struct placement *p) {
  volatile uint64_t *line = at(p->line, ALP_PTAG_SLICE(p->slice));
  volatile uint64_t *flag = at(p->flag, ALP_PTAG_ALL);
  unsigned base = R_PER_PHASE * phase;
  int errors = 0;

  (void)*line;
  alp_fence();
  spin(SPIN);
  struct timing start = time_loads(line);
  flush_line(at(p->word, ALP_PTAG_SLICE(p->slice)));
  spin(SPIN);
  struct timing refill = time_loads(line);
  struct timing adds = time_adds();
  uint64_t overhead = adds.total / SAMPLES;
  if (adds.total != overhead * SAMPLES) errors |= F_ADDS;

  for (unsigned k = 0; k < 2; k++) {
    struct timing *loads = k ? &refill : &start;
    uint64_t worst = loads->worst - overhead + 1;
    uint64_t steady = (loads->total + SAMPLES / 2) / SAMPLES - overhead + 1;
    alp_result(base + R_WORST + 2 * k, worst);
    alp_result(base + R_STEADY + 2 * k, steady);
    if (worst > TARGET) errors |= k ? F_REFILL : F_START;
  }
  alp_result(base + R_OVERHEAD, overhead);
  *flag = 1;
  alp_fence();
  return errors;
}

// Each add adds its operand and each swap changes the word by its operand less the old value
// it returned, so the word must hold the sum of both over every AMO of the phase.
static int check_word(unsigned phase, const struct placement *p) {
  volatile uint64_t *word = at(p->word, ALP_PTAG_SLICE(p->slice));
  volatile struct record *r = alp_tag(records[phase], ALP_PTAG_ALL);
  uint64_t expect = 0, amos = 0;
  for (unsigned t = 0; t < ALP_MAX_THREADS; t++) {
    if (t == p->probe) continue;
    uint64_t swaps = r[t].rounds * ROUND_AMOS / 2;
    expect += 2 * swaps * operand(phase, t) - r[t].olds;
    amos += r[t].rounds * ROUND_AMOS;
  }
  alp_result(R_PER_PHASE * phase + R_AMOS, amos);
  return *word != expect || amos == 0;
}

// One phase per placement. The first starts straight from the run start, the others from a
// barrier, and every phase finds the word's line absent from its slice.
int alp_main(unsigned tid) {
  int errors = 0;
  if (alp_image_end() > FREE_BASE) return F_LAYOUT;

  for (unsigned phase = 0; phase < PHASES; phase++) {
    const struct placement *p = &placements[phase];
    if (phase) alp_barrier(0);

    if (tid == p->probe) {
      errors |= probe(phase, p);
    } else {
      struct record *out = alp_tag(&records[phase][tid], ALP_PTAG_ALL);
      amo_stream(at(p->word, ALP_PTAG_SLICE(p->slice)), at(p->flag, ALP_PTAG_ALL), operand(phase, tid), out);
    }
    alp_barrier(0);

    if (tid == p->probe) {
      if (check_word(phase, p)) errors |= F_WORD;
      flush_line(at(p->word, ALP_PTAG_SLICE(p->slice)));
    }
  }
  alp_barrier(0);
  return errors;
}
