Coverage
========

Line, branch and cover-point coverage is measured by Verilator on the runs of
the test suites themselves. A suite given ``COV_DATA`` builds its testbench,
or the top-level models, a second way with ``--coverage-line
--coverage-user``, in a folder of its own beside the plain build, and runs
exactly its usual programs, seeds and plusargs. Each run writes
``<run>.dat`` and its exit code ``<run>.rc`` into the ``COV_DATA`` folder.
The suites that take part are listed in ``COV_SUITES``, and each fragment
names the runs it must deliver. ``dv/coverage/alp_cov_report.py`` merges the
files with ``verilator_coverage``, folds every instance of a module onto its
source file and reports the RTL under ``rtl/`` without the macro models.

``make coverage-report`` reads the folders given in ``COV_FROM`` (a pattern,
by default ``build/coverage/dat``). CI runs every suite once this way as its
own job and runs the report as the last job, over the data folders of all
suites (chapter Top-level verification, section Continuous integration). ``make
coverage`` does both in one build folder: it runs the suites with
``COV_DATA=build/coverage/dat`` and then the report. Without ``COV_DATA`` a
suite builds and runs its plain testbench as before. Neither target is part of
``make test``.

The goal is 90% of the lines and 90% of the branches, for every unit and in
total, and every cover point hit. A figure below the goal is printed as MISSED
with its value and the target then exits non-zero. So does an expected run
that wrote no data or no exit code, and a run whose data lies in two folders.
A run that fails its own checks is named and left out of the merge, because
what it exercised was not shown to work, and the target fails. A testbench
that exits with 0 whatever its result (the mesh interface's and the block
engine's) must also print its pass line. A run of a suite or a top-level test
listed in ``dv/known_failures.txt`` that fails or wrote no data is named with
the listed reason and left out, and does not fail the report.

What is counted
---------------

Verilator places a line point on every block and case arm, and a branch point
on each arm of every ``if`` and conditional operator. The line figure counts
source lines, each covered when a point spanning it was hit. The branch figure
counts branch points. Case arms are counted as lines, not as branches.

Cover points are concurrent ``cover property`` statements. The cluster's points
are in ``dv/coverage/alp_cov_cluster.sv``, bound into the cluster top, so no RTL
file changes for them. The mesh interface and the router declare their own
points in their RTL. The simulator merges the points of one statement in a
generate loop into a single point, so each cluster cover statement stands
alone, and a mesh interface point is hit when any of its VCs hits it. Like the
line and branch points, a cover point is folded over every instance of its
module, in the cluster and in a unit testbench.

Package functions are measured in the cluster build and in the mesh interface
testbench. Verilator removes a package whose functions are all inlined, together
with the points of those functions, so both builds keep the package parameters
public (``--public-params``), which keeps the package. The directed slice
testbench, built with every signal public, also reports them.

Builds and runs
---------------

.. list-table:: Coverage builds
   :header-rows: 1

   * - testbench
     - configuration
     - runs
   * - thread unit and quad (``test-thread``)
     - full package
     - every program of the thread suite on seeds 1 and 2, the quad programs
   * - multiplier, PMP and CSR file (``test-csr``)
     - full package
     - one run each
   * - quad FPU (``test-fpu``)
     - full package
     - the generated vectors of seed 1
   * - data cache slice, random and directed (``test-slice``,
       ``test-slice-directed``)
     - full package
     - the 17 random seeds, the CBO order run, the directed cases
   * - cache switch and instruction cache (``test-switch``, ``test-icache``)
     - full and reduced switch, 8- and 4-port cache
     - seeds 7 and 21
   * - mesh interface (``test-meshif``)
     - full and reduced package
     - seeds 3 and 11
   * - router alone and in a mesh of routers (``test-router``)
     - full package
     - seeds 3, 11 and 29
   * - block engine (``test-block``)
     - full package
     - seeds 3 and 11
   * - memory, control and barrier units (``test-mem``, ``test-ctrl``,
       ``test-barrier``)
     - as in their fragment
     - one seed each
   * - cluster with the top-level harness (``test-top``)
     - reduced build
     - every test of ``TOP_TESTS`` on the reduced build, including the tests
       that other fragments add

The counters double the run time of a top-level test, so only the reduced
cluster carries them (``TOP_COV_BUILDS``, by default ``reduced``). The tests on
the full build and the instruction-set runs run once on the plain full model
and write no data. The programs, corner cases and reset and mesh scenarios of
the full build whose lines the coverage needs also run on the reduced build as
tests of their own (``top-stream-reduced``, ``top-corner-hitmiss-reduced``,
``top-mesh_inject-reduced`` and so on), leaving out the defect, slice-register
and tag-parity corners, which need memory or slices that the reduced build
lacks. The pass and fail results of ``test-top`` and the coverage data come
from the same runs, and the target figures from the full-build runs.
``TOP_COV_BUILDS="full reduced"`` instruments both models. The mesh scenarios place their scratch areas (incoming
traffic, injected packets and line writes, poisoned load results) in the upper
quarter of local memory and scale them with ``MEM_SIZE``, and the words that
the mesh program keeps in the neighbor clusters lie below 24 KB, so the same
scenarios run on both builds. With a bank removed the reduced build has 16 KB,
so ``top-e2e-defect-reduced`` runs a build of ``e2e`` with the four stacks of
the quad that remains. The block scenarios read ``MEM_SIZE`` and keep their
local blocks between 4 KB and 18 KB when it is below 128 KB, and mark the top
bank of the build defective for their ``MEM_SIZE`` check.

The mesh scenarios inject packets with a bad header parity, a bad return
parity, an unknown kind, the undeliverable bit set, a destination behind a down
link, and line writes that are poisoned, bad or cut by a link going down. Each
checks the outcome: the packet is dropped and counted in ``ERR_MESH``, an error
response is sent where the return parity is good, and the memory is left
unwritten. The package's parity functions are reached through these runs.

The 2 x 2 top is not built for coverage, because its instrumented model
compiled for over half an hour in one compiler process. The barrier tree,
which is all that it adds to a cluster, is measured through the tree
testbench of ``test-barrier``. Each suite keeps its logs beside its own
build. The report writes the merged file, an annotated copy of every source
(``annotated/``), the list of every missed point (``uncovered.txt``) and the
figures (``coverage.txt``) to ``build/coverage/``, and in CI to
``build/ci/coverage/coverage/``.

Run time
--------

An instrumented build is built once and its runs are the suite's only runs,
so coverage adds the counters' cost to each run and no run of its own. The
start-up code of the instrumented cluster models is compiled at ``-O0``,
because the function that declares the coverage points holds one statement
per point. The compiler had not finished it after twelve minutes of
processor time at ``-O1``, and took 20 seconds at ``-O0``. ``make coverage``
runs the suites ``COV_JOBS`` at a time, by default as many as the machine has
cores.

Exclusions
----------

``dv/coverage/exclusions.txt`` lists code that no stimulus can reach, one rule
a line with its reason. A rule names a file (a glob), the kind of point, and a
regular expression searched in the point's source line and the line after it,
or a block from one pattern to another. A rule that matches nothing is
reported so that stale rules are removed. Excluded are the default arms of
state machines whose cases list every state of a reset state register, and
simulation-only checking logic between ```ifndef SYNTHESIS`` and ```endif``,
and the constant function that builds the SECDED columns at elaboration.
Reachable code is never excluded, however hard it is to reach.

Home slice of incoming requests
-------------------------------

The package function ``home_slice`` places every request that the mesh interface
takes in, and the cluster cover points also call it on the threads' requests.
Its arms are counted as lines. The mesh interface evaluates it on the flit at
its ejection port whether or not it is valid, so a hit arm does not show by
itself that a request of that class was placed. The mesh interface testbench
therefore counts the requests it sends by placement class, checks that each
leaves toward the slice that its tag and line select, and fails unless every
class was placed. The private tag is refused at the mesh interface, so its arm
is reached only by refused requests and by other flits. The mesh neighbor models
of the top-level harness send their requests with the all-slices tag only, and
the top-level counts mix the calls of the cover points with those of the mesh
interface.

The arms were measured with ``make test-meshif`` (both builds, seeds 3 and 11)
and the five mesh tests of the reduced cluster (``top-mesh_remote-reduced``,
``top-mesh_inject-reduced``, ``top-mesh_reset_cluster-reduced``,
``top-mesh_reset_fabric-reduced`` and ``top-mesh_forward-reduced``), every run
passing. All 11 lines of the function were hit.

.. list-table:: Hits of the ``home_slice`` arms
   :header-rows: 1

   * - tag
     - arm
     - mesh interface testbench, 4 runs
     - top-level mesh tests, 5 runs
     - requests placed per testbench run
   * - ``00000``
     - own quad
     - 4,636
     - 26,431
     - none (refused)
   * - ``00001``
     - all slices
     - 952
     - 19,534
     - 10 to 31
   * - ``0001x``
     - one of four
     - 2,110
     - 7
     - 43 to 56
   * - ``001xx``
     - one of a pair
     - 6,398
     - 4,383
     - 85 to 101
   * - ``01xxx``, ``1xxxx``
     - named slice, or reserved (refused)
     - 31,806
     - 2,571
     - 181 to 208

Cover points
------------

.. list-table:: Cluster cover points
   :header-rows: 1

   * - cover point
     - condition
   * - ``every_thread``
     - every thread of the build has had a request accepted since reset
   * - ``kill``, ``thread_stalled``
     - a request killed after launch by its PMP fault, a request held by
       the switch
   * - ``kill_store_other_slice``, ``kill_store_ctrl``
     - a store killed in the cycle after its launch, whose home slice is
       not the thread's own quad's (tag class and line, before
       substitution), or whose space is the control block
   * - ``op_*``
     - an accepted request of each memory operation (load, store, LR, SC,
       AMO, cbo.clean, cbo.flush, cbo.inval)
   * - ``amo_*``
     - each of the nine AMO operations
   * - ``space_*``
     - each request space (memory, scratchpad, slice register, control
       block, remote cluster)
   * - ``load_*``, ``store_*``
     - each access size of loads and of stores
   * - ``load_b_at<n>``, ``load_h_at<n>``, ``store_b_at<n>``,
       ``store_h_at<n>``
     - a byte access at each of the eight positions of a word, and a
       halfword access at each of the four aligned positions
   * - ``partition_raise``, ``partition_lower``
     - a ``PARTITION`` write from a thread with k above 0, and with k = 0
   * - ``place_*``
     - each placement class of a memory request (private, all slices, one
       of four, one of a pair, one named slice)
   * - ``load_poison``, ``load_err``, ``ack_err``, ``late_poison``
     - a poisoned load response, an error response to a load and to a
       store, a poisoned late load result
   * - ``late_load``
     - a load result written through the late port
   * - ``slice_backpressure``, ``mreq_backpressure``
     - a slice or a memory requester holding a request that is not taken
   * - ``mreq_slices``, ``mreq_icaches``, ``mreq_window``
     - every slice, every instruction cache and the memory window have
       reached the banks
   * - ``bank_read``, ``bank_write_ack``, ``mem_ready``
     - a bank read, a bank write acknowledgment, the end of the bank
       initialization sweep
   * - ``bar<k>_current_rise`` and ``_fall``, ``bar<k>_next_rise`` and
       ``_fall``
     - each phase bit of each barrier rising at a first arrival and falling
       at release
   * - ``bar<k>_scoped_release``
     - barrier k releases phase 0 while its ``BAR_SCOPE`` bit is set, as the
       host last wrote it through AXI4-Lite
   * - ``err_corrected``, ``err_uncorrected``, ``err_tag``
     - each class of error report into the counters
   * - ``tick``
     - a remote-timeout tick
   * - ``hpm_*``
     - each of the 15 counter events on ``i_hpm_events`` of a thread's CSR file
       (``alp_cov_hpm``, bound into ``alp_thread_csr``), whether or not a counter
       selects it
   * - ``hpm_miss_and_load``, ``hpm_miss_and_stall``
     - a missed answer taken in the cycle in which a load retires, and in a cycle
       in which ID stalls on a load

The trace's points are in ``dv/coverage/alp_cov_trace.sv``, bound into the cluster top
beside the others. They watch the AXI4-Lite port alone: the records that the host reads
through ``TRACE_DATA_HI`` (matched to their addresses in order), the ``TRACE_STATUS``,
``TRACE_LOST`` and ``IRQ_STATUS`` values it reads, and its writes of ``TRACE_CTRL`` and
``TRACE_MASK``. Records that a thread reads are not seen.

.. list-table:: Trace cover points
   :header-rows: 1

   * - cover point
     - condition
   * - ``trace_branch``, ``trace_trap``, ``trace_handler``, ``trace_mret``,
       ``trace_seq``, ``trace_close``, ``trace_time``
     - a record of each kind read by the host
   * - ``trace_handler_irq``
     - a ``HANDLER`` record of an interrupt
   * - ``trace_sync_enable``, ``trace_sync_start``, ``trace_sync_lost``
     - a ``SYNC`` record with count 0, 1 and 2
   * - ``trace_drop_wrap``, ``trace_stall_wrap``, ``trace_drop_stop``,
       ``trace_stall_stop``
     - tracing enabled in each of the four modes
   * - ``trace_mode_change``, ``trace_mask_change``
     - a ``TRACE_CTRL`` or ``TRACE_MASK`` write while tracing is enabled
   * - ``trace_active``, ``trace_full``, ``trace_stopped``, ``trace_wrapped``
     - each ``TRACE_STATUS`` flag read as set
   * - ``trace_lost``, ``trace_irq_full``, ``trace_irq_stopped``
     - ``TRACE_LOST`` read above 0, and each trace bit of ``IRQ_STATUS`` read as set

The reduced-build runs of ``make test-top-trace`` are meant to hit every trace point:
``top-trace_edge`` the wrap and stop modes, the flags, ``SEQ``, ``TIME`` and the drop-mode
stop, ``top-trace_drop-reduced`` the lost records, ``top-trace_modes`` the changes while
tracing and ``SYNC`` count 0, and ``top-trace_traps-reduced`` the trap records. They have
not been measured yet, because the trace unit had not been merged.

.. list-table:: Mesh cover points
   :header-rows: 1

   * - module
     - cover points
   * - ``alp_mesh_if_rx_req``
     - a request dropped for its header parity, its return parity, its
       destination, its kind, the undeliverable bit, an error tail of a line
       write, and a stray data flit, a request refused with an error
       response, a request held because the remote request table is full, and
       a request caught in its buffer by a cluster reset and answered with an
       error after it
   * - ``alp_mesh_if_rx_rsp``
     - a response dropped for its header parity, its return parity, its
       destination, its kind, the undeliverable bit, a missing tail, a stray
       data flit, a run other than the current one, and a run that owes no
       answer
   * - ``alp_router_input``
     - a flit that arrives on a link port while its link-up is low, which is
       dropped. The late-sender phase of the router testbench hits it after
       one-cycle resets

The slice's replay-queue passes have cover points of their own in ``alp_cov_slice``, bound
into the slice in the coverage build of ``make test-slice-directed``, whose stream and pass
tests hit them.

.. list-table:: Slice cover points
   :header-rows: 1

   * - cover point
     - event
   * - ``c_rq_follower_issued``
     - a replay-queue retry issued behind one in flight
   * - ``c_rq_stale_dropped``
     - a stale retry dropped in S2
   * - ``c_rq_pass_empties_full_queue``
     - a pass that started on a full queue pops its last entry
   * - ``c_rq_fail_inside_pass``
     - a retry that fails behind a successful one of its pass, with another in flight
   * - ``c_mshr_drained_hit``
     - a request that hits its line in the cycle in which its MSHR is released

Measured figures
----------------

The figures below are from the ``coverage`` job of ``.ci/run`` on commit fc082f0, which merged
the data of every suite that runs on the instrumented models: the unit testbenches, the trace
unit testbench and the top-level suites on the reduced build. Every unit is at 94% or more,
and all 170 cover points were hit. 19 line points and
20 branch points are excluded, each with its reason in ``dv/coverage/exclusions.txt``.

.. list-table:: Line and branch coverage (``make coverage``)
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - barrier
     - 32 of 32 (100.0%)
     - 36 of 36 (100.0%)
   * - block
     - 179 of 179 (100.0%)
     - 148 of 148 (100.0%)
   * - common
     - 38 of 38 (100.0%)
     - 34 of 34 (100.0%)
   * - ctrl
     - 285 of 285 (100.0%)
     - 210 of 214 (98.1%)
   * - fpu
     - 571 of 573 (99.7%)
     - 213 of 214 (99.5%)
   * - icache
     - 92 of 92 (100.0%)
     - 78 of 78 (100.0%)
   * - mem
     - 43 of 43 (100.0%)
     - 34 of 34 (100.0%)
   * - mesh
     - 404 of 404 (100.0%)
     - 166 of 170 (97.6%)
   * - pkg
     - 21 of 21 (100.0%)
     - none
   * - slice
     - 515 of 518 (99.4%)
     - 344 of 344 (100.0%)
   * - switch
     - 100 of 100 (100.0%)
     - 49 of 52 (94.2%)
   * - thread
     - 1,199 of 1,199 (100.0%)
     - 460 of 462 (99.6%)
   * - trace
     - 110 of 114 (96.5%)
     - 86 of 86 (100.0%)
   * - total
     - 3,589 of 3,598 (99.7%)
     - 1,858 of 1,872 (99.3%)
