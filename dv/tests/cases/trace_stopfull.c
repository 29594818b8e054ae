#include "alp_rt.h"

// taken branches of each of the other threads, enough to fill the buffer many times over
#define LOOPS 600

// the buffer as the reading thread saw it: status, write pointer, record count and records
uint64_t trace_copy_head[8] __attribute__((aligned(64)));
uint64_t trace_copy[ALP_TRACE_RECORDS] __attribute__((aligned(64)));

static int read_buffer(void) {
  uint32_t status;
  do {
    status = alp_ctrl_read(ALP_REG_TRACE_STATUS);
  } while (!(status & ALP_TRACE_STOPPED));
  uint32_t irq = alp_ctrl_read(ALP_REG_IRQ_STATUS);
  uint32_t wptr = alp_ctrl_read(ALP_REG_TRACE_WPTR) & ALP_TRACE_PTR_MASK;
  uint32_t count = wptr;
  if (wptr == 0 && (status & ALP_TRACE_FULL)) count = ALP_TRACE_RECORDS;

  uint64_t *head = alp_tag(trace_copy_head, ALP_PTAG_ALL);
  uint64_t *copy = alp_tag(trace_copy, ALP_PTAG_ALL);
  alp_ctrl_write(ALP_REG_TRACE_RPTR, 0);
  for (uint32_t i = 0; i < count; i++) {
    uint32_t lo = alp_ctrl_read(ALP_REG_TRACE_DATA_LO);
    uint32_t hi = alp_ctrl_read(ALP_REG_TRACE_DATA_HI);
    copy[i] = (uint64_t)hi << 32 | lo;
  }
  head[0] = status;
  head[1] = wptr;
  head[2] = count;
  head[3] = irq;
  alp_flush_range(head, sizeof trace_copy_head);
  alp_flush_range(copy, count * sizeof copy[0]);
  return (irq & ALP_IRQ_TRACE_STOPPED) ? 0 : 2;
}

int alp_main(unsigned tid) {
  int code = 0;
  if (alp_rank(tid) == 0) {
    code = read_buffer();
  } else {
    for (volatile unsigned i = 0; i < LOOPS; i++) {
    }
  }
  alp_barrier(0);
  return code;
}
