Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked
concrete cases through the plan and reported only faults that they could show. A second
review of the plan added cases R1 to R6, and reviews of later changes to the architecture
added R7 to R9 and 16 to 56. The table keeps each case, its severity, the fix or the reason
for none, and the test or run that covers it. Where no test exists yet, the table
says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A remote load, a local load and an FPU result return to one thread in one cycle, and the one late write port loses a result or leaves a scoreboard entry set.
     - high
     - Each load slot holds its data and poison, one FPU result register per thread is covered by the FPU credit, and an oldest-first arbiter feeds the late port one result a cycle.
     - ``make test-thread``: random streams with answers on both response paths and FPU results at random delays, and the testbench's one-answer-per-request check. ``make test-top``: every pending result gets exactly one late write. No directed test forces three results into one cycle.
   * - 2
     - ``sd`` then ``ld`` to one row back to back returns old data, two stores to one row lose one, and a lookup in the cycle a fill sets the tag allocates a second MSHR.
     - high
     - Younger lookups of a set or row that an older operation will write are stalled or forwarded. Fills, victim reads and walker steps run as pipeline operations. An MSHR is kept until its queued requests have replayed.
     - ``make test-slice-directed``: ``store_load_same_row``, ``one_request_a_cycle``, ``model_mshr_before_hit``, ``model_invalidate_then_lookup``. ``make test-slice`` (random traffic against the reference model).
   * - 3
     - ``sd data`` then ``amoswap.rl flag`` to another slice performs the flag first. ``amoswap.aq`` then a load performs the load first.
     - high
     - ``.rl`` waits at MEM for earlier loads and stores. ``.aq`` holds later memory operations until its response.
     - ``make test-thread``: ``amo.S`` with the testbench's checks that no request leaves while an acquire is outstanding and that a release waits for earlier accesses. ``make test-top``: ``top-litmus-reduced``, message passing and store buffering between threads of the two quads with ``aq``, ``rl`` and FENCE, data and flag on both slices in turn. With the ordering bits and fences removed, store buffering shows the forbidden outcome and message passing does not, so the release and acquire of message passing are not shown to be needed.
   * - 4
     - ``lr X; lr Y; sc X`` succeeds. 28 remote threads share 4 reservations and every SC fails.
     - high
     - The thread holds the reservation address and every SC clears it. Slices hold one entry per cluster thread and 4 expiring mesh entries that are never evicted early.
     - ``make test-thread``: ``amo.S`` (``lr x; lr y; sc x`` fails). ``make test-slice-directed``: ``lr_sc``. ``make test-slice``: mesh reservations with expiry.
   * - 5
     - A thread stalled during a release reads the current-phase bit already re-armed by a faster thread and waits forever.
     - high
     - ``mbar`` reads return the held view.
     - ``make test-barrier``: a thread that polls only every 37 cycles. ``make formal`` (barrier proof). ``make test-top``: no thread passes a phase early.
   * - 6
     - Repartition while a dirty line sits in a taken way returns the old bank copy, and a stale scratchpad store lands in a cache line.
     - high
     - Taken ways keep hitting until the walker reaches their set, the walker moves dirty lines to the victim buffer, and every scratchpad access is rechecked against the current k.
     - ``make test-slice-directed``: ``repartition_dirty_way``, ``repartition_with_misses``, ``scratch_zeroed_on_partition``. ``make test-slice``: stale scratchpad accesses.
   * - 7
     - A load retires, an interrupt is taken, the data returns poisoned, and the handler's ``sd`` of that register faults and loops.
     - high
     - A full 8-byte store of a poisoned register writes poison instead of faulting.
     - ``make test-thread``: ``poison.S``.
   * - 8
     - A bit error in a dirty line's tag drops the line, and a parity error in a clean way beside a dirty copy gives two copies.
     - high
     - Two tag copies with parity each. Write-back uses the good copy. A way with a tag error never hits, and an access misses only if no good way hits.
     - ``make test-slice-directed``: ``tag_parity`` (faults injected by the testbench).
   * - 9
     - A late acknowledgment of a timed-out remote store cancels a newer store's count, a wrapped generation completes a newer load, and a corrupt source field sends an error response to the wrong thread.
     - high
     - Stores and acknowledgments carry an epoch. Generations advance on every allocation and a timed-out slot is quarantined. Return fields carry their own parity.
     - ``make test-thread``: ``remote.S``, ``store_epoch.S``, ``late_answer.S``, and ``stale_answer.S``, in which a late answer arrives after eight reuses of its slot and is dropped, because a slot never reallocates a generation whose answer is still out. ``make test-meshif``: a request with bad return parity is dropped without an answer.
   * - 10
     - A cluster resets in mid-burst, leaving the fabric waiting on a burst or a response, and a reset barrier root broadcasts a release.
     - high
     - AXI isolation stages in the fabric's reset domain complete or absorb orphaned transfers. Barrier link-up rises only after the registers have refilled from live inputs.
     - ``make test-ctrl`` (isolation stages under each reset in mid-traffic). ``make test-top``: cluster and fabric resets. ``make test-top2x2``: cluster resets during global barriers.
   * - 11
     - With one-port data RAMs, 31 storing threads delay the 32nd by 76 cycles.
     - high
     - Data ways are 1R1W register files, so a store's write takes no lookup cycle. Misses without an MSHR wait in a replay queue.
     - ``make test-slice-directed``: ``one_request_a_cycle``. ``make test-top``: fairness, 43 cycles.
   * - 12
     - Alternating the own quad's direct path with the switch queue gives 68 cycles for a remote 32nd thread.
     - high
     - The slice entry gives each of its 9 ports one turn in turn, and each quad port rotates over its four threads.
     - ``make test-switch`` (fairness measurement), ``make formal`` (switch grant bound), ``make test-top`` (``top-fairness``, 43 cycles). The bound as built is 6 x 9 grants rather than 4 x 9, because the two-entry target buffers hold one more request ahead of a thread (switch chapter, section Fairness).
   * - 13
     - MEM held eight PMP compares, placement, slice arbitration and macro setup, about 3.1 ns.
     - high
     - The hash is computed in EX. The request launches on placement alone, and the registered PMP fault cancels it.
     - ``make synth-units`` on the RTL of commit 8aae4d2: the thread meets 2.5 ns with 24 ps of slack in the synthesis estimate. ``make test-switch`` and ``make formal``: a killed request never reaches another target.
   * - 14
     - S2 held tag compare, way select, correction, alignment and return, about 3.1 ns.
     - high
     - S1 selects the word in every way and computes tag compares and syndromes. S2 selects, corrects and aligns.
     - ``make synth-units`` on the RTL of commit 8aae4d2: the slice meets 2.5 ns with 64 ps of slack in the synthesis estimate.
   * - 15
     - A flat 33-source round robin with a cross-cluster grant took 2.3 to 2.8 ns.
     - medium
     - Per-quad concentrators, a buffer per port at each target and a 9-input round robin on local flops. The buffers are built with two entries, where the fix named one.
     - ``make synth-units`` on the RTL of commit 8aae4d2: the cache switch meets 2.5 ns with 15 ps of slack in the synthesis estimate.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A flush is acknowledged while its write-backs still wait for the bank, so a FENCE and a later block move or window read see old data.
     - high
     - Banks acknowledge writes. Cleans, flushes and repartitions are acknowledged only after every write-back they cover has been acknowledged.
     - ``make test-slice-directed``: ``ack_after_bank_write``. ``make test-mem``: a write acknowledgment precedes another requester's read.
   * - R2
     - A handler's ``csrrw sp, mscratch, sp`` reads a poisoned ``sp``, faults, and loops forever.
     - high
     - ``mscratch`` has a poison bit, and ``csrrw`` on ``mscratch`` moves poison in both directions instead of faulting.
     - ``make test-thread``: ``trap_poison_sp.S``. ``make test-csr``: the ``mscratch`` poison move.
   * - R3
     - Resetting one cluster of a mesh releases a global barrier early, or a reset forwarding node makes a child miss a release.
     - high
     - The mesh tree's registers are reset only while the fabric reset and the cluster reset are both asserted, so either reset alone leaves them running. A reset cluster's own contribution holds its value from before the reset until ``BAR_PRESET`` is written. This departs from the architecture, under which a cluster in reset was a down link to the tree.
     - ``make test-top2x2``: ``reset_waiting``, ``reset_arrived``, ``reset_forwarder``. ``make test-barrier``: the tree testbench.
   * - R4
     - A reset in mid-packet leaves a VC of the next router allocated to a packet that never ends, and the restarted neighbor overflows its input buffer.
     - high
     - A router that sees a link go down ends each open packet from it with an error tail and drops the rest, and holds link-up toward it low until its input buffers for that link are empty.
     - ``make test-router``: link-down events and link flaps in mid-packet on every port. ``make formal``: the router proof. ``make test-top2x2``: ``reset_forwarding`` and ``reset_receiving``. ``make test-top``: ``top-mesh_reset_cluster``.
   * - R5
     - A PMP-denied store is launched in MEM and reaches the control block, the mesh or another slice before the fault cancels it.
     - high
     - The concentrator register drops a request whose registered fault arrives, before it moves to any target. The direct path to the own slice keeps the cancel at S1.
     - ``make test-switch`` (random kills), ``make formal`` (switch proof).
   * - R6
     - SRAM powers up with random check bits, so 32-bit boot writes by read-modify-write leave most words poisoned.
     - high
     - Each bank writes zero code words to every row after reset, before it accepts requests. Newly taken scratchpad ways are written with zero code words before the repartition is acknowledged.
     - ``make test-mem``: every row read back after the sweep. ``make test-slice-directed``: ``scratch_zeroed_on_partition``.

Third review
------------

The mesh, the remote-cluster access and the block engine were reviewed in the same way
before their RTL was written, and the link protocol was model-checked. Cases R7 to R9 came
out of that work.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R7
     - Remote requests reach the home slice with the index of their remote request table entry as the source. An LR of one remote thread and an SC of another that later gets the same entry match one reservation, so the SC succeeds although a store came between.
     - high
     - A mesh requester is named by its cluster and thread (``src_t`` carries the cluster). The slices' mesh reservations and the response to a mesh request use that name. The number of the remote request table entry travels only in the ``slot`` and ``gen`` fields, which no reservation reads.
     - ``make test-top2x2``: ``traffic``, an LR/SC counter that the threads of all four clusters update, whose thread numbers repeat in every cluster, and ``make test-top``: ``top-mesh_remote``.
   * - R8
     - A router comes out of a short reset and still sees its neighbor's link-up high from before the reset, while the neighbor's buffer holds flits sent before the reset. It takes full credits and overflows that buffer.
     - high
     - After its own reset a router holds its credits at zero for 16 cycles, longer than the round trip, before it takes a high link-up as a rise.
     - ``make model``: the mesh link model, and its run without the rule, which finds the overflow. ``make test-router``: a router reset in mid-traffic, with the assertion that every link stays down while the router wakes.
   * - R9
     - Flits that a neighbor sent before it saw a router's reset arrive after the reset, and the restarted router takes a body flit without its head.
     - high
     - After its own reset a router holds its link-up low for 16 cycles and drops every flit that arrives while its link-up is low.
     - ``make model``: the mesh link model, and its run without the rule, which finds the stray flit. ``make test-router``: link flaps and router resets in mid-packet.

Fourth review
-------------

The block engine's AXI4 timeout, the mesh interface's queues and the restart of global
barriers after a cluster reset were reviewed in the same way before their RTL was changed.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 16
     - A write burst times out after its address and some beats were taken. The beats of a newer burst then follow on the W channel, which carries no ID, and the slave writes them at the old burst's destination.
     - high
     - What is on the bus is finished in AXI4 order. An offered address stays valid until taken, and the rest of an accepted write burst goes out with ``WSTRB`` zero.
     - ``make test-block``: ``WREADY`` withheld after 21 beats, with the check that every later beat of the timed-out command has ``WSTRB`` zero apart from the one already offered. ``make test-top``: ``top-axi_timeout``. ``make formal``: the block engine proof, which holds addresses and write data until taken but lets the engine clear the strobes of an offered beat at the timeout. The isolation stage holds that beat unchanged on the port, which its own assertion checks in ``make test-block`` and no proof covers.
   * - 17
     - A write's B response is late past the timeout. A newer command writes the same block under another ID, the fabric performs it first, and the late old write then overwrites it after the newer command reported success.
     - high
     - Each burst position uses one fixed ID in every command, and per-ID counts of owed responses are absorbed first, so same-ID order keeps the late write ahead.
     - ``make test-block``: each channel withheld in turn, the owed bursts answered late while a new command to the same block runs on the same IDs, and the check that the late answers change nothing and the new command leaves its own data. ``make test-top``: ``top-axi_timeout``, which also checks the ID of every burst position.
   * - 18
     - A fabric that never answers holds back IDs until new commands wait forever for a free ID.
     - medium
     - A full owed count completes a new command at once with its own error status.
     - ``make test-block``: a fabric that never answers again, after which every new command ends in error. ``make test-top``: ``top-axi_timeout``. ``make formal``: the block engine proof (the timeout ends every command).
   * - 19
     - A cluster rejoins the mesh by reading a global phase and presetting. The phase read is stale once another cluster arrives, so clusters wait on opposite bits and every global barrier hangs.
     - high
     - No phase register. After a cluster reset inside a running mesh, the host stops and presets every cluster before starting any thread.
     - ``make test-top2x2``: ``restart``, in which one cluster resets in the middle of a run of global barriers and the host restarts all four clusters by the rule, with per-thread arrival stamps that catch an early release.
   * - 20
     - Per-VC queues at the mesh interface still leave a VC 1 request behind VC 0 requests in the shared switch path to the mesh port, and one busy slice can fill the shared remote request table.
     - medium
     - The specification states a bound for each shared path (mesh chapter, section Head-of-line bounds). One slice holds at most four of the eight table entries.
     - ``make test-meshif``: the VC pass, slice pass, busy slice and line rate phases. ``make test-top``: ``top-mesh_hol``. ``make formal``: the mesh interface proof (the table never exceeds its entries).

Fifth review
------------

The reset pipeline was reviewed in the same way, at a pipeline depth of two. Cases 23 to 25 were open before the change and the plan now states
their rule. A test that passed on the RTL before the change shows that the fault was not
there, not that the test cannot see it. The rows say which of these faults the earlier RTL
had. Each fault was therefore also written into a copy of the RTL as a mutant row (M47 to M53,
verification chapter, section Mutants), and each row names the mutants that its tests kill.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 21
     - The AXI4-Lite stage reads ``i_rst_n`` at the port and opens in the cycle reset ends, while the control block's leaf is still low. The first write after the reset is discarded and its ``BVALID`` never comes, and a one-cycle pulse lets the stage reopen before the control block resets and wipes the accepted write.
     - high
     - Both isolation stages take the cluster reset from a leaf of the reset pipeline at the depth of every other unit.
     - ``make test-top``: ``top-reset_pulse`` and ``top-reset_pulse-s2``, one-cycle and longer pulses around register writes, window writes and window reads at every offset from four cycles before to five after the reset latency, with one answer per accepted transfer, ``SLVERR`` for one accepted before the reset and the first transfer after the latency taken at once. ``make test-ctrl``: a one-cycle cluster reset under a window write. The RTL before the pipeline reset the stage and the control block from the same port and did not have the fault. ``top-reset_pulse`` kills M47, in which the AXI4-Lite stage takes the cluster reset from the port.
   * - 22
     - A pipelined ``i_axi_rst_n`` keeps the master stage driving the rest of a write burst into a fabric that has already reset, so orphan beats pair with the next address.
     - high
     - ``i_axi_rst_n`` is not pipelined. It resets the two isolation stages directly and is timed as an input path in the constraints.
     - ``make test-top``: ``top-reset_fabric_block``, in which the fabric takes no beat after its reset beyond what its new addresses ask for and later moves are checked word for word. ``make test-ctrl``: the isolation testbench's fabric reset in mid-burst. The earlier RTL already took ``i_axi_rst_n`` straight from the port. ``top-reset_fabric_block`` kills M48, in which the AXI4 master stage takes its fabric reset from the leaf of the reset pipeline instead.
   * - 23
     - A timed-out write's B is owed on ID 2 and the fabric then resets and loses it. The next command's B on ID 2 is absorbed as the old one and every later command fails. A window read accepted just before a fabric reset answers the host's next read.
     - high
     - The master stage answers every open burst with ``SLVERR`` after a fabric reset and the engine absorbs those answers against its owed counts, so the counts empty (the block engine chapter gives why they are not cleared outright). The AXI4-Lite stage counts the answers that the control block still owes in flops that ``i_axi_rst_n`` does not clear, absorbs them and holds its ready signals low until none is owed.
     - ``make test-top``: ``top-reset_fabric_block``, owed write responses and read beats lost by a fabric reset, then three moves on the same IDs with no new ``ERR_AXI`` count, reads cut 0 to 11 cycles after acceptance, and a window read open across the fabric reset whose next read must return its own word. ``make test-block``: a fabric reset while each owed count is one, on B and on R. ``make test-ctrl``: the read after a fabric reset waits for the owed answer. A bounded check of the AXI4-Lite stage before the change, run at depth 30 outside the project's proofs with a model of a control block that never accepts a transfer while it owes an answer, found no wrong answer, so on that side the count guards against a control block that answers later rather than against a fault the earlier RTL had. ``top-reset_fabric_block`` and ``make test-ctrl`` kill M49, in which the fabric reset clears the AXI4-Lite stage's owed answers, and M50, in which the AXI4 master stage never answers the engine's open bursts after a fabric reset.
   * - 24
     - Cluster A resets while a line write to neighbor B is open. B waits for a tail, and when A returns with full credits, B may still hold A's old flits, which overrun or join the open packet.
     - high
     - When a neighbor's link-up falls, the router discards the flits that arrive on that input and closes an open packet with an error tail that is dropped and counted. It raises its own link-up only with that input empty, and a sender loads full credits only on a rising link-up.
     - ``make test-router``: the neighbor reset in mid-packet phase. ``make test-top``: ``top-reset_line``, a west neighbor that resets while its flits wait in the router, and resets of the cluster during incoming and outgoing line writes, with no packet joining another and every credit whole afterwards. ``make test-top2x2``: ``top2x2-block_reset_receiver``, in which the cluster that receives a remote block move resets in the middle of a line write, with the sender's router as its neighbor and one hop further. The router already followed the rule. ``top-reset_line`` and ``make test-router`` kill M52, in which the router raises its link-up while the input still holds flits. M51, in which a router takes a high link-up seen after its own reset as a rise and loads full credits, is killed by ``make test-router`` and not by ``top-reset_line``, whose neighbors cannot tell it apart.
   * - 25
     - The engine offers AW with beat 0, the fabric takes the beat and holds ``AWREADY``, and a cluster reset drops ``AWVALID``. The orphan beat pairs with the next address.
     - high
     - The master stage registers AW, AR and W and holds an offered transfer until it is taken. A write is open once its address or any beat has been taken.
     - ``make test-top``: ``top-reset_orphan``, in which the memory takes one or three beats while holding ``AWREADY`` low and resets of 1 or 16 cycles come at several points, with ``AWVALID`` held, beats matched to addresses and the next move checked. ``make test-ctrl``: the isolation testbench's cluster reset with an address not yet taken. The master stage already followed the rule. ``top-reset_orphan`` and ``make test-ctrl`` kill M53, in which the master stage drops ``AWVALID`` while the cluster is in reset.

Performance counters, trace and multiplier stages
-------------------------------------------------

The counters, the trace and the three-stage multiplier of release 1.1 were reviewed in the
same way before their RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 26
     - Stall mode with stop when full: the buffer stops, no queue drains, and every traced thread stops issuing, so a traced thread that reads the buffer, or a thread waiting for one at a barrier, hangs. Queued records are lost or carried into the next trace with stale counts.
     - high
     - In stop mode the buffer counts as full while it still has room for every queued record. From then on, and when tracing is disabled, no thread emits or stalls, the queues drain into that room, and only then is tracing reported stopped.
     - ``make test-trace-full`` and ``test-trace-full_clear``: full at the reserve, no record formed and no hold after it, the queues drained before stopped, the interrupt once. ``make test-top-trace``: ``top-trace_stopfull`` and ``top-trace_stopfull-reduced``, stall mode with stop when full while threads read the buffer through ``TRACE_DATA`` and others wait at a barrier, with ``o_irq`` checked.
   * - 27
     - Four remote load answers and eight back-to-back independent multiplies reach the one late write port in the same eight cycles, and a second product has no register to wait in, so one is lost.
     - high
     - Products take the late port first. Answers wait in the load slots and result registers that already hold them, and multiply issue holds once one of them has been passed over for four cycles (thread chapter).
     - ``make test-top``: ``top-mul_late``, answers from four other quads' slices under multiply streams of 0 to 64, every product and answer checked and no answer later than the stated bound. A copy whose hold never triggers fails it. ``make test-thread``: random streams with products and answers together.
   * - 28
     - A traced thread is stopped after 40 sequential instructions and restarted at the boot pc. Its next record's count places every later instruction after the old jump target, and the 40 instructions are in no record. The same gap follows a mask clear or a trace stop.
     - high
     - A closing record with the retired count at thread stop, mask clear and trace stop, and a sync with the boot pc at every start of a traced thread. Start leaves the trace queue alone.
     - ``make test-top-trace``: ``top-trace_restart``, whose first stretch must hold exactly the stores that the program counted, and ``top-trace_modes``. ``make test-trace-stall``: stops and restarts with records queued.
   * - 29
     - With vectored ``mtvec`` or a handler base loaded from memory, a trap record with cause and epc does not say where the handler's instructions ran.
     - medium
     - A trap takes two records, and the second gives the handler address.
     - ``make test-top-trace``: ``top-trace_traps`` and ``top-trace_traps-reduced``, exceptions and interrupts with vectored ``mtvec`` and with a handler base loaded from memory, every stretch rebuilt from the program image.
   * - 30
     - Read as written, a split counter's high word increments a cycle after the low word wraps, so a read in that cycle is 2^32 low, and a write meets a pending increment.
     - medium
     - The flag is set while the low word is all ones, so both words change in the same cycle, and a write sets the flag from the written value.
     - ``make test-csr``: every counter read in every cycle around the wrap of its low word, and writes in the cycle of an event. Mutant row M62, a wrong reset value of the flag of ``mcycle``, is killed by the flag's assertion.

Late answers, reset domains and AMO followers
---------------------------------------------

The changes of this release to the store epoch, the line write generations, the run field,
the reset of the barrier tree and the slice's acceptance behind an AMO were reviewed in the
same way before their RTL was final.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 31
     - 31 threads run ``amoadd`` on one counter. Every AMO must wait for the new value of the one ahead, which is written at the end of its S3, so the slice takes one every two cycles and the 32nd thread's hit waits about 2 x 54 cycles. An AMO followed by a store to the same row costs three cycles for the pair.
     - high
     - A load, LR, AMO, store or SC enters S0 right behind a late write, to any set. The AMO's new value is found in S2 and registered, and the request behind takes the word that S3 writes, with its poison, like a third history entry. A store or SC behind a late write writes late itself (cases 46 to 48).
     - ``make test-top``: ``top-fairness_atomic`` and its targets ``target-fairness_amo``, ``target-fairness_amo_store``, ``target-fairness_amo_lrsc``, ``target-fairness_amo_word``, ``target-fairness_amo_word_dense`` and ``target-fairness_amo_set``. ``make test-slice-directed``: ``amo_followers``.
   * - 32
     - A request of the own quad that arrives while an AMO is in S1 waits in the hold register, and its PMP kill comes while it is in S0, so nothing kills it in S1 and a denied store writes memory. Its acknowledgment then meets a count that was already taken back.
     - high
     - A kill that arrives while the held request is in S0 is registered and removes the request in S1.
     - ``make test-slice-directed``: kills of requests held behind an AMO.
   * - 33
     - A load with a single-bit error behind an AMO to another set writes its corrected word back in S2 while the AMO writes in S3, two writes on one write port.
     - medium
     - A load or LR in S2 beside a write in S3 answers the corrected word and neither writes it back nor counts it. The next read corrects and counts the word.
     - ``make test-slice-directed``: ``scrub_beside_amo``.
   * - 34
     - One count holds local and remote stores. A remote store is answered, and a FLUSH of the own slice is then answered after three ticks, so the count expires, ``msterr`` sets, FENCE passes with the flush running, and once every epoch is owed a trap handler's first local ``sd`` faults again.
     - medium
     - Local stores have a count of their own with no epoch, no expiry and no fault. A remote store-type request marks itself in ``gen``. Only the remote count expires and owes, and only remote stores fault when every epoch is owed. FENCE waits for both counts.
     - ``make test-thread``: a held local acknowledgment over three ticks, a genuine expiry with a local store outstanding, and local stores while every epoch is owed.
   * - 35
     - A store launched in the cycle of an expiry carries the old epoch, and a store killed by PMP in that cycle is taken back from the new count.
     - medium
     - No store is launched in the cycle of an expiry, and the count that becomes owed is taken after the acknowledgments and the take-back of that cycle.
     - ``make test-thread``: ``store_epoch_owed``, an acknowledgment in the cycle of the expiry. A PMP kill in that cycle is covered only by the LSU's assertions in the random streams.
   * - 36
     - Line n of a move always used line slot n. After four resets of a receiver one slot has every generation stale, and the next move fails or waits for that slot although the other fifteen are free.
     - medium
     - Line slots are taken in turn, and a slot that is busy or out of use is passed over. A move fails at once only when no slot can be used at its start, and drops its unsent lines if the last usable slots go out of use on the way.
     - ``make test-block``: every slot out of use, a move through one slot, and a drop part-way. ``make test-top2x2``: ``top2x2-block_reset_receiver``.
   * - 37
     - An answer lost for good, because its target cluster reset with the request inside it, keeps its store epoch or line generation out of use until the requester's own cluster resets. Fifteen such losses make a thread's remote stores fault, and 64 make every remote move fail.
     - medium
     - A target cluster in reset answers every request that it holds (case 39), so only a packet dropped for a bad return parity loses an answer for good. The limit is stated in the thread and block engine chapters and among the known issues, and a cluster reset frees every owed tag.
     - ``make test-thread``: ``store_epoch_owed``, fifteen owed epochs, the fault and the recovery. ``make test-block``: every slot out of use.
   * - 38
     - Both reset ports are low together for one or two cycles. The fabric reset acts at once and the cluster reset two cycles later, so the two never overlap at the tree and the run register, which are then never cleared, and from an unknown state the tree's link-up stays unknown.
     - medium
     - A reset of both must hold both ports low together for at least three cycles (interface specification, section Reset). A cluster reset alone freezes a contribution only after the cluster has run.
     - ``make test-barrier``: the reset of both that clears the tree and refills it. ``make gls``: both resets held together for 16 cycles from an unknown state.

Mesh fabric reset and runs
--------------------------

The run rule, which uses a run again only when it owes no answer, the mesh fabric's own reset,
and the slice's acceptance of every request behind a late write were reviewed in the same way
before their RTL was written. A protocol model of the run rule (mesh interface chapter,
section Protocol model) and the slice's pipeline model (slice chapter) were checked at the
same time.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 39
     - A slice answers a remote store and its answer waits in the target's response queue for a credit, with the table entry still open, when the target's cluster reset begins. The reset answers the entry with an error and the queued answer is sent as well, so the requester gets two acknowledgments, its store count empties with a store still out, and its run's count falls twice.
     - high
     - An entry is marked answered when its slice answer enters the response queue. The reset answers only entries that are not, and the queued answer is sent as it is.
     - ``make test-meshif``: table entries busy at a reset, with answers queued and withheld credits. ``make test-top``: ``top-mesh_reset_slices-reduced``, requests held by the slices at resets of 1 to 16 cycles, one answer each. The entry's assertions ``a_answer_once`` and ``a_owed_unanswered``.
   * - 40
     - The host holds ``i_rst_n`` low for 100 cycles while the chip fabric applies its own reset for three cycles. Both ports are low together, so the mesh fabric resets with packets in flight, clears every run count, and a late answer of run 0 is taken by the new run 0.
     - medium
     - None in hardware, because only the overlap of the two ports tells the cluster of a reset of the whole mesh. The interface specification (section Reset) makes a reset of both the reset of the whole mesh and forbids the two ports low together at any other time.
     - The harness's port rules fail a scenario that lowers both ports together after power-up, so no test relies on it.
   * - 41
     - A cluster on the path of another cluster's packets gets a reset of both while nothing is sent to or from it. The packets in its router are lost and the sender's run count never drains.
     - medium
     - As for case 40: a reset of both must be applied to every cluster of the mesh together, with no packet in the mesh.
     - No test, because the rule forbids the input.
   * - 42
     - Four runs each lose an answer for good, for example to a corrupted ``ret_par``. At the next cluster reset no run owes nothing, and only a reset of the whole mesh gives the cluster a run again.
     - medium
     - None in hardware. Without a run every remote request and line write is answered at once with an error, so nothing waits. The limit is stated in the interface specification and among the known issues.
     - ``make test-top``: ``top-run_none-reduced``, the cluster without a run and its return when a run drains. ``make test-meshif``: the no-run state.
   * - 43
     - The count's width and its rule at zero are not stated. A narrow count wraps, and a count held at zero hides a second answer to one request.
     - low
     - Each count has 16 bits, for the 32,400 answers that the cluster can owe at most. An answer that finds its run's count at zero is dropped and counted in ``ERR_MESH``.
     - ``make test-meshif``: answers of a run that owes nothing. The run register's assertion on the bound of every count.
   * - 44
     - The head and first data flit of an incoming line write have been handed to the block engine when the cluster reset begins. The engine after the reset receives the remaining data flits without their head.
     - low
     - A line write handed to the engine in part gets one error acknowledgment, and its remaining flits are dropped.
     - ``make test-meshif``: resets in the middle of an incoming line write. ``make test-top``: ``top-mesh_reset_line_in-reduced``.
   * - 45
     - A request granted in the last cycle before a cluster reset enters the router in the first cycle of the reset. A run choice that reads the registered count sees zero and keeps the run while it owes that answer.
     - low
     - The choice reads the counts after the requests and answers of its own cycle.
     - The run register's assertion ``a_new_run_free`` (a chosen run owes nothing) in ``make test-meshif``, whose random traffic with cluster resets counts each head in the cycle it enters the router. No directed case forces a grant into the last cycle before a reset, and the protocol model takes injection and counting as one step.
   * - 46
     - An AMO, then a store of a poisoned register to the same word, then a load of it. The store's word is passed to the load with a syndrome of zero, so the load returns the poison pattern as good data, and a partial store behind it writes the word back as good.
     - high
     - The word passed on from S3 carries its poison bit and takes the poison syndrome. A late write that writes nothing (an AMO on a poisoned word, a failed SC, a killed request) passes nothing on.
     - ``make test-slice-directed``: ``amo_series_ecc``.
   * - 47
     - With AMOs taken one a cycle, a late write is in S1 in every cycle, and fills, evictions, walker steps and replays, which wait a cycle behind a late write, never enter S0.
     - high
     - None needed. An internal operation that is ready holds ``o_req_ready`` low, so the request port yields and the operation enters S0 within two cycles.
     - ``make test-slice-directed``: ``late_stream_internal``, a miss, a replay, a miss that evicts and a partition walk within stated bounds while AMOs to one word arrive every cycle.
   * - 48
     - The AMO's new value, found in S3 and passed to the request behind in the same cycle, puts the 64-bit AMO unit in series with the answer path, the slice's latest path.
     - medium
     - The AMO unit works in S2 on the corrected word and ends in a register, and S3 only encodes and writes. The request behind takes the encoded word from a register.
     - ``make synth-unit UNIT=alp_slice`` and ``make pnr PNR_UNIT=alp_slice`` (implementation chapter).

Replay-queue drain and MSHR release
-----------------------------------

The slice's replay-queue retries, issued back to back with a generation number that drops
the retries behind a failed one, and the release of an MSHR whose queue has emptied while
requests of its line still arrive, were reviewed in the same way while their RTL was written,
and the RTL was brought to cases 50 to 56 before it was final. The slice's pipeline model
(slice chapter, section Protocol models) was extended at the same time to the passes, the
count of live retries, the kick rule and the pass-over of an emptied MSHR, and each of those
decisions fails in it when turned off. A pass of four AMO retries keeps ``o_req_ready`` low for
at most eight cycles, besides the internal operations that take S0 ahead of it. Once the line
is filled and its MSHR released, its AMOs are taken one a cycle, so the switch's bound of fewer
than 54 grants holds in cycles.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 49
     - 31 threads run ``amoadd.d`` and ``amoswap.d`` on one word of slice 7 whose line is absent when they start, while thread 3 times loads of another line of slice 7. The AMOs that arrive during the fill fill the MSHR queue and then the replay queue. The queue retries one entry every three cycles, and every new request of the line finds an older one in the queue and joins it, so the queue never empties while the stream lasts. The slice takes about one request every three cycles, and thread 3 waits 87 cycles, 131 at worst, against 64.
     - high
     - Replay-queue retries are issued back to back in queue order, the head after a kick and the entries behind it one a cycle, each with the queue's 2-bit generation. A failed retry of the head advances the generation, and the retries behind it do nothing in S2. ``o_req_ready`` is low while a retry is issued or due, so one pass empties the queue unless a retry fails, and the line's requests then hit one a cycle (cases 50 to 53).
     - ``make test-top``: ``top-fairness_fill``, five placements of the probe and the slice, at the stream's start and after a refill. ``make test-slice-directed``: ``replay_queue_amo_stream`` and ``replay_queue_mixed_stream``. ``make test-slice``: the hot-line seeds. ``make model``: the pipeline model's decision to retry back to back.
   * - 50
     - A load of the head's line, accepted just before a pass, joins the queue while the head's retry is in S1. The head's retry takes a free MSHR in S2 in the cycle in which the new entry's retry is issued. With head plus retries in flight kept unchanged by a pop and an issue in one cycle, the issue position points at the new entry again, and its load is retried twice and answered twice. An AMO in its place is performed twice.
     - high
     - The count of live retries rises by one for each retry issued and falls by one for each pop, so a pop and an issue in one cycle leave the count as it was and move the issue position on by one. A failure sets the count to zero and overrides an issue in that cycle, and a stale retry leaving S2 does not change it.
     - ``make model``: the pipeline model's count decision, whose counterexample is this case, and its decision to drop stale retries. ``make test-slice-directed``: ``rq_pass_join``, a load and an AMO of the head's line that join during a pass and are issued in the cycle of the head's pop, each answered once.
   * - 51
     - ``i_rsp_ready`` is held low with six answers in the response queue, and a kick starts a pass over four loads in the replay queue. The retries behind the head are issued one a cycle with no check of the response queue, so four answers reach S2 in consecutive cycles with room for two, and S2 cannot wait.
     - medium
     - None beyond the slice's room rule, which already covers it: every operation that can answer, a retry included, enters S0 only while the response queue has room for its answer beside every operation in the hold register, S1 and S2, so a pass waits with ``o_req_ready`` low.
     - ``make test-slice-directed``: ``rq_pass_response_full``, passes over four loads while answers to another quad are held and the response queue is nearly full. ``make test-slice``: response backpressure against the one-answer-per-request check.
   * - 52
     - The 31 threads store to one line and write it back with ``cbo.clean`` in a loop. Each write-back holds a held-acknowledgment entry until the bank acknowledges it, so the third ``cbo.clean`` waits in the replay queue and every later request of the line joins it. Each pass retires the ``cbo.clean`` at the head and fails on the next one, so the queue stays occupied while the stream lasts, the room rule closes the port in most cycles, and thread 3 is served only as fast as the bank acknowledges write-backs.
     - medium
     - None in hardware, because a ``cbo.clean`` of a dirty line must wait for its write-back to reach the bank, as a miss waits for its fill. The drain holds for loads, stores, LR, SC and AMOs. The switch chapter (section Fairness) states that requests behind a cbo waiting for a held-acknowledgment or evict-queue entry are not covered by the bound, like misses.
     - ``make test-slice-directed``: ``rq_cbo_stream``, 31 sources storing, loading, adding and cleaning one line with late write acknowledgments, against the model's order and one answer per request, and an empty queue once the stream stops. No top-level test measures the wait.
   * - 53
     - Two misses wait in the replay queue for an MSHR. A freed MSHR kicks a pass, the head's retry takes it, and the retry behind fails. The head's pop has set the kick, so the failed entry is retried again at once with nothing freed. A push during a pass does the same, and a pass whose head fails keeps the port closed for up to three cycles (the head's retry and two behind it) where one retry closed it for one.
     - low
     - A pop sets the kick only when no live retry is left in flight, and a push only when the queue was empty, so a pass repeats only after an event that can free a resource. The three cycles of a failing pass remain and are stated in the slice chapter.
     - ``make model``: the pipeline model's decision to kick on events only, which finds no deadlock with it. ``make test-slice-directed``: ``rq_pass_fail``, one pass of two closed cycles per freed MSHR (two passes and three cycles before the rule) and one pass of three closed cycles when the head fails.
   * - 54
     - After the fill of a line that 31 threads hit with AMOs, the MSHR in its replay state is released only in a cycle in which its queue is empty and no request pushes into it. The request that reaches S2 in the cycle in which the count first reads 0 was accepted while no replay was due, so it still finds the MSHR, pushes and makes a new replay due. The MSHR stays while the stream lasts, the line's requests pass through its queue a few at a time with ``missed`` set, and a ``PARTITION`` write that waits for the MSHR's bound way before its walk waits as long.
     - high
     - In S2, a request that finds the MSHR of its line in the replay state with an empty queue passes over it and is performed on its lookup, and the MSHR is released in that cycle (cases 55 and 56).
     - ``make test-slice-directed``: ``mshr_stream_release`` (600 AMOs and 600 loads to a line that returns after 4 cycles, the MSHR released and ``missed`` clear after the replays) and ``partition_beside_stream``. ``make model``: the pipeline model's pass-over decision.
   * - 55
     - A load misses alone and is answered from its fill beat, so the MSHR enters the replay state with an empty queue in the second beat's S2. A request of the line that enters S0 right behind the second beat compares its tags in S1 before the beat writes them. In S2 it passes over the MSHR and is performed on a lookup that missed, so it allocates a second MSHR and the line can be fetched into a second way of its set.
     - high
     - The MSHR is passed over only by a request whose lookup hits. A lookup made before the second beat wrote the tags misses, so that request is queued behind the MSHR and replayed, as the slice chapter (section Hazards inside the pipeline) assumes for a fill.
     - ``make test-slice-directed``: ``mshr_fill_pass_over``, loads of the line offered at points swept across the fill of a lone load miss, one fetch and one way. ``make model``: the pipeline model's decision that only hits pass over. ``make test-slice``: the assertion that a line hits in one way at most, which a first version that let misses pass over as well failed on the mixed seeds.
   * - 56
     - The last queued request of a line is a ``cbo.flush``, whose replay invalidates the line and empties the queue. The request in S2 in the next cycle passes over the MSHR with a lookup that misses, which the change describes only as a hit. Whether its answer sets ``missed`` is not stated either, because a lookup counts as a miss while an MSHR holds its line.
     - low
     - Only a hit passes over the MSHR, and it is answered with ``missed`` clear. A request that misses is queued behind the MSHR, whose replay fetches the line again into the same way, and its answer sets ``missed``. The slice chapter (sections Misses and Missed bit) states both.
     - ``make test-slice-directed``: ``mshr_flush_pass_over``, a load right after the ``cbo.flush`` replay answered with ``missed`` set after one refetch, and a hit in the release cycle with ``missed`` clear. The missed-bit checks of both slice testbenches.
