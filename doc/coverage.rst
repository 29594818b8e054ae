Coverage
========

Line, branch and cover-point coverage is measured by Verilator on the same
testbenches that ``make test`` runs. ``make coverage`` builds each testbench a
second time with ``--coverage-line --coverage-user``, from the source lists and
options of its own make fragment, runs it with the same programs, seeds and
plusargs, and writes one data file per run. ``dv/coverage/alp_cov_report.py``
merges the files with ``verilator_coverage``, folds every instance of a module
onto its source file and reports the RTL under ``rtl/`` without the macro
models. The target is not part of ``make test``.

The goal is 90% of the lines and 90% of the branches, for every unit and in
total, and every cover point hit. A figure below the goal is printed as MISSED
with its value and the target then exits non-zero. So does a run that wrote no
data. A run that fails its own checks is named and left out of the merge,
because what it exercised was not shown to work.

What is counted
---------------

Verilator places a line point on every block and case arm, and a branch point
on each arm of every ``if`` and conditional operator. The line figure counts
source lines, each covered when a point spanning it was hit. The branch figure
counts branch points. Case arms are counted as lines, not as branches.

Cover points are concurrent ``cover property`` statements in
``dv/coverage/alp_cov_cluster.sv``, bound into the cluster top, so no RTL file
changes for them. Each cover statement stands alone, because the simulator
merges the points of one statement in a generate loop into a single point.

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
     - the 17 random seeds, the directed cases
   * - cache switch and instruction cache (``test-switch``, ``test-icache``)
     - full and reduced switch, 8- and 4-port cache
     - seeds 7 and 21
   * - memory, control and barrier units (``test-mem``, ``test-ctrl``,
       ``test-barrier``)
     - as in their fragment
     - one seed each
   * - cluster with the top-level harness
     - reduced build
     - ``e2e`` plain and with a bank and a quad removed, ``stream``,
       ``atomics``, ``barrier``, ``latency``, cluster and fabric reset, and
       the corner programs ``hitmiss``, ``repart``, ``lrsc``, ``barscope``,
       ``poison``, ``pmp``, ``subword``, ``cbo``, ``remote`` and ``icache``

The full cluster and the 2 x 2 top are not built for coverage. The full
cluster's build alone takes longer than the whole reduced run, and the
instrumented 2 x 2 model compiled for over half an hour in one compiler process.
The barrier tree, which is all that the 2 x 2 top adds, is measured through the
tree testbench of ``test-barrier``. Logic that only exists at full size (eight
quads, eight slices, eight banks) is measured by the unit testbenches, which
are built at full size. Data files, logs, the merged file, an annotated copy of
every source (``annotated/``) and the list of every missed point
(``uncovered.txt``) are written to ``build/coverage/``.

Exclusions
----------

``dv/coverage/exclusions.txt`` lists code that no stimulus can reach, one rule
a line with its reason. A rule names a file (a glob), the kind of point, and a
regular expression searched in the point's source line and the line after it,
or a block from one pattern to another. A rule that matches nothing is
reported so that stale rules are removed. Excluded are the default arms of
state machines whose cases list every state of a reset state register, and
simulation-only checking logic between ```ifndef SYNTHESIS`` and ```endif``,
the constant function that builds the SECDED columns at elaboration, and a
package function that no module calls.
Reachable code is never excluded, however hard it is to reach.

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

Measured figures
----------------

The line and branch figures below are from the last complete ``make coverage``, taken before
the mesh interface, router and block engine were added to the RTL, so those units are not in
the table. Runs that failed their own checks were left out of the merge, and adding them with
``--count-failing`` changed no figure. The 2 x 2 top is not part of the measurement.

.. list-table:: Line and branch coverage (``make coverage``)
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - barrier
     - 40 of 40 (100.0%)
     - 40 of 40 (100.0%)
   * - common
     - 30 of 30 (100.0%)
     - 34 of 34 (100.0%)
   * - ctrl
     - 237 of 237 (100.0%)
     - 182 of 186 (97.8%)
   * - fpu
     - 516 of 516 (100.0%)
     - 190 of 190 (100.0%)
   * - icache
     - 81 of 81 (100.0%)
     - 66 of 66 (100.0%)
   * - mem
     - 38 of 38 (100.0%)
     - 32 of 32 (100.0%)
   * - pkg
     - 4 of 4 (100.0%)
     - none
   * - slice
     - 504 of 507 (99.4%)
     - 328 of 328 (100.0%)
   * - switch
     - 95 of 95 (100.0%)
     - 51 of 54 (94.4%)
   * - thread
     - 994 of 994 (100.0%)
     - 332 of 332 (100.0%)
   * - total
     - 2,539 of 2,542 (99.9%)
     - 1,255 of 1,262 (99.4%)

The cover points were measured again after the corner programs and the new points were
added, on the reduced cluster alone: its coverage build, the 16 cluster runs of the table
Coverage builds (``e2e`` with a bank and a quad removed and ``stream`` failed their own checks
and were left out), merged by ``alp_cov_report.py``. Every one of the 103 cluster cover points
was hit. The report missed 14 further points, which the mesh interface declares in its own RTL
and which only the mesh scenarios reach, and these scenarios are not among the coverage runs. A
complete ``make coverage`` with the unit testbenches was not run after these changes, because
it could not finish on the shared build machine in the time available. The line and branch
targets are therefore unconfirmed for the new RTL, and so is whether a unit testbench reaches
the 14 mesh interface points.

Note that Verilator's points are coarse. A block that was entered counts all
its lines, continuous assignments carry no points, and expression and toggle
coverage are not measured, so these figures are not comparable with statement
coverage from other simulators.
