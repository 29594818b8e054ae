Top-level verification
======================

The cluster is verified at its ports by a C++ testbench under Verilator. The
testbench drives the AXI4-Lite slave as the chip fabric would, answers the AXI4
master with a memory model, holds the mesh links and barrier tree wires as
neighbors, and reads every thread's retire trace. Test programs are written in
C and assembly, built with the RISC-V GCC at test time, placed in local memory
and started through the control registers. Expected
values come from Python scripts that recompute each program's results, or from
QEMU running the same program. The transaction-level reference model and the
unit testbenches are described in their own chapters.

Testbench
---------

The testbench is built once per configuration (full and reduced) from the
file list of that build and the macro models, with assertions on. Flops and
RAMs start from random values: the model is built with ``--x-assign unique``
and ``--x-initial unique`` and every run passes a fixed ``+verilator+seed``.

.. list-table:: Testbench components
   :header-rows: 1

   * - component
     - function
   * - AXI4-Lite driver
     - Register and window accesses with random VALID delays and random
       BREADY and RREADY. A direction (reads or writes) drains before the
       other starts, because AXI4-Lite orders neither against the other. Up
       to four transfers are outstanding. Checks that BVALID and RVALID come
       only for accepted transfers and stay stable until taken.
   * - AXI4 memory
     - Byte-addressed memory behind the master port with random READY and
       random response delays. Checks INCR bursts, beat size, 4 KB
       boundaries, WLAST on the last beat, and stable requests while READY
       is low. A test can hold any channel and can limit the write beats
       that it takes ahead of their address. It counts the beats that it
       takes and the beats that its taken addresses ask for.
   * - mesh and barrier neighbors
     - Every link down and no credits unless a run raises a link, barrier
       tree inputs and link-up low. A flit sent on a down link is an error.
   * - port rules in reset
     - From the second cycle of a cluster reset as the units see it, the reset
       latency after ``i_rst_n``: no interrupt and AXI4-Lite READY low. From the
       second cycle of the mesh fabric's reset, the reset latency after the first
       cycle in which both resets are low: no flit, mesh link-up low and no credit.
       A mesh link-up may fall only in the mesh fabric's reset or within four
       cycles of a fall of the neighbor's link-up, so never in a cluster reset
       alone. After power-up both resets may never be low in the same cycle while the mesh
       neighbors are live, because a reset of both is the reset of the whole mesh. With every
       link down the cluster is a mesh of its own, and the trace scenarios reset it again in
       this way. From the second cycle of
       a fabric reset: every VALID that the cluster drives on either AXI port
       low, AXI4-Lite READY low and barrier link-up low. The barrier tree runs
       on the fabric reset, so its link-up may stay high through a cluster
       reset. AXI asks only VALID to be low in reset, so the master port's
       BREADY and RREADY are not checked. Outside reset, ``o_irq`` may be
       high only while a source is enabled. The harness follows the
       AXI4-Lite writes of ``IRQ_ENABLE`` for this, and allows the old
       enables for three cycles after a write.
   * - retire monitor
     - Finds every thread through its public trace signals, whatever the
       hierarchy, names each one by the hart id its first ``csrr mhartid``
       returns, and writes per-hart commit logs on request.
   * - watchdog
     - Every run has a cycle budget. Running out of it is a failure.
   * - scoreboard
     - The reference model at every slice entry and response, in every run.
       Checks every answer against the model, one answer per request, the
       home slice of every thread access, a single slice for every line
       of a shared tag and the missed bit of answers whose line the model
       knows to be absent. Described in the reference model chapter.

Apart from the retire trace, the harness reads only the slice entry and
response nets and the control block's thread port at the cache switch, which
the scoreboard watches, and the bank macros, from which it reads results back.
It writes the bank macros when it loads an image (section Loading memory), the
bank and instruction cache macros and the slice tag copies in the tests that
place ECC and parity errors (``top-corner-poison``, ``top-corner-icache``,
``top-corner-tagpar`` and ``top-irq``), and the error counters of the control
block, which ``top-block_remote_down`` starts just below saturation.

The harness, the test programs and the expected-value scripts take register
offsets, fields and the ID value from ``sw/alp_regs.h``, the header that
software is given, so a wrong value there fails the tests.

Program flow
------------

Programs link at the local memory base with placement tag 0. The entry code
reads ``mhartid``, takes the thread number from its low five bits, sets the
trap vector, points ``tp`` at a 64-byte control block at the top of the
thread's 1 KB stack slot and ``sp`` below it, enables the FPU and calls the
runtime, which calls the test's ``alp_main(tid)``. A nonzero return or any trap
is reported as a failure. Stacks are private (tag 0) and sized for 32 threads
in the full build and 8 in the reduced one. The runtime does not clear BSS,
because the power-up sweep leaves every bank row holding zero.

The first 256 bytes of memory hold the entry code and the next 256 hold 32
measurement words (``alp_result``), which the harness reads after the run.

Data that more than one quad reads must be reached through a non-private tag
(``alp_tag(p, tag)``), because private copies are not coherent. Each array of a
program is reached through exactly one tag. Everything the harness reads back
is flushed first with ``cbo.flush`` per line (``alp_flush_range``) or with the
slice FLUSH register (``alp_slice_flush``), because the harness reads the
banks, past the slices.

The barrier helper keeps, per thread and barrier, the thread's own mbar value
and phase in its control block. An arrival writes mbar with the current-phase
bit cleared and the next-phase bit set in one CSR write, then reads mbar until
the current-phase bit reads 0. The harness loads BAR_PRESET with 0x55 (every
current-phase bit set) before it starts the threads, so that all participants
begin in phase 0.

A run proceeds as follows:

#. both resets for 8 cycles, the fabric's released one cycle before the
   cluster's,
#. ID and CONFIG are read and checked, and MEM_STATUS[0] is polled,
#. BANK_DEFECT and QUAD_DEFECT are written if the test asks for it, and
   MEM_SIZE and SLICE_SUBST are checked against values computed in the
   testbench,
#. the image is loaded (section Loading memory) and read back,
#. BOOT_PC, BAR_PRESET and RUN_START are written for every enabled thread,
#. every started thread's MAILBOX is polled until it holds 0x600D, or a
   failure code ends the run,
#. RUN_STOP is written and STOPPED polled, the retire monitor checks that no
   result is still owed, and the results and final memory are read back and
   compared.

Loading memory
--------------

A test loads its image and reads back results and memory in one of three ways.

.. list-table:: Load paths
   :header-rows: 1

   * - path
     - used by
     - how
   * - direct
     - every program run by default, the 2 x 2 top except ``top2x2-global``
     - The harness writes the image into the bank macro models through the
       DPI backdoor that the testbench binds into them, and reads results
       and memory back the same way. It takes no cycles.
   * - memory window
     - ``top-e2e`` and ``top-e2e-reduced`` (``+load=window``), ``top2x2-global``
     - One AXI4-Lite access per 32-bit word, 14 to 20 cycles each, with both
       ends of the image read back.
   * - block engine
     - ``top-block_boot``, ``top-block_boot-reduced``
     - Blocks of 1 KB from the AXI4 memory, read back through the window.

The direct path must leave memory exactly as the window would. For every
32-bit word it finds the bank and bank row with the defect remap of the build
and of the BANK_DEFECT value the register reads, merges the word into the
corrected old 64-bit word and writes the (72,64) SECDED code word in its place
of the 288-bit row, and it writes an uncorrectable old word back as poison.
Code and remap are those of the reference model. The rows of a bank are
split into parts of 2048 rows and the macros of a part are stacked and placed
side by side, as ``alp_bank`` and ``alp_ram_sp`` build them. The harness finds
each macro by its hierarchy name and checks at the first access that every
row of every bank has its macros. It writes only while the cluster is out of
reset and MEM_STATUS[0] is set, because the power-up sweep clears every row
after a cluster reset, and it hands every loaded word to the scoreboard as a
window write. A read decodes the code word and reports an uncorrectable or
poisoned word as an error.

``top-load_check-full`` and ``top-load_check-reduced`` check the mapping
against the window. Under every defect map of the list below, words placed
directly at lines at both ends of memory, on both sides of every bank-sized
boundary and at random are read through the window, and words written through
the window at other lines are read directly. Every word must match, the
window must count no corrected or uncorrectable word, the direct read must
find every code word clean, and every good bank must have been reached.

=============  ====================================
Build          BANK_DEFECT values
=============  ====================================
full           00, 10, 6B, FE
reduced        00, 01, 02 (absent banks added)
=============  ====================================

Tests
-----

``make test-top`` runs the tests below and then judges the performance targets (section
Targets).
``make test-isa-qemu`` runs the instruction-set comparison.

.. list-table:: Top-level tests
   :header-rows: 1

   * - test
     - build
     - checks
   * - ``top-e2e``
     - full
     - 32 threads store results with private, named-slice, pair or four and
       hashed placements and probe words across the whole of MEM_SIZE. They
       meet at a barrier, thread 0 checks every other thread's results,
       the others combine a neighbor's, and they meet again. Every thread
       flushes its lines, and one thread also writes FLUSH of every enabled
       slice. Final memory (about 6,600 words) is compared with the
       expected-value script.
   * - ``top-e2e-reduced``
     - reduced
     - The same program on two quads, two slices and 32 KB of memory.
   * - ``top-e2e-defect``
     - full
     - The same with bank 4 and quad 3 removed before boot. MEM_SIZE must
       read 1.75 MB, SLICE_SUBST must send slice 3 to slice 4, the barrier
       must ignore the four missing threads, and the probes cover the whole
       remaining range.
   * - ``top-stream``
     - full
     - Copy, scale, add and triad on private data, each kernel separated by
       a barrier. Every element is checked.
   * - ``top-atomics``
     - full
     - Every AMO kind in 32 and 64 bits and LR/SC increment loops from all
       threads on shared hashed lines. Swapped values are checked by sum and
       XOR, the rest against the script.
   * - ``top-fft``
     - full
     - A 512-point radix-2 FFT in binary64 on all threads. The threads
       compute the first octant of the twiddles by their series, fold the
       other twiddles from it, load the input in bit-reversed order and run
       nine butterfly stages, each ended by a barrier. Input, octant,
       twiddles and data sit behind four different shared tags, so each
       stage reads other threads' results. The program is compiled without
       fused multiply-add contraction and the script repeats every rounding
       in the same order, so the octant and the transform are compared word
       for word. The script also holds its own transform against a direct
       DFT (largest difference 1e-9), and the program checks Parseval's
       relation to a relative 1e-9.
   * - ``top-bfs``
     - full
     - Level-synchronous breadth-first search from vertex 0 of a generated
       graph of 1,024 vertices with one to five edges each, of which 949 are
       reachable over 17 levels. Threads claim a vertex by an LR/SC
       compare-and-swap on its parent, append it to the next frontier with
       ``amoadd.w`` and meet at a barrier after every level. Levels,
       per-level counts and the totals gathered with ``amoadd.d``,
       ``amoxor.d`` and ``amomaxu.w`` are compared with the script. Parents
       depend on the order of the claims, so the harness writes them out and
       the script requires each parent to lie one level up with an edge to
       its vertex. The program checks the same before it reports.
   * - ``top-latency``, ``top-fairness``, ``top-barrier``, ``top-triad``
     - full
     - Target measurements (below). The programs also check their data.
   * - ``top-fairness_cold``, ``top-fairness_cold-reduced``
     - full, reduced
     - The fairness measurement beside streams to one line that start while the line is
       absent from its slice (section Targets). The program checks its data on both builds,
       and the figures of the full build are judged as targets.
   * - ``top-reset_cluster``, ``top-reset_cluster-s2``
     - full
     - Three rounds of register and window traffic, each interrupted by 16
       cycles of ``i_rst_n`` low while transfers are outstanding, on two
       seeds.
   * - ``top-reset_fabric``, ``top-reset_fabric-s2``
     - full
     - The same with ``i_axi_rst_n`` low alone.
   * - ``top-reset_pulse``, ``top-reset_pulse-s2``
     - reduced
     - ``i_rst_n`` low for one cycle, with a MAILBOX write, a window write or a window read
       presented from four cycles before the pulse to five cycles after the reset latency,
       twice at each offset, then pulses of 2 and 16 cycles with a MAILBOX write at every
       offset. Every accepted transfer must get exactly one response. No transfer may be
       accepted while the units are in reset. One accepted before must be answered SLVERR, unless its OKAY was shown by the units' first reset
       cycle, and its word must read 0 afterwards. One accepted after must complete with
       OKAY and be read back. A MAILBOX write presented in the first cycle after the units
       leave reset must be accepted in that cycle, unless an earlier write still waits for
       its response, and complete normally.
   * - ``top-reset_fabric_block``
     - reduced
     - ``i_axi_rst_n`` low for 8 cycles after 3 to 42 beats of a bank-to-AXI4 and of an
       AXI4-to-bank move, twice each. The move must fail with ``ERR_AXI`` counted, the
       fabric must take no write beat after the reset beyond those that its new addresses
       ask for, and moves both ways must then succeed word for word. Then a fabric reset of
       2 cycles 0 to 11 cycles after a window or register read has been accepted, with a
       window or register read presented in the first cycle after it, a fabric reset 0 to
       7 cycles after a window write and a window read were both accepted, with a register
       read after it, and a fabric reset up to 200 cycles into a window read that waits for
       the sweep after a cluster reset, with a register read after it. The read after the
       reset must return its own word, and the cut window write may or may not be done.
       Last, a bank-to-AXI4 move whose write responses are held back after the first times
       out (``TICK_PERIOD`` 128), and the fabric resets and loses the
       responses still owed on IDs 1 to 3. The next three moves on the same IDs must succeed,
       and ``ERR_AXI`` must not count again. The same follows with read beats held back
       after the fifth.
   * - ``top-reset_orphan``
     - reduced
     - The AXI4 memory takes one or three write beats of a bank-to-AXI4 move while it holds
       ``AWREADY`` low, and the cluster resets for 1, 2 or 16 cycles. ``AWVALID`` must stay
       high with its address unchanged until the memory takes it, 40 cycles after the reset,
       and the first address taken must be the offered one. Every byte of the burst after
       the taken beats must keep its old contents (``WSTRB`` zero), the memory must take
       exactly the beats that its addresses ask for, and the next move must write exactly
       its own data.
   * - ``top-reset_line``
     - reduced
     - Three times the west neighbor resets after 2 to 8 flits of two line writes into the
       cluster, while the other three neighbors keep the mesh interface busy with line
       writes, so that its flits wait in the router. The neighbor holds its link-up low for
       17 cycles and takes the cluster's link-up as a rise 17 cycles after its reset, as a
       router does. The cluster's link-up toward it must fall, every line of the other
       neighbors must be written, each cut line must hold its words or its old zeros,
       ``ERR_MESH`` must count exactly the error answers that the neighbor receives, its next
       line write must arrive whole, and every link must hold four credits of every VC at
       the end. Then the cluster resets for 1 and for 16 cycles while the west neighbor's
       two line writes into it are on their way, the neighbor stopping after 1 to 9 flits
       until the reset has begun. Each line write must get exactly one acknowledgment, the
       one that was open with the error bit, and a line acknowledged without an error after
       the reset must hold its words, any other line zeros. Then the cluster resets for 1
       and for 16 cycles in its own remote move to the east neighbor, which holds every
       acknowledgment. Each line write at the neighbor must be whole with the block's words
       or end in an error tail, at most one of them so. The held acknowledgments are sent
       after the reset, and ``ERR_MESH`` must count each one. No mesh link-up may fall in the
       cluster's resets, the next line write from the west and the next remote move must
       arrive whole, and every link must hold all its credits again.
   * - ``top-bar_fabric-reduced``
     - reduced
     - The cluster is the tree root with its east and south links up. Barrier 1 is scoped
       to the tree, and the east child sends the barrier's current bit, so it has not
       arrived. Every thread arrives and polls for 400 cycles, then ``i_axi_rst_n`` is low
       for 1, 2 and 3 cycles, 150 cycles apart. No thread may read the release, and each
       child's view of ``o_bar_down`` (the last value taken while ``o_bar_link_up`` was high)
       must stay at both bits of the barrier. Then the east child arrives and every thread
       must pass within 400 cycles. Next the running threads hold the following phase's bit,
       the east child sends nothing, the cluster resets and sweeps its memory, and
       ``i_axi_rst_n`` is low for 1 to 3 cycles. The children must keep seeing the frozen
       bit until the next ``BAR_PRESET`` write is accepted, and 0 once the write of 0 has
       been answered.
   * - ``top-corner-hitmiss``
     - full
     - A thread of quad 1 (a remote miss) and a thread of quad 0 (local to
       slice 0) reach one uncached line of slice 0 after a barrier release,
       one storing and one loading, over 64 rounds with their start swept by
       0 to 7 instructions each. The load must return the old or the new
       value, both threads must see the store afterwards, and the scenario
       fails unless slice 0 took the two requests of at least one line in
       consecutive cycles.
   * - ``top-corner-repart``
     - full
     - Thread 0 leaves 6 dirty lines in two sets of slice 0 and writes
       PARTITION = 7 while quad 1 has loads open at slice 0 (the scenario
       requires at least one). After the acknowledgment STATUS and PARTITION
       must read k = 7, the dirty data must be read back through slice 0
       and, after a flush, through slice 1, the taken ways must read zero and
       hold data through both windows, a scratchpad AMO must work, and way 0
       must answer poison to a load and an error to a store. Lowering k to 0
       must make way 7 stale again.
   * - ``top-corner-lrsc``
     - full
     - Thread 0 holds a reservation across two barriers while thread 4 (the
       next quad) stores to the same word, stores to another word of the
       line, performs an AMO on the line, stores to another line, or does
       nothing. The SC must fail in the first three cases and succeed in the
       other two, and the line must hold the right value.
   * - ``top-corner-defect``
     - full
     - Bank 4 and quad 3 removed. RUN_START of the removed threads must leave
       them stopped. Every barrier is used in both phases twice, the release
       must not wait for the removed threads, and their result slots must
       stay 0.
   * - ``top-corner-barscope``
     - full
     - The same program with ``BAR_SCOPE`` = 0xF, so every barrier runs through
       the tree of the lone root cluster.
   * - ``top-corner-poison``
     - full
     - Before start, the scenario places a double-bit error in one bank word
       and a single-bit error in another, by flipping macro bits through the
       backdoor (the bits are those that a window write of data bit 0
       changes). Thread 0 loads the poisoned word, which misses, into an FMA
       operand while threads 1 to 3 run FMA chains on the same quad FPU. The
       FMA must take a load access fault with ``mtval`` 0 at its own PC and
       leave its destination alone, the other words of the line must read
       correctly, the other threads' sums must be exact, and ERR_CORRECTED
       and ERR_UNCORRECTED must each read 1 after the run.
   * - ``top-corner-pmp``
     - full
     - Every thread makes a line in another quad's slice and the control
       block read-only through PMP with ``mstatus.MPRV`` and MPP = U, then
       stores to both. Each store must fault with cause 7, its PC and its
       address in ``mtval``, and change nothing. Loads stay allowed.
   * - ``top-sc_pmp-reduced``
     - reduced
     - One thread in user mode, with PMP entries that allow only its code (read and
       execute) and a log line (read and write), runs five SCs. ``sc.d`` to the log line
       without a reservation must retire with 1 and no trap. ``sc.d`` and ``sc.w`` to a
       denied line without a reservation, and ``sc.d`` to it with a reservation on the log
       line, must each fault with cause 7, their PC in ``mepc`` and the address in
       ``mtval``, and leave ``rd`` alone. A misaligned ``sc.d`` to the denied line must
       fault with cause 6. The denied line must keep its contents.
   * - ``top-corner-pmpkill``
     - full
     - Thread 4q of every quad may only read two lines through PMP (``mstatus.MPRV``, MPP =
       U), one on its own slice and one on slice q + 1. In each of 32 rounds it sends to both
       lines a store, an ``amoadd.d``, an ``sc.d`` after an allowed ``lr.d`` and a store to
       the reserved word, each of which must fault with cause 7 at its own PC, with the address
       in ``mtval`` and the destination unchanged. Two other threads use each line at the same
       time, one through the direct path and one through the switch. In even rounds one of
       them holds an LR across the killer's requests while the other loads, and its SC must
       succeed. In odd rounds both add to a count with ``amoadd.d`` and store their own word
       at times that move across the killer's sequence. Counts, reserved words and stores must
       end exact and the words that only the killer stores to unchanged. The scenario fails if
       a refused write of a killer is applied at a slice, if a request from any other thread
       is killed, or if no killed request reached a slice entry within two cycles of a legal
       request to its line.
   * - ``top-corner-subword``
     - full
     - Byte, halfword and word stores at every aligned position of a word,
       each followed by signed and unsigned loads of every position, through
       four placements, against a shadow copy.
   * - ``top-corner-cbo``
     - full
     - ``cbo.clean`` must leave the data in the bank (read through a second
       slice) and the line in the first slice. ``cbo.inval`` must drop a
       stale clean copy, so the next load reads the bank. A dirty line
       invalidated may read either value.
   * - ``top-corner-slicereg``
     - full
     - Refused slice register loads (unlisted offsets, FLUSH, a halfword)
       must answer poison, so their use faults, and refused stores must set
       ``msterr``.
   * - ``top-corner-icache``
     - full
     - ``corner_subword`` with one data bit flipped in every row of every
       instruction cache macro 4,000 cycles after start. The program must
       still pass, because every hit on a flipped row must be caught by its
       parity and fetched again, and ERR_TAG must count at least one error.
   * - ``top-corner-remote``
     - full
     - A remote address with the own cluster id must reach local memory. A
       load from another cluster, whose links never come up here, must
       answer poison and a store must set ``msterr``.
   * - ``top-corner-tagpar``
     - full
     - Thread 0 alone keeps three lines in slice 5, where nothing else is
       placed, and asks the harness through ``MAILBOX[20]`` to ``[22]`` to
       break their tags through the backdoor. In a clean line one copy is
       broken and the bank word is changed through the window, and the next
       load must return the new bank word, so the line was fetched again. In
       a dirty line one copy is broken, and the stored data must read back
       before and after a ``cbo.inval``, while the lines that the broken
       copy names must keep their data. In a dirty line both copies are
       broken, and the next load must answer poison (its use faults with
       ``mtval`` 0), after which the line reads its old bank data. ERR_TAG
       must count at least three, ERR_UNCORRECTED exactly one and
       ERR_CORRECTED none. The scoreboard is told of the lost line.
   * - ``top-corner-ctrl``
     - full
     - Thread 0 reads a control register with ``lw`` and ``lwu``, which must sign- and
       zero-extend it. Byte, halfword and doubleword loads and stores, an AMO, LR and SC to
       the control block must each trap at their own PC with a load or store/AMO access
       fault, misaligned ``lw`` and ``sw`` with the misaligned exception, and a cbo not at
       all. Neither the register nor ``ERR_ACCESS`` may change. This test runs on the
       default seed only.
   * - ``top-irq``
     - full
     - Each interrupt source in turn, with the mesh neighbors live: an
       uncorrectable word read through the window, a request with a bad
       ``hdr_par`` from the south neighbor, a block move to the AXI4 memory
       and one whose first burst is answered SLVERR. Each event first comes
       with its own source masked and every other source enabled, and
       ``o_irq`` must stay low while ``IRQ_STATUS`` shows exactly the
       source's bits. Enabling the source must raise ``o_irq`` within four
       cycles of the write response, and clearing ``IRQ_STATUS`` must lower
       it as fast. The event is then repeated with the source enabled, and
       ``o_irq`` must rise, hold until the clear and fall. ERR_UNCORRECTED,
       ERR_MESH and ERR_AXI must count exactly the events.
   * - ``top-irq_thread``
     - reduced
     - Thread 0 runs ``irq_thread.c`` with ``IRQ_ENABLE`` at 0x3. It loads a word in which
       the testbench placed a double-bit error, and later loads from another cluster,
       which the links that never come up make undeliverable. Neither answer is used, so
       no fault is taken. After each load ``o_irq`` must rise within 20,000 cycles,
       ``IRQ_STATUS`` must read exactly 0x1 and then 0x2, and a write of that bit must
       lower ``o_irq`` within four cycles of its response and leave ``IRQ_STATUS`` at 0.
       The thread waits for the host in ``MAILBOX[16]`` before its next load, so the
       events never overlap. ERR_UNCORRECTED and ERR_MESH must each read 1.
   * - ``top-regs``, ``top-regs-reduced``
     - full, reduced
     - A window write and read issued while ``MEM_STATUS[0]`` still reads 0 must wait for
       the sweep and return the written word. Every offset of the register space then reads
       its reset value with OKAY, also with
       address bits 20:12 set, and reserved offsets read 0. Writes of all ones, a pattern
       and zero to every read-only and reserved offset are answered OKAY and change
       nothing. Read/write fields keep only their bits, the defect maps keep absent units
       at 1 and move ``MEM_SIZE`` and ``SLICE_SUBST``, every quad disabled makes each slice
       serve itself and ``RUN_START`` start nothing. Partial ``WSTRB``, unaligned register
       and window addresses, window accesses and a block at or above ``MEM_SIZE``, a
       ``TICK_PERIOD`` of 0, the reserved kind, a fifth open command and defect-map writes
       while the engine is busy must each be answered SLVERR (a read with data 0), change
       nothing and add exactly one to ``ERR_ACCESS``. Four moves from AXI4 then run while the window reads and
       writes other words of the same banks, which must keep their values, and reads
       words of the blocks, which must hold their old or new contents. ``IRQ_STATUS`` must
       ignore writes of 0.
   * - ``top-stop_atomics``, ``top-stop_atomics-reduced``
     - full, reduced
     - Every thread repeats ``amoadd.d``, ``amoadd.w`` and an LR/SC increment on three
       shared lines and records its rounds. The host stops a random group of threads
       eight times, waits for ``STOPPED``, checks ``RUNNING`` and starts the group again,
       so that threads restart from ``BOOT_PC`` in the middle of their atomics. Each total
       must reach the rounds of all threads and exceed them by no more than the number of
       stops.
   * - ``top-ctrl_contend``, ``top-ctrl_contend-reduced``
     - full, reduced
     - Every thread writes ``QUAD_DEFECT`` twelve times while the host writes it 48 times
       and reads ``ERR_ACCESS``. Every write must be refused (an error acknowledgment that
       sets ``msterr``, or SLVERR), ``ERR_ACCESS`` must never decrease and must end at
       exactly the number of refused writes, and the map must be unchanged. Each thread
       also sets and clears its own ``MSIP`` bit and must read it back and see
       ``mip.MSIP`` follow.
   * - ``top-litmus-reduced``
     - reduced
     - Four pairs of threads on different quads run 128 rounds of message passing and then
       128 rounds of store buffering. In message passing the producer writes two data words and
       then the flag with ``amoswap.w.rl`` or with ``fence rw,w`` and ``sw``. The data lies on
       the consumer's own slice and the flag on the producer's. Just ahead of the data the
       producer stores to eight lines of the data's slice that it flushed in the round before,
       so that the slice owes eight answers to the producer's quad and holds its switched ports
       (switch chapter, section Request path). The data stores can then wait in the switch,
       while the flag store and the consumer's loads take the direct path. The consumer reads the
       flag with ``amoor.w.aq`` or ``lr.w.aq`` and loads the data in the same loop iteration,
       so that only the acquire orders the loads. After seeing the round's flag it must read
       every data word of that round. Rounds alternate between two sets of lines. In store
       buffering both threads start each round from a barrier, store their own word and load
       the other's across ``fence rw,rw`` or ``amoswap.w.aqrl``, and both must never read the
       old value. The two words change slices every round. The expected values require every
       round and no forbidden outcome, and ``result[0]`` to ``result[6]`` give the rounds with
       stale data, spins that saw the new data before the flag, spins that saw neither,
       both-old rounds, the two one-sided outcomes and both-new rounds.
   * - ``top-run_thread-reduced``, ``top-run_thread``
     - reduced, full
     - ``TICK_PERIOD`` is 4096, and thread 5 runs ``run_reuse.c``. It loads the word at
       offset ``0x600`` of the east neighbor and stores beside it, and the neighbor holds both
       answers. Four cluster resets follow, three low for one to four cycles and high for 2 to
       21, then one of four cycles. In the next run the thread loads the word at ``0x700``,
       stores and executes a FENCE, whose answers are held too, and the neighbor sends the two
       old answers 2,450 to 2,500 cycles after their requests. The stores after the FENCE must
       come only after the new acknowledgment has been sent, 400 cycles later, and carry the new
       word and ``msterr`` 0, and ``ERR_MESH`` must read 2. In this test and the three below,
       the ``run`` field of every request and line write must name the run that the interface
       chapter gives (section Mesh interface).
   * - ``top-run_block-reduced``
     - reduced
     - A remote move to the east neighbor whose 16 acknowledgments are held, the same four
       cluster resets, the block again and a second move whose acknowledgments are held too.
       The old acknowledgments arrive 2,350 cycles after the first old line. The move must not
       complete in the next 300 cycles, and ``ERR_MESH`` must read 16. On its own
       acknowledgments it must then complete without an error and leave the block at the
       neighbor.
   * - ``top-run_none-reduced``
     - reduced
     - Four runs each leave a remote load and store whose answers the neighbor holds, and each
       ends in a cluster reset, so that every run owes answers after the fourth. The thread's
       load must then be answered with poison, which faults at its use with cause 5 and
       ``mtval`` 0, and its store must set ``msterr`` at the FENCE, both within two tick periods.
       A remote move must fail with ``ERR_MESH`` at 16, which is then cleared, and no request or
       line write may leave the cluster. The neighbor then sends the answers of the second run,
       and ``ERR_MESH`` must read 2. A load, a store with a FENCE and a move must then complete
       as usual, and the answers of the other three runs must be dropped and counted.
   * - ``top-run_keep-reduced``
     - reduced
     - A remote load and store whose answers are held, a cluster reset, and then ten cluster
       resets, each after a run whose remote load, store and FENCE completed. Every run must
       load its word with ``msterr`` 0 after the FENCE, and ``ERR_MESH`` must read 2 once the
       held answers arrive.
   * - ``top-mesh_forward-reduced``
     - reduced
     - The neighbor models of the 2 x 2 top chapter (section Single-cluster mesh neighbors)
       send random requests while the threads run the traffic phase of ``mesh_remote``. From
       (0,0) only the west neighbor's requests can pass the cluster on XY turns both ways, so
       it sends 3,600 requests on both VCs, nine in ten of them to clusters east of the
       cluster, straight through, with their answers turning from east to south on the
       response network. The other neighbors send 300 requests each into the cluster. Each
       neighbor returns credits late and holds back the credits of a random VC for 8 to 160
       cycles at a time, and the north neighbor holds its link-up low for 2,500 cycles. Every
       forwarded request must arrive once, unchanged, on its XY link and in order per source,
       VC and link, every answer must match its request, at least 3,000 requests must pass,
       ``ERR_MESH`` must stay 0, and at the end every credit must be back on both sides of
       every link.
   * - ``top-reset_busy``
     - full
     - A cluster reset while four block moves wait on a slow AXI4 memory and the mesh
       neighbors keep sending requests into and through the cluster. No mesh link-up may
       fall, every request sent to the cluster must get exactly one answer, its data or an
       error answer from the cluster, and every request through it its data. Afterwards the
       status registers must read their reset values, the block engine must go idle with the
       blocks holding the zeros of the sweep, new mesh traffic and two moves must complete,
       and ``e2e`` must pass on the same cluster.
   * - ``top-stale_epoch-reduced``
     - reduced
     - With ``TICK_PERIOD`` 200, thread 0 runs ``stale_epoch.c``. Four stores to the east
       neighbor are left unacknowledged and expire, and ``msterr`` must read 1 after each.
       A store to the south neighbor and a FENCE follow. While the FENCE waits, the east
       neighbor sends the four held acknowledgments, and the south store's own comes last,
       120 cycles after the store. The store that the thread sends after the FENCE must
       arrive after that acknowledgment with ``msterr`` 0, or two tick periods after the
       south store at the earliest with ``msterr`` 1, and ``ERR_MESH`` must read 4.
   * - ``top-stale_line-reduced``
     - reduced
     - With ``TICK_PERIOD`` 32, a remote move to the east neighbor whose line 15 is never
       acknowledged must fail with ``ERR_MESH`` 1. Twelve ticks later a second move holds
       its line 15 too, and the first move's acknowledgment of line 15 arrives, without an
       error. The second move must not complete before its own line 15 is answered or has
       expired, and its own acknowledgment, sent with the error bit, must fail it. ``ERR_MESH``
       must read 2, or 3 if the old acknowledgment is counted as a drop.
   * - ``top-stale_reset-reduced``, ``top-stale_reset``
     - reduced, full
     - ``TICK_PERIOD`` stays at 4096. A remote move to the east neighbor whose 16
       acknowledgments are held, a cluster reset of four cycles, the block again and a
       second move whose acknowledgments are held too. The old acknowledgments arrive first,
       and the move must not complete in the next 300 cycles. Once its own acknowledgments
       arrive it must complete without an error, and ``ERR_MESH`` must read 16. Then thread 0
       runs ``stale_reset.c``: it loads a word of the east neighbor and stores beside it, both
       answers held, and the cluster resets. In the next run the thread loads another word,
       stores and executes a FENCE, and the neighbor sends the two old answers. The stores
       after the FENCE must come only after the new acknowledgment has been sent, 400 cycles
       later, and carry the new word and ``msterr`` 0, and ``ERR_MESH`` must read 2.

The block engine scenarios (``top-block_moves``, ``top-block_reset``, ``top-block_boot``,
``top-block_remote_down`` and ``top-axi_timeout``) are described in the block engine chapter,
the mesh scenarios (``top-mesh_remote``, ``top-mesh_remote-reduced``, ``top-mesh_inject``,
``top-mesh_reset_cluster``, ``top-mesh_reset_fabric`` and ``top-mesh_hol``) in the 2 x 2 top
chapter, section Single-cluster mesh neighbors, ``top-remote_stream`` in the switch
chapter, and ``top-mul_late`` in the thread chapter.

The corner tests run on the default seed 7 and again on every seed of
``TOP_CORNER_SEEDS`` (11, 23 and 31), as ``top-corner-<name>-s<seed>``. The
seed sets the random initial state of flops and RAMs and the harness's own
random choices. Each seeded run prints its run time. The runs that take seconds of processor
time (``top-mesh_remote-reduced``, ``top-mesh_inject``, ``top-mesh_reset_cluster``,
``top-mesh_reset_fabric``, ``top-regs-reduced``, ``top-stop_atomics-reduced`` and
``top-ctrl_contend-reduced``) run again on every seed of ``TOP_SHORT_SEEDS`` (3, 5 and 9), as
``top-<name>-s<seed>``.

The reset tests follow the architecture's Reset section. In a cluster reset,
every transfer accepted before the reset whose response was not yet shown must
be answered with SLVERR, nothing may be accepted during the reset, the
transfer presented in the first cycle after it must complete normally,
MAILBOX, BOOT_PC and STOPPED must hold their reset values, and memory must
become usable again. In a fabric reset the testbench, being the fabric, drops
its own outstanding transfers. A read presented in the first cycle after the
reset must return the MAILBOX value written before it, and BOOT_PC must keep
its value.

The units see a cluster reset the reset latency after ``i_rst_n``, so the testbench
delays its view of ``i_rst_n`` by that many cycles (``+reset_latency``, by default the
specified latency) before it applies the port rules and decides whether a transfer was
accepted before, during or after a cluster reset. ``i_axi_rst_n`` is not delayed. The
scoreboard and the 2 x 2 testbench delay their view in the same way. At power-up every
flop, including those of the reset pipeline, starts random, so the units are in an unknown
state until the first reset has reached them. The testbenches therefore turn the RTL
assertions on, and begin their port checks, only from the cycle after the reset latency.
The mesh scenarios of the single-cluster testbench follow every cluster reset at the port
(section Single-cluster mesh neighbors of the 2 x 2 top chapter). A request to the cluster
that is open at a cluster reset, or sent before the units leave it, must get exactly one
answer: its data, or an error answer from the cluster in the form the specification gives,
never before the units' reset began. A request or line write through the cluster is never
touched by the reset.

Arithmetic sweeps
~~~~~~~~~~~~~~~~~

The thread's multiplier and the FPU pipe's wide add (stage A, Quad FPU chapter) are checked bit
for bit, so that either datapath can be rebuilt for timing with its ports and latency kept.
Operands are placed so that the sum or the product carries or borrows into every bit position,
across every part of the split add, in every sign, and random streams follow. Expected values
come from ``__int128`` arithmetic, Python integers and SoftFloat on the host, and on the cluster
from the integer models of ``dv/tests/cases/arith_model.h``, which form products by shift and
add and round exact sums by comparison. ``make test-arith`` runs the four unit suites below one
after another, and ``top-arith`` is part of ``make test-top``.

.. list-table:: Arithmetic sweep targets
   :header-rows: 1

   * - target
     - bench
     - checks
   * - ``test-arith-mul``
     - ``alp_thread_mul`` alone
     - Every form against ``__int128`` for (2^k - 1)(2^j + 1), (2^k - 1)(2^j - 1) and
       2^k 2^j with every k and j from 0 to 64 and both operands negated in turn, operands
       built from the 16-bit digits 0, 1, ``0x7FFF``, ``0x8000``, ``0xFFFE`` and ``0xFFFF``,
       and 400,000 random operations, on two seeds. EX is held at random for one to four
       cycles, with the held operands kept or changed, and every product must appear in the
       product register in its own cycle.
   * - ``test-arith-thread``
     - one thread, and one thread of a quad
     - A generated program runs about 2,700 operand pairs through all five forms, once
       back to back and once with stores, FENCE, loads and FPU requests between them, then
       dependent chains, overwrites of a product's register right after its multiply, and
       streams of up to 68 products beside four answers of the slow remote cluster. It runs
       with the trace hold, with interrupts and on the quad.
   * - ``test-arith-fpu``
     - ``alp_fpu``
     - About 164,000 vectors per seed from ``dv/units/fpu/gen_carry.py`` beside the unit's
       own vectors at scale 1, on two seeds. FADD, FSUB and the fused forms with a
       multiplier of one add significands of eight shapes (1.0, all ones and 1.0 plus one
       unit in the last place) at every distance from 2p + 8 places above to 3p + 8 below,
       in all sign pairs, and k trailing ones at every distance, p being the precision (24
       or 53). The fused forms add a one at
       the start of each run of (2^u + 1)(2^v - 1), and addends that complete or cancel the
       low part of random products. Random operands made of runs of ones follow. SoftFloat
       gives every result and its flags.
   * - ``test-arith-model``
     - host
     - The integer models against SoftFloat on about 109,000 vectors of both generators
       and against Python integers on 269,000 products.
   * - ``top-arith``
     - full
     - Every thread takes its share of the chain-end and 2^k - 1 sweeps of the multiplier
       in every sign and 128 random pairs, in four kinds of block: five forms back to back,
       in both operand orders, beside two loads from another quad's slice, and as a
       chain of dependent products. It then runs the distance, trailing-ones and product
       sweeps and 128 random operations of each FP format in every rounding mode, and
       checks every result and its flags against the models. The build step fails if a
       model function holds a multiply, divide or FP instruction or calls outside the models.

In every run of ``make test-thread`` and ``test-arith-thread`` the thread testbench also
checks the second write port. Each integer write on it must belong to the oldest retired load,
AMO, LR, SC, FPU operation or multiply still owed to that register. A product must come in the
cycle after its multiply retires, unpoisoned, and equal to the product of the values that its
sources held in program order, so a product that is lost, late, doubled or written for a
trapped multiply fails the run.

On commit 1c92834, on a machine shared with other jobs, the four unit suites ran in 3, 18, 13
and 5 s of one core once built, and ``make test-arith`` with its builds took 7.0 minutes of wall
time and 3.3 of processor time. ``top-arith`` ran 178,576 cycles, checking 5,780 products and
2,010 FP results, in 2.2 minutes of one core.

``make mutants-arith`` runs the mutant rows of the FPU pipe (M06, M17 and M23) against
``test-arith-fpu`` and ``top-arith``, each on a copy of the tree that is removed after its run.
On commit 1c92834 both targets killed all three rows, ``top-arith`` in 14 to 18 processor
minutes a row, most of it the model build. No row of the mutant table lies in the thread's
multiplier, in the FPU's multiplier or in the parts of stage A, so the sweeps have not been
shown to find a fault there. Their reach into the parts of stage A is argued from the
distances they cover, which exceed the 163-bit sum on both sides, and was not measured, because
the testbenches read no signal inside the pipe.

Performance counters
~~~~~~~~~~~~~~~~~~~~

The counters are checked in the CSR unit test and by three programs that run on both builds
in ``make test-top``, and alone in ``make test-top-perf``. A program opens a window by
clearing ``mcountinhibit`` and closes it by setting every bit, both from one block of
assembly, so an instruction counts exactly when it retires between the two writes. Cycle
events are held between bounds that follow from the latencies the design states, and no
count is taken from the design.

``make test-csr`` drives ``i_hpm_events`` of ``alp_thread_csr`` directly. Its directed cases
read and write every counter, selector and inhibit bit, read ``mhpmcounter7`` to ``31``,
``mhpmevent7`` to ``31`` and ``hpmcounter7`` to ``31`` as zero after writes, check user-mode
reads of ``hpmcounter3`` to ``6`` under several ``mcounteren`` values and every other
user-mode counter read as illegal, select all 32 event numbers on every counter, and write a
counter, set or clear one of its words in the cycle of its event. Around the end of the low
word a counter is read in every cycle, held there without events, and written in the wrap
cycle with and without a low word of all ones. ``mcycle`` and ``minstret`` are inhibited
in and after the cycle of the write, including a ``minstret`` writer that retires while
inhibited, and a start clears counters, selectors and ``mcountinhibit`` while a low word
is all ones. The random run adds a model of the four counters and ``mcountinhibit`` with
random events every cycle. A selector written in the cycle of an event is left open by the
specification, so the random run has no events in such a cycle.

.. list-table:: Counter programs
   :header-rows: 1

   * - test
     - checks
   * - ``top-perf_retire-full``, ``-reduced``
     - Thread 0 counts three windows of straight-line code, each repeated four times:
       every load, store, AMO, LR and SC kind and every multiply and divide (LOAD 36,
       STORE 24, ATOMIC 20, MULDIV 52), taken and untaken branches, JAL, JALR, and traps
       of a faulting load and store, a misaligned load, ECALL and EBREAK, which retire
       nothing (TAKEN 12, TRAP 20, LOAD 4, STORE 4), and 15 FP operations with loads and
       stores to another cluster and to the own cluster's id through the remote window (FP
       60, REMOTE 12, LOAD 12, STORE 8). The mesh neighbors are live (``+mesh_live=0xF``).
       Every count is exact.
   * - ``top-perf_cycles-full``, ``-reduced``
     - Thread 0 alone, once the other threads poll a barrier: 32 dependent loads that hit
       (STALL_LOAD 93 to 104, from a load-to-use of 4), 16 dependent FP adds (STALL_FPU at
       least 6 a dependent, from the pipe's 7 cycles), 8 dependent divides of a 16-bit
       dividend (STALL_FPU at least 20 each, at most 48), 8 fences each behind a load of a
       flushed line (ORDER 6 to 32 each, from a miss path of at least 10 cycles and a miss
       load-to-use of at most 24), jumps through 8 lines of code never fetched (FETCH_EMPTY
       at least 4 each) and 4 WFIs woken by the thread's own ``MSIP_SET`` store (WFI at
       least 2 each). Then every thread stores 16 times at once into a line of its own in
       slice 0, which an earlier store brought in. A slice takes at most one request a
       cycle, so the k-th thread to finish waited for the stores of k - 1 others, and the
       sum of MEM_WAIT must reach a quarter of 16 T (T - 1) / 2 for T threads. Hits to one
       slice are served within 64 cycles (the fairness target), so no thread may wait more
       than 64 cycles a store. The other events of each window are checked exactly (zero
       where none can occur), and no count may exceed the window's cycles.
   * - ``top-perf_miss-full``, ``-reduced``
     - Eight threads of quads 0 and 1 take turns, between barriers, in 25 single accesses
       of a known pattern on a freshly reset cluster: first touches and repeats of one line
       by several threads of a quad, a quad's own copy of a line that another quad's slice
       holds, a read of that slice's copy from the other quad, LR and AMO first touches,
       a store that brings its line in, a load into ``x0``, a flushed clean line read
       again, hashed and pair placements and a control register read. MISS, LOAD, ATOMIC
       and STORE of every thread are compared with the counts of the reference model,
       which replays the steps in program order (``alp_miss_expect``).

The expected MISS counts come from the reference model's per-slice line presence. A line
counts as held by a slice once the slice has served a request to it, until a flush or
invalidate of that slice removes it, so the model is exact only while no line is evicted
and no two requests to one line of one slice overlap. The miss program keeps to both: its
eight lines fit in every build, each access waits in its window for its answer, and the
steps are separated by barriers.

The programs of the instruction-set comparison, the random streams and the reference
programs, read no counters, so the comparison masks nothing.

.. list-table:: Cycle events of ``top-perf_cycles`` on seed 7, the same on both builds
   :header-rows: 1

   * - window
     - counted
     - bounds
   * - 32 dependent loads
     - STALL_LOAD 95
     - 93 to 104
   * - 16 dependent FP adds
     - STALL_FPU 159
     - 96 to 272
   * - 8 dependent divides
     - STALL_FPU 215
     - 160 to 432
   * - 8 fences behind misses
     - ORDER 96
     - 48 to 256
   * - 8 jumps into cold code
     - FETCH_EMPTY 94
     - at least 32
   * - 4 WFIs
     - WFI 12
     - at least 8
   * - stores of every thread into slice 0
     - MEM_WAIT summed over the threads 13,654 (full, most 458 in one thread) and 777
       (reduced, most 101)
     - at least 1,984 and 112, at most 1,024 in a thread

``make test-csr``, ``make test-top-perf`` and ``make test-isa-qemu`` pass on the merged RTL.
The cycle program on both builds and the retirement program on the reduced build also pass on
seeds 11 and 23. On seed 23 the miss program of the full build counts one miss too many for
thread 3, because the control block leaves the missed bit of its answers undriven and the
flops start random. The scoreboard reports the same bit on control register reads, which fails
the corner tests on seeds 11 and 23 and three short runs on seed 3, each listed in
``dv/known_failures.txt``. ``make test-top`` passed every other test. On the instrumented reduced model the three counter
programs and ``top-e2e-reduced`` hit all 17 counter cover points (fewest: ``hpm_miss_and_load``
once, ``hpm_miss_and_stall`` twice). ``make coverage`` was not run.

Invariants
----------

The retire monitor checks these on every cycle of every run:

* A trapped instruction writes no register.
* Port 0 writes only the destination of the instruction retiring in the same
  cycle. An instruction whose destination is not written at retirement owes
  exactly one late write on port 1, and a port 1 write with nothing owed is an
  error. After RUN_STOP nothing may be owed. This is how "every request gets
  exactly one response" is seen from the trace, for loads, AMOs, LR, SC, FPU
  operations and divides.
* No thread passes a barrier phase before every participant has arrived. The
  monitor tracks each thread's mbar value from its CSR writes (using a shadow
  register file built from the trace), counts arrivals per barrier, and when a
  thread's mbar read shows its phase released, requires that every started
  thread has made the same number of arrivals.
* Same-address order per thread. The monitor keeps, per thread, the bytes of
  the thread's own stores (address from the shadow register file, full
  address including the tag) and checks every load that reads them, whether
  its data comes at retirement or late. Bytes touched by an AMO, LR, SC or
  ``cbo.inval``, bytes stored from a register whose value the trace has not
  shown yet (register files start random), and everything after the thread
  has seen a barrier release are unknown and not checked. The run prints how
  many loads were checked. Every program also reads back what it wrote, and
  the instruction-set comparison checks every load value of the random
  streams.

Cover points
------------

.. list-table:: Cover points
   :header-rows: 1

   * - cover point
     - where it is seen
   * - every thread of every enabled quad retires and reports
     - mailbox polling, all tests
   * - loads completing after retirement (port 1 writes)
     - retire monitor, all program tests
   * - barrier episodes with all participants, barriers 0 and 2
     - ``top-barrier`` (12 rounds), ``top-e2e`` (2)
   * - every placement tag class (private, all, four, pair, slice)
     - ``top-e2e``, random streams
   * - every AMO operation at both widths, LR/SC retried under contention
     - ``top-atomics``
   * - cbo.flush from every thread, slice FLUSH register of every enabled
       slice
     - every program, ``top-e2e`` (FLUSH)
   * - defect map with a middle bank and a quad removed
     - ``top-e2e-defect``
   * - AXI4-Lite transfers answered SLVERR by a cluster reset, dropped by a
       fabric reset, accepted in the first cycle after each
     - ``top-reset_cluster``, ``top-reset_fabric``
   * - a write accepted in every cycle from before a one-cycle cluster reset to after the
       reset latency, a read after a fabric reset while the window owes an answer, write
       responses and read beats owed across a fabric reset, write beats taken ahead of
       their address across a cluster reset, a neighbor reset with its flits held in the
       router
     - ``top-reset_pulse``, ``top-reset_fabric_block``, ``top-reset_orphan``,
       ``top-reset_line``
   * - requests of every kind and line writes sent to a cluster in reset, requests held by
       its slices at a reset of 1 to 16 cycles, line writes into and out of the cluster cut
       by its reset, packets through a cluster in reset, and requests taken in the first
       cycle after the reset
     - ``top-mesh_reset_requests-reduced`` and the other ``top-mesh_reset_*-reduced``
       scenarios, ``top-mesh_reset_answers``
   * - a remote miss and a local access to one line in consecutive cycles
     - ``top-corner-hitmiss``
   * - repartition with dirty lines and open misses, scratchpad through both
       windows, stale scratchpad accesses, lowering k
     - ``top-corner-repart``
   * - an LR/SC pair broken by a store or AMO of another quad
     - ``top-corner-lrsc``
   * - every barrier in both phases with a quad removed, and under
       ``BAR_SCOPE``
     - ``top-corner-defect``, ``top-corner-barscope``
   * - a double-bit and a single-bit bank error, poison reaching an FMA,
       instruction cache parity errors
     - ``top-corner-poison``, ``top-corner-icache``
   * - PMP faults of stores to another slice and to the control block
     - ``top-corner-pmp``
   * - PMP-killed stores, AMOs and SCs at a slice entry beside legal traffic to the line
     - ``top-corner-pmpkill``
   * - byte and halfword accesses at every position, ``cbo.clean`` and
       ``cbo.inval``, remote addresses
     - ``top-corner-subword``, ``top-corner-cbo``, ``top-corner-remote``
   * - a slice tag error in a clean line, in a dirty line with one good copy
       and in a dirty line with none
     - ``top-corner-tagpar``
   * - every interrupt source masked, enabled, raised and cleared
     - ``top-irq``
   * - interrupts raised by a thread's own load of an uncorrectable word and by its
       undeliverable remote load
     - ``top-irq_thread``
   * - requests and answers on both VCs passing the router under neighbor backpressure and a
       neighbor's link-up held low
     - ``top-mesh_forward-reduced``

Outside the block engine and mesh scenarios, the AXI4 master carries no
traffic, and the mesh and barrier tree neighbors are held with their links down.
Their models then check only the reset rules and that no flit is sent on a down
link, so the remote accesses of the corner tests end as undeliverable or timed
out, never as an answer from a peer.

Cases of the plan
-----------------

The plan named these cases for the mesh and the block engine before their RTL existed.

.. list-table:: Cases of the plan
   :header-rows: 1

   * - case
     - expected outcome
     - covered by
   * - a cluster forwarding a block line write is reset after it has sent the head and one
       data flit to the next cluster
     - the router of the reset cluster keeps forwarding, so the line write arrives whole and
       no link goes down
     - ``top-mesh_reset_transit-reduced`` (line writes and requests from the west to the east
       neighbor through a cluster in reset), ``top2x2-reset_forwarding`` and
       ``top2x2-reset_crossed`` (a forwarding cluster reset in the middle of remote loads,
       stores and AMOs, with the 2 x 2 packet monitor requiring every packet to arrive). No
       test starts the reset while a line write is partway through the cluster.
   * - a request to a cluster that is in reset
     - the cluster's own mesh interface answers it with an error response or acknowledgment,
       which no cluster counts in ``ERR_MESH``
     - ``top-mesh_reset_requests-reduced`` (every kind of request and line writes),
       ``top2x2-held`` (loads and stores), ``top2x2-reset_crossed`` (loads, stores and AMOs
       around resets of 1 to 50 cycles) and ``top2x2-block_remote`` (a remote block move)
   * - a block move from a bank to AXI4 right after a slice FLUSH and a FENCE
     - the block engine reads the data written back by the flush
     - No test. The top-level block scenarios move data that the window or the engine
       wrote, never lines that a slice has just written back.

Instruction-set comparison
--------------------------

Spike is not packaged for this machine, so QEMU's virt machine
(``qemu-system-riscv64``) is the instruction-set reference. Its RAM starts at
the local memory base, so the same ELF runs on both. QEMU runs with 32 harts,
single-threaded TCG, one instruction per translation block and the ``exec``,
``cpu`` and ``fpu`` logs, filtered to the compared range, so the log holds the
full register state before every compared instruction.

The compared programs are random streams from ``alp_gen_random.py`` on fixed
seeds. Each of 8 streams is straight-line code of 160 random items
(integer, M, A with LR/SC, FP through the FPU and in the thread, loads and
stores of every size, short forward branches and jumps), about 400
instructions once constants are expanded. Hart *h* runs stream *h* mod 8 from
its own seed, on a 1 KB region that it alone touches, reached through
placement tag *h* mod 16, and at the end stores all its registers into the
region.

About a third of the items are FP, a tenth M and a tenth A. FP operands are
special values (signed zeros, infinities, quiet and signaling NaNs,
subnormals, the limits of the integer conversions, halves), values near one
whose sums and products must round, and raw bits. Doubles live mostly in f0
to f15 and NaN-boxed singles in f16 to f31, and one operand in ten comes from
the other half, which checks NaN-boxing. Every rounded operation takes one of
the five static modes or the dynamic one at random, ``fsrmi`` sets ``frm`` to
any legal mode, and ``frflags`` and ``fsflags`` read and swap the accrued
flags, so the flags are compared as well. About half of the multiplies and
divides take a corner pair: a zero divisor, the signed overflow of either
width, extreme products, and 32-bit forms with other bits in the upper half.
AMOs take every ordering suffix and sometimes ``x0`` as destination. Most
LR/SC pairs succeed with up to two instructions between them. An SC without
a reservation, or to another address than its LR, fails on both models.

After the random part, the generator appends every coverage goal that the
seed has not produced yet: each FP operation in both formats, each conversion,
each rounded operation with each of the six rounding fields, each multiply
with a corner pair, each divide and remainder with a zero divisor and with
the overflow pair, each AMO at both widths, and the three LR/SC outcomes at
both widths. Every seed therefore covers every goal. The mix and the count of
each goal are written to ``mix.txt`` in the seed's folder.

For each hart the comparison requires:

* the same sequence of PCs in the compared range,
* for every integer and FP register, the same sequence of written values, in
  the program order of the instructions that wrote them (late writes are
  matched to their instruction through the commit log), with repeats of an
  unchanged value ignored because QEMU's log only shows changes,
* the same final contents of every region, compared by local-memory offset.

QEMU sometimes logs a block that it leaves before executing it, and logs it
again when it runs. A state identical to the one before it is therefore
dropped, which is safe because the streams never branch backward.

What the cluster has and QEMU lacks is kept out of the compared range:

* The runtime tells the two apart by ``misa``: QEMU reports supervisor mode,
  which the cluster lacks. On QEMU the barrier helper uses an AMO
  sense-reversing barrier in memory instead of mbar, cache flushes and slice
  registers are skipped, and hart 0 prints the result regions on the UART and
  ends the run through the test finisher instead of writing MAILBOX.
* The runtime lives in its own section between ``__rt_start`` and
  ``__rt_end``, and the compared range (``alp_stream_begin`` to
  ``alp_stream_end``) holds only the streams, so no mbar access, barrier spin
  loop, control-block or slice register access, cycle counter read or QEMU
  path is compared.
* Atomics in the streams act only on the hart's own region, so their return
  values are deterministic. An SC follows its LR with no memory access between
  them, so the outcome of every SC is the same on both. Contended atomics
  (``top-atomics``, ``top-bfs``) are not compared with QEMU. Their expected
  values come from the script, and ``isa-ref-stream``, ``isa-ref-atomics``,
  ``isa-ref-fft`` and ``isa-ref-bfs`` run those programs on QEMU alone to
  check the script's values.
* In QEMU each placement tag is a separate range of RAM, while on the
  cluster all tags reach the same offset. Each region is reached through one
  tag only, and memory is compared by offset.

Trace unit
----------

``alp_trace`` is verified on its own by ``dv/units/trace/alp_trace_tb.sv``, a SystemVerilog
testbench under Verilator that drives the unit at full size (32 threads, 1,024 records) in
place of the threads and the control block. It predicts every record of every thread, kind,
count, delta and target, from its own model of the interface chapter (section Trace) and the
trace unit chapter, and compares them with the buffer as read back through the read port.

Each thread of the testbench issues at most one instruction a cycle, and registers the hold
as the thread does, so it issues nothing in the cycle after the hold is high. An issued
instruction reports its event four cycles later (EX, MEM, WB and the event register), so a
held thread still retires up to five instructions, as the trace unit chapter (section Stall
mode) allows. An instruction retires plain, as a taken branch (one in ten of
them to the next instruction), as an MRET, or traps with an exception or an interrupt, whose
``mepc`` is the thread's next pc and whose handler is fixed per thread. A trap ends every
younger instruction in the pipe. A stop waits until the pipe is empty, and a start reports the
boot pc. The testbench logs every event and every enable and mask change with the cycle in
which the unit samples it.

The model replays these logs per thread. It forms the records of the kind table in order,
counts the delta from the thread's previous record or from the enable, and places a ``TIME``
record (count 0, delta 0) before a record whose delta exceeds 8,191. An enable, mode or mask
change takes effect in the cycle in which the unit samples it, ahead of an event of the same
cycle. Most phases stop a thread's issue around such a change, so that a fault in that order
shows only in ``mask_busy``, ``mask_flip`` and ``stall_switch``.

In stall mode the model does not know the room of a queue, so the cycle of an opening is taken
from the records read back. The cycle of every record read back is rebuilt from the deltas and
``TIME`` targets, counted from the enable. An opening that is due (a mask bit set or the enable
while the thread runs, or a start while it is traced) is placed at the first ``SYNC`` read back
with the count of the opening (0, or 1 after a start) in the cycle of the cause or up to 388
cycles later. A queue is served at least once in 32 cycles (four queues of a group, each group
once in eight cycles), so a full queue frees the 12 entries of ``HOLD_ROOM`` within 384 cycles,
and four cycles are allowed for the registers between. A due opening that is not read back
within that time fails, unless the mask bit clears or the trace stops first. The thread's
events up to the opening are not traced, and from the opening on the model forms its records
as before, so the ``SYNC`` target, its delta and every later record must equal the model's.
The first opening of a trace has an empty queue and must come in the cycle of its cause.

When stall mode is set, a thread that is traced may close in that cycle. The model forms the
``CLOSE`` when a ``CLOSE`` is read back for that cycle, and then expects an opening with count 0
from the next cycle on by the rule above. A ``CLOSE`` that is missing, or one in a later cycle,
shows as a record that differs.

The comparison reads the buffer from its oldest valid record. Once the buffer has wrapped,
the rest of the row at ``TRACE_WPTR`` is lost to the last partial row write, so the oldest
record is the first of the next row. Records are sorted by thread and compared in order:

* In stall mode and in light drop-mode runs every thread's records must equal the model's.
  ``TRACE_WPTR`` must equal the number of records modulo 1,024, the wrapped flag must be set
  from 1,024 records on, and ``TRACE_LOST`` must be 0. After a wrap the records of a thread
  are compared from its first branch or ``MRET`` whose target the model holds once, and
  whose cycle then anchors the rebuilt cycles. When an opening fell before that anchor, the
  number of records is open and ``TRACE_WPTR`` is not compared.
* In drop mode with losses every record must equal the next record of the model, except that
  a ``SYNC`` with count 2 may stand anywhere. After it the next record must match a later
  record of the model in kind and target, with a count and delta no larger, and the sync's
  target must be a pc that the thread held in between. ``TRACE_LOST`` must be at least the
  number of such syncs.
* In stop mode full must show at ``TRACE_WPTR`` 494 or 495, 1,024 less the reserve of the
  trace unit chapter. The model cuts the trace at the cycle in which ``TRACE_STATUS`` shows
  full, less up to three cycles of status latency, and every traced thread that is running
  closes in that cycle. No record may be formed after it, no loss may be counted after it,
  the hold must be low from two cycles after it, and the trace must stay stopped with its
  pointer and lost count while the enable stays set.

In every cycle the testbench also checks that the hold is set only for threads whose mask
bit is set, never in drop mode, not later than two cycles after the enable clears, never
after stopped, and never for more than 20,000 cycles in a row. Each stop raises
``o_stopped_set`` once, and a full buffer in stop mode raises ``o_full_set`` once. Every read
must be answered for its own pointer within 32 cycles.

.. list-table:: Trace unit targets (each runs seeds 1 and 2)
   :header-rows: 1

   * - target
     - phases
     - stimulus
   * - ``test-trace-kinds``
     - ``kinds``, ``seq_time``
     - One quad with taken branches, traps, interrupts and MRETs, mask changes, a thread
       stopped and restarted while traced, 9,000 idle cycles, and the enable cleared.
       Thread 0 retires 10,000 sequential instructions (two ``SEQ``) while thread 1 idles
       past the 13-bit delta. Every record kind must be read back.
   * - ``test-trace-stall``
     - ``stall``, ``queued``, ``stall_switch``
     - Stall mode, 32 threads issuing in nine cycles of ten, half of them traced, random
       mask bits toggled and threads stopped and restarted. Then every thread traced at full
       load, two threads stopped and restarted with records queued, which must close and sync
       behind them, and the enable cleared with records queued. Last, every thread traced and
       16 of them at full load, with stall mode cleared for two cycles and set again twice.
       At least one thread must close when stall mode is set.
   * - ``test-trace-mask``
     - ``mask_busy``, ``mask_flip``
     - Stall mode at full load, with random mask bits cleared and set on threads that keep
       issuing, every 60 cycles, and then cleared and set again five cycles later.
   * - ``test-trace-wrap``
     - ``wrap``
     - One thread forms exactly 1,023, 1,024, 1,025, 1,030 and 2,500 records in wrap mode.
   * - ``test-trace-drop``
     - ``drop``
     - Drop mode, every thread traced at full load, then a clear of ``TRACE_LOST``.
   * - ``test-trace-full``
     - ``full``
     - Stop mode at full load in stall and drop mode, with the enable left set after the
       stop.
   * - ``test-trace-full_clear``
     - ``full_clear``
     - As ``test-trace-full``, with the enable cleared four cycles after full.
   * - ``test-trace-reset``
     - ``reset``
     - A reset 16 cycles after the trace formed three records, fewer than a row, then a
       short trace on the same threads.

The eight targets take 16 s of processor time together after a build of about 50 s. A
failing phase prints its first cases as the stimulus, the expected and the observed record,
and the run ends with ``PASS trace`` or ``FAIL trace``. ``+phases=a,b`` runs named phases and
``+dump_thread=N`` prints one thread's model, read-back records and events.

Every target passes on seeds 1 and 2 on the unit with the stall-mode opening rule and the
registered hold, and ``test-trace-mask`` also on seeds 3 to 5. ``TRACE_LOST`` stays 0 in every
stall-mode phase. The openings that waited for room came up to 168 cycles after their cause in
``mask_flip`` and up to 88 cycles in ``mask_busy``, and ``stall_switch`` closed 27 threads when
stall mode was set, each of which opened again within 75 cycles.

Before the opening rule, ``test-trace-mask`` lost records in ``mask_flip`` (``TRACE_LOST`` 35 on
seed 1, with ``SYNC`` records of count 2), because a thread traced again while its queue still
held older records was not held in time for the records of its instructions in flight (Formal
proofs chapter, Findings). The first version of the unit failed three more cases: a thread went on forming records without a hold after its mask bit cleared, until its
``CLOSE`` fitted, and lost them (``mask_busy``, and a late ``CLOSE`` in ``stall``), and in stop
mode a new trace started one cycle after the stop while the enable was still set.

The testbench does not cover the control block's side of the registers (``TRACE_RPTR``
advancing on a read of ``TRACE_DATA_HI``, ``IRQ_STATUS``), the saturation of a ``TIME``
target at 2^30 - 1, the ``TIME`` record of a traced thread idle for 2^30 cycles, traces
longer than about 30,000 cycles, or the exact ``TRACE_LOST`` count in drop mode. The entry that
drop mode keeps for a ``CLOSE`` is checked only through the ``CLOSE`` records of
``stall_switch``, because no record read back shows the room of a queue. The
readings that the chapters leave to the implementation (the ``CLOSE`` at a full buffer, the
control latencies, the four instructions past issue and the queue depth behind the stop-mode
reserve) are the parameters at the top of the testbench.

Trace
-----

The trace tests enable tracing through the control registers, let the threads run, and
read the buffer through ``TRACE_RPTR``, ``TRACE_DATA_LO`` and ``TRACE_DATA_HI`` once
``TRACE_STATUS`` reports stopped. The decoder in ``dv/tb/alp_trace_decode.cpp`` then
rebuilds the retired pcs of every traced thread from the records and the program's ELF, by
the rebuild rule of the interface chapter (section Trace). The register names and the
record fields come from ``sw/alp_regs.h``.

The oldest record is found from ``TRACE_WPTR`` and the flags. A buffer that has not
wrapped holds ``TRACE_WPTR`` records from index 0, or 1,024 when the pointer reads 0 and
the buffer is full. In a wrapped buffer the last partial row overwrote a whole row, so the
oldest record is the first of the row after the one that ``TRACE_WPTR`` points into. There,
a thread's records ahead of its first ``SYNC`` are passed over, because the start of their
stretch was overwritten. ``TRACE_RPTR`` is expected to advance by one, modulo 1,024, on
every ``TRACE_DATA_HI`` read and not on a ``TRACE_DATA_LO`` read.

.. list-table:: Checks of the decoder, for every record of a traced thread
   :header-rows: 1

   * - record
     - check
   * - every record
     - The thread is in ``TRACE_MASK``. Its first record is a ``SYNC``. It counts no more
       instructions than cycles have passed since the thread's previous record, plus one.
       The deltas and ``TIME`` targets of the thread add up to no more than the cycles
       between the enable and the disable writes, plus 16.
   * - ``BRANCH``, ``MRET``
     - The count is at least 1. Every counted word is an instruction of the image, and
       only the last may be a jump, JALR, MRET, ECALL or EBREAK. The last is a branch, JAL
       or JALR (an MRET for ``MRET``). A branch or JAL goes to the record's target.
   * - ``SEQ``
     - The count is 4,096, no counted word is a jump, and the target is the next word.
   * - ``TRAP``, ``CLOSE``
     - No counted word is a jump, and the target is the word after the counted ones.
       ``CLOSE`` ends the stretch, and only a ``SYNC`` may follow it.
   * - ``HANDLER``
     - It follows the thread's ``TRAP`` directly. The count has only bit 12 and bits 5:0. An
       ECALL traps with cause 11 and an EBREAK with cause 3. The handler is in the image.
   * - ``SYNC``
     - The count is 0, 1 or 2, and only count 2 may come while a stretch is open.
   * - ``TIME``
     - The target is 8,192 cycles or more, since a shorter time fits in the delta field.

``alp_trace_encode.py`` makes records from the commit logs of a run by the same rules, with
every thread traced from its first retirement, and ``top-trace_decode`` holds the decoder's
rebuilt pcs against those logs. It tests the decoder on its own, before and beside the
trace unit.

The runtime reads ``minstret`` at the label ``alp_minstret_read`` as a thread reports, and
stores it in ``alp_minstret_seen``. Where a thread's trace runs from its start up to that
read, the number of rebuilt pcs ahead of the read must equal the stored value.

The loop program ``trace_loops`` has entries that the scenarios set as ``BOOT_PC``: a
tight loop (a taken branch every two instructions), a slow loop of eight instructions, a
loop that writes the count left into the thread's mailbox, and 4,200 instructions without a
branch. Every thread reads its iteration count from ``trace_iterations``, which the host
writes before the start, and then waits in WFI with interrupts disabled. The records that
such a thread emits follow from the program alone: a ``SYNC`` with count 1 at the entry, one
``BRANCH`` per taken loop branch, and a ``CLOSE`` at the WFI when tracing is disabled.

.. list-table:: Trace tests (``make test-top-trace``)
   :header-rows: 1

   * - test
     - build
     - checks
   * - ``top-trace_isa-<seed>``
     - full
     - Random streams of the instruction-set comparison, 80 items long, on the seeds of
       ``TOP_TRACE_ISA_SEEDS``, every thread traced in stall mode. The rebuilt pcs of every
       thread in the stream range equal QEMU's, and every stream was traced to its end. Stop
       mode counts the buffer full too early for the slowest of 32 streams, so tracing runs
       in wrap mode and the host disables it as ``TRACE_WPTR`` reaches 680. The records
       still queued then drain after it, and seed 1 ends with 919 records, unwrapped. A
       disable at 800 let the drain wrap over the first records, and one at 480 cut the
       slowest thread inside its stream.
   * - ``top-trace_fft``, ``top-trace_bfs``, ``top-trace_atomics``
     - full
     - The programs with their usual checks, every thread traced in stall mode until the
       buffer is full. Every record is checked by the decoder, ``TRACE_LOST`` reads 0 and no
       ``SYNC`` has count 2.
   * - ``top-trace_fft-complete``, ``top-trace_atomics-complete``
     - full
     - The same in wrap mode with one thread traced (31 of the FFT, about 540 records, and
       28 of the atomics, about 900), whose whole run fits in the buffer. Its rebuilt count up to the
       ``minstret`` read equals the value read. Every BFS thread emits more than 1,024 records
       (1,088 to 1,657 in the commit logs, most of them barrier polling), so no BFS trace
       reaches the read.
   * - ``top-trace_traps``, ``top-trace_traps-reduced``
     - full, reduced
     - Every thread takes an ECALL, an EBREAK, an illegal instruction and a load access fault
       through a vectored ``mtvec``, a software interrupt through its vector, then an ECALL
       and an interrupt through a direct handler whose base was loaded from memory. One
       thread of each quad is traced on the full build, every thread on the reduced one. Each
       ``TRAP`` and ``HANDLER`` pair has the cause, the trapping instruction's label and the
       handler's address that the program gives.
   * - ``top-trace_stopfull``, ``top-trace_stopfull-reduced``
     - full, reduced
     - Stall mode with stop when full. Thread 0 polls ``TRACE_STATUS``, reads the stopped
       buffer through the control registers into memory, and meets the others at a barrier,
       while they fill the buffer many times over. Nothing hangs, thread 0 sees stopped,
       full and both interrupt bits, its copy equals the host's read, and ``o_irq`` is high
       with the two trace bits enabled.
   * - ``top-trace_drop``, ``top-trace_drop-reduced``
     - full, reduced
     - Every thread runs the tight loop (28 and 100 iterations) in drop mode, so records are
       lost in the queues. Every thread starts with its ``SYNC`` and ends with its ``CLOSE``,
       every stretch is checked, and a thread that misses records has a ``SYNC`` with count 2.
       ``TRACE_LOST`` equals the number of predicted records missing from the buffer, the
       ``SYNC`` records with count 2 being records of their own, and a write clears it.
   * - ``top-trace_edge``
     - reduced
     - One thread emits exactly 1,023, 1,024, 1,025 and 1,030 records in wrap mode and 400,
       1,024 and 1,100 in stop mode, with a cluster reset before each run. The buffer holds
       exactly the newest or the oldest of the predicted records, with ``TRACE_WPTR`` and the
       wrapped flag as predicted. With exactly 1,024 records a flag must tell them from
       none. Stop mode stops by itself when full, its buffer ends with the ``CLOSE`` of the
       stop, and the full bit of ``IRQ_STATUS`` agrees with the full flag. The host reads records again at random pointers and checks the read
       pointer, and writes to the read-only registers are ignored. Then a straight run gives
       ``SYNC``, ``SEQ`` after 4,096, ``TIME`` and ``CLOSE``. Last, a cluster reset in the
       middle of a drop-mode trace of every thread clears the registers and the interrupt
       bits, and the next trace holds only its own records.
   * - ``top-trace_restart``
     - reduced
     - Every thread runs the mailbox loop in stall mode, and one is stopped a third of the way
       through and started again at once while the others keep the queues full. It closes and
       starts again with a ``SYNC`` count 1 at the boot pc. Its first stretch holds exactly as
       many mailbox stores as its mailbox counted, its ``CLOSE`` falls between the stop
       request and the stop, and every stretch of every thread holds its full count.
   * - ``top-trace_modes``
     - reduced
     - While the threads run the slow loop, thread 1 is masked off and on again, the mode goes
       from stall to drop and back, and thread 3 is masked off for good. Thread 1 closes
       within 64 cycles of its mask write and starts again with a ``SYNC`` count 0, thread 3
       ends with its ``CLOSE``, every other thread ends with the ``CLOSE`` of the disable, and
       a thread without a loss shows every loop branch.
   * - ``top-trace_decode``
     - full
     - The decoder on records made from the commit logs of an FFT run, every thread
       traced. The rebuilt pcs equal the retired ones.

Each run is well below 300,000 cycles. Expected values come from the programs and the specification. The commit logs are
used only by ``top-trace_decode``, which tests the decoder and not the design.

The trace unit chapter settles points that the interface chapter leaves open, and the tests
follow it: the wrapped flag is set when the write pointer first returns to 0, so exactly
1,024 records in wrap mode read as wrapped, the full flag and the full interrupt bit are set
in stop mode alone, a buffer that fills in stop mode ends each thread's trace with a
``CLOSE``, and a thread that still owes a ``SYNC`` when it closes forms no ``CLOSE``. Stop mode
counts the buffer full at record 494 in the full build and 890 in the reduced build.

Targets
-------

After its tests, ``make test-top`` judges every target on the logs of the full-build runs
(``dv/scripts/alp_targets.py``). Each target is a verdict of its own, named in the table
below and counted by the suite's summary like a test. A target passes when its figure is
within its limit, and fails as missed when it is beyond the limit or as not measured when
its log or figure is missing. A failing target fails ``test-top`` unless it is listed in
``dv/known_failures.txt`` with its reason. The 2 x 2 barrier targets are judged the same way
by ``make test-top2x2`` (2 x 2 top chapter, section Release time).

.. list-table:: Target measurements
   :header-rows: 1

   * - target
     - program
     - measurement
   * - local hit load-to-use, at most 4 cycles (``target-local_hit``)
     - ``latency``
     - Thread 0 alone chases a chain of 64 dependent ``ld`` through lines
       already in its own slice, followed by one instruction that uses the
       last value, between two ``rdcycle``. The count holds 64 load-to-use
       gaps plus one cycle at each end, so the figure is the count less twice
       the cost of a back-to-back ``rdcycle`` pair (the least of eight), over 64.
   * - remote-slice hit, at most 12 (``target-remote_hit``)
     - ``latency``
     - The same chain placed in slice 1 (tag 01001).
   * - miss to own bank, at most 24 (``target-own_bank_miss``)
     - ``latency``
     - The same chain over 64 lines that were written and then flushed, so
       every load misses.
   * - barrier release, 32 threads, at most 6 (``target-barrier``)
     - ``barrier``
     - From the retire trace, for each of 12 barrier episodes. The start is
       the retirement of the last participant's arrival write. For each
       participant the release lies after its last read that still showed
       the phase held and no later than its first read that shows it
       released. The figure is printed for the worst episode as the range
       from the latest lower to the latest upper bound over all
       participants. The polling loop of ``alp_barrier`` (barrier chapter,
       section Protocol) retires no read in three of its seven cycles, so
       the upper bound can exceed the hardware's release time. The target is
       met when the upper bound is within it.
   * - fairness, at most 64 (``target-fairness``)
     - ``fairness``
     - Threads 0 to 30 issue back-to-back loads and stores to their own
       lines in slice 0. Thread 31 (quad 7) times 64 loads to slice 0 with
       ``rdcycle`` around each load and its first use, less the cost of a
       back-to-back ``rdcycle`` pair, the least of eight. The worst load is printed. The figure
       includes the cycle of the use, so it is an upper bound by about one
       cycle.
   * - fairness beside atomics, at most 64 (``target-fairness_amo``,
       ``target-fairness_amo_store``, ``target-fairness_amo_lrsc``,
       ``target-fairness_amo_word``, ``target-fairness_amo_word_dense``,
       ``target-fairness_amo_set``)
     - ``fairness_atomic``
     - The same measurement with 100 loads for each of six kinds of traffic from
       threads 0 to 30 in slice 0: ``amoadd.d`` and ``amoswap.d`` to their own lines,
       the same AMOs alternating with stores, ``lr.d``/``sc.d`` pairs with AMOs and a
       store, ``amoadd.d`` of every thread to one word, and ``amoadd.d`` and
       ``amoswap.d`` back to back with four in flight per thread, first all to one word
       and then each thread to word 0 of one of four lines 4 KB apart, which share a
       set. The probe's line is in a set of its own, and a dense mix is timed only once
       every thread has entered it. Results 0 to 5 hold the worst load of each. The
       program fails when one of the first three exceeds 64, and the last three are
       judged by their targets alone. After the run thread 31 checks every word of the
       dense mixes against the sum of what its AMOs added (an add its operand, a swap
       its value less the old value it returned), and results 8 and 9 give the number
       of AMOs of each dense mix. The scoreboard checks the old value of every AMO
       against the reference model.
   * - fairness beside AMOs to one word whose line is being filled, at most 64
       (``target-fairness_fill_<placement>`` and ``target-fairness_fill_<placement>_refill``
       for ``t3_s7``, ``t17_s7``, ``t16_s0``, ``t25_s6`` and ``t26_s3``)
     - ``fairness_fill``
     - 31 threads loop on four pairs of ``amoadd.d`` and ``amoswap.d`` to one word, then
       load a flag word of the hashed tag and branch back while it is zero. The word's line
       is absent from its slice when they start. Five phases place the probe thread and the
       slice otherwise: thread 3 and slice 7 (word at offset ``0x23000``, probe line at
       ``0x21400``), thread 17 and slice 7, thread 16 and slice 0, thread 25 and slice 6,
       its own quad's, and thread 26 and slice 3, each with a word, probe line and flag of
       its own. The first phase starts from the run start, the others from a barrier once
       the last word's line has been flushed. The probe loads its line, executes FENCE,
       spins 300 iterations and times 100 loads, each between two ``mcycle`` reads in a
       fetch block of its own, less the same pair with an add in place of the load, plus
       one. It then flushes the word's line with ``cbo.flush`` in the middle of the stream,
       spins again and times 100 more loads. Results ``6p`` to ``6p + 5`` of phase ``p``
       hold the worst and the mean load after the start, the same after the refill, the
       add pair's cycles and the number of AMOs. The probe fails when a worst load exceeds
       64 and checks the word against the sum of what the AMOs added.
   * - fairness beside streams to one absent line, at most 64
       (``target-fairness_cold_load``, ``target-fairness_cold_store``,
       ``target-fairness_cold_lrsc``, ``target-fairness_cold_amo_line``,
       ``target-fairness_cold_amo_word``, ``target-fairness_cold_amo_own``)
     - ``fairness_cold``
     - Thread 3 (quad 0) times 100 loads of its own line as in ``fairness``, 300 cycles
       after the other 31 threads have been started on one line of the same slice. The
       timed code starts a 32-byte fetch block, and the cost of a ``rdcycle`` pair is the
       least of eight. Before
       every run thread 3 writes the line's start values and removes it with ``cbo.flush``
       and FENCE, and the others wait at a flag in another slice, so the stream starts
       while the line is absent, fills its MSHR queue and passes on to the replay queue.
       The six phases are loads of every word with four in flight, 16 ``sh`` to the
       thread's own halfword a round between loads of it and of other words, ``lr.d`` and
       ``sc.d`` increments of word 0 each behind loads of words 1 and 2, ``amoadd.d`` to the
       even words and ``amoswap.d`` to the odd ones, ``amoadd.w`` of 1 to one 32-bit word
       with four in flight, and the AMOs of the fourth phase again in slice 0, thread 3's
       own. The first five use slice 7. Each phase runs four times, with zero to three
       turns of an idle loop at the start of every round of a thread, because whether a
       stream keeps the replay queue occupied depends on its timing. Results 0 to 5 hold
       the worst load of each phase and results 6 to 29 that of each run.

       After each run thread 3 checks the line against what the others record: the sums of
       the loads, each thread's halfword against its last store and the other halfwords
       zero, the counter against the successful SCs (at least one), the even words against
       the sum of the adds, the odd words against the swapped values less the old values
       returned, and the 32-bit counter against the number of its AMOs, with the word beside
       it unchanged. Each streaming thread checks its own halfword after its stores, that
       every halfword it loads is zero or a value of its owner, that the loads ahead of its
       LRs return their start values, and that its successful SCs and the old values of its
       ``amoadd.w`` rise. The program fails when a check fails or a phase exceeds 64 cycles.
       The reduced build runs it with 7 streaming threads in slice 1 and slice 0.
   * - triad bandwidth, at least 32 bytes a cycle (``target-triad``)
     - ``triad``
     - 32 threads run triad on private vectors of 1,344 doubles each (three
       vectors, 1 MB in all, four times the 256 KB of the slices), four
       elements per loop turn so that four loads are in flight. Thread 0
       counts cycles from one barrier release to the next, and the figure is
       24 bytes per element times the elements of all threads over that count.

Running
-------

.. list-table:: Make targets
   :header-rows: 1

   * - target
     - runs
   * - ``test-top``
     - all top-level tests and the targets
   * - ``top-<test>``
     - one test, with its log in ``build/verif/run/<test>/sim.log``
   * - ``test-isa-qemu``
     - reference checks of the kernel and atomics expected values, and the
       comparison on the seeds in ``TOP_ISA_SEEDS``
   * - ``test-top-trace``
     - the trace tests (section Trace)
   * - ``top-model``
     - both testbench builds
   * - ``top-sweep``
     - outside CI: every target of ``TOP_SWEEP_TESTS`` on every seed of ``TOP_SWEEP_SEEDS``
       (16 seeds by default), ``TOP_JOBS`` at a time. The default list holds, on both builds,
       every top-level scenario whose harness draws traffic, data, delays or reset times from
       the seed (the mesh, register, run control, block engine and reset scenarios,
       ``window_race``, ``load_check``, ``axi_timeout``, ``mesh_hol``, ``irq`` and an
       ``isa-qemu`` random stream on the seed), ``top-litmus-reduced``, every corner test of
       both builds and every 2 x 2 scenario. The other program runs are left out, because
       their programs and checked values are fixed and the seed moves only their timing.
       Each run has its own folder under ``build/sweep``, ``results.txt`` holds one line per
       run with its verdict and processor time, and ``summary.txt`` one line per target. The
       target fails if any run fails or does not run. ``TOP_SWEEP_MODELS`` names the models to
       build first, all three by default. With ``TOP_SWEEP_ORDER=target`` every seed of a
       target runs before the next target, a run that has not started by
       ``TOP_SWEEP_UNTIL`` (a date) is listed as not run, and ``TOP_SWEEP_RESUME=1`` keeps
       the passed and failed runs already in the folder and starts only the others

A run takes ``+image``, ``+checks`` (offset and value pairs), ``+dump`` and
``+dump_out`` (regions to write out), ``+results``, ``+threads`` (mask),
``+boot_pc``, ``+bank_defect``, ``+quad_defect``, ``+max_cycles``, ``+seed``,
``+name`` and ``+config`` (the build, ``full`` or ``reduced``), ``+order_check=0``
(turns the same-address order check off), ``+commitlog`` (folder for
``hartNN.log``), ``+mesh_up`` (mask of directions whose neighbor shows its link
up but returns no credit), ``+mesh_live`` (mask of directions whose neighbor is the
flit-level model of the 2 x 2 top chapter, section Single-cluster mesh neighbors),
``+mesh_watch`` (a word whose packets are printed, in the same section),
``+load=window`` (image load and read-back through the memory window, section Loading memory),
``+race_bytes`` and ``+flip_after`` (the span of ``top-corner-hitmiss`` and the delay of
``top-corner-icache``), ``+reset_latency`` (the delay of the testbench's view of
``i_rst_n``) and ``+scenario`` (``run``, ``reset_cluster``, ``reset_fabric`` or a scenario registered by
its own file, such as the mesh scenarios of that section). Commit log lines are ``cycle R|T pc insn`` for a retired or
trapped instruction, ``cycle L reg`` for a result that will come late, and
``cycle W0|W1 reg value [P]`` for a register write on port 0 or 1, with P when
the value is poisoned.

Continuous integration
----------------------

CI runs ``.ci/run`` on a fresh clone. It installs the tools, puts softfloatpy
into a virtual environment under ``build/``, and runs every target of
``make print-ci-targets`` as its own job, in its own build folder under
``build/ci/``. A job reads the outputs of jobs that have finished and never
writes into them. The jobs are scheduled by make. On a machine of up to seven
cores one job runs per core, each on one core. From eight cores on, each job
gets a quarter of the cores for its own parallel steps (``TOP_JOBS``,
``COV_JOBS``, ``MODEL_JOBS``, ``FORMAL_JOBS`` and ``MUTANT_JOBS``), and as
many jobs run as there are such shares. The longest jobs are started first.
``test-top`` runs with ``TOP_JOBS`` empty, so that its tests take the job
slots of the scheduler and spread over the cores that the shorter jobs free.

.. list-table:: CI jobs
   :header-rows: 1

   * - job
     - runs
     - waits for
   * - ``model-full``, ``model-reduced``
     - the plain full model and the reduced model with coverage counters, in
       ``build/models``
     -
   * - ``model-top2x2``
     - the plain 2 x 2 model, in ``build/models``
     -
   * - ``test-top``, ``test-isa-qemu``, ``test-top-trace``
     - the suites on these models, with the data of the reduced-build runs in
       ``build/ci/<job>/cov``
     - the models they run
   * - the unit suites of ``COV_SUITES``
     - the suites on instrumented testbenches, with their data in
       ``build/ci/<job>/cov``
     -
   * - ``test-top2x2``
     - the 2 x 2 scenarios on the plain model
     - ``model-top2x2``
   * - ``coverage``
     - ``make coverage-report`` over every data folder
     - every suite of ``COV_SUITES``
   * - every other target
     - the target as a developer runs it
     -

A suite whose model did not build fails without running. Each job's log,
result, wall time and processor time go to ``build/ci/``, and the closing
lines give the times of every job and of the whole run, and the number of
jobs passed and failed. A failing job fails CI unless it is listed in
``dv/known_failures.txt`` or ``tools/known_failures.txt``. A single top-level
test in that list fails neither ``test-top`` nor the coverage report. Every
C++ compile of the run goes through one ccache folder under ``build/``.

The top-level models are compiled at ``-O1``. The figures below were measured
on the reduced build, on two cores of a shared machine, in processor time
(user and system). The ``-O0`` and ``-O2`` builds ran with ``MODEL_JOBS=1``,
which compiles the model as one file, and the ``-O1`` build with
``MODEL_JOBS=2``, which splits it in two.

.. list-table:: Build and run cost of the reduced model
   :header-rows: 1

   * - measurement
     - ``-O0``
     - ``-O1``
     - ``-O2``
   * - instrumented build (``make top-model-reduced`` with ``COV_DATA``)
     - 4.7 min
     - 6.7 min
     - not finished, evaluation code alone over 10.5 min
   * - ``top-e2e-reduced``, instrumented
     - 83 s
     - 15.6 s
     - not run
   * - ``top-e2e-reduced``, plain
     -
     - 8.9 s
     -
   * - ``top-block_moves-reduced``, plain and instrumented
     -
     - 9.4 s and 19.0 s
     -
   * - ``top-regs-reduced``, plain and instrumented
     -
     - 9.9 s and 19.8 s
     -

The coverage counters about double the run time of a top-level test. The 24
tests of ``test-top`` on the reduced build took 4.7 minutes instrumented, and
the report over their data took 6 seconds. Seven tests on the full build
(``top-e2e``, ``top-latency``, ``top-fairness``, ``top-barrier``,
``top-triad``, ``top-corner-hitmiss`` and ``top-mesh_inject``) took 13.0
minutes instrumented, ``top-e2e`` the most. The instrumented full model took
23.7 minutes to build at ``-O1`` with ``MODEL_JOBS=1`` (``make
top-model-full`` with ``COV_DATA``). Because the counters would have doubled the
cost of the full-build tests, CI runs them on the plain full model and
instruments the reduced model alone (coverage chapter).

Most of the processor time of a CI run goes into compiling the C++ that
Verilator writes. Verilator writes the evaluation code of every module instance
separately, whether the module is inlined or not, so the 2 x 2 model (eight
quads and eight slices in four reduced clusters) costs about as much to compile
as the full cluster with its eight quads and eight slices. In both, 40% of the
C++ is start-up code (constructors, initial and settle functions), which runs
once per test. The settings below were measured on the RTL of commit 5de87f1
in processor time (user and system), from an empty compiler cache, with
``MODEL_JOBS=2``, on six cores of the eight-core machine while other jobs kept
it loaded. Before and after were taken under the same load, and single figures
can still be off by several percent. The unit suites were run with
``COV_DATA``, as in CI, and their data files were byte for byte the same as
before the change.

.. list-table:: Build settings of CI
   :header-rows: 1

   * - setting
     - measurement
     - before
     - after
   * - start-up code of the top-level models at ``-O0`` (``OPT_SLOW``), the
       evaluation code stays at ``-O1``
     - ``make top2x2-model``
     - 1,286 s
     - 1,080 s
   * -
     - ``make top2x2-traffic top2x2-global`` on that model, programs included
     - 60.5 s
     - 65.2 s
   * -
     - ``make top-model-full``
     - about 1,300 s in CI (job ``model-full``), not measured here
     - 1,123 s
   * - block testbench at ``-O0``
     - ``make test-block``, build and runs
     - 483 s (runs 0.9 s)
     - 238 s (runs 3.8 s)
   * - memory, control and barrier testbenches at ``-O0``
     - ``make test-mem``, build and runs
     - 323 s (runs 19.7 s)
     - 225 s (runs 88.0 s)
   * -
     - ``make test-ctrl``, build and runs
     - 175 s (runs 1.2 s)
     - 102 s (runs 3.7 s)
   * -
     - ``make test-barrier``, build and runs
     - 136 s (runs 0.3 s)
     - 97 s (runs 0.7 s)
   * - loops kept rolled (``--unroll-count 1``, ``TB_UNROLL``) in the router, switch and
       I-cache, mesh interface, block, memory, control and barrier testbenches, on top of
       the settings above
     - ``make test-router``
     - 471 s
     - 309 s
   * -
     - ``make test-switch``
     - 330 s
     - 236 s
   * -
     - ``make test-block``
     - 238 s
     - 58 s
   * -
     - ``make test-meshif``
     - 121 s
     - 117 s
   * -
     - ``make test-mem``
     - 225 s
     - 257 s
   * -
     - ``make test-ctrl``
     - 102 s
     - 95 s
   * -
     - ``make test-barrier``
     - 97 s
     - 46 s
   * - every mutant row's testbench built with its loops rolled
     - ``make mutants-ci``, 42 rows
     - 45.4 min
     - 20.5 min

``make test-top2x2`` passed all 13 scenarios on the new 2 x 2 model in 271 s,
and ``make top-e2e`` passed on the new full model. The rest of ``test-top`` was
not run on the new models.
Both 2 x 2 runs of the table wrote the same logs on both models. The difference in their
run time lies within the spread of the loaded machine: ``top2x2-global`` run
alone twice on each model took 38.5 and 44.4 s on the old one and 26.4 and
38.9 s on the new one. The instrumented reduced model already built its
start-up code at ``-O0`` and is unchanged. The mutant rows of the block,
memory, control and barrier units build the same testbenches with the same
settings, and were not measured with them.

Without unrolling, Verilator keeps a loop of the testbench or the RTL as a loop in the C++
instead of copying its body up to 64 times. The router testbench's C++ fell from 46 MB to
12 MB, and all three seeds of ``alp_router_tb`` wrote the same log as before. The "before"
figures of the router, switch and mesh interface suites, and of the mutants, are those of the
two-core CI run of commit 80d3b4e. The others are the measurements above. The memory
testbench runs long enough that rolled loops cost it more in its runs than they save in its
build, but it shares its settings with the control and barrier testbenches, which gain more.
Every mutant row was still killed by its test, and the coverage data files of the suites
were written as before.

The following were tried and not taken.

* The FPU testbench at ``-O0``: ``make test-fpu`` took 95 s instead of 97 s,
  because its runs took 34.6 s instead of 11.0 s, so it stays at ``-O1``.
* Keeping ``alp_thread``, ``alp_slice``, ``alp_icache``, ``alp_cache_switch``
  and ``alp_mem_switch`` out of line (``no_inline`` in a Verilator
  configuration file) reduced the C++ of the 2 x 2 model only from 174 MB to
  153 MB, because the code is still written per instance. It was not built.
* The unit testbenches copy their helper tasks into every call (``fail`` 944
  times in the router testbench, whose C++ is 51 MB). Verilator refuses to keep
  a task out of line (``no_inline_task``) when it uses module variables, as
  every one of these does, so the tasks would have to be rewritten first.
* clang 14 from Debian compiled single files of the 2 x 2 model faster than
  g++ 12: an evaluation file of 4.5 MB in 35 s at ``-O1`` instead of 45 s,
  and a start-up file of 3.5 MB in 5.7 s at ``-O0`` instead of 12.4 s. Neither
  the run time of a clang-built model nor the coroutines that the timing
  testbenches need were tried, so CI stays with g++.
* The top-level models with their loops rolled: the plain reduced model built in 251 s
  instead of 265 s, but ``top-e2e-reduced``, ``top-window_race`` and ``top-litmus-reduced``
  ran in 46.0 s instead of 23.8 s of processor time, so the top-level models keep the
  default.
* clang 14 on the block testbench, whose evaluation code sits in a few very large
  functions, took more than 160 s of processor time for each of its first files, where g++
  took about 310 s for the whole build, so the trial was stopped.

Measured runs
~~~~~~~~~~~~~

On commit 8260c80, with the arithmetic sweeps and the six-segment FPU add, ``.ci/run`` ran on a
fresh clone the same way, limited to two cores, and every one of the 43 jobs passed in
92.6 minutes of wall time and 183.0 minutes of processor time, over the 90 minutes allowed.
The longest jobs, in wall and processor minutes: ``mutants-ci`` 29.8 and 32.1, ``formal``
25.3 and 23.9, ``test-top`` 19.5 and 37.0, the full model 19.4 and 19.4, the 2 x 2 model
18.1 and 17.1, the reduced model 8.1 and 8.1.

After the slice's replay-queue passes and the release of an emptied MSHR, ``.ci/run`` ran on a
fresh clone of commit fc082f0 under ``env -i`` with a plain ``PATH`` and an empty ``HOME``,
limited to two cores (``taskset -c 0,1``) while other jobs ran on the other six. Every one of
the 42 jobs passed in 55.4 minutes of wall time and 110.4 minutes of processor time. The
longest jobs, in wall and processor minutes: ``mutants-ci`` 18.0 and 19.9, ``formal`` 14.5 and
13.7, ``test-top`` 12.2 and 24.2, the full model 10.8 and 10.8, the 2 x 2 model 10.6 and 9.4,
the reduced model 4.6 and 4.6, ``test-top-trace`` 2.9 and 2.9. A run of commit 43d921e, the
first landing of the change, on a fresh clone with all eight cores passed every job in 19.2
minutes of wall time and 104.1 minutes of processor time.

The tests of the change were run on the RTL before it (commit aa7b49e) and failed there:
``top-fairness_fill`` missed all ten of its targets at 83 to 108 cycles, ``top-fairness_cold``
missed beside stores (92), LR/SC (169), ``amoadd.w`` to one word (147) and AMOs in the probe's
own slice (91), seven of the eight hot-line seeds of ``make test-slice`` refused up to 43 of 64
offered requests in settled streams, and in ``make test-slice-directed``
``replay_queue_amo_stream`` and ``replay_queue_mixed_stream`` found 134 of 200 cycles closed,
``mshr_stream_release`` took 898 cycles for the last 300 AMOs and 597 for the last 300 loads,
``partition_beside_stream`` ended its walk after 8,247 cycles, and ``replay_queue_failed_retry``
found no retry issued behind another. ``rq_pass_fail`` failed on the passes before the kick
rule (two passes and three closed cycles). ``rq_pass_join``, ``rq_pass_response_full``,
``mshr_fill_pass_over``, ``model_kick_at_failed_retry`` and ``mshr_flush_pass_over`` passed
on the RTL they were written for, and the first four failed on copies of the slice, which are
not kept, with the fault of their review case or model decision.

After the mesh fabric's own reset, the run rule and the slice's late followers, ``.ci/run`` ran
on a fresh clone of commit 2d8e03d under ``env -i`` with a plain ``PATH`` and an empty ``HOME``,
limited to two cores (``taskset -c 0,1``) with no other job on them. It took 57.1 minutes of
wall time and 113.8 minutes of processor time. 41 of the 42 jobs passed. ``test-top-trace``
failed on ``top-trace_atomics-complete``: its traced thread 28 wrote more than the 1,024
records that hold its whole run, because the slice now takes AMOs to one word one a cycle and
the thread spends longer in the barrier's polling loop. The test now traces thread 1 (commit
6f1533f, and the table of section Release sweep). The longest jobs, in wall and processor
minutes: ``mutants-ci`` 20.0 and 21.8, ``formal`` 15.8 and 14.7, ``test-top`` 11.4 and 22.6,
the full model 11.0 and 11.0, the 2 x 2 model 10.9 and 10.1, the reduced model 4.3 and 4.3,
``test-top-trace`` 3.0 and 3.0. A run of commit 80d84d5, with the mended trace test, on a fresh
clone with all eight cores passed every job in 20.8 minutes of wall time and 123.8 minutes of
processor time, and a run of commit 8230fcb, with the mended line write check of
``top-mesh_reset_cluster`` and the scoreboard's second release of an acknowledged line, in
16.7 minutes of wall time and 99.0 minutes of processor time.

After the mended late answers, the barrier tree's reset rule, the slice's acceptance behind an
AMO and the checked performance targets, ``.ci/run`` ran on a fresh clone of commit 119068d
under ``env -i`` with the machine's ``PATH`` and an empty ``HOME``, limited to two cores
(``taskset -c 0,1``) with no other job on them. Every job (42) passed in 55.2 minutes of wall
time and 109.9 minutes of processor time. The longest jobs, in wall and processor minutes:
``mutants-ci`` 17.7 and 19.3, ``formal`` 16.1 and 15.2, the full model 12.0 and 12.0, the 2 x 2
model 11.1 and 10.3, ``test-top`` 10.4 and 20.6, the reduced model 4.6 and 4.6,
``test-top-trace`` 3.6 and 3.6. A run of commit 857cf1d under ``taskset -c 2-7`` passed every
job in 16.9 minutes of wall time and 98.7 minutes of processor time.

On release 1.1, ``.ci/run`` ran on a fresh clone of commit b2bb84d under ``env -i`` with the
machine's ``PATH`` and an empty ``HOME``, limited to two cores (``taskset -c 0,1``), while
layouts, synthesis and gate-level runs used the other cores for part of the time. It took
51.7 minutes of wall time and 101.7 minutes of processor time. Every job passed but
``test-mutants``, in which row M56 no longer found its line, so the row left the table. The
longest jobs, in wall and processor minutes: ``test-top`` 11.1 and 22.1, ``mutants-ci`` 16.7
and 17.7, ``formal`` 14.4 and 13.3, the 2 x 2 model 10.2 and 9.3, the full model 9.3 and 8.8,
the reduced model 3.8 and 3.8, ``test-top-trace`` 2.9 and 2.8. The eight trace unit jobs took
3.7 processor minutes together. An earlier run of commit d60f6fc on all eight cores took 20.5
minutes of wall time and 99.3 of processor time. The last run before release, of commit 080a0e2 on all eight
cores, passed every job (42) in 17.9 minutes of wall time and 107.3 of processor time.

The run below is ``.ci/run`` on a fresh clone of commit bf61827, under ``env -i`` with only
the machine's ``PATH`` and an empty ``HOME``, started once under ``taskset -c 0,1`` and once
under ``taskset -c 2-7`` at the same time on the eight-core machine, so that each had its own
cores. On two cores it passed every job in 83.8 minutes of wall time and 164.1 minutes
of processor time, within the limit of 90 minutes. On six cores it took 30.9 minutes of
wall time and 164.6 minutes of processor time. No run on all eight cores was made on this
commit. Each job's figures are its wall time and the processor time of its processes.

.. list-table:: CI jobs of commit bf61827 on two cores (``.ci/run`` under ``taskset -c 0,1``)
   :header-rows: 1

   * - job
     - wall (min)
     - processor (min)
   * - ``formal``
     - 33.6
     - 30.1
   * - ``test-top``
     - 14.9
     - 27.9
   * - ``mutants-ci``
     - 17.5
     - 22.4
   * - ``model-top2x2``
     - 24.2
     - 18.6
   * - ``model-full``
     - 18.6
     - 17.9
   * - ``model-reduced``
     - 7.5
     - 7.3
   * - ``test-router``
     - 4.9
     - 5.2
   * - ``test-mem``
     - 3.6
     - 3.7
   * - ``test-switch``
     - 3.4
     - 3.5
   * - ``test-thread``
     - 3.1
     - 3.4
   * - ``test-top2x2``
     - 3.0
     - 2.9
   * - ``test-mutants``
     - 2.4
     - 2.3
   * - ``test-slice``
     - 1.9
     - 2.2
   * - ``lint``
     - 2.0
     - 2.0
   * - ``test-fpu``
     - 1.5
     - 1.8
   * - ``test-icache``
     - 1.6
     - 1.8
   * - ``test-meshif``
     - 1.4
     - 1.7
   * - ``test-slice-directed``
     - 1.4
     - 1.7
   * - ``test-ctrl``
     - 1.1
     - 1.1
   * - the seven second-simulator jobs (``tools/README.rst``)
     - 2.9
     - 2.9
   * - ``test-block``
     - 0.8
     - 1.0
   * - ``test-csr``
     - 0.8
     - 0.9
   * - ``test-isa-qemu``
     - 0.9
     - 0.9
   * - ``test-refmodel``
     - 0.3
     - 0.4
   * - ``test-barrier``
     - 0.3
     - 0.3
   * - ``coverage``
     - 0.1
     - 0.1
   * - ``elab``
     - 0.1
     - 0.1

The two runs shared the machine's memory and caches while both ran, which raises the
processor time of the same work: the plain full model took 1,074 s in the
two-core run, and 712 s in a two-core run of commit 1536726, which has the same build settings
and ran beside lighter jobs. That run took 65.9 minutes of wall time and 130.8 minutes of
processor time, and every job passed but ``test-top``, in which the three seeded runs of
``top-corner-pmpkill`` had no result because the corner seed rule had lost their build (fixed
in bf61827). The two-core run before the settings of the build table above, on commit 80d3b4e
while other jobs kept the machine loaded, passed every job in 106.2 minutes of wall time and
202.5 minutes of processor time.

Results
-------

The target figures of this release are listed with their make targets in the README, section
Measured results, and are not repeated here. ``dv/known_failures.txt`` lists the top-level
tests and targets that fail on this release, with their reasons.

On the RTL with the reset pipeline, ``top-reset_pulse`` passed in 28,956 cycles (3.9 s of
processor time), ``top-reset_pulse-s2`` in 28,943 (4.5 s), ``top-reset_fabric_block`` in
60,938 (8.5 s), ``top-reset_orphan`` in 24,511 (3.5 s) and ``top-reset_line`` in 55,797
(7.3 s). ``top-reset_cluster``, ``top-reset_cluster-s2``, ``top-reset_fabric``,
``top-reset_fabric-s2``, ``top-mesh_reset_cluster``, ``top-mesh_reset_fabric``,
``top-block_reset`` and ``top-reset_busy`` passed on the same RTL. The four new scenarios
also passed on the RTL before the reset pipeline, run with ``+reset_latency=0``, so none of
them showed a fault there. With the testbench's latency set one cycle off in either
direction (``+reset_latency=1`` or ``3``), ``top-reset_pulse`` fails with transfers
accepted while the units are in reset, answered with the wrong response, or AXI4-Lite ready
during the reset.

The figures below come from earlier runs of the same targets and were not repeated for this
release. ``top-fft`` passed in 24,194 cycles from start to the last report and ``top-bfs`` in
27,907, with every parent valid. ``make test-isa-qemu`` passed the four reference checks and the
comparison on all four seeds, over 15,900, 16,058, 15,657 and 16,332 reference instructions on
32 harts and 8,192 memory words per seed. ``top-irq`` passed in 3,658 cycles. Each of the four
sources stayed masked, raised ``o_irq`` when enabled and when it occurred again, and was
cleared, and ERR_UNCORRECTED, ERR_MESH and ERR_AXI read 2 each. ``top-corner-tagpar`` passed in
21,529 cycles with ERR_TAG 3, ERR_UNCORRECTED 1 and ERR_CORRECTED 0, and passed on seeds 11, 23
and 31 as well. In its run of ``top-block_boot`` the scoreboard checked 6,596 window reads and
6,588 register reads, 272 of them from threads.

``top-corner-pmpkill`` passed on seeds 7, 11, 23 and 31. Of the 1,024 killed requests of each
run that took the direct path, 958 to 964 reached a slice entry and were killed there (the rest
waited in the launch register and were never offered), 87 to 99 of them within two cycles of a
legal request to the same line, beside 10,496 legal requests to the lines. Each run took 55,300
cycles and 35 to 52 s of processor time.

``top-mesh_forward-reduced`` passed on its seed 7, and its model passed with the same options on
seeds 3, 5 and 9, with 3,217, 3,254, 3,236 and 3,256 requests through the cluster (645 to 882 of them while the north link-up was low) in 33,500 to
35,700 cycles, 5.3 s of processor time on seed 7. ``top-window_race`` passed with 1,536 window
writes, and the scoreboard checked the 768 window reads of halves written after the moves.
``make top-sweep`` was run on seeds 3 and 5 with ``TOP_SWEEP_TESTS`` set to
``top-window_race``, ``top-mesh_forward-reduced`` and ``top-litmus-reduced`` and only the
reduced model, and passed all six runs.

``top-litmus-reduced`` passed on its seed 7, and with its options on seeds 3 and 11, with no
stale round and no both-old round,
in 11.7 to 12.4 s of processor time (13.5 s for the program before the data moved behind the
store misses). A copy of the program with the ``aq`` and ``rl`` bits and every fence removed,
which is not kept, was built and run with the options of ``top-litmus-reduced`` on the same seeds. It failed every time: 32, 36 and 32 of the 512 message-passing rounds read stale data,
and 8 of the 512 store-buffering rounds read both old values. The program before the change,
stripped the same way, had no stale round on seed 7.

``top-irq_thread`` passed in 1,462 cycles. ``o_irq`` rose 375 cycles after the thread was
started, with ``IRQ_STATUS`` 0x1 from its load of the uncorrectable word, and 36 cycles after
the host's write to ``MAILBOX[16]``, with 0x2 from its undeliverable load, and fell after each
clear. ERR_UNCORRECTED and ERR_MESH read 1 each. It also passed on seeds 3, 23 and 31. A copy
of the RTL in which the mesh drop never sets its ``IRQ_STATUS`` bit, which is not kept, failed
it: ``o_irq`` did not rise after the undeliverable load. ``top-irq`` passed in 3,671 cycles
after the change to its error placement.

Not yet covered at the top level: answers from a real peer cluster to the
corner tests' remote accesses, interrupts raised by a thread's store or AMO (``top-irq_thread``
raises them with loads), and a tag error found by a fill, a replay or the walker rather than
by a request.

Release sweep
~~~~~~~~~~~~~

After the slice's replay-queue passes, ``make top-sweep TOP_JOBS=3`` ran ``top-fairness_fill``,
``top-fairness_cold`` and its reduced run, ``top-fairness_atomic``, ``top-fairness``,
``top-stop_atomics`` on both builds, ``top-load_check`` on both builds and
``top-litmus-reduced`` on the 16 default seeds, 160 runs on the RTL of commit 7a306ce, and all
passed. The worst fairness figures over the sweep were 51 cycles for ``top-fairness_fill`` and
53 for ``top-fairness_cold``, ``top-fairness_atomic`` and ``top-fairness``, the same as on seed
7. The earlier sweeps below were not repeated.

After the mesh fabric's own reset and the slice's late followers, ``make top-sweep TOP_JOBS=7``
ran 38 targets that a cluster reset, the mesh or AMOs to one word concern on the 16 default
seeds, 608 runs, on the RTL of commit 2230f8e (the ``top-run_*``, ``top-mesh_reset_*``,
``top-stale_*``, ``top-reset_*`` and single-cluster mesh scenarios, ``top-fairness_atomic`` and
eight 2 x 2 scenarios with resets). 607 passed. ``top-mesh_reset_cluster`` failed on seed 43,
because the router still held the neighbor's open line write when the 16-cycle reset ended, and
the interface then wrote and acknowledged it, which the interface specification allows and the
test did not. The test now takes either answer and, for a good acknowledgment, loads and
compares the line, and the scoreboard lets the line go again at the acknowledgment. A sweep of
``top-mesh_reset_cluster``, its reduced build, ``top-reset_busy``,
``top-mesh_reset_line_in-reduced``, ``top-mesh_reset_answers`` and ``top-reset_line`` on 20
seeds (the 16 and 7, 61, 67, 71) then passed all 120 runs, seeds 43 and 71 on the acknowledged
path. The earlier sweep below was not repeated.

``make top-sweep TOP_JOBS=3`` ran the 78 targets of the default ``TOP_SWEEP_TESTS`` on the 16
default seeds (3, 5, 9, 11, 13, 17, 19, 23, 29, 31, 37, 41, 43, 47, 53 and 59), 1,248 runs, on
the RTL of commit 80d3b4e. It ran at low priority on a shared machine with
``TOP_SWEEP_ORDER=target``, in three parts into one folder with ``TOP_SWEEP_RESUME=1``, because
the full model was still being built while the reduced-build and 2 x 2 targets ran. The second
part was stopped when the full model was ready, and its runs in flight then left no result and
ran again in the third part. No run was left out by ``TOP_SWEEP_UNTIL``, and every target ran
on all 16 seeds.

.. list-table:: Release sweep
   :header-rows: 1

   * - targets
     - count
     - runs
     - passed
     - failed
     - processor time
   * - seeded scenarios and ``top-litmus-reduced``, reduced build
     - 21
     - 336
     - 336
     - 0
     - 25 min
   * - seeded scenarios and ``isa-qemu``, full build
     - 19
     - 304
     - 304
     - 0
     - 94 min
   * - corner tests, full build
     - 15
     - 240
     - 240
     - 0
     - 42 min
   * - corner tests, reduced build
     - 10
     - 160
     - 160
     - 0
     - 9 min
   * - 2 x 2 scenarios
     - 13
     - 208
     - 208
     - 0
     - 52 min
   * - all
     - 78
     - 1,248
     - 1,248
     - 0
     - 3.7 h

The processor time is that of the runs, including their program builds, and leaves out the
model builds. ``top-block_boot`` (917 s for its 16 runs), ``top-reset_busy`` (827 s) and
``top-regs`` (765 s) cost the most.

In the first pass, ``top-corner-repart-reduced`` failed on seeds 5 and 37 and passed on the
other 14. The program passed every check, but the PARTITION raise reached slice 0 with no load
of quad 1 open there, which the scenario requires. This was a fault of the test program. Quad
1's threads took their misses in groups of four and waited for all four answers, in step with
each other, so slice 0 had moments without an open load of quad 1, and on these seeds the raise
came in one of them. After the change of commit 3128570, every thread keeps its other misses
open while it waits for an answer. The reduced-build target then passed on all 16 seeds with 2
to 5 loads open at the raise (0 to 3 before the change), and the full-build target, which ran
only on the changed program, passed on all 16 with 1 to 4. The table counts the runs on the
changed program.

The program runs that the list leaves out (its comment gives the reason) were not part of the
sweep.

The trace unit and the top-level tests that release 1.1 added were swept again on the RTL of
commit 22ad53a. Every trace unit group ran on its own on seeds 3 to 12 (``make
test-trace-<group> TRACE_SEEDS=<seed>``), and all 80 runs passed. ``make top-sweep`` then ran
21 targets on seeds 3, 5, 11, 23, 31 and 43 with ``TOP_TRACE_ISA_SEEDS`` set to the same seeds,
126 runs in 18 minutes of processor time. The targets were every top-level trace test, the
three counter programs ``top-perf_cycles-full``, ``top-perf_retire-reduced`` and
``top-perf_miss-full``, ``top-mul_late`` and ``top-irq_thread``. Each of them passes
``TOP_SEED`` to the model, which draws the start state of the flops and the host's AXI4-Lite
timing from it. The sweep sets ``TOP_SEED`` but not ``TOP_TRACE_ISA_SEEDS``, which must be
given on the command line, because otherwise ``top-trace_isa-1`` runs the same stream on every
seed. The decoder step of ``top-trace_decode`` takes no seed, and only its FFT run changes with
it. Every run passed but the six below, and each of the six failed in the same way when run
again.

.. list-table:: Failures of the release 1.1 sweep
   :header-rows: 1

   * - target
     - seeds
     - expected
     - observed
   * - ``top-trace_isa-<seed>``
     - 11, 43
     - every stream traced to its end
     - The disable at ``TRACE_WPTR`` 680 left 853 and 846 records, and the trace of hart 0
       (seed 11, after 368 of its pcs) and of hart 1 (seed 43, after 355) ends inside its
       stream. Stream 11 fails in the same way with ``TOP_SEED`` 7, so the failure follows
       the stream. The passing streams ended with 950 to 1,015 records.
   * - ``top-trace_atomics-complete``
     - 5, 23
     - the whole run of thread 1 in the buffer, opening with a ``SYNC`` of count 1 at the
       boot pc
     - The thread wrote more than 1,024 records (1,021 and 1,023 were left), and the
       wrap-mode buffer overwrote the first of them (``STATUS`` 0xC). Seeds 3, 11, 31 and 43
       ended with 844, 818, 937 and 795 records, and CI's seed 7 with 802. The test traced
       thread 28 until the slice took AMOs to one word one a cycle, after which that thread
       wrote more than 1,024 records on seed 7 as well, and 21 of the 32 threads do.

Both are limits of the tests, whose whole runs only just fit the 1,024 records of the buffer,
and no record was lost or wrong in any of them. CI runs both on the seeds that pass (stream 1,
``TOP_SEED`` 7), so they are not in ``dv/known_failures.txt``, and the README lists the margin
among the known issues.


Mutants
-------

Deliberate one-line RTL faults measure how well the unit testbenches find bugs. They are
kept in ``dv/mutants/mutants.csv``, whose first line says that they are deliberate test bugs.
Each row holds the file, the line as it was and as it is changed, the fault operator, whether
the line is control or datapath logic, the make target that must fail, and the outcome. A
row is applied to a copy of the tree under the build folder, never to the product.

``dv/mutants/draw.py`` draws the lines with ``shuf`` from a seeded random source, half from
control and half from datapath logic, and takes each line's fault from a fixed list of
operators. The first draw took 30 rows across the units. The router, the mesh interface and
the block engine came later with 8 rows, drawn with the same script. When the mesh interface
grew by its remote request table, one more row was drawn for it, so that each of these units
holds at least the share of rows that its share of the RTL lines calls for, after rounding.
The block engine's AXI4 timeout removed the line of M33, so M33 left the table and M40 was
drawn for the block engine by the same script. The cache switch and the control block had no
row until six were drawn for them with the same script, two and four by their share of the
RTL lines in a table of 45 rows, half of each from control logic (M41 to M46). The trace unit
and the thread's event counters came with ten rows from the same script, six and four, half of
each from control logic (M54 to M63, drawn as M47 to M56 and renamed when the reset review's
rows took those names). The counter unit is ``alp_thread_hpm.sv`` and the
counter lines of ``alp_thread_csr.sv``, whose test is the CSR testbench. These lines are also
counted in the thread unit. Row names are never reused. A draw is
committed before any of its rows is run. Rows are only added, and a row leaves the table only
if its line no longer exists or no longer builds.

M47 to M53 were not drawn. They write the faults of the reset pipeline's review cases 21 to
25 (design review chapter) into the RTL, because the tests of those cases had passed only on
RTL that never had the faults. Each was run first against its case's top-level test, which
stands in its ``earlier_test`` column, and then against the cheapest target that kills it.

.. list-table:: Rows of the reset review
   :header-rows: 1

   * - Row
     - Case
     - Fault
     - Killed by
   * - M47
     - 21
     - The AXI4-Lite stage takes the cluster reset from ``i_rst_n`` at the port
     - ``top-reset_pulse``
   * - M48
     - 22
     - The AXI4 master stage takes its fabric reset from the leaf of the reset pipeline
     - ``top-reset_fabric_block``
   * - M49
     - 23
     - A fabric reset clears the AXI4-Lite stage's count of owed answers
     - ``top-reset_fabric_block``, ``make test-ctrl``
   * - M50
     - 23
     - The AXI4 master stage never answers the engine's open bursts after a fabric reset,
       so the owed counts never empty
     - ``top-reset_fabric_block``, ``make test-ctrl``
   * - M51
     - 24
     - The router takes a high link-up seen right after its own reset as a rise and loads
       full credits
     - ``make test-router``
   * - M52
     - 24
     - The router raises its link-up while the input from the neighbor still holds flits
     - ``top-reset_line``, ``make test-router``
   * - M53
     - 25
     - The AXI4 master stage drops ``AWVALID`` while the cluster is in reset
     - ``top-reset_orphan``, ``make test-ctrl``

``top-reset_line`` does not kill M51. Its neighbors are models that cannot hold old flits, and
nothing in the cluster sends during the 16 cycles in which the router wakes, so the early
credits are never used. The router testbench injects in the first cycle after the reset, and
the router's assertion that every link stays down while it wakes fails. M51 also passes
``top2x2-block_reset_receiver``, the only 2 x 2 test run on it, whose resets come while the
receiver has nothing to send. Several kills come from the RTL's own assertions: M52 in the
router input (a buffer overflow at the top level), M53 in the master stage (besides the
isolation testbench's check that the held address stays valid), and M49 in the AXI4-Lite stage
at the top level (the control testbench reports the transfer taken while answers are owed
first). The top-level harness reports M48 as ``o_axi_wvalid`` high while the fabric is in
reset, and its scoreboard reports M47 as a window read answered ``SLVERR`` where only ``OKAY``
was allowed. M47 and M48 change a line of ``alp_cluster.sv``, which no unit testbench
contains, so their unit is ``cluster`` and their target (``mutant-top-<scenario>``) runs the
case's scenario on the reduced top-level model and stops it at its first error.

A row is killed when its test fails. A row that cannot change the behaviour at the ports of
its unit is proved equivalent instead, and ``make test-mutants`` runs those proofs. At most two
rows may be waived with neither a kill nor a proof, each with its reason in the table.

The table below counts the lines of each unit that hold code on the RTL of M54 to M63, and all
RTL lines including the packages, the common cells, the macro models and the top. Every row is
killed or proved equivalent, and none is waived. M44 (any register write clears the AXI error
counter) survived the first run, and the control block testbench then gained a case in which a
write clears its own error counter and no other, which kills it.

=========== ========= ====== ====== ================== ======
Unit        RTL lines Rows   Killed Proved equivalent  Waived
=========== ========= ====== ====== ================== ======
thread      4332      13     11     2                  0
fpu         2013      6      6      0                  0
slice       2834      6      6      0                  0
switch      918       2      2      0                  0
icache      683       2      2      0                  0
mem         484       2      2      0                  0
ctrl        1800      7      7      0                  0
barrier     225       1      1      0                  0
router      560       5      4      1                  0
mesh_if     1244      3      3      0                  0
block       1444      3      3      0                  0
cluster     820       2      2      0                  0
trace       867       6      5      1                  0
counter     249       4      4      0                  0
all         19281     62     58     4                  0
=========== ========= ====== ====== ================== ======

``make mutants-ci`` runs every row that is neither proved equivalent nor waived against its
test, a quarter of the cores at a time (``MUTANT_JOBS``, at least one), and fails unless
every row is killed. A run that does not build or passes its 30-minute limit is not a kill,
and the testbench's cycle watchdog is one. Each row names the cheapest target that kills it,
mostly a target of ``dv/mk/mutant_tests.mk`` that builds one testbench of the unit with the
unit's own rule and runs one program, seed or bench until its first failure. The wider
target a row ran against before is kept beside it in the table. Every narrow target passes on
the unchanged tree. ``make test-mutants`` proves M19 with the submodules of ``alp_thread``
as black boxes, which is sound because the mutant lies in ``alp_thread`` itself, and fails
on any proof that is not decided.

The CI budget for the two targets was about 20 processor minutes for ``make mutants-ci``
before M47 to M53 and is about 6 for ``make test-mutants``. In the two-core CI run of commit
bf61827 (section Measured runs), ``make mutants-ci`` killed all 42 rows in 22.4 processor
minutes while another run shared the machine, and in 17.4 in the two-core run of commit
1536726, so the budget is met on a machine of its own. ``make test-mutants`` proved M19, M28
and M38 in 2.3 processor minutes. Every row's testbench is built with its loops rolled, and
those of the block, memory, control and barrier units without optimization, so the three block
engine rows took 42, 15 and 43 processor seconds, where they had taken 342, 39 and 356 in the
two-core run of commit 80d3b4e. Each row's model is compiled one C++ file per module part, so
that a row whose mutation leaves the later functions in place recompiles little. Verilator
writes the evaluation code of every module into the files of the top module, split by size, so
a mutation that changes the size of a function moves every later split, and such a row
recompiles most of its testbench (M40 in the run of 80d3b4e). An earlier run on two cores,
before these settings, killed 41 of 42 rows in 51 processor minutes, with M44 surviving. The
per-row figures of that run are in the mutant folder's README.

M47 to M53 were run by ``dv/mutants/run.py`` on two jobs with an empty compiler cache of their
own and took 9.1 processor minutes: 208 and 188 s for M47 and M48, whose model is the reduced
top level compiled without optimization (253 and 233 s at ``-O1``), 41 s for M49, 5 and 3 s
for M50 and M53, and 53 and 47 s for M51 and M52. A row in the top module recompiles most of
the model even when the cache holds the unchanged tree. This raises the budget of ``make
mutants-ci`` to about 30 processor minutes. With ``top2x2-block_reset_receiver`` (25 s) and
``top-irq_thread`` (under 1 s) added to the two-core CI run of bf61827 (83.8 minutes of wall
time for 164.1 processor minutes) at the same use of the two cores, the estimate is about 89
minutes against the limit of 90. The two-core run of commit b2bb84d, with these rows and
tests and those of release 1.1, took 51.7 minutes (section Measured runs).

The trace rows run against the reset phase of the trace unit testbench
(``mutant-trace-reset.1``) and the counter rows against the CSR bench alone
(``test-csr-csr``). The nine rows of M54 to M63 that run were each killed, in 2.2 processor
minutes and 66 s of wall time together on two jobs with an empty compiler cache of their own.
This added about 1.1 minutes of wall time on two cores to the estimate above, which the
two-core run of commit b2bb84d did not bear out (51.7 minutes in all). ``make test-mutants`` proved M56 in 10 processor seconds. Its
line was later rewritten by the trace former's drop-mode reserve, so M56 left the table, and
``make test-mutants`` proves the other three. On commit ca130e5, before the rows of the reset
review were merged, ``make mutants-ci MUTANT_JOBS=2`` killed all 51 rows that ran, in 8.8
processor minutes and 2.9 minutes of wall time, with a compiler cache that already held most of
the unchanged testbenches.
