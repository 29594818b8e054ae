Trace unit
==========

``alp_trace`` records the program flow of the threads selected in ``TRACE_MASK`` as 64-bit
records (``trc_rec_t``) in a buffer of 1,024 records. Each thread reports its retirements,
traps, starts and stops on ``trc_evt_t`` one cycle after WB. A record former per thread turns
those events into records, a queue per thread holds them, a round robin per quad merges the
four queues of the quad, and a second round robin merges the eight quad streams into the
buffer, one record a cycle. Records are packed four to a row in a row register and written as
whole rows into one single-port macro (``fakeram7_256x256`` behind ``alp_ram_sp``), because the
macro has no write mask. The record format, the kinds and the register rules are given in the
interface chapter (section Trace). This chapter gives the unit's structure, timing and limits.

The unit's parameters exist so that a harness can build the merge path at a small size. The
cluster uses the defaults.

=============== ===================== ============================================================
Parameter       Default               Meaning
=============== ===================== ============================================================
``THREADS``     ``NUM_THREADS``       Threads traced (32, or 8 in the reduced build)
``GROUP``       ``THREADS_PER_QUAD``  Threads merged by one group (quad) round robin
``QUEUE_DEPTH`` 16                    Records per thread queue, a power of two of at least 4
``HOLD_ROOM``   12                    Free queue entries below which a traced thread is held, and
                                      from which a thread opens, in stall mode
``ROWS``        ``TRACE_ROWS`` (256)  Rows of four records in the buffer
=============== ===================== ============================================================

Record former
-------------

``alp_trace_former`` registers the thread's event at the unit's edge and forms that event's
records in the next cycle. ``TRACE_MASK`` and ``TRACE_CTRL[2]`` also pass one register, so a
mask change and an event that reach the unit's inputs in the same cycle are ordered as if the
mask change came first. ``TRACE_CTRL[0]`` goes straight to the unit's state register and takes
effect in the same cycle as the mask.

The former follows its thread whether or not it is traced. It keeps the thread's running state
(from ``start`` and ``stop``), the next pc (the ``target`` of the last retirement, trap or start),
the instructions retired since the thread's last record (0 to 4,095), and a 30-bit count of
cycles since the last record that entered the queue. That count is held at 0 while tracing is
disabled, so a record formed in the first cycle of a trace has delta 0. While the thread is not
traced the count stops at 2^30 - 1.

A thread is traced from its opening ``SYNC`` to its ``CLOSE``. It opens when tracing runs and its
mask bit is set, in the cycle of its ``start`` event or, if it is running already, in the cycle in
which the mask bit or the trace turns on. In stall mode the opening can wait for room in the
queue (section Stall mode). The thread closes in the cycle of its ``stop`` event, when its mask bit
clears and when tracing stops. An event in the cycle of an opening is traced, after the ``SYNC``.
An event in the cycle of a close other than a stop is not traced.

A cycle forms up to four records, always in this order:

===== ============ ===========================================================================
Slot  Kind         Formed when
===== ============ ===========================================================================
1     ``TIME``     Another record is formed and the cycle count exceeds 8,191, or the thread is
                   traced and the count has reached 2^30 - 1
2     ``SYNC``     The thread opens, or a ``SYNC`` is owed after a loss
3     main         ``BRANCH``, ``MRET``, ``SEQ`` or ``TRAP`` from the event
4     ``HANDLER``  The event is a trap
5     ``CLOSE``    The thread closes with no ``SYNC`` owed
===== ============ ===========================================================================

``CLOSE`` excludes slots 2 to 4, so no cycle has more than four. The first record after a
``TIME`` has delta 0, and so have the later records of a cycle. A ``SYNC`` in the same cycle as a
main record resets the retired count first, so the main record's count covers its own
instruction only. A ``TIME`` at the saturated count keeps the time exact across an idle stretch
of more than 2^30 cycles. A gap while the thread is not traced is reported as 2^30 - 1 at most.

The former assumes three rules of the event input, which its assertions check: ``retire`` and
``trap`` never come together, ``stop`` comes in a cycle of its own (the thread is drained before
it stops), and ``start`` comes only while the thread is stopped.

Losses
~~~~~~

The queue takes the first records of a cycle that fit, in order. While a thread is traced in drop
mode, the last free entry of its queue is kept for its ``CLOSE``. In drop mode a record that does
not fit is lost, counted in ``TRACE_LOST``, and the thread owes a ``SYNC``. Every later record of
the thread is lost until the owed ``SYNC`` fits, which is then formed with count 2 and the next
pc as target. An owed ``SYNC`` that still does not fit is not counted again. A ``SYNC`` that does
not fit but is the only record refused stays owed with its own count (0 or 1). A thread that
closes while it owes a ``SYNC`` forms no ``CLOSE``, and its next ``SYNC`` in the same trace has
count 2. The former forgets a loss while tracing is off, so a loss never carries into the next
trace.

Stall mode
~~~~~~~~~~

In stall mode, while tracing runs and the thread's mask bit is set, the former raises ``o_hold``
in the cycle after its queue's free entries, less the records pushed in this cycle, fall below
``HOLD_ROOM``. The hold reads ``TRACE_CTRL[0]``, ``TRACE_CTRL[1]`` and the mask bit at the unit's
inputs, so it follows a change of any of them one cycle later, and it is low from the cycle after
tracing stops. The thread registers the hold, because the path crosses the cluster, and its ID
issues nothing in the cycle after the hold is high. A thread whose mask bit is set but which is
not traced yet, stopped threads included, is held by the same rule.

A stretch that is due to open in stall mode opens in the first cycle in which the queue has
``HOLD_ROOM`` free entries. The former sees a ``start`` two cycles after the thread started, and
the thread can issue its first instruction in that cycle at the earliest. A thread whose hold is
high in the cycle in which the former sees its ``start`` and in the cycle before has therefore
issued nothing, and while the hold stays high it opens with three free entries (its ``SYNC``, a
``TIME`` and a ``CLOSE``). Until it opens, the thread forms no record and its instructions are not
traced. The ``SYNC`` then has the count of the opening (0, or 1 after a start) and the next pc as
target, and its delta counts from the thread's previous record. A thread that is traced when
stall mode is set closes in the first cycle of stall mode if its queue has fewer than
``HOLD_ROOM`` free entries, and opens again by the rule above. That ``CLOSE`` always fits,
because drop mode keeps an entry for it.

``HOLD_ROOM`` is 12. Take a cycle in which the thread's hold register is low. The former's hold
was low a cycle earlier, so the queue had ``HOLD_ROOM`` free entries at the start of that earlier
cycle. From that cycle on, at most seven instructions can still produce records: one each in the
thread's EX, MEM and WB, the one in the thread's event register and the one in the unit's event
register, all as they stand in the earlier cycle, and the two that ID issues in the two cycles
(the thread chapter, section Trace events, gives the first four). They form at most eight
records, because only the last of them can trap and a trap forms two. One ``TIME``, a ``SYNC``
owed from drop mode and one ``CLOSE`` can come in the same window, which gives 11. An opening
needs the same room, with its own ``SYNC`` in place of the owed one. ``HOLD_ROOM`` must be at
least 8 more than the number of instructions that the thread can have past ID and not yet
reported, and 12 leaves one entry spare. With these rules no record is lost from the first cycle
of stall mode on.

Queue and merges
----------------

``alp_trace_queue`` is a circular buffer of ``QUEUE_DEPTH`` records that takes up to four
records a cycle and gives one. Its free count is a register, so the former's decision depends
on no path through the merges.

``alp_trace_merge`` is the round robin of both merge levels. It offers one record in an output
register and loads it whenever the register is empty or taken, from the input that
``alp_rr_arb`` grants. A group merge per quad takes the four queues, and the cluster merge takes
the eight group registers. The buffer takes a record in every cycle, so the cluster merge never
waits, and a group register waits at most seven cycles for its turn. Each thread's records pass
through one queue and two registers, so they reach the row register in the order in which they
were formed.

Buffer
------

``alp_trace_buffer`` counts the write pointer (``TRACE_WPTR``), packs records into the row
register at slot ``WPTR[1:0]`` and writes the row at ``WPTR[9:2]`` in the cycle after its fourth
record. That write takes the row register as it stands before the edge at which the next row's
first record arrives, so no second row register is needed. The first record of a row clears the
other three slots, so the unused records of the last row read 0. When the pointer passes 1,023
it wraps to 0 and sets the wrapped flag.

While tracing is not active the macro serves reads. The buffer registers ``TRACE_RPTR``, reads the
row that holds it into the row register unless that row is already there, and registers the
selected record with the pointer that it belongs to (``o_data``, ``o_data_ptr``, ``o_data_valid``).
The control block grants a ``TRACE_DATA`` read only when the trace unit reports the record for the
pointer that it holds. Counted from the cycle of a ``TRACE_RPTR`` write or of the
``TRACE_DATA_HI`` read that moved the pointer, a read is granted from the fourth cycle on when the
pointer stayed in its row, and from the sixth when the row must be read.

Stopping
--------

=========== ======================================================================================
State       Behavior
=========== ======================================================================================
``IDLE``    Tracing is not active. ``TRACE_CTRL[0]`` set starts a trace: the write pointer, the
            wrapped, full and stopped flags and ``TRACE_LOST`` are cleared, and tracing runs from
            the next cycle. After a trace that a full buffer stopped, the enable must have been
            low before it starts another
``RUN``     Tracing runs. ``TRACE_CTRL[0]`` clear, or a full buffer in stop mode, stops it
``DRAIN``   No former opens a thread, forms a record other than the closing ones of the first
            cycle, or holds its thread. After three cycles the state waits until every queue
            and merge register is empty and no row write is pending
``FLUSH``   The last partial row is written, if ``WPTR[1:0]`` is not 0
``LAST``    The row write takes place. The stopped flag is set with the return to ``IDLE``, and
            its pulse sets ``IRQ_STATUS`` bit 5 one cycle later
=========== ======================================================================================

In stop mode the buffer counts as full once the write pointer reaches 1,024 less the reserve of
``THREADS x QUEUE_DEPTH + 2 x GROUPS + 2`` records, that is at record 494 in the full build and
890 in the reduced build, or at once if the buffer has wrapped. The reserve holds every queue
entry and every merge register, and once more every group register, because records that leave
the queues in the cycle of the decision make room for closing records. The full flag is set with the change
to ``DRAIN``, and one cycle later its pulse sets ``IRQ_STATUS`` bit 4 and clears
``TRACE_CTRL[0]``. No record is written past index 1,023 in a trace that ran in stop mode from
its start.

The empty test in ``DRAIN`` is registered. Once the formers have formed their closing records,
records only move toward the buffer, so an empty state seen one cycle late is still empty.

``TRACE_LOST`` is counted in three stages: the lost records of the four threads of a group are
summed into a register, the group sums into a second register, and the counter adds that sum.
The counter stops at all ones and, as the error counters, has no 32-bit carry chain. A
``TRACE_LOST`` write reaches the counter as a pulse that the control block and the unit each
register, so the count is reloaded three cycles after the write is granted. The control block
returns 0 for a ``TRACE_LOST`` read in the two cycles between, so that a read granted after the
write never returns the old count.

Ports
-----

``alp_trace``
~~~~~~~~~~~~~

=================== ===== ======= ==============================================================
Port                Dir   Width   Description
=================== ===== ======= ==============================================================
``i_clk``           in    1       Clock
``i_rst_n``         in    1       Reset from the unit's own leaf of the reset pipeline
``i_evt``           in    T       Events of each thread (``trc_evt_t``)
``o_hold``          out   T       Hold of each thread's issue, registered
``i_enable``        in    1       ``TRACE_CTRL[0]``
``i_stall``         in    1       ``TRACE_CTRL[1]``, stall mode
``i_stop_mode``     in    1       ``TRACE_CTRL[2]``, stop when full
``i_mask``          in    T       ``TRACE_MASK``
``i_rptr``          in    P       ``TRACE_RPTR``
``i_lost_clear``    in    1       Pulse on a ``TRACE_LOST`` write
``o_active``        out   1       ``TRACE_STATUS[0]``, the state is not ``IDLE``
``o_full``          out   1       ``TRACE_STATUS[1]``
``o_stopped``       out   1       ``TRACE_STATUS[2]``
``o_wrapped``       out   1       ``TRACE_STATUS[3]``
``o_wptr``          out   P       ``TRACE_WPTR``
``o_lost``          out   32      ``TRACE_LOST``
``o_full_set``      out   1       Pulse when the buffer becomes full, ``IRQ_STATUS`` bit 4
``o_stopped_set``   out   1       Pulse when tracing has stopped, ``IRQ_STATUS`` bit 5
``o_data``          out   64      Record at ``o_data_ptr``
``o_data_valid``    out   1       ``o_data`` holds the record at ``o_data_ptr``, tracing not active
``o_data_ptr``      out   P       The read pointer that ``o_data`` belongs to
=================== ===== ======= ==============================================================

T is ``THREADS`` and P is ``log2(ROWS x 4)`` (10). Every output is a register.

``alp_trace_former``
~~~~~~~~~~~~~~~~~~~~

Parameters ``QUEUE_DEPTH`` and ``HOLD_ROOM``. R is ``log2(QUEUE_DEPTH + 1)``.

=================== ===== ======= ==============================================================
Port                Dir   Width   Description
=================== ===== ======= ==============================================================
``i_thread``        in    5       Thread number written into the records
``i_evt``           in    73      The thread's event, registered here
``i_trace_on``      in    1       Tracing runs (state ``RUN``)
``i_mask``          in    1       The thread's mask bit, registered by the caller
``i_hold_allow``    in    1       Stall mode, enable and mask bit at the unit's inputs
``i_room``          in    R       Free entries of the thread's queue
``o_push_count``    out   3       Records pushed this cycle, 0 to 4
``o_push_rec``      out   4 x 64  The records, the first ``o_push_count`` valid, in order
``o_lost``          out   3       Records lost this cycle
``o_hold``          out   1       Hold of the thread's issue, registered
=================== ===== ======= ==============================================================

``alp_trace_queue``
~~~~~~~~~~~~~~~~~~~

Parameters ``DEPTH`` (a power of two) and ``PUSH_MAX`` (4). The caller never pushes more than
``o_room``.

=================== ===== ======= ==============================================================
Port                Dir   Width   Description
=================== ===== ======= ==============================================================
``i_push_count``    in    3       Records pushed, the first of ``i_push_rec``
``i_push_rec``      in    4 x 64  Records in order
``o_room``          out   R       Free entries, a register
``o_valid``         out   1       The oldest record is offered
``i_ready``         in    1       It is taken
``o_rec``           out   64      The oldest record
=================== ===== ======= ==============================================================

``alp_trace_merge``
~~~~~~~~~~~~~~~~~~~

Parameter ``INPUTS``. An offered input record must stay until ``o_ready`` takes it, and the
output stays until ``i_ready``.

=================== ===== =========== ==========================================================
Port                Dir   Width       Description
=================== ===== =========== ==========================================================
``i_valid``         in    INPUTS      Records offered
``o_ready``         out   INPUTS      The granted input is taken, at most one
``i_rec``           in    INPUTS x 64 Records
``o_valid``         out   1           Output register holds a record
``i_ready``         in    1           The output is taken
``o_rec``           out   64          Output record
=================== ===== =========== ==========================================================

``alp_trace_buffer``
~~~~~~~~~~~~~~~~~~~~

Parameter ``ROWS``. Records arrive only while ``i_active`` is high, and ``i_flush`` only with no
record arriving and no row write pending.

=================== ===== ======= ==============================================================
Port                Dir   Width   Description
=================== ===== ======= ==============================================================
``i_valid``         in    1       A record arrives and is always taken
``i_rec``           in    64      The record
``i_start``         in    1       Clear the write pointer and the wrapped flag
``i_flush``         in    1       Write the partial row
``i_active``        in    1       Tracing active: the macro writes, reads return nothing
``o_wptr``          out   P       Write pointer
``o_wrapped``       out   1       The pointer has wrapped
``o_write_busy``    out   1       A row write takes place in this cycle
``i_rptr``          in    P       Read pointer
``o_data``          out   64      Record at ``o_data_ptr``
``o_data_valid``    out   1       ``o_data`` is valid
``o_data_ptr``      out   P       Pointer of ``o_data``
=================== ===== ======= ==============================================================

Assertions
----------

Every module ends with its assertions. The queue checks that no push exceeds the free entries,
that its counts agree and that an offered record holds. The merge checks one grant, a grant only
of an offered input and a held output. The former checks the event rules above, at most four
records a cycle, nothing pushed while tracing is off and the thread closed, no loss remembered
once tracing is off, and the rules of stall mode: an opening has the room given above, and no record is lost while the hold is allowed (as
registered with the mask) or in the cycle after, in which a mask clear or a trace stop closes the
thread.
The buffer checks that records arrive only while active, that reads and writes of the macro
never meet, and that a flush comes alone. ``alp_trace`` checks that no hold is raised after
tracing stops, that the path is empty at ``FLUSH``, and that a trace in stop mode from its start
never wraps. In simulation it also keeps a reference queue per thread of the records pushed and
checks that every record placed in the row register is the oldest of its thread.

Implementation
--------------

``make synth-unit UNIT=alp_trace`` builds the unit with the full configuration. The queues hold
most of its 37,000 registers. Synthesis meets the 2,500 ps clock by its estimate of the layout,
with 100 ps to spare at the aim of 0.98. The longest path runs from the trace state through the
former's stretch and slot selection and the free count into the queue's entries. The pessimistic
report of ideal wires, taken before repair, misses the clock by 1 ps on a path from the former's
registered start event through the same logic to the queue's write pointer. The cycle count of the former takes its reload from whether any record is
offered and any entry is free, not from the pushed count, because the count's own increment is as
long. The unit is in ``REDUCED_UNITS``, so the reduced build synthesizes and lays it out on its
own.

Verification
------------

The unit testbench and the bounded proofs of the formers, queues and group merge are described
in the verification chapter and the formal proofs chapter (sections Trace unit). ``make top-regs``
and ``make top-regs-reduced`` check the trace registers in the cluster, with a trace of no thread.
