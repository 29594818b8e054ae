#ifndef MESH_HOL_H
#define MESH_HOL_H

// shared by the head-of-line program and its harness scenario


// the harness writes the phase and the thread roles into mailboxes of threads that never run
#define HOL_THREADS 0x0fffffffu
#define HOL_GATE_MAILBOX 31
#define HOL_FLOOD_MAILBOX 30
#define HOL_PROBE_MAILBOX 29

// words that the threads load, in the memory of the east neighbor
#define HOL_DATA_CLUSTER 1
#define HOL_DATA_OFF 0x4000
#define HOL_DATA_WORDS 512
#define HOL_PATTERN(i) (0x5eed000000000000ull | ((unsigned long long)(i) * 0x10001ull))

// done words and the probes' figures, in the memory of the south neighbor
#define HOL_REPORT_CLUSTER 4
#define HOL_DONE_OFF 0x1000
#define HOL_FIGURE_OFF 0x1200

#define HOL_PROBE_LOADS 16
#define HOL_FLOOD_TURNS 8

// figures of each probe: worst and best load-to-use, idle and with the flood stalled
#define HOL_FIG_IDLE_WORST 0
#define HOL_FIG_IDLE_BEST 1
#define HOL_FIG_STALL_WORST 2
#define HOL_FIG_STALL_BEST 3
#define HOL_FIG_WORDS 4

#define HOL_PHASE_WARM 1
#define HOL_PHASE_IDLE 2
#define HOL_PHASE_FLOOD 3
#define HOL_PHASE_PROBE 4
#define HOL_PHASE_HAMMER 5
#define HOL_PHASE_QUIET 6
#define HOL_PHASE_END 7

#endif
