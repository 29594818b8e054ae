Interface
=========

The cluster is one synchronous block, ``alp_cluster``, with a single clock and two
synchronous active-low resets. Its only parameters are ``MESH_X`` and ``MESH_Y``, the
position of the cluster in the mesh. The cluster id is ``MESH_Y * 4 + MESH_X``. Every
other size comes from the configuration package of the build (full or reduced).

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

============== ===== ==========================================================
Port           Dir   Description
============== ===== ==========================================================
``i_clk``      in    Clock of the cluster, the mesh links and both AXI ports (400 MHz)
``i_rst_n``    in    Cluster reset, synchronous, active low
``i_axi_rst_n`` in   Reset of the two AXI isolation stages (fabric domain)
``o_irq``      out   Level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` non-zero
============== ===== ==========================================================

AXI4-Lite slave
~~~~~~~~~~~~~~~

The slave has the standard AXI4-Lite signals with the prefix ``i_lite_``/``o_lite_``, a
22-bit address and 32-bit data. ``AxPROT`` is ignored. Address bit 21 selects the
memory window.

=================== ===================================================================
Address             Target
=================== ===================================================================
bit 21 = 0          Control registers at ``AxADDR[11:0]``. ``WSTRB`` must be ``0xF``.
bit 21 = 1          Memory window, local-memory offset ``AxADDR[20:0]``
=================== ===================================================================

Every access is 32 bits and 4-byte aligned. An unaligned address, a register write with a
partial ``WSTRB``, a window offset at or above ``MEM_SIZE`` and a window read of an
uncorrectable word are answered with ``SLVERR``. A window write merges the bytes enabled by
``WSTRB`` into the 72-bit code word by read-modify-write, correcting a single-bit error in
the old word. Window accesses wait until ``MEM_STATUS[0]`` is set. The window reaches the
banks directly and bypasses the slices, so software must write back or invalidate lines that
a window access overlaps.

AXI4 master
~~~~~~~~~~~

The master has the AXI4 signals ``ID``, ``ADDR``, ``LEN``, ``SIZE``, ``BURST``, ``CACHE``,
``PROT``, ``DATA``, ``STRB``, ``LAST``, ``RESP`` with a 4-bit ID, a 48-bit address and
128-bit data. It serves the block engine. In this release it is idle (valid outputs low,
ready outputs high after reset).

Mesh links
~~~~~~~~~~

There are four links, indexed north (0), east (1), south (2) and west (3). Each direction
of a link carries one flit a cycle.

===================== ===== =====================================================
Port                  Dir   Description
===================== ===== =====================================================
``o_mesh_valid[d]``   out   Flit valid toward neighbor ``d``
``o_mesh_flit[d]``    out   ``flit_t``: head, tail, 2-bit VC, 2 poison bits, 128-bit data
``i_mesh_credit[d]``  in    One credit return per VC from neighbor ``d``
``i_mesh_link_up[d]`` in    Neighbor ``d`` is out of reset and accepts flits
``i_mesh_valid[d]``   in    Flit valid from neighbor ``d``
``i_mesh_flit[d]``    in    ``flit_t`` from neighbor ``d``
``o_mesh_credit[d]``  out   Credit returns toward neighbor ``d``
``o_mesh_link_up[d]`` out   This cluster accepts flits from neighbor ``d``
===================== ===== =====================================================

The router and mesh interface are not part of this release. The cluster holds
``o_mesh_link_up`` low, sends no flits and returns no credits, so its neighbors see a down
link.

A router must follow two rules when a neighbor's link goes down, so that a reset in the
middle of a packet cannot hold a virtual channel. It ends every packet that was open on
that input with an error tail, so the packet reaches the mesh interface marked
undeliverable, and drops the remaining flits of packets that were cut while being sent.
It holds its own ``o_mesh_link_up`` toward that neighbor low until its input buffers for
the link are empty, and a sender restarts from full credits only after it sees link-up
rise again.

Barrier tree
~~~~~~~~~~~~

===================== ===== =====================================================
Port                  Dir   Description
===================== ===== =====================================================
``o_bar_up[d]``       out   8-bit OR toward the root, used when ``d`` is the parent
``o_bar_down[d]``     out   8-bit broadcast toward the leaves, used when ``d`` is a child
``o_bar_link_up[d]``  out   This node's tree registers hold live values
``i_bar_up[d]``       in    OR from child ``d``
``i_bar_down[d]``     in    Broadcast from parent ``d``
``i_bar_link_up[d]``  in    Neighbor ``d`` holds live values
===================== ===== =====================================================

The tree carries only the bits of barriers whose ``BAR_SCOPE`` bit is set. Its registers run
on the fabric reset (``i_axi_rst_n``), so a cluster in reset keeps forwarding its neighbors'
values, and an input whose link is down holds the last value received on it. A node raises
``o_bar_link_up`` 16 cycles after the fabric reset. After a cluster reset, the cluster's own
contribution holds its value from before the reset until software writes ``BAR_PRESET``.
The tree is described in the barrier chapter.

Reset
-----

``i_rst_n`` resets the whole cluster except the two AXI isolation stages. While it is low,
every input port refuses transfers and every output is idle. After it is released, the banks
write zero code words to every row (``MEM_STATUS[0]`` reads 0 until then), so a cluster reset
clears local memory, every thread is stopped, and every ``mbar`` view bit reads 0.

``i_axi_rst_n`` resets only the isolation stages. When the cluster resets under them, the
slave stage answers every AXI4-Lite transfer accepted before the reset with ``SLVERR`` and
holds its ready outputs low until the cluster is out of reset, and the master stage completes
open write bursts with ``WSTRB`` zero and absorbs the responses of old IDs. When the fabric
resets alone, the slave stage drops its pending response and the master stage answers the
block engine's outstanding bursts with errors.

Address map
-----------

Threads use 64-bit physical addresses. Bits 63:32 must be zero. Every access is checked by
PMP and by the placement decoder, and every violation below raises a precise access fault.

================================================== =====================================
Range                                              Contents
================================================== =====================================
``0x8000_0000 + tag << 21 + offset``               Local memory, ``offset < MEM_SIZE``
``0xC000_0000 + cluster << 26 + tag << 21 + offset`` Memory of another cluster, uncached
``0x4000_0000 + slice << 15 + way << 12 + byte``   Scratchpad window of a slice
``0x4004_0000 + way << 12 + byte``                 Scratchpad window of the own quad's slice
``0x4008_0000 + slice << 12``                      Slice control registers
``0x4010_0000``                                    Cluster control registers (32-bit accesses)
================================================== =====================================

Any other address raises an access fault. A remote address whose cluster field is the own
cluster id is served exactly like local memory, and the private tag is a fault in a remote
address of another cluster. Instruction fetch is allowed from local memory only, and the tag
is ignored for fetch. Scratchpad and register windows of a slice that is disabled or absent
raise an access fault.

Placement
~~~~~~~~~

=========== ============================================================
Tag         Home slice
=========== ============================================================
``00000``   The requester's own quad's slice (a private copy)
``00001``   One of all eight, ``h[2:0]``
``0001f``   One of four, slices ``4f`` to ``4f+3``, by ``h[1:0]``
``001pp``   One of the pair ``2pp`` and ``2pp+1``, by ``h[0]``
``01sss``   Slice ``sss``
``1xxxx``   Reserved, access fault
=========== ============================================================

``h`` is the XOR of the five 3-bit groups of line address bits 20:6. The chosen slice then
passes through the substitution table (``SLICE_SUBST``), so an address with a non-private
tag has exactly one home slice for every requester. Private copies are not coherent with each
other or with the home copy, and LR/SC on a private copy is atomic only among the threads of
that quad.

Local memory is the good banks' total (``MEM_SIZE``), contiguous from offset 0. A line (64
bytes) lives in one bank. With all banks good, the bank is ``line[2:0]``. With defective
banks, memory is split into at most four ranges whose bank counts are the binary digits of
the good-bank count, largest first, and each range interleaves lines over its own banks in
ascending bank order.

Custom CSRs
-----------

========== ========= ======================================================================
Address    Name      Description
========== ========= ======================================================================
``0x7C0``  ``mbar``  Four barriers, bits ``2k`` (current phase) and ``2k+1`` (next phase) of barrier ``k``
``0x7C1``  ``msterr`` Bit 0, sticky store error, set by an error acknowledgment or a remote store timeout, cleared by writing 0
========== ========= ======================================================================

A write to ``mbar`` takes part in the OR of every enabled thread's ``mbar``, three cycles
later. A read returns a held view: a bit that the thread holds at 1 reads the OR of that bit,
and a bit that the thread has written 0 reads 1 until the OR of that bit has been 0 in some
cycle since the write reached the OR, then 0 until the thread writes it 1 again. Stopping a
thread clears its ``mbar``. ``BAR_PRESET`` loads ``mbar`` of every stopped, enabled thread.

Control registers
-----------------

Threads reach the control registers at ``0x4010_0000`` with ``lw`` and ``sw``, the host at
AXI4-Lite addresses with bit 21 clear. Every register is 32 bits. After reset every thread is
stopped.

========== ================= ========== =================================================
Offset     Name              Access     Description
========== ================= ========== =================================================
``0x000``  ``ID``            RO         ``0x414C_5031``
``0x004``  ``CONFIG``        RO         [3:0] quads, [7:4] slices, [11:8] banks, [15:12] cluster id
``0x008``  ``BOOT_PC``       RW         Start PC of every thread, reset ``0x8000_0000``
``0x00C``  ``MEM_STATUS``    RO         [0] banks initialized after reset
``0x010``  ``RUN_START``     WO         A 1 in bit t starts thread t if it is stopped and its quad enabled
``0x014``  ``RUN_STOP``      WO         A 1 in bit t requests a stop of thread t
``0x018``  ``RUNNING``       RO         Bit t, thread t runs
``0x01C``  ``STOPPED``       RO         Bit t, thread t is stopped and drained
``0x020``  ``MSIP_SET``      WO         Sets bits of ``MSIP``
``0x024``  ``MSIP_CLEAR``    WO         Clears bits of ``MSIP``
``0x028``  ``MSIP``          RO         Software interrupt pending, thread t (``mip.MSIP``)
``0x030``  ``BANK_DEFECT``   RW         Bit b, bank b defective. Absent banks read 1
``0x034``  ``QUAD_DEFECT``   RW         Bit q, quad q and its slice disabled. Absent quads read 1
``0x038``  ``MEM_SIZE``      RO         Bytes of local memory
``0x03C``  ``SLICE_SUBST``   RO         Bits [3s+2:3s], the slice that serves slice s
``0x040``  ``BAR_SCOPE``     RW         Bit k, barrier k uses the global OR
``0x044``  ``BAR_PRESET``    WO         [7:0] loaded into ``mbar`` of stopped, enabled threads
``0x048``  ``TICK_PERIOD``   RW         Cycles between remote timeout ticks, reset 4096, 0 stops the tick
``0x050``  ``IRQ_ENABLE``    RW         Enables of the ``IRQ_STATUS`` bits into ``o_irq``
``0x054``  ``IRQ_STATUS``    RW1C       [0] uncorrectable error, [1] mesh drop, [2] block done, [3] block error
``0x080``  ``ERR_CORRECTED`` RO, W clr  Corrected single-bit errors
``0x084``  ``ERR_UNCORRECTED`` RO, W clr Uncorrectable words found (poison read back is not counted)
``0x088``  ``ERR_TAG``       RO, W clr  Slice tag and I-cache parity errors
``0x08C``  ``ERR_MESH``      RO, W clr  Mesh packets dropped
``0x090``  ``ERR_AXI``       RO, W clr  AXI error responses
``0x094``  ``ERR_ACCESS``    RO, W clr  Requests answered with an access error
``0x100``  ``MAILBOX[t]``    RW         32 registers at ``0x100 + 4t``, reset 0
========== ================= ========== =================================================

Error counters saturate at ``0xFFFF_FFFF``. A write of any value clears a counter.
``BANK_DEFECT`` and ``QUAD_DEFECT`` writes take effect only while every thread is stopped and
the block engine is idle. Otherwise they are refused with an error response (``SLVERR``, or
an error acknowledgment to a thread) and change nothing. A changed map moves every local
offset, so software writes back the slices (``FLUSH``) before it changes a map after boot. Reads of unlisted offsets return 0,
and writes to them or to read-only registers are ignored, with an OKAY response. A
``BAR_PRESET`` write after a cluster reset also lets the cluster's contribution rejoin the mesh
barrier tree.

Slice registers and scratchpad
------------------------------

========== ============= ====== ====================================================================
Offset     Name          Access Description
========== ============= ====== ====================================================================
``0x000``  ``PARTITION`` RW     [2:0] k, the top k ways (7 down to 8-k) are scratchpad
``0x008``  ``FLUSH``     WO     Any write writes back and invalidates every cache way
``0x010``  ``STATUS``    RO     [0] walker busy, [6:4] current k
========== ============= ====== ====================================================================

A ``PARTITION`` or ``FLUSH`` write is acknowledged after the walker has finished and the bank
has acknowledged every write-back that it caused. A flush covers every store that was
acknowledged before the ``FLUSH`` write was accepted, so software executes FENCE before it
writes ``FLUSH``. Newly taken ways read as zero. A scratchpad
access to a way that is not currently set aside writes nothing and is answered with an error
(poison for a load, an error acknowledgment for a store).

Conflicts and ordering
----------------------

=============================================== =====================================================================
Case                                            Outcome
=============================================== =====================================================================
One thread, two accesses to one address         Performed in program order
Two threads, one address with a shared tag      Performed in the order the home slice accepts them, which is free
Two threads, private tag                        Each quad's slice holds its own copy, values are not kept coherent
Store and a later load of another thread        The load sees the store only after the store is acknowledged and a FENCE or release orders them
AMO, LR or SC from two threads on one line      Serialized at the home slice in acceptance order
Store, AMO or successful SC on a reserved line  Clears every reservation of that line
Remote store and FENCE                          FENCE waits for every acknowledgment or timeout
Thread access and memory window, one line       Order free. The window bypasses the slices
Thread and AXI4-Lite write, one register        Order free, the control block serves one access at a time
``RUN_START`` and ``RUN_STOP`` for one thread   A start of a running thread and a stop of a stopped thread are ignored
``mbar`` writes of several threads              Combined by the OR, order free
``cbo.clean``/``cbo.flush`` and FENCE           The acknowledgment follows the bank's acknowledgment of the write-back
=============================================== =====================================================================
