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
``make pnr``              Floorplan, placement, clock tree, routing and final reports of
                          the reduced cluster
``make equiv-unit``       Equivalence of one unit's netlist with its RTL
                          (``EQ_UNIT``, default ``alp_ctrl``)
``make gls``              The netlist of the control block simulated from an unknown state
                          through reset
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
Core utilization, placement density  45%, 0.55
Macro halo                           10 um by 2 um
Macros without GDS                   ``fake.*``
==================================== ======================================================

Results
-------

The cluster and unit tables below were taken on the RTL of this release, after the FPU's
integer divider became non-restoring, its divide and square-root unit began to preload the
operands of each step, the float-to-integer increment moved into a stage of its own and the
thread's register for a passed-through load answer began to load in every cycle. The table of
latest paths further below names the run behind each row, and some rows are from the release
before. The equivalence results, the gate-level run and the layout attempts further below were
taken on earlier RTL and were not repeated.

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

``make gls`` simulates the netlist of ``alp_ctrl`` with the ASAP7 cell models and no
timing. Every flip-flop starts unknown, every input is held at its idle value, and reset
is held for 16 clocks. For 64 clocks after reset every control output (ready, valid, the
thread start and stop lines, the barrier controls, the defect map, the memory size and
the interrupt) must be known. The netlist passes. With reset never asserted the same
testbench fails, because the control registers stay unknown.

Layout of the reduced cluster
-----------------------------

The macro placer sets the 80 register-file macros of the slice data ways in rows. Each
has its 212 pins on one 34 um side, and with a 2 um halo the pin side of each macro faced
its neighbour across a 2 um channel. The detailed router then left 13,188 violations,
nearly all on M4 in those channels and along the die edges, and stopped with unrouted
nets. The horizontal halo was raised to 10 um. The second run also took a later netlist,
so the instance counts differ.

.. list-table:: Reduced cluster layout (``make pnr``)
   :header-rows: 1

   * - Figure
     - 2 um halo
     - 10 um halo
   * - Die
     - 605 um by 605 um
     - 616 um by 616 um
   * - Instances at floorplan
     - 730,465
     - 774,780
   * - Worst setup slack at WC after global routing
     - 138 ps
     - 130 ps
   * - Hold violations after global routing
     - 0
     - 0
   * - Global routing overflow
     - 1,145 gcell edges
     - 1,148 gcell edges
   * - Detailed routing
     - 13,188 violations, unrouted nets
     - 4,634 violations, unrouted nets

With the wider halo the violations fell to a third and moved to the corners of the
register-file rows and to the left die edge, where the router reports more nets than
tracks. The router stops once the count no longer falls, and the flow then ends at
detailed routing because nets are left unrouted. The reduced layout therefore does not
yet meet its goals, and no routed timing or hold figure is given for either corner. The
figures after global routing above are estimates from the placed design.
