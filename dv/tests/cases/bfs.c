#include "alp_rt.h"

#define VERTICES 1024u
#define MAX_DEGREE 5u
#define LONG_EDGE_ONE_IN 16u
#define LOCAL_SPAN 12u
#define MAX_LEVELS 32u
#define ROOT 0u
#define NONE 0xffffffffu

#define GRAPH_TAG ALP_PTAG_FOUR(0)
#define PARENT_TAG ALP_PTAG_ALL
#define LEVEL_TAG ALP_PTAG_SLICE(5)
#define QUEUE_TAG ALP_PTAG_PAIR(1)
#define STATS_TAG ALP_PTAG_ALL

struct stats {
  uint64_t edges;
  uint64_t reached;
  uint64_t digest;
  uint32_t depth;
  uint32_t counts[MAX_LEVELS];
};

static uint32_t bfs_degree[VERTICES] __attribute__((aligned(64)));
static uint32_t bfs_adjacency[VERTICES][MAX_DEGREE] __attribute__((aligned(64)));
static uint32_t bfs_parent[VERTICES] __attribute__((aligned(64)));
static uint32_t bfs_level[VERTICES] __attribute__((aligned(64)));
static uint32_t bfs_queue[VERTICES] __attribute__((aligned(64)));
static struct stats bfs_stats __attribute__((aligned(64)));

ALP_REGION(bfs_parent, PARENT_TAG);
ALP_REGION(bfs_level, LEVEL_TAG);
ALP_REGION(bfs_stats, STATS_TAG);

static uint64_t mix(uint64_t x) {
  x ^= x >> 31;
  x *= 0x7fb5d329728ea185ull;
  x ^= x >> 27;
  x *= 0x81dadef4bc2dd44dull;
  x ^= x >> 33;
  return x;
}

static uint32_t degree(uint32_t v) { return 1 + (uint32_t)(mix(0xbf5000000000ull + v) % MAX_DEGREE); }

// mostly short forward edges, so that the search takes many levels
static uint32_t neighbor(uint32_t v, uint32_t i) {
  uint64_t r = mix(0xbf5100000000ull + ((uint64_t)v << 3) + i);
  if (r % LONG_EDGE_ONE_IN == 0) return (uint32_t)((r >> 32) % VERTICES);
  return (uint32_t)((v + 1 + (r >> 32) % LOCAL_SPAN) % VERTICES);
}

// compare-and-swap from NONE by LR/SC, false once another thread has claimed v
static int claim(volatile uint32_t *p, uint32_t parent) {
  int64_t seen;
  uint64_t busy;
  __asm__ volatile(
      "1: lr.w %0, (%2)\n"
      "bne %0, %4, 2f\n"
      "sc.w %1, %3, (%2)\n"
      "bnez %1, 1b\n"
      "2:\n"
      : "=&r"(seen), "=&r"(busy)
      : "r"(p), "r"(parent), "r"((int64_t)-1)
      : "memory");
  return seen == -1;
}

static uint32_t amoadd_w(volatile uint32_t *p, uint32_t v) {
  uint64_t r;
  __asm__ volatile("amoadd.w %0, %2, (%1)" : "=r"(r) : "r"(p), "r"(v) : "memory");
  return (uint32_t)r;
}

static void amoadd_d(volatile uint64_t *p, uint64_t v) {
  uint64_t r;
  __asm__ volatile("amoadd.d %0, %2, (%1)" : "=r"(r) : "r"(p), "r"(v) : "memory");
}

static void amoxor_d(volatile uint64_t *p, uint64_t v) {
  uint64_t r;
  __asm__ volatile("amoxor.d %0, %2, (%1)" : "=r"(r) : "r"(p), "r"(v) : "memory");
}

static void amomaxu_w(volatile uint32_t *p, uint32_t v) {
  uint64_t r;
  __asm__ volatile("amomaxu.w %0, %2, (%1)" : "=r"(r) : "r"(p), "r"(v) : "memory");
}

static int has_edge(uint32_t (*adjacency)[MAX_DEGREE], const uint32_t *degrees, uint32_t u, uint32_t v) {
  for (uint32_t i = 0; i < degrees[u]; i++)
    if (adjacency[u][i] == v) return 1;
  return 0;
}

int alp_main(unsigned tid) {
  unsigned n = alp_num_threads();
  unsigned rank = alp_rank(tid);
  uint32_t *degrees = alp_tag(bfs_degree, GRAPH_TAG);
  uint32_t(*adjacency)[MAX_DEGREE] = alp_tag(bfs_adjacency, GRAPH_TAG);
  volatile uint32_t *parent = alp_tag(bfs_parent, PARENT_TAG);
  volatile uint32_t *level = alp_tag(bfs_level, LEVEL_TAG);
  volatile uint32_t *queue = alp_tag(bfs_queue, QUEUE_TAG);
  volatile struct stats *stats = alp_tag(&bfs_stats, STATS_TAG);
  uint32_t first = rank * VERTICES / n;
  uint32_t last = (rank + 1) * VERTICES / n;

  // graph and empty marks
  for (uint32_t v = first; v < last; v++) {
    degrees[v] = degree(v);
    for (uint32_t i = 0; i < degrees[v]; i++) adjacency[v][i] = neighbor(v, i);
    parent[v] = NONE;
    level[v] = NONE;
  }
  if (rank == 0) {
    stats->edges = 0;
    stats->reached = 0;
    stats->digest = 0;
    stats->depth = 0;
    for (unsigned d = 0; d < MAX_LEVELS; d++) stats->counts[d] = 0;
  }
  alp_barrier(0);

  uint64_t edges = 0, reached = 0, digest = 0;
  uint32_t deepest = 0;
  if (rank == 0) {
    parent[ROOT] = ROOT;
    level[ROOT] = 0;
    queue[0] = ROOT;
    stats->counts[0] = 1;
    reached = 1;
    digest = mix(ROOT);
  }
  alp_barrier(0);

  // one level per turn, its frontier at queue[begin, begin + count)
  int errors = 0;
  uint32_t begin = 0;
  for (uint32_t depth = 0;; depth++) {
    uint32_t count = stats->counts[depth];
    if (count == 0) break;
    if (depth + 1 >= MAX_LEVELS) {
      errors++;
      break;
    }
    uint32_t end = begin + count;
    uint32_t from = begin + rank * count / n;
    uint32_t to = begin + (rank + 1) * count / n;
    for (uint32_t i = from; i < to; i++) {
      uint32_t u = queue[i];
      for (uint32_t e = 0; e < degrees[u]; e++) {
        uint32_t v = adjacency[u][e];
        edges++;
        if (parent[v] != NONE || !claim(&parent[v], u)) continue;
        level[v] = depth + 1;
        queue[end + amoadd_w(&stats->counts[depth + 1], 1)] = v;
        reached++;
        digest ^= mix(v);
        deepest = depth + 1;
      }
    }
    alp_barrier(0);
    begin = end;
  }

  amoadd_d(&stats->edges, edges);
  amoadd_d(&stats->reached, reached);
  amoxor_d(&stats->digest, digest);
  amomaxu_w(&stats->depth, deepest);

  // every parent must sit one level up and own an edge to its child
  for (uint32_t v = first; v < last; v++) {
    uint32_t p = parent[v];
    uint32_t l = level[v];
    int ok;
    if (v == ROOT)
      ok = p == ROOT && l == 0;
    else if (p == NONE)
      ok = l == NONE;
    else
      ok = p < VERTICES && l != NONE && level[p] + 1 == l && has_edge(adjacency, degrees, p, v);
    if (!ok) errors++;
  }
  alp_barrier(0);

  alp_flush_range(&parent[first], (last - first) * sizeof(uint32_t));
  alp_flush_range(&level[first], (last - first) * sizeof(uint32_t));
  if (rank == 0) alp_flush_range(stats, sizeof(struct stats));
  return errors;
}
