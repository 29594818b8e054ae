Reference model
===============

The reference model is a transaction-level C++ model of the cluster's memory system and
barrier. It was written from the architecture, the interface specification, the slice chapter
and the shared package, without reference to the RTL, and it is the source of expected values for the random
slice testbench and for random top-level tests. It lives in ``dv/model`` and has no
dependency outside the C++20 standard library.

======================== ==================================================================
File                     Contents
======================== ==================================================================
``alp_model_types.h``    Request and response records (``creq_t``, ``crsp_t``), encodings, expectations
``alp_model_ecc.h``      The (72,64) SECDED code
``alp_model_place.h``    Configuration, address map, placement, slice substitution, bank remap
``alp_model_mem.h``      Slices, banks, atomics, reservations, scratchpad and slice registers
``alp_model_barrier.h``  ``mbar`` registers, the cluster OR and the held view
``alp_refmodel.h``       Includes all of the above
======================== ==================================================================

A testbench compiles the ``alp_model_*.cpp`` files with its own sources and includes
``alp_refmodel.h``. Everything is in namespace ``alp``.

The model runs in these places, and nowhere else:

=========================================== ===============================================================
Testbench                                   Use
=========================================== ===============================================================
``make test-refmodel``                      The self-test and the SECDED cell check (section Self-test)
``make test-slice`` and its coverage run    Expected answers of the random slice testbench
Full-cluster harness (``dv/tb``)            Scoreboard at every slice entry and response, in every run of
                                            both builds: every ``top-*`` target of ``make test-top``, the
                                            reset scenarios, and the reduced-cluster runs of
                                            ``make coverage``
2 x 2 top (``dv/top2x2``)                   The same scoreboard in each of the four clusters, in every
                                            ``top2x2-*`` target
=========================================== ===============================================================

The unit testbenches other than the slice's do not use it.

Memory system
-------------

The model is applied in the order in which a slice accepts requests. A testbench calls
``MemModel::apply(slice, request)`` for every request that a slice accepted and that was not
killed in the following cycle, in acceptance order, and gets back an ``Expect``: whether the
answer is an acknowledgment, and the set of answers that the specification allows. When the
response arrives, ``Expect::matches`` checks it, including the routing fields copied from the
request. The acceptance order is the execution order for requests to one line, because a
slice serializes every line in arrival order. Requests to different lines may complete in
any order without changing any value.

Caches are invisible to data values as long as one slice holds a line. Each 8-byte word keeps
two sets of values: the values that an access through a slice may return now, and the values
that the bank may hold. A set has one member in ordinary operation. It grows only where the
specification leaves the outcome to timing:

- A line that a second slice touches while another slice may still hold it (private copies,
  or the same offset under tags with different home slices). Any copy or bank value may then
  be returned, until the other slices have flushed or invalidated the line.
- ``cbo.inval`` of a dirty line, whose data an eviction may or may not have written back
  before it was discarded.
- An uncorrectable error or poison injected into a bank word, which is seen only if the line
  is refetched before a write-back overwrites it.
- An SC from a mesh requester whose reservation may have expired.

A full 8-byte store makes a word exact again. A flush or clean of a line that only one slice
holds makes the bank value equal to the slice value. Sets are limited to 64 members, past
which the word is unchecked until the next full store.

The model also keeps, per line, the slices that may hold it. A slice may hold a line once it
has accepted any request to it, and no longer after its flush or invalidate of the line. The
model knows nothing of evictions, so it can say that a line is absent but never that it is
present. ``Expect::missed`` is set for a load, LR or AMO whose slice cannot hold the line,
which the slice must answer with the missed bit. A line that a ``cbo.flush`` finds dirty stays
valid until the eviction queued by the cbo reaches S2, three cycles later at the earliest, and
a request accepted in between can still hit. The model therefore takes a line to be absent only
once every ``cbo.flush`` and ``cbo.inval`` of it in that slice has been answered, as the slice
chapter states, and counts the unanswered ones per line and slice. A request that waits behind
another request's miss to the same line carries the bit as well, and the model does not say so.
The scoreboard checks the bit where the model sets it, and checks it clear on error answers, SC
answers, acknowledgments, scratchpad and slice register answers and the control block's read
answers. ``alp_miss_expect`` replays the steps of the counter program ``perf_miss`` through the
model and writes the program's expected MISS counts.

A set also names the bytes that no member fixes. A word written past the model
(``forget``) is unknown in all eight bytes. A window write fixes the bytes it writes and leaves
the others unknown, so a read of the other half of the code word accepts any value while the
written half is checked. A load is checked when it touches no unknown byte. A store of fewer
than eight bytes, an SC or an AMO makes a partly known word wholly unknown, because the model
keeps no per-byte history of the slice's copy.

======================================== ===============================================================
Call                                     Use
======================================== ===============================================================
``MemModel(Config, MemOptions)``         ``Config::full()`` or ``Config::reduced()``, with defect maps and cluster id
``apply(slice, request)``                One accepted, not killed request, returning the allowed answers
``walker_done(slice, partition)``        The acknowledgment of a ``PARTITION`` or ``FLUSH`` write arrived
``answered(slice, request)``             The answer to an applied request arrived
``window_write(offset, data, mask)``     A write through the memory window (boot load), straight to the bank
``window_read(offset)``                  Values a memory-window read may return, and the bytes it leaves open
``inject_bank_poison(offset)``           A double-bit error or poison was written into a bank word
``forget(offset)``                       A bank word was written past the slices and the window, so any value is allowed until bytes of it are written again
``tag_lost(slice, offset)``              Both tag copies of the dirty way holding the line failed in that slice
``word(offset)``, ``bank_word(offset)``  Values a slice may return, and values the bank may hold
``thread_access(thread, addr, request)`` Placement decode of a thread access, then ``apply`` at its home slice
======================================== ===============================================================

``MemOptions::mesh_resv_lifetime`` is the lifetime of a mesh reservation in cycles. With the
default of 0 every mesh SC that finds a reservation of its line may succeed or fail, and a
testbench must fill ``Request::cycle`` for a known lifetime to be used.

Rules
~~~~~

Loads return the addressed bytes right-aligned and zero-extended, and so do LR and the old
value of an AMO. SC answers 0 on success and 1 on failure. AMOs cover every RV64A operation in
32 and 64 bits, with signed compares for ``min`` and ``max``. LR reserves the line for its
source in the slice that executes it, in the entry of the cluster thread or in one of four
mesh entries. A store, AMO or successful SC from any source to the line clears every
reservation of that line. An SC ends its own source's reservation whether it succeeds or not.
A mesh LR gets an entry when one is certainly free. Otherwise its outcome is open, because a
request to another line accepted after it may clear an entry before it executes. For the same
reason an LR that is still open loses its certain entry when a later LR could have taken the
last one first. The specification does not say whether an entry whose
reservation was cleared or ended is free before it expires, so the model counts it both ways,
and an LR that depends on it leaves the outcome of its SC open.

A word holds a value or poison. A full 8-byte store overwrites poison, and writes poison when
``wpoison`` is set. A partial store or SC into a poisoned word leaves it poisoned. An AMO on a
poisoned word answers with poison and writes nothing, and because the specification does not
say whether it still clears the reservations of its line, their SCs may then succeed or fail.
A poisoned answer is checked for the poison bit only.

A scratchpad access is valid when its way is set aside (way at least ``8 - k``). A valid
load, store or AMO reads and writes the scratchpad word with the same poison rules, and a cbo
is acknowledged and does nothing. A stale load or AMO answers with poison and a stale store
with an error acknowledgment. A ``PARTITION`` write sets k at once in the model, zeroes every
way that it newly takes, and keeps the ways that stay set aside. The walk of a ``FLUSH``
write overlaps the requests accepted after it, so its acknowledgment, not its acceptance,
makes the bank equal to the slice, and only for the lines that had no open request when the
write was accepted and that no request has touched since. A testbench that never reports
answers gets no such lines, which is the safe side. Reads of ``PARTITION`` and ``STATUS``
accept the k of the last acknowledged ``PARTITION`` write and of every open one, and either
busy value while a walker operation is open. Slice register accesses other than 32-bit and 64-bit
loads and stores of a listed offset, reads of ``FLUSH`` and writes of ``STATUS`` change nothing. A
refused store expects an error acknowledgment, and a refused load expects poison (the ``err``
bit is then not checked).

Requests whose outcome the specification leaves open are returned unchecked: misaligned
accesses, LR and SC on a valid scratchpad word, scratchpad accesses while a ``PARTITION``
write is open, and control block and remote accesses. The error answer of a stale scratchpad
cbo is not checked either.

ECC
~~~

``secded_encode`` builds the code word ``{check, data}``. Data bit i has the i-th weight-3
byte in ascending order as its column, followed by the first eight weight-5 bytes, and check
bit j has column ``1 << j``. Poison is the check byte XOR ``0xFF``. ``secded_decode`` reports
a clean word, a corrected single error (data or check bit), poison (syndrome ``0xFF``) or an
uncorrectable word. Note that a double error in the data bits of two complementary columns
(a weight-5 column and its weight-3 complement) also gives syndrome ``0xFF`` and reads as
poison, so it is not counted. There are eight such pairs.

Placement and banks
~~~~~~~~~~~~~~~~~~~

``place(config, thread, addr, size)`` decodes a data access as the placement decoder does. It
returns the space, the target (a slice, the control block or the mesh), the home slice after
substitution, the offset within the space, and whether the access faults or is misaligned.
Every rule of the address map faults: bits 63:32 set, reserved tags, an offset at or above
``MEM_SIZE``, the private tag in a remote address of another cluster, scratchpad and register
windows of a disabled or absent slice, and every unmapped address. A remote address with the
own cluster id is decoded as local memory. ``fetch_allowed`` applies the fetch rule.

``Config::subst`` maps a slice of a disabled or absent quad to the next enabled slice above
it, wrapping. ``Config::mem_size`` is the good banks' total. ``bank_remap(config, offset)``
gives the bank and the 32-byte bank row of a local-memory offset: the ranges follow the binary
digits of the good-bank count, largest first, over the good banks in ascending order, and
each range interleaves lines over its banks.

Barrier
-------

``BarrierModel`` holds ``mbar`` of the 32 threads. A testbench calls ``write`` for a CSR
write, ``read`` for the held view returned in the current cycle, and ``step`` once per clock
cycle. A write takes part in the OR three cycles later. A bit that the thread holds at 1 reads
the visible OR. A bit that falls from 1 to 0 reads 1 until the visible OR of that bit has been
0 in a cycle at least three cycles after the write, and 0 from then on, including that cycle.
``set_enabled`` masks disabled threads, ``stop`` clears a thread's ``mbar``, and ``preset``
loads ``mbar`` of stopped, enabled threads.

Self-test
---------

``make test-refmodel`` builds and runs ``alp_refmodel_selftest``, whose expected values are
written by hand from the specification, and then checks the shared SECDED encoder and decoder
cells against the model's code: the encoder for 3,000 words (64 of them one-hot, every fifth
random one poisoned), and the decoder for every single error and eight random double errors
of each word.

============== ===================================================================================
Group          Checks
============== ===================================================================================
ECC            Column order and weights, every single error of 200 random words corrected, every double error of 8 words detected, poison
Placement      Hash values and balance, every tag class, every fault of the address map, substitution with defects, one home slice for all 32 threads
Bank remap     Interleave with all banks, ranges of 4, 2 and 1 banks, the remap is one to one over the good banks for random defect maps
Memory         Sub-word stores and loads, tag bits ignored by the slice, clean, flush and inval
AMO            Every operation in 32 and 64 bits, with signed and unsigned boundaries
LR/SC          Success, failure, breaking by store and AMO, races, per-slice reservations, mesh entries and expiry
Poison         Injected bank errors, full and partial stores, AMO on poison, ``wpoison``
Tag loss       The next access to the set refused (load and store), then the bank's data
Forgotten      A window write into a forgotten word fixes its half only, loads of the known half checked, partial stores give the word up
Scratchpad     Stale accesses, k raised and lowered, zeroed ways, kept ways, ``STATUS``
Private copies Copies of two quads, exact values again after flushes
Barrier        OR delay, held view, re-arm after release, stop and preset
============== ===================================================================================

Random slice testbench
----------------------

``make test-slice`` runs the random testbench of ``alp_slice`` in ``dv/units/slice`` under the
simulator, with assertions on and flops and RAMs starting from random values. A thin wrapper
flattens the packed structures of the ports. Every seed picks its own slice id, request rate,
kill rate, response and memory backpressure and bank delay, so the seeds of the suite (1 to
16 and 1012) cover different corners. Each seed runs 40,000 cycles of traffic, then drains.
``+seed=N`` (repeatable) and ``+cycles=N`` choose the runs, and ``+trace_line=L`` and
``+trace_regs`` print every request, answer, bank access and injected error of one line or of
the slice registers.

Twelve sources send requests: the four threads of the own quad, three threads of other
quads and five mesh entries, one more than the mesh reservations. They send loads and stores
of every size, AMOs of every kind, LR/SC pairs, ``cbo.clean``, ``cbo.flush`` and
``cbo.inval``, scratchpad loads, stores, AMOs and cbos (valid and stale, through both
windows), ``PARTITION`` and ``FLUSH`` writes, ``PARTITION`` and ``STATUS`` reads, and register
accesses that the slice must refuse. Memory addresses come from 62 lines, 42 of which crowd
three sets, so that evictions, victim-buffer hits and MSHR sharing are frequent. Right behind
a ``cbo.clean`` or ``cbo.flush``, another source often sends a ``cbo.inval``, a store or a
load to the same line. Each source
keeps at most four requests with data and 16 acknowledgments open, sends an SC only to the
address of its last LR after the LR has answered without poison, and keeps one LR or SC open
at a time. Some mesh sources wait 1,400 to 1,800 cycles before their SC, so that the
reservation has expired. The model takes the mesh reservation lifetime of 1,024 cycles with a
slack of 300 cycles for the time between acceptance and execution. No scratchpad access is
sent while a ``PARTITION`` write is open, and no ``PARTITION`` write while a scratchpad access
is open. A request that was accepted is killed in the next cycle at random.

The bank model behind the memory port holds 2 MB of code words, starts from random contents
and is then swept to zero code words. It queues requests per bank (``line[2:0]``), answers
each after a random delay in order per bank with at most one response a cycle, and
acknowledges a write after it has been performed. At random times it writes a single-bit
error, a double-bit error or poison into a clean word of a working-set line that has no open
request, so that the model sees the error before every request that can read it. Half-way
through every seed the slice is reset under traffic, with a request held on the port during
reset, and traffic resumes in the first cycle after reset.

======================================== ===================================================
Check                                    Failure when
======================================== ===================================================
Value                                    A response is not among the model's answers
One response per request                 A request stays open past 6,000 cycles (60,000 for the walker), or a response matches no open request
None for killed requests                 A response carries the tag of a killed request or of one open at reset
Order                                    Two responses to one source and line leave in a different order than accepted (acknowledgments of cbo operations excepted)
Own quad                                 An own-quad response is not taken at once (assertion)
Held outputs                             A held-off response or memory request changes
Reset                                    A request is accepted while reset is asserted, or a response or memory request is valid after the first reset edge
Memory traffic                           The slice reads or writes a line that no request named, or has more than 16 memory requests open
Final memory                             After a final ``FLUSH``, a bank word holds a value that the model does not allow
Error outputs                            A counter pulses without an injected error, or a tag error is reported
Coverage                                 A seed never sees a successful and a failed SC, a stale scratchpad access, a poisoned answer, an error answer, a kill, a write-back, a scratchpad AMO, a register write or a ``cbo.inval``
Stream throughput (``+hot``)             A settled stream to the hot lines has more than 7 refused requests in some 64 cycles, or a stream is measured for fewer than 1,000 cycles
Hot-line coverage (``+hot``)             A seed never sees a successful and a failed SC, a kill, a write-back, a flush of a hot line, a measured stream or more missing lines than MSHRs
======================================== ===================================================

Code words are placed in a 288-bit row with the word of bytes 0 to 7 in bits 71:0. The
testbench holds tag parity errors out of scope because they cannot be injected from the
ports, and apart from the stream throughput below it does not measure latency or fairness.

A second run (``+cbo_order``) is directed. It makes lines A and C dirty, slows down the bank
writes of A's bank, and sends ``cbo.flush`` of A, then ``cbo.flush`` of C and ``cbo.clean`` of
a third line B that the slice does not hold, each in another bank. The flush of A must not be
answered before its slowed write-back, and the answers for C and B must not wait for it,
because a cbo waits only for the write-backs of its own line and for victim entries still
reserved.

Hot-line streams
~~~~~~~~~~~~~~~~

A third run (``+hot``, seeds 101 to 108) streams requests to one or two hot lines of the
crowded sets. Its 32 sources are the four threads of the own quad, 22 threads of other quads
and six mesh entries. Each seed alternates streams of 2,000 to 4,500 cycles with churn of 400
to 1,600 cycles.

A stream offers a request every cycle and takes every answer at once. Its requests go to the
hot lines, mostly AMOs (``amoadd`` and ``amoswap`` above all) to one word, with loads, stores
and LR/SC pairs. A stream starts while its lines are absent, after reset or when a
``cbo.flush`` of each hot line has been answered. For up to 200 cycles it is mixed with
misses while the banks answer after up to 30 cycles, so that the fill of a hot line can be
late.

Churn mixes requests to the hot lines with misses that visit the other lines of the crowded
sets in turn, ``cbo.flush`` of the hot lines, response backpressure and the traffic of the
other seeds, with ``PARTITION`` below 7 so that two hot lines of one set both fit. Bursts of 30
to 100 cycles send a request every cycle, mostly loads of the crowded sets and of lines not
touched since reset, while the banks answer slowly. The MSHRs must run out in every seed. The
testbench sees this when no answer is queued and more lines than MSHRs have an open request
that found its line absent and has passed S2.

A stream is measured from 64 cycles after the slice has nothing of its own left to do: no
request of another line is open, no memory request or response is in flight, and the answer
port has been idle since the last answer held off, which shows an empty response queue. The
fill, the replays of two MSHR queues and two passes of the replay queue, at one every two
cycles behind late writes, add up to at most 59 cycles after the last memory response. From
then on the slice must take hits one a cycle (slice chapter, section Pipeline). The check
allows no more than 7 refused requests in any 64 cycles, the slack that the fairness target
of 64 cycles leaves beside the 53 grants of the switch bound and the 4 cycles of a local hit.

On the RTL of this release every seed and the directed run pass. The hot-line seeds measure
78 streams for about 235,000 cycles, and no offered request is refused in them. With the
settle set to zero, the last refusal came 27 cycles after the last memory response, and the
most in 64 cycles was 28.

Top-level scoreboard
--------------------

``dv/tb/alp_scoreboard.sv`` binds the monitor ``alp_scoreboard_mon`` into every instance of
``alp_cluster`` and ``alp_scoreboard_ctrl_mon`` into every ``alp_cache_switch``. They watch the
slice entries and responses (``slice_req_*``, ``slice_rsp_*``), the control block's thread port
at the switch (``o_ctrl_req``, ``i_ctrl_rsp``), the AXI4-Lite channels of the cluster's own ports
and the flits that arrive on its mesh links, and call the scoreboard in
``dv/tb/alp_scoreboard.cpp`` through DPI. The scoreboard keeps one model per cluster instance,
numbered by its cluster id, and attaches itself to every run of the harness. A switch monitor
belongs to the cluster whose scope holds it.

* A request that a slice accepts is applied to the model in the following cycle unless
  ``slice_req_kill`` of that slice is asserted then. Requests of one cycle are applied in slice
  order, which is free, because two slices never hold one line.
* A response with data is matched to the open request of its slice, source, slot and
  generation. An acknowledgment is matched to the oldest open request of its slice and source
  that it fits, because acknowledgments of different lines may return in any order. A response
  with no open request, or one outside the allowed answers, is an error.
* A window write answered OKAY is applied to the model's bank. A ``BANK_DEFECT`` or
  ``QUAD_DEFECT`` write and a cluster reset start the model again from zeroed memory.
* Every request of a local thread must reach the slice that ``place`` computes for its thread
  and address, with the same space. Every line that a non-private tag names must reach a single
  slice for the whole run, whether the request comes from a local thread or from the mesh.
* When the scenario has ended, every applied request must have been answered. The run prints
  one line with the number of requests applied, unchecked, answered and killed, the routes
  checked, the shared lines seen, the window and register reads checked and the lines that
  were written past the model.

Bank writes that bypass the slices and the window are found by the scoreboard itself, and the
words they write are then allowed any value (``forget``). These are line writes, seen as head
flits of kind ``PKT_LINE`` for the own cluster id on any input link, and block commands of kind
1 (the local block) and kind 2 (the block at the destination cluster, when that cluster has a
model too), seen as accepted ``BLK_CMD_HI`` writes from either master. A window write whose
response a fabric reset dropped may or may not have been performed, so its word is let go as
well.

A block command writes its rows between its acceptance and its completion, and a window write
to the same row is performed before or after each row write. The scoreboard numbers accepted
commands from 0 after a cluster reset, as ``BLK_STATUS[3:0]`` does, and takes a command as
complete when a read of ``BLK_DONE`` with the command's bit set, or of ``BLK_STATUS`` with bit 8
clear, was accepted from either master after the command's write was answered. A window write
into the block that was accepted before that read was answered is forgotten, because a later row
write may have replaced it with data that the model does not know. A window write accepted after
it fixes the bytes it writes. A ``BLK_CMD_HI`` write whose response a fabric reset dropped may
have been accepted, so its block is forgotten and stays open until an idle ``BLK_STATUS`` read.
The tags are then unknown, and ``BLK_DONE`` reads close nothing until an idle ``BLK_STATUS`` read
with no command write open or answered since its acceptance gives the next tag again. Incoming
line writes are forgotten at their head flit only, so the scoreboard does not allow for a window
write into a line whose line write is still in progress.

Window reads and register reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A window read answered OKAY must return the 32-bit half of a value that the model's bank
allowed when the read was accepted or allows when it is answered, compared in the bytes that
the model knows. A read of a half with no known byte is not counted as checked. A word that may
be poisoned may be answered SLVERR, and an offset at or above ``MEM_SIZE`` must be. A read is
not checked while a window write to the same word waits for its response, or when a reset cut
it.

Register reads from AXI4-Lite and from threads are checked against the register map of the
interface chapter.

================================================= ==============================================
Register                                          A read returns
================================================= ==============================================
``ID``, ``CONFIG``                                The constants, with the cluster id of the instance
Write-only registers, offsets without a register  0
``BOOT_PC``, ``BAR_SCOPE``, ``TICK_PERIOD``,      The value of an allowed write, masked to the
``IRQ_ENABLE``, ``BLK_CMD_LO``, ``MAILBOX[t]``    field, or the reset value
``BANK_DEFECT``, ``QUAD_DEFECT``                  The same, with the bits of absent units set
``MEM_STATUS``, ``IRQ_STATUS``, ``BLK_STATUS``,   Zero in the bits that no field covers, at most
``BLK_DONE``, ``BLK_ERROR``, ``RUNNING``,         four open block commands, and absent threads
``MSIP``, ``STOPPED``                             neither running nor pending but stopped
================================================= ==============================================

A read is granted somewhere between its acceptance and its answer, and a write somewhere
between its acceptance and its response. A read may therefore return any write that overlaps
its span, or one that was answered before the read was accepted and that no other answered
write is known to follow (one accepted after it was answered). A write answered with an error
changes nothing. A write whose response a fabric reset dropped stays allowed but is never taken
to follow another. A cluster reset returns every register to its reset value. A thread's write
to a defect map must be refused, and only 32-bit loads and stores may reach the block, a cbo aside.
Other registers are not checked, and ``MEM_SIZE`` and ``SLICE_SUBST`` are checked by the
harness at boot.

The model runs in the harness under the namespace ``alp_ref``, because the harness has its own
``alp::Config``. Tests reach the scoreboard through ``dv/tb/alp_scoreboard.h``: an access
watch, a watch of the requests killed at a slice entry, a watch of the register writes that threads send to the control block, the open loads of
a slice, ``inject_bank_poison`` for an error that a test placed in a bank word, and
``tag_lost`` when a test has broken both tag copies of a dirty line. ``alp_scoreboard_ram.sv``
and ``alp_scoreboard_ram256.sv`` give read and write access to the bank macros of the full and
the reduced build for that purpose, ``alp_scoreboard_ram128.sv`` to the instruction cache data
macros, and ``alp_scoreboard_tags.sv`` to both tag copies and the valid and dirty bits of every
slice (``alp::tags``). A tag flip takes effect at the next clock edge, because the slice writes
its tags with nonblocking assignments.

Attaching the scoreboard to another top means compiling every ``alp_scoreboard*.sv`` file,
``alp_scoreboard.cpp`` (which includes the model sources) with ``-std=c++20`` and
``-DALP_SCOREBOARD_OWN_HARNESS``, and calling ``scoreboard::set_error_sink`` before the first
clock and ``scoreboard::finish`` and ``scoreboard::summary`` at the end from that top's own
harness. The define leaves out the part that attaches to the single-cluster harness. Each cluster instance then gets its own model, keyed by
``MESH_Y * 4 + MESH_X``. Mesh requesters are told apart by cluster and thread id. The 2 x 2
top does this in ``dv/top2x2/alp_top2x2_scoreboard.cpp``.
