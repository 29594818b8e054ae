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
sends to a two-entry buffer at the target when it holds one of its two credits. The target
returns a credit, registered, when it takes a request out of the buffer, and the concentrator
may use a returning credit in the cycle it arrives. A credit therefore comes back two cycles
after it was spent, and two entries carry one request a cycle on every path whose target is
free. The buffers shift toward their head, so the target selects among flops. The mesh
ingress has one such register for each target it can address. ``o_min_req_ready`` depends on
``i_min_req_tgt``, because each of these registers is ready on its own.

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

Every path, switched or direct, carries one request a cycle while its target takes one a
cycle.

A slice target holds its switched ports back while the slice owes eight answers to other quads
and the mesh ingress (see the response path). The direct port is not held. The hold releases
as soon as one of those answers leaves the slice's source queue.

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
slice's responses combinationally in the slice's S2 cycle, with no logic on the data and only
the decode of ``dst`` on the valid. Every other response goes through two return stages on
``o_rsp``:

#. A source queue at each source, eight entries for a slice and two for the control block
   and the mesh egress. The head is sent to its destination when it holds a credit for it,
   two credits per destination.
#. A two-entry buffer per source at each destination (a quad or the mesh ingress), loaded on
   credits like the request buffers.

A slice queues every answer behind the one it presents, so an answer that the switch refused
would also delay the own quad's hits behind it. The switch therefore never refuses a slice.
It counts, per slice, the switched requests that the slice has taken and whose answers have
not yet left the source queue, and holds the slice's switched ports while that count is
eight. The source queue then always has room, and ``o_slice_rsp_ready`` stays 1 for every
answer of a slice that answers each request once. The control block and the mesh egress are
refused while their queue is full.

At a quad, each thread has its own round robin over the buffers that hold a response for
it, so a thread receives at most one ``o_rsp`` a cycle and the four threads of a quad can
receive in the same cycle. The mesh ingress has one round robin over its buffers behind the
``i_min_rsp_ready`` handshake, with the grant held while it is stalled. A response to the mesh
ingress that is not taken blocks its source queue, and with it the source's responses to
threads. For a slice it also fills the count above, which then holds the slice's switched
requests. The mesh interface must therefore always take its responses eventually. The own
quad's responses do not wait in either case.

Both paths carry a response unchanged, so the ``missed`` bit that a slice sets (interface
chapter, section Performance counters) reaches the thread or the mesh ingress as the slice
presented it. The switch adds no logic on any response field.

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

A round robin grants every requester that waits before it grants any other twice. When a
thread presents a request, the requests of its quad already in flight to the target (one in
the concentrator register, two in the target buffer) go first. The concentrator then grants at
most two other threads before it, because the last grant before the request went to one of the
three others unless the path was empty. The request therefore reaches a saturated target in
the sixth turn of its quad's port, and each turn waits behind at most the other eight ports,
so fewer than 6 x 9 = 54 grants go to other requests. This holds while the slice's switched
ports are not held (see the response path).

The architecture's figure of 4 x 9 grants does not count the requests in flight, and the
two-entry buffers add one turn to the bound of the single-entry design (5 x 9).

In cycles, the bound depends on how fast the slice takes requests. A slice takes hits of loads,
stores, LR, SC and AMOs one a cycle whatever lines they address, a series of AMOs to one word,
to one line or to the lines of one set included (slice chapter, section Hazards inside the
pipeline). Every grant to a saturated slice then costs one cycle, so fewer than 54 cycles pass
before the request is granted, and the target of 64 cycles is met. This includes a stream of
requests to one line that started while the line was absent: the slice's MSHR and replay
queues empty within one pass after the fill, and the line's requests then hit (slice chapter,
section Misses). A cbo behind a late write costs a second cycle. Misses take the cycles of
their fills and replays, and requests of a line behind a cbo that waits for a write-back
(a held-acknowledgment or evict-queue entry) wait as long, which the bound does not cover.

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
* A response arrives with its ``missed`` bit as its source presented it, on the direct path,
  on the switched path to a thread and on the path to the mesh ingress, with both values.
* ``o_slice_rsp_ready`` is 1 whenever a slice presents an answer, as long as the slice answers
  each request exactly once.
* Every path carries one request and one response a cycle while its target and destination
  are free.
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
stage, and not while it waits for a miss or for a miss entry.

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
``{entry, half}``. Hits of other threads continue meanwhile. Each entry keeps the set of
threads that wait on it and the half that each of them asked for.

Each returned row is decoded one cycle after it arrives and written into the way the next
cycle. Every thread that waits on that half of the entry gets the row in that cycle as its
answer, so a miss is answered two cycles after its memory response arrives. When both rows
are written the line becomes valid, unless the fill is marked stale or a word of either row
was uncorrectable.

A miss to a line that has an entry reads nothing more from memory, as long as that entry is
not stale:

* If its half has not been decoded yet, the thread joins the entry's waiting threads.
* If its half is already in the way, the lookup answers it from that way, two cycles after the
  handshake like a hit, although the line is not valid yet.
* If its half is written in that very cycle, the thread repeats its lookup.
* If its half came back uncorrectable, the thread waits for an entry to be released and
  repeats its lookup, which reads memory again.

A stale entry is never matched, so a fetch after FENCE.I reads memory again.

A miss that finds no free entry, or finds threads already queued for one, joins the entry
queue, which keeps the order of these misses. While the queue is not empty only its head
may allocate. When an entry is free, the head repeats its lookup and takes it, unless the
line has arrived or has an entry by then.

Starvation bound
~~~~~~~~~~~~~~~~

A thread that misses while the other threads miss continuously waits behind at most
``PORTS - 1`` queued threads, and every entry handed out meanwhile goes to one of them in
queue order. Let F be the longest time from the allocation of an entry to its release, H the
longest time from a free entry to its allocation by the queue head, and E = 4 the number of
entries. The k-th allocation after the thread has joined the queue happens no later than
a(k) = max(a(k - 1) + H, a(k - E) + F + H) after it, with a(1) = F + H. The thread is answered
within H + a(PORTS) + F cycles of presenting its fetch, where the first H covers its own
handshake and lookup.

For a memory that accepts one read a cycle, has a fixed latency L and answers in order, one
row a cycle:

* F = 1 + 2E + L + (2E - 1) + 2. An entry's reads wait behind at most the other entries'
  reads, and its rows behind the other rows, and two decode stages follow.
* H = 2 + (PORTS - 1) + 2E + 1. The release takes two cycles to reach the head, the round
  robin grants at most ``PORTS - 1`` others first, each of at most 2E fill writes blocks a
  grant, and the compare stage follows.

With L = 20 this gives 238 cycles for eight threads and 146 for four. The bound counts
misses only, so a thread with a hit waits at most for the round robin and the fill writes.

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
                  cycle, a tag bit flip that turns one line into another, a miss that
                  meets its line's entry in the cycle the entry is released, four misses to
                  one line answered with two memory reads, and every thread missing on
                  every fetch for 6,000 cycles with the worst wait checked against the
                  starvation bound.
================= ==========================================================================

Switch cases added for the two-entry buffers and the answer hold:

================= ==========================================================================
Case              Checks
================= ==========================================================================
Path rate         Each quad and the mesh ingress streams to each target in turn, with every
                  target and destination free. Every path must deliver 64 requests and 64
                  answers in a window of 64 cycles.
Held answers      The mesh ingress streams to slice 0 while ``i_min_rsp_ready`` is held low,
                  until slice 0 owes eight answers and its switched ports are held. A local
                  hit of thread 0 then must have its unloaded load-to-use, and no answer of
                  slice 0 may be refused.
================= ==========================================================================

At the top level, the program ``remote_stream`` (``make top-remote_stream``) lets the four
threads of quad 1 store to 32 lines each in slice 2 and then load them back, four loads in
flight per thread. It reports the requests of each phase, the cycles from the first thread's
start to the last thread's end after its FENCE, and the requests per 1,000 cycles. The
program fails below 900, which leaves room for the start skew of the threads and the last
answers, while a path at one request every two cycles gives about 500.

================================================ ============ =====================
Top-level measurement (full build, seed 7)       Result       Make target
================================================ ============ =====================
Stores from quad 1 to slice 2, per 1,000 cycles  958          ``top-remote_stream``
Loads from quad 1 to slice 2, per 1,000 cycles   942          ``top-remote_stream``
Load-to-use of local, remote and own-bank loads  4, 8, 14     ``top-latency``
Fairness, 32nd thread served                     53 cycles    ``top-fairness``
Triad bandwidth, 32 threads                      38.2 B/cycle ``top-triad``
================================================ ============ =====================

Results in the full build, seed 7 (``make test-switch``, ``make test-icache``):

=============================================== ============ ==========
Measurement                                     Result       Target
=============================================== ============ ==========
Load-to-use, local hit                          4            at most 4
Load-to-use, remote-slice hit                   8            at most 12
Requests and answers of the slowest path        64 in 64     64 in 64
Load-to-use, local hit behind held answers      4            at most 4
Fairness, 32nd thread in a remote quad          31           at most 64
Fairness, 32nd thread in the own quad           31           at most 64
I-cache hit, handshake to answer                2            2
I-cache worst wait, eight threads missing       74           at most 238
I-cache worst wait, four threads missing        31           at most 146
=============================================== ============ ==========

The same testbenches also run in the second simulator, whose targets are listed in the tool
flow document (section Targets). Its figures were not recorded for this release.
