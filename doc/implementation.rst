Implementation
==============

The cluster is implemented in the ASAP7 predictive PDK with one 400 MHz clock (2.5 ns)
for the cluster, the mesh links and both AXI ports. Synthesis maps the RTL to the RVT
standard cells of the slow corner and maps every array of more than 4,096 bits, through
the RAM wrappers, to the platform's ``fakeram7`` and ``fakeregfile`` macros. Layout runs
the stock OpenROAD-flow-scripts on the reduced build. Which tool runs each step, and its
version, is listed in ``tools/README.rst``.

Flow
----

========================= ================================================================
Target                    Step
========================= ================================================================
``make elab``             Elaboration of both builds, refusing latches, combinational
                          loops, undriven and multiply driven nets
``make synth-unit``       Synthesis of one module with the full configuration
                          (``UNIT=alp_slice``); ``make synth-units`` runs all of them
``make synth``            Synthesis of the full cluster
``make synth-reduced``    Synthesis of the reduced cluster, the netlist for layout
``make pnr``              Floorplan, placement, clock tree, routing, final reports and the
                          check of the figures of the reduced cluster
``make equiv-unit``       Equivalence of one unit's netlist with its RTL
                          (``EQ_UNIT``, default ``alp_ctrl``)
``make equiv-reduced``    Equivalence of the whole reduced cluster's routed netlist with
                          its RTL (``EQ_NETLIST`` names another netlist)
``make gls``              The netlists of the control block and of the reduced cluster
                          simulated from an unknown state through reset, the cluster also
                          through a program on all of its threads
========================= ================================================================

None of these targets is part of ``make test``. Results are written below
``$(BUILD)`` and are never committed.

Constraints
-----------

``syn/alp_cluster.sdc`` serves every synthesis run and the layout. Times are in
picoseconds.

=============================== ============================================================
Constraint                      Value
=============================== ============================================================
Clock ``core_clk`` on ``i_clk`` 2,500 ps, 50 ps uncertainty
Input delay                     750 ps maximum, 125 ps minimum (30% and 5% of the period)
Output delay                    750 ps maximum, 125 ps minimum
Output load                     5 fF
False paths                     From ``i_rst_n`` and ``i_axi_rst_n``
=============================== ============================================================

The port delays are applied to every port, so a combinational path from an input to an
output has 950 ps. The same file is used when a unit is synthesized alone, so each unit's
ports get the same budget as the cluster's. Only the resets that exist on the module are
named, so a unit with the core reset alone reads the file without warnings.

Both resets are held for many cycles and reach their flip-flops through an unbuffered net
until placement builds a tree for them, so they are not timed as single-cycle paths. This
is the only timing exception.

Synthesis
---------

Synthesis bars the cells that the platform's layout flow bars (the smallest drive
strengths, scan flip-flops and integrated clock gates), inserts the flow's tie cells and
port buffers, and keeps every register in its written polarity so that the equivalence
check can pair states. The macro simulation models are never read, so each macro is a
library cell with its own timing.

The full cluster has eight identical quads and eight identical slices. Synthesis keeps
``alp_quad`` and ``alp_slice`` as modules and builds each of them once, for the tightest
of its eight places, which bounds the memory of the run. The reduced cluster is
synthesized flat, as layout wants it.

Slack is taken from the synthesis estimate of the layout, which buffers wide nets and
models the clock tree. The ideal-clock report of the same run leaves wide nets unbuffered
and therefore shows slacks of up to -1.7 ns on nets with 40 or more loads that layout
repairs. It is used to name paths, not to judge them.

Reduced layout build
--------------------

The reduced build (``rtl/alp_cluster_reduced.f``) has two quads, two slices, one
instruction cache and two 16 KB banks. It is synthesized from the same RTL and SDC as the
full cluster. Its netlist and the SDC are handed to the flow as the results of the flow's
own synthesis step, and ``syn/pnr/config.mk`` sets the layout.

==================================== ======================================================
Setting                              Value
==================================== ======================================================
Platform                             ``asap7``, RVT cells
Corners                              ``WC`` (setup, 0.63 V, 100 C) and ``BC`` (hold,
                                     0.77 V, 25 C)
Macros                               ``fakeram7_256x256`` (banks), ``fakeram7_128x64``
                                     (instruction cache), ``fakeregfile_128x64`` (slice
                                     data ways)
Core utilization, placement density  40%, 0.55
Core margin                          4 um
Macro halo                           12 um by 4 um, with the cell rows cut back to it
Port pins                            none on the left edge or on the lowest 160 um of the
                                     right edge
Macros without GDS                   ``fake.*``
==================================== ======================================================

Every macro of the reduced build has all of its signal pins on its left edge in the R0
orientation, on M4 at a pitch of 0.144 um. The macro placer gives each macro the 12 um
halo on its pin side and keeps the others narrow, and the cell rows are cut back to the
halo, so that the channel beside the pins holds wires only.
Setup and hold are both checked at both corners.

After the final step a hook (``syn/pnr/signoff_report.tcl``) writes the worst setup and
hold slack of each corner, the count of signal nets with and without wire, a design-rule
check of the final layout, the die, the cell and macro areas and the core utilization.
``make pnr`` ends with ``syn/check_pnr.py``, which reads that report and the router's own
violation report, prints the figures and fails if one misses its goal or if a figure is
missing or a line is not understood. The goals are every signal net routed, no violation
in either report, and no negative setup or hold slack at either corner.

Results
-------

The cluster and unit tables below were taken on the RTL of this release, after the FPU's
integer divider became non-restoring, its divide and square-root unit began to preload the
operands of each step, the float-to-integer increment moved into a stage of its own and the
thread's register for a passed-through load answer began to load in every cycle. The table of
latest paths further below names the run behind each row, and some rows are from the release
before. The unit equivalence results and the gate-level run of the control block further
below were taken on earlier RTL and were not repeated. The layout, the whole-cluster proof and
the gate-level runs of the reduced cluster name the RTL they were taken on.

.. list-table:: Unit synthesis at 2.5 ns, full configuration (``make synth-units``,
   current RTL)
   :header-rows: 1

   * - Module
     - Cells
     - Registers
     - Area (um2)
     - Slack (ps)
   * - ``alp_thread``
     - 52,702
     - 8,622
     - 7,503
     - 75
   * - ``alp_quad``
     - 255,190
     - 41,906
     - 36,075
     - -37
   * - ``alp_fpu``
     - 37,299
     - 7,418
     - 5,464
     - 26
   * - ``alp_icache``
     - 33,927
     - 7,094
     - 18,546
     - 58
   * - ``alp_cache_switch``
     - 204,253
     - 52,102
     - 30,442
     - 15
   * - ``alp_slice``
     - 99,717
     - 23,576
     - 25,492
     - 58
   * - ``alp_bank``
     - 1,951
     - 335
     - 107,580
     - 662
   * - ``alp_mem_switch``
     - 110,494
     - 22,657
     - 16,026
     - 10
   * - ``alp_barrier``
     - 1,956
     - 520
     - 287
     - 305
   * - ``alp_ctrl``
     - 9,808
     - 2,309
     - 1,388
     - 20

Area includes the macros. Synthesis trades any spare time for area, so a small positive
slack alone does not mark a deep path. The quad misses in the FPU's integer divider
(``u_idiv.divisor_r`` to ``u_idiv.quot_r[0]``), the path that also limits the full cluster.

.. list-table:: Full cluster (``make synth``, current RTL)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 3,347,697
   * - Registers
     - 647,325
   * - Area
     - 1,481,597 um2
   * - Macros
     - 256 ``fakeram7_2048x39`` (banks), 160 ``fakeram7_128x64`` (instruction caches),
       320 ``fakeregfile_128x64`` (slice data ways), 736 in all
   * - Run
     - 1,496 s of processor time with 4 threads, 8.2 GB peak
   * - Worst slack
     - -51 ps by the layout estimate, one step of the FPU's integer divider in one quad
       (``u_idiv.part_r[65]`` to ``u_idiv.quot_r[0]``). The release before missed by 80 ps
       on the same divider in its restoring form

The quad and the slice are each built once for their eight places and get an estimated
share of the period at their ports, so a path that crosses their borders can be shorter when
built flat. The quad's own path list puts the divider step at +10 ps, and the whole-design
figure, which times it with longer wires and less repair, at -51 ps. The divider's add and
subtract are written apart, but synthesis shares one adder between them behind an XOR on
the divisor. In the same run the load answer of the own quad reaches the quad border
2,324 ps after the clock and is written into its load slot with 16 ps to spare. The path list
of the whole design also gives -32 ps to the response valid of the memory switch at the
slice border, a path of two cells between two budgets.

.. list-table:: Reduced cluster synthesis (``make synth-reduced``, current RTL)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 880,039
   * - Registers
     - 174,212
   * - Area
     - 184,135 um2
   * - Macros
     - 8 ``fakeram7_256x256``, 40 ``fakeram7_128x64``, 80 ``fakeregfile_128x64``
   * - Run
     - 564 s of processor time with 4 threads, 3.7 GB peak
   * - Worst slack
     - +53 ps by the layout estimate, the first partial products of a thread's multiplier
       (``ex_source_r`` to ``u_mul.part_r``). The release before missed by 20 ps on the FPU's
       float-to-integer rounding (``u_pipe.ctl_2_r`` to ``u_f2i.rounded_r``), whose increment
       now has a stage of its own

The worst slack of each build is the estimate for the design as a whole, and the path list
of the same estimate gives each path its own slack. The whole-design figure also counts three
nets with many register loads (64 on the slice substitution map of the threads), whose
buffers are left to layout.

The paths below are the latest of the cluster builds. Most cross unit borders, so no unit
run shows them whole. Slacks are from the path list, except where the whole-design figure is
named, and rows measured on the release before say so.

.. list-table:: Latest cluster paths at 2.5 ns
   :header-rows: 1

   * - From
     - To
     - Logic
     - Slack (ps)
   * - ``u_thread.u_csr.pmp_addr_r``
     - ``u_icache.g_way[7].u_tag`` read register
     - PMP match of the block to fetch, the fetch request on ``o_fetch_valid``, the quad
       border, the I-cache port request, the round-robin grant over eight ports, the
       address select and the read of the 64-entry tag array
     - -137 whole design (``make synth``, release before, before the loop-end marking)
   * - ``u_thread.wb_cause_r``
     - ``u_thread.u_fetch.pc_r``
     - Vector offset from the cause, the 62-bit add to the ``mtvec`` base as a carry
       chain, and the redirect select into the pc, 47 cells
     - -104 whole design, +29 path list (``make synth-reduced``, release before)
   * - ``u_slice.s2_op_r``
     - ``u_thread.ex_value_r``
     - Slice S2 select and correction, switch response return, thread result bypass,
       36 cells
     - +28 (``make synth-reduced``), -231 whole design (``make synth``), both release before
   * - ``i_lrsp`` of the quad (answer of slice S2)
     - ``u_thread.u_late.data_r``
     - Data select by answer port and extension into the load slot; the answer reaches
       the quad border 2,324 ps after the clock
     - +16 quad path list (``make synth``)
   * - ``u_fpu.u_idiv.part_r[65]``
     - ``u_fpu.u_idiv.quot_r[0]``
     - One step of the non-restoring integer divider, a 66-bit add or subtract chosen by
       the sign of the partial remainder
     - +10 quad path list, -51 whole design (``make synth``)
   * - ``u_thread.ex_source_r``
     - ``u_thread.u_mul.part_r``
     - Operand bypass select and the first 16 by 16 partial products, 43 cells
     - +53 (``make synth-reduced``)
   * - ``u_thread.mem_addr_r``, ``u_thread.mem_insn_r``
     - ``u_slice.s1_op_r``, read address of the slice data ways
     - Placement and launch on the local path, then the entry select of the slice;
       the request valid reaches the slice port 1,762 ps after the clock
     - +14 (``make synth``, release before)

Equivalence and gate-level simulation
-------------------------------------

Each unit netlist is compared with a reference built from its RTL. Registers may be
merged or moved, and an unknown value of the reference must be matched by the netlist
whatever it holds. Macros are compared at their pins.

.. list-table:: Equivalence of unit netlists (``make equiv-unit EQ_UNIT=<module>``)
   :header-rows: 1

   * - Module
     - Result
     - Run time
   * - ``alp_barrier``
     - equivalent
     - 5 s
   * - ``alp_ctrl``
     - equivalent
     - 16 s
   * - ``alp_fpu``
     - equivalent
     - 2 min
   * - ``alp_slice``
     - equivalent
     - 4 min
   * - ``alp_thread``
     - equivalent
     - 2 min

Run times include the synthesis of the unit.

``make equiv-reduced`` proves the whole reduced cluster in one job, with the settings of
``make equiv-unit``, the stages of ``make synth-reduced`` as hints and a budget of 5,400 s
of wall time and 8 GB of memory. A job that ends without an answer fails. The job takes
the routed netlist of ``make pnr`` unless ``EQ_NETLIST`` names another. The layout has not
finished, so the job was run on the synthesized netlist alone.

.. list-table:: Equivalence of the reduced cluster (``make equiv-reduced``, RTL of commit 780949e)
   :header-rows: 1

   * - Netlist
     - Result
     - Run time
   * - Synthesized (``make synth-reduced``), ``EQ_RSS_GB=6``
     - no answer, a failure
     - 5,400 s
   * - Routed
     - not run, the layout has not finished
     -

The proof ran out of its wall-time budget. The check did not use the stages of the
synthesis as hints, because it found them too large, so the search had to pair the whole
cluster on its own. The next step is to prove the cluster unit by unit, with each unit's
stages as hints, on a netlist that keeps the hierarchy of the units.

``make gls`` runs two synthesized netlists in the simulator with the ASAP7 cell models and
no timing, every flip-flop starting unknown.

``make gls-ctrl`` holds every input of ``alp_ctrl`` at its idle value and holds reset for
16 clocks. For 64 clocks after reset every control output (ready, valid, the thread start
and stop lines, the barrier controls, the defect map, the memory size and the interrupt)
must be known. The netlist passes. With reset never asserted the same testbench fails,
because the control registers stay unknown.

``make gls-cluster`` runs the netlist of ``make synth-reduced`` in
``syn/gls/alp_cluster_gls_tb.sv``. Both resets are held for 16 clocks, and the AXI4 master
port and the mesh and barrier links are held idle throughout. Over AXI4-Lite the testbench
then reads ``ID`` and ``CONFIG``, waits for ``MEM_STATUS`` and checks ``MEM_SIZE``, writes
the program image through the memory window and reads both ends of it back, sets
``BOOT_PC`` and ``BAR_PRESET`` and starts all eight threads. It polls the mailboxes until
every thread has passed, stops the threads and compares the words that
``dv/scripts/alp_expect.py --config reduced`` expects of the program with what the memory
window returns. The program is ``dv/tests/cases/atomics.c``, in which every thread waits
at a barrier and then applies eight rounds of each AMO and an LR/SC increment to shared
counters. From the first clock after reset to the end of the run, every control output
must be known: the valid and ready signals of both AXI ports, mesh valid, credit and
link-up, barrier link-up and ``o_irq``. A request on the AXI4 master port fails the run,
because the program does not use it. ``make gls-cluster-rtl`` runs the same testbench on
the RTL.

.. list-table:: Gate-level runs of the reduced cluster
   :header-rows: 1

   * - Run
     - Result
     - Cycles
   * - ``make gls-cluster``, synthesized netlist, RTL of commit 2fce603
     - pass, 8 threads, 31 words compared, control outputs known in every cycle after
       reset
     - 28,815 after reset, of which 8,380 from the start of the threads to the last pass
   * - ``make gls-cluster``, synthesized netlist, RTL of commit 780949e
     - pass
     - the same
   * - ``make gls-cluster-rtl``, RTL of commit 780949e
     - pass
     - the same

A netlist run took 8 to 13 minutes on a loaded machine. A run with one expected word changed
fails on that word, and a run of the RTL with both resets never asserted reports unknown
control outputs from the first cycle on.

Layout of the reduced cluster
-----------------------------

The first two layout runs, on the RTL of the release before, left 13,188 and then 4,634
router violations with unrouted nets, first with a 2 um and then with a 10 um horizontal
halo. The violations lay along the register-file macros and at the left die edge. The
placement of the run on this release shows two causes. The macro placer sets the 80
register-file macros in columns along the left die edge, each with its pin side facing
the back of its neighbour, and the I-cache macros along the foot of the die. The pin
placer then put 1,292 of the 1,832 port pins on the left edge, where they sit on M4
behind the macro columns, and M4 is the layer that every macro blocks. In the current
settings no port pin is placed on the left edge or on the lowest 160 um of the right
edge, the cell rows are cut back to the 12 um halo so that the channel on each pin side
holds wires only, and the core utilization is 40%. With these settings the placer's
routing estimate put the fullest 1% of the die at 1.01 times its capacity and the fullest
5% at 0.86 (horizontal) and 0.81 (vertical).

.. list-table:: Reduced cluster layout (``make pnr``, RTL of commit 780949e)
   :header-rows: 1

   * - Figure
     - Value
   * - Die
     - 689 um by 689 um
   * - Instances at floorplan
     - 878,194
   * - Core utilization after placement
     - 41.9%
   * - Worst setup slack after placement
     - -164 ps
   * - Worst setup slack after the clock tree and its repair
     - +55 ps, 7,693 buffers inserted
   * - Endpoints under the hold margin after the clock tree
     - 156,272 with a 20 ps margin, worst -526 ps

The run did not reach global routing. It was started three times, because the first two
starts were ended at floorplan by a shortage of memory on the shared machine, and it was
stopped during the hold repair after the clock tree. No routed figure is given, and the
design-rule count of the new placement, the fast-corner hold slack and the routed
equivalence check are still open. ``make pnr`` fails its check until a run finishes
clean. The slacks above are those of the stage's own report, the worst over both corners.

The run brought out two faults of the settings that the next run must avoid. A hold
margin of 20 ps put 156,272 endpoints under the margin once the clock tree was built, by
12.5 ps on average, and the repair had inserted 27,714 buffers and was still running when
the run was stopped. The margin is now 0, as in the flow's default. The worst hold paths
start at input ports, such as ``i_bar_up`` into ``u_barrier_tree.up_last_r``, a register
that takes the port directly. The port delays of the SDC are given
against ``core_clk`` at the port, while the registers see the clock after the tree, so
every input path to a register misses hold by about the tree's insertion delay less the
minimum input delay. Such paths are padded by the hold repair. Giving the port delays
against a virtual clock whose latency follows the tree would avoid the padding, and is
left for the next run.
