#include "alp_rt.h"

#define WRITES 12
#define MIP_MSIP (1u << 3)
#define POLL_LIMIT 2000
// the harness writes this to BLK_CMD_LO after its own refused writes
#define RELEASE 0x5afe0002u

static uint64_t msterr(void) {
  uint64_t v;
  __asm__ volatile("csrr %0, " ALP_STR(ALP_CSR_MSTERR) : "=r"(v));
  return v;
}

static void msterr_clear(void) { __asm__ volatile("csrw " ALP_STR(ALP_CSR_MSTERR) ", zero" ::: "memory"); }

static int mip_msip_becomes(int set) {
  for (unsigned i = 0; i < POLL_LIMIT; i++) {
    uint64_t mip;
    __asm__ volatile("csrr %0, mip" : "=r"(mip));
    if (!!(mip & MIP_MSIP) == set) return 1;
  }
  return 0;
}

// Every thread writes QUAD_DEFECT while it runs, which the control block must refuse with
// an error acknowledgment and count, while the host does the same through AXI4-Lite. The
// threads never read QUAD_DEFECT back, because the harness's own-store check would expect
// the refused value, so the host checks the map instead.
int alp_main(unsigned tid) {
  int errors = 0;
  uint32_t seen = 0;
  msterr_clear();
  for (unsigned k = 0; k < WRITES; k++) {
    alp_ctrl_write(ALP_REG_QUAD_DEFECT, 1u << (7 - (tid & 3)));
    alp_fence();
    if ((msterr() & 1) == 0) errors |= 1 << 0;
    msterr_clear();
    uint32_t count = alp_ctrl_read(ALP_REG_ERR_ACCESS);
    if (count < seen) errors |= 1 << 1;
    seen = count;
  }

  // own software interrupt bit, set and cleared beside the other threads
  uint32_t bit = 1u << tid;
  alp_ctrl_write(ALP_REG_MSIP_SET, bit);
  alp_fence();
  if (!(alp_ctrl_read(ALP_REG_MSIP) & bit)) errors |= 1 << 3;
  if (!mip_msip_becomes(1)) errors |= 1 << 4;
  alp_ctrl_write(ALP_REG_MSIP_CLEAR, bit);
  alp_fence();
  if (alp_ctrl_read(ALP_REG_MSIP) & bit) errors |= 1 << 5;
  if (!mip_msip_becomes(0)) errors |= 1 << 6;
  if (msterr() & 1) errors |= 1 << 7;

  while (alp_ctrl_read(ALP_REG_BLK_CMD_LO) != RELEASE)
    for (volatile int k = 0; k < 8; k++) {
    }
  if (alp_ctrl_read(ALP_REG_ERR_ACCESS) < seen) errors |= 1 << 8;
  return errors;
}
