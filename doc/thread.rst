Thread and quad
===============

A thread (``alp_thread``) is an in-order RV64IMAFD hart with Zicsr, Zifencei, Zicbom and
Zicntr, machine and user modes, and no compressed instructions. It has five stages and issues
at most one instruction a cycle. Loads, AMOs and FPU operations leave the pipeline at MEM and
retire at WB while their result is still pending, so a thread keeps several memory accesses in
flight and stalls only when an instruction needs a result that has not come back. Four
threads and one FPU form a quad (``alp_quad``).

The address map, the custom CSRs ``mbar`` and ``msterr``, placement and the error responses
are specified in Interface. This chapter refers to them and does not repeat them.

Pipeline
--------

===== ======================================================================================
Stage Work
===== ======================================================================================
IF    Prefetch buffer lookup, next-block request to the I-cache, fetch PMP check
ID    Decode, register read, scoreboard and hazard check, issue, prediction of JAL and
      backward branches
EX    Operand select, ALU, branch resolution, address add and placement hash, multiplier
      operand register, poison check
MEM   Placement decode and launch, PMP check beside the launch, FPU request, CSR access,
      interrupts, FENCE and WFI waits, multiplier digit products
WB    In-order retire, trap and return, first register file write port, multiplier
      reduction and final add
===== ======================================================================================

Issue requires that the whole back end advances, because forwarding assumes it, and that the
trace unit does not hold the thread (Trace events). An
instruction that must wait in MEM (a memory operation without a free slot, an FPU request that
is not accepted, a FENCE) holds EX and ID behind it. EX keeps the forwarded operands of a held
instruction in its own registers, so its sources may move on.

Prefetch buffer
~~~~~~~~~~~~~~~

The buffer has two entries of one 32-byte block each, 16 instructions in all. IF offers the
instruction at the fetch pc whenever its block is valid in the buffer. When the current block is
present or requested, the next sequential block is requested if it can be fetched, and otherwise
the current block is requested. The request port carries a fresh request every cycle. A request that the I-cache
does not take may be withdrawn or replaced, so a redirect never waits for a stale block. At most
two requests are in flight, and a response fills the entry of its request in request order. A
response for an entry dropped by a flush is discarded.

Two rules keep short loops in the buffer:

* A redirect from a backward branch or JAL marks its target block as a loop head. Sequential
  prefetch does not evict the head or the block after it while the pc stays in these two blocks,
  and a miss while a transfer is still in ID or EX does not evict either of them.
* A block whose response contains a backward branch or JAL reaching no more than 64 bytes back
  and out of the block keeps the block before it against prefetch.

Instructions are fetched only from the own cluster's local memory below ``MEM_SIZE``. A block
outside it, or denied by PMP for execution, is never requested, and its instructions raise an
instruction access fault. A block returned with an error (I-cache parity or a poisoned word)
raises the same fault for each instruction read from it. The buffer is emptied when the thread
starts and when an MRET, a FENCE.I or a write to a ``pmpcfg`` or ``pmpaddr`` CSR retires.

Redirects
~~~~~~~~~

JAL and conditional branches with a negative offset are predicted taken in ID, whether or not
they issue in that cycle. A target that is not word aligned is not predicted and is left to EX.
Other branches are predicted not taken. EX resolves every branch and redirects on a
misprediction. JALR redirects from a register one cycle after EX, which keeps the address add on
forwarded operands off the fetch pc. While a JALR is in EX, nothing issues. WB redirects on a
trap, an MRET and on the serializing instructions (FENCE.I and PMP CSR writes), and refetches
from the next pc for the last two. The vectored target of the software interrupt is added as
``mtvec`` is written, so the trap redirect only selects a register.

This departs from the architecture's Thread unit section, which resolves every branch in EX
and predicts none. The redirect and prefetch behaviour given here is that of the RTL at the time
of writing, and each figure in Latencies says whether it was read from the RTL or measured.

Issue and the scoreboard
------------------------

ID reads two integer and three FP sources and compares them against EX, MEM and WB. A result
in MEM or WB is forwarded. A source that is written by a load, an FPU operation, a multiply or a
CSR read still in EX, by a load, FPU operation or multiply in MEM, or by a multiply in WB, stalls
issue. An ALU result is forwarded from MEM to the next instruction, so dependent ALU
instructions issue back to back. The register files forward the in-order writes of the same
cycle to the reads. A late result written in the same cycle is still marked in the scoreboard,
so its readers take it from the slot or the FPU result register, and the register files do not
forward the second port. The one exception is a product, which ID takes from the product
register as it is written.

The issue decision depends on an answer arriving in the same cycle only through the slots that
the instruction waits for. Every other term of the hazard check comes from registers, and the EX
registers load from ID in every cycle in which EX does not hold, with the EX valid bit alone
recording the issue.

The scoreboard holds one entry per register (integer and FP apart) that waits for a late
result, with the source of that result (one of four load slots, or the FPU result register). An
entry is set as a load, AMO, LR, SC or FPU operation retires at WB, and cleared when the second
write port writes the register. A reader of a pending register issues as soon as its slot or
the FPU result register holds the value, and takes the value from there in EX. A later writer of
a register waits until every earlier late result to that register has been written, unless it
is written in the same cycle. CSR reads write in order at WB and are not scoreboarded.
Multiplies are not scoreboarded either, because their write follows WB by exactly one cycle.
Their readers wait on the pipeline stages as given above, and an instruction other than a
multiply does not issue while a multiply to its destination is in EX, because the two writes
would fall in the same cycle.

Load slots and late results
---------------------------

Each thread has four load slots. A load, LR, SC or AMO allocates the lowest free slot at launch,
and a memory instruction waits in MEM while no slot is free. The slot records the destination,
size, sign, FP flag and whether the target is the mesh, and its 2-bit generation advances on
every allocation, as described in Stale generations. A request carries the slot number and
generation, and a response fills the slot only if both match and the slot is waiting. The slot
sign- or zero-extends the data and NaN-boxes an ``flw`` result. Stores and cbo operations take
no slot, and their requests carry the store epoch in the slot and epoch fields instead (Remote
timeouts).

A slot passes through these states:

============== ================================================================================
State          Meaning
============== ================================================================================
Free           Can be allocated
Busy           Request launched, answer outstanding
Full           Data and poison held, waiting for the write port
Quarantine     Timed out and written with poison, the late answer still expected
============== ================================================================================

A slot is released without a write when its instruction traps at WB, for example on a PMP
fault. A slot becomes eligible for the write port only after its instruction has retired.

The second write port of each register file takes one late result a cycle. A product has the
port in the cycle after its multiply retires, and the other results wait where they are held.
Among these an oldest-first arbiter picks the full slots and the FPU result register by the
order in which they became full. Sources that fill in the same cycle are ordered by index, the
FPU register last. When
nothing is waiting and no other result completes in the same cycle, an answer frees its slot at
once and goes to the register file from a register in the next cycle, which blocks the arbiter
for that cycle. That register loads in every cycle, from the switch port when its answer fills a
busy slot and from the own quad's port otherwise. The own quad's answer arrives late in the
cycle, and this keeps it off the decision whether the answer goes through. A reader takes the
value from the slot in that cycle, and a later writer of the register may issue as the answer
arrives. No answer goes straight through while a multiply is in WB, because its product
takes the port in the next cycle. The FPU result register is accepted into only while it is
empty, so every FPU result finds room.

A stream of multiplies could keep the port indefinitely. Multiply issue therefore holds in ID
once products have taken the port in four cycles (``MUL_WAIT``) while some result was waiting,
and resumes in the cycle after no result waits any longer. A waiting result loses the port to
at most eight products, the four counted and the four already past ID when the hold begins.
Behind at most one answer passing straight through and four older results, a load answer or
FPU result is written at most 14 cycles after it arrives. No product or waiting result is
dropped, because the product register, the slots and the FPU result register are not refilled
before they are written.

Remote timeouts
~~~~~~~~~~~~~~~

A load slot that waits for the mesh counts ticks of the control block (``i_tick``, one every
``TICK_PERIOD`` cycles). At its third tick without an answer, between two and three tick periods
after launch, the slot completes with data zero and poison set and is written like any
other result. If the answer has not arrived by the time the slot is written, the slot is
quarantined until the answer arrives or seven ticks have passed since the timeout. An answer
that arrives while the slot is full or quarantined is discarded. A quarantined slot is not
allocated. Answers to the own slice and other slices of the cluster are never timed out.

Stores are counted rather than tracked. The thread counts unacknowledged stores, cbo operations
and register writes in two 6-bit counters, the remote count for stores to another cluster and
the local count for every other target. A further store waits in MEM while either counter is at
63. A store-type request sets its ``gen`` return field to 1 (``GEN_STORE_REMOTE``) if it goes to
the mesh and to 0 otherwise, and its acknowledgment, which echoes ``gen``, is counted against the
same counter. Every target in the cluster answers, so the local count never expires and its
acknowledgments are never dropped. FENCE, ``.rl``, a stop and ``o_drained`` wait for both counts.
An acknowledgment with the error flag sets ``msterr`` if it is local or of the current epoch.

Every store carries the thread's 4-bit store epoch (``STORE_EPOCH_W``), its upper two bits in
the ``slot`` return field and its lower two in ``epoch``, and only remote acknowledgments of the
current epoch are counted. While the remote count is not zero, three ticks without such an
acknowledgment expire it: the remote count is cleared, ``msterr`` is set and the thread moves to
another epoch. Stores are held in MEM in the cycle of the expiry. The local count is not touched,
so a FENCE after a timeout still waits for the local stores.

An epoch is not used again while an acknowledgment of it may still come. At an expiry the remote
count, less the acknowledgments that arrive in the same cycle, becomes the owed count of the
expiring epoch, and the thread moves to the next epoch, counting up and wrapping, that owes
nothing. An acknowledgment that arrives in the cycle of the expiry is absorbed by it and is not
counted in ``ERR_MESH``. An acknowledgment of an owed epoch decrements that epoch's owed count and
is dropped. A store that waits in the launch register at the expiry keeps the old epoch and is
owed with the rest.

An expiry that finds all fifteen other epochs owed leaves the thread without an epoch to count
in, unless the expiring epoch itself owes nothing, in which case the thread keeps it. Without an
epoch, a store to another cluster does not wait but raises a store access fault (cause 7) in MEM
with ``mtval`` set to the address. The first owed epoch to drain becomes the current one, and
remote stores are taken again. Stores and cbo operations within the cluster, loads, atomics and
FENCE are not affected, so a trap handler can still write its stack. A cbo to a remote address
retires without a request as always.

An acknowledgment that is lost for good, because the request or the acknowledgment was dropped
for a bad return parity, keeps its epoch owed until the thread's own cluster is reset. Neither a stop nor a
start clears the owed counts. Sixteen epochs therefore allow fifteen such losses. After the
fifteenth, the next expiry leaves the thread without an epoch, and its stores to other clusters
fault until the expiring epoch drains, or for good if that epoch's acknowledgments are lost too.
The way out is a reset of the thread's own cluster.

Stale generations
~~~~~~~~~~~~~~~~~

A quarantine that ends by its seven ticks marks the slot's generation as stale in a 4-bit mask
per slot, because its answer can still arrive. An answer to a stale generation clears the mark
and is dropped. An allocation takes the first generation after the current one, counting up and
wrapping, that is not marked, so a late answer can never fill a newer load, however many times
the slot has been used since.

A slot whose four generations are all marked is out of use and is never allocated. An answer
that is lost for good (a request dropped for bad return parity) therefore takes one generation
of one slot until the cluster is reset, and neither a stop nor a start clears the marks. A
thread waits for a slot only while some slot is still in use, and such a slot is freed within
ten tick periods. When all four slots are out of use, a load, LR, SC or AMO does not wait but
raises an access fault in MEM (cause 5 for a load or LR, 7 otherwise) with ``mtval`` set to the
address, so the thread never waits forever on answers that may not come.

Every response that the thread drops is counted in ``ERR_MESH``: a load answer that fills no
slot (its generation does not match, or the slot is not waiting for it) and a remote
acknowledgment of any epoch but the current one, owed or not. The thread reports each drop as a
one-cycle pulse on ``o_rsp_stale``, one cycle after the answer. Both ports can drop an answer in
the same cycle, and the second pulse then follows in the next cycle.

Register poison
---------------

Every integer and FP register has a poison bit, written by a load from the response (an
uncorrectable word, a failed remote request or a timeout). The fault on a poisoned source and
its two exempt reads are given in Interface, Error responses. The thread checks sources in EX
and raises the fault with cause 5.

``mscratch`` has its own poison bit. ``csrrw`` to ``mscratch`` replaces the bit with the poison
of its source. ``csrrs`` and ``csrrc`` fault on a poisoned source like any other read, so only
``csrrw`` moves the bit. A read of ``mscratch`` writes the bit into its destination with the
value, so ``csrrw sp, mscratch, sp`` swaps a poisoned ``sp`` out and later back without a
fault, and a handler that begins with that swap never faults on its own first instruction.
Every other register write clears the bit, and a multiply result is never poisoned.

Multiplier
----------

The multiplier has three stages, each of which starts from a register, so no forwarding select
feeds a digit product. EX registers the operands as the multiply moves to MEM. MEM forms the
sixteen 16 x 16 digit products and the sign correction. WB packs them into nine rows, reduces
them with a carry-save tree in four levels, adds and selects the result into the product
register. The multiply retires at WB, and its product is written through the second port in
the next cycle, ahead of every other late result (Load slots and late results). A multiply can
start every cycle. A dependent instruction reads the product as it is written and enters EX four
cycles after the multiply. All MUL forms of RV64M are supported. Integer divide and remainder
go to the quad FPU.

FPU interface
-------------

FP arithmetic, compares, conversions and integer divides are sent to the quad FPU from MEM. The
thread resolves the dynamic rounding mode before sending, and a reserved mode, or any FP
instruction while ``mstatus.FS`` is Off, raises an illegal instruction exception. FP moves, sign
injection and ``fclass`` execute in the thread. FP instructions raise no traps.

A request that is offered stays unchanged in MEM until it is taken. The thread counts its
requests in flight, from acceptance until the result enters its result register, and sends no
request at 15. The FPU itself refuses a thread with nine results in flight (Quad FPU, Ports).
The flags of every result are ORed into ``fflags`` as it enters the result register. A read of
``fflags`` or ``fcsr`` waits in MEM until no FPU result is in flight. ``FS`` becomes Dirty,
unless it is Off, when an FP register write leaves MEM, when any FPU result arrives, whatever
its flags, and when a CSR instruction writes ``fflags``, ``frm`` or ``fcsr``.

Latencies
---------

Cycles are counted as bubbles seen by a dependent or following instruction in EX, with every
block in the prefetch buffer and nothing else waiting.

======================================== ======== =================================================
Case                                     Bubbles  Source
======================================== ======== =================================================
ALU result to a dependent instruction    0        RTL
Load from the own slice to a use         3        ``make test-thread`` prints 4 cycles from the
                                                  load's retirement to the use's, with the
                                                  testbench's slice answering 2 cycles after
                                                  launch. ``make test-top`` measures it on the
                                                  cluster
Multiply to a dependent instruction      3        RTL, and ``make test-top``
                                                  (``top-mul_late``: 129 cycles for 32 dependent
                                                  multiplies and their use)
Independent multiplies                   0        RTL, and ``make test-top``
                                                  (``top-mul_late``: 64 cycles for 64)
FPU pipe operation to its use            10       RTL with the FPU's 8 cycles: the dependent
                                                  issues one cycle after the result enters the
                                                  result register
Independent FPU pipe operations          1        RTL: the result register takes a result only
                                                  while it is empty, so the thread takes a
                                                  result, and in a long run issues a pipe
                                                  operation, at most every other cycle
JAL or backward branch, predicted taken  1        RTL, and ``make test-thread`` (``spin_loop``:
                                                  a 15-instruction loop, 528 and 529 cycles
                                                  for 32 turns on the two seeds)
Branch mispredicted, redirect from EX    2        RTL, and ``make test-thread`` (``spin_loop``:
                                                  206 and 207 cycles for 32 turns of a loop with
                                                  a forward taken branch)
JALR                                     3        RTL
Trap, MRET or serializing instruction    4        RTL, plus the refill of the buffer after MRET,
                                                  FENCE.I and PMP writes
======================================== ======== =================================================

Load/store unit
---------------

The address is added in EX together with the placement hash of the line. In MEM the thread
decodes the space and the home slice (Interface, Placement) and picks the target: a slice
through the substitution table, the mesh, or the control block. Scratchpad and slice-register
windows address their slice directly and fault if that slice is substituted away.

The thread raises a precise fault in MEM, with ``mtval`` set to the address, for:

* an address at or above 4 GB or in no space of the map,
* a reserved tag, a local offset at or above ``MEM_SIZE``, or a private tag in a remote address,
* an atomic to the slice registers or control block, or a control-block access that is not a
  word (Interface, Access rules),
* a misaligned access (cause 4 for loads and LR, 6 otherwise). cbo operations are never
  misaligned,
* a load, LR, SC or AMO while all four load slots are out of use (Stale generations),
* a store to another cluster while every store epoch is owed (Remote timeouts).

Access faults are cause 5 for loads and LR and cause 7 otherwise. A cbo to the remote,
scratchpad, slice-register or control space retires at once without a request and is not
counted. For the scratchpad, slice registers and control block this matches the
acknowledgment without effect given in Interface. For a remote address it means that a cbo
never writes back or invalidates a line in another cluster's slices.

Launch and kill
~~~~~~~~~~~~~~~

A request is offered directly from MEM. If the switch does not take it, it moves into a
one-entry launch register and the instruction leaves MEM, and the next memory instruction waits
until the register has emptied. PMP is checked beside the launch and its result is registered.
If the request was taken directly, ``o_req_kill`` is raised in the following cycle. If it waits
in the launch register, it is dropped and never offered. In both cases the instruction traps at
WB, a store is uncounted and a slot is released. What the targets do with a killed request is
described in their own chapters.

Ordering
~~~~~~~~

============================ ===================================================================
Instruction                  Rule
============================ ===================================================================
FENCE                        Waits in MEM until the launch register is empty, no slot is busy
                             and both store counts are zero. Every FENCE encoding is a full fence
FENCE.I                      Waits as FENCE does, then empties the prefetch buffer and
                             invalidates the pair's I-cache (``o_icache_inval``) as it retires
AMO, LR or SC with ``.rl``   Waits in MEM until no slot is busy and both store counts are zero
AMO, LR or SC with ``.aq``   Every later memory instruction waits in MEM until its answer is in
============================ ===================================================================

Non-memory instructions continue behind an ``.aq`` access. FENCE does not wait for FPU results.

LR reservation
~~~~~~~~~~~~~~

The thread keeps the address of the last LR and a valid bit. An LR that launches sets them, and
every SC clears the bit. An SC whose address differs from the reservation or finds it invalid
fails in the thread, writes 1 to ``rd`` and sends nothing, unless PMP denies it a write, in which
case it traps (Exceptions). A matching SC is sent and its result
comes from the slice. A thread start clears the reservation. Traps do not.

Cache block operations
~~~~~~~~~~~~~~~~~~~~~~

``cbo.clean``, ``cbo.flush`` and ``cbo.inval`` are sent like stores and counted until
acknowledged. In machine mode they are always allowed. In user mode ``menvcfg.CBCFE`` enables
clean and flush, and ``menvcfg.CBIE`` selects for ``cbo.inval``: 00 is illegal, 01 performs a
flush, 11 performs an invalidate. A disallowed cbo raises an illegal instruction exception.

PMP
---

There are 8 entries with a grain of 32 bytes, so a 32-byte fetch block is always wholly inside
or outside a region. The lowest matching entry decides. In machine mode only locked entries
apply. In user mode an access that matches no entry fails.

============================ ================================================================
Access                       Checked as
============================ ================================================================
Instruction fetch            Execute, once per 32-byte block, with the current privilege
Load, LR                     Read
Store, SC                    Write
AMO                          Read and write
``cbo.clean``, ``cbo.flush`` Read
``cbo.inval``                Write (a user-mode inval performed as a flush is checked as a read)
============================ ================================================================

Loads, stores and cbo operations use the effective privilege, which is ``mstatus.MPP`` while
``mstatus.MPRV`` is set. A denied load or LR raises cause 5, any other denied access cause 7,
with ``mtval`` set to the address.

CSRs
----

An access is illegal when the CSR is not listed here, when the privilege encoded in address bits
9:8 is above the current one, on a write to a read-only address (bits 11:10 = 3), on an FP CSR
while ``FS`` is Off, and on a user-mode counter read whose ``mcounteren`` bit is clear.
``csrrs`` and ``csrrc`` with ``rs1`` = ``x0`` do not write. Writes to listed read-only fields are
ignored. Every CSR except ``mbar`` returns to its reset value when the thread starts.

=================== ======= ================ ====================================================
CSR                 Address Reset            Implementation
=================== ======= ================ ====================================================
``fflags``          0x001   0                Read includes flags arriving in the same cycle
``frm``             0x002   0                Values 5 to 7 can be written and fault on use
``fcsr``            0x003   0
``cycle``           0xC00   0                Reads ``mcycle``
``time``            0xC01   0                Reads ``mcycle``. There is no ``mtime``
``instret``         0xC02   0                Reads ``minstret``
``hpmcounter3-6``   0xC03   0                Read ``mhpmcounter3-6``
``hpmcounter7-31``  0xC07   0                Read zero in machine mode, illegal in user mode
``mstatus``         0x300   0, UXL = 2       MIE, MPIE, MPP, FS, MPRV, TW, SD. FS resets to Off.
                                             MPP keeps its value when written with 1 or 2
``misa``            0x301   RV64 ADFIMU      Read only in effect (writes ignored)
``mie``             0x304   0                MSIE only
``mtvec``           0x305   0                Direct and vectored. A write with mode 2 or 3 is
                                             ignored entirely
``mcounteren``      0x306   0                CY, TM, IR, HPM3 to HPM6
``menvcfg``         0x30A   0                CBIE and CBCFE. A write of CBIE = 10 keeps the old
                                             CBIE
``mcountinhibit``   0x320   0                CY, IR, HPM3 to HPM6. Bit 1 reads zero
``mhpmevent3-6``    0x323   0                Bits 4:0, the event number. 16 to 31 are kept and
                                             count nothing
``mhpmevent7-31``   0x327   0                Read zero, writes ignored
``mscratch``        0x340   0, not poisoned  Carries a poison bit
``mepc``            0x341   0                Bits 1:0 read zero
``mcause``          0x342   0                Interrupt bit and a 6-bit code
``mtval``           0x343   0
``mip``             0x344   MSIP input       MSIP only, read only in effect
``pmpcfg0``         0x3A0   0                Fields L, A, X, W, R. NA4 is stored as NAPOT. A byte
                                             with W set and R clear is dropped. Locked bytes
                                             ignore writes
``pmpcfg2``         0x3A2   0                Reads zero, writes ignored (entries 8 to 15).
                                             ``pmpcfg1`` and ``pmpcfg3`` are illegal, as in RV64
``pmpaddr0-7``      0x3B0   0                Bits 29:2 are stored (address bits 31:4). Bits 1:0
                                             read as ones for NAPOT, bits 2:0 as zeros for OFF
                                             and TOR. Locked by its own L and by a locked TOR
                                             entry above
``pmpaddr8-15``     0x3B8   0                Read zero, writes ignored
``mcycle``          0xB00   0                Counts every cycle
``minstret``        0xB02   0                A write is not followed by a count of the writing
                                             instruction
``mhpmcounter3-6``  0xB03   0                Counts the event that its ``mhpmevent`` selects
``mhpmcounter7-31`` 0xB07   0                Read zero, writes ignored
``mvendorid``       0xF11   0
``marchid``         0xF12   0
``mimpid``          0xF13   0
``mhartid``         0xF14   cluster, thread  Cluster id above the 5-bit thread id
``mbar``            0x7C0   0                Interface, Custom CSRs
``msterr``          0x7C1   0                Interface, Custom CSRs. A store error sets it even
                                             in the cycle of a write
=================== ======= ================ ====================================================

A CSR read sees the retirement count, flags and ``FS`` state of the instruction in WB in the same
cycle, and a read of ``instret``, ``minstret``, ``hpmcounter3-6`` or ``mhpmcounter3-6`` waits
while WB is occupied. A CSR write and an event update of the same CSR in one cycle leave the
written value, except for ``msterr``.

``mcycle``, ``minstret`` and ``mhpmcounter3-6`` are each held as a low and a high 32-bit word, so
that no cycle holds a 64-bit carry chain. Both words change in the same cycle, so a read always
returns one 64-bit value, and a write, set or clear acts on the whole register as written. A
flag register beside each counter tells that its low word is about to wrap: that the low word
is all ones, and for ``minstret`` that it is ``0xFFFF_FFFE`` or more, since up to two
instructions retire in a cycle. The high word takes its increment only from the flag, and a
write sets the flag from the written low word. The ``instret`` and ``minstret`` view of a read
chooses among the register and its increments by one and two, which are formed from the
register alone. An ``mcountinhibit`` bit stops its counter and holds the flag.

Performance events
~~~~~~~~~~~~~~~~~~

The event counters sit in ``alp_thread_hpm`` inside the CSR file. The CSR file takes the
events on ``i_hpm_events``, in which bit e is set when event e of Interface, Performance
counters occurs in the cycle (bit 0 is not used), and each counter adds its selected bit at
the end of the cycle. The thread forms the events as follows.

====================================== =========================================================
Event                                  Source
====================================== =========================================================
``LOAD``, ``STORE``, ``ATOMIC``,       Decoded in MEM from the instruction, the target of the
``REMOTE``, ``TAKEN``, ``FP``,         load/store unit (the mesh for ``REMOTE``) and the branch
``MULDIV``                             result of EX, carried into WB and counted as the
                                       instruction retires
``MISS``                               The missed bit is kept in the load slot and counted when
                                       the slot is granted the late-result port, or in the
                                       arrival cycle of an answer that goes straight through.
                                       SC slots ignore the bit
``STALL_LOAD``, ``STALL_FPU``          The sources and destination of ID compared against the
                                       producers in EX, MEM and WB and the scoreboard, in a cycle
                                       without issue. An FPU request held in MEM also counts
                                       as ``STALL_FPU``
``MEM_WAIT``                           ``o_req_valid`` without ``i_req_ready``
``FETCH_EMPTY``                        IF invalid while the thread runs and no WFI waits
``TRAP``                               A trap at WB
``WFI``, ``ORDER``                     MEM held by a WFI, a FENCE or FENCE.I, an ``.rl`` access,
                                       or a memory instruction behind an ``.aq`` access
====================================== =========================================================

Traps and interrupts
--------------------

Exceptions are found in EX and MEM and taken as the instruction reaches WB. Nothing younger
changes architectural state. The trap writes ``mepc``, ``mcause`` and ``mtval``, saves MIE into
MPIE and the privilege into MPP, clears MIE and enters machine mode. MRET restores them, sets
MPIE, sets MPP to user and clears MPRV when it returns to user mode.

========================== ===== ========================== ==================================
Exception                  Cause ``mtval``                  Found in
========================== ===== ========================== ==================================
Instruction misaligned     0     Target                     EX (taken branch or jump)
Instruction access fault   1     pc                         IF, reported at EX
Illegal instruction        2     Instruction bits           ID, or MEM for CSR, FS and
                                                            privilege checks
Breakpoint                 3     pc                         MEM
Load misaligned            4     Address                    MEM
Load access fault          5     Address, 0 for poison      MEM or the registered PMP check,
                                                            EX for poison
Store/AMO misaligned       6     Address                    MEM
Store/AMO access fault     7     Address                    MEM or the registered PMP check
Environment call, U / M    8, 11 0                          MEM
Machine software interrupt 3     0                          MEM, with bit 63 of ``mcause``
                                                            set
========================== ===== ========================== ==================================

Within one instruction the order is: fetch fault or illegal encoding, poisoned source, misaligned
target, MEM illegal checks, ECALL, EBREAK, address faults, PMP. The failure of an SC without a
matching reservation comes after all of these. It is not an exception, and an SC that PMP denies
traps whether or not it holds the reservation. An interrupt taken on an instruction in MEM takes
precedence over all of its exceptions.

The only interrupt is the machine software interrupt, ``mip.MSIP``, driven by the thread's bit of
the control block's software interrupt register. The quad registers these bits at its port,
so a thread sees a change of ``MSIP`` one cycle after the control block. It is taken when MSIP and MSIE are set and
either ``mstatus.MIE`` is set or the thread is in user mode. The interrupt is taken on the
instruction in MEM, including one that waits there (a FENCE, a memory instruction without a slot
or an FPU request the FPU has not yet seen), and that instruction becomes ``mepc``. An FPU
request already offered and not taken is not interrupted, and the interrupt is taken on a later
instruction. With MEM empty, the interrupt waits for the next instruction to get there.
In vectored mode interrupts go to ``base + 4 * cause`` and exceptions to ``base``.

WFI waits in MEM until MSIP and MSIE are both set, whatever ``mstatus.MIE``, and then retires.
In user mode it is illegal while ``mstatus.TW`` is set.

Start and stop
--------------

A start (``i_start``) is accepted only while the thread is stopped. It empties the pipeline and
the prefetch buffer, resets every CSR but ``mbar``, clears the reservation, and fetches from
``i_boot_pc`` in machine mode. Registers keep their values.

A stop (``i_stop``) ends issue. Instructions already past ID complete, a waiting WFI retires,
and the thread reports stopped once its launch register, slots and store counts are empty and no
FPU result is in flight. ``mbar`` is cleared as the stop completes. While stopped, the control
block can preset ``mbar``. A load or store waiting for the mesh while no tick arrives (tick
period 0) keeps the stop from completing.

Trace events
------------

The thread reports its program flow to the trace unit on ``o_trace_evt`` from a register loaded
after WB, so an event tells what happened in the previous cycle. At most one of ``retire``,
``trap``, ``start`` and ``stop`` is set in a cycle, and fields that an event does not use are 0.
Pcs are given as bits 31:2.

========== ================================ =====================================================
Event      Fields                           Meaning
========== ================================ =====================================================
``retire`` ``taken``, ``mret``, ``target``  One instruction retired at WB. ``target`` is the pc
                                            of the next instruction in program order: pc + 4,
                                            the target of a taken branch or jump, or ``mepc``
                                            for an MRET. ``taken`` is set for a taken
                                            conditional branch, JAL or JALR, also one whose
                                            target is pc + 4, and ``mret`` for an MRET
``trap``   ``cause_irq``, ``cause_code``,   A trap was taken and the instruction at ``epc`` did
           ``epc``, ``target``              not retire. The cause is that written to
                                            ``mcause``, and ``target`` is the first pc of the
                                            handler, vectored interrupts included
``start``  ``target``                       The thread started at the boot pc ``target``
``stop``                                    The thread reports stopped for the first time since
                                            it ran
========== ================================ =====================================================

ECALL and EBREAK trap, and a WFI retires when it wakes, like any other instruction.

The thread registers ``i_trace_hold``, because it comes from the trace unit across the cluster,
and ID issues nothing in the cycle after the hold is high. Instructions already past ID
complete, a waiting WFI still wakes, and a stop still completes. The trace unit's hold room
counts the one instruction that ID can issue in the cycle in which the hold is first high. In a
cycle in which the hold register is high, at most three instructions are past ID and not yet
reported, one each in EX, MEM and WB. Each of them gives at most one ``retire`` or ``trap``
event, from the next cycle on. The event shown in the same cycle belongs to the instruction that
left WB a cycle earlier, and a stop adds a ``stop`` event. The launch register holds no
instruction of its own, because the instruction of a waiting request has already moved on to WB.
After a start, ID issues nothing in the cycle of the start and the cycle after it, because ID is
cleared with the start and the first instruction (at the earliest a fetch fault at the boot pc)
reaches it a cycle later.

Verification trace
------------------

The trace signals are public for the simulator (``verilator public_flat_rd``). The cluster
testbenches find every thread through them and read no other internal state of a thread.

======================= ===== ==================================================================
Signal                  Width Meaning
======================= ===== ==================================================================
``trace_retire_valid``  1     An instruction leaves WB, retired or trapped
``trace_retire_pc``     64    Its pc
``trace_retire_insn``   32    Its encoding
``trace_retire_trap``   1     It trapped (exception or interrupt) and did not retire
``trace_wb_valid``      2     Write of port 0 (in order) and port 1 (late results)
``trace_wb_rd``         2x5   Destination of each port
``trace_wb_fp``         2     Each port writes the FP file
``trace_wb_data``       2x64  Written value
``trace_wb_poison``     2     Written poison bit
======================= ===== ==================================================================

A load, AMO, LR, SC, multiply or FPU operation retires before its value is written, and its
port 1 write is recognized by destination alone. The two ports never write one register in the
same cycle.

Quad
----

``alp_quad`` holds four threads and one ``alp_fpu``. Thread ``t`` of quad ``q`` has thread id
``{q, t}``. Every thread port of the quad is a vector with one element per thread, except the
clock, reset, cluster id, memory size, substitution table, boot pc, tick and ``mbar`` preset
value, which all four share. ``o_rsp_stale`` carries each thread's dropped responses to the
control block's ``ERR_MESH`` counter. The FPU arbitrates its threads' requests (Quad FPU). The
quad checks that an FPU request and an FPU result, once offered, stay unchanged until taken.

Tests
-----

``make test-thread`` runs the programs in ``dv/tests/cases/isa/``, generated ALU and multiply
programs and six generated random streams on one thread with a testbench model of the memory
system, two seeds each, and five of them on a quad with its own FPU. The programs cover the ISA
and its traps, CSR access and counters, PMP regions, locking and MPRV, poison including a
poisoned ``sp`` in a handler, remote timeouts and late answers, store epochs and counter
saturation, a late answer held back until its slot has been reused past a generation wrap
(``stale_answer``, where the testbench also checks that no request reuses the generation of an
answer still held and that the drop is counted once), fences and ordering, cbo, interrupts
during FENCE and WFI and in random streams, reset and restart, and fetch faults and the fetch
stream. In every run the testbench checks each trace event against the instruction that left
WB a cycle earlier (kind, ``epc``, the ``taken`` and ``mret`` flags, and ``target`` against the
pc of the next instruction to reach WB), and each start and stop. The random streams run with
the trace hold raised in a fifth of the cycles, and answers carry random missed bits. No test
reads the event counters of a program yet.

A remote cluster of the testbench holds store acknowledgments until the program releases them
with a load from the control space, either after 40 cycles or in the next cycle of a store
expiry. ``store_epoch_wrap`` delivers an acknowledgment four expiries late while a FENCE waits
for a newer store. ``store_epoch_owed`` has an acknowledgment absorbed in the cycle of the
expiry, leaves fifteen epochs owed, and after a seventeenth expiry checks that remote stores
fault while a store and a cbo to local memory, a control block write and a remote cbo do not. It
then takes remote stores again when one acknowledgment drains its epoch. The testbench
acknowledges a write to a slice's ``FLUSH`` register 320 cycles after it, more than three tick
periods. ``store_epoch_local`` writes the own slice's ``FLUSH`` behind a remote store that is
acknowledged at once, where nothing may expire, and behind one that expires, and checks that
FENCE waits for the ``FLUSH`` in both cases. In these programs and in ``store_epoch`` the
testbench also checks that the stale count equals the number of remote acknowledgments delivered
after the expiry of their epoch. In every program it checks the ``gen`` mark of each store-type
request and that a FENCE retires only after every local acknowledgment. ``pmp_regions`` runs SCs
without a reservation into denied regions.

``make test-csr`` runs the CSR file alone, with directed cases and 200,000 random cycles against
a model of the CSRs. Its counter cases count across the two words of ``mcycle`` and ``minstret``
with one and two retirements a cycle, write in the cycle of a carry, set and clear one word,
and start a thread while the low word is about to wrap. The random run writes every counter,
``minstret`` with the rule for the writing instruction, often with values a few counts below
the end of the low word or of the register.

The multiplier bench of ``make test-csr`` checks the multiplier alone against a 128-bit
reference, first with every pair of boundary operands in every form and then with 400,000
random cycles that hold EX at random.

``make test-top`` runs ``top-mul_late`` on thread 0 of the full cluster. It times 32 dependent
multiplies and their use (at least 129 and at most 131 cycles) and 64 independent multiplies
(64 to 66 cycles). It then loads from four slices of other quads under streams of 0 to 64
independent multiplies and writes each answer register with its own value right after the
stream. These writes wait until the answers have been written, so a run whose writes waited
shows when the last answer was written, and that must be at most 14 cycles after the answers
arrived in the run without multiplies. At least one run must show the answers written while
its stream was still running.
The answers and the last eight products of every run are compared with values computed by the
expected-value script, and the harness checks that every retired multiply is written exactly
once. On the present RTL the answers arrive about 8 cycles after the first load, the 64-multiply
stream pauses 8 cycles for them, and in the four runs whose writes waited the last answer was
written at most 8 cycles after its arrival. With ``MUL_WAIT`` raised so far that multiply
issue never holds, the test fails with answers written 64 cycles late.
