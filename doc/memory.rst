Memory switch and banks
=======================

The local memory is held in ``NUM_BANKS`` banks of ``BANK_ROWS`` rows of 288 bits, each row four
(72,64) SECDED code words. ``alp_mem_switch`` connects the ``NUM_MREQ`` memory requesters to the
banks, and ``alp_bank`` wraps one bank's RAM. Requests and responses carry code words end to end,
so nothing in the switch or the bank decodes or encodes data.

Requesters
----------

Requesters are numbered in a fixed order.

=========================================  ========================================
Index                                      Requester
=========================================  ========================================
0 to ``NUM_SLICES`` - 1                    Data cache slices
``NUM_SLICES`` to ``MREQ_BLOCK`` - 1       I-caches, one per quad pair
``MREQ_BLOCK``                             Block engine
``MREQ_CTRL``                              Memory window of the control block
=========================================  ========================================

A request (``mreq_t``) is one 32-byte row of the logical local memory, ``row`` being the local
offset divided by 32. A write carries the whole row. The response (``mrsp_t``) returns the row for a
read, or ``ack`` = 1 for a write, with the requester's 4-bit ``id``. A write acknowledgment is
sent only after the bank has written the row, so a requester that has seen it knows that every
later read from any requester returns the new data.

``o_mreq_ready`` is low until every bank has finished its power-up sweep, and otherwise depends
only on the requester's own input queue. Responses have no ready. A requester must only issue
reads whose data it can accept, and must keep at most 16 requests outstanding so that its ids
stay unique.

Structure and latency
---------------------

Each requester feeds a two-entry input queue. The bank and bank row are computed from the
logical row before the queue, so that each bank's round robin only compares a registered bank
number. Every bank runs its own round robin over the queue heads that address it. The winner is
registered into the bank, which accesses its RAM in the next cycle, and the read data goes into a
four-entry return queue of that bank. Every requester then runs a round robin over the return
queue heads addressed to it and registers one response a cycle.

A bank may have at most four accesses between grant and the removal of their response from the
return queue. These credits cover the round trip, so every bank can start one access every cycle
and the switch moves up to 32 bytes a cycle per bank.

===================================================  ==========
Path                                                 Cycles
===================================================  ==========
Request handshake to response at the requester,      5
unloaded
Bank accesses per cycle                              1
Return queue entries (credits) per bank              4
===================================================  ==========

Ordering
--------

A requester's queue is first-in first-out over all banks, and each bank's accesses and return
queue are in order, so the responses of one requester and one bank arrive in the order of the
requests. Responses from different banks may arrive in any order, which the ids resolve. Requests
of different requesters to one row are ordered by the bank's round robin. A requester waits for
the write acknowledgment when another requester must see its data.

Window lock
-----------

Every write carries a whole row, so the memory window merges a 32-bit write by reading the row
and writing it back. To keep another requester's write out of that gap, a read of ``MREQ_CTRL``
with id ``MREQ_ID_LOCK`` (all ones) locks its bank when it is granted. While the lock is held,
the bank's round robin skips the queue heads of other requesters that are writes. Their reads
and every request of ``MREQ_CTRL`` are still granted. The grant of any ``MREQ_CTRL`` write
releases every lock, also one on another bank, because a defect-map write between the window's
read and write can move the row to another bank. A cluster reset clears the locks.

A bank performs its accesses in grant order, so a write granted before the lock read is
performed before it, and one granted after the release is performed after the window's write.
The lock covers the bank rather than the row, which keeps a row compare out of the grant path.
Writes of other requesters to a locked bank wait for the window's read, merge and write grant,
and a write at the head of a requester's queue also holds back that requester's later requests.
The window always sends its write once its read is answered, so every lock ends.

Bank remap
----------

``i_bank_defect`` comes from the control block's BANK_DEFECT register, with the absent banks of a
reduced build forced to 1. Memory is the good banks' total, ``MEM_SIZE`` = good banks x
``BANK_ROWS`` x 32 bytes, contiguous from offset 0. It is split into ranges whose bank counts are
the binary digits of the good-bank count, largest first. Each range takes the next good banks in
ascending order and deals its lines round robin over them. With seven good banks, for example,
the first 4 x 4096 lines go to the four lowest good banks, the next 2 x 4096 to the next two, and
the last 4096 to the highest.

A line (two rows) always stays in one bank. With ``C`` the line number divided by the lines per
bank and ``G`` the good-bank count, line ``L`` falls into the range of the highest bit ``j`` in
which ``G`` is 1 and ``C`` is 0 while all higher bits agree. Then

* bank index among the good banks = (``G`` with bits ``j`` and below cleared) + ``L`` mod 2^j,
* bank line = (``L`` - range start) shifted right by ``j``,
* bank row = bank line x 2 + the row's half.

With all eight banks good this gives bank = ``line[2:0]`` and bank row = ``{line[14:3], half}``.
The logic has no adder in the request path beyond compares and shifts. The ordered list of good
banks and their count are registered from ``i_bank_defect``, so a new map takes effect one cycle
after the register write. The map can change only while every thread is stopped and the block
engine is idle. Rows at or above ``MEM_SIZE`` are refused by the thread and the window before
they reach the switch. If one arrives anyway it is mapped to some good bank.

Banks
-----

``alp_bank`` keeps its rows in parts of at most 2048 rows, each an ``alp_ram_sp`` that maps to
the PDK's one-port macros (a 256 KB bank is four parts of eight 2048 x 39 macros). Macros start
with random contents, which decode as uncorrectable in most words. After reset each bank therefore
writes a zero code word (all 288 bits 0, a valid code word of zero data) to every row, one row of
every part a cycle, and then reports ``o_init_done``. The switch accepts requests once every bank
is done, 2049 cycles after reset in the full build and 513 in the reduced one
(``make test-mem``). The control block shows this as MEM_STATUS[0]. Every cluster reset repeats
the sweep, so the contents of local memory do not survive a reset.

Verification
------------

``make test-mem`` runs ``dv/units/mem`` in the full and the reduced configuration. The testbench
connects the switch to the real banks and macro models and checks:

* that no request is accepted during the sweep and that every row read afterwards holds a zero
  code word (the macro models start random),
* random reads and writes of random rows from every requester with random gaps, then every
  requester on one bank, against a row model, with per-requester and per-bank response order
  and one response per request,
* that a read by another requester issued after a write acknowledgment returns the new data,
* read-modify-writes of ``MREQ_CTRL`` with the lock id, racing whole-row writes of every other
  requester to the same rows. A check at the bank ports fails any other write that reaches a
  row between the lock read and the following ``MREQ_CTRL`` write, each writer reads its row
  back after the acknowledgment and must find every word outside the window's word, and every
  row is finally compared with the last write its bank performed,
* that a lock is released when its write goes to another bank after a defect-map change, and by
  a cluster reset,
* a write and read back of the whole memory under defect maps 00, 10, 81, 6B and FE (absent
  banks added in the reduced build), with no request ever reaching a defective bank,
* the remap of every line under each of the 256 defect maps against an independent function
  that builds the ranges and divides.
