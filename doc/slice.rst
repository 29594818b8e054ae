Data cache slice
================

A slice is a 32 KB write-back cache of local memory with 64 sets of 8 ways and 64-byte lines.
It serves requests of every source alike: threads of its own quad through the direct port,
threads of the other quads through the cache switch, and the remote request table of the mesh
interface. It executes AMOs and LR/SC for the lines it is home to, performs Zicbom operations,
and can set its top ways aside as addressed scratchpad. The slice is ``alp_slice`` in
``rtl/slice``.

Storage
-------

Each way is a 1R1W register-file RAM of 128 rows of 288 bits. Row ``set * 2 + half`` holds one
32-byte half of a line as four (72,64) code words, word ``p`` in bits ``72p + 71 : 72p``. All
eight ways are read in parallel by every lookup, each way has its own write port, and a line
fills in two writes. A write and a read of one row in the same cycle return the old row to the
read.

Tags are 9 bits (local-memory offset bits 20:12) and are held in flops in two copies, each with
an even parity bit. Valid and dirty bits are flops. A way is *bound* while an MSHR owns it for a
fill, and a bound way is never chosen as a victim.

============================ ========= ====================================================
Table                        Entries   Contents
============================ ========= ====================================================
MSHR                         8         line, bound way, state, ordered queue of 8 requests
Replay queue                 4         requests that found no MSHR or a full MSHR queue
Victim buffer                4         line, two rows, rows sent, write acknowledgments
Evict queue                  2         set, way and reserved victim-buffer entry of an eviction
Held acknowledgments         2         response of a cbo waiting for bank acknowledgments
Response queue               8         responses to destinations that may hold off
Fill queue                   8         read beats from the memory switch
Reservations                 32 + 4    one per cluster thread, four expiring mesh entries
============================ ========= ====================================================

Pipeline
--------

Every operation passes three stages. Requests, fills, evictions, replays and walker steps all
use the same stages, so one ordering rule covers them.

S0
   One operation is chosen and its row address goes to the read port of every way. The
   request port has the lowest priority. Above it, in falling order, are the hold register
   (see the hazards below), the second half of an eviction, a fill beat, the first half of an
   eviction, a walker step, an MSHR replay and a replay-queue retry. ``o_req_ready`` is
   computed from registered state and the reset only.
S1
   The tags of the set are read from the flops and compared in all ways, parity is checked,
   and the syndrome of the addressed word is computed in every way. The row of the hitting way
   (or the addressed way for the scratchpad, or the victim way) is selected and registered.
   ``i_req_kill`` removes a request from S1, so a killed request changes nothing.
S2
   The hit is confirmed, the addressed word is corrected and aligned, and the response is
   driven combinationally on ``o_rsp``. Every state change of the operation happens here:
   tag, valid and dirty bits, MSHRs, the replay queue, the victim buffer, reservations, and
   the row write. A store merges its bytes into the row read by its own lookup and writes the
   row at the end of S2.
S3
   Only late writes use it. An AMO answers the old value in S2 and registers its new value
   there, and S3 encodes and writes it. A request that enters S0 directly behind an AMO or
   another late write merges its row in S2 as usual and writes it at the end of S3.

A load handshaken in cycle t is answered in cycle t + 2, which gives the own thread a
load-to-use of 4 cycles. Hits, stores and AMOs included, are accepted one a cycle, because a
store writes through the write port and takes no lookup cycle. The exception is a cbo
operation behind a late write, described below.

Hazards inside the pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An operation reads its row in S0, two edges before it reaches S2. The writes made at those two
edges are kept in two history registers with their way mask, row and the words they changed. In
S2 the changed words of a matching way and row replace the words that were read, and the
syndrome of a replaced word is taken as zero, or as the poison pattern for a poisoned word.
Because a store writes back the whole row, the forwarded words also reach the row it writes,
so two stores to one row never lose one.

The tag compare in S1 runs one edge before the operation ahead of it changes the tags in S2. A
register keeps the ways that the operation ahead invalidated in its set, and S2 removes them
from the hit vector. A fill cannot make a line appear behind the compare, because every request
for a line that is being filled finds its MSHR and is queued. A request that misses is queued
even in the cycle in which its MSHR is released.

A late write reaches the RAM at the end of S3, while the operation behind it is in S2 and
neither its read nor the history registers hold the new word. That operation takes it from S3,
like a third history entry: the encoded word that S3 writes replaces the word read, and its
syndrome is taken as zero, or as the poison pattern for a poisoned word. A late write that
writes nothing (an AMO on a poisoned word, a failed SC, a load with nothing to write back)
forwards nothing. Whether the operation is in the way and row of the late write is decided in
S1, by comparing its selected way and row with those of the operation then in S2, and is
registered, so S2 only selects.

The write port belongs to the late write in that cycle. While a late write is in S1, only a
request from the port may enter S0, and only a load, LR, AMO, store or SC. Such a request is
marked late. A store or SC then writes at the end of its S3, and so does the write-back of a
corrected or newly found uncorrectable word that a load or LR finds, so writes stay one a
cycle and in pipeline order. Every other operation waits one cycle: fills, evictions, walker
steps, MSHR replays, replay-queue retries and cbo operations. An internal operation that is
ready holds ``o_req_ready`` low, so it enters S0 within two cycles however long a stream of
AMOs lasts (``late_stream_internal``).

``o_req_ready`` cannot depend on the request offered, so it stays high while a late write is
in S1. A cbo accepted in that cycle is placed in the hold register, which enters S0 in the
next cycle ahead of every other operation, and ``o_req_ready`` is low while the register is
full. No later request can pass a held one, so the ordering rules below hold unchanged. A held
request is killed in the cycle it spends in S0, and the kill is registered and applied in S1.

Loads, LRs, AMOs, stores and SCs are therefore accepted one a cycle whatever they address,
including a series of AMOs to one word, to one line or to lines of one set, mixed with loads,
LRs, stores and SCs of those words (``make test-slice-directed``, ``amo_followers``). The AMO
unit works on the corrected word in S2 and ends in a register, off the answer path, which
gains one multiplexer level with a registered select.

A late write writes back the other words of its row as they were read or forwarded, so it
neither corrects nor spoils them, and a bad word among them is handled by the next operation
that reads it (see Errors).

Misses
------

A request to local memory that misses allocates an MSHR. The victim is chosen among the cache
ways that are not bound, an invalid way first (lowest index), otherwise round robin. A clean
victim is invalidated at once. A dirty victim is moved to the victim buffer by an eviction,
two pipeline operations back to back that capture the two rows, and the line read is issued
only after that. The read is two row requests with the MSHR number as id, and the beats come
back in row order because a line lives in one bank. Reads are issued only while the fill queue
has room for both beats.

A fill beat is decoded in S1 and S2, corrected words are rewritten corrected and uncorrectable
words are written as poison. The second beat writes the tags and sets the line valid and clean.
If the request at the head of the MSHR queue is a load, it is answered from the beat that holds
its word (critical-word forwarding). The other queued requests then replay through the pipeline
back to back in queue order and hit. The MSHR is released at the end of the first cycle after
the fill in which its queue is empty and no request joins it. A replay that misses again,
because a queued ``cbo.flush`` or a tag error removed the line, makes the MSHR fetch the line
again into the same way. A replay that lacks a resource (an evict-queue or held-acknowledgment
entry) waits until one is freed. In both cases the MSHR advances a 2-bit generation number that
every replay carries, and the replays of that MSHR already issued behind the failed one are
dropped in S2 and issued again later.

A request that finds a valid MSHR for its line is queued behind it, even if the line is already
valid again. The exception is a request that hits its line in the cycle in which the MSHR is
released. It is performed at once, because every request of the MSHR queue has been performed
before it, and a stream of requests to the line therefore cannot keep the MSHR. A request that
finds no free MSHR, a full MSHR queue, or an older request for its line in the replay queue waits
in the replay queue. ``o_req_ready`` falls when the replay queue or the response queue could not
take every request in flight, so S1 is never held.

The replay queue is retried in passes. A pass starts with a retry of the head after a kick.
Every event that can free a resource sets the kick: a freed MSHR or MSHR queue entry, a freed
evict-queue or victim-buffer entry, or a released held acknowledgment. A push sets it only when
the queue was empty, and a pop only when no retry of the pass is left in flight after it. The
kick is cleared when the retry of the head is issued. While that retry is in flight, the entries
behind it are retried in the following cycles, one a cycle and in queue order, until every entry
has a retry in flight. Entries pushed during the pass are retried in turn, and the last pop of
the pass kicks again for an entry pushed after the last retry was issued. The entry retried next
is the one at the head plus the number of retries in flight, and a pop and an issue in the same
cycle leave that number unchanged (``rq_pass_join``). ``o_req_ready`` is low in every cycle in
which a retry is issued or due, so the port accepts nothing while a pass issues its retries.
Requests that are already in S1 or S2 when the pass starts can still join the queue, and they
are retried in the same pass. Like every internal operation, a retry waits one cycle behind a
late write, so a pass of AMOs issues one retry every two cycles. A retry is issued only while
the response queue can take an answer beside every operation in S1, S2 and the hold register,
and otherwise the pass waits (``rq_pass_response_full``).

Retries leave S2 in queue order, so the retry in S2 that is not stale is always that of the head.
If it succeeds, the head is popped. If it fails, the head stays in place and a 2-bit generation
number of the queue advances. Every retry carries the generation in force when it was issued,
and a retry with an older one is dropped in S2 without an answer or any change of state, like a
stale MSHR replay. The next pass starts from the head after the next event that can free a
resource, at once if one came while the failed pass was in flight. A pass whose head fails keeps
``o_req_ready`` low for up to three cycles in which S0 is free for it: the retry of the head and
two retries behind it, which are then dropped. When the head succeeds and a retry behind it fails, no pass
follows until the next such event (``rq_pass_fail``). A request therefore leaves the replay queue
only when it succeeds, and requests to one line keep their order.

A pass empties the queue unless a retry fails, so the requests of a stream of loads, stores, LR,
SC and AMOs to one line hit one a cycle once the line is filled and the queues have drained. In
``make test-slice-directed``, 31 sources that offer AMOs, or AMOs mixed with loads and stores,
every cycle to one line that is absent at the start are accepted one a cycle from 100 cycles
after the first answer until 1,500 cycles after it (``replay_queue_amo_stream`` and
``replay_queue_mixed_stream``), and the last 300 of 600 AMOs or loads to a line that returns
after 4 cycles are accepted in 300 cycles with the MSHR released (``mshr_stream_release``).

A ``cbo.clean`` or ``cbo.flush`` of a dirty line that finds no free evict-queue or
held-acknowledgment entry fails its retries until one is freed, as a miss waits for its fill,
and the requests of its line behind it wait with it. A stream that writes one line back with
``cbo.clean`` while the banks acknowledge write-backs slowly therefore keeps the replay queue
occupied while it lasts, and the queue empties when the stream stops (``rq_cbo_stream``, busy in
80 percent of the stream's cycles).

Missed bit
~~~~~~~~~~

The ``missed`` bit of an answer tells the thread that its load missed (interface chapter,
section Performance counters). A lookup of a local-memory request counts as a miss when no
good way of the set hits its line, or when it is queued behind the MSHR of its line. The second
case includes a line that is valid again while its MSHR still replays its queue. In the cycle in
which an MSHR is released, a request that hits its line is performed and its answer clears the
bit, while a request whose lookup misses is queued behind the MSHR, which then stays. The latter
is a request that enters S0 right behind the second fill beat of a lone miss, whose tag compare
precedes the tag write and whose replay hits, or a request that reaches S2 right behind the
replay of a queued ``cbo.flush`` that removed the line, whose replay fetches the line again.
Both are answered with the bit set (``mshr_fill_pass_over`` and ``mshr_flush_pass_over``). A
request is marked at every lookup that counts as a miss, and the mark stays with it while it
waits in an MSHR queue or in the replay queue.

The answer of a load, LR or AMO sets ``missed`` exactly when its request is marked. Answers
from a fill beat and from MSHR replays therefore always set it, and so does a replay-queue
retry that hits after an earlier lookup of the request missed. A request that waited in the
replay queue only behind an older request of a line that stayed valid is answered with the bit
clear. Poisoned data does not change the bit. Every other answer has ``missed`` clear: hits at
the first lookup, scratchpad and slice-register accesses, the answers of stores, SC and cbo
operations, and the poison or error answers of requests that are not performed (a stale
scratchpad access, or a dirty line whose tag copies both failed). The mark of a replay-queue
entry is held in a flop beside the entry, and MSHR queue entries need none.

Both slice testbenches check the bit against a model of the lines that the slice holds,
built only from their own requests and the memory port. A line is absent after reset, and
after a ``cbo.flush`` or ``cbo.inval`` of it or a ``FLUSH`` is answered, unless it was read in
the meantime. It is being fetched from the read of its first row until one cycle after its
second fill beat arrives. It is settled 100 cycles after that beat while no request of the
line is open that could miss, and as long as no such request of another line of its set, no
``FLUSH``, no ``PARTITION`` write that raises k and no ``cbo.flush`` or ``cbo.inval`` of the
line has been open since the read. A load, LR or AMO accepted while its line is absent or
being fetched must set the bit, and one accepted while its line is settled must clear it.
Evictions cannot be seen at the ports, so the other loads are not checked, and a set in which
the directed testbench planted a tag error is not checked either. Every other answer must
clear the bit. ``make test-slice`` checks between 570 and 780 set bits and between 20 and 130
clear bits of a hit per seed of mixed traffic and leaves about 80 percent of the load, LR and
AMO answers unchecked. ``make test-slice-directed`` checks 2667 set and 342 clear. A copy of
the slice that ignores the replay-queue mark failed two of four random seeds of 20,000 cycles
and no directed test.

Victim buffer
~~~~~~~~~~~~~

An entry is reserved when an eviction is queued, holds the line from the first capture, and is
sent as two row writes with ids ``8 + entry``. It is free again when the bank has acknowledged
both writes. Entries are sent in the order their second row was captured, and an entry sends
both rows before the next one starts. One line can be held by two entries, for example when a
``cbo.clean`` captured it and a store made it dirty again before it left, and the memory
switch keeps the order of one requester's writes to a bank, so the newer copy reaches the bank
last. A request that misses on a line that the victim buffer holds allocates an MSHR whose
read waits until both rows of every entry holding the line have left. The same order of one
requester's requests to a bank makes the read return the written data.

Ordering rules
--------------

- Requests to one line are performed in the order the slice accepted them, whatever their
  source. This includes the order among hits, misses queued in an MSHR and requests waiting in
  the replay queue.
- Requests to different lines may be performed in another order than they were accepted. A
  miss is performed after its fill, so hits and misses to other lines accepted after it can be
  performed before it.
- A response leaves S2 directly when the response queue is empty. Otherwise, or when
  ``i_rsp_ready`` is low, it joins the queue, and the queue head is offered until it is taken,
  unchanged. The queue is shared by all destinations, so responses keep their S2 order. The
  cache switch takes every slice response at once (switch chapter), so the queue does not
  fill behind a remote response and a response to the own quad never waits behind one.
  While the queue is empty ``o_rsp`` carries the fields of the operation in S2 whether or not
  it answers, so that the S2 decision reaches ``o_rsp_valid`` alone and the destination of
  an answer to the own quad is known early in the cycle.
- Reservations are taken, checked and cleared when an LR, SC, store or AMO is performed, never
  when it is accepted, so every reservation outcome follows performance order. Whether a mesh LR
  finds a free entry when the table is nearly full, and which of two LRs of one thread to
  different lines holds that thread's entry, therefore depend on timing. Threads keep their own
  reservation address and fail a mismatching SC locally.
- ``cbo.clean``, ``cbo.flush``, ``PARTITION`` and ``FLUSH`` are acknowledged only after the bank
  has acknowledged every write-back they cover. For a cbo these are its own write-back, every
  victim-buffer entry holding the line, and every entry reserved for an eviction in progress.
- A ``FLUSH`` covers every store performed before the walker reaches the store's set, which
  includes every store answered before the ``FLUSH`` write was accepted. A store that was
  accepted but not yet answered when the ``FLUSH`` arrives (a miss waiting for its fill, or a
  request in the replay queue) may be performed after the walker has passed its set and then
  stays dirty in the cache after the acknowledgment. Software that needs its stores in the banks
  must wait for their acknowledgments (FENCE) before it writes ``FLUSH``.

Requests
--------

============= =================================================================================
Operation     Behavior
============= =================================================================================
Load          Data right-aligned and zero-extended. Poison flag if the word is uncorrectable.
Store         Merged into the word. A full 8-byte store overwrites poison and writes poison when
              ``wpoison`` is set. A partial store into a poisoned word keeps it poisoned.
LR            Load, and the reservation of the source is set to the line.
SC            Succeeds (answers 0) if the source holds a reservation of the line, then writes like
              a store. Answers 1 otherwise. Every SC ends the reservation of its source. An SC
              that misses without a reservation fails without a fill.
AMO           Answers the old value (32-bit results zero-extended). A poisoned word is answered
              with poison and nothing is written.
``cbo.clean`` Writes a dirty line back and keeps it valid and clean.
``cbo.flush`` Writes a dirty line back and invalidates it. A clean line is invalidated.
``cbo.inval`` Invalidates the line and discards dirty data. It does not allocate on a miss. It
              waits while a write-back of its line that an older clean or flush queued has not
              yet been taken into the victim buffer.
============= =================================================================================

A store, AMO or successful SC clears every reservation of its line. An AMO that finds a poisoned
word writes nothing and leaves the reservations of its line in place, and so does a store or SC
that is not performed. A mesh LR takes the entry its source already holds, or a free one, or
none, in which case it only returns data. Mesh entries expire 1024 cycles after their LR and are
never taken away by another LR. An entry whose reservation was cleared by a store, AMO or SC to
its line, or ended by an SC of its source, is free from the next cycle, without waiting for its
expiry.

Scratchpad and walker
---------------------

The top k ways (``8 - k`` to 7) can be set aside, k from 0 to 7. Two values of k are kept.
Allocation uses the new k from the moment the ``PARTITION`` write reaches S2, and scratchpad
accesses are checked in S2 against the k of the last completed partition.

Raising k waits until no MSHR is bound to a newly taken way. The walker then visits the sets
in order. In each set it first evicts, one at a time, the dirty lines of the newly taken ways,
and then issues two operations that clear the valid bits of those ways and write zero code
words to both rows, because the register files power up with random check bits. A step aborts
and is repeated if a way of the set has become dirty in the meantime. Lines of the taken ways
keep hitting until the walker reaches their set. When the last set is done, the walker waits
for the bank acknowledgments of every victim-buffer entry that was busy at that moment, sets
the scratchpad k and acknowledges the write. Lowering k takes effect at once, because the
returned ways hold no valid lines, and is acknowledged immediately.

A ``FLUSH`` write runs the same walk over the cache ways. Bound ways are included, and an MSHR
that loses its line fetches it again.

A scratchpad access uses way ``addr[14:12]``, set ``addr[11:6]``, half ``addr[5]`` and word
``addr[4:3]``. A valid access behaves like a hit on that way, with the same ECC rules and AMO
support. An LR to a valid scratchpad word reserves its 64-byte scratchpad line (way and set),
under a key that no local-memory line shares, and an SC succeeds only with that reservation.
Stores, AMOs and successful SCs to the scratchpad line clear it like a cached line. A
repartition leaves reservations alone. A stale access writes nothing, changes no reservation
and is answered with poison if it is a load, LR, SC or AMO, and with an error acknowledgment
otherwise, which includes a stale cbo. Cbo operations on a valid scratchpad address are
acknowledged and do nothing.

Registers
~~~~~~~~~

The three slice registers (``PARTITION``, ``FLUSH`` and ``STATUS``) and their access rules are
given in the interface chapter, section Slice registers and scratchpad. A register write that
finds the walker busy waits in the replay queue.

Errors
------

The addressed word of a lookup is checked with the syndrome from S1 and corrected in S2. Fills
check all four words of a beat. A corrected word found by a load is written back corrected, and a
newly found uncorrectable word is written back as poison, so neither is counted twice.
``o_err_corrected`` and ``o_err_uncorrected`` pulse once for every such word. A lookup finds at
most one, and a fill beat up to four, so the words beyond the first are kept in a count that
pulses one a cycle in the following cycles. The count saturates at 15, which only a long run of
fill beats with several bad words each can reach, and words beyond it are not counted. A dirty
way whose tag copies both fail counts as one uncorrectable word. Poison read back is reported
and not counted.

A way is valid with a tag error when a copy fails parity or both copies pass and differ. Such
a way never hits. In the set that a lookup reads:

- a clean way with a tag error is invalidated, so its line is fetched again,
- a dirty way with one good copy is evicted using the good copy, and a request that finds no
  good hit waits in the replay queue until the eviction is done,
- a dirty way whose copies both fail is invalidated, counted as uncorrectable, and the access
  that found it is answered with poison (an error acknowledgment for a store) and not performed.

``o_err_tag`` pulses for every operation that finds a tag error.

Reset
-----

``i_rst_n`` clears the valid and dirty bits, the MSHRs, the queues, the victim buffer, the
reservations and the walker, and sets k to 0. Dirty data held at that moment is lost, and the
RAM contents stay but are invalid. ``o_req_ready`` is low while ``i_rst_n`` is low and in the
first cycle after it rises, and no memory request or response is driven during reset. Memory
responses to requests issued before the reset must not arrive after it, which holds because
the memory switch is reset with the slice.

Memory port
-----------

``o_mreq`` comes from one output register, loaded with a victim-buffer row write if one is
waiting and with an MSHR row read otherwise. Ids 0 to 7 are MSHR reads, 8 to 11 victim-buffer
writes. Read data is always accepted into the fill queue. ``i_mrsp`` acknowledgments free
victim-buffer entries.

Protocol models
---------------

Two Murphi models in ``dv/murphi`` were checked before the RTL was written. ``make model`` runs
each with its decisions in place, which must pass, and again with each decision of the table
below turned off, which must fail.

The message model (``alp_slice_msg.m``) has two threads issuing two loads, stores or cbo.flush
each to two lines of one set, one way, one MSHR with a queue of two, a replay queue of two, one
victim-buffer entry and one in-order bank. The slice handles a request in one atomic step. It
checks that a line is in at most one way and never both cached and in the victim buffer, that a
load returns the last stored value, that memory is current when the slice holds no copy, the
per-source order of performed requests, and deadlock freedom.

The pipeline model (``alp_slice_pipe.m``) steps the S0 to S3 pipeline cycle by cycle. Two
threads issue two loads, stores, AMOs or cbo.flush each to two lines of one set. The model has
two ways, one MSHR with back-to-back replays and their generation number, the replay queue, one
victim-buffer entry, the RAM read in S0 with the two history registers, the tag compare in S1
and the invalidation register. A fill is one operation that writes the whole line and answers
a load at the head of the MSHR queue. It adds no hit to the operation behind it, so a lookup
whose compare preceded the fill's tag write misses. Its AMO reads in S0, answers in S2 and
writes in S3. The model has the late writes of AMOs and of the stores behind them, the forward
from S3 selected by the registered way compare of S1, the hold register for a cbo, and the
closed request port while an internal operation waits.

An MSHR is released in a cycle in which it is in its replay state with an empty queue and no
request joins it. A request of its line that reaches S2 in that cycle and hits passes over the
MSHR and is performed. One that misses joins the queue, and its replay fetches the line again
if the line is absent. The model has a single MSHR, so a request that misses in the cycle of a
release may take the released MSHR, which stands for another free one.

The replay queue is retried in passes. A kick starts a pass at the head, and the entries behind
it follow one a cycle without a kick. Every retry carries the queue's generation number, and a
retry whose generation is not the current one does nothing in S2. A live retry in S2 must be
that of the head. It pops the head when it succeeds. When it fails, it advances the generation
and sets the count of retries in flight to zero, and the next pass waits for a kick. The count
rises by one for every issue and falls by one for every pop, so a pop and an issue in one cycle
leave it unchanged and the issue position moves on by one entry. The kick is set by every event
that can free a resource (an MSHR replay, an MSHR release or a victim-buffer acknowledgment), by
a push into an empty queue and by a pop that leaves no retry in flight. It is cleared when the
head's retry is issued. The request port is closed in every cycle in which a retry is issued or
due, and a retry waits one cycle behind a late write. S0 and the port see the replay queue as
registered at the start of the cycle, so a retry issued in the cycle of a failure is stale, and
a kick is seen in the cycle after its event. For the other internal operations, S0 uses the
state that S2 leaves at the end of the same cycle.

The pipeline model checks that a line is in at most one way, that a valid way holds the latest
value and that loads and AMOs read it, the per-source order of performed requests, one write a
cycle on the write port, and deadlock freedom. It also checks that a new request enters S0 only
while the first replay-queue entry without a retry in flight lacks a resource (an MSHR, room in
the MSHR queue or the victim-buffer entry). An entry that waits only behind an older request of
its line is therefore retried before any new request enters. A head whose retry failed must not
be retried again before an event since its failure, and an MSHR with an empty queue may take in
only a request that missed. A run fails unless it reaches a retry that fails with another retry
behind it, a request that joins the replay queue while a pass runs, a hit that passes over an
MSHR with an empty queue, and a miss that joins one.

The model cannot show that a stream of requests keeps an MSHR allocated when hits join it.
The checker's liveness property only requires a state that satisfies it to be reachable from
every state, and every MSHR is released once the threads stop issuing. The model checks the step of
the stream instead, so with the pass-over turned off it finds a hit that joins an MSHR with an
empty queue.

============================= ========================================================= ==========================================
Decision                      Counterexample when it is turned off                      Directed test
============================= ========================================================= ==========================================
Replay queue first            A later request of a source overtakes its own request     ``model_order_replay_queue``
(message model)               waiting in the replay queue
Read waits for write-back     The fill is read from the bank before the victim write    ``model_wait_victim_buffer``
                              and returns old data
Acknowledge after bank ack    ``cbo.flush`` is acknowledged while its data is in flight ``ack_after_bank_write``
Forward recent writes         A load behind a store to the same row returns old data    ``store_load_same_row``
Remove invalidated ways       A lookup behind an invalidation hits the old line         ``model_invalidate_then_lookup``
MSHR before hit               A request right behind the fill misses, passes the MSHR   ``model_mshr_before_hit``
                              of its line and fetches the line into a second way
Replay queue before MSHR      A request joins the MSHR queue ahead of an older request  ``model_replay_queue_before_mshr``
(pipeline model)              of its line in the replay queue
Drop stale replays            A replay behind a failed one fetches the line a second    ``replay_refetch``
                              time (queue of three)
Forward late writes           A load behind an AMO of its line returns the old value    ``model_late_forward``
Followers write late          A store behind an AMO writes in the AMO's S3 cycle, two   ``model_late_follower``
                              writes on one write port
Retries back to back          A new request enters S0 while a request queued only       ``replay_queue_amo_stream``
                              behind a retry in flight waits for the next kick
Drop stale retries            A retry behind a failed one takes the MSHR or the room    ``replay_queue_failed_retry``
                              in its queue freed in between and pops the failed head,
                              which is never performed, and is itself performed twice
Kick kept through the pass    A victim-buffer acknowledgment in the cycle in which a    ``model_kick_at_failed_retry``
                              retry fails is lost, and the replay queue waits forever
Pop and issue move on         A retry issued in the cycle of a pop is issued again in   ``rq_pass_join``
                              the next cycle and reaches S2 after the first copy has
                              emptied the queue
Kick on events only           A request that joins the queue during a pass sets the     ``rq_pass_fail``
                              kick, so a pass whose head fails starts again at once
Pass over an emptied MSHR     A hit joins an MSHR whose queue has emptied, which stays  ``mshr_stream_release``
                              allocated while such requests arrive
Only hits pass over           A request right behind the fill of a lone load misses,    ``mshr_fill_pass_over``
                              passes over the MSHR and fetches the line into a second
                              way
============================= ========================================================= ==========================================

The replay-queue rule was found by the first version of the pipeline model, which had checked
the MSHR before the replay queue. A retry that fails for a full MSHR queue leaves the port open
until the next kick, so a later request of its line can reach S2 after a replay has made room.

With the kick turned off, every retry and every failure clear it instead of only a retry of the
head. Clearing it at every retry alone would lose an event only when the event comes in the
cycle of a failure and a stale retry is issued in that cycle. That needs five requests, which
the model does not have. A copy that clears the kick at every retry alone passes with replay
queues of two and of three, and a run with three requests per thread did not finish in five
minutes.

===================================== ========== ============
Run                                   States     Time
===================================== ========== ============
Message model                         291,181    2 s
Pipeline model                        1,466,313  67 s
Pipeline model, MSHR queue of three   1,257,861  56 s
Pipeline model, replay queue of three 1,936,205  88 s
Each run with a decision turned off              15 s or less
===================================== ========== ============

The times are those of the checker on two threads. With the generation and compilation of
every checker, and the mesh models of the router chapter, ``make model`` takes about six
minutes.

The models leave out LR/SC, the walker, tag parity, ECC and poison, the missed bit, kills,
response backpressure, more than one set, more than one MSHR, and more than one row per line.
The words of a row, the other half of a line, the fill's two beats and the late write-back of a
bad word found by a load are therefore not modelled, and the AMO of the pipeline model is an
increment, so the operations of the AMO unit are left to the testbenches.

Parameters and budgets
----------------------

================================== =======================================================
Quantity                           Value
================================== =======================================================
Local hit, handshake to response   2 cycles
Fill beat arrival to answer        3 cycles (fill queue, S1, S2)
Miss, handshake to answer          7 cycles plus the memory round trip, one more for a
                                   word in the second half
Mesh reservation lifetime          1024 cycles
Walk of 64 sets without dirty      about 6 cycles per set, from the RTL (not measured)
lines
Loads streaming through misses     0.48 a cycle (8 loads per line, 8-cycle memory), 256
                                   loads in 529 cycles (``make test-slice-directed``,
                                   ``streaming_misses``, printed with ``+stats``)
================================== =======================================================
