Block engine
============

The block engine moves 1 KB blocks between local memory and the AXI4 master port, and from
local memory to the memory of another cluster as line writes over the mesh. It also writes the
line writes that other clusters send to this one into the banks. Commands come from the control
registers through a queue of four and complete in order. It reaches the banks as requester
``MREQ_BLOCK`` of the memory switch and the AXI4 port through ``alp_axi_iso_master``.

The engine is ``alp_block_engine`` in ``rtl/block``. It holds the command queue, the request
path to the memory switch and the completion of each command, and its parts are modules of
their own.

========================= =====================================================================
Module                    Part
========================= =====================================================================
``alp_block_rows``        Bank reads in row order, the row buffer and its decoders, row write ids
``alp_block_axi_write``   AW and W registers, write beats with ``WSTRB`` 0 after a timeout,
                          write responses (bank to AXI4)
``alp_block_axi_read``    AR register, read beat queue, row writes and their encoders (AXI4 to
                          bank)
``alp_block_timeout``     AXI4 timeout and the owed counts per ID and direction
``alp_block_tx``          Outgoing line writes, their slots and acknowledgments
``alp_block_rx``          Incoming line writes
========================= =====================================================================

Commands
--------

A command is 64 bits. Software writes the low word to ``BLK_CMD_LO`` and then the high word to
``BLK_CMD_HI``, and the write of ``BLK_CMD_HI`` queues the command.

=========== ================ =====================================================================
Bits        Field            Meaning
=========== ================ =====================================================================
63:62       ``kind``         0 bank to AXI4, 1 AXI4 to bank, 2 bank to a remote cluster, 3 reserved
61:59       ``zero``         Ignored
58:48       ``local_block``  Local-memory offset bits 20:10 of the block in this cluster
47:0        ``far_addr``     AXI4 byte address (kinds 0 and 1), or the destination in the form
                             of a remote address (kind 2): cluster in bits 29:26, local offset of
                             the destination cluster in bits 20:0. Bits 9:0 are ignored
=========== ================ =====================================================================

A command is refused when four commands are already accepted and not completed, when its kind
is 3, or when its local block lies at or above ``MEM_SIZE``. A refused command changes no
register, is answered with ``SLVERR`` (an error acknowledgment to a thread) and adds one to
``ERR_ACCESS``. The destination of a remote move is checked by the destination cluster.

Each accepted command takes the tag that ``BLK_STATUS[3:0]`` shows at the time of the write, and
the tag then advances by one, modulo 16. Accepting a command clears the ``BLK_DONE`` and
``BLK_ERROR`` bits of its tag, and its completion sets its ``BLK_DONE`` bit, its ``BLK_ERROR``
bit if it failed, ``IRQ_STATUS`` bit 2, and bit 3 if it failed. The status of a command can
therefore be read until 16 more commands have been accepted. ``BLK_CMD_LO`` is one register for
every master, so only one master at a time may write commands.

Moves
-----

The engine executes one command at a time. A move reads or writes the 32 rows of its local
block through the memory switch, 32 bytes a request. Reads go into a buffer of eight rows and
are decoded there. Up to eight row reads, or eight row writes, of the command are in flight,
and the incoming line writes have their own ids.

Toward AXI4 the block is four INCR bursts of 16 beats of 16 bytes (``AxSIZE`` 4). Burst ``i``
has address ``far_addr + 256 * i`` and ID ``i`` in every command. A 1 KB-aligned block never
crosses a 4 KB boundary. The AW, AR and W channels are driven from registers of their own, which
keep an offered address or beat unchanged until it is taken, also after the command has ended.
All four addresses are issued as soon as the isolation stage takes them. Write data follows each
burst's rows in address order. Read data may arrive in any order across IDs and may interleave,
and each pair of beats becomes one row write. A move completes when every write response has
arrived (bank to AXI4) or when every burst has ended and every row write has been acknowledged
by its bank (AXI4 to bank).

A remote move sends 16 line writes, one for each 64-byte line of the block, in line order.
The head of line ``i`` (``pkt_line_t``) has kind ``PKT_LINE``, ``dst`` from ``far_addr[29:26]``,
``id`` = ``i`` and ``line`` = ``far_addr[20:10] * 16 + i``. Its other fields are zero, and the
mesh interface fills in ``src``, both parities and the VC. Four data flits follow, each with two
64-bit words, the lower address in bits 63:0. Line ``i`` is sent once both of its rows have been
read and its id is free.

Throughput
~~~~~~~~~~

The figures below are measured by ``make top-block_moves`` on the full cluster, first with the
AXI4 memory model taking each transfer with probability 0.7 and answering after up to 24
cycles, then with a model that takes every transfer and answers at once. Eight 1 KB moves are
kept queued, and the time runs from the first command write to the register poll that sees the
last completion, so it includes the AXI4-Lite accesses.

================= ========================= ========================= ====================
Direction         Random backpressure       Fabric keeping up         Port
================= ========================= ========================= ====================
AXI4 to bank      10.97 (747 cycles)        12.98 (631 cycles)        16
Bank to AXI4      8.53 (960 cycles)         13.04 (628 cycles)        16
================= ========================= ========================= ====================

Figures are bytes a cycle. The queue stays below the port's rate because the engine runs one
command at a time, so each move adds the time before its first AXI4 beat and after its last. A
bank-to-AXI4 move waits about nine cycles for its first bank read and two for its last write
response, and an AXI4-to-bank move about four for its first read beat and seven for the
acknowledgment of its last row write. A trial engine whose buffer held all 32 rows of a block
gave the same two figures, with every data phase at 16 bytes a cycle, so the eight-row buffer is
not what limits a move. Overlapping a command with the next would be needed to come nearer 16.

Timing
~~~~~~

Synthesis of the engine on its own (``make synth-unit UNIT=alp_block_engine``, full
configuration, slow corner, recorded with commit efd0e8b) gives 21,800 cells, 4,989 of them
registers, and meets the 2.5 ns clock by the estimate of the layout with 57 ps to spare. The latest path runs from the memory
switch response through a decoder and the command's error to ``o_done_err``. The engine of
the reduced build is laid out and proved equal to its RTL with the other units of the reduced
cluster (implementation chapter).

AXI4 timeout
------------

The timeout rule, its limits and the state of memory after a timed-out command are given in
the interface chapter (section AXI4 timeout). A counter of ``o_tick`` pulses runs while the
active command is of kind 0 or 1 and is cleared at the start of every command and by every
handshake on the engine's AXI4 ports. At the third tick without a handshake the command is
marked timed out. From then on it issues no address, bank read or write beat of its own, and it
completes once its bank reads and row writes in flight have been answered, so no row of the
block changes after the completion.

At the timeout the engine records what the fabric is still owed and still owes:

* Every burst whose address has been loaded into the address register and whose write response
  (or read beat with ``RLAST``) has not arrived adds one to the owed count of its ID and
  direction. A count never exceeds three.
* Every write beat of a loaded burst that has not been loaded into the W register is added to a
  count of empty beats, and a beat that waits in the W register loses its strobes. These go out with ``WSTRB`` 0 and data 0 ahead of any later write data,
  and ``WLAST`` marks every sixteenth.

A write response or read beat whose ID has a non-zero owed count is dropped, and the count falls
by one at the response or at ``RLAST``. Read beats are sorted at the head of the beat queue, so a
beat that was queued before the timeout is dropped as well. Because a later command uses the same
IDs and the fabric keeps their order, the answers of a new burst always come after the owed ones.
A command of kind 0 or 1 that starts with an owed count of its direction at three completes in
its first cycle with an error and touches neither the banks nor the port.

The isolation stage allows three open bursts per ID and direction, which is the most the owed
counts let the engine open, and matches each response to the oldest open burst of its ID.

Line writes and their acknowledgments
-------------------------------------

Each line write takes one of sixteen slots. It carries the slot in ``id`` and the slot's
generation in ``gen``, and is answered by exactly one acknowledgment that echoes both. The slots
are taken in turn, skipping any that is busy or out of use, so while no acknowledgment is lost
line n of every move uses slot n. An acknowledgment completes a line write only if its slot and
generation match one that is waiting. A line write fails when its acknowledgment carries an
error, or when none has arrived by the third tick of the control block (``o_tick``) after its
tail was sent, which is two to three ``TICK_PERIOD`` intervals. A failed line write sets the
command's error and adds one to ``ERR_MESH``.

The mesh sets no bound on the time of an answer, so the generation of a line write that timed
out stays stale until its acknowledgment arrives, however late. A slot's next line write takes
the first generation after its last one that is not stale, and a late acknowledgment is never
taken for a newer line write. An acknowledgment that matches a stale generation clears the
mark. It is dropped and adds one to ``ERR_MESH``, as does an acknowledgment that matches no line
write and no stale generation.

A slot whose four generations are all stale is out of use until one of its late
acknowledgments arrives or the cluster is reset. A move that starts while every slot is out of
use completes in its first cycle with an error, adds one to ``ERR_MESH``, and neither reads the
banks nor sends a line write. A move whose last usable slots go out of use on the way reads and
drops the lines that it has not sent, each counted as a failed line write.

The mesh interface may hold off a flit. A head that it leaves waiting for three ticks is
withdrawn, and the engine then reads and drops every line of the move that it has not sent,
counting each as a failed line write. A packet that has started is always sent whole.

The outcomes seen from another cluster follow from these rules.

===================================================== =============================================
Case                                                  Outcome of the remote move
===================================================== =============================================
Every line write acknowledged without error           Completes without error
Destination line at or above the destination's        That line's acknowledgment carries an error,
``MEM_SIZE``                                          the command fails, ``ERR_MESH`` + 1
Error acknowledgment, for example of a line write     The command fails, ``ERR_MESH`` + 1 for each
dropped by a mesh interface                           failed line (the dropping interface counts
                                                      its drop as well)
Destination cluster in reset                          Its mesh interface answers each line write
                                                      with an error, the command fails,
                                                      ``ERR_MESH`` + 1 for each line
Destination behind a down link (outside the mesh)     The router ejects the line write, the own mesh
                                                      interface drops it and answers with an error,
                                                      so each line counts twice in ``ERR_MESH``
The cluster has no run (interface specification,      Each line write is answered at once with an
section Mesh interface)                               error and not sent, the command fails,
                                                      ``ERR_MESH`` + 1 for each line
No acknowledgment                                     The line fails at its third tick, ``ERR_MESH``
                                                      + 1 for each such line
Acknowledgment after the line has failed              Dropped, ``ERR_MESH`` + 1 again
Every slot out of use at the start                    The command fails in its first cycle,
                                                      ``ERR_MESH`` + 1
Every slot out of use during the move                 The lines not sent fail, ``ERR_MESH`` + 1
                                                      for each
Poisoned or uncorrectable source word                 Sent as zero data with its poison bit, the
                                                      command fails
===================================================== =============================================

Incoming line writes
--------------------

The mesh interface hands over a head and four data flits. The line is written as two rows, and
a word whose poison bit is set is written as a poison code word. A line at or above
``MEM_SIZE`` writes nothing. Each head is answered by one ``o_rx_done_valid`` in the order of
the heads, after the bank has acknowledged both row writes, with ``o_rx_done_err`` set for a
line that was refused. Up to four lines are in flight. Incoming line writes go to the banks
directly and bypass the slices, so software must write back or invalidate the lines that they
overwrite.

Errors
------

=============================================== ============= =================== ========================================
Event                                           Command       Counter             What is written
=============================================== ============= =================== ========================================
Single-bit error in a source word               No error      ``ERR_CORRECTED``   The corrected word
Uncorrectable source word                       Error         ``ERR_UNCORRECTED`` Toward AXI4 its 8 bytes have ``WSTRB``
                                                                                  0, so memory keeps its old contents.
                                                                                  Toward a cluster zero data, poison set
Poisoned source word                            Error         None                As above
``SLVERR`` or ``DECERR`` on a read beat         Error         ``ERR_AXI`` + 1     The two words of that beat are written
                                                              for the burst       as poison code words
``SLVERR`` or ``DECERR`` write response         Error         ``ERR_AXI`` + 1     The burst's data was sent as usual
AXI4 timeout                                    Error         ``ERR_AXI`` + 1     See the interface chapter
An owed count at three at the start             Error         ``ERR_AXI`` + 1     Nothing
A late answer to a timed-out burst              None          None                Nothing
Failed line write                               Error         ``ERR_MESH`` + 1    Whatever the destination wrote
=============================================== ============= =================== ========================================

``EXOKAY`` is taken as ``OKAY``. A read burst whose ``RLAST`` comes on another beat than the
sixteenth also fails the command, without a count.

Reset
-----

A cluster reset clears the engine, the queue and the block registers. The isolation stage then
completes the open write bursts with ``WSTRB`` zero and absorbs the read data and responses of
the old bursts, and the bursts of a new command wait until it has done so. A command can be
written in the first cycle after the reset. The rows that the interrupted move had already
written stay written, and the sweep of the banks after the reset clears them.

A fabric reset alone makes the isolation stage answer every open burst of the engine, the
remaining read beats with ``SLVERR`` and each write with a ``SLVERR`` response. The move then
fails with ``ERR_AXI`` counted for each such burst, and the data of its block is undefined.
Later commands run normally.

The engine is idle when no command is queued and no incoming line write is in flight. The
control block sees it, together with the isolation stage, on ``i_block_idle`` and in
``BLK_STATUS[8]``, and refuses ``BANK_DEFECT`` and ``QUAD_DEFECT`` writes while it is busy.

A cluster reset clears the owed counts and the empty beats still to be sent, because the
isolation stage then finishes every open burst itself. After a fabric reset the stage answers
every open burst with ``SLVERR``, which the engine takes for the owed bursts, so the counts
empty without an ``ERR_AXI`` count. An address that the engine still holds is issued to the
fabric after the reset and answered as usual. The counts are not cleared outright on a fabric
reset, because the stage's answers to the owed bursts would then be taken for the answers of
newer bursts on the same IDs.

The engine and the isolation stage take the cluster reset from leaves of the reset pipeline
at the same depth, so both see it in the same cycle.

Verification
------------

``make test-block`` runs ``dv/units/block/alp_block_tb.sv`` on seeds 3 and 11. The testbench
connects the engine through the real ``alp_axi_iso_master`` to an AXI4 slave model, and
drives the memory switch port and the mesh interface side with models.

* The memory switch model takes requests with random gaps, answers them in random order after
  2 to 16 cycles, and checks that no id is reused while in flight and that at most 16 requests
  are open.
* The AXI4 slave model takes each transfer with a set probability, answers bursts in random
  order across IDs with interleaved read beats, injects ``SLVERR`` and ``DECERR`` on write
  responses and on read beats from a random beat onward, and checks burst type, size, length,
  4 KB boundaries and ``WLAST``.
* The mesh side model checks the framing and every word of each line write against the source
  block, and answers with acknowledgments, error acknowledgments, late acknowledgments and none,
  each echoing the line write's slot and generation. It fails a line write whose slot and
  generation still wait for an answer.
  It sends incoming line writes with poisoned words and lines beyond ``MEM_SIZE``, and checks
  the rows and the order and error of every done.

Random commands of every kind run first clean, then with single-bit, double-bit and poison
faults in the source, AXI4 errors and error acknowledgments. Two directed cases follow at a tick
of 32 cycles. In the first, a move's last line is not acknowledged and fails, and its
acknowledgment arrives twelve ticks later while the last line of a second move waits in the same
slot. That line must stay waiting and end on its own error acknowledgment, and both late answers
count in ``ERR_MESH``. In the second, four moves whose acknowledgments are all lost leave every
generation of every slot stale, and the next move must end at once in error without a line
write. With one generation back, a move whose first line is lost again must drop its other 15
lines, and with one more back, a move must pass through that one slot. Random remote moves then run with lost and
late acknowledgments (at most two generations of a slot waiting at a time), followed by a mesh
interface that takes no flit, and heavy backpressure with a full queue.

The AXI4 slave model then withholds, in turn, ``AWREADY`` after two addresses, ``WREADY`` after
21 beats, ``BVALID`` after one response, ``ARREADY`` after two addresses and ``RVALID`` after 20
beats. The command must fail no sooner than two ticks after the last handshake at the engine's
ports and no later than 3 ticks + 64 cycles after the last handshake at the fabric, and count
once in ``ERR_AXI``. Each row of an AXI4-to-bank
block must then hold its old contents or the new data. The model changes the AXI4 data, releases
the channel and answers the owed bursts 60 cycles later with ``SLVERR``, while a new command to
the same block is issued at once. Its bursts queue behind the late ones on the same IDs. The late
answers must change no row, no status and no counter, and the new command must leave its own
data. Every beat that the timed-out command still sends must have ``WSTRB`` 0, apart from the
one that the isolation stage had already offered to the fabric. The model writes
memory when it gives the write response and keeps AXI4's order per ID, so a late write that
overtook would be seen. Last, a fabric that never answers on B, on R, on AW or on W must end
every command in error within the same limit. This runs first with one command on B and on R,
so that a fabric reset comes while each owed count is one and the next command on the same IDs
must take its own answers and pass, and then with more commands. On B and R, where the owed
counts fill, the commands after the third timeout end at once. A fabric reset must then bring
the engine and the isolation stage back to idle. Cluster resets and fabric resets are applied while a read burst and a write burst
are open, each followed by a command in the first cycle after the reset. Every completion is
checked against the expected error, and the data of every move against the models. The error
events are counted against the faults that the models injected.

The top-level scenarios in ``dv/tb/alp_scn_block.cpp`` run on the full cluster.

========================== ============================================================================
Target                     What it checks
========================== ============================================================================
``top-block_moves``        Every register of the interface table written and read, moves both ways word
                           for word against the AXI4 memory model, throughput against a fabric with
                           random backpressure and against one that keeps up, a ``DECERR`` read burst,
                           poison and ECC errors in the source (placed through the bank backdoor), a
                           ``SLVERR`` write, a full queue and the other refusals, ``IRQ_STATUS``, and every
                           counter that the cluster can drive counting up to saturation. ``o_irq`` is
                           checked by the control block's testbench only, because the harness holds
                           every top-level run to an idle interrupt output
``top-block_reset``        Cluster and fabric resets in the middle of a read burst and of a write burst,
                           each followed by a command in the first cycle after the reset
``top-block_boot``         The ``e2e`` program loaded through the engine from AXI4 memory, then run
``top-block_remote_down``  A remote move toward a cluster behind a down link, and ``ERR_MESH`` saturating
``top-axi_timeout``        With ``TICK_PERIOD`` 128, the AXI4 memory withholds in turn ``AWREADY`` and
                           ``ARREADY`` after the first address, ``WREADY`` and ``RVALID`` after five
                           beats, and ``BVALID`` after the first response. The command must fail 256
                           to 448 cycles after its last handshake with one count in ``ERR_AXI``, each
                           row of a failed read holding its old contents or its beats. Once the late
                           answers arrive, status, counters and the bank stay as they were, every
                           write beat after the one offered at the timeout has ``WSTRB`` zero, and
                           each AXI4 beat holds its old contents or the command's data. A newer
                           command to the same place, issued while a response or read data is still
                           owed, must keep its own data. Then a fabric that never answers fails
                           eight commands and keeps ``BLK_STATUS[8]`` set, and moves work again once
                           it answers. Every burst must carry the ID of its position, 16 beats and
                           ``WLAST`` on the last, and stable addresses until taken
========================== ============================================================================

Each module ends with its assertions. They check that a command is never pushed into a full
queue, that completions come only for the active command, that read data lands only in a
buffer row that waits for it, that a row write takes a free id, that write responses, read
beats and write acknowledgments match issued bursts and writes, that owed counts stay within
three, that AXI4 and mesh valid signals hold until taken, and that a packet, once started, is
sent whole. ``alp_block_rx`` checks that acknowledgments match open lines and that the flits of
a line arrive framed.

Results
-------

================================= ====================================================================
Run                               Result
================================= ====================================================================
``make test-block``               Passes on seeds 3 and 11, 173 commands each, every completion,
                                  word and error event as expected, 25 of them failed by the
                                  AXI4 timeout, each within the limit
``make formal``, ``block``        ``block_timeout`` and ``block_data`` pass to 20 cycles, and each
                                  of the seven planted faults fails its property
                                  (``make formal-faults``)
``make test-ctrl``                Passes, including the block registers and the tick rule
Mutants M33 to M35                Each killed by ``test-block``
``top-block_remote_down``         Passes: 32 counts in ``ERR_MESH`` for 16 undeliverable line writes,
                                  and the counter saturates
``top-block_moves``               Passes (82,264 cycles). ``ERR_TAG`` has no event source in this
                                  scenario, so its count and saturation are not driven here
``top-block_reset``               Passes, all four resets
``top-block_boot``                Passes: five blocks loaded, 32 threads report success, memory
                                  checks of the program pass
================================= ====================================================================

The top-level runs used the AXI4 timeout RTL before its rebase onto changes of the FPU and the
thread and before the last change to the ECC fix cell, which keeps its function.
