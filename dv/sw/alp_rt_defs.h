#ifndef ALP_RT_DEFS_H
#define ALP_RT_DEFS_H

#include "../../sw/alp_regs.h"

#define ALP_THREAD_MASK 31

// threads of the build the program is linked for, which sizes the stacks
#ifndef ALP_THREADS
#define ALP_THREADS ALP_MAX_THREADS
#endif
#define ALP_STACK_SHIFT 10
#define ALP_STACK_BYTES (1 << ALP_STACK_SHIFT)
#define ALP_TCB_BYTES 64
#define ALP_MSTATUS_FS_INITIAL (1 << 13)

// failure codes of a trap, below ALP_MAILBOX_FAIL
#define ALP_FAIL_TRAP 0xe000

// the first 256 bytes hold the entry code, the next 256 the measurement words
#define ALP_RESULTS_ADDR (ALP_LOCAL_BASE + 0x100)
#define ALP_RESULTS_WORDS 32

// test finisher and UART of QEMU's virt machine
#define ALP_QEMU_FINISHER 0x100000UL
#define ALP_QEMU_UART 0x10000000UL

#endif
