#ifndef STALE_LAYOUT_H
#define STALE_LAYOUT_H

// shared by the stale-answer programs and their harness scenarios: the harness's clusters
// that the thread reaches, offsets in their memories, and the mailbox that names the run

#define STALE_EAST_CLUSTER 1
#define STALE_SOUTH_CLUSTER 4

// store epochs: one store to the east cluster per expiry, then one to the south cluster
// and a FENCE, whose outcome is stored to the east cluster
#define STALE_EXPIRIES 4
#define STALE_SPIN_TURNS 1200
#define STALE_EPOCH_OFF 0x1000
#define STALE_FENCE_OFF 0x1100
#define STALE_MSTERR_OFF 0x1200

// a load and a store in each of two runs around a cluster reset, then the loaded value and
// msterr after the FENCE
#define STALE_RUN_MAILBOX 24
#define STALE_OLD_OFF 0x600
#define STALE_NEW_OFF 0x700
#define STALE_OLD_WORD 0x1111111111111111ull
#define STALE_NEW_WORD 0x2222222222222222ull
#define STALE_STORE_GAP 8
#define STALE_VALUE_OFF 0x800
#define STALE_AFTER_OFF 0x808

#endif
