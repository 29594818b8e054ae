#ifndef PERF_MISS_H
#define PERF_MISS_H

#define PERF_MISS_LINES 8
#define PERF_MISS_THREADS 8

enum perf_miss_op {
  PERF_LD,
  PERF_LW,
  PERF_LD_X0,
  PERF_LR_D,
  PERF_LR_W,
  PERF_AMO_D,
  PERF_AMO_W,
  PERF_SD,
  PERF_FLUSH,
  PERF_CTRL
};

struct perf_miss_step {
  unsigned char thread;
  unsigned char op;
  unsigned char tag;
  unsigned char line;
  unsigned char word;
};

// counters of every thread, in this order
enum { PERF_MISS_COUNT, PERF_MISS_LOADS, PERF_MISS_ATOMICS, PERF_MISS_STORES, PERF_MISS_EVENTS };

// The program runs these steps in order, one thread each, and the expected-count tool replays
// them through the reference model. No two steps overlap, so the order alone decides a miss.
static const struct perf_miss_step perf_miss_steps[] = {
    // several threads on one line, and another quad's own copy
    {0, PERF_LD, ALP_PTAG_PRIVATE, 0, 0},
    {0, PERF_LD, ALP_PTAG_PRIVATE, 0, 1},
    {1, PERF_LD, ALP_PTAG_PRIVATE, 0, 2},
    {4, PERF_LD, ALP_PTAG_PRIVATE, 0, 0},
    // held in the slice of quad 0, read by quad 1
    {4, PERF_LD, ALP_PTAG_SLICE(0), 0, 3},
    // LR and AMO
    {0, PERF_LR_D, ALP_PTAG_SLICE(1), 1, 0},
    {4, PERF_LD, ALP_PTAG_PRIVATE, 1, 1},
    {0, PERF_AMO_D, ALP_PTAG_SLICE(1), 1, 2},
    {1, PERF_AMO_D, ALP_PTAG_PRIVATE, 2, 0},
    {0, PERF_LW, ALP_PTAG_PRIVATE, 2, 1},
    {5, PERF_LR_W, ALP_PTAG_PRIVATE, 2, 0},
    // a store brings the line in
    {0, PERF_SD, ALP_PTAG_PRIVATE, 3, 0},
    {0, PERF_LD, ALP_PTAG_PRIVATE, 3, 1},
    {4, PERF_AMO_W, ALP_PTAG_SLICE(0), 3, 2},
    // an answer dropped for x0
    {0, PERF_LD_X0, ALP_PTAG_PRIVATE, 4, 0},
    {0, PERF_LD, ALP_PTAG_PRIVATE, 4, 1},
    // a clean line flushed and read again
    {0, PERF_FLUSH, ALP_PTAG_PRIVATE, 0, 0},
    {0, PERF_LD, ALP_PTAG_PRIVATE, 0, 0},
    {1, PERF_LD, ALP_PTAG_PRIVATE, 0, 1},
    // hashed placement, and a private copy of a hashed line
    {2, PERF_LD, ALP_PTAG_ALL, 5, 0},
    {6, PERF_LD, ALP_PTAG_ALL, 5, 1},
    {7, PERF_LD, ALP_PTAG_PRIVATE, 5, 2},
    {3, PERF_CTRL, 0, 0, 0},
    {3, PERF_LD, ALP_PTAG_PAIR(0), 6, 0},
    {3, PERF_LD, ALP_PTAG_PAIR(0), 6, 0},
};

#define PERF_MISS_STEPS (sizeof(perf_miss_steps) / sizeof(perf_miss_steps[0]))

#endif
