Implementation
==============

The cluster is implemented in the ASAP7 predictive PDK with one 400 MHz clock (2.5 ns)
for the cluster, the mesh links and both AXI ports. Synthesis maps the RTL to the RVT
standard cells of the slow corner and maps every array of more than 4,096 bits, through
the RAM wrappers, to the platform's ``fakeram7`` and ``fakeregfile`` macros. Layout runs
the stock OpenROAD-flow-scripts on the reduced build, one module of its top level at a
time. Which tool runs each step, and its version, is listed in ``tools/README.rst``.

Flow
----

=============================== ==========================================================
Target                          Step
=============================== ==========================================================
``make elab``                   Elaboration of both builds, refusing latches,
                                combinational loops, undriven and multiply driven nets
``make synth-unit``             Synthesis of one module with the full configuration
                                (``UNIT=alp_slice``); ``make synth-units`` runs all of them
``make synth``                  Synthesis of the full cluster
``make synth-reduced``          Synthesis of the reduced cluster, the netlist for layout
``make synth-reduced-unit``     Synthesis of one module of the reduced cluster's top level
                                (``UNIT``) with the reduced configuration and the
                                parameters of its instance
``make synth-reduced-hier``     The reduced cluster as one netlist that keeps the modules of
                                its top level, each from ``make synth-reduced-unit``, and the
                                top level synthesized with them as black boxes
``make pnr``                    Layout of the reduced cluster unit by unit: every module of
                                its top level laid out alone and checked, with its abstract
                                views, then the equivalence checks of the routed netlists
                                and the gate-level run (section Layout unit by unit)
``make pnr PNR_UNIT=<module>``  Synthesis, floorplan, placement, clock tree, routing, final
                                reports, the check of the figures and the abstract views
                                of one module of the reduced cluster's top level
``make pnr-units``              The modules of ``make pnr`` alone, without the later steps
``make pnr-top``                Layout of the reduced cluster's top level with its modules
                                as hard blocks, after ``make pnr`` (section Top-level
                                assembly); not part of ``make pnr``
``make equiv-unit``             Equivalence of one unit's netlist with its RTL (``EQ_UNIT``,
                                default ``alp_ctrl``), the netlist of
                                ``make synth-reduced-unit`` with ``EQ_FROM=reduced`` and the
                                routed one of ``make pnr PNR_UNIT=<unit>`` with
                                ``EQ_FROM=routed``
``make equiv-reduced``          Equivalence of the whole reduced cluster's routed netlist
                                with its RTL (``EQ_NETLIST`` names another netlist)
``make equiv-reduced-units``    Equivalence of the netlist of ``make synth-reduced-hier``
                                with the RTL, module by module and then the top level
``make gls``                    The netlists of the control block and of the reduced
                                cluster simulated from an unknown state through reset, the
                                cluster also through a program on all of its threads
=============================== ==========================================================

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
Virtual clock ``io_clk``        2,500 ps, 50 ps uncertainty, the reference of every port
                                delay
Input delay                     750 ps maximum, 125 ps minimum (30% and 5% of the period)
Output delay                    750 ps maximum, 125 ps minimum
Output load                     5 fF
Timing exceptions               None
=============================== ============================================================

The port delays are applied to every port, so a combinational path from an input to an
output has 950 ps. The same file is used when a unit is synthesized alone, so each unit's
ports get the same budget as the cluster's, including its ``i_rst_n``, which a leaf register
of the reset pipeline drives in the cluster, and ``i_axi_rst_n`` wherever it exists.

The port delays are given against the virtual clock ``io_clk``, which stands for the
clock of the neighbouring block. Before the clock tree is built both clocks are ideal and
time the ports alike. Before each layout step a hook gives ``io_clk`` the arrival of
``core_clk`` at the registers as its source latency, the earliest arrival as the early
value and the latest as the late value, at each corner, and keeps it aligned as the tree
changes. A port path is then timed as if the other block launched or captured from a tree
like this one. The latency is a source latency because the router drops the network latency
of a virtual clock once the tree is built. Against ``core_clk`` at the port, every input
path to a register missed hold by the insertion delay of the tree less the minimum input
delay.

The cluster reset passes a first register and one leaf register per unit (interface
specification, section Reset). Both resets are synchronous inputs, so the path from the
cluster's ``i_rst_n`` port to the first register of the pipeline has the input delays of
every other port and no exception, and a reset of one cycle at the port reaches every leaf
in the same cycle. The leaf-to-flip-flop paths are ordinary single-cycle paths, so placement
buffers each leaf's net and times it like data. ``i_axi_rst_n`` is not pipelined and is timed
as an input with the same port delays.

The leaf registers hold equal values, which synthesis would otherwise join into one register
driving the whole cluster. They carry the ``keep`` attribute, and synthesis keeps each of them.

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

Synthesis spends the time that a path has to spare on area, so its estimate ends close to
the period whatever the depth of the logic, and moves by tens of picoseconds between runs of
nearly the same RTL (the thread unit gave +67 ps and then +24 ps, before and after the counter
change, with no change on its latest path). Every run therefore aims at 98% of the period and
keeps the other 50 ps in reserve (``SYNTH_AIM``, ``tools/README.rst``). The slacks below are
still against the full 2,500 ps. The goal for every run is a slack of at least 20 ps.
``make synth`` prints the slack of the full cluster and fails when the clock is missed, and
also when that figure is missing from the log or cannot be read.

The quad and the slice of the full cluster are each built once against a wire estimate of
their own area. The whole cluster is then timed again with the wires of its much larger die,
which are longer on every net, and with less repair of nets with many loads. The slack of
the run is the lower of that timing and the estimates of the modules, so a miss is reported
on a path that the quad's own estimate meets. A quad path that its build ends near its aim
is 150 to 270 ps later in the timing of the whole cluster. The reduced cluster shows the
same loss when it keeps the same modules (``make synth-reduced
REDUCED_KEEP='$(FULL_KEEP)'``), missing by 134 ps where the flat build meets by 78 ps, in
4.5 GB and 6 minutes against the 11 GB and 8 minutes of the full build.

Neither a lower aim nor a change of the failing path has closed that gap. At 98% the quad's
adders and counters are built as long chains of small cells that just meet the aim, and these
lose the most. At 94% and 90% the quad's build meets the period by 63 and 108 ps rather than
the 150 and 250 ps it aims at, because the thread's fetch pc, its result into MEM, its
performance counters, the multiplier's digit products and the FPU's operands into stage I
reach no further at the standard effort, and the timing of the whole cluster then adds as much
to those paths. Each change of the RTL moves the latest path to the next path of this kind.
The figures of the same path also move by up to 50 ps between runs of RTL that differs
elsewhere, as the divider step shows in the table of section Results.

Reduced layout build
--------------------

The reduced build (``rtl/alp_cluster_reduced.f``) has two quads, two slices, one
instruction cache and two 16 KB banks. It is synthesized from the same RTL and SDC as the
full cluster, and laid out in two levels (section Layout unit by unit). Each layout takes its
netlist and the SDC as the results of the flow's own synthesis step, and
``syn/pnr/config.mk`` sets the layout.

==================================== ======================================================
Setting                              Value
==================================== ======================================================
Platform                             ``asap7``, RVT cells
Corners                              ``WC`` (setup, 0.63 V, 100 C) and ``BC`` (hold,
                                     0.77 V, 25 C)
Macros                               ``fakeram7_256x256`` (banks, trace buffer),
                                     ``fakeram7_128x64`` (instruction cache),
                                     ``fakeregfile_128x64`` (slice data ways)
Core utilization, placement density  40%, 0.55
Core margin                          4 um
Macro halo                           12 um by 4 um, with the cell rows cut back to it
Port pins of a unit                  the quad's on its top and right edges, the slice's on
                                     its top edge, the others' on any edge
Supply pins of a unit                M7 straps, 0.288 um wide at a pitch of 21.6 um
Macros without GDS                   ``fake.*``
==================================== ======================================================

Every macro of the reduced build has all of its signal pins on its left edge in the R0
orientation, on M4 at a pitch of 0.144 um. The macro placer gives each macro the 12 um
halo on its pin side and keeps the others narrow, and the cell rows are cut back to the
halo, so that the channel beside the pins holds wires only.
Setup and hold are both checked at both corners.

After the final step a hook (``syn/pnr/signoff_report.tcl``) writes the figures below,
the die, the cell and macro areas and the core utilization. ``make pnr`` ends with
``syn/check_pnr.py``, which reads that report and the router's own violation report, prints
the figures and fails if one misses its goal, if a figure is missing or if a line is not
understood. A check that could not run, such as a design-rule check of the final layout
that gave no count, is reported as unchecked and fails the layout.

=============== ============================================================================
Figure          Goal
=============== ============================================================================
Slack           No negative setup or hold slack at either corner, and at least one path
                timed at each
Clocks          Those that the SDC creates, each with its period and port (none for a
                virtual clock), and no other
Port delays     A minimum and a maximum delay on every input but the clock and on every
                output
Timed paths     No register clock pin without a clock, no endpoint without a required time
                and no combinational loop
Parasitics      Extracted in the final step, not estimated
Routing         Wire on every signal net
Supply grid     No unconnected shape or instance on any supply net (``check_power_grid``)
Supply pins     Every supply pin of an instance or hard block on a supply net
Design rules    No violation in the router's report or in a check of the final layout
=============== ============================================================================

Layout unit by unit
-------------------

The reduced cluster has about 878,000 instances, far past the 40,000 cells above which a
block is laid out at reduced size or unit by unit. ``make pnr`` lays it out unit by unit.
Each module of its top level is synthesized alone with the reduced configuration package
and the parameters that its instance gets, laid out with the same ``syn/pnr/config.mk``
and SDC as the whole cluster, and checked. A unit that passes gets abstract views of its
final layout: a LEF view with its pins and obstructions, and a timing model at each corner.
The only parameters that differ from a default are the banks' tag width, which is 7 bits in
the reduced cluster, and the 16 leaves of the cluster's reset pipe.

The top level instantiates 17 modules, and every one of them is laid out. The 15 of
``REDUCED_UNITS`` are also the black boxes of ``make synth-reduced-hier``. The reset pipe
(``alp_reset_pipe``) and the run register with its counts of owed answers
(``alp_mesh_run``) are listed apart (``PNR_ONLY_UNITS``), because the top level has two
reset pipes with different numbers of leaves and ``make synth-reduced-hier`` builds both
inside the top level. The cluster's pipe, with 16 leaves, is laid out, and the fabric's
pipe, with three, is the same module. What no unit layout holds is the top level's own
glue: the sum of the mesh error counts, the constant AXI4 attributes and the wires between
the units. Those are laid out only by ``make pnr-top`` (section Top-level assembly), which
misses the clock and is not part of ``make pnr``.

A unit gets a square core whose side in micrometres is the square root of its cell area
divided by 0.40 plus three times its macro area, and at least 20 um. The factor of three
leaves room for the halos of the macros. The die adds the 4 um core margin on each side.
The slice is the exception to this rule, and is floorplanned around its macro array as
described below. The trace unit, with its one buffer macro, follows it. A unit's port pins
may go on any edge, except in the quad and the slice, whose pins face their neighbours in
the top level (section Top-level assembly). The unit's power grid is the platform's, with
M7 straps added as its supply pins.

The hold repair after the clock tree works to a margin of 0, except in five units whose
thin hold slack at ``BC`` after routing set a margin of their own in ``syn/pnr/config.mk``:
20 ps for the bank, the instruction cache and the slice, whose worst hold paths end at the
write data or write enable of a macro, and 10 ps for the cache switch and the quad (section
Unit layout results).

``make pnr`` runs the units several at a time, the largest first, each with ``PNR_CORES``
cores (4). The number at a time is the smaller of the machine's cores divided by
``PNR_CORES`` and its available memory divided by 6 GB (``PNR_JOB_GB``), which is above the
quad's peak, and at least one. A unit that fails does not stop the others. Once every unit
has been laid out, the equivalence check of each unit's routed netlist
(``make equiv-routed-unit``) and the gate-level run of the joined netlist (``make gls-pnr``)
follow within the same limit (section Equivalence and gate-level simulation). The target ends
with one table, a row for each layout with its check, its setup slack at ``WC``, hold slack
at ``BC``, routed signal nets, violations (router, final layout), wall time and largest
process, and a row for each other step. It fails if a layout misses a goal, if a report, a
view or a step's result is missing, or if a step fails.

The flow remakes its results only when its own inputs change, and the netlist is handed to it
as a result that it must not remake, so a second layout in the same folder would check the
figures of the first. Every layout therefore starts from empty synthesis and layout folders,
and ``make pnr`` first removes all that it writes, so that no result of an earlier run can
reach its table.

The units run to their GDS (``PNR_TARGET=finish``), which ``make pnr-top`` takes into the top
level's GDS. The macros have no GDS of their own and are left out of the merge (``fake.*``).
``PNR_TARGET=report`` ends after the final reports and the routed netlist, and is checked and
given views in the same way.

``make pnr`` on a clean clone of commit 3f9d646, whose RTL is that of commit 73b9317, passed
in 27.0 minutes of wall time on eight cores, two units at a time, with the largest process
at 4.9 GB. Every layout passed its check and every proof and the gate-level run passed.
The machine was shared with one test run and no other layout.

.. list-table:: Units of ``make pnr`` (commit 3f9d646, RTL of commit 73b9317)
   :header-rows: 1

   * - Module
     - Cells
     - WC setup (ps)
     - BC hold (ps)
     - Signal nets routed
     - Wall time (min)
     - Largest process (GB)
   * - ``alp_quad``
     - 270,673
     - +120.7
     - +6.7
     - 362,557
     - 12.3
     - 4.6
   * - ``alp_slice``
     - 99,462
     - +129.8
     - +9.9
     - 159,922
     - 6.0
     - 2.7
   * - ``alp_router``
     - 47,470
     - +380.2
     - +1.6
     - 64,568
     - 3.7
     - 1.0
   * - ``alp_trace``
     - 40,783
     - +848.7
     - +5.0
     - 54,586
     - 3.0
     - 0.9
   * - ``alp_icache``
     - 33,918
     - +263.3
     - +13.0
     - 57,950
     - 2.6
     - 1.3
   * - ``alp_cache_switch``
     - 25,924
     - +137.2
     - +8.2
     - 42,509
     - 3.4
     - 0.7
   * - ``alp_mem_switch``
     - 25,416
     - +795.2
     - +7.0
     - 40,614
     - 2.4
     - 0.7
   * - ``alp_mesh_if``
     - 24,186
     - +376.8
     - +5.1
     - 33,251
     - 2.3
     - 0.6
   * - ``alp_block_engine``
     - 21,800
     - +82.9
     - +7.2
     - 29,923
     - 2.4
     - 0.6
   * - ``alp_ctrl``
     - 8,595
     - +307.9
     - +5.1
     - 13,717
     - 1.6
     - 0.4
   * - ``alp_axi_iso_master``
     - 4,618
     - +593.6
     - +7.8
     - 7,160
     - 1.3
     - 0.4
   * - ``alp_bank``
     - 1,586
     - +1,195.2
     - +3.8
     - 4,622
     - 1.0
     - 0.4
   * - ``alp_barrier``
     - 518
     - +625.7
     - +4.6
     - 844
     - 0.7
     - 0.4
   * - ``alp_axi_iso_lite``
     - 402
     - +708.2
     - +6.8
     - 896
     - 0.7
     - 0.4
   * - ``alp_barrier_tree``
     - 251
     - +1,414.3
     - +7.2
     - 382
     - 0.7
     - 0.4
   * - ``alp_reset_pipe``
     - 34
     - +1,541.8
     - +17.7
     - 55
     - 0.7
     - 0.4
   * - ``alp_mesh_run``
     - 315
     - +365.8
     - +7.7
     - 441
     - 0.7
     - 0.4

Cells are those of the unit's synthesis. The wall time of a unit covers its synthesis,
layout, GDS, check and views. Every unit has no violation left by the router or found on
its final layout, and every signal net routed. The router's hold slack at ``BC``, +1.6 ps, is
the thinnest. The proofs took 2.4 minutes for the quad (its thread, its FPU, the logic
between them and its routed netlist against its synthesized one), 1.5 minutes for the slice
and under half a minute for every other unit, and the gate-level run took 0.7 minutes.

Slice floorplan
---------------

The slice holds 40 ``fakeregfile_128x64`` macros (8.36 um by 33.6 um), five for each of
its eight data ways. By the rule of the other units their halos alone would take about 78%
of its core, which leaves the placer no room to keep the pin sides apart. The slice is
therefore laid out around a planned array, set by ``syn/pnr/slice_macros.tcl`` through
``MACRO_PLACEMENT_TCL``, after which the macro placer finds no macro left to place.

Each way is a column of its five macros, stacked 2.16 um apart. The columns stand back to
back in pairs (R0 on the left, MY on the right), and the two outer columns stand with their
backs on the left and right core edges. Every pin side therefore faces a channel of its
own, 12 um wide, which is the macro halo and in which the rows are cut. A channel holds
about 230 free M5 tracks beside the power straps, one for each of a macro's 210 pins. The
standard cells fill the four regions between the channels, so that each region lies beside
the pins of two ways, and the rows above and below the array. Macro origins lie on a
multiple of 0.048 um in y, which puts every pin on an M4 track. The outer columns and the
left column of each pair start on a multiple of 0.432 um in x (the M5 pitch and the site
width), and the right column of a pair abuts its partner.

=============================== ==========================================================
Setting                         Value
=============================== ==========================================================
Core height                     the column (5 x 33.6 um + 4 x 2.16 um) plus 12 um of rows
                                above and below it
Core width                      the array footprint (eight columns of 8.36 um with a 12 um
                                channel each, over the column height and its 4 um halos)
                                plus the cell area at 40%, divided by the core height
Port pins                       top and bottom edges only, because the outer columns
                                block M4 along the left and right edges
Write-mask ties                 one tie cell for each macro (``syn/pnr/share_ties.tcl``)
Pin keep-out                    M5 blockage over each macro's pins and 0.1 um into it
                                (``syn/pnr/macro_pin_keepout.tcl``)
=============================== ==========================================================

The write-mask pins of every register-file macro are tied high. The tie repair of the
floorplan gives each tied pin its own tie cell, which would put 64 tie nets of each macro
into its channel. A hook after the floorplan joins the 64 mask pins of each macro on one
tie cell and keeps that net and cell from being changed by the later steps. The RTL and
its RAM wrapper are unchanged.

The macro's M4 obstruction starts 0.1 um inside its pin edge. A via dropped on a pin puts
its M4 enclosure closer than the wide-metal spacing of 0.072 um to that obstruction, a
violation that routing cannot repair. A hook after the power grid therefore places an M5
blockage over the pins and that gap, so that each pin leaves on M4 into its channel and
climbs to M5 there.

``make pnr PNR_UNIT=<unit>`` checks the same figures with the same goals as for the whole
cluster.

Results
-------

The unit, full cluster and reduced cluster synthesis tables below were taken on the RTL of
commit 3c78a3f, the RTL of release 1.0. Release 1.1 adds the trace unit, the missed bit of
the load answers, the trace registers of the control block, the performance counters, the
three-stage multiplier and the change to the FPU's stage L. On its RTL (commit 4686a89) the
changed units were laid out, proved and simulated again, as the tables of those runs state.
Of the synthesis runs only that of the reduced cluster was repeated, for the gate-level run.
Since the unit runs on commit 8aae4d2, the RTL has gained, among other changes, the reset
pipeline (commit f1fc1cd), the thread's cycle and retirement counters split into two words
(859a844), the error counters' late clear and increment kept off their carry chain (dafce6c),
the FPU pipe's 162-bit add split between stages A and L (c2cff8f) and the next pc of the
instruction in WB formed one stage earlier (af5ff29). The table of latest paths further below
names the run behind each row, and some rows are from earlier RTL or the release before. The
first table of unit equivalence results further below was taken on earlier RTL and was not
repeated. The layout, the equivalence runs of the reduced cluster, the whole-cluster proof and
the gate-level runs name the RTL they were taken on.

The sign-off of release 1.1 was run on commit b2bb84d, whose trace former, quad, slice
answer and control block had changed since commit 4686a89. On that commit the trace unit,
the quad, the slice and the control block were laid out and their routed netlists proved,
and ``make equiv-reduced-units``, the four gate-level runs, ``make synth-reduced`` and the
unit synthesis of the trace unit, the thread, the FPU, the quad, the slice and the control
block were run. ``make synth`` was not run on that commit. Commit ba17044 then takes the
trace former's start hold into a register at its event input, and commit ac73207 carries the
RTL of the release. On ac73207 the trace unit was laid out, its routed netlist proved and
its unit synthesized again, and ``make synth-reduced``, ``make gls-cluster`` and ``make
gls-cluster-rtl`` were repeated. ``make synth-reduced`` met 2.5 ns by 77 ps there (969,066
cells), against -15 ps on b2bb84d with the same RTL outside the trace former, so the
whole-design estimate of the reduced cluster moves by about 90 ps from run to run. Both
gate-level runs passed with the figures of b2bb84d. On commit 22ad53a, whose RTL is that of
ac73207, ``make synth-reduced-hier`` and ``make equiv-reduced-units`` proved every unit and
the top level, and ``make synth`` gave 3,677,078 cells and 717,236 registers and missed 2.5 ns
by 194 ps in the whole-design estimate, on a thread's trap target
(``g_quad[7]`` ``u_thread.mem_dec_r`` to ``u_csr.irq_target_r``, the add of the vectored
interrupt target from a written ``mtvec``), which the thread's own build meets.

The mended late answers, the reset rule of the barrier tree, the slice's acceptance behind an
AMO, the thread's split store counts and the timed reset port were signed off on commit
efd0e8b. The barrier tree, the router (whose packet head gained the ``run`` field), the mesh
interface, the block engine, the slice and the quad were laid out again and their routed
netlists proved, the quad through ``make equiv-routed-synth`` and ``make
equiv-reduced-parts``. ``make synth-reduced-hier`` and ``make equiv-reduced-units`` proved
every unit and the top level, and ``make gls-cluster``, ``make gls-ctrl`` and ``make
gls-ctrl-noreset`` passed. The other units gave the cell counts of their rows again in ``make
synth-reduced-hier``, so their layouts stand.

.. list-table:: Synthesis on commit efd0e8b (slack against 2,500 ps)
   :header-rows: 1

   * - Run
     - Cells
     - Slack (ps)
     - Latest path
   * - ``make synth``
     - 3,708,284
     - -137
     - ``g_quad[7]`` ``u_fpu.u_pipe.sum_3_r`` to ``u_fpu.u_pipe.low_4_r``, the low part of
       the FPU's stage A add, which the quad's own build meets
   * - ``make synth-reduced``
     - 976,311
     - +69
     - a thread's fetch pc into an I-cache tag read
       (``u_fetch.pc_r`` to ``g_icache[0]`` ``u_tag.o_rdata``)
   * - ``make synth-unit UNIT=alp_thread``
     - 56,122
     - +108
     - ``ex_source_r`` to ``mem_tval_r``
   * - ``make synth-unit UNIT=alp_quad``
     - 270,442
     - +60
     - ``u_fpu.u_pipe.carry_3_r`` to ``u_fpu.u_pipe.low_carry_4_r``
   * - ``make synth-unit UNIT=alp_slice``
     - 99,444
     - +88
     - ``s2_op_r`` to ``o_rsp``
   * - ``make synth-unit UNIT=alp_mesh_if``
     - 24,218
     - +68
     - an ejection buffer's read pointer to ``u_table.entry_sel_r``
   * - ``make synth-unit UNIT=alp_block_engine``
     - 21,800
     - +57
     - ``i_mrsp`` to ``o_done_err``
   * - ``make synth-unit UNIT=alp_router``
     - 47,470
     - +52
     - an input buffer's read pointer to ``u_output.flit_r``
   * - ``make synth-unit UNIT=alp_barrier_tree``
     - 251
     - +1,243
     - ``i_rst_n`` to ``frozen_contrib_r``

``make synth`` took 702 s of processor time with 4 threads and 11.2 GB at its peak. Its top
level misses its aim by 63 ps on the answer of a slice to its own quad (``g_slice[5]``
``o_rsp`` to ``g_quad[5]`` ``i_lrsp_valid``), as on the earlier runs. The path from the
cluster's ``i_rst_n`` port, now timed, is not among the latest endpoints of any run.

The mesh fabric's own reset, the run rule and the slice's acceptance of every request behind a
late write were signed off on commit 2230f8e. The mesh interface was laid out on that commit and
the slice on commit 3bc7eb3, whose slice RTL is the same, and both routed netlists were proved
(``make equiv-unit EQ_FROM=routed``). The router's RTL is unchanged, only its reset now comes
from the mesh fabric's pipeline at the top level, so its layout of commit efd0e8b stands. ``make
synth-reduced-hier`` and ``make equiv-reduced-units`` proved every unit and the top level, and
``make gls-cluster`` passed with 8 threads and 31 words checked, every control output known for
28,301 cycles. The control block is unchanged, so ``make gls-ctrl`` and ``make
gls-ctrl-noreset`` were not repeated.

.. list-table:: Synthesis on commit 2230f8e (slack against 2,500 ps)
   :header-rows: 1

   * - Run
     - Cells
     - Slack (ps)
     - Latest path
   * - ``make synth``
     - 3,719,537
     - -126
     - ``g_quad[7]`` ``u_fpu.u_pipe.carry_3_r`` to ``u_fpu.u_pipe.low_4_r``, the low part of
       the FPU's stage A add, which the quad's own build meets
   * - ``make synth-reduced``
     - 979,285
     - +77
     - a thread's fetch pc into an I-cache tag read
       (``u_fetch.pc_r`` to ``g_icache[0]`` ``u_tag.o_rdata``)
   * - ``make synth-unit UNIT=alp_slice``
     - 99,513
     - +75
     - ``s2_op_r`` to ``s3_new_r``, the AMO's new value found in S2
   * - ``make synth-unit UNIT=alp_mesh_if``
     - 25,055
     - +104
     - an ejection buffer's read pointer to ``o_answered_valid``, the answer taken off its
       run's count

On this commit the top level of ``make synth`` misses its aim by 60 ps on the answer of a slice
to its own quad (``g_slice[3]`` ``o_rsp`` to ``g_quad[3]`` ``i_lrsp_valid``).

The slice's replay-queue passes and the release of an emptied MSHR were signed off on the RTL
of commit 7a306ce. The slice was laid out again and its routed netlist proved
(``make equiv-unit EQ_FROM=routed``), ``make synth-reduced-hier`` and ``make
equiv-reduced-units`` proved every unit and the top level, and ``make gls-cluster`` passed
with 8 threads and 31 words checked, every control output known for 28,213 cycles. No other
unit's RTL changed, so their layouts stand, and ``make gls-ctrl`` was not repeated.

.. list-table:: Synthesis on commit 7a306ce (slack against 2,500 ps)
   :header-rows: 1

   * - Run
     - Cells
     - Slack (ps)
     - Latest path
   * - ``make synth``
     - 3,712,858
     - -144
     - ``g_quad[7]`` thread 3's ``u_mul.part_r`` to ``u_mul.result_r`` in the multiplier,
       which the thread's and the quad's own builds meet
   * - ``make synth-reduced``
     - 977,348
     - +78
     - a thread's ``ex_source_r`` to its ``mem_result_r``
   * - ``make synth-unit UNIT=alp_slice``
     - 99,462
     - +97
     - ``s2_op_r`` to ``o_rsp``, the answer of S2

On this commit the top level of ``make synth`` misses its aim by 40 ps on the control block's
tick to a quad (``u_ctrl.u_regs.tick_r`` to ``g_quad[7]`` ``i_tick``).

The FPU's stage A add in six segments, with the carries into the segments resolved in stage A
and the leading zeros of the sum and of its negation counted apart in stage L, is the RTL of
commit 73b9317. The runs below were taken on it, those marked 7a306ce on the RTL before it.
Runs with ``REDUCED_KEEP`` keep the quad and the slice as the full build does (section
Synthesis). The run with ``SYNTH_AIM=0.94`` wrote its reports but not its netlist, as the
disk was full at its end.

.. list-table:: Synthesis on commit 73b9317 (slack against 2,500 ps)
   :header-rows: 1

   * - Run
     - Cells
     - Slack (ps)
     - Latest path
   * - ``make synth``
     - 3,718,631
     - -131
     - ``g_quad[7]`` ``u_fpu.u_issue.slot_r`` to ``u_fpu.u_pipe.x_1_r``, an operand from the
       issue slots through the normalization of stage I
   * - ``make synth SYNTH_AIM=0.94``
     - 3,709,569
     - -170
     - ``g_quad[7]`` ``u_fpu.u_issue.slot_r`` to ``u_fpu.u_pipe.y_1_r``, the same path of the
       second operand
   * - ``make synth SYNTH_AIM=0.90``
     - 3,718,499
     - -113
     - ``g_quad[7]`` thread 1's ``ex_pc_r`` to ``u_fetch.pc_r``, a jump or branch target into
       the fetch pc
   * - ``make synth-reduced``
     - 978,341
     - +105
     - a thread's ``ex_source_r`` to its ``mem_result_r``
   * - ``make synth-reduced REDUCED_KEEP='$(FULL_KEEP)' SYNTH_AIM=0.90``
     - 979,086
     - +19
     - ``g_quad[0]`` ``u_fpu.u_divsqrt.rem_r`` to ``u_fpu.u_divsqrt.rem_r``, a divider step
   * - ``make synth-reduced REDUCED_KEEP='$(FULL_KEEP)'``, 7a306ce
     - 975,954
     - -134
     - ``g_quad[0]`` ``u_fpu.u_pipe.carry_3_r`` to ``u_fpu.u_pipe.low_carry_4_r``, the low part
       of the three-part add
   * - ``make synth-reduced REDUCED_KEEP='$(FULL_KEEP)' SYNTH_AIM=0.90``, 7a306ce
     - 974,694
     - -29
     - ``g_quad[0]`` ``u_fpu.u_divsqrt.rem_r`` to ``u_fpu.u_divsqrt.rem_r``
   * - ``make synth-unit UNIT=alp_fpu``
     - 42,000
     - +69
     - ``u_pipe.carry_4_r`` to ``u_pipe.lead_zeros_5_r``
   * - ``make synth-unit UNIT=alp_quad``
     - 270,673
     - +60
     - a thread's ``u_fetch.pc_r`` to ``o_fetch_valid``
   * - ``make synth-unit UNIT=alp_thread``
     - 56,122
     - +108
     - ``ex_source_r`` to ``mem_tval_r``

``make synth`` took 460 s with 4 threads and 11.0 GB at its peak, with ``SYNTH_AIM=0.90``
503 s and 10.5 GB. The reduced cluster with ``REDUCED_KEEP`` took 367 s and 4.5 GB. The top
level of ``make synth`` misses its aim by 25 ps on the memory switch's answer valid to a slice
(``u_mem_switch.g_response[7].rsp_valid_r`` to ``g_slice[7]`` ``i_mrsp_valid``), and the
quad's own estimate meets its aim by 24 ps or more on every path that ends at a register.

A multiplier that reduces the digit products to a carry-save pair in MEM and registers the
pair in place of the 512 bits of products, so that WB holds only the 128-bit add and the
result choice, was built and not kept. With the reduced cluster keeping the quad it missed by
120 ps on MEM (``u_mul.a_r`` to the registered pair) at the aim of 98%, and by 67 ps on the
add in WB at 90%, where the multiplier of this commit is not the latest path. With the two
sign corrections also added up in MEM it had missed by 194 ps on that addition (``u_mul.b_r``
to the registered pair).

On commit 73b9317 ``make test-fpu``, ``make test-thread``, ``make test-csr``, ``make test-top``
(207 runs) and ``make test-isa-qemu`` passed, and the FPU pipe's mutant rows M06, M17 and M23
were killed. The quad and the FPU were not laid out, proved or simulated at gate level on this
commit, so the layouts, proofs and gate-level runs of the reduced cluster stand for the RTL
before it.

.. list-table:: Unit synthesis at 2.5 ns, full configuration (``make synth-units``,
   RTL of commit 3c78a3f)
   :header-rows: 1

   * - Module
     - Cells
     - Registers
     - Area (um2)
     - Slack (ps)
     - Latest path
   * - ``alp_thread``
     - 52,974
     - 8,685
     - 7,528
     - 118
     - ``ex_source_r`` to ``u_mul.part_r``
   * - ``alp_quad``
     - 257,521
     - 43,140
     - 36,489
     - -42
     - ``u_fpu.u_pipe.carry_3_r`` to ``u_fpu.u_pipe.high_one_4_r``
   * - ``alp_fpu``
     - 41,806
     - 8,400
     - 6,134
     - 62
     - ``u_idiv.word_r`` to ``u_idiv.dividend_r``
   * - ``alp_icache``
     - 33,918
     - 7,094
     - 18,550
     - 57
     - ``i_rst_n`` to ``g_way[6].u_tag.o_rdata``
   * - ``alp_cache_switch``
     - 205,567
     - 52,102
     - 30,676
     - 102
     - ``i_rst_n`` to ``o_slice_req``
   * - ``alp_slice``
     - 100,034
     - 23,576
     - 25,478
     - 103
     - ``s2_op_r`` to ``o_rsp``
   * - ``alp_bank``
     - 1,943
     - 335
     - 107,580
     - 805
     - ``g_rdata_sel.part_sel_r`` to ``o_rsp_rdata``
   * - ``alp_mem_switch``
     - 111,703
     - 22,665
     - 16,113
     - 117
     - ``g_return[0].u_queue.rd_ptr_r`` to ``g_response[10].rsp_r``
   * - ``alp_barrier``
     - 1,956
     - 520
     - 287
     - 331
     - ``i_scope`` to ``o_mbar_view``
   * - ``alp_ctrl``
     - 9,770
     - 2,309
     - 1,389
     - 198
     - ``u_regs.mem_size_r`` to ``u_regs.counter_r``

Area includes the macros. Synthesis trades any spare time for area, so a small positive
slack alone does not mark a deep path. Every unit but the quad meets 2.5 ns and the goal of
20 ps. The quad misses by 42 ps. Its slack is that of the timing of the whole quad, in which
the latest path is the upper half of the FPU pipe's split add, the sum of the upper 81 bits
plus one that stage L selects when the lower half carries. The quad's own estimate, with the
threads built apart, gives +15 ps against the 2,450 ps aimed at to the integer divider's
final add (``u_fpu.u_idiv.carry_r`` to ``u_fpu.u_idiv.remainder_r``) and +16 ps to the fetch
request of a thread (``u_fetch.pc_r`` to ``o_fetch_valid``), so the 42 ps are lost to the
longer wires and the lesser repair of the whole-quad timing. The FPU alone meets by 62 ps,
and on commit 8aae4d2, before the add was split, the quad met by 38 ps.

The thread, FPU and quad runs were repeated on commit 14c02d6, whose multiplier registers its
operands at the end of EX and whose FPU stage L no longer negates the whole sum. The thread
meets by 109 ps with 53,320 cells on the digit products from the operand register
(``u_mul.b_r`` to ``u_mul.part_r``), the FPU by 75 ps with 41,989 cells (``u_divsqrt.state_r``
to ``u_pipe.x_1_r``) and the quad by 77 ps with 259,937 cells on the fetch request of a thread
(``u_fetch.pc_r`` to ``o_fetch_valid``). The other units and the cluster runs were not repeated.

The quad, FPU and slice were run again on commit 2714110 (section Latest endpoints of the full
cluster). The quad meets by 63 ps with 260,022 cells on the fetch request of a thread
(``u_fetch.pc_r`` to ``o_fetch_valid``), the FPU by 68 ps with 41,936 cells on the middle part
of stage A (``u_pipe.carry_3_r`` to ``u_pipe.mid_one_4_r``) and the slice by 126 ps with 99,232
cells on the data of its answer (``s2_op_r`` to ``o_rsp``).

The changed units were synthesized again on commit b2bb84d, the RTL of the release sign-off,
with three threads (``make synth-unit UNIT=<module>``). Every one of them meets 2.5 ns and the
goal of 20 ps.

.. list-table:: Unit synthesis at 2.5 ns, full configuration, RTL of release 1.1
   :header-rows: 1

   * - Module
     - RTL
     - Cells
     - Registers
     - Area (um2)
     - Slack (ps)
     - Latest path
   * - ``alp_trace``
     - ac73207
     - 160,752
     - 37,184
     - 25,450
     - 100
     - ``trace_on_r`` to ``g_thread[3].u_queue.mem_r``
   * - ``alp_thread``
     - b2bb84d
     - 55,430
     - 9,266
     - 7,840
     - 143
     - ``u_csr.pmp_cfg_r`` to ``o_fetch_valid``
   * - ``alp_fpu``
     - b2bb84d
     - 42,209
     - 8,477
     - 6,138
     - 56
     - ``u_idiv.carry_r`` to ``u_idiv.remainder_r``
   * - ``alp_quad``
     - b2bb84d
     - 268,394
     - 45,545
     - 37,889
     - 56
     - ``g_thread[1].u_thread.u_csr.pmp_cfg_r`` to ``o_fetch_valid``
   * - ``alp_slice``
     - b2bb84d
     - 99,309
     - 23,593
     - 25,473
     - 104
     - ``s2_op_r`` to ``o_rsp``
   * - ``alp_ctrl``
     - b2bb84d
     - 9,284
     - 2,362
     - 1,440
     - 55
     - ``i_trace_active`` to ``u_regs.counter_r``

The trace unit of the full configuration holds 32 formers and queues, where the reduced
build has eight. The quad run took 62 s of processor time and 1.2 GB, and every other run
less. The full cluster (``make synth``) was not run on commit b2bb84d. Its last run, on
commit d44fd24, whose RTL differs only in the trace former, the thread's registered trace
hold and the control block's read of the lost count, missed 2.5 ns by 159 ps in the last
stage of a thread's multiplier (``u_mul.part_r`` to ``u_mul.result_r``).

The latest paths of the instruction cache and the cache switch start at their ``i_rst_n``
port, which a unit run budgets like any other port (see Constraints). The row of
``alp_ctrl`` is also the netlist of ``make gls-ctrl``. On commit 8aae4d2 the control block
had met by 2 ps with 9,895 cells.

.. list-table:: Full cluster (``make synth``, RTL of commit 3c78a3f)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 3,414,472
   * - Registers
     - 660,431
   * - Area
     - 1,491,372 um2
   * - Macros
     - 256 ``fakeram7_2048x39`` (banks), 160 ``fakeram7_128x64`` (instruction caches),
       320 ``fakeregfile_128x64`` (slice data ways), 736 in all
   * - Run
     - 1,307 s of processor time with 4 threads, 9.1 GB peak
   * - Worst slack
     - -217 ps by the layout estimate, the first partial products of a thread's multiplier in
       one quad (``g_quad[7]``, ``g_thread[1].u_thread.ex_source_r[13]`` to
       ``u_thread.u_mul.part_r[479]``). The run on commit af5ff29, before the reset pipeline,
       missed by 96 ps on the branch decision of a thread into the fetch pc
       (``u_thread.ex_source_r[6]`` to ``u_thread.u_fetch.pc_r[38]``), the run on commit
       8aae4d2 by 136 ps on the 64-bit increment of the cycle counter
       (``u_csr.mcycle_r[0]`` to ``u_csr.mcycle_r[63]``), and the run before the divider change
       by 51 ps on one step of the divider

The quad and the slice are each built once for their eight places and get an estimated
share of the period at their ports, so a path that crosses their borders can be shorter when
built flat. The whole-design figure times every path with longer wires and less repair than
the path list of each module, and its latest path moves between runs. The run on commit
78bbe17, before the PMP and result register changes, missed by 147 ps on the fetch request
of a thread across the quad border into the read of an I-cache tag array (``u_fetch.pc_r``
to ``u_icache.g_way[7].u_tag``), which meets 2.5 ns by 20 ps in the flat reduced build. The
divider no longer appears among the late paths of either run.

The run on commit 3c78a3f misses the goal of 20 ps by 237 ps. Its worst slack is that of
the timing of the whole design, which names only its latest path. Within the quad's own
estimate the multiplier is not among the four latest paths between registers, which start
at +30 ps against the 2,485 ps that the quad aimed at (``u_fpu.u_idiv.carry_r`` to
``u_fpu.u_idiv.restore_low_r``). The branch decision of the run on commit af5ff29 is not
among them, and the redirect from decode into the fetch pc (``u_thread.id_insn_r`` to
``u_thread.u_fetch.pc_r``, the target of a jump or of a branch predicted taken) is at +36 ps.
The 217 ps are therefore lost to the longer wires and the lesser repair of the whole-design
timing, as the 96 ps of the run on commit af5ff29 were.

The estimates of the kept modules give these slacks against the share of the period that
each build aimed at, which leaves 23 ps of the period at the top level, 15 ps in the quad and
30 ps in the slice. The top level gives -75 ps to a slice's answer through the cache switch
to the load answer valid of its quad (``g_slice[0]`` ``o_rsp`` to ``g_quad[0]``
``i_lrsp_valid``). The quad gives -49 and -47 ps to the fetch request at its border
(``u_thread.u_csr.pmp_cfg_r`` and ``u_thread.mem_size_r`` to ``o_fetch_valid``). The slice
gives -33 ps to its request valid at the memory switch (``u_victim.out_valid_r`` to
``o_mreq_valid``), -26 ps to its stale-data error output (``err_stale_r`` to
``o_err_stale``), -21 ps to a request into the slice (``i_req_valid`` to ``s1_op_r``), -10 ps
to the write data of a data way (``s3_upper_r``) and -8 ps to its answer (``s2_op_r`` to
``o_rsp``). The reset paths are clear of the limit, at +227 ps from ``i_axi_rst_n`` into the
block engine and +1,012 ps from a reset leaf to the mesh link-up outputs.

In the run on commit 8aae4d2 the path list of the whole design gives -16 ps to the request
valid of a slice at the memory switch (``u_victim.out_valid_r`` to ``o_mreq_valid``), -13 ps
to the thread start lines of the control block at the quad border (``u_ctrl.u_regs.start_r``
to ``i_start``), -5 ps to a request into the slice (``i_req`` to ``s1_op_r``) and -4 ps to
the fetch request at the quad border. The first two are registers that drive their ports
directly, under budgets of 116 and 111 ps. The load answer of the own quad reaches the quad
border 2,324 ps after the clock and is written into its load slot with 17 ps to spare.

.. list-table:: Reduced cluster synthesis (``make synth-reduced``, RTL of commit 3c78a3f)
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 899,571
   * - Registers
     - 179,012
   * - Area
     - 186,998 um2
   * - Macros
     - 8 ``fakeram7_256x256``, 40 ``fakeram7_128x64``, 80 ``fakeregfile_128x64``
   * - Run
     - 526 s of processor time with 4 threads, 3.6 GB peak
   * - Worst slack
     - +54 ps by the layout estimate, the first partial products of a thread's multiplier
       in one quad (``g_quad[0]``, ``u_thread.ex_source_r[8]`` to ``u_thread.u_mul.part_r[127]``).
       The run on commit 8aae4d2 missed by 29 ps on the 162-bit add of the FPU pipe's stage A
       (``u_fpu.u_pipe.carry_3_r`` to ``u_fpu.u_pipe.total_4_r[161]``)

This run is on the RTL with the reset pipeline, the split counters and the FPU add split
between stages A and L (commits f1fc1cd, 859a844, dafce6c and c2cff8f). The reduced cluster
now meets 2.5 ns in the whole-design estimate and clears the goal of 20 ps. No FPU path is
among the latest paths of the estimate. The four latest paths between registers are all
multiplier partial products, at +4 to +7 ps against the 2,450 ps aimed at, behind an operand
select register that drives 54 and 65 loads. The whole-design figure also counts four nets
with many register loads (64 on the slice substitution map of the threads), whose buffers are
left to layout.

The run of ``make synth-reduced`` on commit 4686a89, for the gate-level run, gave 971,806
cells, 193,787 registers and 199,906 um2 with 9 ``fakeram7_256x256`` (the banks and the
trace buffer), and met 2.5 ns by 53 ps in the whole-design estimate, on a thread's path from
``ex_source_r`` to ``mem_result_r`` in ``g_quad[1]``. It took 246 s of processor time with
three threads.

On commit b2bb84d, the RTL of the release sign-off, ``make synth-reduced`` gave 970,137
cells, 193,834 registers and 199,789 um2 with the same macros, and missed 2.5 ns by 15 ps in
the whole-design estimate. The latest path is the fetch request of a thread across the quad
border into the read of an I-cache tag array (``g_quad[0]`` ``u_thread.u_fetch.pc_r[12]`` to
``g_icache[0]`` ``u_icache.g_way[1].u_tag.o_rdata[5]``), which an earlier flat build had met
by 20 ps. The RTL of that path did not change between the two commits, and the quad's own
build on commit b2bb84d meets by 56 ps with the same fetch request as its latest path. It
took 248 s of processor time with three threads and 4.3 GB at its peak, and its netlist is
the one of the gate-level run on that commit. The reduced cluster is laid out unit by unit,
so no layout times this path.

The reset paths are well clear of the limit in the same estimate. The latest path from a
reset leaf runs from the router's leaf (``u_reset_pipe.g_leaf[11].leaf_r``) to
``o_mesh_credit`` with 732 ps to spare against the aim, and the latest paths of the fabric
reset run from ``i_axi_rst_n`` to ``o_axi_rready`` and ``o_axi_bready`` (+69 and +75 ps
against the aim) and into the block engine's request queue (+191 ps). No path of a reset
leaf into a register is among the 200 endpoints of the ideal-clock report.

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
       synth``, commit 8aae4d2), +20 (``make synth-reduced``), -15 whole design (``make
       synth-reduced``, commit b2bb84d)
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
     - +17 quad path list (``make synth``, commit 8aae4d2), +22 quad estimate against its aim
       (``make synth``, commit 3c78a3f)
   * - ``o_rsp`` of a slice
     - ``i_lrsp_valid`` of its quad
     - Response return through the cache switch
     - -75 top-level estimate against its aim (``make synth``, commit 3c78a3f), -67 (commit
       47ae331), -46 (commit 2714110)
   * - ``u_thread.ex_source_r``
     - ``u_thread.u_fetch.pc_r``
     - Branch compare and the redirect select into the fetch pc
     - -96 whole design (``make synth``, commit af5ff29), not among the latest paths of the
       quad's estimate (``make synth``, commit 3c78a3f)
   * - ``u_thread.id_insn_r``
     - ``u_thread.u_fetch.pc_r``
     - Target of a jump or a branch predicted taken in decode, and the redirect select
     - +36 quad estimate against its aim (``make synth``, commit 3c78a3f)
   * - ``u_thread.u_csr.mcycle_r``
     - ``u_thread.u_csr.mcycle_r``
     - The 64-bit increment of the cycle counter
     - -136 whole design (``make synth``, commit 8aae4d2)
   * - ``u_fpu.u_pipe.carry_3_r``
     - ``u_fpu.u_pipe.total_4_r``, since commit c2cff8f ``u_fpu.u_pipe.high_one_4_r``
     - The 162-bit carry-propagate add of the FPU pipe's stage A, since commit c2cff8f its
       upper 81 bits plus one
     - -29 whole design (``make synth-reduced``, commit 8aae4d2), -42 whole quad (``make
       synth-units``, commit 3c78a3f), -196 whole design (``make synth``, commit 47ae331),
       not among the latest since the add was split into three parts (commit 4ebe32b)
   * - ``u_fpu.u_idiv.neg_rem_r``
     - ``u_fpu.u_idiv.remainder_r``
     - High half of the integer divider's final add with the divisor folded in, and the
       choice of the restored remainder by the sign of the plain one
     - +47 (``make synth-unit UNIT=alp_fpu``)
   * - ``u_thread.ex_source_r``
     - ``u_thread.u_mul.part_r``
     - Operand bypass select and the first 16 by 16 partial products, 43 cells
     - +20 (``make synth-reduced``, release before), +54 whole design (``make synth-reduced``,
       commit 3c78a3f), -217 whole design (``make synth``, commit 3c78a3f)
   * - ``u_thread.mem_addr_r``, ``u_thread.mem_insn_r``
     - ``u_slice.s1_op_r``, read address of the slice data ways
     - Placement and launch on the local path, then the entry select of the slice;
       the request valid reaches the slice port 1,762 ps after the clock
     - +14 (``make synth``, release before)

Latest endpoints of the full cluster
------------------------------------

The lists below give the 20 latest endpoints of ``make synth``. The first row of each is the
latest path of the timing of the whole design, whose slack is the run's figure against the
full 2,500 ps. The other rows are the latest paths of the estimates of the top
level and of the kept quad and slice, whose slacks are against the share of the period that
each build aims at. That aim leaves 24 ps of the period unused at the top level, 16 ps in the
quad and 30 ps in the slice in both runs. The ideal-clock list of the same runs names only
wide nets that layout buffers (see Synthesis) and is not used here.

The run before is that of commit 47ae331, whose RTL is the RTL of the three-stage multiplier
and of the FPU's stage L change. It misses the clock by 196 ps, with 3,422,806 cells, in
636 s of processor time with 4 threads and 10.0 GB at its peak.

.. list-table:: Before (``make synth``, RTL of commit 47ae331)
   :header-rows: 1

   * - From
     - To
     - Build
     - Slack (ps)
     - Class
   * - ``g_quad[7]`` ``u_fpu.u_pipe.carry_3_r[81]``
     - ``u_fpu.u_pipe.high_one_4_r[77]``
     - whole
     - -196
     - A
   * - ``g_slice[7]`` ``o_rsp[74]``
     - ``g_quad[7]`` ``i_lrsp_valid[0]``
     - top
     - -67
     - B
   * - ``u_ctrl.u_regs.msip_r[22]``
     - ``g_quad[5]`` ``i_msip[2]``
     - top
     - -38
     - C
   * - ``u_ctrl.u_regs.msip_r[19]``
     - ``g_quad[4]`` ``i_msip[3]``
     - top
     - -38
     - C
   * - ``u_ctrl.u_regs.msip_r[24]``
     - ``g_quad[6]`` ``i_msip[0]``
     - top
     - -38
     - C
   * - ``u_victim.out_valid_r``
     - ``o_mreq_valid``
     - slice
     - -37
     - D
   * - ``u_thread.u_fetch.pc_r[13]``
     - ``o_fetch_valid[1]``
     - quad
     - -28
     - E
   * - ``err_stale_r``
     - ``o_err_stale``
     - slice
     - -27
     - D
   * - ``i_req_valid``
     - ``s1_op_r[75]``
     - slice
     - -14
     - F
   * - ``i_req_valid``
     - ``s1_op_r[85]``
     - slice
     - -13
     - F
   * - ``i_req_valid``
     - ``s1_op_r[65]``
     - slice
     - -13
     - F
   * - ``i_req_valid``
     - ``s1_op_r[70]``
     - slice
     - -12
     - F
   * - ``err_corrected_r``
     - ``o_err_corrected``
     - slice
     - -8
     - D
   * - ``s2_op_r[30]``
     - ``o_rsp[75]``
     - slice
     - -7
     - B
   * - ``u_thread.u_csr.pmp_addr_r[197]``
     - ``o_fetch_valid[3]``
     - quad
     - -7
     - E
   * - ``s2_op_r[22]``
     - ``wdata_in[61]`` of a data-way macro
     - slice
     - +7
     - G
   * - ``u_mshr.count_r[24]``
     - ``s1_op_r[61]``
     - slice
     - +11
     - F
   * - ``s2_op_r[22]``
     - ``wdata_in[43]`` of a data-way macro
     - slice
     - +13
     - G
   * - ``s2_op_r[22]``
     - ``wdata_in[37]`` of a data-way macro
     - slice
     - +15
     - G
   * - ``u_thread.u_csr.pmp_cfg_r[28]``
     - ``o_fetch_valid[2]``
     - quad
     - +23
     - E

The run after is that of commit 2714110, with the three changes described below. It misses
the clock by 153 ps, with 3,420,587 cells (area 1,493,933 um2), in 528 s of processor time
with 2 threads and 8.3 GB at its peak.

.. list-table:: After (``make synth``, RTL of commit 2714110)
   :header-rows: 1

   * - From
     - To
     - Build
     - Slack (ps)
     - Class
   * - ``g_quad[7]`` ``u_fpu.u_pipe.u_f2i.rounded_r[0]``
     - ``u_fpu.u_pipe.ctl_5_r[68]``
     - whole
     - -153
     - H
   * - ``g_slice[6]`` ``o_rsp[74]``
     - ``g_quad[6]`` ``i_lrsp_valid[0]``
     - top
     - -46
     - B
   * - ``g_slice[0]`` ``o_rsp[73]``
     - ``g_quad[0]`` ``i_lrsp_valid[0]``
     - top
     - -43
     - B
   * - ``u_victim.out_valid_r``
     - ``o_mreq_valid``
     - slice
     - -31
     - D
   * - ``err_stale_r``
     - ``o_err_stale``
     - slice
     - -28
     - D
   * - ``u_mem_switch.g_response[4].rsp_valid_r``
     - ``g_slice[4]`` ``i_mrsp_valid``
     - top
     - -17
     - D
   * - ``g_slice[0]`` ``o_rsp[73]``
     - ``g_quad[0]`` ``i_lrsp_valid[3]``
     - top
     - -16
     - B
   * - ``err_corrected_r``
     - ``o_err_corrected``
     - slice
     - -10
     - D
   * - ``i_req_valid``
     - ``s1_op_r[58]``
     - slice
     - -7
     - F
   * - ``err_tag_r``
     - ``o_err_tag``
     - slice
     - -7
     - D
   * - ``i_req_valid``
     - ``s1_op_r[96]``
     - slice
     - -5
     - F
   * - ``s2_op_r[25]``
     - ``wdata_in[3]`` of a data-way macro
     - slice
     - +3
     - G
   * - ``s2_op_r[25]``
     - ``wdata_in[2]`` of a data-way macro
     - slice
     - +4
     - G
   * - ``i_req_valid``
     - ``s1_op_r[57]``
     - slice
     - +5
     - F
   * - ``s2_op_r[25]``
     - ``wdata_in[35]`` of a data-way macro
     - slice
     - +5
     - G
   * - ``i_req[85]``
     - ``s1_op_r[20]``
     - slice
     - +8
     - F
   * - ``u_thread.mem_size_r[4]``
     - ``o_fetch_valid[1]``
     - quad
     - +9
     - E
   * - ``u_thread.mem_size_r[4]``
     - ``o_fetch_valid[0]``
     - quad
     - +15
     - E
   * - ``s2_op_r[25]``
     - ``wdata_in[10]`` of a data-way macro
     - slice
     - +16
     - G
   * - ``u_thread.u_mul.b_r[63]``
     - ``u_thread.u_mul.correction_r[63]``
     - quad
     - +23
     - I

The classes are these:

===== =======================================================================================
Class Paths
===== =======================================================================================
A     Upper half of the FPU pipe's stage A add with its carry in
B     Answer of a slice to its own quad: the S2 decision, the switch's bypass of the return
      stages and the load answer valid at the quad border
C     Software interrupt lines from the control block into the quads
D     Registers of the slice and the memory switch that drive a port under a small budget,
      because the logic behind the port on the other side is deep
E     Fetch request of a thread at the quad border, through the PMP match of the block
F     Request into the slice's S1 register
G     Write data of S2 into the slice's data-way macros
H     F2I result of the FPU pipe (rounded in stage A, negated, checked against its limit and
      chosen into the bypass field in stage L)
I     Multiplier operand into the correction register of its last stage
===== =======================================================================================

Three classes were changed in the RTL. The FPU pipe's add is now split into three parts of
55, 54 and 54 bits (FPU chapter), so no adder of stage A is longer than 55 bits, and class A
has left the list. The quad registers its ``i_msip`` lines at the port (thread chapter), which
gives the control block's registers the whole period into the quad, and class C has left the
list. A software interrupt is seen one cycle later. The slice now takes the fields of its
answer from the queue or from S2 by the queue's valid alone (slice chapter), so that the S2
decision reaches only ``o_rsp_valid``. Class B improved from -67 to -46 ps but still misses.
Its slack is set by the border times that synthesis gives the two kept modules, and the
answer still reaches the quad border about 1.6 ns after the clock, because the slice is built
to the time that the border leaves it and not as early as it could be. The answer cannot be
registered without a fifth cycle in the local load-to-use latency, which must stay at 4.
Classes D to G and I were not changed, and class H is new in the timing of the whole.

The reduced cluster (``make synth-reduced``, commit 2714110, 906,174 cells, 235 s of processor
time with 2 threads, 3.3 GB) misses the clock by 82 ps, where the run on commit 3c78a3f met by
54 ps. Its latest path in the timing of the whole is the carry out of the low part of the FPU
pipe's stage A (``u_fpu.u_pipe.sum_3_r[3]`` to ``u_fpu.u_pipe.low_carry_4_r``), which stage L
uses to choose the middle part. The quad's own estimate in the same run puts that path at
-9 ps against its aim, that is +41 ps against the period. The reduced cluster was not run on
the RTL between these two commits.

Commit db35f8b changes the paths of class H and of the low part's carry. The +1 of an
effective subtraction is now registered as bit 0 of the tree's carry vector, so the low part
of stage A adds two operands without a carry in. The F2I unit negates its result and checks
the limit in stage A beside the increment, so stage L only places the registered result in
the bypass field. The runs on that commit gave these figures, and the full cluster has not
been run again.

.. list-table:: FPU timing before and after commit db35f8b
   :header-rows: 1

   * - Target
     - Before (commit 2714110)
     - After (commit db35f8b)
     - Latest path after
   * - ``make synth-unit UNIT=alp_fpu``
     - +68 ps
     - +56 ps, 42,209 cells
     - a step of the integer divider (``u_idiv.carry_r[34]`` to ``u_idiv.remainder_r[66]``)
   * - ``make synth-unit UNIT=alp_quad``
     - +63 ps
     - +47 ps, 259,077 cells
     - the middle part of stage A with its carry in (``u_fpu.u_pipe.carry_3_r[55]`` to
       ``u_fpu.u_pipe.mid_one_carry_4_r``)
   * - ``make synth-reduced``
     - -82 ps
     - +55 ps, 905,858 cells, 226 s of processor time with 3 threads, 4.0 GB
     - the branch decision of a thread into the fetch pc
       (``g_quad[0]`` ``u_thread.ex_source_r[2]`` to ``u_thread.u_fetch.pc_r[39]``)
   * - ``make synth``
     - -153 ps (class H)
     - not run
     -

No FPU path is among the latest of the reduced cluster, either in the timing of the whole or
in the ideal-clock list. The unit runs lost 12 and 16 ps, which is within the movement of
these estimates from run to run, and the latest path of the quad is the middle part of
stage A, whose RTL did not change.

A path inside a kept module is timed twice in ``make synth``: in the module's own build,
and in the timing of the whole design, which takes the longer wires of the whole die and the
netlist without the repair of the module build. The FPU paths of classes A and H met in the
quad's own build of both runs, where the aim leaves 16 ps and no register fans out across a
border, and lost their 153 to 196 ps in the timing of the whole alone, so the cause is the
wire model of that timing and the lesser repair, not fanout across the hierarchy or the aim.
A unit run is therefore a guide only for paths that keep more than about 200 ps in it (the
quad met by 77 ps in ``make synth-units`` while the FPU inside it missed by 196 ps in the
whole design), and it says nothing of paths across kept borders (classes B to D), whose
unit ports get the budgets of the constraints rather than the border times of the cluster.


Equivalence and gate-level simulation
-------------------------------------

Each unit netlist is compared with a reference built from its RTL. Registers may be
merged or moved, and macros are compared at their pins. How an unknown value of the
reference is compared is given with the unit-by-unit results of the reduced cluster.

``make pnr`` proves every netlist that it lays out and simulates the cluster that those
netlists make up. After the layout of each unit it runs ``make equiv-routed-unit
EQ_UNIT=<module>``, which proves the routed netlist against the RTL. It then runs
``make gls-pnr`` on the netlist of ``make synth-reduced-hier``, which joins the synthesized
netlists of the units and of the top level. A failure of any of these fails ``make pnr``.
``make equiv-routed-top`` proves the routed netlist of ``make pnr-top`` against the RTL of
``alp_cluster`` with the units as black boxes on both sides, and is run after that target. The figures are given in sections Routed netlists of the hierarchical
layout and Gate-level simulation.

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
cluster on its own.

The reduced cluster is therefore proved unit by unit (``make equiv-reduced-units``) on the
netlist of ``make synth-reduced-hier``, which keeps the hierarchy of the top level. In that
netlist each module of ``REDUCED_UNITS`` is the netlist of ``make synth-reduced-unit``, built
with the parameters of its instance, and the top level is synthesized on its own with those
modules as black boxes, so that it holds only the logic between the units. Each module is
proved against its RTL with the stages of its own synthesis as hints
(``make equiv-unit EQ_FROM=reduced``). The top module is then proved against the RTL of
``alp_cluster`` with the same modules as black boxes on both sides. Together the proofs
cover every cell of that netlist. The flat netlist of ``make synth-reduced``, which the
gate-level run takes, comes from a synthesis of its own and is not covered.

A first try kept the units inside one synthesis of the whole reduced cluster. Its stages
were again too large for the check, and the proof of the router alone gave no answer in
1,200 s, so each unit is now synthesized on its own.

.. list-table:: Equivalence of the reduced cluster unit by unit, synthesized netlists
   (``make equiv-reduced-units``)
   :header-rows: 1

   * - Module
     - RTL
     - Cells
     - Unknown values
     - Result
     - Proof time
   * - ``alp_barrier``
     - b2bb84d
     - 518
     - strict
     - equivalent
     - 1 s
   * - ``alp_axi_iso_lite``
     - b2bb84d
     - 402
     - strict
     - equivalent
     - 1 s
   * - ``alp_barrier_tree``
     - b2bb84d
     - 248
     - strict
     - equivalent
     - 1 s
   * - ``alp_axi_iso_master``
     - b2bb84d
     - 4,618
     - don't care
     - equivalent
     - 2 s
   * - ``alp_bank``
     - b2bb84d
     - 1,586
     - strict
     - equivalent
     - 1 s
   * - ``alp_ctrl``
     - b2bb84d
     - 8,595
     - don't care
     - equivalent
     - 5 s
   * - ``alp_trace``
     - ac73207
     - 53,995
     - don't care
     - equivalent
     - 12 s
   * - ``alp_router``
     - b2bb84d
     - 47,470
     - don't care
     - equivalent
     - 19 s
   * - ``alp_mesh_if``
     - b2bb84d
     - 23,236
     - don't care
     - equivalent
     - 11 s
   * - ``alp_block_engine``
     - b2bb84d
     - 21,188
     - don't care
     - equivalent
     - 8 s
   * - ``alp_icache``
     - b2bb84d
     - 33,918
     - don't care
     - equivalent
     - 14 s
   * - ``alp_mem_switch``
     - b2bb84d
     - 25,416
     - don't care
     - equivalent
     - 6 s
   * - ``alp_slice``
     - b2bb84d
     - 99,309
     - don't care
     - equivalent
     - 55 s
   * - ``alp_cache_switch``
     - b2bb84d
     - 25,924
     - strict
     - equivalent
     - 6 s
   * - ``alp_quad``, in parts
     - b2bb84d
     - 268,394
     - don't care
     - equivalent
     - 80 s in four steps
   * - Top level, units as black boxes
     - b2bb84d
     - 94
     - strict
     - equivalent
     - 2 s

``make equiv-reduced-units`` passed in one run of 4 minutes on the RTL of commit b2bb84d, as
it had in 5 minutes on commit 4686a89 and in 15 minutes on commit 3c78a3f with the tools of
commit f0877ce, when the trace unit did not exist and the top level had 91 cells. Between
commits 4686a89 and b2bb84d the control block, the trace unit, the slice and the quad
changed, and the other modules gave the same cell counts on both commits. It proves each
module with ``make equiv-unit EQ_FROM=reduced``, the quad with ``make equiv-reduced-parts``
and the top level with ``make equiv-reduced-top``, each with a budget of 1,200 s and 4 GB
(``EQ_RSS_GB=4``). The netlists are those of ``make synth-reduced-hier`` and, for the parts
of the quad, ``make synth-reduced-parts``. Proof times are the wall time of the check alone,
with two threads, on a machine shared with other jobs. They changed by up to a factor of
four with its load between runs. Every proof starts from power-up with no reset held. The
flat netlist of ``make synth-reduced`` is not covered and was not proved.

The column Unknown values gives how an x of the reference is compared. Under strict the
netlist must match the reference whatever value the x takes. Under don't care an x of the
reference may be matched by any value, so a netlist that differs from the RTL only where
the RTL is x still passes. The check takes don't care for a module whose reference holds an
x, an undriven net or a case pragma, and strict for the others. Every reference under don't
care holds x constants, and those of the AXI4 isolation stage, the router and the mesh
interface also hold reads past the end of an array (see Setup fault).

.. list-table:: The modules proved under don't care, run again by hand with unknown values
   compared strictly (RTL of commit 3c78a3f)
   :header-rows: 1

   * - Module
     - Result
     - Proof time
   * - ``alp_axi_iso_master``
     - no answer, a failure (no relation found between the registers)
     - 465 s (budget 600 s)
   * - ``alp_router``
     - no answer, a failure (12,045 compare points open)
     - 594 s (budget 600 s)
   * - ``alp_mesh_if``
     - no answer, a failure (no relation found between the registers)
     - 557 s (budget 600 s)
   * - ``alp_ctrl``
     - equivalent
     - 17 s
   * - ``alp_block_engine``
     - equivalent
     - 30 s
   * - ``alp_icache``
     - equivalent
     - 48 s
   * - ``alp_mem_switch``
     - equivalent
     - 23 s
   * - ``alp_slice``
     - equivalent
     - 434 s (budget 1,200 s)
   * - ``alp_thread`` (part of the quad)
     - equivalent
     - 95 s
   * - ``alp_fpu`` (part of the quad)
     - equivalent
     - 64 s

Each of these ran from power-up with the job of ``make equiv-unit EQ_FROM=reduced``, and
only the reading of x changed. Only the AXI4 isolation stage, the router and the mesh
interface need don't care. The quad was not run whole, but its parts pass strictly and the
other steps of its proof hold no x, so it does not need don't care either.
The synthesized trace unit of commit 4686a89, whose reference also holds x constants, was
run the same way by hand and is equivalent under strict comparison as well, in 13 s. The
other units of that commit were not run strictly.

Setup fault
~~~~~~~~~~~

The earlier runs gave no answer for the AXI4 isolation stage, the router and the mesh
interface because of the way unknown values were compared, not because of their size. Each
of them reads an array whose size is not a power of two at an index that can point past its
end. The isolation stage reads its twelve open write bursts at the head of a 4-bit FIFO
(``wr_beats_r[wq_head]``). The router's allocator reads its five output ports at the 3-bit
route of a packet, and its crossbar reads its five inputs at a 3-bit grant. The mesh
interface reads the five flits of a line write and its six packet sources at 3-bit indexes.
The reference gives x for such a read, and synthesis, which warns of each of these reads, is
free to give any value there. Compared strictly, the check has to prove that no such read
can occur. For the isolation stage that depends on the contents of FIFO storage that no
reset sets, which is not a relation between the registers of the two netlists. Run
strictly on this RTL, none of the three gives an answer (table above).

The strict proof of the isolation stage was also run from both of its resets held for two
clocks. It again found no relation between the registers, in 560 s of its 600 s budget, and
the check named the registers that the reset leaves unset as the likely cause. That is not
the cause. The reset sets the same 69 registers in the reference and in the netlist, and
leaves the same 1,019 unset, as the check lists them for each design. Synthesis kept every
one of the 1,088 registers, with none merged, copied or re-encoded, each storing its written
value and read from the inverting output of the ASAP7 flip-flop.

The check takes an x of the reference as don't care wherever the reference holds one (Tool
flow, Equivalence and gate-level simulation), which is the freedom that synthesis takes at
such a read. Under that setting every unit of the reduced build is proved from power-up.

Proof of the quad
~~~~~~~~~~~~~~~~~

The synthesis writes the inner stages of a large design packed, in a form that the check
of this release cannot read, and it packs those of the quad. The proof of the whole quad
therefore ran without the stages as hints. It gave no answer in 2,400 s, with 1,048 compare
points still open, and a second run with a budget of 7,200 s was stopped after 17 minutes,
once the proof in parts had passed. The stages of every other unit, and those of the thread
and the FPU, are written plain.

The quad is therefore proved in parts (``make equiv-reduced-parts EQ_UNIT=alp_quad``), as
the reduced cluster is proved unit by unit. Its parts are the thread and the FPU
(``unit_parts_alp_quad`` in ``syn/units.mk``). ``make synth-reduced-parts UNIT=alp_quad``
synthesizes each part on its own and the quad's own logic with the parts as black boxes,
and joins the netlists. Each part is proved against its RTL with its own stages as hints,
and the quad's logic against the RTL of ``alp_quad`` with the parts as black boxes on both
sides. The joined netlist is then the reference for the flat netlist of
``make synth-reduced-unit``, which is the netlist that was laid out. The thread is proved
once for its four instances, because its thread number is an input of the module. Each step
shows that every power-up of its netlist acts as a power-up of its reference, so the steps
together carry the RTL to the flat netlist.

.. list-table:: Proof of the quad in parts (``make equiv-reduced-parts EQ_UNIT=alp_quad``)
   :header-rows: 1

   * - Step
     - Reference
     - RTL
     - Cells
     - Unknown values
     - Result
     - Proof time
   * - ``alp_thread``
     - RTL
     - b2bb84d
     - 55,430
     - don't care
     - equivalent
     - 25 s
   * - ``alp_fpu``
     - RTL
     - b2bb84d
     - 42,209
     - don't care
     - equivalent
     - 18 s
   * - Logic of the quad
     - RTL, thread and FPU as black boxes
     - b2bb84d
     - 19
     - strict
     - equivalent
     - 1 s
   * - Flat netlist
     - joined netlist of the three steps above
     - b2bb84d
     - 268,394
     - no x in the reference
     - equivalent
     - 36 s

The flat netlist is the one that was laid out (section Unit layout results). The logic of
the quad now holds the four registers of the software interrupt lines. On commit 4686a89 the
same four steps passed with 55,996, 41,989, 7 and 266,864 cells in 189 s, and on commit
3c78a3f with 52,974, 41,806, 7 and 257,521 cells in 237 s.

Routed netlists
~~~~~~~~~~~~~~~

The routed netlist of every unit in the table of section Unit layout results was proved
against the RTL of its layout with the stages of the unit's synthesis as hints
(``make equiv-unit EQ_FROM=routed EQ_UNIT=<module>``), with the budgets given above, on
commit 3c78a3f with the tools of commit f0877ce. On commit 3c78a3f each layout started from
a netlist of ``make synth-reduced-unit`` that is identical to the one proved above, stages
included. The units laid out again on commit 4686a89 were proved in the same way on that
commit, and those laid out again on commit b2bb84d on that commit, each in one run with a
budget of 1,200 s and 4 GB. The mesh interface of commit 2230f8e and the slice of commit
7a306ce were proved in the same way, with a budget of 4 GB, and their logs kept no cell count
of the routed netlist. The routed quad was proved
against its flat synthesized netlist (``make equiv-routed-synth EQ_UNIT=alp_quad``), which
carries the proof in parts on to the layout, because a proof from the RTL would again find
no stages that it can read.

.. list-table:: Equivalence of the routed unit netlists (``make equiv-unit EQ_FROM=routed``)
   :header-rows: 1

   * - Module
     - RTL
     - Cells
     - Unknown values
     - Result
     - Proof time
   * - ``alp_barrier``
     - 3c78a3f
     - 757
     - strict
     - equivalent
     - 1 s
   * - ``alp_axi_iso_lite``
     - 3c78a3f
     - 770
     - strict
     - equivalent
     - 1 s
   * - ``alp_barrier_tree``
     - 3c78a3f
     - 342
     - strict
     - equivalent
     - 2 s
   * - ``alp_axi_iso_master``
     - 3c78a3f
     - 6,721
     - don't care
     - equivalent
     - 5 s
   * - ``alp_bank``
     - 3c78a3f
     - 3,790
     - strict
     - equivalent
     - 2 s
   * - ``alp_ctrl``
     - b2bb84d
     - 13,108
     - don't care
     - equivalent
     - 5 s
   * - ``alp_trace``
     - b2bb84d
     - 53,720
     - don't care
     - equivalent
     - 17 s
   * - ``alp_router``
     - 3c78a3f
     - 64,193
     - don't care
     - equivalent
     - 33 s
   * - ``alp_mesh_if``
     - 2230f8e
     - not recorded
     - don't care
     - equivalent
     - not recorded
   * - ``alp_block_engine``
     - 3c78a3f
     - 28,379
     - don't care
     - equivalent
     - 13 s
   * - ``alp_icache``
     - 4686a89
     - 55,382
     - don't care
     - equivalent
     - 22 s
   * - ``alp_mem_switch``
     - 3c78a3f
     - 38,366
     - don't care
     - equivalent
     - 12 s
   * - ``alp_slice``
     - 7a306ce
     - not recorded
     - don't care
     - equivalent
     - under 2 min with the reference's synthesis
   * - ``alp_cache_switch``
     - 4686a89
     - 40,509
     - strict
     - equivalent
     - 5 s
   * - ``alp_quad``, against its synthesized netlist
     - b2bb84d
     - 348,142
     - no x in the reference
     - equivalent
     - 9 s

Cells are those of the routed netlist, with the buffers and the clock tree of the layout.
Tap and fill cells are not in it. The routed netlists of the cache switch and the quad hold
28 and 128 registers fewer than their synthesized netlists, on every commit that they were
laid out on, and are equivalent all the same.
The bank was laid out twice, and the table gives the netlist of its second layout. The
netlist of the first layout passed as well. The slice was laid out twice on commit b2bb84d,
and the table gives the netlist of its second layout, whose check passes. The netlist of
its first layout was not proved.

Routed netlists of the hierarchical layout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make equiv-routed-unit`` proves a unit as ``make equiv-unit EQ_FROM=routed`` does, and the
quad as ``make equiv-reduced-parts`` followed by ``make equiv-routed-synth``, with the parts
of the quad synthesized first where they are missing. It ends with one pass or fail line
that gives its wall time. Each of its jobs has a budget of 1,200 s and 8 GB, and a job that
ends without an answer fails. ``make equiv-routed`` runs it on every module of
``REDUCED_UNITS`` and then runs ``make equiv-routed-top`` on the layout of ``make pnr-top``.

Every module of ``REDUCED_UNITS`` was laid out with ``make pnr PNR_UNIT=<module>
PNR_TARGET=report`` on the RTL of commit 7a306ce, and every layout passed its check. Each
routed netlist was then proved with ``make equiv-routed-unit`` on the same RTL, one target
at a time, with two threads on a machine shared with the layout runs. The synthesized
netlist of every unit that was laid out is identical to the one that ``make
synth-reduced-unit`` gives again on that RTL.

.. list-table:: Equivalence of the routed unit netlists (``make equiv-routed-unit``, RTL of
   commit 7a306ce)
   :header-rows: 1

   * - Module
     - Cells
     - Unknown values
     - Result
     - Wall time
     - Peak memory
   * - ``alp_barrier``
     - 757
     - strict
     - equivalent
     - 1 s
     - 189 MB
   * - ``alp_axi_iso_lite``
     - 770
     - strict
     - equivalent
     - 2 s
     - 217 MB
   * - ``alp_barrier_tree``
     - 347
     - strict
     - equivalent
     - 2 s
     - 174 MB
   * - ``alp_axi_iso_master``
     - 6,721
     - don't care
     - equivalent
     - 4 s
     - 284 MB
   * - ``alp_bank``
     - 3,790
     - strict
     - equivalent
     - 3 s
     - 193 MB
   * - ``alp_ctrl``
     - 13,108
     - don't care
     - equivalent
     - 7 s
     - 457 MB
   * - ``alp_trace``
     - 53,995
     - don't care
     - equivalent
     - 35 s
     - 1,419 MB
   * - ``alp_router``
     - 64,193
     - don't care
     - equivalent
     - 52 s
     - 1,723 MB
   * - ``alp_mesh_if``
     - 32,826
     - don't care
     - equivalent
     - 33 s
     - 983 MB
   * - ``alp_block_engine``
     - 29,234
     - don't care
     - equivalent
     - 16 s
     - 790 MB
   * - ``alp_icache``
     - 55,382
     - don't care
     - equivalent
     - 77 s
     - 907 MB
   * - ``alp_mem_switch``
     - 38,366
     - don't care
     - equivalent
     - 15 s
     - 764 MB
   * - ``alp_slice``
     - 157,147
     - don't care
     - equivalent
     - 169 s
     - 3,415 MB
   * - ``alp_cache_switch``
     - 40,509
     - strict
     - equivalent
     - 15 s
     - 680 MB
   * - ``alp_quad``, in parts and through its synthesized netlist
     - 355,487
     - don't care for the thread and the FPU, no x in the other steps
     - equivalent
     - 212 s
     - 1,877 MB

Cells are those of the routed netlist. The wall time is that of the whole target, the build
of the reference included. Peak memory is the largest that the check reported for any job
of the target. The 15 targets took 643 s of wall time together. The quad's time holds the
synthesis of its parts, the thread (56,122 cells), the FPU (42,209) and the quad's own logic
(19), and five proofs: the thread in 51 s, the FPU in 31 s, the quad's logic in 1 s, the
flat netlist against the joined one in 59 s and the routed netlist against the flat one in
30 s.

``make equiv-routed-top`` takes the routed netlist of ``make pnr-top`` (``EQ_TOP_NETLIST``)
with the stages of the top level's synthesis in ``make synth-reduced-hier`` as hints. The
stock flow leaves tap, fill and decap cells out of the routed netlist. A netlist that keeps
them still passes, because the check drops an instance of a cell that has no model only
when none of its pins is connected, and its verdict then gives the number of instances
dropped. Until the top level was laid out, the target was run on the synthesized top level
of ``make synth-reduced-hier`` and on the netlist that the router's database held after the
clock tree of a first layout of the top level, written out with its tap cells. With one AND
gate of the synthesized netlist changed to an OR gate the target fails as not equivalent.

.. list-table:: Equivalence of the top level with the units as black boxes
   (``make equiv-routed-top``, RTL of commit 7a306ce)
   :header-rows: 1

   * - Netlist
     - Cells
     - Unknown values
     - Result
     - Wall time
     - Peak memory
   * - Synthesized top level of ``make synth-reduced-hier``
     - 428, of which 18 are unit instances
     - strict
     - equivalent
     - 5 s
     - 240 MB
   * - Top level after the clock tree of ``make pnr-top``, tap cells kept
     - 145,679, of which 56,863 are tap cells, dropped by the check, and 18 are unit
       instances
     - strict
     - equivalent
     - 5 s
     - 294 MB
   * - Routed top level of ``make pnr-top``
     - not run, the top level had not been laid out
     -
     -
     -
     -

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

``make gls`` runs two synthesized netlists in the simulator with the ASAP7 cell models and
no timing, every flip-flop starting unknown.

``make gls-ctrl`` holds every input of ``alp_ctrl`` at its idle value and holds reset for
16 clocks. For 64 clocks after reset every control output (ready, valid, the thread start
and stop lines, the block command valid, the barrier controls, the defect map, the memory
size, the interrupt and the trace controls) must be known. With reset never asserted the
same testbench fails, because the control registers stay unknown. ``make
gls-ctrl-noreset`` runs a copy of the testbench with ``i_rst_n`` high from the start and
passes only on that failure.

The testbench was written before the block engine and left the stale count and the
engine's error inputs unconnected, so they floated at high impedance, and it did not check
the block command valid. It now ties them idle and checks the valid (commit c81163b). On the
RTL of commit 3c78a3f the netlist passes (``make gls-ctrl``), and a copy of the earlier
testbench run on the same netlist passes too. Without reset every one of the 64 checked
cycles shows unknown control outputs, as ``make gls-ctrl-noreset`` requires. The netlist is
that of the ``alp_ctrl`` row of the unit table, and each run took 5 s of processor time,
synthesis included. The earlier pass was on the RTL of commit 4f20596.

The control block of release 1.1 drives the trace unit (enable, stall and stop mode, the
thread mask, the read pointer and the clear of the lost count). The testbench tied the trace
inputs idle but left these outputs unconnected, so they were not checked, and its signals
for the thread request input and the answer output were narrower than the ports (122 and 79
bits against 126 and 84). It now connects and checks the trace outputs and gives both
signals the width of the port. On the RTL of commit 4686a89, with the netlist of ``make
synth-unit UNIT=alp_ctrl`` (9,323 cells), ``make gls-ctrl`` passes with both the earlier and
the current testbench, and ``make gls-ctrl-noreset`` passes, with unknown control outputs in
all 64 checked cycles. Each run took under 3 s of wall time, synthesis included. On commit
b2bb84d, whose control block reads the lost count as 0 until its clear has reached the trace
unit, the netlist has 9,284 cells, ``make gls-ctrl`` passes and ``make gls-ctrl-noreset``
passes with unknown control outputs in all 64 checked cycles.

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

The cluster leaves reset two cycles after ``i_rst_n`` rises (interface specification,
section Reset), and the testbench needs no change for this latency. It releases
``i_axi_rst_n`` one cycle before ``i_rst_n`` and then waits for every ready and every
answer, so the two cycles only delay the first register read. Its check of the control
outputs starts when ``i_rst_n`` rises and so also covers the last two cycles of the
cluster reset, in which the specification already defines them (the AXI4-Lite ready
outputs, mesh valid, credit and link-up, and ``o_irq`` low).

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
   * - ``make gls-cluster``, synthesized netlist, RTL of commit 4f20596 (``ID`` reads
       ``0x414C_0100``)
     - pass
     - the same
   * - ``make gls-cluster``, synthesized netlist (891,776 cells), RTL of commit 06acc2d,
       with the new integer divider
     - pass
     - the same
   * - ``make gls-cluster``, synthesized netlist (899,571 cells), RTL of commit 3c78a3f,
       with the reset pipeline, the split counters and the split FPU add
     - pass, 8 threads, 31 words compared, control outputs known in every cycle from the
       release of ``i_rst_n``
     - 28,816 from the release of ``i_rst_n``, of which 8,380 from the start of the threads
       to the last pass
   * - ``make gls-cluster``, synthesized netlist (971,806 cells), RTL of commit 4686a89,
       release 1.1 with the trace unit, ``ID`` ``0x414C_0101``
     - pass, 8 threads, 31 words compared, control outputs known in every cycle from the
       release of ``i_rst_n``
     - 28,760 from the release of ``i_rst_n``, of which 8,324 from the start of the threads
       to the last pass
   * - ``make gls-cluster-rtl``, RTL of commit 4686a89
     - fail. The testbench passes with the same figures, but the simulator fails the run on
       assertions of the RTL
     - the same
   * - ``make gls-cluster``, synthesized netlist (970,137 cells), RTL of commit b2bb84d
     - pass, 8 threads, 31 words compared, control outputs known in every cycle from the
       release of ``i_rst_n``
     - 28,400 from the release of ``i_rst_n``, of which 7,628 from the start of the threads
       to the last pass
   * - ``make gls-cluster-rtl``, RTL of commit b2bb84d, assertions on from the end of the
       reset hold
     - pass, no assertion fails
     - the same
   * - ``make gls-pnr``, netlist of ``make synth-reduced-hier`` (977,271 cells), RTL of
       commit 7a306ce
     - pass, 8 threads, 31 words compared, control outputs known in every cycle from the
       release of ``i_rst_n``
     - 28,213 from the release of ``i_rst_n``, of which 7,441 from the start of the threads
       to the last pass
   * - ``make gls-pnr``, the same netlist with neither reset asserted
       (``make gls-cluster-noreset``)
     - fail as required, unknown control outputs in all 64 checked cycles
     - 64 from the cycle in which ``i_rst_n`` would have risen

The testbench compared ``ID`` with a value of its own, ``0x414C_0100``, and the first run on
commit 4686a89 failed on that read alone, since the ID register of release 1.1 reads
``0x414C_0101`` (interface specification, section Control registers). The testbench now
expects that value, and the run in the table is its second. Its netlist run took about 110 s
of wall time with the build of the program.

The run of the RTL on commit 4686a89 fails on assertions, in two groups. In the first clock
edge after power-up 45 assertions in most units fail in each of their instances, because the
leaf registers of the reset pipeline are still unknown and so do not disable them. The
netlist run has no assertions, and the RTL runs before the reset pipeline had no leaf
registers. The check of the decode of the performance counter addresses (``a_implemented``
in ``alp_thread_hpm.sv``) fails in every thread in every cycle until the threads start
(159,688 failures up to cycle 19,977). It compares two decodes of the CSR address in every
cycle, whether or not a CSR is accessed, and the address, a field of the instruction
register of the memory stage (``mem_insn_r``), is unknown until the first instruction
reaches that stage. No assertion fails after that cycle.

The decode check now looks at the address only when it is known (commit b72e6e9), and the
testbench turns the assertions of the RTL off at power-up and on again once reset has been
held for its 16 clocks, when every leaf of the reset pipeline holds it (commit 82645d0). On
commit b2bb84d the RTL run passes with no failed assertion, and the netlist run passes with
the same figures. Each took under 2 minutes of wall time with the build of the program.

A netlist run took 8 to 13 minutes on a loaded machine. The run on commit 3c78a3f took
141 s of processor time and 1.8 GB peak, and 139 s of wall time with the build of the
program, on six cores that it shared with other jobs. A run with one expected word changed
fails on that word, and a run of the RTL with both resets never asserted reports unknown
control outputs from the first cycle on.

``make gls-pnr`` runs ``make gls-cluster`` on the netlist of ``make synth-reduced-hier``,
whose units and top level are the netlists that are laid out, and then ``make
gls-cluster-noreset`` on the same netlist. The second run asserts neither reset and passes
only when the simulator fails the testbench on unknown control outputs. It shows that the
first run started from an unknown state and that reset sets every control output of the
whole netlist. The testbench ends a run once 64 checked cycles have shown unknown control
outputs, because without reset every register read would otherwise wait out its timeout.
The cells of the netlist count each unit once for every instance, and the top level holds
410 cells of its own. On the RTL of commit 7a306ce ``make gls-pnr`` took 108 s of wall time
with two simulator threads and 1.9 GB peak, of which 96 s for the run with reset and the
build of the program and 12 s for the run without reset. A second run, which joined the
netlists again, took 118 s with the same results.

Unit layout results
-------------------

Every module of ``REDUCED_UNITS`` was synthesized with ``make synth-reduced-unit`` and laid
out with ``make pnr PNR_UNIT=<module> PNR_TARGET=report`` on the RTL of commit 3c78a3f, with
the one ``syn/pnr/config.mk`` and SDC described above. The units whose netlist has changed
since then were laid out again on the RTL of commit 4686a89, which adds the trace unit, the
missed bit of the load answers, the trace registers of the control block, the three-stage
multiplier and the change to the FPU's stage L. These are the trace unit, the control block,
the mesh interface, the slice, the quad and the cache switch, which carries the wider load
answer. The instruction cache was laid out again for its new hold margin. The other eight
units were synthesized again on commit 4686a89 and gave the cell counts of their rows, so
their layouts of commit 3c78a3f stand. For the sign-off of release 1.1 the units whose RTL
changed after commit 4686a89 were laid out again on commit b2bb84d: the trace unit (its
former), the quad (the thread's registered trace hold, the counter assertion, the registered
software interrupt lines, and the FPU pipe and F2I changes), the slice (the fields of its
answer) and the control block (the read of the lost count). Every other unit gave the cell
count of its row again in ``make synth-reduced-hier`` on that commit, so the rows of commits
3c78a3f and 4686a89 stand for them. Every unit passes ``syn/check_pnr.py``, the bank on its
second run and the slice on its second run of commit b2bb84d, each with a hold margin of
its own.
On the RTL of commit 7a306ce, ``make pnr`` laid out all 15 units again and gave every
figure and routed net count of the table below (section Layout unit by unit).

.. list-table:: Layout unit by unit (``make pnr PNR_UNIT=<module> PNR_TARGET=report``)
   :header-rows: 1

   * - Module
     - RTL
     - Cells
     - Die (um)
     - Utilization (%)
     - WC setup (ps)
     - BC hold (ps)
     - WC hold, BC setup (ps)
     - Signal nets routed
     - Violations (router, final)
     - Run time (min)
     - Check
   * - ``alp_barrier``
     - 3c78a3f
     - 518
     - 28.0
     - 24.8
     - +625.7
     - +4.5
     - +56.8, +773.0
     - 843 of 843
     - 0, 0
     - 1.4
     - pass
   * - ``alp_axi_iso_lite``
     - 3c78a3f
     - 402
     - 28.0
     - 23.6
     - +708.4
     - +6.7
     - +48.5, +810.7
     - 896 of 896
     - 0, 0
     - 1.6
     - pass
   * - ``alp_barrier_tree``
     - efd0e8b
     - 251
     - 28.0
     - 10.6
     - +1431.7
     - +6.9
     - +72.2, +1557.8
     - 381 of 381
     - 0, 0
     - 1.1
     - pass
   * - ``alp_axi_iso_master``
     - 3c78a3f
     - 4,618
     - 48.1
     - 51.7
     - +601.3
     - +7.7
     - +35.5, +763.8
     - 7,159 of 7,159
     - 0, 0
     - 2.2
     - pass
   * - ``alp_bank``
     - 3c78a3f
     - 1,586
     - 191.2
     - 34.6
     - +1206.4
     - +4.0
     - +55.5, +1388.7
     - 4,670 of 4,670
     - 0, 0
     - 5.4
     - pass
   * - ``alp_ctrl``
     - b2bb84d
     - 8,595
     - 65.8
     - 51.5
     - +302.3
     - +5.9
     - +29.1, +602.2
     - 13,753 of 13,753
     - 0, 0
     - 0.3
     - pass
   * - ``alp_trace``
     - ac73207
     - 40,783
     - 158.8
     - 43.0
     - +859.8
     - +5.2
     - +17.2, +1299.8
     - 54,909 of 54,909
     - 0, 0
     - 0.6
     - pass
   * - ``alp_router``
     - efd0e8b
     - 47,470
     - 138.9
     - 48.5
     - +442.3
     - +7.0
     - +24.1, +697.1
     - 64,953 of 64,953
     - 0, 0
     - 3.0
     - pass
   * - ``alp_mesh_if``
     - 2230f8e
     - 24,186
     - 102.0
     - 49.5
     - +357.7
     - +7.3
     - +24.6, +605.0
     - 33,384 of 33,384
     - 0, 0
     - 1.1
     - pass
   * - ``alp_block_engine``
     - efd0e8b
     - 21,800
     - 97.3
     - 48.6
     - +82.6
     - +7.5
     - +17.7, +487.5
     - 29,928 of 29,928
     - 0, 0
     - 1.9
     - pass
   * - ``alp_icache``
     - 4686a89
     - 33,918
     - 238.8
     - 39.8
     - +238.0
     - +13.4
     - +30.2, +506.6
     - 57,896 of 57,896
     - 0, 0
     - 1.2
     - pass
   * - ``alp_mem_switch``
     - 3c78a3f
     - 25,416
     - 105.2
     - 52.8
     - +784.4
     - +6.5
     - +36.8, +1263.7
     - 40,520 of 40,520
     - 0, 0
     - 5.3
     - pass
   * - ``alp_slice``
     - 7a306ce
     - 99,462
     - 339.0 by 208.6
     - 46.7
     - +89.9
     - +14.1
     - +37.1, +699.0
     - 159,922 of 159,922
     - 0, 0
     - 2.6
     - pass
   * - ``alp_cache_switch``
     - 4686a89
     - 25,924
     - 106.4
     - 52.3
     - +137.3
     - +8.7
     - +15.4, +512.4
     - 42,094 of 42,094
     - 0, 0
     - 0.6
     - pass
   * - ``alp_quad``
     - efd0e8b
     - 270,442
     - 317.8
     - 47.5
     - +61.7
     - +7.7
     - +31.7, +768.0
     - 371,055 of 371,055
     - 0, 0
     - 6.9
     - pass

Cells are those of the unit's synthesis. Utilization counts the cells after layout, with the
buffers, the clock tree and the tap cells, and the macros, against the core. The slacks of
the governing checks (setup at ``WC``, hold at ``BC``) come first. Violations are those left
by the router and those found by the design-rule check of the final layout. The run time is
the wall time of ``make pnr`` with three cores (``PNR_CORES=3``), two layouts at a time on a
shared machine, and synthesis added between 1 s and 93 s per unit. For the rows of commits
4686a89, b2bb84d, 3bc7eb3, 2230f8e and 7a306ce it is the sum of the wall times of the flow steps,
without synthesis, and the quad ran alone. Every routed netlist of the table was proved equal to its RTL, the
quad's through its synthesized netlist (section Equivalence and gate-level simulation).

The first run of the bank missed hold at ``BC`` by 2.9 ps on the write data of its first
macro, from ``req_wdata_r[68]`` through an inverter and an AND gate to ``wd_in[68]``. The
macro's library hold time is 50 ps and the clock uncertainty adds 50 ps more. The hold
repair after the clock tree works to a margin of 0, and routing then took this path below
it, as it did in the earlier layout of the cache switch. A trial with a margin of 10 ps met
hold by only 0.4 ps, so the bank's repair now keeps a margin of 20 ps, set in
``syn/pnr/config.mk`` for this unit alone, and the bank's row in the table is that run
(hold +4.0 ps at ``BC``). On commit 3c78a3f the instruction cache passed with +0.3 ps of
hold at ``BC``, and its worst hold path was also one into a macro, the write data of a data
way. Its repair now keeps the bank's margin of 20 ps. On commit 4686a89, with the same cell
count, it passes with a hold slack of 13.4 ps at ``BC``, again on the write data of a data
way (``u_miss.m2_data_r`` to a macro of way 4), and with 238.0 ps of setup slack at ``WC``.

The quad is laid out whole, with the square core of the other units, and passes. On commit
3c78a3f (core 302.0 um) it routed all 332,623 of its signal nets without a violation in 36
minutes of flow steps, 7 of them in detailed routing, and met setup at ``WC`` by 65.6 ps and
hold at ``BC`` by 1.5 ps, inside a thread's multiplier. Its hold repair now keeps a margin of
10 ps, set in ``syn/pnr/config.mk`` for this unit alone. On commit 4686a89, with the
three-stage multiplier and the performance counters, its core is 306.9 um and its synthesis
has 266,864 cells. The hold repair after the clock tree found 34,306 endpoints under the
margin and inserted 49,921 buffers. The layout routed all 364,204 signal nets without a
violation and met setup at ``WC`` by 102.2 ps and hold at ``BC`` by 7.9 ps, in the FPU pipe
(``u_fpu.u_pipe.zero_sign_5_r`` to ``zero_sign_6_r``). The synthesis estimate of the whole
quad had missed 2.5 ns by 67 ps in the divide and square root unit
(``u_fpu.u_divsqrt.rem_r``), a path that the layout repaired. The thread and FPU need no
layout of their own. The floorplan removed 388 instances that drive nothing.

On commit b2bb84d, with the registered trace hold of each thread and the registered software
interrupt lines, the quad's synthesis has 268,394 cells and its core is 307.8 um. The hold
repair after the clock tree found 35,205 endpoints under the margin and inserted 50,399
buffers, and the floorplan again removed 388 instances that drive nothing. The layout routed
all 363,735 signal nets without a violation, from 30,463 after the first pass, and met setup
at ``WC`` by 78.9 ps on the fetch request of a thread (``g_thread[2].u_thread.u_fetch.pc_r``
to ``o_fetch_valid[2]``) and hold at ``BC`` by 8.2 ps on a register of a thread's late
results that holds its value (``g_thread[2].u_thread.u_late.fpu_r``).

The trace unit takes the square core of the other units, 150.5 um for 40,601 cells and its
one ``fakeram7_256x256`` (33.25 um by 84.0 um), and needs no settings of its own. The macro
placer sets the macro in the upper right of the core with its pins to the left, facing the
cells, and gives it the 12 um halo on that side. The layout routed every signal net without
a violation and met setup at ``WC`` by 850.0 ps and hold at ``BC`` by 5.9 ps on the lost count
(``lost_r``).
On commit b2bb84d the unit has 40,969 cells and a core of 150.9 um. It routed all 54,631
signal nets without a violation and met setup at ``WC`` by 786.8 ps and hold at ``BC`` by 5.9
ps, on an entry of a thread's queue that holds its value (``g_thread[6].u_queue.mem_r``). The
control block of that commit met hold at ``BC`` by 5.9 ps on its answer register
(``th_rsp_r``) and setup at ``WC`` by 302.3 ps.

In the trace unit, the slice, the mesh interface, the instruction cache and the cache switch
the hold repair after the clock tree stopped at its limit on inserted buffers, and each of
them still ends with positive hold slack at both corners.

The first layout of the cache switch met every figure but hold at ``BC``, which routing
left at -1.4 ps after a repair to a margin of 0. Its hold repair now keeps a margin of 10
ps, set in ``syn/pnr/config.mk`` for this unit alone, and its layout on commit 3c78a3f
passed with +6.7 ps. On commit 4686a89 the load answer that the switch returns carries the
missed bit, its synthesis has 25,924 cells, and it passes with +8.7 ps.

.. list-table:: Layouts of the slice (``make pnr PNR_UNIT=alp_slice PNR_TARGET=report``)
   :header-rows: 1

   * - Run
     - Die (um), utilization
     - Macro placement
     - Router violations
     - WC setup, hold (ps)
     - BC setup, hold (ps)
     - Run time
   * - Release before (RTL of commit 4f20596)
     - 263 um core by the rule of the other units
     - by the macro placer
     - 4,900 after the second pass, routing stopped
     - none
     - none
     -
   * - First (RTL of commit e1278c8)
     - 337.9 by 208.6, 40.6% after placement and 44.9% after global routing
     - planned array (see Slice floorplan), without the pin blockage
     - 5,696 after the second pass, 4,654 after the fifteenth, routing stopped
     - +2 setup after global routing, final figures none
     - none
     - 19 min, 9 of them in detailed routing
   * - Second (RTL of commit e1278c8)
     - 337.9 by 208.6, 44.7%
     - the same, with the M5 blockage over every pin but the clocks, power and ground
     - 66, and 66 on the final layout
     - +76.6, +23.8
     - +902.0, +1.7
     - 13 min, 5 of them in detailed routing
   * - Third (RTL of commit 3c78a3f)
     - 338.2 by 208.6, 44.6%
     - the same, with the M5 blockage over every pin but power and ground
     - 8,771 after the first pass, none after the eighth, and none on the final layout
     - +97.1, +19.8
     - +628.9, +5.5
     - 21 min, 9 of them in detailed routing, on three cores
   * - Fourth (RTL of commit 4686a89)
     - 338.0 by 208.6, 44.7%
     - the same
     - 9,219 after the first pass, none at the end, and none on the final layout
     - +71.9, +25.2
     - +547.3, +3.5
     - 4.1 min of flow steps, 1.7 of them in detailed routing, on three cores
   * - Fifth (RTL of commit b2bb84d)
     - 338.1 by 208.6, 44.4%
     - the same
     - 8,510 after the first pass, none at the end, and none on the final layout
     - +109.3, +23.2
     - +684.6, -0.1
     - 4.4 min of flow steps, 2.3 of them in detailed routing, on three cores
   * - Sixth (RTL of commit b2bb84d), hold margin of 20 ps
     - 338.1 by 208.6, 46.5%
     - the same
     - 8,705 after the first pass, none at the end, and none on the final layout
     - +107.6, +38.7
     - +665.0, +12.6
     - 3.7 min of flow steps, 1.5 of them in detailed routing, on three cores
   * - Seventh (RTL of commit 3bc7eb3), hold margin of 20 ps
     - 339.2 by 208.6, 46.6%
     - the same
     - 9,893 after the first pass, none at the end, and none on the final layout
     - +96.4, +37.5
     - +656.8, +11.1
     - 4.4 min of flow steps, 1.1 of them in detailed routing, on three cores
   * - Eighth (RTL of commit 7a306ce), hold margin of 20 ps
     - 339.0 by 208.6, 46.7%
     - the same
     - 9,400 after the first pass, none at the end, and none on the final layout
     - +89.9, +37.1
     - +699.0, +14.1
     - 2.6 min of flow steps, 1.0 of them in detailed routing, on three cores

The first two runs had four cores each.

In the first run, 4,458 of the 5,696 violations after the second pass were fixed-spacing
faults on M4 within 0.2 um of a pin edge, between the M4 enclosure of a via dropped on a pin
and the macro's obstruction, and nearly all the others lay on the same edges. Only the
column whose pins lay under an M5 power strap had none, which showed the cause. The count
fell no further than 4,654, and the routing was ended with the stop file. The flow then
stopped on the nets left unrouted, so the run has no final figures. The global router had
put the fullest 0.4% of the die above its capacity, over the middle macro columns on M6.

The second run routed every one of its 142,977 signal nets and met setup and hold at both
corners. All 66 violations sat at the read clock pin (``rclk``) of a macro, the top pin of
its row, which lies 24 nm below a power rail of the macro. The blockage had been sized from
the signal pins alone and so stopped below the two clock pins, and the router dropped a via
on each read clock pin, whose M4 patch reached the rail. The array itself left no other
violation.

The third run is the release run of the committed floorplan, in which the blockage covers
every pin but power and ground (commit 1d3ac40), with no other change to the settings. The
hooks placed the 40 macros in the planned array, shared one tie cell among the mask pins of
each macro and blocked M5 over the pins of all 40. The run routed every one of its 142,289
signal nets, left no violation in the router's report or on the final layout, and met
setup and hold at both corners, so its check passes. The array needs
no further change. The fourth run, on the RTL of release 1.1 with the missed bit of the load
answers, used the same settings and passes as well, with 142,038 signal nets routed.

The fifth run, on the RTL of the release sign-off, routed all 140,858 signal nets without a
violation and met setup at both corners, but missed hold at ``BC`` by 0.1 ps on the write
enable of a data way's macro (``s3_way_r[0]`` through an AO332 gate and a buffer to
``wen_in`` of a macro of way 2). The macro's library hold time is 50 ps, as on the bank's
write data. The hold repair after the clock tree reached its limit on inserted buffers with
18,376 endpoints under the margin, and the repair after global routing, to a margin of 0,
left the path too close for routing. The slice's repair now keeps the bank's margin of 20 ps,
set in ``syn/pnr/config.mk`` for this unit alone, and the sixth run passes with 12.6 ps of
hold at ``BC``, on a path from the miss queue into the request register (``u_mshr.queue_r``
to ``s1_op_r``). Its repair after global routing inserted 22,285 buffers, where that of the
fifth run had inserted 4,602, and 158,519 signal nets were routed.

No region binds the cells of a way to its place, and the placer moves them toward the way
select in the middle of the die. In the layout of the second run the cells on the nets of
a way's macros lie a median 13 um from its pins for the two middle ways, 20 to 60 um for
the next four and 112 and 121 um for the two outer ways. The third run was not measured
this way. Setup is met, but a fence for each way would need the way's own logic apart in
the netlist.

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
minimum input delay. Such paths are padded by the hold repair. The port delays are now
given against the aligned virtual clock ``io_clk`` (see Constraints). The whole reduced
cluster has not been laid out flat again since, and ``make pnr`` no longer makes that layout.

Top-level assembly
------------------

The reduced cluster is laid out as one top level that holds every module of
``REDUCED_UNITS`` as a block. The top level carries the wires between the units and its own
logic, which is the two reset pipelines, ``alp_mesh_run``, the count of mesh errors and the
port ties (428 cells in synthesis). ``make pnr-top`` takes the top module of ``make
synth-reduced-hier`` (``top_plain.v``), synthesizing it with the units as black boxes if it
is missing, and ``syn/alp_cluster.sdc`` at its ports. Each unit is read as the LEF abstract
and the ``WC`` and ``BC`` timing models that the flow's abstract step writes from the unit's
routed layout (``ABSTRACT_SOURCE=6_final``), below ``PNR_UNIT_VIEWS``, which defaults to
``$(BUILD)/pnr_unit``. The models carry the units' internal timing, their clock trees
included, so paths between units are timed through them. A unit's GDS is merged where its
layout ran to the end, and the unit is left an empty cell otherwise. The target fails if a
view of a unit is missing, and it ends with ``syn/check_pnr.py`` on the goals of a unit.

Floorplan
~~~~~~~~~

The units stand in four columns, and each column is a stack of rows
(``syn/pnr/top_plan.tcl``).

====== =====================================================================================
Column Rows, bottom to top
====== =====================================================================================
1      quad 0, quad 1 (mirrored about the x axis)
2      trace unit, cache switch, instruction cache, a row of the control block, the
       AXI4-Lite isolation, the barrier and the barrier tree
3      slice 0, a row of the mesh interface, the memory switch and the block engine,
       slice 1 (mirrored about the x axis)
4      bank 0, a row of the router and the AXI4 isolation, bank 1
====== =====================================================================================

Every unit is centred in its row, every row in its column and every column in the core
height. The channels are 30 um between the core edge and the units, 70 um between the first
two columns and 50 um between the others, 80 um between the two quads, 40 um between the
other rows and 30 um between the units of a row. The core is the sum of the units and the
channels, so a unit that grows moves its neighbours and the die grows with it. The same
script gives the core size to ``syn/pnr/config.mk``, from the sizes in the units' LEF files,
and places the units from the database through ``MACRO_PLACEMENT_TCL``
(``syn/pnr/top_macros.tcl``). The core gets 2 um more in each direction than the plan, for
the snapping of its corners to the rows and sites.

The quads' widest buses go to the cache switch (1,215 nets from each quad) and the
instruction cache (1,111), which stand in the second column at the height of the channel
between the quads. The memory switch has 607 to 617 nets to each of the slices, the banks,
the instruction cache, the block engine and the control block, and stands between the slices
with the banks in the next column.

A unit's pins lie on its own M4 and M5 tracks, 0.012 um past a multiple of 0.048 um from its
origin. The lower left corner of a unit is therefore placed on a multiple of 0.048 um, and
along an axis that the orientation mirrors it is shifted by 0.024 um less the unit's size.
Without this the router found no access to 11,578 pins of the units.

============================ ===============================================================
Setting                      Value
============================ ===============================================================
Unit placement               ``syn/pnr/top_macros.tcl`` from the plan of
                             ``syn/pnr/top_plan.tcl``
Cell rows                    cut 4 um around every unit
Power grid                   ``syn/pnr/top_grid.tcl``, checked by
                             ``syn/pnr/power_check.tcl``
Unit views                   ``PNR_UNIT_VIEWS``, one folder per unit as ``make pnr
                             PNR_UNIT=<unit>`` leaves it
Units without GDS            empty cells (``GDS_ALLOW_EMPTY``)
Hold repair margin           0
============================ ===============================================================

Power grid
~~~~~~~~~~

A unit routes its signals up to M7, and its abstract obstructs M1 to M7 over the whole
outline, so the top level can reach the unit's supply only from M8. Every unit therefore
adds M7 straps to the platform's grid and makes them its supply pins
(``syn/pnr/unit_grid.tcl``), which takes about 4% of its M7 tracks. All fifteen units were
laid out again with this grid and the pin sides below (section Top-level results).

===== ========== ========== ==========================================================
Layer Width (um) Pitch (um) Extent
===== ========== ========== ==========================================================
M1    0.018      0.54       rails of the cell rows in the channels
M2    0.018      0.54       rails of the cell rows in the channels
M5    0.12       5.4        channels, stopping 2 um from every unit
M6    0.288      5.4        channels, stopping 2 um from every unit
M7    0.288      10.8       channels, stopping 2 um from every unit
M8    0.32       10.8       the whole core, the top level's supply pins
===== ========== ========== ==========================================================

Vias join M1 to M2, M2 to M5 and each layer from M5 up to the next, and M8 to the M7
straps of every unit. After the grid is built a hook runs the flow's power-grid check
(``check_power_grid``) on ``VDD`` and ``VSS``. It fails the floorplan unless every shape of
each net, the units' M7 pins included, is joined to the rest.

Pins
~~~~

The quad has its pins on its top and right edges. The first quad stands in the R0
orientation and the second is mirrored about the x axis, so the two face each other across
their channel and both face the second column. The slice has its pins on its top edge only,
because its outer macro columns block M4 along its sides, and the second slice is mirrored,
so both face the row of the memory switch. The other units have pins on every edge, and the
pin placer puts the die's pins on every edge.

Top-level results
~~~~~~~~~~~~~~~~~

The units' figures with this grid and these pin sides are those of section Layout unit by
unit. On the RTL of commit 1c92834 the units were laid out the same way, two at a time, and
passed with the same figures but for the quad, whose FPU has changed since (+81.1 ps of setup
at ``WC``, +6.6 ps of hold at ``BC``).

The top level was first laid out with ``make pnr-top PNR_CORES=4`` on the RTL of commit
1c92834, from the views of these runs. The run stopped in the final report, because the platform gives M8 no
resistance and the IR drop analysis refused the grid. With the M8 value of
``syn/pnr/top_rc.tcl`` the final report and the GDS merge were run again on the same routed
layout, and ``syn/check_pnr.py`` was run on their reports. The flow steps took 13 minutes
and at most 4.8 GB.

=================================== ===========================================================
Figure                              Value
=================================== ===========================================================
Die                                 1,379.4 um by 785.7 um
Core utilization                    54.5% (569,253 um2 of units, 11,737 um2 of cells)
Signal nets routed                  132,870 of 132,870
Violations (router, final layout)   0, 0
Supply grid, supply pins            every shape and pin of ``VDD`` and ``VSS`` connected
Worst IR drop (``VDD``, ``VSS``)    1.0 mV, 0.9 mV
WC setup, hold                      -1,524.5 ps (1,249 endpoints), +66.3 ps
BC setup, hold                      -583.5 ps, +2.4 ps
Unconstrained endpoints             607
Check                               fail
=================================== ===========================================================

On commit 3f9d646 (RTL of commit 73b9317) ``make pnr-top`` ran from end to end after the
``make pnr`` of section Layout unit by unit, in 16.7 minutes and at most 5.8 GB. It routed
all 131,539 signal nets with no violation, connected every supply pin, and met hold (+11.6
ps at ``BC``, +80.9 ps at ``WC``), but missed setup by 1,549.4 ps at ``WC`` and 543.1 ps at
``BC``, with the same 607 unconstrained endpoints, so its check fails. ``make
equiv-routed-top`` proved its routed netlist against the RTL in 2 s. ``make pnr-top`` starts
from an empty layout folder, because the flow would otherwise keep the figures of an earlier
layout. The figures below are those of the first run.

Routing, the design rules and the supply grid meet their goals, and hold is met at both
corners. The repair of wires and slews inserted 11,801 buffers after placement and 21,528
after global routing, and the timing repairs after the clock tree and after global routing
inserted 14,825 buffers for setup and 27,096 for hold. The clock tree (234 buffers) reaches
the units' clock pins after 490 ps to 835 ps at ``WC``, which balances the units' own
trees.

Setup fails on paths between units, and on most of them the units' own shares of the period
exceed it. Each unit was synthesized and laid out against the port delays of the SDC, which
leave a unit 1,700 ps of the period on each side of a path between two units and 950 ps
through a unit. Synthesis and layout spend what a path has to spare on area, so the paths
of a unit's ports come out close to those budgets, and a path through two or three units
needs up to their sum. The table gives the worst path of each kind at ``WC``, with the
delays that the units' models give (clock pin to output, input to output, and the setup
time at the input, which includes the logic behind it) and the delay of the top level's
wires and buffers.

.. list-table:: Worst setup paths between units at WC (``make pnr-top``, RTL of commit 1c92834)
   :header-rows: 1

   * - Path
     - Slack (ps)
     - In the units (ps)
     - Wires (ps)
   * - slice 1 ``o_rsp`` through the cache switch (``i_slice_rsp`` to ``o_lrsp_valid``)
       to quad 1 ``i_lrsp_valid``
     - -1,524.5
     - 1,694 + 312 + 966
     - 792
   * - quad 1 ``o_req_valid`` through the cache switch (``i_req_valid`` to
       ``o_slice_req``) to slice 1 ``i_req``
     - -1,510.2
     - 1,763 + 731 + 788
     - 866
   * - quad 0 ``o_req_valid`` to cache switch ``i_req_valid``
     - -442.1
     - 1,797 + 850
     - 457
   * - quad 0 ``o_mbar`` through the barrier to quad 0 ``i_mbar_view``
     - -1,259.7
     - 861 + 139 + 407
     - 2,301
   * - instruction cache ``o_fetch_rsp_data`` to quad 0 ``i_fetch_rsp_data``
     - -655.3
     - 1,036 + 214
     - 1,688
   * - port ``i_axi_rst_n`` through the AXI4-Lite isolation to port ``o_lite_arready``
     - -1,506.1
     - 188
     - 1,920
   * - router's feedthrough to the ``o_mesh_credit`` ports
     - -280.5
     -
     -

The paths through the cache switch and between a quad and the cache switch miss the period
in the units alone, by 197 ps to 832 ps, whatever the placement, so no setting of the top level
can meet them. They need the ports' budgets of the units set from the paths between them,
or registers at the units' boundaries. The paths through the barrier, from the instruction
cache and through the isolation units lose most of their time in wires, because the barrier
and the AXI4-Lite isolation stand at the top of the second column, far from the quads and
from the die's pins, and the instruction cache has its fetch pins on every edge. These can
be shortened in the plan. The port-to-port paths also lose 535 ps to the spread of the
virtual clock's latency (523 ps early, 1,058 ps late), which spans the arrival of the clock
at every register inside the units.

The 607 unconstrained endpoints are unit input pins for which the units' models hold no
timing check (290 of them are request inputs of the memory switch), and output ports driven
by pins of the barrier tree that have no arc in its model (``o_bar_up``, ``o_bar_down``).
No path ends at them, and the check counts each as a miss. ``make pnr-top``
therefore fails its check on the setup slack and on these endpoints.
