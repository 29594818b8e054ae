Mesh interface
==============

``alp_mesh_if`` sits between the router's local port, the two mesh ports of the cache switch
and the block engine. It turns the threads' requests to other clusters and the block engine's
line writes into packets, injects them into the router, and checks every packet that the
router ejects to it. At the target cluster it passes good requests to their home slice and
sends each slice answer back as a response packet. Packet formats, VC assignment and the
outcome of each faulty packet are given in the interface specification (section Mesh links).

The interface, the router and the run register form the mesh fabric, which a reset of both
cluster ports resets. A cluster reset alone leaves the fabric running: the interface answers
what the cluster can no longer answer, and the run register counts the answers the cluster is
still owed, so that a run is used again only once none of its answers can arrive.

=========================== ======================================================================
Module                      Contents
=========================== ======================================================================
``alp_mesh_if``             Ejection buffers and credit return, egress request queues, slice
                            response queue, drop pulse, error tail of a cut line write, line
                            writes refused without a run
``alp_mesh_if_inject``      Injection credits, round robin over the packet sources, output register
``alp_mesh_if_rx_req``      Checks of the request network, answers given without an access
``alp_mesh_if_table``       Remote request table, slice queues, the port to the cache switch,
                            error answers of the entries a cluster reset leaves open
``alp_mesh_if_line``        Two buffers of incoming line writes, handover to the block engine,
                            line write acknowledgments
``alp_mesh_if_rx_rsp``      Checks of the response network, delivery to the threads and the block
                            engine, answer counting, error answers without a run
``alp_mesh_run``            Run register of the cluster and the count of answers owed per run,
                            outside the interface (section Run)
=========================== ======================================================================

Ports
-----

====================== ===== ===== ===============================================================
Port                   Dir   Width Description
====================== ===== ===== ===============================================================
``i_clk``              in    1     Clock
``i_rst_n``            in    1     Mesh fabric reset, synchronous, active low
``i_cluster_rst_n``    in    1     The cluster is in reset, from the interface's leaf of the
                                   cluster reset pipeline, active low
``i_mem_size``         in    22    ``MEM_SIZE`` of the control block, bound of a remote offset
``i_slice_subst``      in    8 × 3 ``SLICE_SUBST`` of the control block
``i_run_valid``        in    1     The cluster has a run (section Run)
``i_run``              in    2     Run of the cluster
``i_run_idle[r]``      in    4     Run ``r`` owes no answer
``o_sent_valid``       out   1     The head of a request or line write enters the router
``o_sent_run``         out   2     Its run
``o_answered_valid``   out   1     An answer to this cluster has been taken on the response network
``o_answered_run``     out   2     Its run
``o_inj_valid``        out   1     Flit valid toward the router's local port
``o_inj_flit``         out   134   ``flit_t`` toward the router
``i_inj_credit[v]``    in    4     Credit return for VC ``v`` from the router
``i_ej_valid``         in    1     Flit valid from the router's local port
``i_ej_flit``          in    134   ``flit_t`` from the router
``o_ej_credit[v]``     out   4     Credit return for VC ``v`` toward the router
``i_meg_req_valid``    in    1     Request of a thread of this cluster to another cluster
``i_meg_req``          in    126   The request (``creq_t``)
``o_meg_req_ready``    out   1     The egress queue of the request's VC has room
``o_meg_rsp_valid``    out   1     Response to a thread of this cluster
``o_meg_rsp``          out   84    The response (``crsp_t``)
``i_meg_rsp_ready``    in    1     The cache switch takes the response
``o_min_req_valid``    out   1     Request of another cluster to a home slice of this one
``o_min_req``          out   126   The request (``creq_t``)
``o_min_req_tgt``      out   4     Home slice of the request after substitution (``tgt_t``)
``i_min_req_ready``    in    1     The cache switch takes the request
``i_min_rsp_valid``    in    1     A slice's answer to a request from the mesh
``i_min_rsp``          in    84    The answer (``crsp_t``)
``o_min_rsp_ready``    out   1     The response queue takes the answer
``i_be_tx_valid``      in    1     Flit of a line write of the block engine to another cluster
``i_be_tx_flit``       in    134   The flit (``flit_t``)
``o_be_tx_ready``      out   1     The flit is injected
``o_be_ack_valid``     out   1     A line write acknowledgment has arrived, always accepted
``o_be_ack_id``        out   5     Line slot of the acknowledged line write
``o_be_ack_gen``       out   2     Generation of that line slot
``o_be_ack_err``       out   1     The line write failed at its destination
``o_be_rx_valid``      out   1     Flit of a line write from another cluster
``o_be_rx_flit``       out   134   The flit (``flit_t``)
``i_be_rx_ready``      in    1     The block engine takes the flit
``i_be_rx_done_valid`` in    1     The block engine has written the oldest line write handed to it
``i_be_rx_done_err``   in    1     That line write failed
``o_err_drop``         out   1     One pulse per dropped packet, counted in ``ERR_MESH``
====================== ===== ===== ===============================================================

``alp_cluster`` connects ``i_rst_n`` to the mesh fabric's own reset pipeline and
``i_cluster_rst_n`` to the interface's leaf of the cluster pipeline. Both have a latency of
two cycles (interface specification, section Reset).

The parameters are ``MESH_X`` and ``MESH_Y``, the position of the cluster, ``TABLE_ENTRIES``
(8), the entries of the remote request table, and ``SLICE_CAP`` (4), the entries that one home
slice may hold. The cluster uses the defaults, and only the formal proof sets the last two
smaller.

Sending
-------

A request from the egress port of the cache switch becomes one request flit. It enters the
two-entry queue of its VC, and ``o_meg_req_ready`` is high while the queue of the offered
request's VC has room, so the ready depends on ``i_meg_req.src.id[0]``. The space field of
the request is always ``SPACE_REMOTE`` and is not sent.

============================= =====================================================================
Packet field                  Source
============================= =====================================================================
``dst``                       Address bits 29:26, the cluster field
``src``                       Own cluster id, ``MESH_Y * 4 + MESH_X``
``id``, ``slot``, ``gen``,    ``src.id``, ``slot``, ``gen`` and ``epoch`` of the request
``epoch``
``run``                       ``i_run``
``op``, ``amo``, ``size``,    Copied, with address bits 25:0 (tag and offset)
``wpoison``, ``wdata``
``hdr_par``, ``ret_par``      Computed, even parity
VC                            ``id[0]``
============================= =====================================================================

The block engine builds its line write head with ``dst``, ``id`` (its line slot) and the line
number. The interface fills ``src``, ``run`` and both parities, clears ``undeliv`` and sets VC 0 on
every flit of the packet. ``o_be_tx_ready`` is the injection grant and is raised in the same
cycle as ``i_be_tx_valid``. While a line write is open on VC 0, no request from the VC 0
egress queue is injected, so the flits of two packets never interleave on one VC.

While ``i_run_valid`` is low the interface sends nothing of its own cluster. A request from
the switch is taken when the response register toward the switch is empty and is answered
there in the next cycle with an error response (``err`` set, ``ack`` for a store or cbo and
``poison`` otherwise, ``slot``, ``gen`` and ``epoch`` copied). The engine's line writes are
taken one flit a cycle, and the tail is answered two cycles later with an error
acknowledgment that carries the head's ``id`` and ``gen``. A line write taken this way is
finished this way even if a run comes back before its tail. Neither answer passes the router,
changes a count or is counted in ``ERR_MESH``.

Seven sources share the injection port:

===================== ===================================================
Source                VC
===================== ===================================================
VC 0 egress requests  0
VC 1 egress requests  1
Line writes           0
Slice responses       ``2 + id[0]``
Answers               ``2 + id[0]``, or 2 for a line write acknowledgment
Line acknowledgments  2
Owed error answers    ``2 + id[0]``
===================== ===================================================

A source may send when the interface holds a credit for its VC. A round robin over those
sources grants one flit a cycle, which leaves on ``o_inj_flit`` one cycle later. The interface
starts from ``MESH_VC_DEPTH`` credits per VC after reset, spends one per flit and regains one
per ``i_inj_credit`` pulse. A thread's requests all use one VC and each VC queue is first
in, first out, so every thread's requests leave in order. A request that waits for a credit
holds back only the requests of its own VC inside the interface.

Receiving
---------

Each VC has an ejection buffer of ``MESH_VC_DEPTH`` flits. One cycle after a flit leaves buffer
``v``, ``o_ej_credit[v]`` returns its credit. The network of a packet is the one of its VC. Each
network has its own checker, which takes one flit a cycle from its two VCs in turn. A packet is
judged at its tail, and a head is good when both parities hold, ``dst`` is the own id,
``undeliv`` is clear and the kind belongs to the network.

Request network (VCs 0 and 1):

================================================================ =====================================================
Packet                                                           Outcome
================================================================ =====================================================
Request with a good head, one flit                               Enters the remote request table and goes to its
                                                                 home slice
Good request with the private or a reserved tag, an offset at    Answered with an error response, not counted
or above ``i_mem_size``, or an operation other than load, store,
LR, SC or AMO (a cbo, an undefined code, an AMO code above
``AMO_MAXU``)
Line write on VC 0 with a good head and four data flits          Buffered whole, handed to the block engine,
                                                                 acknowledged after its done
Bad ``hdr_par``, wrong ``dst``, ``undeliv`` set, another kind,   Dropped and counted, answered with an error response
a line write on VC 1, a wrong length, or an error tail           when ``ret_par`` is good
Bad ``ret_par``                                                  Dropped and counted, not answered
Flits without a head outside a packet                            Dropped up to their tail and counted once
================================================================ =====================================================

Response network (VCs 2 and 3):

================================================================ =====================================================
Packet                                                           Outcome
================================================================ =====================================================
Response with a good head, one flit                              Delivered on ``o_meg_rsp``
Line write acknowledgment with a good head, one flit             Delivered on ``o_be_ack_*``
Bad parity, wrong ``dst``, ``undeliv`` set, another kind, a      Dropped and counted
``run`` other than ``i_run`` or no run, a ``run`` that owes no
answer with ``src`` the own id, or more than one flit
================================================================ =====================================================

A request with bad return parity is dropped, because an answer could reach the wrong thread.
Its requester's timeout covers it.

An error answer is a single flit built from the head of the packet it answers:

===================================== =========================================================
Field                                 Value
===================================== =========================================================
``kind``                              ``PKT_LINE_ACK`` for a line write, ``PKT_RSP`` otherwise
``dst``, ``src``                      ``src`` of the packet
``id``, ``slot``, ``gen``,            Copied
``epoch``, ``run``
``ack``                               1 for a store, a cbo and a line write
``poison``                            1 when ``ack`` is 0
``err``                               1
``data``, ``missed``                  0
===================================== =========================================================

A packet of an unknown kind is answered like a request that is not a store.

A cbo to a remote address is completed by the thread itself as a no-op, so no cbo reaches
the mesh. A request packet that carries one is answered with an error acknowledgment, like
any operation that a remote address does not allow.

Remote request table
--------------------

A good request takes one of eight table entries when it leaves its ejection buffer. The entry
holds the request until the cache switch takes it, and the requester's ``slot``, ``gen`` and
``run`` until its answer is injected, when the entry is freed. The home slice of a
request is looked up through ``i_slice_subst`` as the flit enters its ejection buffer.

An entry is marked answered when its slice answer enters the response queue. In every cycle
of a cluster reset, each entry in use that is not marked answered is marked owed, the slice
queues are emptied and nothing is shown to the switch. The slices are reset with the cluster,
so no slice answers an owed entry later. The lowest owed entry is loaded into a register, from
which its error answer is injected like the answers in the table of section Receiving, with
``ack`` for a store and ``poison`` otherwise. The entry is freed when that answer is injected.
A slice answer taken in the last cycle before a reset is therefore sent as it is, an entry
whose answer the slice offers in the first cycle of the reset gets the error answer, and no
entry is answered twice. Owed entries keep their room until they are freed, so new requests
after the reset wait for it as for any busy entry.

One slice may hold at most four entries (``SLICE_CAP``). A request finds no room when its
slice holds four entries or all eight are in use. It then stays at the head of its ejection
buffer and its credit is not returned, so it waits in the router. The other request VC keeps
moving.

Each slice has a queue of the entries that wait for the switch, in arrival order. The
queues that hold an entry take turns at the port, one queue a cycle, and ``o_min_req_valid``
shows the oldest entry of the queue whose turn it is. The switch's mesh ingress is ready per
target, and a request that is not taken gives the port to the next queue in the following
cycle. ``o_min_req_valid`` can therefore fall, and ``o_min_req`` change, without a handshake.
The switch allows this because its mesh ingress registers keep no state for a request they
have not taken. Requests of one remote thread to one address have one home slice, so they
reach it in the order they arrived.

The ingress request carries the entry number in its ``slot`` and ``gen`` fields
(``{slot, gen}``, zero-extended), which the slice returns unchanged in its answer. Open
entries have distinct numbers, so the open requests of one requester at a slice keep distinct
slot and generation values, as a thread's own requests do. The interface puts the requester's
values back from the entry as the answer enters the response queue. The ingress request is
formed as follows:

========================== ====================================================================
Field                      Value
========================== ====================================================================
``op``, ``amo``, ``size``,  Copied from the packet
``wdata``, ``wpoison``
``space``                  ``SPACE_MEM``
``addr``                   ``0x8000_0000`` plus tag and offset, the local form
``src``                    ``mesh`` 1, ``cluster`` the requester's cluster, ``id`` its thread
``slot``, ``gen``           Entry number
``epoch``                  Copied
``o_min_req_tgt``          ``i_slice_subst`` of ``home_slice()``
========================== ====================================================================

An SC from the mesh therefore uses the slice's mesh reservation entries, keyed on the
requester's cluster and thread. Slice answers enter an eight-entry queue, which the table
bounds, so ``o_min_rsp_ready`` is high whenever the cluster is out of reset. The response packet
takes ``dst``, ``src`` and ``id`` from the answer's ``dst`` and ``slot``, ``gen`` and ``run`` from
the table entry, copies ``epoch``, ``ack``, ``poison``, ``err``, ``data`` and ``missed``, and leaves
on VC ``2 + id[0]``. The slice's ``missed`` bit is bit 33 of the packet, which ``hdr_par`` covers
(interface chapter, section Packets).

Line writes
-----------

An incoming line write is held in one of two five-flit buffers until its tail has been
checked, so the block engine never sees a packet that ends in an error tail. The buffer then
hands the head and the four data flits over in order while the other buffer takes the next
line write, so line writes arrive back to back at one flit a cycle. With the head, the return
fields enter a four-entry ring, and the head is held back while the ring is full. Each
``i_be_rx_done_valid`` pairs with the oldest entry that waits for the engine and gives it
``i_be_rx_done_err``. The oldest entry is acknowledged with one ``PKT_LINE_ACK`` once it has
its result.

A cluster reset fails every line write that the interface still holds for the engine. In
every cycle of the reset, each ring entry that waits for the engine gets an error result, and
each full buffer is marked failed. A failed buffer is dropped whole in one cycle when it
reaches the read side, in or after the reset. If its head had not been handed over, its return
fields enter the ring with an error result, which needs room in the ring. If the engine had
its head already, the ring entry that the reset failed answers it, and the rest of its flits
are dropped, so the engine never sees data flits without their head. A line write still
arriving when the reset begins is ended at once, and is answered with an error acknowledgment
when its tail arrives. None of these is counted in ``ERR_MESH``.

A line write whose head has been taken stays open until its tail arrives, and the interface sets
no time limit on it. A sender finishes every packet it has started for as long as its link stays
up, and a router that sees a neighbor's link-up fall ends every packet open on that link with an
error tail (interface specification, section Mesh links). A line write cut by a reset or a link
going down on its path therefore always ends in an error tail, and is dropped and answered as in
the table of section Receiving. While the line is open, only VC 0 waits. VC 1 and the response
network keep moving, and the other buffer still hands its line to the block engine. A neighbor
that stopped sending in the middle of a packet with its link-up still high would hold VC 0 of
the router's local port as well, which no limit in the interface could release, and the link
rules exclude it.

Head-of-line bounds
-------------------

Inside the interface, a request that waits for a credit holds back only requests of its own
VC, and a request for a busy slice holds back requests for other slices only as stated below.
Three shared paths remain, and each has a bound:

* The switch path from a quad to the mesh port is shared by both VCs. A VC can hold back the
  other VC there only once its own egress queue is full, that is, with two of its requests
  waiting for a credit inside the interface. The next request for that VC then finds
  ``o_meg_req_ready`` low, the switch holds its grant at the mesh target, and every request
  behind it in the switch waits until a credit of the stalled VC returns. By the switch's
  fairness bound a request waits behind fewer than 54 grants at the mesh target, so it waits
  for at most that many such credits.
* The ejection buffer of a VC is shared by all slices. A request whose slice holds its four
  entries, or that finds all eight entries in use, waits at the head of its VC, and the
  requests behind it on that VC wait with it. The other VC keeps moving. A busy slice
  therefore holds back requests for other slices on a VC only after four of its own requests
  have entered the table.
* The port to the switch is shared by the slice queues. A request at the head of its slice
  queue is shown at most ``NUM_SLICES - 1`` cycles (7 in the full build, 1 in the reduced)
  later than with the other slices idle, whatever they do, and is taken when shown if its
  slice is free.

The table is shared by all slices. One busy slice holds at most four of its eight entries, so
at least four remain for the other slices. Two busy slices can hold all eight.

Responses at the requester
--------------------------

A good ``PKT_RSP`` becomes a ``crsp_t`` on ``o_meg_rsp`` with ``dst`` set to ``mesh`` 0, ``cluster``
0 and the packet's ``id``, and ``ack``, ``slot``, ``gen``, ``epoch``, ``data``, ``poison``, ``err`` and
``missed`` copied. The thread drops and counts a load answer whose slot or generation no longer
matches, and an acknowledgment of a remote store whose epoch is not its current one. A good
``PKT_LINE_ACK`` raises ``o_be_ack_valid`` for one cycle with its ``id``, ``gen`` and ``err``. The
response checker waits only for ``i_meg_rsp_ready``, never for the request network.

Run
---

``alp_mesh_run`` holds the run of the cluster (``RUN_W``, two bits), a valid bit, and for each
of the four runs a count of the answers the cluster is owed. It sits on its own leaf of the
mesh fabric's reset pipeline and sees the cluster reset on the mesh interface's leaf. The
interface writes the run into every request and line write it sends, and the target echoes
it in the answer.

================= ===== ===========================================================================
Register          Width Meaning
================= ===== ===========================================================================
``run_r``         2     Current run, or the run last used while there is none
``valid_r``       1     The cluster has a run
``count_r[r]``    16    Requests and line writes sent with run ``r`` whose answers have not arrived
``zero_r[r]``     1     ``count_r[r]`` is zero
``one_r[r]``      1     ``count_r[r]`` is one
``in_reset_r``    1     The cluster was in reset in the last cycle
================= ===== ===========================================================================

A count rises by one when the head of a request or line write leaves the interface's output
register for the router (``o_sent_valid``), and falls by one when the response checker takes a
head flit on VC 2 or 3 with a good ``ret_par`` and ``src`` equal to the own id
(``o_answered_valid``), whatever else the answer carries. An answer that finds its count at zero
leaves it at zero, and the checker drops it and counts it in ``ERR_MESH``. The counts have 16
bits, which holds the 32,400 answers that 32 threads (four load slots and 16 store epochs of
63 remote stores each) and the block engine's 16 line slots can owe at most.

In the first cycle of a cluster reset, and in every cycle while there is no run, the register
searches the runs from ``run_r`` upward, wrapping, for one whose count is zero after the
answers and requests of that cycle, and makes it current. ``run_r`` itself comes first, so a
run that owes nothing is kept. If no run is free, ``valid_r`` falls and stays low until a count
reaches zero. The search reads the zero flags and the cycle's two events rather than the
counts, which keeps the adders off the choice. A head that leaves for the router in the first
cycle of the reset was granted before it, and the choice sees it. A reset of both clears the
counts and makes run 0 current.

The response checker drops an answer whose ``run`` differs from ``i_run``, every answer while
``i_run_valid`` is low, and an answer of this cluster whose run owes nothing. The run changes
in the first cycle of a cluster reset, when every answer is dropped anyway, or when a run with
a count of zero becomes current, whose answers the zero-count rule drops. An answer at the head
of the response buffer is therefore never judged against a run it was not sent with, and the
compare is a two-bit comparison and a 4:1 select of the zero flags, with no register added to
the path.

Drop pulse
----------

``o_err_drop`` is high for one cycle for each dropped packet, one cycle after the drop. When
both checkers drop in the same cycle, one pulse is held for the next cycle, and the request
checker drops nothing while a pulse is held. Requests answered with an error response without
a fault in the packet are not counted, and neither is any packet dropped while the cluster is
in reset. The pulse of a drop just before a cluster reset can still appear in the first two
cycles of the reset.

Reset
-----

The interface has two resets. ``i_rst_n`` is the mesh fabric's reset, which only a reset of both
cluster ports asserts. While it is low the ready outputs are low, and from its second cycle
every valid output, ``o_ej_credit`` and ``o_err_drop`` are low and every buffer, queue and the
table are empty. After it the interface holds ``MESH_VC_DEPTH`` injection credits per VC. Only
a reset of the whole mesh asserts it, so no packet is lost by it.

``i_cluster_rst_n`` is low while the cluster is in reset. The router port keeps running, and
the interface keeps taking flits, returning credits and injecting answers. Toward the cache
switch and the block engine every ready and valid output is low from the first cycle of the
reset, and no input of theirs is taken, so a unit in reset never sees a handshake.

============================================ ========================================================
State when the cluster reset begins          Outcome
============================================ ========================================================
Request taken from the mesh during the reset Error answer when ``ret_par`` is good, none otherwise
Line write taken from the mesh during the    Error acknowledgment at its tail when ``ret_par`` is
reset, or still arriving                     good
Table entry without a slice answer           Error answer (section Remote request table)
Table entry whose slice answer is queued     The slice answer, as it is
Line write buffered, handed to the engine in Error acknowledgment (section Line writes)
whole or in part, and not done
Response or acknowledgment taken             Taken off its run's count, dropped
Answer held for the switch or the engine     Dropped
Request in an egress queue                   Discarded, not counted in any run
Line write of the engine being injected      Ended with an error tail, then the engine may send again
============================================ ========================================================

No packet dropped during the reset is counted in ``ERR_MESH``. From the first cycle after the
reset, requests go to their home slices and line writes to the engine again. A reset of one
cycle takes every step above in that cycle, and the error answers and the error tail are sent
afterwards.

Latency
-------

Measured by ``make test-meshif`` with idle, always-ready ports, from the cycle in which the
input is taken to the cycle in which the output is valid:

============================================= ======
Path                                          Cycles
============================================= ======
``i_meg_req`` to ``o_inj_flit``               2
``i_ej_flit`` (request) to ``o_min_req``      2
``i_ej_flit`` (response) to ``o_meg_rsp``     2
``i_min_rsp`` to ``o_inj_flit``               2
============================================= ======

Synthesis
---------

``make synth-unit UNIT=alp_mesh_if`` synthesizes the interface on its own with the full
configuration and meets the 2.5 ns clock. The figures below were recorded with commit 57bb6b1,
which holds the reset handling and the run accounting. The latest path is still the one from
the head of a request ejection buffer through the checks to the table's choice of the next
shown entry (``u_table.entry_sel_r``). The owed answers leave the table from a register, so
the reset handling adds no logic to that path.

==================================== ==========
Result                               Value
==================================== ==========
Cells                                24,806
Registers                            6,390
Area                                 3,599.6 um²
Worst slack                          53 ps
Spare time by the layout estimate    51 ps
==================================== ==========

The run register was not synthesized on its own. Its latest path runs from the head of a
response ejection buffer through the return parity, the source compare and the checker's
grant to the choice of the next run, and crosses the interface's ports inside the cluster.

The copy of ``i_mem_size`` is registered inside the interface to keep the offset check off the
port's input budget. It follows a change one cycle late, which is harmless because
``MEM_SIZE`` changes only with a defect map, and a new map moves every offset anyway.

Assertions
----------

Concurrent assertions check that the router never overruns an ejection buffer, that no flit
is injected without a credit and no credit exceeds ``MESH_VC_DEPTH``, that only the line write
source sends on VC 0 while its packet is open, that a request enters the table only with room
for its slice, that no slice holds more than ``SLICE_CAP`` entries, that the request shown to
the switch is the head of its slice queue, that no entry is freed or shown unless it is in
use, that every slice answer out of reset finds room, that held outputs stay stable, and that
the block engine never reports more dones than heads it was given.

For the resets and the run they check that a slice answers only an entry in use that is
neither answered nor owed, that an entry is freed once, either by its slice answer or by its
error answer, that an owed entry has no queued answer, that the acknowledgment ring keeps its
pointers in order and takes a failed line only when nothing waits for the engine, that nothing
is committed, pushed to the table or counted as a drop during a cluster reset, that no port
toward the cache switch or the block engine is active then, that no request leaves and a line
write leaves only its error tail during it, and that every head counted as sent carries the
current, valid run. ``alp_mesh_run`` checks its zero and one flags against the counts, that no
count exceeds the most answers that can be owed, that a run it chooses owes nothing, and that
the run changes only when it chooses. Each checker has a cover point for every drop reason, for
refused requests, for a full table and for a slice at its cap.

Verification
------------

``make test-meshif`` runs ``dv/units/mesh_if/alp_mesh_if_tb.sv`` on the full and the reduced
build with seeds 3 and 11. The testbench models the router's local port (its injection
buffers drain at random and return a credit per flit, and it ejects only on credits), the
cache switch ports with random ready, a home slice that answers in random order after 1 to
30 cycles, and the block engine with random ready and done delays. Expected packets are built
from the bit positions of the packet format, not from the RTL's structs, and the expected home
slice from the placement table. Slice answers and incoming responses carry a random ``missed``
bit, and each value must be seen in both directions. Drops are compared with the count of ``o_err_drop`` pulses at
the end of every phase.

The testbench builds the run register with the interface and models the run rule of the
interface specification. The outcome of every ejected packet is fixed when the interface takes
it, which the model learns from the credit returned in the next cycle: it then knows whether
the cluster was in reset, which run was current and which counts were zero. It steps its own
counts one cycle late from the heads it sees enter the router and the answers taken, and
compares its run and valid bit with the run register's in every cycle. Requests from the
switch and flits from the engine are expected, with the run or as refusals, when they are
taken. At a cluster reset the models of the switch, the slices and the engine drop what they
hold and turn every request the interface had passed on and not had answered into an expected
error answer.

=================== =========================================================================
Phase               Checks
=================== =========================================================================
Latency             One item at a time on each path
Full credits        With no credit returned, exactly ``MESH_VC_DEPTH`` flits leave on VC 0
                    and on VC 1
Random              600 mixed packets in both directions, every case of the tables above
Each fault          Every fault on both networks, flits without a head, wrong lengths,
                    responses and acknowledgments of another run, and every refused request
Full table          Slices hold their answers: exactly eight requests reach them, and
                    responses and acknowledgments are still delivered
VC pass             No VC 0 credit returns: four VC 0 requests leave, two wait, a VC 1
                    request still leaves, and a third waiting VC 0 request holds the port
Slice pass          A request for a busy slice (ready low for its target) is followed on
                    the same VC by one for a free slice, which reaches its slice first,
                    with the busy slice below and above the free one
Busy slice          Slice 0 takes requests but holds its answers: it gets exactly four,
                    and 32 requests for the other slices are performed meanwhile
Line rate           12 line writes ejected back to back into an always-ready engine that
                    reports each line 8 cycles after its head
Open line           A line write stops after its head and two data flits. Meanwhile 16 VC 1
                    requests, four responses and two acknowledgments are delivered. An error
                    tail then drops the line, and the next line write is delivered
Runs                Cluster resets, one of them of one cycle: the run is kept with
                    nothing owed and skipped while owed. With every run owed a reset leaves
                    no run: requests are refused on the response port, line writes with an
                    error acknowledgment, nothing is injected, and answers are dropped and
                    counted. An answer that drains a run makes it current, and the next
                    request carries it
Traffic in reset    Every run owed when the reset begins, so it leaves no run. During the
                    reset an answer frees a run without reaching a thread, and requests,
                    a refused and a faulty request and a line write get error answers
                    without a drop being counted
Table reset         A one-cycle reset with table entries at busy and free slices: a slice
                    answer in the last cycle before it is sent as it is, and, in a second
                    run, one offered in the reset's only cycle is replaced by an error
                    answer. Every other entry gets one error answer
Line resets         A line write cut after its head and two data flits by a reset, whose
                    rest arrives after it, gets one error acknowledgment and never reaches
                    the engine. A one-cycle reset fails one line in the engine and two
                    held for it. An outgoing line write stopped after two data flits ends
                    in an error tail, and the next one leaves whole
Discard             Two requests wait in the egress queue when the cluster resets: they
                    never leave, and once the four that left are answered, the first run is
                    free again three resets later. A reset of both clears the counts
Backpressure        Slow ready on every port and slow credit return
Whole-mesh reset    Three resets of both in the middle of random traffic, with the router,
                    switch, slice and engine models reset along, the reset outputs, then
                    full credits again
Old run             After a cluster reset with an answer owed, responses and
                    acknowledgments of the run before it arrive among those of the new run:
                    only the new ones are delivered, and every old one is dropped and counted
Cluster resets in   Ten cluster resets of 1 to 8 cycles in random traffic, four of them with
traffic             slow ports. Every packet that the interface takes gets the outcome
                    the model gives it, including runs lost and regained
=================== =========================================================================

The directed phases run with every slice serving itself, so that tags 8 to 15 name the home
slice. Each checks its outcome, and planting the old single-queue behavior in a copy (one
egress queue, one ingress queue, no cap, one line buffer, no turns at the port) fails it.

Measured by ``make test-meshif`` on the full build, seed 3:

======================================= ============================================
Case                                    Result
======================================= ============================================
VC 1 request with two VC 0 requests     Injected 4 cycles after the model offered
waiting for a credit                    it, the idle path plus the model's register
Request for a free slice behind one     Taken by its slice 6 and 7 cycles after both
for a busy slice                        were ejected (busy slice 0, then 7), at the
                                        model's ejection rate
Requests for other slices while slice   32 performed in 260 cycles, with slice 0
0 holds its answers                     holding four entries
Back-to-back line writes                12 in 66 cycles (60 flits), 5.5 cycles a line
======================================= ============================================

The testbench counts every case itself and fails unless each one was reached. Its four runs
are also part of ``make coverage``, which has not been repeated with these phases.

Known limitations
-----------------

- One VC can still hold back the other in the switch path to the mesh port, and a busy slice
  can still hold back one request VC, within the bounds of the section Head-of-line bounds.
- The table entry number replaces the requester's ``slot`` and ``gen`` on the way to the
  slice, so a probe at the switch port sees entry numbers in those fields.
- An answer lost for good, to a bad ``ret_par`` on the way, keeps its run's count above zero
  until a reset of both. Four such losses in four runs leave the cluster without a run.
- The random phases with cluster resets send no faulty packet longer than one flit, because
  whether such a packet's drop is counted depends on where the reset falls inside it, which the
  specification leaves open. The interface counts it when its tail arrives outside a reset,
  unless its head arrived in one or a reset cut it as a line write.

Protocol model
--------------

The Murphi model ``dv/murphi/alp_mesh_run.m`` checks the run rule of the interface
specification (section Mesh interface) across cluster resets. It holds one requester cluster
with its run register and run counts, one thread with one load slot, and a target that answers
every request exactly once. Requests and answers in the mesh form an unordered multiset and may
stay there for any number of steps. A cluster reset can begin and end between any two steps. It
frees the load slot, restarts its generation and discards a request that has not been injected,
and it leaves the run and its counts. An answer that arrives during a reset is taken off its
run's count and dropped. A request injected while the cluster has no run is answered at once
with an error and is neither sent nor counted.

``make model`` runs the model with two runs (``RUNS``) and two generations (``GENS``), and again
with the design's four runs. Each run completes in under a second.

============================================ ====================================================
Check                                        Message on failure
============================================ ====================================================
The slot takes only the answer to the        ``answer completes another request``
request it waits for
Every answer of the current run finds its    ``answer the thread does not wait for``
slot waiting with the same generation
A waiting request has exactly one answer in  ``waiting request without exactly one answer due``
flight, with the current run and the slot's
generation
No count goes below zero                     ``run count below zero``
At most ``RUNS`` answers are owed            ``more answers owed than runs``
Without a run, every run owes an answer      ``no run while every run could drain``
Without a run, an answer is in flight        ``no run with nothing in flight``
From every state the cluster can get a run   Liveness ``the cluster gets a run again``
again
============================================ ====================================================

Cover points make sure that the model reaches a cluster without a run, a request answered
without a run, a drained run becoming current, an answer dropped in reset, an answer of an old
run dropped after the reset, a slot taking its answer, and an answer of every run in flight at
once. A cover point that is not reached fails the run.

================================ ==============================================================
Decision                         Counterexample when it is turned off
================================ ==============================================================
A run is used again only at a    The run advances at every reset and wraps. A load sent before
count of zero (``WAIT_DRAIN``)   a reset and answered after ``RUNS`` more resets completes the
                                 first load after them, which carries the same slot and
                                 generation
Answers dropped in reset are     Each reset that an answer outlasts leaves its run with a count
counted                          that never drains. Once every run is stuck, the cluster has no
(``COUNT_ANSWERS_IN_RESET``)     run with an empty mesh, and every remote load fails until a
                                 reset of both
================================ ==============================================================

=================================== =========================================================
Run                                 Result
=================================== =========================================================
Two runs                            Passes, 170 states
Four runs                           Passes, 5,780 states
``WAIT_DRAIN`` off, two runs        Stale completion after 9 steps with 2 resets
``WAIT_DRAIN`` off, four runs       Stale completion after 13 steps with 4 resets
``COUNT_ANSWERS_IN_RESET`` off,     No run with nothing in flight after 11 steps with 2 resets
two runs
``COUNT_ANSWERS_IN_RESET`` off,     No run with nothing in flight after 27 steps with 4 resets
four runs
=================================== =========================================================

The thread's generation check drops a non-matching answer in the design. The model treats such
an answer as an error instead, and passes, so the run rule alone keeps every answer from before
a reset away from the thread. The run with ``WAIT_DRAIN`` turned off lets the thread drop such
answers as the design does, which does not prevent the stale completion, because the generation
restarts at the reset.

The model injects a request and counts it in one step. The design counts a request when its
head flit enters the router, and the run is chosen in the first cycle of the reset, so a head
that enters the router in that cycle must be seen by the choice. Otherwise the run is kept while
it owes an answer. A cluster reset while the cluster has no run leaves it without one, because
every count is then above zero. An answer is the only event that drains a count, and a run that
drains becomes current at once, in reset or not. A request answered locally carries no run and
is not compared with one.

The model leaves out line writes and the block engine, more than one thread or load slot,
timeouts and quarantined slots (a slot always waits for its answer), answers lost for good, the
reset of both, and the cycle timing of the reset pipeline.
