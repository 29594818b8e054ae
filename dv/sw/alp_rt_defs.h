#ifndef ALP_RT_DEFS_H
#define ALP_RT_DEFS_H

#define ALP_THREAD_MASK 31
#define ALP_MAX_THREADS 32

// threads of the build the program is linked for, which sizes the stacks
#ifndef ALP_THREADS
#define ALP_THREADS ALP_MAX_THREADS
#endif
#define ALP_STACK_SHIFT 10
#define ALP_STACK_BYTES (1 << ALP_STACK_SHIFT)
#define ALP_TCB_BYTES 64
#define ALP_MSTATUS_FS_INITIAL (1 << 13)

#define ALP_LOCAL_BASE 0x80000000UL
#define ALP_TAG_SHIFT 21
#define ALP_OFFSET_MASK 0x1fffffUL
#define ALP_TAG_MASK (0x1fUL << ALP_TAG_SHIFT)

#define ALP_CTRL_BASE 0x40100000UL
#define ALP_SLICE_REG_BASE 0x40080000UL
#define ALP_SCRATCH_BASE 0x40000000UL
#define ALP_OWN_SCRATCH_BASE 0x40040000UL

#define ALP_REG_ID 0x000
#define ALP_REG_CONFIG 0x004
#define ALP_REG_BOOT_PC 0x008
#define ALP_REG_MEM_STATUS 0x00c
#define ALP_REG_RUN_START 0x010
#define ALP_REG_RUN_STOP 0x014
#define ALP_REG_RUNNING 0x018
#define ALP_REG_STOPPED 0x01c
#define ALP_REG_MSIP_SET 0x020
#define ALP_REG_MSIP_CLEAR 0x024
#define ALP_REG_MSIP 0x028
#define ALP_REG_BANK_DEFECT 0x030
#define ALP_REG_QUAD_DEFECT 0x034
#define ALP_REG_MEM_SIZE 0x038
#define ALP_REG_SLICE_SUBST 0x03c
#define ALP_REG_BAR_SCOPE 0x040
#define ALP_REG_BAR_PRESET 0x044
#define ALP_REG_MAILBOX 0x100

#define ALP_SLICE_PARTITION 0x000
#define ALP_SLICE_FLUSH 0x008
#define ALP_SLICE_STATUS 0x010

#define ALP_CSR_MBAR 0x7c0

#define ALP_PASS 0x600d
#define ALP_FAIL 0xbad00000UL
#define ALP_FAIL_TRAP 0xe000

// the first 256 bytes hold the entry code, the next 256 the measurement words
#define ALP_RESULTS_ADDR 0x80000100UL
#define ALP_RESULTS_WORDS 32

// test finisher and UART of QEMU's virt machine
#define ALP_QEMU_FINISHER 0x100000UL
#define ALP_QEMU_UART 0x10000000UL

#endif
