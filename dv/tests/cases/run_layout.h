#ifndef RUN_LAYOUT_H
#define RUN_LAYOUT_H

// shared by the run program and its harness scenarios: the neighbor that the thread
// reaches, the mailboxes through which the host sets each run, and offsets in the
// neighbor's memory

#define RUN_NEIGHBOR 1
#define RUN_THREAD 5

#define RUN_MODE_MAILBOX 24
#define RUN_OFFSET_MAILBOX 25

// what a run without a mesh run leaves for the host
#define RUN_TRAPS_MAILBOX 26
#define RUN_CAUSE_MAILBOX 27
#define RUN_TVAL_MAILBOX 28
#define RUN_EPC_MAILBOX 29
#define RUN_MSTERR_MAILBOX 30

// load and store, then spin while the harness holds both answers
#define RUN_MODE_HOLD 1
// load and store, FENCE, then the loaded value and msterr stored to the neighbor
#define RUN_MODE_FENCE 2
// the load's use must fault and the store must set msterr at the FENCE
#define RUN_MODE_NONE 3

#define RUN_OLD_OFF 0x600
#define RUN_NEW_OFF 0x700
#define RUN_OLD_WORD 0x1111111111111111ull
#define RUN_NEW_WORD 0x2222222222222222ull
#define RUN_STORE_GAP 8
#define RUN_VALUE_OFF 0x800
#define RUN_AFTER_OFF 0x808

// one word of the neighbor per run of the longer scenarios
#define RUN_WORDS_OFF 0x1000
#define RUN_WORD_STRIDE 0x40

#endif
