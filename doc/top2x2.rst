2 x 2 top
=========

``alp_top2x2`` places four clusters in a 2 x 2 mesh, wires their barrier tree and mesh link
ports to their neighbors, and gives each cluster its own AXI4-Lite port and cluster reset. It is
a testbench top in ``dv/top2x2``, not part of the shipped RTL. It uses the reduced build (two
quads, two slices and two 16 KB banks per cluster, from ``rtl/alp_cluster_reduced.f``), so that
the model of 32 threads builds in seven to nine minutes on two jobs and every test runs in
about 20 seconds. The barrier tree, the cluster reset and the control block are the same RTL in
both builds.

Structure
---------

Cluster ``c`` of the wrapper sits at ``x = c mod 2`` and ``y = c / 2``. Its cluster id in
``CONFIG[15:12]`` is ``y * 4 + x``.

======== ======= ======= ========== ===============================================
Instance MESH_X  MESH_Y  Cluster id Role in the barrier tree
======== ======= ======= ========== ===============================================
0        0       0       0          Root, children east and south
1        1       0       1          Leaf, parent west
2        0       1       4          Column 0, parent north, child east
3        1       1       5          Leaf, parent west
======== ======= ======= ========== ===============================================

Every output toward direction ``d`` drives the neighbor's input from the opposite direction.
``o_bar_up[E]`` of cluster 0 is ``i_bar_up[W]`` of cluster 1, for example, and the same holds
for ``bar_down``, ``bar_link_up`` and the mesh link ports (valid, flit, credits, link-up). At the
outer edges every input is zero, so those links are down and their barrier inputs idle.

All clusters share ``i_clk`` and the fabric reset ``i_axi_rst_n``. Each has its own
``i_rst_n``. AxPROT is tied to zero. The AXI4 master ports see READY high and no responses,
and the wrapper only exports the OR of their request valids (``o_axi_request``), because the
block engine is not built. It also exports, per cluster and direction, the mesh valid, credit
and link-up outputs and ``o_bar_link_up``, for the testbench to watch.

Testbench
---------

The testbench (``alp_top2x2_tb``) is written in C++ and drives the wrapper under Verilator with
assertions on. Flops and RAMs start from random values (``--x-initial unique`` and a fixed
``+verilator+seed``).

.. list-table:: Testbench components
   :header-rows: 1

   * - component
     - function
   * - AXI4-Lite masters
     - One per cluster, with random VALID delays of up to 2 cycles and BREADY and RREADY high
       80% of the time. Up to four transfers of one direction are outstanding. Responses must
       come only for accepted transfers and stay stable until taken.
   * - port checks
     - Every cycle from the second cycle of the first reset: no flit, credit or mesh link-up from
       any cluster, no AXI4 master request and no interrupt. Barrier link-up is low during the
       fabric reset and rises on every inner link 16 or 17 cycles after it (specified 16), and
       from then on may never fall, in particular not during a cluster reset.
   * - retire monitor
     - Finds the 32 threads through their public trace signals, assigns each to its cluster by
       the instance name and names it by its first ``mhartid`` read. It follows every ``mbar``
       write and read (the source register comes from a shadow register file built from the
       trace) and checks the barrier invariant below.
   * - watchdog
     - Every run has a budget of 600,000 cycles, and every wait in the testbench has its own
       limit. Running out of either is a failure.

The retire monitor counts a thread's arrivals per barrier. An arrival is an ``mbar`` write that
clears the current-phase bit. When a read shows the current-phase bit of phase ``k`` at 0, the
thread has passed phase ``k``, and every participant of the barrier must have made at least
``k + 1`` arrivals by then. For a global barrier the participants are the chosen threads of all
four clusters, and for a local barrier those of the reading thread's own cluster. The programs
also leave memory evidence: before each arrival a thread writes the round number to a shared
array of its cluster, and after the release it checks that every thread of its cluster has
written at least that number.

Every run boots the mesh as follows:

#. fabric and cluster resets low for 8 cycles, the fabric released one cycle before the
   clusters,
#. ID and CONFIG (sizes and cluster id) read from every cluster, and ``MEM_STATUS[0]`` polled,
#. ``BAR_SCOPE`` written and read back, then ``BAR_PRESET`` written with 0x55 in every cluster,
#. the program written through the memory window of all four clusters at once, and both ends
   of it read back,
#. ``RUN_START`` written with 0xFF in the clusters that the test runs,
#. the mailboxes polled until every started thread reports 0x600D, then ``RUN_STOP`` written
   and ``STOPPED`` polled.

Programs
--------

The programs are built with the project's runtime and linker script for eight threads. Each
reads its cluster id from ``CONFIG`` and arrives with the runtime's barrier helper.

.. list-table:: Programs
   :header-rows: 1

   * - program
     - behavior
   * - ``alp_mesh_global.c``
     - 16 rounds of barrier 0. Each thread waits ``(7t + 13r + 29c) mod 41`` cycles before it
       arrives (thread ``t``, round ``r``, cluster ``c``), and in each round the cluster
       ``r mod 4`` waits 200 cycles more, so that the last arrival moves around the mesh. The
       view is read 13 times per loop turn to resolve the release closely.
   * - ``alp_mesh_local.c``
     - Barrier 1, with ``6 + 3c`` rounds in cluster ``c`` and delays of ``(11t + 7r + 5c) mod 37``
       cycles.
   * - ``alp_mesh_reset.c``
     - 12 rounds of barrier 0. Cluster (0,0) waits 300 cycles before each arrival and the others
       at most 22, which leaves a window in which everyone but (0,0) has arrived. The program
       keeps its own ``mbar`` value and starts at the phase found in ``MAILBOX[31]`` (0 after
       reset), so that a cluster can join in a later phase.

Tests
-----

``make test-top2x2`` builds the model and runs the five tests below.

.. list-table:: Tests
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``top2x2-global``
     - ``BAR_SCOPE`` = 1 in every cluster, all 32 threads run ``alp_mesh_global``.
     - Barrier invariant over all 32 threads, 16 complete episodes, release figure.
   * - ``top2x2-local``
     - ``BAR_SCOPE`` = 1 in every cluster, so barrier 1 is local. Clusters (0,0), (1,0) and (0,1)
       run ``alp_mesh_local``. Cluster (1,1) is never started and holds every current-phase bit
       at 1 from the preset.
     - Barrier invariant per cluster, all 27 local episodes complete, no global episode.
   * - ``top2x2-reset_waiting``
     - ``BAR_SCOPE`` = 1 everywhere. Clusters (0,0), (1,0) and (0,1) run ``alp_mesh_reset`` and
       all 24 threads arrive at phase 0. Cluster (1,1) was preset but not started, so its
       current-phase bit is 1. It is then reset for 16 cycles, with an ID read waiting at its
       port. After 3,000 cycles its memory sweep is awaited, the program reloaded,
       ``BAR_SCOPE`` and ``BAR_PRESET`` (0x55) written, and after 300 more cycles its threads
       started.
     - No read shows a release from the arrival until the threads of (1,1) arrive, neither
       after the reset nor after the preset. The ID read is not accepted in reset and is
       answered normally in the first cycles after it. Barrier link-up stays high. All 12
       rounds then complete in all four clusters.
   * - ``top2x2-reset_arrived``
     - ``BAR_SCOPE`` = 1 everywhere, all four clusters run ``alp_mesh_reset``. Ten cycles after
       every thread of (1,1) has arrived at phase 1, and before (0,0) has, (1,1) is reset for 16
       cycles. When the other 24 threads wait at phase 2, 3,000 cycles pass. Then (1,1) is
       reloaded, ``MAILBOX[31]`` set to 2, ``BAR_PRESET`` written with 0x55 (the current-phase
       bit of phase 2), and after 300 cycles its threads started.
     - Phase 1 is released for all 24 other threads. Phase 2 is not released until the threads
       of (1,1) arrive at it, neither after the reset nor after the preset. All 12 rounds then
       complete, and the 11 episodes without a reset inside give the release figure.
   * - ``top2x2-reset_forwarder``
     - ``BAR_SCOPE`` = 1 in (0,0), (1,0) and (1,1), 0 in (0,1), which takes no part and is never
       started but forwards the tree for (1,1). When (1,1) has arrived at phase 2 and (0,0) has
       not, (0,1) is reset for 1,500 cycles. When (1,1) and (0,0) have both arrived at phase 8,
       (0,1) is reset for 16 cycles.
     - Releases continue while (0,1) is in reset (at least one thread sees one during each
       reset). Barrier link-up stays high. The invariant holds over the 24 participants and all
       12 rounds complete.

The reset tests check the behavior that the Barrier chapter (section Mesh tree) and the
Interface chapter (section Barrier tree) specify. The tree's registers run on the fabric reset,
so a cluster in reset keeps forwarding its neighbors' values and its link-up does not fall.
When a cluster that has been running is reset, the tree holds the cluster's own contribution at
its last value before the reset until the next ``BAR_PRESET`` write. A cluster that had not
arrived therefore keeps the barrier closed, one that had arrived lets the phase release but
keeps the next one closed, and after the preset its contribution is the preset value. Software
must preset the current global phase (0x55 in an even phase, 0xAA in an odd one) before the
cluster's threads take part again. A cluster that takes no part contributes nothing before or
after its reset and only forwards.

An arrival reaches the cluster's contribution three cycles after the ``mbar`` write. A reset
within those cycles freezes the value from before the arrival, so the tree treats the cluster
as not arrived. ``top2x2-reset_arrived`` therefore resets (1,1) ten cycles after its last
arrival. Software that rejoins a cluster must know which of the two cases it is in, and the
specification names no register that shows the global phase.

Release time
------------

The release time of an episode runs from the retirement of the last participant's arrival to
the first cycle in which every participant's ``mbar`` read shows the phase released. A thread
reads the view only every few cycles, so each thread's release lies between its last read that
still showed the phase and its first read that showed it released. The testbench prints the
worst episode as the larger bound with the smaller one beside it, and judges the target on both:
met when the upper bound is within it, MISSED when the lower bound is beyond it, and not resolved
otherwise. A miss is a known issue and does not fail the test.

Results
-------

Measured on the reduced build with seed 11.

.. list-table:: Results
   :header-rows: 1

   * - test
     - cycles
     - result
   * - ``top2x2-global``
     - 33,751
     - Pass. Global release at most 18 cycles (no less than 9) over 16 episodes, target 24, met.
       With the last arrival in (0,0), (1,0), (0,1) and (1,1) the worst bounds are 16, 17, 18
       and 17 cycles. Threads of the cluster farthest from the last arrival see the release 8
       to 9 cycles after it, which matches the 9 cycles that the Barrier chapter gives for a
       2 x 2 mesh. The larger bound comes from gaps between one thread's reads.
   * - ``top2x2-local``
     - 27,442
     - Pass. Local release between 3 and 17 cycles. The cluster target of 6 is not resolved by
       this program's polling and is measured by the cluster's own barrier test.
   * - ``top2x2-reset_waiting``
     - 53,403
     - Pass. No release before (1,1) arrived. Release after the rejoin at most 14 cycles (no
       less than 9).
   * - ``top2x2-reset_arrived``
     - 53,302
     - Pass. 24 threads passed phase 1 without (1,1), and phase 2 waited for it. Release at
       most 14 cycles (no less than 9) over 11 episodes.
   * - ``top2x2-reset_forwarder``
     - 32,715
     - Pass. 24 threads saw a release during the long reset of (0,1) and 24 during the short
       one. Release at most 12 cycles (no less than 7).

Barrier link-up rose on every inner link 16 cycles after the fabric reset in every run.

Limits
------

The router, mesh interface and block engine are not built, so the tests carry no mesh traffic
and no AXI4 master traffic, and they only check that the links stay down. Not covered here: a
fabric reset in mid-run, a reset of the root cluster, AXI4-Lite traffic cut by a cluster reset
inside the mesh, the full build in the 2 x 2 top, and barriers 2 and 3.
