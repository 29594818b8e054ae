#include "alp_rt.h"

#define ROUNDS 64

// one fresh line per round, homed at slice 0
uint64_t corner_race[ROUNDS][8] __attribute__((aligned(64)));

static uint64_t value(unsigned round, unsigned who) { return 0x4a170000ull + round * 16 + who; }

// a jump into a run of nops, so that each thread starts its access a chosen number of
// instructions after the release
static inline void skew(unsigned n) {
  __asm__ volatile(
      "la t0, 1f\n"
      "slli t1, %0, 2\n"
      "sub t0, t0, t1\n"
      "jr t0\n"
      ".rept 8\n"
      "nop\n"
      ".endr\n"
      "1:\n"
      :
      : "r"(n & 7)
      : "t0", "t1");
}

// The first thread of quad 0 (local to slice 0) and the first thread of quad 1 (remote) reach
// one uncached line of slice 0 right after a barrier release, with relative delays swept over
// the rounds, so that the remote miss and the local access meet in the slice's first stages.
int alp_main(unsigned tid) {
  uint32_t mask = alp_thread_mask();
  unsigned local = 0, remote = 4;
  if ((mask & 0x11) != 0x11) return 0x51;
  int errors = 0;

  for (unsigned round = 0; round < ROUNDS; round++) {
    volatile uint64_t *line = alp_tag(&corner_race[round][0], ALP_PTAG_SLICE(0));
    int remote_writes = round & 1;
    uint64_t seen = 0;
    alp_barrier_dense(1);
    if (tid == local) {
      skew(round);
      if (remote_writes) {
        seen = line[0];
      } else {
        line[1] = value(round, 0);
      }
    } else if (tid == remote) {
      skew(round >> 3);
      if (remote_writes) {
        line[0] = value(round, 1);
      } else {
        seen = line[1];
      }
    }
    if ((tid == local || tid == remote) && seen != 0 && seen != value(round, remote_writes ? 1 : 0)) errors++;
    alp_fence();
    alp_barrier(1);
    if (tid == local || tid == remote) {
      if (line[0] != (remote_writes ? value(round, 1) : 0)) errors++;
      if (line[1] != (remote_writes ? 0 : value(round, 0))) errors++;
    }
  }
  return errors;
}
