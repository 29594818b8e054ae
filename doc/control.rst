Control block and AXI isolation
===============================

``alp_ctrl`` holds the cluster's control and status registers and the memory window. It is
reached from the AXI4-Lite slave through ``alp_axi_iso_lite`` and from the threads through the
cache switch (target ``TGT_CTRL``). The register map and its fields are given in the interface
chapter (section Control registers) and in the register header.

Ports
-----

=========================== ===== ===== =======================================================================
Port                        Dir   Width Description
=========================== ===== ===== =======================================================================
``i_clk``                   in    1     Clock
``i_rst_n``                 in    1     Cluster reset from the block's own leaf of the reset pipeline
``i_cluster_id``            in    4     Cluster id, read in ``CONFIG``
``i_lw_valid``              in    1     AXI4-Lite write from the isolation stage
``o_lw_ready``              out   1     The write port takes the write
``i_lw_addr``               in    22    Write address
``i_lw_data``               in    32    Write data
``i_lw_strb``               in    4     Write strobes
``o_lw_rsp_valid``          out   1     Write response
``o_lw_rsp_err``            out   1     The write is answered with ``SLVERR``
``i_lw_rsp_ready``          in    1     The isolation stage takes the write response
``i_lr_valid``              in    1     AXI4-Lite read from the isolation stage
``o_lr_ready``              out   1     The read port takes the read
``i_lr_addr``               in    22    Read address
``o_lr_rsp_valid``          out   1     Read response
``o_lr_rsp_data``           out   32    Read data, 0 with an error
``o_lr_rsp_err``            out   1     The read is answered with ``SLVERR``
``i_lr_rsp_ready``          in    1     The isolation stage takes the read response
``i_req_valid``             in    1     Thread request from the cache switch
``o_req_ready``             out   1     The thread port takes the request
``i_req``                   in    126   The request (``creq_t``)
``o_rsp_valid``             out   1     Response to the thread
``o_rsp``                   out   83    The response (``crsp_t``)
``i_rsp_ready``             in    1     The cache switch takes the response
``o_mreq_valid``            out   1     Row request of the memory window (requester ``MREQ_CTRL``)
``o_mreq``                  out   309   The request (``mreq_t``)
``i_mreq_ready``            in    1     The memory switch takes the request
``i_mrsp_valid``            in    1     Read data or write acknowledgment for the window
``i_mrsp``                  in    293   The response (``mrsp_t``)
``i_mem_ready``             in    1     Every bank has finished its power-up sweep (``MEM_STATUS[0]``)
``o_boot_pc``               out   32    ``BOOT_PC``
``o_start``                 out   T     Start pulse per thread
``o_stop``                  out   T     Stop pulse per thread
``i_running``               in    T     Thread runs (``RUNNING``)
``i_stopped``               in    T     Thread is stopped and drained (``STOPPED``)
``o_msip``                  out   T     ``MSIP``
``o_tick``                  out   1     Remote timeout tick, one pulse every ``TICK_PERIOD`` cycles
``o_thread_enable``         out   T     The thread's quad is enabled in ``QUAD_DEFECT``
``o_bar_scope``             out   4     ``BAR_SCOPE``
``o_mbar_preset_valid``     out   T     Preset pulse per thread on a ``BAR_PRESET`` write
``o_mbar_preset``           out   8     Value of the last ``BAR_PRESET`` write
``o_bar_join``              out   1     Pulse on every ``BAR_PRESET`` write, taken by the barrier tree
``o_bank_defect``           out   8     ``BANK_DEFECT``
``o_mem_size``              out   22    ``MEM_SIZE``
``o_slice_subst``           out   8 × 3 ``SLICE_SUBST``
``i_block_idle``            in    1     The block engine and the AXI4 master are idle (``BLK_STATUS[8]`` clear)
``i_err_corrected``         in    S     Corrected-error pulse per slice and I-cache
``i_err_uncorrected``       in    S     Uncorrectable-error pulse per slice and I-cache
``i_err_tag``               in    S     Tag or I-cache parity error pulse per slice and I-cache
``i_err_mesh``              in    M     Number of mesh drops in this cycle
``i_err_axi``               in    1     One ``ERR_AXI`` event
``i_err_stale``             in    N     Stale scratchpad access answered by the slice
``o_irq``                   out   1     Interrupt, ``IRQ_STATUS & IRQ_ENABLE`` non-zero
``o_block_cmd_valid``       out   1     An accepted block command
``o_block_cmd``             out   64    The command, ``{BLK_CMD_HI, BLK_CMD_LO}``
``i_block_done``            in    1     The oldest open command has completed
``i_block_err``             in    1     It completed with an error
``i_block_err_corrected``   in    4     Corrected-error pulse per word of a block engine beat
``i_block_err_uncorrected`` in    4     Uncorrectable-error pulse per word of a block engine beat
``o_trace_enable``          out   1     ``TRACE_CTRL[0]``
``o_trace_stall``           out   1     ``TRACE_CTRL[1]``
``o_trace_stop_mode``       out   1     ``TRACE_CTRL[2]``
``o_trace_mask``            out   T     ``TRACE_MASK``
``o_trace_rptr``            out   10    ``TRACE_RPTR``
``o_trace_lost_clear``      out   1     Pulse on a ``TRACE_LOST`` write
``i_trace_active``          in    1     ``TRACE_STATUS[0]``
``i_trace_full``            in    1     ``TRACE_STATUS[1]``
``i_trace_stopped``         in    1     ``TRACE_STATUS[2]``
``i_trace_wrapped``         in    1     ``TRACE_STATUS[3]``
``i_trace_wptr``            in    10    ``TRACE_WPTR``
``i_trace_lost``            in    32    ``TRACE_LOST``
``i_trace_full_set``        in    1     The buffer has become full, ``IRQ_STATUS`` bit 4
``i_trace_stopped_set``     in    1     Tracing has stopped, ``IRQ_STATUS`` bit 5
``i_trace_data``            in    64    Record at ``i_trace_data_ptr``
``i_trace_data_valid``      in    1     ``i_trace_data`` is valid
``i_trace_data_ptr``        in    10    Read pointer of ``i_trace_data``
=========================== ===== ===== =======================================================================

T is ``NUM_THREADS`` (32 in the full build, 8 in the reduced one), N is ``NUM_SLICES`` (8
or 2), S is the parameter ``ERR_SOURCES``, which defaults to ``NUM_SLICES + NUM_ICACHES``
(12 or 3), and M is ``MESH_ERR_W`` (6 or 4). An error input of width S or N carries one
pulse per source, and every pulse is counted.

Access paths
------------

The block has three request ports, each holding one request until its response has been taken.

==========  =====================================================================
Port        Requests
==========  =====================================================================
Write       AXI4-Lite writes (address and data are accepted together)
Read        AXI4-Lite reads
Thread      Loads and stores from the cache switch (``creq_t``), answered with
            ``crsp_t``
==========  =====================================================================

A round robin grants one register access a cycle among the ports. Reads return the register value
in the cycle of the grant and writes take effect at the end of it, so accesses from different
ports are performed in grant order. A port takes a new request only after its previous response
has been handed over, so each AXI4-Lite channel and the thread port have at most one request in
the block.

Requests that break the access rules of the interface chapter (section Access rules) are
answered with an error without touching any register and are counted in ERR_ACCESS. A window
access at or above MEM_SIZE is refused and counted the same way. A refused defect-map write is
decided in the cycle of its grant from the stopped state of every thread and the idle state of
the block engine.

Run control
-----------

================  ===========================================================================
Output            Behavior
================  ===========================================================================
``o_start``       One-cycle pulse per thread on a RUN_START write, only for threads that are
                  stopped and whose quad is enabled
``o_stop``        One-cycle pulse per thread on a RUN_STOP write, the thread completes the stop
``o_msip``        MSIP, set by MSIP_SET and cleared by MSIP_CLEAR
``o_tick``        One pulse every TICK_PERIOD cycles. A write of 0 is refused, so the tick
                  never stops and no remote access or line write waits forever
``o_boot_pc``     BOOT_PC, reset 0x8000_0000
================  ===========================================================================

BAR_PRESET pulses ``o_mbar_preset_valid`` for every thread that is stopped and enabled at the time
of the write, with the written value on ``o_mbar_preset``. The same write lets a cluster that has
been reset rejoin the mesh barrier tree (see the barrier chapter). ``o_thread_enable`` is 0 for the
threads of quads set in QUAD_DEFECT. The barrier masks those threads and RUN_START cannot start
them.

Defect maps
-----------

The absent units' bits are forced to 1 on reset and on every write. MEM_SIZE and the slice
substitution table are registered from the two maps, so they follow a map write by one cycle.

Block engine
------------

A write of BLK_CMD_HI passes ``{BLK_CMD_HI, BLK_CMD_LO}`` to the engine on ``o_block_cmd_valid``
and ``o_block_cmd`` in the cycle of its grant, unless it is refused. The control block counts
the commands that it has passed on and that ``i_block_done`` has not yet completed, and refuses a
command while that count is four, so the engine's queue never overflows. It also refuses the
reserved kind and a local block at or above MEM_SIZE. Tags, BLK_DONE and BLK_ERROR are kept here,
the tag of each completion being the oldest open one. The command format and the status rules
are given in the block engine chapter.

Errors and interrupts
---------------------

Each cycle the error counters add the number of pulses on their inputs, so simultaneous events
from several slices are all counted. ``i_err_mesh`` is already a count, the sum of the stale
responses that the threads drop in that cycle, the mesh interface's drop and the block engine's
failed line write.

================  ===========================================================================
Counter           Sources
================  ===========================================================================
ERR_CORRECTED     Slices, I-caches, the memory window and the block engine's decoders
ERR_UNCORRECTED   The same (poison read back is not counted)
ERR_TAG           Slice tag parity and I-cache parity
ERR_MESH          Packets dropped by the mesh interface, stale responses dropped by threads
                  (every one, also several in a cycle), and failed line writes of the block
                  engine
ERR_AXI           Block engine bursts answered with SLVERR or DECERR, one per burst, and
                  block commands failed by the AXI4 timeout, one per command
ERR_ACCESS        Error responses of the control block itself, including refused block
                  commands and TICK_PERIOD writes of 0, and stale scratchpad accesses that a
                  slice answers with an error (``i_err_stale``, one pulse per access)
================  ===========================================================================

A counter stops at ``0xFFFF_FFFF``. A write clears it, and the events of the write's own cycle
are counted after the clear. The increment and the clear come late in the cycle, from the
inputs and the access grant, so they pass no 32-bit carry chain: the low bits of a counter, as
wide as its largest increment, take the add, and the high bits choose between their value and
its increment, both formed from the register, by the carry of the low bits.

``o_irq`` is a register that holds the OR of the bits set in both IRQ_STATUS and IRQ_ENABLE.
Both registers have six bits. Bits 0 to 3 are set by an uncorrectable error, a mesh drop, a block
completion and a block error, and bits 4 and 5 by the trace unit's pulses when the buffer becomes
full in stop mode and when tracing has stopped.

Trace registers
---------------

TRACE_CTRL, TRACE_MASK and TRACE_RPTR are held here and passed to the trace unit. The trace unit
holds the state, the write pointer, the flags and TRACE_LOST, which are read through this block,
and a TRACE_LOST write sends it a clear pulse. The trace unit's full pulse clears TRACE_CTRL[0]
unless a TRACE_CTRL write in the same cycle sets it.

A granted read of TRACE_DATA_HI while ``i_trace_active`` is low advances TRACE_RPTR by one. A read
of TRACE_DATA_LO or TRACE_DATA_HI from the read port or the thread port is not granted while tracing
is not active and the record is not ready. The record is ready when the trace unit reported a valid
record for the pointer held here in the previous cycle and the pointer has not changed in the last
two cycles, because the report lags a change by two cycles. A read therefore never returns the
record of an old pointer, and the port waits a few cycles instead. While tracing is active both
registers read 0 without waiting.

Memory window
-------------

An AXI4-Lite access with AxADDR[21] set reaches local memory at offset AxADDR[20:0], after the
bank remap. The window reads the addressed row through the memory switch (requester
``MREQ_CTRL``), decodes the addressed 64-bit code word and, for a write, merges the WSTRB bytes
into the corrected word, encodes it and writes the row back. The write is answered after the
bank's write acknowledgment. The window serves one access at a time and alternates between the
two channels when both wait.

The read of a window write carries the lock id (``MREQ_ID_LOCK``), so the memory switch grants
no write of another requester to that bank until the window's own write has been granted. A
slice write-back, block engine row write or incoming line write to the row is therefore
performed either before the window reads the row or after the window has written it, and is
never overwritten by the window with older data. Window reads take no lock.

=================================  ==========================================================
Old word                           Result
=================================  ==========================================================
Clean                              Data returned, or merged and written
Single-bit error                   Corrected, counted in ERR_CORRECTED, then as above
Double-bit error                   SLVERR, counted in ERR_UNCORRECTED. A write keeps the
                                   word poisoned (merged data, poison check bits)
Poison                             SLVERR, not counted. A write keeps it poisoned
=================================  ==========================================================

Window accesses wait until every bank has finished its power-up sweep.

AXI isolation stages
--------------------

Both stages are reset only by ``i_axi_rst_n``, which reaches them directly, so they keep their
state across a cluster reset. Their ``i_rst_n`` input is their own leaf of the cluster's reset
pipeline, at the depth of the control block's and the block engine's leaves, so a stage never
sees the cluster out of reset while the unit behind it is still in reset, or the reverse
(interface specification, section Reset).

``alp_axi_iso_lite`` accepts one write (AW and W in the same cycle) and one read at a time and
passes them to the control block. Its ready signals are low while either reset is asserted.

========================  ======================================================================
Event                     Behavior of the AXI4-Lite stage
========================  ======================================================================
Cluster reset             Every accepted transfer without a response is answered with SLVERR.
                          No transfer is accepted until ``i_rst_n`` is high, and one offered in
                          the first cycle after that is accepted at once.
Fabric reset              The stage returns to idle and drops any pending response. A register
                          per channel, cleared only by the cluster reset, records that the
                          control block owes an answer to a transfer passed on. Such answers
                          are absorbed, and the ready outputs stay low until none is owed, so
                          a transfer accepted after the fabric reset gets its own answer.
========================  ======================================================================

``alp_axi_iso_master`` sits between the block engine and the AXI4 master port. Write and read
addresses and write data pass through one register each in the fabric's reset domain, so a
valid address or data beat stays valid and stable until the fabric takes it, even when the
cluster resets. Write data may be sent as soon as its address is held, before the fabric has
accepted the address. The stage allows at most twelve open bursts per direction, records every
open burst on both sides, and matches each response to the oldest open burst of its ID. Bursts
of one ID come from the block engine only after a timeout (block engine chapter).

========================  ======================================================================
Event                     Behavior of the AXI4 master stage
========================  ======================================================================
Cluster reset             Open write bursts are completed with WSTRB zero and the right WLAST.
                          A write burst is open once the stage has taken its address or any
                          of its beats from the block engine, and the stage takes a beat only
                          after its address, so no beat can reach the fabric without one.
                          Read data and write responses of the old bursts are accepted and
                          discarded. No new address is issued until all of them have ended.
Fabric reset              Every open burst of the block engine is answered by the stage:
                          remaining write data is taken and discarded, each write gets a SLVERR
                          response, and each read gets its remaining beats with SLVERR and
                          RLAST. New bursts start once all are answered.
========================  ======================================================================

Verification
------------

``make test-ctrl`` runs two testbenches. ``dv/units/ctrl`` connects the lite isolation stage, the
control block, the memory switch and the banks, with a thread port driver and a run-control
model, and checks every register, the start, stop and preset rules, defect map refusal and
MEM_SIZE, the substitution table against an independent function, counters, interrupts and the
tick with the refusal of a period of 0, the block command queue (commands passed on, a full
queue, the reserved kind and a block beyond MEM_SIZE refused from the host and from a thread,
tags, BLK_DONE and BLK_ERROR), the stale-access and block-engine ECC inputs, the error-response
rules, window byte merges and ECC cases against an independent encoder, and both resets in
mid-traffic followed by an access in the first cycle after the reset, then each reset in each of
the first eight cycles of a window access. After the fabric reset a read offered in the first
cycle must wait, with every ready output low, until the window answers still owed are absorbed,
and then get its own answer. A one-cycle cluster reset under a window write must answer that
write once with SLVERR, and a register write offered during the reset must be taken afterwards,
answered with OKAY and read back.
``dv/units/ctrl/alp_axi_iso_tb.sv`` drives the master stage with a block engine model and a
fabric memory model that checks burst framing and at times waits for write data before it takes
an address. It resets each side alone in mid-burst, and resets the cluster while the fabric holds
off an address.
The control block's trace ports are tied to an idle trace unit there, whose record is always
ready, so the trace registers are checked at the top level (``make top-regs``).
Counter saturation, a carry from the low into the high bits, a count that fills the high bits
without saturating, and a clear in a cycle with an event are checked from counts that the
testbench places in the counter.

``make top-window_race`` runs on the reduced cluster. In each of 24 rounds the block engine moves
a 1 KB block from AXI4 memory into local memory while the host writes one 32-bit word of every
row of that block through the window, from a random point of the move and in either row order.
The block carries the same value in that word, so both orders of the two writes leave the same
row. Once the command has completed, the host writes the other half of each of those code words,
which the reference-model scoreboard then checks while it accepts any value in the half written
during the move. Every word of the block is then read back through the window and compared
with its AXI4 source or its late write, and the ECC counters must stay at zero.
