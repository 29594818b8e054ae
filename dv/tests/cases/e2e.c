#include "alp_rt.h"

#define WORDS 16
#define PAGE 4096u

static uint64_t priv[ALP_THREADS][WORDS] __attribute__((aligned(64)));
static uint64_t named[ALP_THREADS][WORDS] __attribute__((aligned(64)));
static uint64_t grouped[ALP_THREADS][WORDS] __attribute__((aligned(64)));
static uint64_t hashed[ALP_THREADS][WORDS] __attribute__((aligned(64)));
static uint64_t cross[ALP_THREADS][8] __attribute__((aligned(64)));


static uint64_t mix(uint64_t x) {
  x ^= x >> 31;
  x *= 0x7fb5d329728ea185ull;
  x ^= x >> 27;
  x *= 0x81dadef4bc2dd44dull;
  x ^= x >> 33;
  return x;
}

static uint64_t value(unsigned t, unsigned i, unsigned kind) {
  return mix(((uint64_t)kind << 40) ^ ((uint64_t)t << 20) ^ i ^ 0x5eed0000000000ull);
}

static unsigned named_tag(unsigned t) { return ALP_PTAG_SLICE((t + 3) & 7); }

static unsigned grouped_tag(unsigned t) {
  return (t & 1) ? ALP_PTAG_PAIR(t >> 1) : ALP_PTAG_FOUR(t >> 1);
}

static uint64_t *row(uint64_t (*a)[WORDS], unsigned t, unsigned tag) {
  return alp_tag(&a[t][0], tag);
}

// one probe at a line chosen by the page number and one at the last word of the page
static void probes(unsigned rank, unsigned n, int check, int *errors) {
  uint64_t first = (alp_image_end() + PAGE - 1) & ~(uint64_t)(PAGE - 1);
  uint64_t size = alp_mem_size();
  for (uint64_t page = first + (uint64_t)rank * PAGE; page < size; page += (uint64_t)n * PAGE) {
    uint64_t offs[2] = {page + 64 * ((page / PAGE) % 64), page + PAGE - 8};
    for (unsigned k = 0; k < 2; k++) {
      volatile uint64_t *w =
          (volatile uint64_t *)(uintptr_t)(ALP_LOCAL_BASE + ((uint64_t)ALP_PTAG_ALL << ALP_PTAG_SHIFT) +
                                           offs[k]);
      if (check) {
        if (*w != mix(offs[k])) (*errors)++;
      } else {
        *w = mix(offs[k]);
        alp_flush_range(w, 8);
      }
    }
  }
}

int alp_main(unsigned tid) {
  unsigned n = alp_num_threads();
  unsigned rank = alp_rank(tid);
  uint32_t mask = alp_thread_mask();
  int errors = 0;

  // results at four placements
  uint64_t *p = row(priv, tid, ALP_PTAG_PRIVATE);
  uint64_t *m = row(named, tid, named_tag(tid));
  uint64_t *g = row(grouped, tid, grouped_tag(tid));
  uint64_t *h = row(hashed, tid, ALP_PTAG_ALL);
  for (unsigned i = 0; i < WORDS; i++) {
    p[i] = value(tid, i, 0);
    m[i] = value(tid, i, 1);
    g[i] = value(tid, i, 2);
    h[i] = value(tid, i, 3);
  }
  alp_flush_range(p, sizeof(priv[0]));
  probes(rank, n, 0, &errors);
  alp_barrier(0);

  // thread 0 checks every other thread, the rest combine a neighbor's results
  if (rank == 0) {
    for (unsigned t = 0; t < ALP_MAX_THREADS; t++) {
      if (!((mask >> t) & 1)) continue;
      uint64_t *pt = row(priv, t, ALP_PTAG_PRIVATE);
      uint64_t *mt = row(named, t, named_tag(t));
      uint64_t *gt = row(grouped, t, grouped_tag(t));
      uint64_t *ht = row(hashed, t, ALP_PTAG_ALL);
      for (unsigned i = 0; i < WORDS; i++) {
        if (pt[i] != value(t, i, 0)) errors++;
        if (mt[i] != value(t, i, 1)) errors++;
        if (gt[i] != value(t, i, 2)) errors++;
        if (ht[i] != value(t, i, 3)) errors++;
      }
    }
  }
  unsigned next = (tid + 1) & ALP_THREAD_MASK;
  while (!((mask >> next) & 1)) next = (next + 1) & ALP_THREAD_MASK;
  uint64_t *hn = row(hashed, next, ALP_PTAG_ALL);
  uint64_t *mn = row(named, next, named_tag(next));
  uint64_t *c = alp_tag(&cross[tid][0], ALP_PTAG_ALL);
  for (unsigned i = 0; i < 8; i++) c[i] = hn[i] + mn[i + 8] * 3;
  alp_barrier(1);

  if (rank == 0) {
    for (unsigned t = 0; t < ALP_MAX_THREADS; t++) {
      if (!((mask >> t) & 1)) continue;
      unsigned u = (t + 1) & ALP_THREAD_MASK;
      while (!((mask >> u) & 1)) u = (u + 1) & ALP_THREAD_MASK;
      uint64_t *ct = alp_tag(&cross[t][0], ALP_PTAG_ALL);
      for (unsigned i = 0; i < 8; i++)
        if (ct[i] != value(u, i, 3) + value(u, i + 8, 1) * 3) errors++;
    }
  }
  probes((rank + 1) % n, n, 1, &errors);

  // make everything the harness reads visible in the banks
  alp_flush_range(m, sizeof(named[0]));
  alp_flush_range(g, sizeof(grouped[0]));
  alp_flush_range(h, sizeof(hashed[0]));
  alp_flush_range(c, sizeof(cross[0]));

  // one thread also walks every enabled slice through its FLUSH register
  if (rank == (n > 1 ? 1u : 0u))
    for (unsigned s = 0; s < 8; s++)
      if (alp_slice_enabled(s)) alp_slice_flush(s);
  return errors ? 0x100 + (errors > 0xff ? 0xff : errors) : 0;
}
