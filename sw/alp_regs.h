#ifndef ALP_REGS_H
#define ALP_REGS_H

/* plain integer constants, so that assembly sources can include this file too */

/* an unsigned constant in C and C++, a plain number in assembly */
#ifdef __ASSEMBLER__
#define ALP_UNSIGNED(x) x
#else
#define ALP_UNSIGNED(x) x##u
#endif

/* address map */
#define ALP_LOCAL_BASE          0x80000000
#define ALP_REMOTE_BASE         0xC0000000
#define ALP_SCRATCH_BASE        0x40000000
#define ALP_OWN_SCRATCH_BASE    0x40040000
#define ALP_SLICE_REG_BASE      0x40080000
#define ALP_CTRL_BASE           0x40100000

#define ALP_PTAG_SHIFT          21
#define ALP_PTAG_MASK           0x1F
#define ALP_CLUSTER_SHIFT       26
#define ALP_CLUSTER_MASK        0xF
#define ALP_OFFSET_MASK         0x1FFFFF

/* placement tags */
#define ALP_PTAG_PRIVATE        0x00
#define ALP_PTAG_ALL            0x01
#define ALP_PTAG_FOUR(f)        (0x02 | ((f) & 0x1))
#define ALP_PTAG_PAIR(p)        (0x04 | ((p) & 0x3))
#define ALP_PTAG_SLICE(s)       (0x08 | ((s) & 0x7))

#define ALP_LOCAL_ADDR(tag, offset) \
  (ALP_LOCAL_BASE + ((tag) << ALP_PTAG_SHIFT) + (offset))
#define ALP_REMOTE_ADDR(cluster, tag, offset) \
  (ALP_REMOTE_BASE + ((cluster) << ALP_CLUSTER_SHIFT) + ((tag) << ALP_PTAG_SHIFT) + (offset))

/* scratchpad windows: slice << 15, way << 12, byte within the way */
#define ALP_SCRATCH_SLICE_SHIFT 15
#define ALP_SCRATCH_WAY_SHIFT   12
#define ALP_SCRATCH_ADDR(slice, way, byte) \
  (ALP_SCRATCH_BASE + ((slice) << ALP_SCRATCH_SLICE_SHIFT) + ((way) << ALP_SCRATCH_WAY_SHIFT) + (byte))
#define ALP_OWN_SCRATCH_ADDR(way, byte) \
  (ALP_OWN_SCRATCH_BASE + ((way) << ALP_SCRATCH_WAY_SHIFT) + (byte))

/* slice control registers, one 4 KB block per slice */
#define ALP_SLICE_REG_SHIFT     12
#define ALP_SLICE_REG(slice)    (ALP_SLICE_REG_BASE + ((slice) << ALP_SLICE_REG_SHIFT))
#define ALP_SLICE_PARTITION     0x000
#define ALP_SLICE_FLUSH         0x008
#define ALP_SLICE_STATUS        0x010

#define ALP_PARTITION_K_MASK    0x7
#define ALP_STATUS_BUSY         0x1
#define ALP_STATUS_K_SHIFT      4
#define ALP_STATUS_K_MASK       0x7

/* control block, byte offsets */
#define ALP_REG_ID              0x000
#define ALP_REG_CONFIG          0x004
#define ALP_REG_BOOT_PC         0x008
#define ALP_REG_MEM_STATUS      0x00C
#define ALP_REG_RUN_START       0x010
#define ALP_REG_RUN_STOP        0x014
#define ALP_REG_RUNNING         0x018
#define ALP_REG_STOPPED         0x01C
#define ALP_REG_MSIP_SET        0x020
#define ALP_REG_MSIP_CLEAR      0x024
#define ALP_REG_MSIP            0x028
#define ALP_REG_BANK_DEFECT     0x030
#define ALP_REG_QUAD_DEFECT     0x034
#define ALP_REG_MEM_SIZE        0x038
#define ALP_REG_SLICE_SUBST     0x03C
#define ALP_REG_BAR_SCOPE       0x040
#define ALP_REG_BAR_PRESET      0x044
#define ALP_REG_TICK_PERIOD     0x048
#define ALP_REG_IRQ_ENABLE      0x050
#define ALP_REG_IRQ_STATUS      0x054
#define ALP_REG_ERR_CORRECTED   0x080
#define ALP_REG_ERR_UNCORRECTED 0x084
#define ALP_REG_ERR_TAG         0x088
#define ALP_REG_ERR_MESH        0x08C
#define ALP_REG_ERR_AXI         0x090
#define ALP_REG_ERR_ACCESS      0x094
#define ALP_REG_BLK_CMD_LO      0x0A0
#define ALP_REG_BLK_CMD_HI      0x0A4
#define ALP_REG_BLK_STATUS      0x0A8
#define ALP_REG_BLK_DONE        0x0AC
#define ALP_REG_BLK_ERROR       0x0B0
#define ALP_REG_MAILBOX(t)      (0x100 + 4 * (t))
#define ALP_NUM_MAILBOXES       32

/* trace: control registers, record fields and kinds */
#define ALP_REG_TRACE_CTRL      0x0C0
#define ALP_REG_TRACE_MASK      0x0C4
#define ALP_REG_TRACE_STATUS    0x0C8
#define ALP_REG_TRACE_WPTR      0x0CC
#define ALP_REG_TRACE_LOST      0x0D0
#define ALP_REG_TRACE_RPTR      0x0D4
#define ALP_REG_TRACE_DATA_LO   0x0D8
#define ALP_REG_TRACE_DATA_HI   0x0DC

#define ALP_TRACE_ENABLE        0x1
#define ALP_TRACE_STALL         0x2
#define ALP_TRACE_STOP_FULL     0x4
#define ALP_TRACE_ACTIVE        0x1
#define ALP_TRACE_FULL          0x2
#define ALP_TRACE_STOPPED       0x4
#define ALP_TRACE_WRAPPED       0x8
#define ALP_TRACE_PTR_MASK      0x3FF
#define ALP_TRACE_RECORDS       1024
#define ALP_TRACE_ROW_RECORDS   4
#define ALP_IRQ_TRACE_FULL      0x10
#define ALP_IRQ_TRACE_STOPPED   0x20

/* fields of a 64-bit record, as shifts and masks of the whole record */
#define ALP_TRC_THREAD_SHIFT    59
#define ALP_TRC_THREAD_MASK     0x1F
#define ALP_TRC_KIND_SHIFT      56
#define ALP_TRC_KIND_MASK       0x7
#define ALP_TRC_COUNT_SHIFT     43
#define ALP_TRC_COUNT_MASK      0x1FFF
#define ALP_TRC_DELTA_SHIFT     30
#define ALP_TRC_DELTA_MASK      0x1FFF
#define ALP_TRC_TARGET_MASK     0x3FFFFFFF
#define ALP_TRC_TARGET_PC_SHIFT 2
#define ALP_TRC_SEQ_COUNT       4096
#define ALP_TRC_HANDLER_IRQ     0x1000
#define ALP_TRC_HANDLER_CAUSE   0x3F

#define ALP_TRC_BRANCH          0
#define ALP_TRC_TRAP            1
#define ALP_TRC_HANDLER         2
#define ALP_TRC_MRET            3
#define ALP_TRC_SYNC            4
#define ALP_TRC_SEQ             5
#define ALP_TRC_CLOSE           6
#define ALP_TRC_TIME            7
#define ALP_TRC_SYNC_ENABLE     0
#define ALP_TRC_SYNC_START      1
#define ALP_TRC_SYNC_LOST       2

#define ALP_CTRL_REG(offset)    (ALP_CTRL_BASE + (offset))

/* register fields */
#define ALP_ID_VALUE            0x414C0101
#define ALP_ID_MAGIC            0x414C
#define ALP_ID_MAJOR            1
#define ALP_ID_MINOR            1
#define ALP_ID_MAGIC_SHIFT      16
#define ALP_ID_MAJOR_SHIFT      8
#define ALP_ID_MINOR_SHIFT      0
#define ALP_ID_MAGIC_MASK       0xFFFF
#define ALP_ID_RELEASE_MASK     0xFF

#define ALP_CONFIG_QUADS_SHIFT   0
#define ALP_CONFIG_SLICES_SHIFT  4
#define ALP_CONFIG_BANKS_SHIFT   8
#define ALP_CONFIG_CLUSTER_SHIFT 12
#define ALP_CONFIG_FIELD_MASK    0xF

#define ALP_BOOT_PC_RESET       0x80000000
#define ALP_MEM_STATUS_READY    0x1

#define ALP_SLICE_SUBST_BITS    3
#define ALP_SLICE_SUBST_MASK    0x7
#define ALP_SLICE_SUBST(value, s) (((value) >> (ALP_SLICE_SUBST_BITS * (s))) & ALP_SLICE_SUBST_MASK)

#define ALP_BAR_SCOPE_BIT(k)    (1 << ((k) & 0x3))
#define ALP_BAR_PRESET_MASK     0xFF
#define ALP_TICK_PERIOD_RESET   4096

/* block engine: a write of BLK_CMD_HI queues the command {BLK_CMD_HI, BLK_CMD_LO} */
#define ALP_BLK_BANK_TO_AXI     0
#define ALP_BLK_AXI_TO_BANK     1
#define ALP_BLK_BANK_TO_REMOTE  2
#define ALP_BLK_BYTES           1024
#define ALP_BLK_QUEUE_DEPTH     4
#define ALP_BLK_KIND_SHIFT      30
#define ALP_BLK_LOCAL_SHIFT     16
#define ALP_BLK_LOCAL_MASK      0x7FF
#define ALP_BLK_FAR_HI_MASK     0xFFFF
/* far: the AXI4 byte address, or the destination as a remote address (cluster and offset) */
#define ALP_BLK_CMD_LO(far)     ((far) & 0xFFFFFC00)
#define ALP_BLK_CMD_HI(kind, local_offset, far_hi) \
  (((ALP_UNSIGNED(0) + (kind)) << ALP_BLK_KIND_SHIFT) | ((((local_offset) >> 10) & ALP_BLK_LOCAL_MASK) << ALP_BLK_LOCAL_SHIFT) | \
   ((far_hi) & ALP_BLK_FAR_HI_MASK))
#define ALP_BLK_STATUS_TAG(s)   ((s) & 0xF)
#define ALP_BLK_STATUS_QUEUED(s) (((s) >> 4) & 0x7)
#define ALP_BLK_STATUS_BUSY     0x100
#define ALP_BLK_TAG_BIT(tag)    (1 << ((tag) & 0xF))
/* an AXI4 move without a handshake fails at this tick; answers owed per ID and direction */
#define ALP_BLK_AXI_TIMEOUT_TICKS 3
#define ALP_BLK_AXI_OWED_MAX    3
#define ALP_BLK_AXI_TIMEOUT_SLACK 64

#define ALP_IRQ_UNCORRECTED     0x1
#define ALP_IRQ_MESH_DROP       0x2
#define ALP_IRQ_BLOCK_DONE      0x4
#define ALP_IRQ_BLOCK_ERROR     0x8
#define ALP_IRQ_MASK            0x3F

/* error counters saturate here; a write of any value clears one */
#define ALP_ERR_COUNTER_MAX     0xFFFFFFFF

/* AXI4-Lite view: bit 21 selects the memory window */
#define ALP_LITE_WINDOW         0x200000
#define ALP_LITE_REG(offset)    (offset)
#define ALP_LITE_MEM(offset)    (ALP_LITE_WINDOW | ((offset) & ALP_OFFSET_MASK))

/* barrier CSR: barrier k owns bits 2k and 2k+1, which take turns as its current and next phase */
#define ALP_CSR_MBAR            0x7C0
#define ALP_CSR_MSTERR          0x7C1
#define ALP_NUM_BARRIERS        4
#define ALP_MBAR_BIT(k, phase)  (1 << (2 * (k) + (phase)))
#define ALP_MSTERR_STORE        0x1

/* test convention */
#define ALP_MAILBOX_PASS        0x600D
#define ALP_MAILBOX_FAIL(code)  (0xBAD00000 | ((code) & 0xFFFFF))

/* sizes */
#define ALP_MAX_THREADS         32
#define ALP_LINE_BYTES          64
#define ALP_ROW_BYTES           32

#endif
