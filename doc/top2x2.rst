2 x 2 top
=========

``alp_top2x2`` places four clusters in a 2 x 2 mesh, wires their barrier tree and mesh link
ports to their neighbors, and gives each cluster its own AXI4-Lite port, cluster reset and a
memory behind its AXI4 master. It is a testbench top in ``dv/top2x2``, not part of the shipped
RTL. It uses the reduced build (two quads, two slices and two 16 KB banks per cluster, from
``rtl/alp_cluster_reduced.f``), so that the model of 32 threads builds in seven to nine minutes
on two jobs and every test runs in well under a minute. The barrier tree, the router, the mesh
interface, the cluster reset and the control block are the same RTL in both builds.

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
``i_rst_n``. AxPROT is tied to zero. Behind each AXI4 master sits a memory of the fabric
(``alp_top2x2_axi_mem``). It takes one write and one read burst at a time, answers OKAY, keeps
its contents through the fabric reset and returns zero for bytes never written. It asserts
that bursts are INCR of full 16-byte beats, that WLAST marks the last beat and that AWVALID and
ARVALID hold their address until taken. The wrapper exports, per cluster and direction, the
mesh valid, flit (``o_mesh_flit``), credit and link-up outputs, ``o_bar_link_up`` and the OR of
the master's request valids, and asserts that no cluster sends a flit toward a neighbor whose
link-up has been low for more than two cycles.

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
     - Every cycle from the second cycle of the first reset. A cluster whose mesh fabric is in
       reset, from the second cycle of a reset of both, sends no flit, no credit and no mesh
       link-up. Mesh link-up rises no earlier than 16 cycles after the fabric reset, and a mesh
       link-up toward a neighbor falls only in the mesh fabric reset of the cluster or of that
       neighbor, so never in a cluster reset or a fabric reset alone. A reset of both is the
       reset of the whole mesh, so the testbench applies it only at the boot and to all four
       clusters at once, and reports any other. No cluster raises an AXI4 master request from
       the second cycle of a fabric reset, and none raises an interrupt. Barrier link-up is low
       from the second cycle of a reset of both and rises on every inner link 16 or 17 cycles
       after it (specified 16), and from then on may never fall, in particular not during a
       cluster reset or a fabric reset alone.
   * - packet monitor
     - Follows every head flit on the inner links. A head that leaves a cluster without having
       arrived there in transit was sent by that cluster, and a request or line write must carry
       the sender's id in ``src``. Each one must reach its destination, where it is open until
       that cluster sends an answer with the same return fields and of the matching class (data,
       acknowledgment or line write acknowledgment), exactly once, and every answer must reach
       its requester. After each run the monitor allows 2,000 cycles for what is still on its
       way, then reports every packet that is lost, unanswered or answered twice, requires as
       many answers to have entered their requesters as requests and line writes entered their
       destinations, and prints the counts. Scenarios judge each answer (its target, requester,
       operation, ``err``, ``poison`` and ``ack``, and the cycles of the request's arrival and
       of the answer).
   * - retire monitor
     - Finds the 32 threads through their public trace signals, assigns each to its cluster by
       the instance name and names it by its first ``mhartid`` read. It follows every ``mbar``
       write and read (the source register comes from a shadow register file built from the
       trace) and checks the barrier invariant below.
   * - watchdog
     - Every run has a budget of 600,000 cycles, and every wait in the testbench has its own
       limit. Running out of either is a failure.
   * - scoreboard
     - The reference model of every cluster at its slice entries and responses, its control
       block's thread port and its AXI4-Lite port, as in the single-cluster harness (reference
       model chapter, section Top-level scoreboard). Requests that arrive over the mesh are
       applied at their home slice under the requester's cluster and thread. Remote block moves
       let the destination block go in the destination cluster's model. Every run ends with
       every applied request answered, and prints one summary line per cluster.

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
reads its cluster id from ``CONFIG``. Remote words live at local offsets 0x6000 to 0x7FFF of
each cluster, above the image and the stacks.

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
   * - ``alp_mesh_traffic.c``
     - Three rounds in which every thread stores bytes, halfwords, words and doublewords to its
       own 64 bytes in each of the four clusters (its own through the remote address) and reads
       them back, runs one 64-bit and one 32-bit AMO and an LR/SC increment there and checks the
       returned old values, and adds 1 to a counter in every cluster by AMO and by LR/SC. It then
       writes a data word to the next cluster, executes FENCE and writes a flag to the cluster
       before it. The thread of the same number two clusters on waits for the flag and checks
       that the data is at least as new. At the end all 32 threads count themselves in on a
       counter of (0,0) by AMO and wait for the total, and every thread checks that both
       counters of its cluster hold 96.
   * - ``alp_mesh_latency.c``
     - Thread 0 of (0,0) alone builds a ring of 32 lines in (1,0) and in (1,1) with remote
       stores and chases it with 32 dependent loads between two ``rdcycle``. It leaves both
       counts and the cost of a back-to-back ``rdcycle`` pair in ``MAILBOX[16]`` to ``[18]``.
   * - ``alp_mesh_fault.c``
     - The host names a mode and a victim cluster in ``MAILBOX[24]`` and ``[25]``. In phase A
       (``MAILBOX[26]`` = 1) the threads of the other clusters store to and load from their
       words in every other cluster, four times. A load or store to the victim has its result
       stored to a local sink word and its store error read after a FENCE, and when the victim
       is held in reset that error must be set. Every other access, also one whose request or
       answer passes the victim, must return its data and leave no store error. In phase B
       (``MAILBOX[26]`` = 2) all four clusters, the victim included, run checked word traffic
       as in ``alp_mesh_traffic.c`` on fresh words.
   * - ``alp_mesh_cross.c``
     - Only (0,0) runs it. Until the host writes ``MAILBOX[24]``, each thread runs turns of
       the checked word traffic of ``alp_mesh_traffic.c`` on its own 64 bytes of (1,1) and an
       ``amoadd.d`` on a counter there, then a FENCE with no store error allowed, and then a
       store, a load and an ``amoadd.d`` on its words of (1,0), whose results go to a local
       sink word, and a FENCE. At the end the counter must equal the turns of all eight
       threads.
   * - ``alp_mesh_restart.c``
     - 16 rounds of barrier 0 with the delays of ``alp_mesh_global.c`` but no late cluster. Before
       each arrival a thread stores a stamp, the run number from ``MAILBOX[30]`` above the round
       number, into its word of a 4 x 32 array in every cluster, and FENCE waits for the
       acknowledgments. After each release it checks that every thread of every cluster has
       stamped at least this round of this run.

Tests
-----

``make test-top2x2`` builds the model and runs the tests below.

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
   * - ``top2x2-restart``
     - ``BAR_SCOPE`` = 1 everywhere, all four clusters run ``alp_mesh_restart`` as run 1. After 96
       thread releases and a further 0 to 399 cycles drawn from the seed, (1,0) is reset for 16
       cycles. The host then follows the restart rule of the barrier chapter: ``RUN_STOP`` in every
       cluster, the sweep of (1,0) awaited, its program reloaded and its ``BAR_SCOPE`` written,
       ``BAR_PRESET`` 0x55 and run number 2 written in every cluster, then ``RUN_START`` in every
       cluster.
     - No thread reports anything in the interrupted run. After the restart the barrier invariant
       holds over all 32 threads from phase 0, every stamp check passes, all 16 rounds complete
       in every cluster and give the release figure.
   * - ``top2x2-traffic``
     - All 32 threads run ``alp_mesh_traffic``.
     - The programs' own checks, and ``ERR_MESH`` 0 in every cluster.
   * - ``top2x2-fabric``
     - As ``top2x2-traffic``, with the fabric reset low for 16 cycles 3,000 cycles after the
       start, while no AXI4-Lite transfer is open.
     - As ``top2x2-traffic``. Barrier link-up stays high through the fabric reset.
   * - ``top2x2-latency``
     - ``alp_mesh_latency`` on an otherwise idle mesh.
     - Prints the remote load-to-use over one and two hops.
   * - ``top2x2-held``
     - Cluster (1,0) is held in reset from the end of the boot. The other three run phase A of
       ``alp_mesh_fault`` with ``TICK_PERIOD`` 256, so they send to (1,0) and through it. Then
       (1,0) is released, swept, loaded and started, and all four run phase B.
     - Every access to (1,0) fails by an error answer from (1,0): a store sets the store error,
       a load leaves poison in its sink word (``SLVERR`` on a window read), and the monitor sees
       exactly one error answer from (1,0) for each of the 192 accesses and no answer from it
       without an error. Every access that only passes (1,0) returns its data, and no other
       answer carries an error. ``ERR_MESH`` stays 0 in the live clusters, and reads 0 in all
       four after phase B, which passes in all four clusters.
   * - ``top2x2-reset_forwarding``
     - The same program with (1,0) as the victim and ``TICK_PERIOD`` at its reset value
       (0x1000), so that an access that waits for the victim's bank sweep after its reset is
       answered before its timeout. In phase A, in a cycle in which (1,0) sends a flit and a
       neighbor sends one toward it, (1,0) is reset for 16 cycles. It then rejoins for phase B.
     - Nothing hangs or is lost: every access to (1,0) ends with data or an error answer, and
       every other access, also one that passes (1,0), returns its data. Only (1,0) answers with
       an error, and only to a request that arrived by 8 cycles after its reset and was answered
       after the reset began. ``ERR_MESH`` of the live clusters stays 0 through phase A and reads
       0 in all four after phase B, which passes in all four clusters.
   * - ``top2x2-reset_receiving``
     - The same with (1,1) as the victim, the target of most of the traffic that crosses it.
     - As ``top2x2-reset_forwarding``.
   * - ``top2x2-block_remote``
     - ``alp_mesh_traffic`` is loaded but not started. (0,0) moves a 1 KB block of known words at
       offset 0x7400 to offset 0x7800 of (1,1) with a remote move (kind 2), then the same block to
       the offset ``MEM_SIZE`` of (1,1). All 32 threads then run the program while (1,1) moves its
       block at 0x7C00 to 0x7C00 of (0,0). Last, with (1,1) held in reset, (0,0) moves a block to it.
     - Every command takes the expected tag and completes within its limit. The two good moves
       leave ``BLK_ERROR`` clear and ``ERR_MESH`` unchanged, and every word of the destination
       reads as written while the words next to it keep their values. The move beyond
       ``MEM_SIZE`` fails and adds 16 to ``ERR_MESH`` of (0,0) and nothing elsewhere. The move to
       the cluster in reset fails within the limit of a good move, with 16 error
       acknowledgments from (1,1), and adds 16 in (0,0) and nothing in the other live clusters.
       The program passes its own checks.
   * - ``top2x2-block_reset_receiver``
     - ``alp_mesh_traffic`` is loaded but not started, and ``TICK_PERIOD`` of (0,0) is at its
       reset value (0x1000). (0,0) moves a 1 KB block at 0x7400 to 0x7800 of (1,0), its neighbor,
       and the receiver is reset for 1 cycle after 6 to 45 flits of the move have crossed its
       input link, while a line write is open (the flit count not a multiple of five). The same follows with
       (1,1), reached through (1,0), and then both again with a reset of 16 cycles. After each
       reset the receiver's sweep is awaited, the words next to the block are written, and
       (0,0) moves a new block to the same offset.
     - The cut move completes with ``BLK_ERROR`` set within two tick periods of its command,
       before any line write can time out. The receiver answers the lines that it holds or
       receives in its reset with error acknowledgments, 1 to 16 of them, and ``ERR_MESH`` of
       (0,0) moves by exactly their number. ``ERR_MESH`` of the receiver reads 0 and that of the
       other clusters is unchanged. ``BLK_STATUS[8]`` clears in both clusters. The next move
       completes without ``BLK_ERROR`` and without a count in any cluster, and every word of
       the block reads as written while the words next to it keep their values.
   * - ``top2x2-reset_crossed``
     - ``alp_mesh_cross`` in (0,0) only. Its requests to (1,1) cross (1,0), and the answers
       return through (0,1). Eight times, 200 to 999 cycles apart and while a flit leaves (0,0)
       toward (1,0), (1,0) is reset for 1 to 50 cycles drawn from the seed. The host then stops
       the traffic and awaits the sweep of (1,0).
     - Every request to (1,1) gets exactly one answer, without ``err`` or ``poison``, and the
       scoreboard checks every one against the reference model of (1,1). An answer of (1,0) with
       an error must belong to a request that arrived by 8 cycles after a reset and was answered
       after its start, with ``poison`` for a load or AMO and ``ack`` for a store. A request that
       arrived in a reset more than 8 cycles before its end, or that was open at its start and
       answered more than 16 cycles after it, later than an answer given before the reset
       takes to reach the link, must get an error answer. Requests for (1,1) must
       have crossed (1,0) in its resets, and (1,0) must have given error answers. ``ERR_MESH``
       reads 0 in every cluster. The program's checks pass.

The reset tests check the behavior that the Barrier chapter (section Mesh tree) and the
Interface chapter (section Barrier tree) specify. The tree's registers are reset only while the
fabric reset and the cluster reset are both asserted, so a cluster in reset keeps forwarding
its neighbors' values and its link-up does not fall.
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

The scenarios that reset a cluster inside running traffic (``top2x2-held``,
``top2x2-reset_forwarding``, ``top2x2-reset_receiving``, ``top2x2-block_remote``,
``top2x2-block_reset_receiver`` and ``top2x2-reset_crossed``) check the Interface chapter's
section Reset. A cluster reset alone leaves the mesh fabric of the cluster running, so its
links stay up, every packet between other clusters passes it, and its mesh interface answers
every request and line write that it receives in its reset, or that it had passed on and not
answered when the reset began, with an error answer. No cluster counts these answers in
``ERR_MESH``, apart from the block engine, which counts each failed line write. Nothing is lost,
so no access and no line write times out, and the packet monitor finds every request answered
exactly once.

Release time
------------

The release time of an episode runs from the retirement of the last participant's arrival to
the first cycle in which every participant's ``mbar`` read shows the phase released. A thread
reads the view only every few cycles, so each thread's release lies between its last read that
still showed the phase and its first read that showed it released. The testbench prints the
worst episode as the larger bound with the smaller one beside it.

After its scenarios, ``make test-top2x2`` judges the upper bound of each global release figure
against the 24-cycle target, one verdict per scenario (``target-top2x2-global``,
``target-top2x2-reset_waiting``, ``target-top2x2-reset_arrived``,
``target-top2x2-reset_forwarder`` and ``target-top2x2-restart``). A figure beyond the target or
missing from its log fails the suite unless the verdict is listed in ``dv/known_failures.txt``
with its reason. The local release of ``top2x2-local`` is printed without a verdict, because
that program's polling cannot resolve the cluster's 6-cycle target, which ``make test-top``
judges on ``top-barrier``.

Remote load-to-use
------------------

``make top2x2-latency`` prints the remote load-to-use as the ``rdcycle`` count of the chase,
less the cost of a back-to-back ``rdcycle`` pair, over 32 loads. Each loaded pointer is the next
address, so the figure is the load-to-use gap of a pointer chase. No target is specified for it.

Single-cluster mesh neighbors
-----------------------------

The single-cluster testbench models the four neighbors at flit level when a run sets
``+mesh_live`` (a mask of directions) or runs one of the mesh scenarios below. Each neighbor
link sends and receives one flit a cycle, with credits per VC and a receiver buffer of four flits
per VC, returns credits after 1 to 4 cycles, and leaves 20% of the cycles without a flit. A
neighbor restarts from four credits per VC only after it has seen the cluster's link-up fall and
rise again. When the cluster's link-up falls, the neighbor ends what was open, holds its own
link-up low for 2 to 7 cycles and raises it again. A flit from the cluster is an error while the
neighbor's link-up is low, except in the first two cycles (see Limits). The cluster's link-up
falls only in a reset of both, which is the reset of the whole mesh at power-up, so a packet
cut by such a fall is an error.

The testbench follows every cluster reset at the port. A request or line write sent to the
cluster that is open when the units' reset begins, or that is sent before they leave it, must
get exactly one answer: its data, or an error answer from the cluster (``err`` set, ``poison``
for a load, LR, SC or AMO, ``ack`` for a store, cbo or line write), and an error answer never
before the units' reset began. A data answer taken before the units leave reset is compared with
the value from before the reset, and one taken later, which the cluster may have formed either
before the reset or after the sweep, is counted and not compared. The words that a store caught
by the reset may or may not have written are no longer known to the requester. Packets through
the cluster are not touched by its reset and must arrive as always.

Behind the links the testbench holds the other 15 clusters of a 4 x 4 mesh, with the cluster
under test at (0,0). Each has a memory that answers the remote requests it receives, from the
cluster or sent through it by another cluster of the testbench, after 2 to 30 cycles. The
answers come in any order except that one requester's accesses to one word are performed in
their order of arrival. The memory keeps LR/SC reservations and poison per word. Each packet
that leaves the cluster is checked for its parities, ``src``, VC, length and XY output link.
Requester clusters 1, 4, 2 and 8 send random loads, stores, AMOs and LR/SC pairs into a region
of the cluster's memory each (16 KB in the full build, 256 bytes in the reduced one), on the
east, south, north and west links. A quarter of the requests of cluster 8 go through the cluster
under test to a cluster to the east, the only case in which both the request (west to east) and
its answer (east to south) take turns that XY routing allows. The testbench keeps a copy of
every region and checks every answer, and a packet sent through the cluster must leave it
unchanged on its XY link, after every packet that its source sent before it on the same VC and
link. A scenario can have the neighbors hold the answers to the requests and line writes
that it selects and send them later, in any order and after any delay. A held answer
echoes the return fields of its request as they came, and every held answer must have been
sent and taken by the cluster when the scenario ends. The plusarg ``+mesh_watch`` takes a
cluster id in bits 35:32 and an offset below it (``+mesh_watch=0x900006320`` for offset 0x6320
of cluster 9), and the testbench then prints a line for every packet that touches that word,
from its issue to its answer.

.. list-table:: Mesh scenarios of the single-cluster testbench
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``top-mesh_remote``
     - The full build runs ``mesh_remote.c`` with ``TICK_PERIOD`` 256 while the requesters send
       150 requests each. The program has the word traffic of ``alp_mesh_traffic.c`` on clusters
       1, 4 and 5, counters on 1 and 4, and the FENCE pair with its data on 5 and its flag on 8,
       reached by different links. It then loads from and stores to cluster 3, which never
       answers, and cluster 6, which spoils every answer (bad ``hdr_par``, bad ``ret_par``, both,
       or ``undeliv`` set, in turn). With the east link held down it loads from 1 and stores to 2.
     - The program's own checks. Every flag write reaches memory after its data. Both counters
       hold 96. Each of the three failed loads per thread leaves poison in memory (``SLVERR``
       through the window), each failed store sets ``msterr``. ``ERR_MESH`` is read after every
       phase and equals the spoiled answers, then those plus two per thread for the
       undeliverable requests.
   * - ``top-mesh_inject``
     - Random traffic of the four requesters, then one faulty packet at a time, then random
       traffic again.
     - Each fault ends as the table below gives, and ``ERR_MESH`` is read after each one.
   * - ``top-mesh_reset_cluster``
     - Random traffic into and through the cluster, and a line write of the west neighbor held
       after two flits until the cluster's reset of 16 cycles has begun. A word written before
       the reset is loaded from the south link in the first cycle in which the units are out of
       reset.
     - No link-up falls. Every request caught by the reset gets exactly one answer, and so
       does the line write: an error acknowledgment, or, when the router still holds it at the
       end of the reset, a good one, after which its eight words are loaded and compared. The
       load is taken in that first cycle and reads the zero of the sweep, and traffic then
       completes. ``ERR_MESH`` reads 0 at the end.
   * - ``top-mesh_reset_fabric``
     - Random traffic and a fabric reset of 16 cycles, with a load presented on the south link
       in the first cycle after it.
     - No link-up falls, every request is answered correctly, and ``ERR_MESH`` stays 0.
   * - ``top-mesh_reset_requests-reduced``
     - While the cluster is in reset for 300 cycles, the four neighbors send it on both VCs a
       load, store, LR, SC and AMO of every size and kind, each cbo, and a line write each, and
       one load with a bad ``ret_par``.
     - Each request and line write gets exactly one error answer from the cluster before the
       reset ends, with ``poison`` for a load, LR, SC or AMO and ``ack`` for the others. The load
       with a bad ``ret_par`` gets none. No link-up falls, and ``ERR_MESH`` reads 0 after it.
   * - ``top-mesh_reset_slices-reduced``
     - Six rounds of 16 loads, stores and AMOs from the four neighbors to lines that miss in
       their slices, and a cluster reset of 1, 1, 2, 4, 16 and 1 cycles once the slices hold 1
       to 3 of them (the scoreboard's open requests).
     - Each request gets exactly one answer, and there are at least as many error answers as
       requests open at the slices in the last cycle before the units' reset. A data answer
       carries zero, the value of the never-written word before and after the sweep. Some
       request is open at a slice at some reset. No link-up falls.
   * - ``top-mesh_reset_line_in-reduced``
     - A line write of the west and of the south neighbor, held after 1 to 4 flits for eight
       cycles and until the cluster's reset of 1 or 16 cycles has begun, then sent on.
     - Each gets exactly one acknowledgment, with the error bit. The neighbor's next line write
       reads back whole. No link-up falls, and ``ERR_MESH`` reads 0.
   * - ``top-mesh_reset_line_out-reduced``
     - The cluster's remote move of 1 KB to the east neighbor, which holds every acknowledgment
       and holds back its VC 0 credits after 1 to 5 flits, then a cluster reset of 16 or of 1
       cycle once no flit has come for 40 cycles. The credits and then the acknowledgments are
       sent after the reset, and a second move follows.
     - Every line write at the neighbor is whole with the block's words or ends in an error
       tail, at most one per reset and at least one over the ten resets. ``ERR_MESH`` counts
       each held acknowledgment, dropped for its old run. The second move arrives whole, no
       link-up falls, and every credit is back.
   * - ``top-mesh_reset_transit-reduced``
     - The west neighbor sends 600 requests to clusters east of the cluster, whose answers turn
       from east to south in it, and three line writes to the east neighbor, while the cluster
       is in reset for 300 cycles.
     - Every packet arrives unchanged on its XY link, in order, and every answer carries its
       data. Packets cross during the reset. No link-up falls, and ``ERR_MESH`` reads 0.
   * - ``top-mesh_reset_first-reduced``
     - Two words written from the south and the east link, a cluster reset of 16 and then of
       1 cycle, and a load of one word and a store to the other, taken from the two links in
       the first cycle in which the units are out of reset, then a load of the stored word.
     - The first load reads the zero of the sweep, the store is acknowledged without an error,
       and the last load reads the stored value. No link-up falls.
   * - ``top-mesh_reset_answers``
     - The six scenarios above, one after the other, on the full build.
     - As each of them.
   * - ``top-mesh_hol``
     - ``mesh_hol.c`` on threads 0 to 27 with ``TICK_PERIOD`` 0x10000, every neighbor sending
       without gaps and answering after 10 cycles. The host steers the phases through
       ``MAILBOX[29]`` to ``[31]``. The east neighbor stops returning credits of the VC that
       thread 0 uses, and threads 0 to 15 of that VC flood it with loads of the east neighbor.
       Once no flit of that VC has left for 300 cycles, two threads of the other VC (one in a
       quad of the flood, one in another quad) time 16 loads each, while the neighbor returns
       one credit of the stalled VC every 20 cycles. Then the south neighbor sends eight batches
       of four loads for slice 0 and two for slice 1 (named-slice tags), first with the threads
       idle and then while all 28 threads hammer lines of slice 0. Last, the east neighbor sends
       16 line writes back to back.
     - Every load returns its word. The first request of each probe leaves before 54 credits of
       the stalled VC have come back. The worst slice 1 request, from its head entering the
       cluster to its answer leaving it, exceeds its idle worst by at most 11 cycles (the
       port's 7 and 4 in the injection round robin), while the slice 0 requests take longer
       than idle. The 80 flits of the line writes come in at 0.9 flits a cycle or more, every
       line reads back through the window, and ``ERR_MESH`` stays 0. Each figure is printed.

.. list-table:: Injected faults and their outcomes
   :header-rows: 1

   * - fault
     - outcome
   * - load with a bad ``hdr_par``, store with a bad ``hdr_par``
     - counted, error answer (``err``, with ``poison`` for the load, ``ack`` for the store)
   * - load with a bad ``ret_par``, load with both parities bad
     - counted, no answer within 2,000 cycles
   * - packet of kind 5 with a load body
     - counted, error answer with ``poison``
   * - load with ``undeliv`` set
     - counted, error answer
   * - load for cluster 1 sent in from the west while the east link is down
     - ejected as undeliverable, counted, error answer on the south link
   * - load with the private tag, store with a reserved tag
     - error answer, not counted
   * - line write, line write with one poisoned word
     - acknowledgment, the line reads back through the window, the poisoned word as ``SLVERR``
   * - line write with a bad ``hdr_par``
     - counted, error acknowledgment, line unchanged
   * - line write cut after its head and two data flits by the west link going down for 24
       cycles
     - counted, error acknowledgment, line unchanged, link back up

Results
-------

Measured on the reduced build with seed 11 by ``make test-top2x2``, which passed all 15
scenarios and the five release targets.

.. list-table:: Results
   :header-rows: 1

   * - test
     - cycles
     - result
   * - ``top2x2-global``
     - 29,828
     - Pass. Global release at most 11 cycles (no less than 8) over 16 episodes, target 24, met.
   * - ``top2x2-local``
     - 8,561
     - Pass. Local release at most 5 cycles (no less than 2) over 27 episodes, printed without a
       verdict. The cluster target of 6 is not resolved by this program's polling and is
       measured by the cluster's own barrier test.
   * - ``top2x2-reset_waiting``
     - 19,548
     - Pass. No release before (1,1) arrived. Release after the rejoin at most 12 cycles (no
       less than 8).
   * - ``top2x2-reset_arrived``
     - 19,399
     - Pass. 24 threads passed phase 1 without (1,1), and phase 2 waited for it. Release at
       most 12 cycles (no less than 8) over 11 episodes.
   * - ``top2x2-reset_forwarder``
     - 15,640
     - Pass. 48 thread reads saw a release during the long reset of (0,1) and 24 during the
       short one. Release at most 10 cycles (no less than 6).
   * - ``top2x2-traffic``
     - 9,295
     - Pass. ``ERR_MESH`` 0 in every cluster, 6,346 requests sent over the links and every one
       answered once.
   * - ``top2x2-fabric``
     - 9,308
     - Pass. ``ERR_MESH`` 0 in every cluster, barrier and mesh link-up high through the fabric
       reset, and 6,346 requests sent over the links and every one answered once.
   * - ``top2x2-latency``
     - 3,887
     - Pass. Remote load-to-use 28.0 cycles over one hop and 32.0 over two.
   * - ``top2x2-held``
     - 7,782
     - Pass. (1,0) gave 192 error answers, one for each access to it, and all 24 sink words of
       the loads from it held poison. The 64 accesses through it returned their data, the live
       clusters counted nothing in ``ERR_MESH``, every one of 2,904 requests and line writes got
       one answer, and phase B passed in all four clusters.
   * - ``top2x2-reset_forwarding``
     - 7,427
     - Pass. (1,0) gave 3 error answers around its reset, no cluster counted anything, every one
       of 2,906 requests and line writes got one answer, and phase B passed in all four
       clusters.
   * - ``top2x2-reset_receiving``
     - 7,288
     - Pass. No request for (1,1) met its reset on this seed, no cluster counted anything, every
       one of 2,896 requests and line writes got one answer, and phase B passed in all four
       clusters.
   * - ``top2x2-block_remote``
     - 28,142
     - Pass. The move from (0,0) to (1,1) took 153 cycles from the command write to the poll
       that saw it done, and the move back under traffic 200, every word as written. The move
       beyond ``MEM_SIZE`` failed after 132 cycles with 16 counts in (0,0) only, and the move to
       (1,1) in reset failed after 138 cycles with 16 error acknowledgments from (1,1) and 16
       counts, all in (0,0).
   * - ``top2x2-block_reset_receiver``
     - 60,824
     - Pass. The receiver was reset in line 2 or 4 of the move to (1,0) and in line 7 or 1 of
       the move to (1,1). Each cut move failed 640 to 648 cycles after its command with 3 to 6
       error acknowledgments and as many counts in ``ERR_MESH`` of (0,0), and each next move
       took 132 to 139 cycles with every word as written.
   * - ``top2x2-restart``
     - 66,926
     - Pass. (1,0) was reset after 96 thread releases. After the restart all 16 rounds completed
       in every cluster with every stamp in place, and the release took at most 12 cycles (no
       less than 8). A copy of the program that stamps after its arrival instead of before
       failed its stamp check, so the check can see a thread pass before another arrived.
   * - ``top2x2-reset_crossed``
     - 7,317
     - Pass. Eight resets of (1,0) of 1 to 41 cycles. (1,1) gave 657 answers, all right, and 47
       of their requests crossed (1,0) in its resets. (1,0) gave 48 error answers and 102 with
       data. All 807 requests sent over the links were answered once, and ``ERR_MESH`` read 0
       in every cluster.

Seeds 3, 5 and 23 of ``top2x2-held``, ``top2x2-reset_forwarding``, ``top2x2-reset_receiving``,
``top2x2-block_reset_receiver`` and ``top2x2-reset_crossed`` passed as well.

Barrier link-up rose on every inner link 16 cycles after the power-up reset in every run, and
mesh link-up 19 cycles after it.

With the scoreboard attached, ``top2x2-traffic`` applied and checked between 3,208 and 3,812
slice requests per cluster, with every request answered.
In ``top2x2-block_remote`` the scoreboard let go of the destination block of every remote move,
in (1,1) and in (0,0), once for the command and once for its line writes.

The single-cluster mesh tests ran on the full build with seed 7. Apart from ``top-mesh_hol``,
the figures below were taken before the reference-model scoreboard was attached to every run,
and they were not repeated for this release. The row of ``top-mesh_reset_cluster`` was measured
on the RTL of this release, and the rows of the ``top-mesh_reset_*`` scenarios after it on an
earlier RTL, before the mesh interface answered every request that a cluster reset catches in
an ejection buffer and before the slice took AMOs to one word, line or set one a cycle.

.. list-table:: Single-cluster mesh results
   :header-rows: 1

   * - test
     - cycles
     - result
   * - ``top-mesh_remote``
     - 49,569
     - Pass. All 32 threads passed their checks, 96 flag writes reached memory after their data,
       both counters held 96. ``ERR_MESH`` read 0 after the traffic, 64 after the dead and
       corrupting neighbors and 128 with the east link down. All 96 failed loads left poison and
       all 32 threads reported the three store errors.
   * - ``top-mesh_remote-reduced``
     - 41,689
     - Pass on the reduced build, also with seeds 1 to 20. All 8 threads passed their checks,
       24 flag writes reached memory after their data, both counters held 24. ``ERR_MESH`` read 0
       after the traffic, 16 after the dead and corrupting neighbors and 32 with the east link
       down.
   * - ``top-mesh_inject``
     - 10,939
     - Pass. Every fault of the table ended as specified, nine drops counted in ``ERR_MESH``.
   * - ``top-mesh_reset_cluster``
     - 7,606
     - Pass. 20 requests to the cluster were open at the reset, and the requests that it caught
       got 22 error answers and 7 data answers between them. No link-up fell, the first load
       after the reset was answered 2,068 cycles after the release, once the sweep was done, and
       ``ERR_MESH`` read 0 at the end.
   * - ``top-mesh_reset_requests-reduced``
     - 3,440
     - Pass on the reduced build. 37 requests and line writes got one error answer each, the
       last 238 cycles before the reset ended.
   * - ``top-mesh_reset_slices-reduced``
     - 4,075
     - Pass on the reduced build. Of 96 requests, 16 were open at the slices when their resets
       began, and 54 were answered with an error.
   * - ``top-mesh_reset_line_in-reduced``
     - 3,958
     - Pass on the reduced build. Four cut line writes, one error acknowledgment each.
   * - ``top-mesh_reset_line_out-reduced``
     - 113,645
     - Pass on the reduced build. Nine of the ten resets ended a line write with an error
       tail, and two or three old acknowledgments were counted after each.
   * - ``top-mesh_reset_transit-reduced``
     - 2,311
     - Pass on the reduced build. 534 packets passed the cluster, 111 of them during its reset.
   * - ``top-mesh_reset_first-reduced``
     - 1,783
     - Pass on the reduced build.
   * - ``top-mesh_reset_answers``
     - 163,756
     - Pass. 66 of 96 requests at the slices were answered with an error, eight of ten resets
       ended a line write with an error tail, and 114 of 528 packets passed during the reset.
   * - ``top-mesh_reset_fabric``
     - 5,430
     - Pass. 24 requests in flight were answered, no link-up fell, and the load presented in
       the first cycle after the reset was answered.
   * - ``top-mesh_hol``
     - not recorded
     - Pass on the RTL of this release (``make test-top``). The 16 line
       writes came in as 80 flits in 80 cycles. A VC 1 probe left after at most 16 returned
       credits of the stalled VC 0 (bound 54), and a request for a free slice beside the busy
       one was held back 0 cycles (bound 11).

Limits
------

The router may send a flit that it had granted before it saw a neighbor's link-up fall, in the
cycle of the fall or the next one (interface chapter, section Mesh links). The single-cluster
neighbors drop such a flit as a neighbor in reset would and count it, and report an error only
from the third cycle, and the assertion of the 2 x 2 wrapper allows the same two cycles. In the
2 x 2 top a link goes down only in a reset of both, which only the boot applies.

From (0,0) a flit that enters from the north or the south may not turn east or west, so the
north and west neighbors of the single-cluster testbench send only to the cluster itself and,
from the west, through it to the east.

Not covered here: a reset of the root cluster, a reset of both inside a running mesh, AXI4-Lite
traffic cut by a cluster reset inside the mesh, the full build in the 2 x 2 top, and barriers 2
and 3.
