Mesh router
===========

``alp_router`` connects the cluster to its four mesh neighbors and to its own mesh
interface. It has five ports: north, east, south and west (``DIR_N`` to ``DIR_W``) and the
local port (``PORT_LOCAL``), which injects packets from the mesh interface and ejects packets
to it. Every port carries one 128-bit flit a cycle in each direction, with flow control by
credits per VC. Routing is XY on the destination cluster id of the head flit, and switching
is wormhole per VC. The packet format and the link rules seen at the cluster ports are
specified in the interface chapter (section Mesh links).

The router is split into four files:

=========================== ==============================================================
Module                      Contents
=========================== ==============================================================
``alp_router``              Port mapping, link-up registers, crossbar
``alp_router_input``        Per-VC input buffers, route computation, error tails, link-up
                            toward the upstream and credit return
``alp_router_alloc``        Separable switch allocator with the VC ownership check
``alp_router_output``       Credit counters, output VC ownership, output register
=========================== ==============================================================

Ports
-----

============================ ===== ======= =========================================================
Port                         Dir   Width   Description
============================ ===== ======= =========================================================
``i_clk``                    in    1       Clock
``i_rst_n``                  in    1       Mesh fabric reset, synchronous, active low
``o_link_valid[d]``          out   4 × 1   Flit valid toward neighbor ``d``
``o_link_flit[d]``           out   4 × 134 ``flit_t`` toward neighbor ``d``
``i_link_credit[d][v]``      in    4 × 4   Credit return for VC ``v`` from neighbor ``d``
``i_link_up[d]``             in    4 × 1   Neighbor ``d`` accepts flits
``i_link_valid[d]``          in    4 × 1   Flit valid from neighbor ``d``
``i_link_flit[d]``           in    4 × 134 ``flit_t`` from neighbor ``d``
``o_link_credit[d][v]``      out   4 × 4   Credit return for VC ``v`` toward neighbor ``d``
``o_link_up[d]``             out   4 × 1   The router accepts flits from neighbor ``d``
``i_inj_valid``              in    1       Flit valid from the mesh interface
``i_inj_flit``               in    134     ``flit_t`` from the mesh interface
``o_inj_credit[v]``          out   4       Credit return for VC ``v`` toward the mesh interface
``o_ej_valid``               out   1       Flit valid toward the mesh interface
``o_ej_flit``                out   134     ``flit_t`` toward the mesh interface
``i_ej_credit[v]``           in    4       Credit return for VC ``v`` from the mesh interface
============================ ===== ======= =========================================================

The link ports are indexed by direction ``d`` (``DIR_N`` to ``DIR_W``), and a width of 4 × n is
one n-bit field per direction.

=============== ================= ==============================================================
Parameter       Default           Meaning
=============== ================= ==============================================================
``MESH_X``      0                 Column of the cluster in the mesh
``MESH_Y``      0                 Row of the cluster in the mesh
``DEPTH``       ``MESH_VC_DEPTH`` Buffer entries per VC at every input (4)
``WAKE_CYCLES`` 16                Cycles after reset for which every link-up stays low and every
                                  credit stays at zero
=============== ================= ==============================================================

Only the formal proof sets ``DEPTH`` smaller and ``WAKE_CYCLES`` to 1. Every output is a register
or a register gated with ``i_rst_n``.

Pipeline
--------

A flit passes the router in two cycles:

======= =====================================================================================
Cycle   Work
======= =====================================================================================
1       The flit is on the input link and is written into the buffer of its VC. A head flit
        gets its XY output port in the same cycle, which is stored with it.
2       Switch allocation for the flits at the heads of the buffers, including the VC
        ownership check. The winner leaves its buffer through the crossbar into the output
        register.
3       The flit is on the output link.
======= =====================================================================================

The per-hop latency is therefore 2 cycles from a flit on an input link to the same flit on
the next link, and the same from injection to a link or from a link to ejection. A packet
from one cluster to another ``h`` hops away takes ``2 * (h + 1)`` cycles from injection to
ejection when the mesh is idle. The testbench measures both figures (``make test-router``).

Route computation sits before the buffer write, on the flit that arrives from the neighbor's
output register. It compares two 2-bit coordinates, so the arrival cycle has ample slack.
The allocation cycle holds the buffer head select, the eligibility check, two round robins in
series and the 5:1 crossbar mux of a 4:1 VC mux.

Routing
-------

The destination cluster id ``dst`` of the head flit gives the column ``dst[1:0]`` and the
row ``dst[3:2]``. A packet goes east while its column is larger than ``MESH_X`` and west
while it is smaller. Once the column matches it goes south while its row is larger than
``MESH_Y``, north while it is smaller, and is ejected at its own cluster. A packet that
enters from north or south therefore never turns east or west, and no packet leaves on the
port it came in. A packet from the local port to the own cluster id is ejected again.

Buffers and credits
-------------------

Every input port holds ``DEPTH`` flits per VC in an ``alp_fifo``, 20 buffers of 134 bits by
4 entries in all, which are flops. A sender starts with ``DEPTH`` credits per VC and spends
one per flit. The router returns a credit on ``o_link_credit`` or ``o_inj_credit`` one cycle
after the flit leaves its buffer.

For every output and VC the router keeps a credit counter. While ``i_link_up[d]`` is low the
counters of output ``d`` are held at zero and incoming credits are ignored. In the first
cycle in which ``i_link_up[d]`` is high again the counters are loaded with ``DEPTH``. The
local port is treated as a link that comes up one cycle after reset, and ``o_inj_credit``
follows the same rules toward the mesh interface, which may send from the first cycle after
reset.

Between two routers the credit loop is four cycles long: allocation in the sender, the flit
on the link, allocation in the receiver that frees the entry, and the credit on the link.
With four entries per VC one VC alone sustains one flit a cycle.

Allocation
----------

A packet keeps its VC on every hop, so there is no choice of output VC to make. Each output
VC is either free or owned by one packet from its head to its tail, and VC allocation reduces
to the check that the output VC is free. A buffer head is eligible when:

* it is a head flit, its output VC is free and the router holds a credit for it, or
* it is a body or tail flit and the router holds a credit for the output VC of its packet,
  or that packet is being dropped (section Link down).

The switch allocator is separable, input first. Each input picks one eligible VC with a
4-input round robin, and each output picks one of the inputs that chose it with a 5-input
round robin (``alp_rr_arb``). An input's round robin moves on only when its choice also won
the output, and an output's round robin moves on at every grant, so no VC and no input
starves while it stays eligible. A head that wins
takes its output VC, and the tail that wins frees it in the same cycle, so a head waiting for
that VC can win in the next cycle. Each output carries one flit a cycle when one input streams
to it.

Because allocation of the output VC and of the switch happen together, two heads can never
take the same output VC in one cycle. An input remembers the output of its open packet per
VC, so body flits follow their head without looking at the data.

Link down
---------

A link is down while ``i_link_up[d]`` is low, which means that the neighbor's mesh fabric is
in reset or that the neighbor is absent. A neighbor must hold its link-up low for two cycles at least, which every router
does, because its ``o_link_up`` is low during reset and in the first cycle after it.

Output side:

* The credits of the output are zero, so nothing new is sent. Flits that won the output in
  the cycle in which the link went down still leave in the next cycle, and the neighbor in
  reset ignores them.
* A head whose output is down when it reaches the head of its buffer is sent to the local
  port instead, with ``undeliv`` (bit 127) set. The parities are left unchanged, because
  ``undeliv`` is covered by neither. The rest of the packet follows it to the local port.
* An output VC owned by a packet when the link goes down is marked for dropping. Every
  further flit of that packet, up to and including its tail, wins the output without a credit
  and is discarded. The mark is held until the tail even if the link comes back, so the
  neighbor never receives the rest of a packet whose head it lost.

Input side, when ``i_link_up[d]`` falls:

* Every VC of input ``d`` with an open packet, one whose head was received but not its tail,
  gets an error tail: ``tail`` set, ``poison`` ``ERR_TAIL_POISON`` and data ``ERR_TAIL_DATA``.
  It is written into the buffer as soon as there is room behind the flits already there and
  travels on like any tail, so the packet reaches its destination and the output VCs it
  holds are freed on every hop.
* ``o_link_up[d]`` goes low in the next cycle and stays low until every buffer of input
  ``d`` is empty and no error tail is pending. ``o_link_credit[d]`` is low while
  ``o_link_up[d]`` is low, because the neighbor restarts from full credits when it sees
  link-up rise.
* Flits that arrive on input ``d`` while ``o_link_up[d]`` is low are discarded and return no
  credit. The flits already in the buffers when the link-up fell were sent with credits, so
  complete packets among them are forwarded, and an open packet among them ends in the error
  tail. The mesh interface at the destination drops a packet that ends in an error tail and
  counts it in ``ERR_MESH``.

A neighbor is a down link only while its mesh fabric is in reset, which takes a reset of both
of the neighbor's ports. A cluster reset alone leaves its router running.

A router only sees a falling link-up when its neighbor has been reset, so the recovery of
one router cannot start a recovery in the other.

Reset
-----

The router's reset is the mesh fabric's, which ``alp_cluster`` drives from a reset pipeline of
its own: it is asserted from two cycles after both cluster ports are low together until two
cycles after either rises, and only then. A cluster reset alone leaves the router forwarding
packets, including those to and from its own mesh interface, which keeps running as well (mesh
interface chapter, section Reset).

While ``i_rst_n`` is low every valid, credit and link-up output is low in the same cycle, and
no input is accepted. The buffers are empty after reset. The local port accepts a flit from
the first cycle after reset, and ``o_link_up`` rises one cycle later. The credits of an output
are loaded one cycle after the neighbor's link-up is first seen high, and those of the local
port one cycle after reset.

Assertions
----------

=================================== ===============================================================
Assertion                           Statement
=================================== ===============================================================
``a_no_overflow``                   A flit accepted on an input finds room in its VC buffer
``a_head_on_closed``                On each input VC a head arrives only outside a packet
``a_body_on_open``                  and a body or tail flit only inside one
``a_err_tail_silent``               No flit arrives while an error tail waits for room
``a_pop_valid``, ``a_pop_one``      At most one VC of an input is read a cycle, and only a full one
``a_credit_range``                  Every output credit counter stays within 0 to ``DEPTH``
``a_credit_no_overflow``            A returned credit never lifts a counter above ``DEPTH``
``a_send_credit``                   A flit is sent only with a credit for its VC
``a_head_free``, ``a_body_owned``   A head wins only a free output VC, a body only an owned one
``a_drop_busy``                     Only an owned output VC is dropped
``a_down_no_credit``                An output whose link was down in the last cycle has no credit
``a_xy_turn``                       A flit from north or south never goes east or west
``a_no_uturn``                      No flit leaves on the link it came in on
``a_one_output``                    An input wins at most one output a cycle
``a_target_range``                  A requesting input names one of the five outputs
``a_links_down_waking``             While the router wakes after reset, every link-up and link
                                    valid output is low
``a_idle_in_reset``                 No flit, credit or link-up during reset
=================================== ===============================================================

Verification
------------

``make test-router`` builds two testbenches in ``dv/units/router/`` and runs each with seeds
3, 11 and 29. Every packet carries its id and flit index in its data, and the scoreboard keeps
the flits that were sent.

``alp_router_tb`` places one router at (1, 1) and models its four neighbors and its mesh
interface. The neighbors send packets that XY routing could bring through their port, on all
four VCs, half of them one flit and the rest five flits. Receivers stall at random, and their
credit return takes as long as in a router.

=================================== ==============================================================
Phase                               Checks
=================================== ==============================================================
Latency                             One flit from every port to every legal output, idle router:
                                    exactly 2 cycles
Throughput                          A permutation (west to east, east to west, north to south,
                                    south to north, local to local) with back-to-back five-flit
                                    packets on one VC each: 2000 flits in 2000 cycles on every
                                    output
Random, 20 000 cycles               Random traffic with credit stalls; every packet intact, once,
                                    on its XY output, in order per source and VC
Link down, 40 000 cycles            Neighbor resets of 2 to 59 cycles at random, in mid-packet
Link flaps, 20 000 cycles           As above, and a third of the resets are followed one to three
                                    cycles later by another reset of 2 to 6 cycles
Probe                               A five-flit packet on every VC from every port to every legal
                                    output after the link-down phase, all intact
Neighbor reset in mid-packet        West, then north: with the local output stalled, a complete
                                    line write and the head and first data flit of a second one
                                    wait in the input when the neighbor resets for 4 cycles.
                                    ``o_link_up`` must stay low for 40 cycles while the input
                                    holds flits and rise within 100 once the stall ends. The
                                    first line write must arrive whole, the second end in
                                    exactly one error tail, and the neighbor's next line write,
                                    sent from full credits, must arrive whole
Router reset                        Reset for 1 to 10 cycles in mid-traffic, a local injection in
                                    the first cycle after it, then random traffic and a probe
Late senders                        40 router resets of 1 to 3 cycles in mid-traffic, then 10 000
                                    cycles with neighbor resets and a probe, with neighbors that
                                    see the router's link-up two cycles late
=================================== ==============================================================

In the link-down phase a packet must be delivered whole on its XY output unless a reset
explains it. A packet cut at its source must end in an error tail right after the flits that
were sent. A packet marked ``undeliv`` must arrive whole on the local port, and only if its
output link was down after it was sent. A packet whose output link went down may lose its
remaining flits, and no packet may be delivered twice. A flit may reach a neighbor in reset only in the
cycle after the reset began, and no credit may be returned while ``o_link_up`` is low. After
every drain each sender must hold ``DEPTH`` credits on every VC of a link that is up.

In the late-sender phase a neighbor follows the router's ``o_link_up`` through two registers,
as a router does through its link-up register and output register, so it sends in the cycle
in which the link-up falls and in the next one. After a one-cycle reset the second of these
flits arrives while the router is out of reset with its link-up low, which is the cover point
``c_late_flit_dropped``. Every flit sent while ``o_link_up`` is low must never leave the
router, and the credit check after the drain shows that none of them returned a credit. The
phase fails if no flit arrives between a reset and the rise of link-up. The router lowers its
link-up for recovery only while the neighbor is in reset, so no late flit can arrive during
recovery. The testbench prints how many flits arrived late in reset, after a reset and during
recovery.

``alp_router_mesh_tb`` builds a 3 x 3 mesh of routers with a mesh interface model at every
node. Edge links never come up. It checks that every packet follows the XY path hop by hop,
is ejected once at its destination and in order per source and VC, and that an unloaded
packet over ``h`` hops takes ``2 * (h + 1)`` cycles (10 across the mesh). It then resets the
center router and five random routers for 1 to 40 cycles each in mid-traffic. Packets in
flight during a reset may be lost, cut or ejected marked ``undeliv`` on the way, and anything
delivered must still be intact. Every packet sent after the links are up again must be
delivered, and a closing probe sends a five-flit packet on every VC from every node to every
node.

Results of ``make test-router``:

============================= ==============================================================
Figure                        Result
============================= ==============================================================
Per-hop latency               2 cycles, link to link, injection to link and link to ejection
Mesh latency                  ``2 * (h + 1)`` cycles, 10 cycles for 4 hops
Throughput                    1 flit a cycle on each of the 5 outputs at once
Packets per run               about 44 000 (single router) and 30 000 (mesh)
Late flits dropped            75, 84 and 106 after a reset (seeds 3, 11 and 29), none
                              during recovery
============================= ==============================================================

Formal proof
------------

``dv/formal/router/`` holds the proof, run by ``make formal PROOFS=router``. The harness
models a sender with a credit counter and a receiver with a buffer count on every port,
following the rules above, and tags the payload of every flit with its input port. One input,
output and VC are watched, chosen freely and held after reset, and two flits of the watched
stream are marked to check order, loss and duplication. Traffic uses VC 0 of the request
network and VC 2 of the response network. Resets may come at any cycle. The properties, the
tasks and the reasons for their bounds are listed in the formal proofs chapter, section Mesh
router. At the real depth of 4 the properties are proved without a bound, by induction with
invariants on the buffers, the output VCs and the credits. With ``DEPTH`` 2 and 1 they are also
proved to 9 and 13 cycles.

At 13 cycles and ``DEPTH`` 1 the credit proof found a packet that got two error tails. A link went down
while a packet was open, came up for one cycle while the error tail still waited for room, and
went down again in the cycle in which the error tail entered the buffer. The second fall
queued another error tail for the packet that the first one had just closed. An error tail is
now queued only for a VC whose packet is not closed in the same cycle.

The harness also runs as a random simulation in the second simulator, with all four VCs,
``DEPTH`` 4 and the invariants (runs ``router_down0`` and ``router_down1``). Its target is given
in the tool flow document, section Targets. No faults of the router are planted for ``make
formal-faults``.

Synthesis
---------

``make synth-unit UNIT=alp_router`` (recorded with commit efd0e8b) gives 47,470 cells with
12,046 registers and an area of 6,856 square micrometers. The clock of 2.5 ns is met with 52 ps
to spare by the estimate of the layout, because synthesis spends spare time on area. The
longest path runs from the read pointer of an input
buffer through both round robins to an output flit register.
