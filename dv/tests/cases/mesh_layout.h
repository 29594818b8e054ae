#ifndef MESH_LAYOUT_H
#define MESH_LAYOUT_H

// shared by the single-cluster mesh program and its harness scenario: offsets in
// the memories of the harness's clusters, and the local words the harness reads.
// The harness's clusters have the memory of the build under test, so every fixed
// offset stays below 24 KB to fit the reduced build's 32 KB.


// the harness raises the gate word, every thread writes its phase into its done word
#define MESH_GATE_CLUSTER 4
#define MESH_GATE_OFF 0x1000
#define MESH_DONE_OFF 0x1100
#define MESH_REPORT_OFF 0x1200

#define MESH_AMO_CLUSTER 1
#define MESH_AMO_OFF 0x2000
#define MESH_LRSC_CLUSTER 4
#define MESH_LRSC_OFF 0x2040

// 256 bytes per thread in each of these clusters
#define MESH_OWN_OFF 0x3000
#define MESH_OWN_CLUSTERS 3

// data and flag of the FENCE check, 64 bytes per thread, on clusters reached by different links
#define MESH_DATA_CLUSTER 5
#define MESH_FLAG_CLUSTER 8
#define MESH_FENCE_OFF 0x5000

#define MESH_DEAD_CLUSTER 3
#define MESH_CORRUPT_CLUSTER 6
#define MESH_DOWN_LOAD_CLUSTER 1
#define MESH_DOWN_STORE_CLUSTER 2

// local words that hold a poisoned load result, 64 bytes per thread, in the last
// 32nd of local memory
#define MESH_POISON_OFF(mem_size) ((mem_size) / 32 * 31)
#define MESH_POISON_DEAD 0
#define MESH_POISON_CORRUPT 1
#define MESH_POISON_DOWN 2

// report bits: the sticky store error after each kind of failed store
#define MESH_REPORT_DEAD 1
#define MESH_REPORT_CORRUPT 2
#define MESH_REPORT_DOWN 4

#define MESH_ROUNDS 3

#define MESH_PHASE_TRAFFIC 1
#define MESH_PHASE_FAULTS 2
#define MESH_PHASE_LINK_DOWN 3
#define MESH_PHASE_FINAL 4

#endif
