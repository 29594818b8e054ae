#include "alp_mesh.h"

// set by the host: 1 the victim is held in reset, 2 it is reset for a moment
#define MODE_MAILBOX 24
#define VICTIM_MAILBOX 25
#define GATE_MAILBOX 26
#define DONE_MAILBOX 8
#define HELD 1

#define CLUSTERS 4
#define ITERATIONS 4
#define ROUNDS 2
#define A_OFF 0x6000
#define B_OFF 0x6800
#define SINK_OFF 0x7800

static void wait_gate(unsigned phase) {
  while (alp_ctrl_read(ALP_REG_MAILBOX(GATE_MAILBOX)) < phase) mesh_wait(50);
}

// Stores and loads to every other cluster while the victim is in reset. Its mesh fabric keeps
// running, so every access that only passes it returns its data. An access to the victim
// may get an error answer from its mesh interface, and with the victim held in reset it must.
static int disturbed(unsigned c, unsigned tid, unsigned mode, unsigned victim) {
  unsigned me = c * ALP_THREADS + tid;
  volatile uint64_t *sink = alp_tag((void *)((uintptr_t)ALP_LOCAL_BASE + SINK_OFF + 32 * tid), ALP_PTAG_ALL);
  int errors = mesh_take_store_error();
  for (unsigned i = 0; i < ITERATIONS; i++) {
    for (unsigned k = 0; k < CLUSTERS; k++) {
      if (k == c) continue;
      volatile uint64_t *w = mesh_remote(k, A_OFF + 64 * me);
      uint64_t v = mesh_mix((uint64_t)me << 8 | i << 4 | k);
      if (k == victim) {
        *w = v;
        alp_fence();
        unsigned failed = mesh_take_store_error();
        if (mode == HELD && !failed) errors++;
        mesh_load_to(w, &sink[k]);
      } else {
        *w = v;
        errors += *w != v;
      }
    }
  }
  alp_fence();
  errors += mesh_take_store_error();
  alp_flush_range(sink, 32);
  return errors;
}

int alp_main(unsigned tid) {
  unsigned c = mesh_cluster();
  unsigned mode = alp_ctrl_read(ALP_REG_MAILBOX(MODE_MAILBOX));
  unsigned victim = alp_ctrl_read(ALP_REG_MAILBOX(VICTIM_MAILBOX));
  int errors = 0;
  if (c != victim) {
    wait_gate(1);
    errors = disturbed(c, tid, mode, victim);
    alp_ctrl_write(ALP_REG_MAILBOX(DONE_MAILBOX + tid), 1);
    if (errors) return 0x100 | (errors > 255 ? 255 : errors);
  }

  // the victim is back: every path works again, on words that phase A left alone
  wait_gate(2);
  unsigned me = c * ALP_THREADS + tid;
  uint64_t state[CLUSTERS][3] = {{0}};
  for (unsigned round = 0; round < ROUNDS; round++)
    for (unsigned k = 0; k < CLUSTERS; k++)
      errors += mesh_words(mesh_remote(k, B_OFF + 64 * me), mesh_mix((uint64_t)me << 16 | round << 8 | k),
                           round + k, state[k]);
  alp_fence();
  errors += mesh_take_store_error();
  return errors ? 0x200 | (errors > 255 ? 255 : errors) : 0;
}
