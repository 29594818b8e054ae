#include "alp_rt.h"

#define PAIRS 4
#define DATA_WORDS 2
#define NOISE_LINES 8
#define MP_ROUNDS 128
#define SB_ROUNDS 128
#define SB_MASKS (SB_ROUNDS / 64)
#define ROLE_THREADS 0xffu

// outcome lines, one per pair, read back by the expected-value script
#define MP_ROUNDS_DONE 0
#define MP_STALE 1
#define MP_DATA_FIRST 2
#define MP_BOTH_OLD 3
#define SB_ROUNDS_DONE 0
#define SB_BOTH_OLD 1
#define SB_FIRST_OLD 2
#define SB_SECOND_OLD 3
#define SB_BOTH_NEW 4

struct mp_set {
  uint64_t data[DATA_WORDS][8];
  uint32_t flag[16];
};

static struct mp_set mp_sets[PAIRS][2] __attribute__((aligned(64)));
static uint64_t mp_noise[PAIRS][NOISE_LINES][8] __attribute__((aligned(64)));
static volatile uint32_t mp_ack[PAIRS][16] __attribute__((aligned(64)));
static volatile uint32_t sb_x[PAIRS][2][16] __attribute__((aligned(64)));
static volatile uint32_t sb_y[PAIRS][2][16] __attribute__((aligned(64)));
static volatile uint64_t sb_seen[ALP_MAX_THREADS][8] __attribute__((aligned(64)));
static volatile uint32_t mp_outcome[PAIRS][16] __attribute__((aligned(64)));
static volatile uint32_t sb_outcome[PAIRS][16] __attribute__((aligned(64)));

static const unsigned mp_producer[PAIRS] = {0, 5, 2, 7};
static const unsigned mp_consumer[PAIRS] = {4, 1, 6, 3};

static uint64_t mix(uint64_t x) {
  x ^= x >> 31;
  x *= 0x7fb5d329728ea185ull;
  x ^= x >> 27;
  x *= 0x81dadef4bc2dd44dull;
  x ^= x >> 33;
  return x;
}

static uint64_t mp_value(unsigned pair, unsigned round, unsigned word) {
  return mix(0x11700000000ull ^ ((uint64_t)pair << 24) ^ ((uint64_t)round << 8) ^ word);
}

// The data lives on the consumer's own slice and the flag on the producer's, so the
// producer's data stores take the switch while its flag store and the consumer's data
// loads take the direct path. Rounds alternate between two sets of lines, and every second
// pair of rounds uses the other ordering form.
static struct mp_set *mp_data(unsigned pair, unsigned set) {
  return alp_tag(&mp_sets[pair][set].data[0][0], ALP_PTAG_SLICE(mp_consumer[pair] / 4));
}

static volatile uint32_t *mp_flag(unsigned pair, unsigned set) {
  return alp_tag(&mp_sets[pair][set].flag[0], ALP_PTAG_SLICE(mp_producer[pair] / 4));
}

// Lines of the data's slice that the producer stores to just ahead of the data. They were
// flushed in the round before, so every store misses, and while the slice owes eight
// answers to other quads it holds its switched ports (switch chapter, request path). The
// data stores then wait in the switch for the fills while the flag store goes straight in.
static volatile uint64_t *mp_busy(unsigned pair) {
  return alp_tag(&mp_noise[pair][0][0], ALP_PTAG_SLICE(mp_consumer[pair] / 4));
}

static inline void release_swap(volatile uint32_t *flag, uint32_t value) {
  __asm__ volatile("amoswap.w.rl zero, %1, (%0)" : : "r"(flag), "r"(value) : "memory");
}

static inline void release_store(volatile uint32_t *flag, uint32_t value) {
  __asm__ volatile("fence rw, w\n"
                   "sw %1, 0(%0)"
                   :
                   : "r"(flag), "r"(value)
                   : "memory");
}

static inline uint32_t acquire_or(volatile uint32_t *flag) {
  uint32_t value;
  __asm__ volatile("amoor.w.aq %0, zero, (%1)" : "=r"(value) : "r"(flag) : "memory");
  return value;
}

static inline uint32_t acquire_reserve(volatile uint32_t *flag) {
  uint32_t value;
  __asm__ volatile("lr.w.aq %0, (%1)" : "=r"(value) : "r"(flag) : "memory");
  return value;
}

static inline uint32_t store_fence_load(volatile uint32_t *store, uint32_t value, volatile uint32_t *load) {
  uint32_t seen;
  __asm__ volatile("sw %2, 0(%1)\n"
                   "fence rw, rw\n"
                   "lw %0, 0(%3)"
                   : "=&r"(seen)
                   : "r"(store), "r"(value), "r"(load)
                   : "memory");
  return seen;
}

static inline uint32_t swap_load(volatile uint32_t *store, uint32_t value, volatile uint32_t *load) {
  uint32_t old, seen;
  __asm__ volatile("amoswap.w.aqrl %0, %3, (%2)\n"
                   "lw %1, 0(%4)"
                   : "=&r"(old), "=&r"(seen)
                   : "r"(store), "r"(value), "r"(load)
                   : "memory");
  (void)old;
  return seen;
}

// a few cycles that vary by round, so that the two threads meet at every offset
static inline void pause(unsigned steps) {
  for (unsigned k = 0; k < steps; k++) __asm__ volatile("nop");
}

static void mp_produce(unsigned pair) {
  volatile uint32_t *ack = alp_tag(&mp_ack[pair][0], ALP_PTAG_ALL);
  volatile uint64_t *busy = mp_busy(pair);
  for (unsigned round = 1; round <= MP_ROUNDS; round++) {
    unsigned set = round & 1;
    volatile struct mp_set *s = mp_data(pair, set);
    while (*ack != round - 1) {
    }
    pause(round % 16);

    for (unsigned n = 0; n < NOISE_LINES; n++) busy[8 * n] = round;
    for (unsigned w = 0; w < DATA_WORDS; w++) s->data[w][0] = mp_value(pair, round, w);
    if ((round >> 1) & 1)
      release_store(mp_flag(pair, set), round);
    else
      release_swap(mp_flag(pair, set), round);
    for (unsigned n = 0; n < NOISE_LINES; n++) __asm__ volatile("cbo.flush (%0)" : : "r"(&busy[8 * n]) : "memory");
  }
}

// The data loads follow the flag access in the same iteration and nothing but the
// acquire orders them, because the loop branch waits only for the flag.
static int mp_consume(unsigned pair) {
  volatile uint32_t *ack = alp_tag(&mp_ack[pair][0], ALP_PTAG_ALL);
  uint32_t stale_rounds = 0, data_first = 0, both_old = 0;
  for (unsigned round = 1; round <= MP_ROUNDS; round++) {
    unsigned set = round & 1;
    volatile struct mp_set *s = mp_data(pair, set);
    volatile uint32_t *flag = mp_flag(pair, set);
    int reserve = (round >> 1) & 1;
    uint32_t seen;
    uint64_t data[DATA_WORDS], fresh_value[DATA_WORDS];
    for (unsigned w = 0; w < DATA_WORDS; w++) fresh_value[w] = mp_value(pair, round, w);
    for (;;) {
      seen = reserve ? acquire_reserve(flag) : acquire_or(flag);
      for (unsigned w = 0; w < DATA_WORDS; w++) data[w] = s->data[w][0];
      if (seen == round) break;

      unsigned fresh = 0;
      for (unsigned w = 0; w < DATA_WORDS; w++) fresh += data[w] == fresh_value[w];
      if (fresh == DATA_WORDS)
        data_first++;
      else
        both_old++;
    }

    unsigned stale = 0;
    for (unsigned w = 0; w < DATA_WORDS; w++) stale += data[w] != fresh_value[w];
    stale_rounds += stale != 0;
    alp_fence();
    *ack = round;
  }

  volatile uint32_t *out = alp_tag(&mp_outcome[pair][0], ALP_PTAG_ALL);
  out[MP_ROUNDS_DONE] = MP_ROUNDS;
  out[MP_STALE] = stale_rounds;
  out[MP_DATA_FIRST] = data_first;
  out[MP_BOTH_OLD] = both_old;
  alp_flush_range(out, 64);
  return stale_rounds != 0;
}

// Pair p runs thread p on quad 0 against thread p + 4 on quad 1. Set s keeps x on
// slice s ^ 1 and y on slice s, so in set 0 both stores cross the switch and both
// loads stay on their own quad.
static void sb_run(unsigned tid, unsigned pair, int first) {
  uint64_t old[SB_MASKS] = {0};
  for (unsigned round = 1; round <= SB_ROUNDS; round++) {
    unsigned set = round & 1;
    volatile uint32_t *x = alp_tag(&sb_x[pair][set][0], ALP_PTAG_SLICE(set ^ 1));
    volatile uint32_t *y = alp_tag(&sb_y[pair][set][0], ALP_PTAG_SLICE(set));
    volatile uint32_t *mine = first ? x : y;
    volatile uint32_t *other = first ? y : x;
    alp_barrier(1);
    pause(first ? round % 8 : (round / 8) % 8);

    uint32_t seen = ((round >> 1) & 1) ? swap_load(mine, round, other) : store_fence_load(mine, round, other);
    if (seen != round) old[(round - 1) / 64] |= 1ull << ((round - 1) % 64);
  }

  volatile uint64_t *record = alp_tag(&sb_seen[tid][0], ALP_PTAG_ALL);
  for (unsigned k = 0; k < SB_MASKS; k++) record[k] = old[k];
}

static int sb_tally(unsigned tid, unsigned pair) {
  volatile uint64_t *mine = alp_tag(&sb_seen[tid][0], ALP_PTAG_ALL);
  volatile uint64_t *other = alp_tag(&sb_seen[tid + 4][0], ALP_PTAG_ALL);
  uint32_t count[5] = {SB_ROUNDS, 0, 0, 0, 0};
  for (unsigned k = 0; k < SB_MASKS; k++) {
    uint64_t a = mine[k], b = other[k];
    count[SB_BOTH_OLD] += __builtin_popcountll(a & b);
    count[SB_FIRST_OLD] += __builtin_popcountll(a & ~b);
    count[SB_SECOND_OLD] += __builtin_popcountll(~a & b);
    count[SB_BOTH_NEW] += __builtin_popcountll(~a & ~b);
  }

  volatile uint32_t *out = alp_tag(&sb_outcome[pair][0], ALP_PTAG_ALL);
  for (unsigned k = 0; k < 5; k++) out[k] = count[k];
  alp_flush_range(out, 64);
  return count[SB_BOTH_OLD] != 0;
}

static void report(void) {
  uint64_t sum[8] = {0};
  for (unsigned p = 0; p < PAIRS; p++) {
    volatile uint32_t *mp = alp_tag(&mp_outcome[p][0], ALP_PTAG_ALL);
    volatile uint32_t *sb = alp_tag(&sb_outcome[p][0], ALP_PTAG_ALL);
    sum[0] += mp[MP_STALE];
    sum[1] += mp[MP_DATA_FIRST];
    sum[2] += mp[MP_BOTH_OLD];
    sum[3] += sb[SB_BOTH_OLD];
    sum[4] += sb[SB_FIRST_OLD];
    sum[5] += sb[SB_SECOND_OLD];
    sum[6] += sb[SB_BOTH_NEW];
  }
  for (unsigned k = 0; k < 7; k++) alp_result(k, sum[k]);
}

int alp_main(unsigned tid) {
  int active = (alp_thread_mask() & ROLE_THREADS) == ROLE_THREADS && tid < 8;
  int errors = 0;

  // each word is cleared by the thread that later writes it
  if (active) {
    for (unsigned p = 0; p < PAIRS; p++) {
      if (tid == mp_producer[p])
        for (unsigned set = 0; set < 2; set++) {
          volatile struct mp_set *s = mp_data(p, set);
          for (unsigned w = 0; w < DATA_WORDS; w++) s->data[w][0] = 0;
          *mp_flag(p, set) = 0;
        }
      if (tid == mp_consumer[p]) *(volatile uint32_t *)alp_tag(&mp_ack[p][0], ALP_PTAG_ALL) = 0;
    }
    for (unsigned set = 0; set < 2; set++) {
      if (tid < 4) *(volatile uint32_t *)alp_tag(&sb_x[tid][set][0], ALP_PTAG_SLICE(set ^ 1)) = 0;
      if (tid >= 4) *(volatile uint32_t *)alp_tag(&sb_y[tid - 4][set][0], ALP_PTAG_SLICE(set)) = 0;
    }
  }
  alp_barrier(0);

  // message passing
  if (active)
    for (unsigned p = 0; p < PAIRS; p++) {
      if (tid == mp_producer[p]) mp_produce(p);
      if (tid == mp_consumer[p]) errors |= mp_consume(p);
    }
  alp_barrier(0);

  // store buffering
  if (active)
    sb_run(tid, tid & 3, tid < 4);
  else
    for (unsigned round = 1; round <= SB_ROUNDS; round++) alp_barrier(1);
  alp_barrier(0);

  if (active && tid < 4 && sb_tally(tid, tid)) errors |= 2;
  alp_barrier(0);

  // a failing thread ends the run when it reports, so the totals come first
  if (tid == 0 && active) report();
  alp_barrier(0);
  return errors;
}
