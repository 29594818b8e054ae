#include "alp_rt.h"

// Thread and quad, Multiplier: a dependent instruction enters EX four cycles after the
// multiply, and a load answer is written at most 14 cycles after it arrives.
#define MUL_LATENCY 4
#define ANSWER_BOUND 14
#define CHAIN 32
#define STREAM 64
#define FAR_SLICES 4

enum { R_OVERHEAD, R_CHAIN, R_STREAM, R_ARRIVAL, R_LATE, R_STALLED, R_PAUSE };

// failure codes
enum { F_CHAIN = 1, F_STREAM = 2, F_STALL = 4, F_LATE = 8, F_NO_OVERLAP = 16 };

// per run: four answers, eight products, stream and release cycles
enum { O_ANSWER = 0, O_PRODUCT = 4, O_STREAM = 12, O_RELEASE = 13, O_WORDS = 16 };

#define VARIANTS 14

static const uint64_t operand[4] = {0x9E3779B97F4A7C15ull, 0xC2B2AE3D27D4EB4Full, 0x165667B19E3779F9ull,
                                    0xFFFFFFFFFFFFFFFBull};
static uint64_t far_words[FAR_SLICES][8] __attribute__((aligned(64)));
static uint64_t *far_ptr[FAR_SLICES];
static uint64_t mul_late_out[VARIANTS + 1][O_WORDS] __attribute__((aligned(64)));
static uint64_t mul_chain_out[8] __attribute__((aligned(64)));

// Blocks of eight independent multiplies into t0-t6 and s1. The second block takes the
// operand pairs three places on, so that a lost product leaves a value that differs from the
// expected one.
#define A0 "mul t0, s8, s9\n"
#define A1 "mulh t1, s9, s10\n"
#define A2 "mulhsu t2, s10, s11\n"
#define A3 "mulhu t3, s11, s8\n"
#define A4 "mulw t4, s8, s10\n"
#define A5 "mulhu t5, s9, s11\n"
#define A6 "mulh t6, s10, s8\n"
#define A7 "mul s1, s11, s9\n"
#define B0 "mul t0, s11, s8\n"
#define B1 "mulh t1, s8, s10\n"
#define B2 "mulhsu t2, s9, s11\n"
#define B3 "mulhu t3, s10, s8\n"
#define B4 "mulw t4, s11, s9\n"
#define B5 "mulhu t5, s8, s9\n"
#define B6 "mulh t6, s9, s10\n"
#define B7 "mul s1, s10, s11\n"
#define BLOCK_A A0 A1 A2 A3 A4 A5 A6 A7
#define BLOCK_B B0 B1 B2 B3 B4 B5 B6 B7
#define BLOCKS_2 BLOCK_A BLOCK_B
#define BLOCKS_4 BLOCKS_2 BLOCKS_2
#define BLOCKS_6 BLOCKS_4 BLOCKS_2

#define FAR_LOADS         \
  "ld a0, 0(a4)\n"        \
  "ld a1, 0(a5)\n"        \
  "ld a2, 0(a6)\n"        \
  "ld a3, 0(a7)\n"
#define NEAR_VALUES       \
  "li a0, 0\n"            \
  "li a1, 0\n"            \
  "li a2, 0\n"            \
  "li a3, 0\n"

// Four loads, a stream of multiplies, then a write of each answer register with its own
// value. A write waits until the answer has been written, so the release time tells when the
// last answer was written if that was after the stream. The writes follow the stream at
// once, because the last products take the port for three more cycles.
#define RUN(name, loads, stream)                                                        \
  static void name(uint64_t *out) {                                                     \
    __asm__ volatile(                                                                   \
        "ld s8, 0(%[op])\n"                                                             \
        "ld s9, 8(%[op])\n"                                                             \
        "ld s10, 16(%[op])\n"                                                           \
        "ld s11, 24(%[op])\n"                                                           \
        "ld a4, 0(%[far])\n"                                                            \
        "ld a5, 8(%[far])\n"                                                            \
        "ld a6, 16(%[far])\n"                                                           \
        "ld a7, 24(%[far])\n"                                                           \
        "li t0, 0\n"                                                                    \
        "li t1, 0\n"                                                                    \
        "li t2, 0\n"                                                                    \
        "li t3, 0\n"                                                                    \
        "li t4, 0\n"                                                                    \
        "li t5, 0\n"                                                                    \
        "li t6, 0\n"                                                                    \
        "li s1, 0\n"                                                                    \
        "or s2, s8, s9\n"                                                               \
        "or s2, s2, s10\n"                                                              \
        "or s2, s2, s11\n"                                                              \
        "or s2, s2, a4\n"                                                               \
        "or s2, s2, a5\n"                                                               \
        "or s2, s2, a6\n"                                                               \
        "or s2, s2, a7\n"                                                               \
        "rdcycle s2\n" loads stream                                                     \
        "rdcycle s3\n"                                                                  \
        "addi a0, a0, 0\n"                                                              \
        "addi a1, a1, 0\n"                                                              \
        "addi a2, a2, 0\n"                                                              \
        "addi a3, a3, 0\n"                                                              \
        "rdcycle s4\n"                                                                  \
        "sub s4, s4, s3\n"                                                              \
        "sub s3, s3, s2\n"                                                              \
        "sd a0, 0(%[out])\n"                                                            \
        "sd a1, 8(%[out])\n"                                                            \
        "sd a2, 16(%[out])\n"                                                           \
        "sd a3, 24(%[out])\n"                                                           \
        "sd t0, 32(%[out])\n"                                                           \
        "sd t1, 40(%[out])\n"                                                           \
        "sd t2, 48(%[out])\n"                                                           \
        "sd t3, 56(%[out])\n"                                                           \
        "sd t4, 64(%[out])\n"                                                           \
        "sd t5, 72(%[out])\n"                                                           \
        "sd t6, 80(%[out])\n"                                                           \
        "sd s1, 88(%[out])\n"                                                           \
        "sd s3, 96(%[out])\n"                                                           \
        "sd s4, 104(%[out])\n"                                                          \
        :                                                                               \
        : [op] "r"(operand), [far] "r"(far_ptr), [out] "r"(out)                         \
        : "t0", "t1", "t2", "t3", "t4", "t5", "t6", "a0", "a1", "a2", "a3", "a4", "a5", \
          "a6", "a7", "s1", "s2", "s3", "s4", "s8", "s9", "s10", "s11", "memory");      \
  }

// streams of 0 to 64 multiplies, closely spaced where the answers arrive
RUN(run_0, FAR_LOADS, "")
RUN(run_2, FAR_LOADS, A0 A1)
RUN(run_4, FAR_LOADS, A0 A1 A2 A3)
RUN(run_6, FAR_LOADS, A0 A1 A2 A3 A4 A5)
RUN(run_8, FAR_LOADS, BLOCK_A)
RUN(run_10, FAR_LOADS, BLOCK_A B0 B1)
RUN(run_12, FAR_LOADS, BLOCK_A B0 B1 B2 B3)
RUN(run_14, FAR_LOADS, BLOCK_A B0 B1 B2 B3 B4 B5)
RUN(run_16, FAR_LOADS, BLOCKS_2)
RUN(run_20, FAR_LOADS, BLOCKS_2 A0 A1 A2 A3)
RUN(run_24, FAR_LOADS, BLOCKS_2 BLOCK_A)
RUN(run_32, FAR_LOADS, BLOCKS_4)
RUN(run_48, FAR_LOADS, BLOCKS_6)
RUN(run_64, FAR_LOADS, BLOCKS_6 BLOCKS_2)
RUN(run_near, NEAR_VALUES, BLOCKS_6 BLOCKS_2)

static void (*const runs[VARIANTS])(uint64_t *) = {run_0,  run_2,  run_4,  run_6,  run_8,
                                                   run_10, run_12, run_14, run_16, run_20,
                                                   run_24, run_32, run_48, run_64};

#define MUL1 "mul t0, t0, s8\n"
#define MUL8 MUL1 MUL1 MUL1 MUL1 MUL1 MUL1 MUL1 MUL1
#define MUL32 MUL8 MUL8 MUL8 MUL8
#define IND8 BLOCK_A

// a chain of dependent multiplies, then a stream of independent ones
static void timing(uint64_t *out) {
  __asm__ volatile(
      "ld s8, 0(%[op])\n"
      "ld s9, 8(%[op])\n"
      "ld s10, 16(%[op])\n"
      "ld s11, 24(%[op])\n"
      "or t0, s8, s9\n"
      "or t0, t0, s10\n"
      "or t0, t0, s11\n"
      "mv t0, s9\n"
      "rdcycle s2\n"
      "rdcycle s3\n"
      "sub s3, s3, s2\n"
      "sd s3, 0(%[out])\n"
      "rdcycle s2\n" MUL32
      "addi t1, t0, 0\n"
      "rdcycle s3\n"
      "sub s3, s3, s2\n"
      "sd s3, 8(%[out])\n"
      "sd t1, 16(%[out])\n"
      "rdcycle s2\n" BLOCKS_6 BLOCKS_2
      "rdcycle s3\n"
      "sub s3, s3, s2\n"
      "sd s3, 24(%[out])\n"
      :
      : [op] "r"(operand), [out] "r"(out)
      : "t0", "t1", "t2", "t3", "t4", "t5", "t6", "s1", "s2", "s3", "s8", "s9", "s10", "s11", "memory");
}

int alp_main(unsigned tid) {
  if (tid != 0) return 0;
  int fail = 0;

  // one word in each of four other quads' slices, read once so that every load hits there
  for (unsigned i = 0; i < FAR_SLICES; i++) {
    far_ptr[i] = alp_tag(&far_words[i][0], ALP_PTAG_SLICE(i + 1));
    *far_ptr[i] = 0x1000000000000001ull * (i + 3);
  }
  alp_fence();
  for (unsigned i = 0; i < FAR_SLICES; i++) (void)*(volatile uint64_t *)far_ptr[i];

  // every run twice, the second with the code in the I-cache
  uint64_t t[4];
  timing(t);
  timing(t);
  uint64_t overhead = t[0];
  uint64_t chain = t[1] - overhead;
  uint64_t stream = t[3] - overhead;
  mul_chain_out[0] = t[2];
  if (chain < CHAIN * MUL_LATENCY + 1 || chain > CHAIN * MUL_LATENCY + 3) fail |= F_CHAIN;
  if (stream < STREAM || stream > STREAM + 2) fail |= F_STREAM;

  run_near(mul_late_out[VARIANTS]);
  run_near(mul_late_out[VARIANTS]);
  for (unsigned v = 0; v < VARIANTS; v++) {
    runs[v](mul_late_out[v]);
    runs[v](mul_late_out[v]);
  }

  // Release is the cycle of the last answer write as seen by the register writes, stream
  // plus the wait of the writes. The first run releases as the answers arrive, and a run whose
  // writes waited releases when the last answer was written.
  uint64_t tail = mul_late_out[VARIANTS][O_RELEASE];
  uint64_t arrival = mul_late_out[0][O_STREAM] + mul_late_out[0][O_RELEASE] - tail;
  uint64_t worst = 0;
  unsigned stalled = 0;
  int overlap = 0;
  for (unsigned v = 1; v < VARIANTS; v++) {
    uint64_t *o = mul_late_out[v];
    if (o[O_RELEASE] < tail) fail |= F_STALL;
    if (o[O_RELEASE] > tail) {
      uint64_t late = o[O_STREAM] + o[O_RELEASE] - tail - arrival;
      stalled++;
      if (late > worst) worst = late;
      if (late > ANSWER_BOUND) fail |= F_LATE;
    } else if (o[O_STREAM] > arrival + ANSWER_BOUND) {
      overlap = 1;
    }
  }
  if (!overlap) fail |= F_NO_OVERLAP;

  alp_result(R_OVERHEAD, overhead);
  alp_result(R_CHAIN, chain);
  alp_result(R_STREAM, stream);
  alp_result(R_ARRIVAL, arrival);
  alp_result(R_LATE, worst);
  alp_result(R_STALLED, stalled);
  alp_result(R_PAUSE, mul_late_out[VARIANTS - 1][O_STREAM] - mul_late_out[VARIANTS][O_STREAM]);
  alp_flush_range(mul_late_out, sizeof(mul_late_out));
  alp_flush_range(mul_chain_out, sizeof(mul_chain_out));
  return fail;
}
