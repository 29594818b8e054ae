Interface
=========

The cluster is one synchronous block, ``alp_cluster``, with a single clock and two
synchronous active-low resets. Its only parameters are ``MESH_X`` and ``MESH_Y``, the
position of the cluster in the mesh. The cluster id is ``MESH_Y * 4 + MESH_X``. Every
other size comes from the configuration package of the build (full or reduced).

Ports
-----

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

=============== ===== ===== =================================================================
Port            Dir   Width Description
=============== ===== ===== =================================================================
``i_clk``       in    1     Clock of the cluster, the mesh links and both AXI ports (400 MHz)
``i_rst_n``     in    1     Cluster reset, synchronous, active low, seen two cycles late
``i_axi_rst_n`` in    1     Fabric reset of the AXI isolation stages and the barrier tree, seen at once
``o_irq``       out   1     Level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` non-zero
=============== ===== ===== =================================================================

AXI4-Lite slave
~~~~~~~~~~~~~~~

The slave has a 22-bit address and 32-bit data, and no ``AxSIZE``. ``AxPROT`` is ignored.

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - Port
     - Dir
     - Description
   * - ``i_lite_awvalid``, ``i_lite_awaddr[21:0]``, ``i_lite_awprot[2:0]``
     - in
     - Write address
   * - ``o_lite_awready``
     - out
     - Write address taken
   * - ``i_lite_wvalid``, ``i_lite_wdata[31:0]``, ``i_lite_wstrb[3:0]``
     - in
     - Write data
   * - ``o_lite_wready``
     - out
     - Write data taken
   * - ``o_lite_bvalid``, ``o_lite_bresp[1:0]``
     - out
     - Write response, ``OKAY`` or ``SLVERR``
   * - ``i_lite_bready``
     - in
     - Write response taken
   * - ``i_lite_arvalid``, ``i_lite_araddr[21:0]``, ``i_lite_arprot[2:0]``
     - in
     - Read address
   * - ``o_lite_arready``
     - out
     - Read address taken
   * - ``o_lite_rvalid``, ``o_lite_rdata[31:0]``, ``o_lite_rresp[1:0]``
     - out
     - Read data and response
   * - ``i_lite_rready``
     - in
     - Read data taken

The slave holds one write and one read at a time, and the two directions are independent.
``o_lite_awready`` and ``o_lite_wready`` are raised together, only in a cycle in which
``i_lite_awvalid`` and ``i_lite_wvalid`` are both high, so a write address is never taken
without its data. Both ready outputs stay low from the acceptance of a write until its
response has been taken, and ``o_lite_arready`` likewise for reads. Read data is 0 whenever
``RRESP`` is ``SLVERR``. Address bit 21 selects the memory window.

=================== ===================================================================
Address             Target
=================== ===================================================================
bit 21 = 0          Control registers at ``AxADDR[11:0]``. ``AxADDR[20:12]`` are ignored.
                    ``WSTRB`` must be ``0xF``.
bit 21 = 1          Memory window, local-memory offset ``AxADDR[20:0]``
=================== ===================================================================

Every access is 32 bits and 4-byte aligned. An unaligned address, a register write with a
partial ``WSTRB``, a window offset at or above ``MEM_SIZE`` and a window read of an
uncorrectable or poisoned word are answered with ``SLVERR``. A window write merges the bytes
enabled by ``WSTRB`` into the 72-bit code word by read-modify-write, correcting a single-bit
error in the old word. A window write into an uncorrectable or poisoned word merges its bytes,
writes the word back as poison and is answered with ``SLVERR``. Window accesses wait until
``MEM_STATUS[0]`` is set. The window reaches the banks directly and bypasses the slices, so
software must write back or invalidate lines that a window access overlaps.

AXI4 master
~~~~~~~~~~~

The master has a 4-bit ID, a 48-bit address and 128-bit data. It has no ``LOCK``, ``QOS``,
``REGION`` or ``USER`` signals, and no ``WID``.

.. list-table::
   :header-rows: 1
   :widths: 50 8 42

   * - Port
     - Dir
     - Description
   * - ``o_axi_awvalid``, ``o_axi_awid[3:0]``, ``o_axi_awaddr[47:0]``, ``o_axi_awlen[7:0]``, ``o_axi_awsize[2:0]``, ``o_axi_awburst[1:0]``, ``o_axi_awcache[3:0]``, ``o_axi_awprot[2:0]``
     - out
     - Write address
   * - ``i_axi_awready``
     - in
     - Write address taken
   * - ``o_axi_wvalid``, ``o_axi_wdata[127:0]``, ``o_axi_wstrb[15:0]``, ``o_axi_wlast``
     - out
     - Write data
   * - ``i_axi_wready``
     - in
     - Write data taken
   * - ``i_axi_bvalid``, ``i_axi_bid[3:0]``, ``i_axi_bresp[1:0]``
     - in
     - Write response
   * - ``o_axi_bready``
     - out
     - Write response taken
   * - ``o_axi_arvalid``, ``o_axi_arid[3:0]``, ``o_axi_araddr[47:0]``, ``o_axi_arlen[7:0]``, ``o_axi_arsize[2:0]``, ``o_axi_arburst[1:0]``, ``o_axi_arcache[3:0]``, ``o_axi_arprot[2:0]``
     - out
     - Read address
   * - ``i_axi_arready``
     - in
     - Read address taken
   * - ``i_axi_rvalid``, ``i_axi_rid[3:0]``, ``i_axi_rdata[127:0]``, ``i_axi_rresp[1:0]``, ``i_axi_rlast``
     - in
     - Read data
   * - ``o_axi_rready``
     - out
     - Read data taken

The master serves the block engine, which moves a block as four INCR bursts of 16 beats
of 16 bytes (``AxSIZE`` 4). Burst ``i`` of a block has address ``far_addr + 256 * i`` and always
ID ``i``, in every command. No burst crosses a 4 KB boundary. ``AxCACHE`` is ``0b0011`` and
``AxPROT`` 0. Read data may be returned in any order across IDs and interleaved, and
``BREADY`` is high except during a fabric reset. The fabric must keep AXI4's order among bursts
of one ID. At most three bursts of one ID and direction are open at a time (see AXI4 timeout
below).
``SLVERR`` and ``DECERR`` fail the block command and are counted in ``ERR_AXI``, once per
burst, and ``EXOKAY`` is taken as ``OKAY``. Write data of a source word that is uncorrectable
or poisoned is sent with ``WSTRB`` 0 for its 8 bytes, so the memory keeps its old contents
there. A read beat answered with an error is written to the banks as two poison code words.
The block engine chapter gives the command rules.

AXI4 timeout
~~~~~~~~~~~~

A block command of kind 0 or 1 that sees no handshake on the AXI4 master port (an address
taken, a write beat taken, a write response or a read beat) fails at the third tick
(``TICK_PERIOD``) after its start or its last handshake, whichever is later. A command starts
when the one before it completes, or when it is accepted into an empty queue. The failed
command completes with ``BLK_ERROR`` set no earlier than 2 × ``TICK_PERIOD`` cycles and no
later than 3 × ``TICK_PERIOD`` + 64 cycles after that point, and ``ERR_AXI`` counts one for
it.

The bursts that a timed-out command leaves open are finished in AXI4 order:

* An address that is offered stays valid and unchanged until the fabric takes it.
* The remaining beats of every write burst whose address was offered or taken are sent with
  ``WSTRB`` 0 and the right ``WLAST``, ahead of the next command's write data. The one exception
  is a write beat that is offered on the port at the timeout, which stays valid and unchanged
  until taken.
* For each ID and direction the engine counts the bursts whose answer is still owed (a write
  response, or read beats up to ``RLAST``). The next answers with that ID are taken for the
  owed bursts and dropped, so a late answer changes no bank, no status bit and no counter.

A later command uses the same IDs, so AXI4's order among bursts of one ID keeps a late write
ahead of a newer write to the same address. An owed count can reach three. A command of kind
0 or 1 that finds any owed count of its direction at three completes at once with
``BLK_ERROR`` set, counts one in ``ERR_AXI``, and issues nothing. A cluster reset clears the
owed counts. A fabric reset empties them, because the isolation stage then answers every open
burst itself with ``SLVERR`` and the engine takes these answers for the owed bursts (block
engine chapter, section Reset).

=================================== =========================================================
Timed-out command                   Memory after the command completes
=================================== =========================================================
Bank to AXI4                        Each 16-byte beat at the AXI4 side holds its old contents
                                    or the command's data
AXI4 to bank                        Each 32-byte row of the local block holds its old
                                    contents or the data of its two beats. Every row write of
                                    the command is done before the completion
=================================== =========================================================

While a burst is owed, or a write beat or address of a timed-out command is still to be
sent, ``BLK_STATUS[8]`` stays set. A fabric that never answers therefore keeps it set until
a fabric reset, and the defect maps cannot be written until then.

Mesh links
~~~~~~~~~~

There are four links, indexed north (0), east (1), south (2) and west (3). Each direction
of a link carries one flit a cycle. A width of 4 × n is one n-bit field per link.

======================== ===== ======= ====================================================
Port                     Dir   Width   Description
======================== ===== ======= ====================================================
``o_mesh_valid[d]``      out   4 × 1   Flit valid toward neighbor ``d``
``o_mesh_flit[d]``       out   4 × 134 ``flit_t``: head, tail, 2-bit VC, 2 poison bits, 128-bit data
``i_mesh_credit[d][v]``  in    4 × 4   One credit returned for VC ``v`` by neighbor ``d``
``i_mesh_link_up[d]``    in    4 × 1   Neighbor ``d`` is out of reset and accepts flits
``i_mesh_valid[d]``      in    4 × 1   Flit valid from neighbor ``d``
``i_mesh_flit[d]``       in    4 × 134 ``flit_t`` from neighbor ``d``
``o_mesh_credit[d][v]``  out   4 × 4   One credit returned for VC ``v`` toward neighbor ``d``
``o_mesh_link_up[d]``    out   4 × 1   This cluster accepts flits from neighbor ``d``
======================== ===== ======= ====================================================

A flit is sent on a VC only while the sender holds a credit for that VC. Every receiver
input holds ``MESH_VC_DEPTH`` (4) flits per VC, and a sender starts with 4 credits per VC
when it sees ``i_mesh_link_up`` rise. A pulse on ``o_mesh_credit[d][v]`` returns one credit
for VC ``v``. While ``i_mesh_link_up[d]`` is low the cluster sends nothing on link ``d`` and
holds its credits for it at zero, except that a flit granted before the fall was seen may
still leave in the cycle of the fall or the next one. A receiver drops every flit that
arrives while its own link-up toward the sender is low. A sender that has started a packet on
a link sends the rest of it as its credits allow, for as long as the link stays up, and a
receiver sets no time limit on an open packet. A link goes down only while the neighbor's
mesh fabric is in reset, which takes a reset of both of its resets (section Reset), and a link
toward a position outside the mesh is simply a link that never comes up.

Packets
^^^^^^^

VCs 0 and 1 form the request network and VCs 2 and 3 the response network. A packet keeps
its VC from source to destination. A request takes VC ``id[0]`` of its source thread, a
response VC ``2 + id[0]`` of the thread it answers, and a line write VC 0 and its
acknowledgment VC 2, so the packets of one thread, and the line writes of one engine, stay
in order. Requests and responses are one flit (head and tail set). A line write is a head
flit and four data flits. Routers use XY routing: a packet first travels east or west
until its column matches, then north or south. North is toward ``y - 1``, west toward
``x - 1``.

Every head flit begins, from bit 127 down, with these fields (``pkt_head_t``).

=========== ===== ==============================================================================
Field       Bits  Meaning
=========== ===== ==============================================================================
``undeliv`` 1     Set by a router that ejected the packet because its next link was down
``hdr_par`` 1     Even parity over ``kind``, ``dst`` and every head bit below the return fields
``ret_par`` 1     Even parity over the return fields ``src``, ``id``, ``slot``, ``gen``, ``epoch``,
                  ``run``
``kind``    3     0 request, 1 response, 2 line write, 3 line write acknowledgment, others unknown
``dst``     4     Destination cluster id
``src``     4     Return field: source cluster id of a request or line write, echoed in its answer
``id``      5     Return field: requesting thread, or the block engine's line slot
``slot``    2     Return field: load slot of the thread, or bits 3:2 of a store's epoch
``gen``     2     Return field: generation of the load slot or of the block engine's line slot, or
                  the count of a store (1 remote, 0 local)
``epoch``   2     Return field: bits 1:0 of a store's epoch
``run``     2     Return field: run of the source cluster (section Mesh interface)
=========== ===== ==============================================================================

A request (``pkt_req_t``) continues with ``op`` (4 bits), ``amo`` (4),
``size`` (2), the 26-bit address in the destination cluster's memory (tag and offset, bits
25:0 of the thread's address), ``wpoison`` (1) and the 64-bit right-aligned store data,
which end at bit 0. ``op``, ``amo`` and ``size`` take these values.

======== ========================================================================================
Field    Values
======== ========================================================================================
``op``   0 load, 1 store, 2 LR, 3 SC, 4 AMO, 5 ``cbo.clean``, 6 ``cbo.flush``, 7 ``cbo.inval``
``amo``  0 swap, 1 add, 2 xor, 3 and, 4 or, 5 min, 6 max, 7 minu, 8 maxu
``size`` 0 byte, 1 halfword, 2 word, 3 doubleword
======== ========================================================================================

A response (``pkt_rsp_t``) continues with the fields below, which
``hdr_par`` covers. A line write acknowledgment uses the same layout with ``ack`` set. A line
write head (``pkt_line_t``) continues with the 15-bit line number in the destination's
local memory. Each of its four data flits carries two 64-bit words, lower address in bits
63:0, and the flit's ``poison`` bits mark poisoned words (bit 0 the lower word). A poisoned
word is sent with zero data.

=========== ========= ============================================================================
Field       Flit bits Meaning
=========== ========= ============================================================================
``ack``     100       1 for stores, cbo and line writes
``poison``  99        The data is poisoned
``err``     98        The request or line write failed
``data``    97:34     Load data, right-aligned
``missed``  33        The load, LR or AMO missed in its home slice (section Performance counters)
(zero)      32:0
=========== ========= ============================================================================

When a link goes down in the middle of a packet, the receiving router ends the packet with
an error tail, a tail flit whose ``poison`` bits are both set and whose data bits are all
ones. The packet then travels on to its destination, whose mesh interface drops it.

Mesh interface
^^^^^^^^^^^^^^

Requests from threads to another cluster's address leave through the mesh interface,
uncached. The interface fills ``src`` with the own cluster id, ``run`` with the cluster's
run, and both parity bits, in every request and line write. At the destination, the mesh
interface checks every packet that the router ejects to it.

========================================================== ==============================================================
Packet                                                     Outcome
========================================================== ==============================================================
Good request                                               Performed at its home slice, answered with a response
Good line write                                            Written to the banks, answered with a line write acknowledgment
Response or acknowledgment with good parity                Delivered to its thread or to the block engine
Request or line write with a bad ``hdr_par``, an unknown   Dropped and counted in ``ERR_MESH``. Answered with an error
``kind``, a ``dst`` other than the own id, ``undeliv``     response (``err`` set, and ``poison`` for a load, LR, SC or
set, or ending in an error tail                            AMO) when ``ret_par`` is good, not answered otherwise
Response or acknowledgment with bad parity, ``undeliv``    Dropped and counted in ``ERR_MESH``
set, a wrong ``dst`` or a ``run`` other than the own
Request to an offset at or above ``MEM_SIZE``, with the    Answered with an error response, not counted
private or a reserved tag, or of a kind a remote address
does not allow
========================================================== ==============================================================

A cluster keeps a run number of two bits (``RUN_W``), which the target echoes in every
answer like the other return fields. For each of the four run values the interface counts the
requests and line writes sent with it whose answers have not yet arrived. A request or line
write is counted when its head flit enters the router. An answer is taken off the count of the
run it carries when it reaches the interface on the response network with a good ``ret_par`` and
``src`` equal to the own id, whether it is then delivered or dropped. Each count has 16 bits,
enough for every answer that 32 threads and the block engine can owe. An answer that finds the
count of its run at zero cannot answer a request of the cluster, so it is dropped and counted in
``ERR_MESH``, and the count stays at zero.

In the first cycle of every cluster reset the cluster keeps its run if the run's count is zero,
and otherwise moves to the next run, counting up and wrapping, whose count is zero. A response
or acknowledgment whose run is not the current one is dropped and counted in ``ERR_MESH``. A run
is therefore never used again while an answer sent with it can still arrive, and an answer to a
request or line write sent before a cluster reset never completes a load, a ``FENCE`` or a block
move after it, however many resets came between.

When every other run still waits for answers at a cluster reset, the cluster has no run until
the count of one of them reaches zero, and that run then becomes the current one. Meanwhile the
interface sends none of the cluster's requests and line writes. It answers each request at once
with an error response (``err`` set, and ``poison`` for a load, LR, SC or AMO) and each line
write with an error acknowledgment, and counts neither in ``ERR_MESH``. An answer that is lost
for good, because a request or an answer was dropped for a bad ``ret_par``, keeps its run's count
above zero until a reset of both. Four such losses in four runs leave the cluster without a run
until the mesh is reset.

A store, cbo or register write takes no load slot, so it carries the thread's 4-bit store epoch
in ``slot`` and ``epoch`` together. It sets ``gen`` to 1 when it goes to another cluster and to 0
for every target in its own cluster, so that its acknowledgment finds the right store count.
Every target echoes all three fields unchanged. A load answer whose slot or generation no longer
matches the thread's state is dropped by the thread and counted in ``ERR_MESH``, and so is an
acknowledgment with ``gen`` 1 of any store epoch but the thread's current one. The target
accepts at most eight requests from the mesh at a time, at most four of them for one home slice,
and a request that finds no room waits in the router. Responses never wait on requests, because
every requester has set aside room for every answer it can receive.

Requests are queued per VC at the sender and per home slice at the target. A request that
waits for a credit on one VC holds back a request on the other VC only once two requests of
its VC wait in the sender's interface, and then only in the cache switch path from a quad to
the mesh port, which both VCs share. A request for a busy slice holds back a request for
another slice only when it stands ahead of it on the same request VC and its slice already
holds four table entries. Incoming line writes are taken back to back at one flit a cycle.
The mesh interface chapter gives the bounds and the measured figures.

A router follows these rules when a link goes down, so that a reset in the middle of a
packet can neither hold a virtual channel nor overflow a buffer.

* When a neighbor's link-up falls, the router ends every packet that was open on that input
  with an error tail, so that the packet reaches its destination's mesh interface and is
  dropped and counted there (``ERR_MESH``), and drops the remaining flits of packets that were
  cut while being sent on that output.
* It holds its own ``o_mesh_link_up`` toward that neighbor low until its input buffers for
  the link are empty, and discards every flit that arrives on the link meanwhile. Complete
  packets already in the buffers travel on.
* A sender holds its credits at zero while link-up is low and restarts from full credits
  only when link-up rises again.
* After its own reset, a router holds every ``o_mesh_link_up`` low for 16 cycles and drops
  every flit that arrives on a link while its link-up toward that link is low. Flits that a
  neighbor sent before it saw the reset are dropped in this way.
* After its own reset, a router holds its credits at zero for 16 cycles before it takes a
  high ``i_mesh_link_up`` as a rise. A neighbor's link-up can still be high from before the
  reset while its buffers hold flits, until the neighbor has seen the reset.

16 cycles is longer than the round trip of a link. The protocol model checks these rules
(``make model``, described in the router chapter).

Barrier tree
~~~~~~~~~~~~

===================== ===== ======= =====================================================
Port                  Dir   Width   Description
===================== ===== ======= =====================================================
``o_bar_up[d]``       out   4 × 8   OR toward the root, used when ``d`` is the parent
``o_bar_down[d]``     out   4 × 8   Broadcast toward the leaves, used when ``d`` is a child
``o_bar_link_up[d]``  out   4 × 1   This node's tree registers hold live values
``i_bar_up[d]``       in    4 × 8   OR from child ``d``
``i_bar_down[d]``     in    4 × 8   Broadcast from parent ``d``
``i_bar_link_up[d]``  in    4 × 1   Neighbor ``d`` holds live values
===================== ===== ======= =====================================================

The tree carries only the bits of barriers whose ``BAR_SCOPE`` bit is set. Its registers are
reset only in a cycle in which both the fabric reset and the cluster reset are asserted, as at
power-up. Either reset alone leaves them as they are, so a cluster in reset keeps forwarding its
neighbors' values, and a fabric reset alone changes neither any node's view of the global OR
nor a frozen contribution. An input whose link is down holds the last value received on it. A
node raises ``o_bar_link_up`` 16 cycles after a reset of both. The cluster reset reaches the tree
two cycles after ``i_rst_n`` falls, so a reset of both must hold both ports low together for at
least three cycles. After a cluster reset that follows a run, the cluster's own contribution
holds its value from before the reset until four cycles after the next ``BAR_PRESET`` write. The
reset at power-up freezes nothing. After a cluster reset inside a
running mesh, global barriers restart from software: the host stops the participating threads of
every cluster, presets every cluster, and starts threads only when every preset is written.
The tree is described in the barrier chapter.

Reset
-----

``i_rst_n`` passes a reset pipeline at the top of the cluster before it reaches any unit: a
first register, then one leaf register per unit (every quad, I-cache, slice and bank, the two
switches, the barrier and its tree, the mesh interface, the block engine, the control block,
the trace unit and the isolation stages). The reset latency is two cycles. Every flip-flop
of the cluster outside the mesh fabric enters reset two cycles after ``i_rst_n`` falls and leaves it two cycles after
``i_rst_n`` rises, all in the same cycle, so a reset of one cycle at the port is a reset of
one cycle in every unit. ``i_axi_rst_n`` is not pipelined and acts in the cycle in which it is
low. Both resets are synchronous inputs, timed with the input delays of every other port
(implementation chapter, section Constraints), so each must be driven from the cluster's
clock domain.

In the table, "in reset" means from two cycles after ``i_rst_n`` falls until two cycles after
it rises.

=============================== ============================================================
Port                            During a cluster reset, and after it
=============================== ============================================================
AXI4-Lite slave                 Ready outputs low. Transfers accepted and not yet answered
                                are answered with ``SLVERR``. A transfer offered in the first
                                cycle after the reset is taken at once, unless the stage
                                still waits for the host to take such an ``SLVERR`` answer,
                                because it serves one transfer of each direction at a time
AXI4 master                     Finishes the bursts that are open (below), issues no new
                                address until all of them have ended
Mesh links                      Keep running. The router forwards every packet, and the
                                mesh interface answers the packets sent to the cluster
                                (below)
Barrier tree                    Keeps forwarding (section Barrier tree)
``o_irq``                       Low from the second cycle of the reset
=============================== ============================================================

``i_rst_n`` resets the whole cluster except the two AXI isolation stages, the barrier tree
registers and the mesh fabric, which is the router, the mesh interface and its run register.
After a cluster reset the banks write zero code words to every row (``MEM_STATUS[0]`` reads 0
until then), so a cluster reset clears local memory, every thread is stopped, and every
``mbar`` view bit reads 0.

A cluster reset alone never takes a mesh link down. Packets between other clusters pass
through the router during the reset, and the mesh interface takes "cluster in reset" from its
own leaf of the pipeline. While the cluster is in reset the interface:

* answers every request that reaches it, and every request that it holds and has not passed
  to a home slice when the reset begins, with an error response (``err`` set, and ``poison``
  for a load, LR, SC or AMO) when its ``ret_par`` is good, and every line write with an error
  acknowledgment,
* answers in the same way every request that it had passed to a home slice and whose answer
  it does not yet hold, and every line write that it had passed to the block engine, in whole
  or in part, and had not answered when the reset began. An answer that it already holds is
  sent as it is, so every request gets exactly one answer,
* drops every response and acknowledgment that it receives, after taking it off its run's
  count (section Mesh interface), and every one that it holds for a thread or the block engine,
* discards the cluster's requests that it has not yet sent, and ends a line write of the block
  engine that it was sending with an error tail.

None of these is counted in ``ERR_MESH``. No request that the interface takes before or during
the reset reaches a slice after it. From the first cycle after the reset the interface passes
requests to their home slices and line writes to the block engine again. A packet that the
router still holds when the reset ends, because the interface could not take it in time,
reaches the interface after the reset and is served like any packet that arrives then.

``i_axi_rst_n`` resets only the isolation stages. The barrier tree registers and the mesh
fabric are reset only by a reset of both, in which both ports are low in the same cycle. The
mesh fabric has a reset pipeline of its own with the cluster reset's latency: it is in reset
from two cycles after the first cycle in which both ports are low until two cycles after either
port rises. It then starts as a router does after its own reset (section Mesh links). A reset of
both clears the run and its counts and every packet in the router, so it is the reset of the
whole mesh: it must be applied to every cluster of the mesh together, while no packet is in the
mesh, as at power-up. The two ports must therefore never be low in the same cycle at any other
time, even when each is asserted for a reason of its own. The barrier tree needs both ports low
together for at least three cycles (section Barrier tree).

The isolation stages take "cluster in reset" from their own leaf of the pipeline, which is at
the depth of the control block's and the block engine's, so a stage and the unit behind it
always agree on whether the cluster is in reset.

When the cluster resets under the isolation stages:

* The slave stage answers every AXI4-Lite transfer that it accepted before the reset and has
  not answered with ``SLVERR``, and holds its ready outputs low until the cluster is out of
  reset.
* The master stage holds AW, AR and W in registers of the fabric's reset domain. An address or
  write beat that it has offered stays valid and unchanged until the fabric takes it. A write
  burst is open once its address or any of its beats has been taken, by the stage or by the
  fabric, and the stage completes every open write burst with ``WSTRB`` zero and the right
  ``WLAST``. The stage takes a beat from the block engine only after its address, so a beat
  never reaches the fabric without an address that stays offered until taken. It
  absorbs the read data and write responses of the old bursts and issues no new address until
  all of them have ended.

When the fabric resets alone:

* The slave stage returns to idle and drops its pending response. It counts the answers that
  the control block still owes for transfers it passed on, in registers that only the cluster
  reset clears, absorbs these answers, and holds its ready outputs low until none is owed. A
  transfer accepted after the fabric reset therefore always gets its own answer.
* The master stage answers each of the block engine's outstanding bursts with ``SLVERR``,
  which fails the command in progress and empties the engine's owed counts (section AXI4
  timeout), and issues no new address until every old burst is answered.
* The barrier tree and the mesh fabric keep running.

Address map
-----------

Threads use 64-bit physical addresses. Bits 63:32 must be zero. Every access is checked by
PMP and by the placement decoder, and every violation below raises a precise access fault.

==================================================== ===========================================
Range                                                Contents
==================================================== ===========================================
``0x8000_0000 + tag << 21 + offset``                 Local memory, ``offset < MEM_SIZE``
``0xC000_0000 + cluster << 26 + tag << 21 + offset`` Memory of another cluster, uncached
``0x4000_0000 + slice << 15 + way << 12 + byte``     Scratchpad window of a slice
``0x4004_0000 + way << 12 + byte``                   Scratchpad window of the own quad's slice
``0x4008_0000 + slice << 12``                        Slice control registers
``0x4010_0000``                                      Cluster control registers (32-bit accesses)
==================================================== ===========================================

Any other address raises an access fault. A cbo to a remote address of another cluster is
acknowledged by the thread and does nothing. A remote address whose cluster field is the own
cluster id is served exactly like local memory, and the private tag is a fault in a remote
address of another cluster. Instruction fetch is allowed from local memory only, and the tag
is ignored for fetch. Scratchpad and register windows of a slice that is disabled or absent
raise an access fault.

Placement
~~~~~~~~~

=========== ============================================================
Tag         Home slice
=========== ============================================================
``00000``   The requester's own quad's slice (a private copy)
``00001``   One of all eight, ``h[2:0]``
``0001f``   One of four, slices ``4f`` to ``4f+3``, by ``h[1:0]``
``001pp``   One of the pair ``2pp`` and ``2pp+1``, by ``h[0]``
``01sss``   Slice ``sss``
``1xxxx``   Reserved, access fault
=========== ============================================================

``h`` is the XOR of the five 3-bit groups of line address bits 20:6. The chosen slice then
passes through the substitution table (``SLICE_SUBST``), so an address with a non-private
tag has exactly one home slice for every requester. Private copies are not coherent with each
other or with the home copy, and LR/SC on a private copy is atomic only among the threads of
that quad.

Local memory is the good banks' total (``MEM_SIZE``), contiguous from offset 0. A line (64
bytes) lives in one bank. With all banks good, the bank is ``line[2:0]``. With defective
banks, memory is split into at most three ranges whose bank counts are the binary digits of
the good-bank count, largest first, and each range interleaves lines over its own banks in
ascending bank order.

Error responses
~~~~~~~~~~~~~~~

A load, LR, SC or AMO that is answered with poison writes its destination register marked as
poisoned. The first instruction that reads that register raises a precise load access fault
with ``mtval`` 0, and an instruction that only overwrites it clears the mark. Two reads do not
fault and move the mark instead: the data of an ``sd`` or ``fsd``, which writes the word as poison, and a
``csrrw`` that swaps the register with ``mscratch``. A store that is answered with an
error acknowledgment sets ``msterr`` bit 0 and does not trap.

Custom CSRs
-----------

========== ========== ==========================================================================================================
Address    Name       Description
========== ========== ==========================================================================================================
``0x7C0``  ``mbar``   Four barriers, barrier ``k`` in bits ``2k`` and ``2k+1``, which take turns as current and next phase
``0x7C1``  ``msterr`` Bit 0, sticky store error, set by an error acknowledgment or a remote store timeout, cleared by writing 0
========== ========== ==========================================================================================================

A write to ``mbar`` joins the OR of every enabled thread's ``mbar``, and a release that it
completes can be read by every thread two cycles after the cycle of the write. A read returns
a held view. A bit that the thread holds at 1 reads the OR of that bit. A bit that the thread
has written 0 reads 1 until the OR of that bit has been 0 in some cycle since the write reached
the OR, and then 0 until the thread writes it 1 again. Writing 0 to a bit that is already 0
changes nothing. Stopping a thread clears its ``mbar`` and a ``BAR_PRESET`` write loads it, and
both count as writes for these rules.

Performance counters
--------------------

Every thread has four event counters besides ``mcycle`` and ``minstret``. The CSRs below are
added to those of the thread chapter. ``mcounteren`` gains bits 3 to 6 (HPM3 to HPM6), which
let user mode read ``hpmcounter3`` to ``hpmcounter6``. A user-mode read whose bit is clear is
illegal, and so is every user-mode read of ``hpmcounter7`` to ``hpmcounter31``.

======================= =============== ======= ==============================================
CSR                     Address         Reset   Description
======================= =============== ======= ==============================================
``mcountinhibit``       0x320           0       [0] CY, [2] IR, [6:3] HPM3 to HPM6. Bit 1 reads 0
``mhpmevent3-6``        0x323 to 0x326  0       [4:0] event number (table below)
``mhpmevent7-31``       0x327 to 0x33F  0       Read 0, writes ignored
``mhpmcounter3-6``      0xB03 to 0xB06  0       64-bit event count
``mhpmcounter7-31``     0xB07 to 0xB1F  0       Read 0, writes ignored
``hpmcounter3-6``       0xC03 to 0xC06  0       Read ``mhpmcounter3-6``
``hpmcounter7-31``      0xC07 to 0xC1F  0       Read 0 in machine mode
======================= =============== ======= ==============================================

A counter adds one at the end of every cycle in which its selected event occurs and its
``mcountinhibit`` bit is clear, and each event occurs at most once a cycle. A write to
``mcountinhibit`` or to a selector governs the events of the following cycles. A write to a
counter in the cycle
of an event leaves the written value. Event numbers 0 and 16 to 31 count nothing. Each counter
is held as ``mcycle`` is, as two 32-bit words and a flag that is set while the low word is all
ones, so both words change in the same cycle and a read returns one 64-bit value. A write sets
the flag from the written low word. Start clears the counters, the selectors and
``mcountinhibit``. A read of ``mhpmcounter3-6`` or ``hpmcounter3-6`` waits until every earlier
instruction has retired, so it includes their retirement events.

Retirement events count an instruction in the cycle in which it retires in WB. An instruction
that traps does not retire, and ECALL, EBREAK and a faulting load or store count nothing.

====== ================== =====================================================================
Event  Name               Rule
====== ================== =====================================================================
1      ``LOAD``           A load retires: LB, LH, LW, LD, LBU, LHU, LWU, FLW, FLD
2      ``STORE``          A store retires: SB, SH, SW, SD, FSW, FSD
3      ``ATOMIC``         An AMO, LR or SC retires, including an SC that fails in the thread
4      ``REMOTE``         A load, store, AMO, LR or SC retires whose address is the memory of
                          another cluster (the own cluster's id counts as local)
5      ``MISS``           A load, LR or AMO answer that carries the missed bit is taken by the
                          thread. Each such answer counts once, in the cycle in which the
                          late-result port is granted to it, also when its destination is
                          ``x0`` and nothing is written. An answer that finds the port free is
                          granted in the cycle in which it arrives and written in the next.
                          Stale answers and timeouts count nothing
6      ``STALL_LOAD``     ID holds a valid instruction that does not issue in the cycle, and a
                          source or destination register of it waits for a load, LR, SC or AMO
                          result
7      ``STALL_FPU``      ID holds a valid instruction that does not issue in the cycle, and a
                          source or destination register of it waits for an FPU or integer
                          divide result, or an FPU operation waits in MEM because the FPU does
                          not take it or the thread has 15 FPU operations in flight
8      ``MEM_WAIT``       A request in MEM or in the launch register is offered to the cache
                          switch or the own slice and not accepted
9      ``FETCH_EMPTY``    The thread runs with no stop requested, no WFI waits in MEM, and IF
                          has no instruction for ID
10     ``TAKEN``          A taken conditional branch, a JAL or a JALR retires
11     ``TRAP``           A trap is taken (exception or interrupt)
12     ``WFI``            A WFI waits in MEM
13     ``ORDER``          A FENCE or FENCE.I waits in MEM for earlier accesses, an access with
                          ``.rl`` waits in MEM for earlier loads and stores, or a memory
                          instruction waits in MEM behind an access with ``.aq``
14     ``FP``             An FP instruction other than a load or store retires
15     ``MULDIV``         MUL, MULH, MULHSU, MULHU, MULW, DIV, DIVU, REM, REMU or their W
                          forms retire
====== ================== =====================================================================

A load, LR or AMO is answered with the missed bit set when its home slice did not hold the
line at lookup and fetched it from a bank, including a request that waited in an MSHR or in
the replay queue behind another request's miss to the same line. Poisoned data does not
change the bit. Hits, scratchpad and slice-register accesses, control-register reads, store,
SC and cbo acknowledgments, and the answers of requests that were not performed (mesh error
responses, stale scratchpad accesses, lines lost to a tag error) carry the bit clear. A
remote-cluster answer carries the bit of the remote slice. The slice chapter states the exact
rule.

Control registers
-----------------

Threads reach the control registers at ``0x4010_0000``, the host at AXI4-Lite addresses with
bit 21 clear. Every register is 32 bits. The reset values below are those of the full build,
with cluster id 0 in ``CONFIG``. The reduced build reads ``0x0000_0222`` in ``CONFIG``,
``0x0000_00FC`` in both defect maps, ``0x0000_8000`` in ``MEM_SIZE`` and ``0x0000_0008`` in ``SLICE_SUBST``.

========= =================== ========= =============== =======================================================================
Offset    Name                Access    Reset           Description
========= =================== ========= =============== =======================================================================
``0x000`` ``ID``              RO        ``0x414C_0101`` [31:16] ``0x414C``, [15:8] major release 1, [7:0] minor release 1
``0x004`` ``CONFIG``          RO        ``0x0000_0888`` [3:0] quads, [7:4] slices, [11:8] banks, [15:12] cluster id
``0x008`` ``BOOT_PC``         RW        ``0x8000_0000`` Start PC of every thread
``0x00C`` ``MEM_STATUS``      RO        0               [0] every bank has finished its power-up sweep
``0x010`` ``RUN_START``       WO        0               A 1 in bit t starts thread t if it is stopped and its quad enabled
``0x014`` ``RUN_STOP``        WO        0               A 1 in bit t requests a stop of thread t
``0x018`` ``RUNNING``         RO        0               Bit t, thread t runs
``0x01C`` ``STOPPED``         RO        ``0xFFFF_FFFF`` Bit t, thread t is stopped and drained
``0x020`` ``MSIP_SET``        WO        0               Sets bits of ``MSIP``
``0x024`` ``MSIP_CLEAR``      WO        0               Clears bits of ``MSIP``
``0x028`` ``MSIP``            RO        0               Bit t, software interrupt pending for thread t (``mip.MSIP``)
``0x030`` ``BANK_DEFECT``     RW        0               Bit b, bank b defective. Absent banks read 1
``0x034`` ``QUAD_DEFECT``     RW        0               Bit q, quad q and its slice disabled. Absent quads read 1
``0x038`` ``MEM_SIZE``        RO        ``0x0020_0000`` Bytes of local memory, good banks times bank size
``0x03C`` ``SLICE_SUBST``     RO        ``0x00FA_C688`` Bits [3s+2:3s], the slice that serves slice s
``0x040`` ``BAR_SCOPE``       RW        0               Bit k, barrier k uses the global OR
``0x044`` ``BAR_PRESET``      WO        0               [7:0] loaded into ``mbar`` of stopped, enabled threads
``0x048`` ``TICK_PERIOD``     RW        ``0x0000_1000`` Cycles between remote timeout ticks. A write of 0 is refused
``0x050`` ``IRQ_ENABLE``      RW        0               [5:0] enables of the ``IRQ_STATUS`` bits into ``o_irq``
``0x054`` ``IRQ_STATUS``      RW1C      0               [0] ``ERR_UNCORRECTED`` event, [1] ``ERR_MESH`` event, [2] block done, [3] block error, [4] trace full, [5] trace stopped
``0x080`` ``ERR_CORRECTED``   RO, W clr 0               Corrected single-bit errors
``0x084`` ``ERR_UNCORRECTED`` RO, W clr 0               Uncorrectable words found (poison read back is not counted)
``0x088`` ``ERR_TAG``         RO, W clr 0               Slice tag and I-cache parity errors
``0x08C`` ``ERR_MESH``        RO, W clr 0               Mesh packets dropped
``0x090`` ``ERR_AXI``         RO, W clr 0               AXI error responses and block commands failed by the AXI4 timeout
``0x094`` ``ERR_ACCESS``      RO, W clr 0               Error responses of the control block and stale scratchpad accesses
``0x0A0`` ``BLK_CMD_LO``      RW        0               Bits 31:0 of the next block command
``0x0A4`` ``BLK_CMD_HI``      RW        0               Bits 63:32 of the last accepted command. A write queues a command
``0x0A8`` ``BLK_STATUS``      RO        0               [3:0] tag of the next command, [6:4] commands open (0 to 4), [8] busy
``0x0AC`` ``BLK_DONE``        RO        0               Bit t, the command with tag t has completed
``0x0B0`` ``BLK_ERROR``       RO        0               Bit t, the command with tag t completed with an error
``0x0C0`` ``TRACE_CTRL``      RW        0               [0] enable, [1] stall mode, [2] stop when full. [0] clears when the buffer becomes full
``0x0C4`` ``TRACE_MASK``      RW        0               Bit t, thread t is traced
``0x0C8`` ``TRACE_STATUS``    RO        0               [0] active, [1] full, [2] stopped, [3] wrapped
``0x0CC`` ``TRACE_WPTR``      RO        0               [9:0] index of the next record written
``0x0D0`` ``TRACE_LOST``      RO, W clr 0               Records lost in drop mode, saturating
``0x0D4`` ``TRACE_RPTR``      RW        0               [9:0] index of the record that ``TRACE_DATA`` reads
``0x0D8`` ``TRACE_DATA_LO``   RO        undefined       Bits 31:0 of the record at ``TRACE_RPTR``, 0 while tracing is active
``0x0DC`` ``TRACE_DATA_HI``   RO        undefined       Bits 63:32 of that record. A read advances ``TRACE_RPTR`` unless tracing is active
``0x100`` ``MAILBOX[t]``      RW        0               32 registers at ``0x100 + 4t``
========= =================== ========= =============== =======================================================================

Bits that a field does not cover read 0 and are ignored on a write. Bits of threads that
the build does not have read 0 in ``RUNNING``, ``MSIP`` and ``TRACE_MASK`` and 1 in ``STOPPED``. Write-only
registers and offsets without a register read 0. Writes to read-only registers and to offsets
without a register are ignored. Both get an OKAY response. ``MEM_SIZE`` and ``SLICE_SUBST`` read
0 in the first cycle after reset and follow a defect-map write one cycle after it.

In slice s of ``SLICE_SUBST``, a slice whose quad is enabled serves itself and a disabled slice
is served by the next enabled slice above it, wrapping. With every quad disabled each slice
serves itself.

A block command is the 64-bit value ``{BLK_CMD_HI, BLK_CMD_LO}``: the kind in bits 63:62 (0 bank
to AXI4, 1 AXI4 to bank, 2 bank to a remote cluster, 3 reserved), local-memory offset bits 20:10
in bits 58:48, and in bits 47:0 the AXI4 byte address or, for a remote move, the destination as
a remote address (cluster in bits 29:26, offset in bits 20:0). Bits 9:0 of the address and bits
61:59 are ignored. An accepted command takes the tag in ``BLK_STATUS[3:0]``, and the tag then
advances by one, modulo 16. Acceptance clears the command's ``BLK_DONE`` and ``BLK_ERROR`` bits.
Commands complete in order, and a completion sets the bits of its tag, ``IRQ_STATUS`` bit 2 and,
for an error, bit 3. ``BLK_STATUS[8]`` is set while the block engine has a command or an
incoming line write, or the AXI4 master has an open burst, including one owed by a timed-out
command. Outcomes are given in the block engine chapter.

Trace
~~~~~

The trace records the program flow of the threads whose bits are set in ``TRACE_MASK`` into a
buffer of 1,024 records, which the host or a thread reads through ``TRACE_RPTR`` and
``TRACE_DATA`` once tracing has stopped. A record is 64 bits:

======= ========== ===============================================================================
Bits    Field      Content
======= ========== ===============================================================================
63:59   thread     Thread number
58:56   kind       Table below
55:43   count      Instructions retired by the thread since its previous record, this record's
                   own instruction included. For ``HANDLER`` and ``SYNC`` see the table
42:30   delta      Cycles since the thread's previous record, or since tracing was enabled for
                   its first record
29:0    target     Bits 31:2 of a pc, or for ``TIME`` a number of cycles
======= ========== ===============================================================================

===== =========== ===============================================================================
Kind  Name        Emitted when, and target
===== =========== ===============================================================================
0     ``BRANCH``  A taken branch, JAL or JALR retires, also one whose target is the next
                  instruction. Target: the next pc
1     ``TRAP``    A trap is taken. The trapping instruction does not retire. Target: ``mepc``
2     ``HANDLER`` Follows every ``TRAP`` of the thread. Count: [12] interrupt, [5:0] cause code.
                  Target: the first pc of the handler
3     ``MRET``    An MRET retires. Target: the pc it returns to
4     ``SYNC``    The thread starts a stretch. Count: 0 when tracing is enabled, the thread's
                  mask bit is set while the thread runs, or stall mode traces the thread again,
                  1 when a traced thread is started, 2 after one or more lost records. Target:
                  the pc of the next instruction to retire
5     ``SEQ``     The 4,096th instruction retires without a record. Target: the next pc
6     ``CLOSE``   The thread's mask bit clears, tracing stops, the thread stops, or stall mode
                  is set while the thread's queue is short of room. Target: the pc of the next
                  instruction that would have retired
7     ``TIME``    Placed before a record whose delta does not fit in 13 bits. Target: the cycles
                  since the thread's previous record, at most 2^30 - 1, and the record after it
                  counts its delta from the cycle of the ``TIME`` record
===== =========== ===============================================================================

A thread's retired pcs are rebuilt from its records in order. A ``SYNC`` sets the next pc to
its target. A record with count ``n`` adds the next pc and the ``n - 1`` words after it, in
order, and then sets the next pc to its target. A ``TRAP`` adds its ``n`` pcs and its target
is the next pc (the trapping instruction, not retired). Every branch between two records was
not taken, so the rebuilt pcs are every instruction retired in between. A ``SYNC`` with count 2
starts a new stretch, and the instructions between the record before the loss and the sync are
unknown. An interrupt is taken ahead of the instruction at ``mepc``. A WFI retires when it
wakes and records nothing of its own. FENCE.I, ECALL and EBREAK record as any other
instruction (ECALL and EBREAK trap). A stopped and restarted thread closes with ``CLOSE`` and
starts again with ``SYNC`` count 1 at the boot pc. Start leaves the thread's queued records
alone.

Records pass through a queue per thread and a merge per quad into a row register of four records,
which is written into the buffer as a whole row. In drop mode (``TRACE_CTRL[1]`` = 0) a record that
finds its thread's queue full, less one entry kept for the thread's ``CLOSE``, is lost,
``TRACE_LOST`` counts it, and the thread's next record is a ``SYNC`` with count 2. In stall mode a
traced thread stops issuing while its queue cannot take every record that its instructions already
past issue may still emit, so no record is lost. A thread that is due to be traced in stall mode
(its mask bit set, tracing enabled or a start) is held until its queue has that room, and its
``SYNC`` comes then. A traced thread whose queue is short of room when stall mode is set closes and
is traced again in the same way. The room and the hold timing are given in the trace chapter
(section Stall mode). In wrap mode (``TRACE_CTRL[2]`` = 0) the buffer overwrites its oldest row and
sets the wrapped flag. In stop mode the buffer counts as full while it still has room for every
record that the queues and merge stages can hold. From the cycle in which it is full, and from the
cycle in which ``TRACE_CTRL[0]`` is cleared, no thread emits a further record or stalls for the
trace, and the records already queued drain into the buffer, ending with the last partial row. Only
then is tracing stopped (``TRACE_STATUS[2]``), and ``IRQ_STATUS`` bit 5 is set. Bit 4 is set when
the buffer becomes full.

Tracing is active (``TRACE_STATUS[0]``) from the cycle after ``TRACE_CTRL[0]`` is set until it
has stopped. Starting a trace clears ``TRACE_WPTR``, ``TRACE_LOST`` and the full, stopped and
wrapped flags, and leaves ``TRACE_RPTR`` and the buffer alone. Writing ``TRACE_CTRL[0]`` as 1
while tracing runs changes nothing. When the buffer becomes full in stop mode,
``TRACE_CTRL[0]`` clears, unless a ``TRACE_CTRL`` write in that cycle sets it, and a new trace
starts only after ``TRACE_CTRL[0]`` has been 0. An enable set while a trace still drains starts
a new trace once the old one has stopped, so stopped reads 1 for one cycle only. The first
record of a trace counts its delta from the cycle in which ``TRACE_CTRL[0]`` is set.

``TRACE_MASK`` and the two mode bits may be written while tracing runs. A mask bit that sets or
clears gives the ``SYNC`` or ``CLOSE`` of the table above in the next cycle, except that in stall
mode the ``SYNC`` waits for room as given above. Stall mode raises and drops the hold of the
traced threads from the next cycle and loses no record from that cycle on. Each thread registers
its hold, so its issue stops and resumes one cycle after the hold changes. Stop mode set while
``TRACE_WPTR`` is at or past the full point (record 494, or 890 in the reduced build) or after the
buffer has wrapped stops the trace at once, and the queued records are then written past
``TRACE_WPTR``, wrapping at 1,023 if need be.

In wrap mode the oldest complete row after a wrap is the row after the one that holds
``TRACE_WPTR``. The records of the last row above ``TRACE_WPTR`` read 0, and a record of 0 is none
that the trace forms (a ``BRANCH`` counts at least one instruction).

Records are read once tracing has stopped, at any ``TRACE_RPTR``. ``TRACE_DATA_LO`` and
``TRACE_DATA_HI`` return the two halves of the record at ``TRACE_RPTR``, and the read of
``TRACE_DATA_HI`` then advances ``TRACE_RPTR`` by one, modulo 1,024. A read of either register
waits until the record has been fetched from the buffer, at most six cycles after the pointer
moved. While tracing is active both read 0 and ``TRACE_RPTR`` does not move. A thread reads a
record with ``lw`` of ``TRACE_DATA_LO`` and then of ``TRACE_DATA_HI``, because a 64-bit load of
``0x4010_00D8`` raises a load access fault (section Access rules). ``TRACE_LOST`` stops at
``0xFFFF_FFFF``, and a write of any value clears it. Records lost in the three cycles before the
write may be counted after it.

A cluster reset clears ``TRACE_CTRL``, ``TRACE_MASK``, both pointers, the flags and the lost count,
and leaves the buffer's contents undefined. The trace unit's structure and the stall-mode hold
are described in the trace chapter.

Access rules
~~~~~~~~~~~~

A thread reaches the control block with 32-bit loads and stores (``lw``, ``lwu`` and ``sw``)
only. Any other load, store, AMO, LR or SC to ``0x4010_0000`` to ``0x4010_0FFF`` raises a
precise access fault in the thread (a load access fault for a load or LR, a store/AMO access
fault otherwise) and never reaches the block. A misaligned access raises the misaligned
exception instead (cause 4 for a load or LR, 6 otherwise). A cbo to that range is acknowledged
and does nothing. An AXI4-Lite register write with a ``WSTRB`` other than ``0xF`` and an unaligned AXI4-Lite address are answered with ``SLVERR`` and
change no register. A ``TICK_PERIOD`` write of 0 is refused with ``SLVERR`` and changes nothing,
so the tick never stops. A ``BLK_CMD_HI`` write is refused while four commands are open, for
the reserved kind, and for a local block at or above ``MEM_SIZE``. It then changes no register
and queues nothing. Every such ``SLVERR`` (or error acknowledgment to a thread), every window
access at or above ``MEM_SIZE``, every refused defect-map write, and every scratchpad access
that a slice answers as stale adds one to ``ERR_ACCESS``. A window ``SLVERR`` for a poisoned or
uncorrectable word is not counted in ``ERR_ACCESS``. ``BLK_CMD_LO`` is shared by every
master (section Conflicts and ordering).

``RUN_START`` starts a thread only if the thread is stopped and its quad is enabled at the time
of the write. Bits of other threads, including those of disabled quads, are ignored without an
error. ``RUN_STOP`` may name any thread.

``BANK_DEFECT`` and ``QUAD_DEFECT`` writes take effect only while every thread is stopped and
the block engine and the AXI4 master are idle (``BLK_STATUS[8]`` clear). Otherwise they are refused with an error response (``SLVERR``, or an
error acknowledgment to a thread) and change nothing. A write from a thread is always refused,
because the writer is running, so only the host changes the maps. The bits of absent banks and
quads stay 1 whatever is written. A changed map moves every local offset, so software writes
back the slices (``FLUSH``) before it changes a map after boot. Window accesses and requests
from other clusters are not held off by a map write. One that is in flight while the map
changes can be performed under either map, and a window write can read its row under one map
and write it under the other, so software keeps both away from the memory until the map write
has been answered.

Error counters saturate at ``0xFFFF_FFFF``, and a write of any value clears a counter. Every
event is counted, also when several sources report one in the same cycle (for example stale
responses dropped by several threads at once).
``o_irq`` follows ``IRQ_STATUS`` and ``IRQ_ENABLE`` one cycle later.

Slice registers and scratchpad
------------------------------

Each slice has a 4 KB register block at ``0x4008_0000 + slice << 12``.

========== ============= ====== ===== ==================================================================
Offset     Name          Access Reset Description
========== ============= ====== ===== ==================================================================
``0x000``  ``PARTITION`` RW     0     [2:0] k, the top k ways (7 down to 8-k) are scratchpad. Reads return the k of the last write
``0x008``  ``FLUSH``     WO     none  Any write writes back and invalidates every cache way
``0x010``  ``STATUS``    RO     0     [0] walker busy, [6:4] k of the last completed partition
========== ============= ====== ===== ==================================================================

Only 32-bit and 64-bit loads and stores (``lw``, ``lwu``, ``ld``, ``sw`` and ``sd``) are
accepted. An AMO, LR or SC raises a precise access fault in the thread, and a cbo is
acknowledged and does nothing. Other sizes, other offsets, reads of ``FLUSH`` and writes of
``STATUS`` are answered with an error (poison for a load, an error acknowledgment for a store).
These errors are not counted in ``ERR_ACCESS``. A ``PARTITION`` write that raises k and every
``FLUSH`` write are acknowledged after the walker has finished and the bank has acknowledged
every write-back that it caused. A ``PARTITION`` write that lowers k or leaves it unchanged is
acknowledged at once. A ``PARTITION`` or ``FLUSH`` write that reaches the slice while its walker
is busy waits until the walker has finished. A flush covers every store that was acknowledged
before the ``FLUSH`` write was accepted, so software executes FENCE before it writes ``FLUSH``.

Newly taken ways read as zero. An access to a way that is currently set aside behaves like a
cache hit, with the same ECC, AMO and LR/SC rules. An access to a way that is not set aside
writes nothing and changes no reservation. It is answered with poison if it is a load, LR, SC
or AMO, and with an error acknowledgment if it is a store. A cbo on either scratchpad window is
acknowledged by the thread and does nothing, whatever k is.

Conflicts and ordering
----------------------

============================================================== ======================================================================
Case                                                           Outcome
============================================================== ======================================================================
One thread, two accesses to one address                        Performed in program order
Two threads, one address with a shared tag                     Performed in the order the home slice accepts them, which is free
Two threads, private tag                                       Each quad's slice holds its own copy, and the copies are not kept
                                                               coherent
Store and a later load of another thread                       The load sees the store only after the store is acknowledged and a
                                                               FENCE or release orders them
AMO, LR or SC from two threads on one line                     Serialized at the home slice in acceptance order
Remote and local requests, one line with a shared tag          Serialized at the home slice in acceptance order, which is free. A
                                                               remote LR gets one of the slice's four mesh reservations only if one
                                                               is free, and the reservation expires 1024 cycles after the LR, so a
                                                               remote SC can fail without a conflicting store
Store, AMO or successful SC on a reserved line                 Clears every reservation of that line
Remote store and FENCE                                         FENCE waits for every acknowledgment or timeout
``cbo.clean`` or ``cbo.flush`` and FENCE                       The acknowledgment follows the bank's acknowledgment of the write-back
Store and ``FLUSH`` of its slice                               Covered if the store was acknowledged before the ``FLUSH`` write was
                                                               accepted, order free otherwise
Two ``PARTITION`` or ``FLUSH`` writes, one slice               Performed one at a time in acceptance order, which is free
Scratchpad access and a ``PARTITION`` write of its slice       The access is checked against the k in force when the slice performs
                                                               it, which is free while the write is open
Thread access and memory window, one line                      Order free. The window bypasses the slices
Block engine or line write and a thread, one line              Order free. Both bypass the slices, so a slice can keep, return or
                                                               later write back an older copy of the line
Window, block engine or line write and instruction fetch       The I-cache of a quad pair keeps old code until a thread of the pair
                                                               executes FENCE.I or the cluster resets. A start (``RUN_START``) does
                                                               not invalidate it
Slices, I-caches, block engine and window, one bank row        Performed one at a time in the order of the bank's round robin, which
                                                               is free. A write is acknowledged after the bank has performed it
Two window accesses, one word                                  Performed one at a time in the order the window takes them,
                                                               alternating between read and write when both wait
Window write and another write, one 32-byte row                Both are performed, one after the other in either order, which is
                                                               free. No other write reaches the row between the window's read and
                                                               its write, so the window never writes back an older copy of the
                                                               other words
Thread, AXI4-Lite write and read, one register                 One access a cycle in round-robin order, which is free. A read sees
                                                               every write granted before it
Block commands from the host and a thread                      Only one master at a time may write block commands. Otherwise a
                                                               command can combine ``BLK_CMD_LO`` of one master with ``BLK_CMD_HI``
                                                               of the other
Defect-map write and a read of ``MEM_SIZE`` or ``SLICE_SUBST`` A read granted in the cycle after the write may return the old value
``RUN_START`` and ``RUN_STOP`` for one thread                  Performed in grant order. A start of a thread that is not stopped and
                                                               a stop of a stopped thread are ignored
``BAR_PRESET`` and ``RUN_START`` for one thread                Performed in grant order. The preset reaches only threads that are
                                                               stopped when it is granted
``MSIP_SET`` and ``MSIP_CLEAR``, one bit                       Performed in grant order, the later one wins
Counter event and a write to that counter                      The event is counted after the clear
``IRQ_STATUS`` event and a write of 1 to that bit              The bit stays set
``mbar`` writes of several threads                             Combined by the OR, order free
============================================================== ======================================================================
