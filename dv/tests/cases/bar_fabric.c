#include "alp_rt.h"

// barrier 1, whose scope the harness sets to the mesh tree
int alp_main(unsigned tid) {
  (void)tid;
  alp_barrier(1);
  return 0;
}
