Cache switch and instruction cache
==================================

Cache switch
------------

``alp_cache_switch`` connects the 32 threads and the mesh ingress to ten targets: the
slices (0 to ``NUM_SLICES - 1``), the control block (``TGT_CTRL``) and the mesh egress
(``TGT_MESH``). Requester port t is thread t, in quad ``t / 4``. The switch expects one slice
per quad, and slice q is the own slice of quad q. Each request carries its target, already
resolved by the requester through the slice substitution table. The mesh ingress never
addresses the mesh egress.

Request path
~~~~~~~~~~~~

A request to the own slice takes the direct path. The quad's four threads meet in a direct
concentrator, a round robin that grants in the same cycle as the thread's MEM stage, and
the winner enters the slice's entry arbiter in that cycle. ``o_req_ready`` is returned
combinationally, so the request is in the slice's S1 stage one cycle after MEM.

Every other request takes the switched path. For each quad and target there is a
concentrator, a round robin over the quad's threads that loads one register. The register
sends to a one-entry buffer at the target when it holds a credit. The target returns the
credit, registered, when it takes the request out of the buffer, and the concentrator may
use a returning credit in the cycle it arrives. The mesh ingress has one such register for
each target it can address. ``o_min_req_ready`` depends on ``i_min_req_tgt``, because each of
these registers is ready on its own.

Each target runs one round robin over its ports: one per quad and one for the mesh ingress
(nine in the full build). For a slice, the port of its own quad is the direct path. Every
grant is made on local flops, except on the direct path, so no grant crosses the cluster.
When the target is not ready, the granted port is held until it is taken, so that the
request at the target stays stable.

The path of a request and the cycles it spends on it:

=========================== ===================================== =======================
Path                        Stages                                Cycles to the target
=========================== ===================================== =======================
Own slice                   thread MEM, slice S1                  0 (same cycle as MEM)
Other slice, control, mesh  MEM, concentrator, target buffer      2
=========================== ===================================== =======================

The throughput of one concentrator-to-buffer path is one request every two cycles, because
the credit of the single buffer entry returns one cycle after the buffer empties. A target
still takes one request a cycle when two or more ports are busy.

Kill
~~~~

A thread asserts ``i_req_kill`` in the cycle after a handshake to cancel that request (the
registered PMP fault). On the direct path the request is then in S1, and the switch raises
``o_slice_req_kill`` of the own slice in that cycle. The slice must discard it. On the
switched path the request is then in the concentrator register, which drops it instead of
sending it. A killed request therefore never reaches the control block, the mesh egress or
another slice.

Response path
~~~~~~~~~~~~~

A thread has two response inputs and takes both every cycle. ``o_lrsp`` carries the own
slice's responses combinationally in the slice's S2 cycle, and ``o_slice_rsp_ready`` is 1 for
them. Every other response goes through two return stages on ``o_rsp``:

#. A register at each source (slice, control block, mesh egress). ``o_slice_rsp_ready`` (and
   ``o_ctrl_rsp_ready``, ``o_meg_rsp_ready``) is 1 when this register is empty or sends in the
   same cycle. For a slice it also depends on the destination of the response presented.
#. A one-entry buffer per source at each destination (a quad or the mesh ingress), loaded on
   credits like the request buffers.

At a quad, each thread has its own round robin over the buffers that hold a response for
it, so a thread receives at most one ``o_rsp`` a cycle and the four threads of a quad can
receive in the same cycle. The mesh ingress has one round robin over its buffers behind the
``i_min_rsp_ready`` handshake, with the grant held while it is stalled. A response to the mesh
ingress that is not taken blocks the source register, and with it the source's responses to
threads. The mesh interface must therefore always take its responses eventually.

Latency
~~~~~~~

Load-to-use counts from the EX cycle of a load to the EX cycle of its first consumer, with
a slice that answers a hit in its S2 cycle.

======================= ============================================================ ======
Case                    Cycles                                                       Total
======================= ============================================================ ======
Local hit               EX, MEM and S1, S2 with ``o_lrsp``, consumer EX              4
Remote-slice hit        EX, MEM, concentrator, target buffer and S1, S2, source       8
                        register, destination buffer with ``o_rsp``, consumer EX
======================= ============================================================ ======

Ordering
~~~~~~~~

Every path from a requester to a target is first in, first out: a requester's requests to
one target arrive in the order of their handshakes, less the killed ones. The responses of
one target to one requester arrive in the order in which the target sent them. Nothing is
promised between different targets, or between ``o_lrsp`` and ``o_rsp``.

Fairness
~~~~~~~~

A round robin grants every requester that waits before it grants any other twice. A thread
waits behind the request already held in its concentrator register and the three other
threads of its quad, and each of those turns waits behind at most the nine ports of the
target, so a request reaches a saturated target after at most 5 x 9 grants. The formal
proof of the switch holds this bound (5 x PORTS) and fails with 4 x PORTS. With 31 threads
loading one slice, the 32nd is answered within about 40 cycles of presenting its request
(``make test-switch``).

Reset
~~~~~

The switch has the cluster reset only. During reset every ready output is 0 and no valid
output is asserted. A request presented in the first cycle after reset is accepted.

Rules for verification
~~~~~~~~~~~~~~~~~~~~~~

* Every request that is not killed reaches its target exactly once, and every killed one
  reaches no target other than the own slice (there with ``o_slice_req_kill`` in its S1
  cycle).
* Per requester and target, requests and responses keep their order.
* A response reaches exactly the thread or mesh entry named in its ``dst``, and own-slice
  responses use ``o_lrsp`` and no other.
* Targets: load-to-use of at most 4 cycles for a local hit and 12 for a remote-slice hit,
  and at most 64 cycles for the 32nd thread while 31 saturate one slice.

Instruction cache
-----------------

``alp_icache`` serves the eight threads of a quad pair (``PORTS`` = 8, or 4 where the pair has
one quad). It holds 32 KB in 64 sets of eight ways with 64-byte lines. A fetch address is a
32-byte block of the local-memory offset (``row_t``): bit 0 selects the half line, bits 6:1
the set and bits 15:7 the 9-bit tag.

Each way is one RAM of 128 rows of 256 data bits and eight parity bits, one per
instruction word. Each way's tags are a 64-entry register file of the tag and one parity
bit, which can be written by an allocation while a lookup reads it. Valid bits are in
flops, and the victim is the lowest invalid way, else the way after the last one replaced
in the set, never a way with a fill pending.

Lookup
~~~~~~

One fetch a cycle is granted, round robin over the threads. A thread has at most one fetch
in the cache at a time, so it is not granted while its last fetch is still in the compare
stage, and not while it waits for a miss.

======= ===============================================================================
Stage   Work
======= ===============================================================================
F0      Grant, read the eight data ways and tag ways
F1      Tag compare and parity, data parity of every way, hit select, miss handling
F2      Registered answer: ``o_fetch_rsp_valid`` and ``o_fetch_rsp_data``
======= ===============================================================================

A hit is answered two cycles after the handshake. In a cycle in which a fill writes a data
way, no fetch is granted.

Misses
~~~~~~

A miss allocates one of four miss entries and the thread waits for it. The entry reads
both rows of the line from memory, the requested row first, with the id
``{entry, half}``. Hits of other threads continue meanwhile. A miss to a line that already
has an entry, and a miss that finds no free entry, are not allocated. The thread then
waits for the next entry to be released and repeats its lookup.

Each returned row is decoded one cycle after it arrives and written into the way the next
cycle. The requested row also goes straight to the waiting thread in that cycle, which is
its answer, so a miss is answered two cycles after its memory response arrives. When both
rows are written the line becomes valid, unless the fill is marked stale or a word of
either row was uncorrectable.

Errors
~~~~~~

======================== =========================================================================
Event                    Effect
======================== =========================================================================
Single-bit error in fill The word is corrected and written. ``o_err_corrected`` pulses once for the row.
Uncorrectable fill word  ``o_err_uncorrected`` pulses once for the row (not for poison). If the word
                         is in the requested row, the answer has ``o_fetch_rsp_err`` = 1. The line
                         is not made valid, so every fetch of it reads memory again.
Tag parity error         The way is invalidated and ``o_err_parity`` pulses. It never hits.
Data parity error        The hit way is invalidated, ``o_err_parity`` pulses, and the fetch is
                         handled as a miss, which refetches the line.
======================== =========================================================================

A hit is never answered with ``o_fetch_rsp_err`` = 1, because a line with a bad word is never
valid.

FENCE.I
~~~~~~~

``i_inval`` of any thread clears every valid bit at the end of that cycle, and marks every
miss entry stale, including one allocated in that cycle or the next by a fetch that was
accepted in that cycle. A stale entry still answers its thread but never installs its
line. Every fetch accepted after the cycle of ``i_inval`` therefore reads memory as it is
after that cycle. A fetch accepted in that cycle or before may return the old or the new
contents.

Rules for verification
~~~~~~~~~~~~~~~~~~~~~~

* Each thread's fetches are answered in order, exactly one answer per handshake.
* The data of an answer equals memory at the row, as of a time no earlier than the last
  ``i_inval`` before the handshake. ``o_fetch_rsp_err`` is 1 exactly when the fetched row held
  an uncorrectable or poisoned word as read from memory.
* The error pulses count rows: one corrected pulse per row with a corrected word, one
  uncorrected pulse per row with an uncorrectable word that is not poison.
* The cache issues only reads and takes every response without a ready.

Unit testbenches
----------------

``make test-switch`` runs the switch testbench in the full and the reduced build, and
``make test-icache`` runs the I-cache testbench. Both are self-checking on fixed seeds.

================= ==========================================================================
Testbench         Checks
================= ==========================================================================
Switch            Random traffic from every thread and the mesh ingress with kills, dropped
                  launch requests and random backpressure on every target and on the mesh
                  response port, checked by a scoreboard for exactly-once delivery, the
                  path taken, per-path order of requests and responses, and kills. A reset
                  in mid-traffic with a request in the first cycle after it. Unloaded
                  local and remote load-to-use, and the fairness case with the 32nd thread
                  in a remote quad and in the own quad.
I-cache           Eight threads (and four, for a pair with one quad) fetching a pool of lines
                  that conflict in four sets, a memory model with per-bank order and random
                  delays, random FENCE.I with new contents, single-bit errors, rows that
                  always return uncorrectable or poisoned words, bit flips in the data and
                  tag arrays, error pulse counts, a reset in mid-traffic with a fetch in the
                  first cycle after it. Directed cases: the hit latency, a hit under four
                  misses with a fifth miss waiting, a resident set answered at one fetch a
                  cycle, a tag bit flip that turns one line into another, and a miss that
                  meets its line's entry in the cycle the entry is released.
================= ==========================================================================

Results in the full build (seed 7 for the switch):

=============================================== ======== ==========
Measurement                                     Result   Target
=============================================== ======== ==========
Load-to-use, local hit                          4        at most 4
Load-to-use, remote-slice hit                   8        at most 12
Fairness, 32nd thread in a remote quad          31       at most 64
Fairness, 32nd thread in the own quad           31       at most 64
I-cache hit, handshake to answer                2        2
=============================================== ======== ==========
