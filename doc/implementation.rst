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

The two cluster tables below were taken on the RTL of this release, with the mesh router,
the mesh interface and the block engine, the two-entry switch buffers, the ordered I-cache
miss queue and the thread's registered answer path. The unit table and the table of
latest paths further below are from the release before and were not repeated in full. Of
the units, ``make synth-unit`` was run on this release's RTL for the thread (+40 ps), the
quad (-61 ps, in the FPU's divide and square root), the cache switch (+15 ps), the I-cache
(+58 ps), the router (+27 ps), the mesh interface (+15 ps) and the block engine (+41 ps),
all by the layout estimate. The notes that follow describe the release before. The
synthesis figures of the release before replaced those of the first
landing. Among the changes since then, the sign correction of the FPU's integer divider is
split over two cycles, the slice's victim buffer sends its write-backs in capture order
and every bad word is counted, and the thread's fetch keeps the blocks of a short loop
against sequential prefetch. The thread RTL was still changing while the runs were made.
All three targets read it after the fetch began to mark blocks that end a short loop, and
one earlier ``make synth`` run, from before that change, is named where it differs. The
equivalence results, the gate-level run and the layout attempts further below were taken
on earlier RTL and were not repeated.

.. list-table:: Unit synthesis at 2.5 ns, full configuration (``make synth-units``,
   current RTL)
   :header-rows: 1

   * - Module
     - Cells
     - Registers
     - Area (um2)
     - Slack (ps)
   * - ``alp_thread``
     - 55,442
     - 8,574
     - 7,765
     - 47
   * - ``alp_quad``
     - 252,215
     - 41,293
     - 35,609
     - 63
   * - ``alp_fpu``
     - 37,873
     - 7,342
     - 5,458
     - 22
   * - ``alp_icache``
     - 33,425
     - 7,012
     - 18,472
     - 43
   * - ``alp_cache_switch``
     - 126,994
     - 28,778
     - 18,226
     - 27
   * - ``alp_slice``
     - 98,306
     - 23,235
     - 25,291
     - 85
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
     - 2,047
     - 584
     - 307
     - 267
   * - ``alp_ctrl``
     - 8,548
     - 2,194
     - 1,304
     - 5

Area includes the macros. Synthesis trades any spare time for area, so a small positive
slack alone does not mark a deep path. Against the figures of the first landing the thread
has grown by about 4,900 cells and the slice by about 16,000 cells and 3,650 registers,
and the memory switch has shrunk by about 8,900 cells.

.. list-table:: Full cluster (``make synth``, current RTL)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 3,350,355
   * - Registers
     - 646,725
   * - Area
     - 1,482,821 um2
   * - Macros
     - 256 ``fakeram7_2048x39`` (banks), 160 ``fakeram7_128x64`` (instruction caches),
       320 ``fakeregfile_128x64`` (slice data ways), 736 in all
   * - Run
     - 647 s of processor time with 4 threads, 9.4 GB peak
   * - Worst slack
     - -80 ps by the layout estimate, the FPU's integer divider in one quad
       (``u_idiv.divisor_r`` to ``u_idiv.part_r``). The release before missed by 231 ps on a
       load result from slice S2 across the borders of the slice and the quad into the
       thread's execute operand register (``s2_op_r`` to ``ex_value_r``), which the thread
       now registers before its operand select

With the split, the integer divider no longer appears among the 200 latest endpoints of
the full cluster. The quad and the slice are each built once for their eight places and
get an estimated share of the period at their ports, so a path that crosses their borders
can be shorter when built flat. The worst path above is such a path, and the reduced
build, which is flat, times the same logic at +28 ps. The shares change from run to run.
The earlier run, before the loop-end marking, gave 3,269,429 cells and -137 ps on a
different border path (the first row of the table of latest paths), and listed the
software interrupt lines into the quad at -42 ps, a path of two cells.

.. list-table:: Reduced cluster synthesis (``make synth-reduced``, current RTL)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 879,087
   * - Registers
     - 174,060
   * - Area
     - 184,155 um2
   * - Macros
     - 8 ``fakeram7_256x256``, 40 ``fakeram7_128x64``, 80 ``fakeregfile_128x64``
   * - Run
     - 264 s of processor time with 4 threads, 3.5 GB peak
   * - Worst slack
     - -20 ps by the layout estimate, the FPU's float-to-integer rounding
       (``u_pipe.ctl_2_r`` to ``u_f2i.rounded_r``). The release before missed by 104 ps on the
       trap target of a thread (``wb_cause_r`` to ``u_fetch.pc_r``), which the thread now
       precomputes when ``mtvec`` is written

The worst slack of each build is the estimate for the design as a whole. The path list of
the same estimate gives each path its own slack, and it puts the reduced build's trap
target path at +29 ps. The whole-design figure also counts three nets with many register
loads (64 on the slice substitution map of the threads), whose buffers are left to
layout, and no report splits the difference of 133 ps between the two.

The paths below are the latest of the cluster builds on the current RTL. Most cross unit
borders, so no unit run shows them whole. Slacks are from the path list, except where the
whole-design figure is named.

.. list-table:: Latest cluster paths at 2.5 ns (current RTL)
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
     - -137 whole design (``make synth``, before the loop-end marking)
   * - ``u_thread.wb_cause_r``
     - ``u_thread.u_fetch.pc_r``
     - Vector offset from the cause, the 62-bit add to the ``mtvec`` base as a carry
       chain, and the redirect select into the pc, 47 cells
     - -104 whole design, +29 path list (``make synth-reduced``)
   * - ``u_slice.s2_op_r``
     - ``u_thread.ex_value_r``
     - Slice S2 select and correction, switch response return, thread result bypass,
       36 cells
     - +28 (``make synth-reduced``), -231 whole design (``make synth``)
   * - ``u_fpu.u_divsqrt.sqrt_r``
     - ``u_fpu.u_divsqrt.rem_r``
     - One remainder step of the floating-point divide and square root, 46 cells
     - +31 (``make synth-reduced``), +22 (``make synth-unit UNIT=alp_fpu``)
   * - ``u_thread.ex_source_r``
     - ``u_thread.u_mul.part_r``
     - Operand bypass select and the first 16 by 16 partial products, 43 cells
     - +34 (``make synth-reduced``)
   * - ``u_thread.mem_addr_r``, ``u_thread.mem_insn_r``
     - ``u_slice.s1_op_r``, read address of the slice data ways
     - Placement and launch on the local path, then the entry select of the slice;
       the request valid reaches the slice port 1,762 ps after the clock
     - +14 (``make synth``)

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
