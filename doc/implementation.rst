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

The unit and cluster tables below were taken on the RTL of commit 8aae4d2. Since the earlier
runs of this release, the FPU's integer divider has become a radix-2 SRT divider with a
carry-save partial remainder (commit 05d2a53), the FPU forms both rounded sums before the
rounding decision (78bbe17), the PMP check finds the don't-care bits of a NAPOT entry with an
increment (38b04fd), and every FPU result passes a register of its thread before the
response buffer (8aae4d2). The table of latest paths further below names the run behind each
row, and some rows are from the release before. The unit equivalence results and the
gate-level run of the control block further below were taken on earlier RTL and were not
repeated. The layout, the whole-cluster proof and the gate-level runs of the reduced cluster
name the RTL they were taken on.

.. list-table:: Unit synthesis at 2.5 ns, full configuration (``make synth-units``,
   RTL of commit 8aae4d2)
   :header-rows: 1

   * - Module
     - Cells
     - Registers
     - Area (um2)
     - Slack (ps)
   * - ``alp_thread``
     - 52,887
     - 8,622
     - 7,521
     - 24
   * - ``alp_quad``
     - 257,930
     - 42,806
     - 36,558
     - 38
   * - ``alp_fpu``
     - 42,967
     - 8,318
     - 6,106
     - 47
   * - ``alp_icache``
     - 33,884
     - 7,094
     - 18,543
     - 19
   * - ``alp_cache_switch``
     - 204,253
     - 52,102
     - 30,442
     - 15
   * - ``alp_slice``
     - 100,241
     - 23,576
     - 25,453
     - 64
   * - ``alp_bank``
     - 1,951
     - 335
     - 107,580
     - 777
   * - ``alp_mem_switch``
     - 111,536
     - 22,657
     - 16,130
     - 80
   * - ``alp_barrier``
     - 1,956
     - 520
     - 287
     - 305
   * - ``alp_ctrl``
     - 9,895
     - 2,309
     - 1,395
     - 2

Area includes the macros. Synthesis trades any spare time for area, so a small positive
slack alone does not mark a deep path. Every unit meets 2.5 ns. The latest path of the quad
is the fetch request of a thread (PMP match to ``o_fetch_valid``), and that of the FPU is the
high half of the integer divider's final add (``u_idiv.neg_rem_r`` to
``u_idiv.remainder_r``). The divider step itself no longer holds a carry chain.

.. list-table:: Full cluster (``make synth``, RTL of commit 8aae4d2)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 3,390,109
   * - Registers
     - 657,191
   * - Area
     - 1,489,542 um2
   * - Macros
     - 256 ``fakeram7_2048x39`` (banks), 160 ``fakeram7_128x64`` (instruction caches),
       320 ``fakeregfile_128x64`` (slice data ways), 736 in all
   * - Run
     - 1,332 s of processor time with 4 threads, 8.8 GB peak
   * - Worst slack
     - -136 ps by the layout estimate, the 64-bit increment of a thread's cycle counter in
       one quad (``u_csr.mcycle_r[0]`` to ``u_csr.mcycle_r[63]``). The run before the divider
       change missed by 51 ps on one step of the divider

The quad and the slice are each built once for their eight places and get an estimated
share of the period at their ports, so a path that crosses their borders can be shorter when
built flat. The whole-design figure times every path with longer wires and less repair than
the path list of each module, and its latest path moves between runs. The run on commit
78bbe17, before the PMP and result register changes, missed by 147 ps on the fetch request
of a thread across the quad border into the read of an I-cache tag array (``u_fetch.pc_r``
to ``u_icache.g_way[7].u_tag``), which meets 2.5 ns by 20 ps in the flat reduced build. The
divider no longer appears among the late paths of either run.

In the run on commit 8aae4d2 the path list of the whole design gives -16 ps to the request
valid of a slice at the memory switch (``u_victim.out_valid_r`` to ``o_mreq_valid``), -13 ps
to the thread start lines of the control block at the quad border (``u_ctrl.u_regs.start_r``
to ``i_start``), -5 ps to a request into the slice (``i_req`` to ``s1_op_r``) and -4 ps to
the fetch request at the quad border. The first two are registers that drive their ports
directly, under budgets of 116 and 111 ps. The load answer of the own quad reaches the quad
border 2,324 ps after the clock and is written into its load slot with 17 ps to spare.

.. list-table:: Reduced cluster synthesis (``make synth-reduced``, RTL of commit 8aae4d2)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 894,652
   * - Registers
     - 178,100
   * - Area
     - 186,406 um2
   * - Macros
     - 8 ``fakeram7_256x256``, 40 ``fakeram7_128x64``, 80 ``fakeregfile_128x64``
   * - Run
     - 515 s of processor time with 4 threads, 3.5 GB peak
   * - Worst slack
     - -29 ps by the layout estimate, the 162-bit carry-propagate add of the FPU pipe's stage
       A in one quad (``u_fpu.u_pipe.carry_3_r`` to ``u_fpu.u_pipe.total_4_r[161]``). The
       path list of the same run gives +20 ps at worst, the first partial products of a
       thread's multiplier (``ex_source_r`` to ``u_mul.part_r``)

The worst slack of each build is the estimate for the design as a whole, and the path list
of the same estimate gives each path its own slack. The whole-design figure also counts three
nets with many register loads (64 on the slice substitution map of the threads), whose
buffers are left to layout. The add of stage A has not changed since the earlier run of this
release, in which the reduced cluster met 2.5 ns by 53 ps.

The paths below are the latest of the cluster builds. Most cross unit borders, so no unit
run shows them whole. Slacks are from the path list, except where the whole-design figure is
named, and rows measured on the release before say so.

.. list-table:: Latest cluster paths at 2.5 ns
   :header-rows: 1

   * - From
     - To
     - Logic
     - Slack (ps)
   * - ``u_thread.u_fetch.pc_r``, ``u_thread.u_csr.pmp_cfg_r``
     - ``u_icache.g_way[7].u_tag`` read register
     - PMP match of the block to fetch, the fetch request on ``o_fetch_valid``, the quad
       border, the I-cache port request, the round-robin grant over eight ports, the
       address select and the read of the 64-entry tag array
     - -147 whole design (``make synth``, commit 78bbe17), -4 quad path list (``make
       synth``, commit 8aae4d2), +20 (``make synth-reduced``)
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
     - ``u_thread.u_late`` load slot (``data_r``, ``poison_r``)
     - Data select by answer port and extension into the load slot; the answer reaches
       the quad border 2,324 ps after the clock
     - +17 quad path list (``make synth``, commit 8aae4d2)
   * - ``u_thread.u_csr.mcycle_r``
     - ``u_thread.u_csr.mcycle_r``
     - The 64-bit increment of the cycle counter
     - -136 whole design (``make synth``, commit 8aae4d2)
   * - ``u_fpu.u_pipe.carry_3_r``
     - ``u_fpu.u_pipe.total_4_r``
     - The 162-bit carry-propagate add of the FPU pipe's stage A
     - -29 whole design (``make synth-reduced``)
   * - ``u_fpu.u_idiv.neg_rem_r``
     - ``u_fpu.u_idiv.remainder_r``
     - High half of the integer divider's final add with the divisor folded in, and the
       choice of the restored remainder by the sign of the plain one
     - +47 (``make synth-unit UNIT=alp_fpu``)
   * - ``u_thread.ex_source_r``
     - ``u_thread.u_mul.part_r``
     - Operand bypass select and the first 16 by 16 partial products, 43 cells
     - +20 (``make synth-reduced``)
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
