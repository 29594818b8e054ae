#include "alp_mesh.h"

// set by the host to end the traffic
#define STOP_MAILBOX 24

#define FAR 3
#define NEAR 1
#define WORDS_OFF 0x6000
#define COUNT_OFF 0x7000
#define SINK_OFF 0x7800

static volatile uint64_t turns[ALP_MAX_THREADS][8] __attribute__((aligned(64)));
static volatile uint64_t finished[8] __attribute__((aligned(64)));

// a poisoned old value reaches memory through the store data, which does not trap
static inline void amo_to(volatile uint64_t *p, uint64_t v, volatile uint64_t *to) {
  __asm__ volatile("amoadd.d t0, %1, (%0)\n\tsd t0, 0(%2)\n\tli t0, 0" ::"r"(p), "r"(v), "r"(to) : "t0", "memory");
}

// Cluster (0,0) works on words of (1,1), whose requests cross (1,0) with XY routing, and
// on words of (1,0) itself. Every answer from (1,1) must be right. An answer from (1,0) may
// be an error while it is in reset, so its results only go to a local sink.
int alp_main(unsigned tid) {
  if (mesh_cluster() != 0) return 0;
  volatile uint64_t *sink = alp_tag((void *)((uintptr_t)ALP_LOCAL_BASE + SINK_OFF + 32 * tid), ALP_PTAG_ALL);
  volatile uint64_t *far = mesh_remote(FAR, WORDS_OFF + 64 * tid);
  volatile uint64_t *near = mesh_remote(NEAR, WORDS_OFF + 64 * tid);
  uint64_t state[3] = {0};
  uint64_t turn = 0;
  int errors = mesh_take_store_error();

  while (alp_ctrl_read(ALP_REG_MAILBOX(STOP_MAILBOX)) == 0) {
    uint64_t v = mesh_mix((uint64_t)tid << 32 | turn);
    errors += mesh_words(far, v, (unsigned)turn, state);
    MESH_AMO("amoadd.d", mesh_remote(FAR, COUNT_OFF), 1);
    alp_fence();
    errors += mesh_take_store_error();

    near[0] = v;
    mesh_load_to(near, &sink[0]);
    amo_to(&near[1], v, &sink[1]);
    alp_fence();
    mesh_take_store_error();
    turn++;
  }

  // the counter in (1,1) holds exactly one add per turn of every thread
  *(volatile uint64_t *)alp_tag(&turns[tid][0], ALP_PTAG_ALL) = turn;
  volatile uint64_t *done = alp_tag(finished, ALP_PTAG_ALL);
  MESH_AMO("amoadd.d", done, 1);
  while (*done < alp_num_threads()) mesh_wait(50);
  if (tid == 0) {
    uint64_t total = 0;
    for (unsigned t = 0; t < ALP_THREADS; t++) total += *(volatile uint64_t *)alp_tag(&turns[t][0], ALP_PTAG_ALL);
    errors += *mesh_remote(FAR, COUNT_OFF) != total;
    errors += total == 0;
  }
  return errors ? 0x100 | (errors > 255 ? 255 : errors) : 0;
}
