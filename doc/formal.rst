Formal proofs
=============

The formal proofs cover the blocks in which an ordering, ownership or progress fault is least
likely to show in simulation: the common FIFO and round-robin arbiter, the cache switch, the
memory switch with its bank remap, and the barrier OR tree with its held view. Each proof is a
small harness module in ``dv/formal/<proof>/`` that instantiates the unit, constrains its
inputs to the interface rules of the unit's chapter, and holds the reference state that the
properties compare against. SymbiYosys runs it from the ``.sby`` file beside it.

Every property is a clocked assertion of one expression, which is the form the proof front end
accepts. It is also a concurrent assertion, so the harness runs unchanged in a simulator. The
proof reads a copy of the RTL from which the unit's own concurrent assertions are removed,
because the front end refuses implications and sequences. Those assertions are checked in
simulation only.

Harness conventions
-------------------

* The harness starts in reset, and the reset may be asserted again at any later cycle. Control
  state comes from reset and storage starts from arbitrary values.
* Where a property concerns one requester and one target, both are free inputs that are held
  after reset, so the proof covers every pair. The harness writes a sequence tag and the
  source into payload fields that the unit carries but does not interpret, and a reference
  queue of the expected tags checks order, loss and duplication.
* Progress is counted either in grants of the target, which needs no assumption on its
  readiness, or in cycles, which needs a bound on how long a target may stall.

Running the proofs
------------------

``make formal`` runs every proof, four at a time, in about ten minutes on eight cores, and
fails if any proof fails, is undecided or does not build. ``make formal-faults`` plants each fault of ``dv/formal/faults.txt`` in its
own copy of the RTL under the build folder and requires its proof to fail on the named
property. For that run every other assertion is removed from the proof, so that another
failure cannot stand in for it. ``PROOFS`` selects proofs by folder or task name, for example
``make formal PROOFS="fifo switch_req"``.

========================= ======================== ============ ========== ==========
Proof                     Unit and size            Engine       Depth      Run time
========================= ======================== ============ ========== ==========
``fifo_depth1/3/4``       ``alp_fifo``, 4 bits     pdr          unbounded  1 s each
``rr_arb_n4/n5/n9``       ``alp_rr_arb``           pdr          unbounded  1 s each
``switch_req``            cache switch, reduced    pdr          unbounded  6 min
``switch_req_reach``      cache switch, reduced    bmc3         20 cycles  17 s
``switch_req_live``       cache switch, reduced    bmc3         24 cycles  9 min
``switch_rsp``            cache switch, reduced    bmc3         11 cycles  2 min
``switch_rsp_live``       cache switch, reduced    bmc3         24 cycles  3 min
``mem_remap_full``        bank remap, 8 x 8192     pdr          unbounded  1 s
``mem_remap_reduced``     bank remap, 2 x 512      pdr          unbounded  1 s
``mem_switch_paths``      memory switch, 3 x 2 x 8 bmc3         16 cycles  70 s
``mem_switch_live``       memory switch, 3 x 2 x 8 bmc3         24 cycles  140 s
``barrier_full``          barrier, 32 threads      pdr          unbounded  15 s
``barrier_reduced``       barrier, 8 threads       pdr          unbounded  2 s
========================= ======================== ============ ========== ==========

The times were taken with every proof of ``make formal`` started at once on eight cores.
With the two-entry response buffers the unbounded ``switch_rsp`` gave no result in 75
minutes, and its bounded form grows about threefold with every cycle of depth (30 s at 10
cycles, 100 s at 11, more than 5 minutes at 12), so the response path is proved to 11 cycles
after reset only. Its properties hold on longer runs only as far as the switch testbench shows them.

A bounded proof shows that no counterexample exists within the given number of cycles after
reset. The reduced cache switch has 8 threads, 2 slices and 3 ports per target. The memory
switch is proved with 3 requesters, 2 banks and 8 rows per bank, through its own parameters.

Common cells
------------

``alp_fifo`` is compared with a reference queue at depths 1, 3 and 4, with free valid, ready
and data and a reset at any time.

================== =================================================================
Property           Statement
================== =================================================================
``a_order``        The output data equals the head of the reference queue
``a_count``        ``o_count`` equals the reference fill level
``a_valid``        ``o_valid`` is set exactly when the reference queue is not empty
``a_ready``        ``o_ready`` is set exactly when the reference queue is not full
================== =================================================================

Together these say that every accepted word leaves once and in order, and that the queue
never drops or invents one.

``alp_rr_arb`` is proved with 4, 5 and 9 inputs (9 is the port count of a full-build target).

======================== ==========================================================
Property                 Statement
======================== ==========================================================
``a_onehot``             At most one grant
``a_grant_requested``    Only a requesting input is granted
``a_grant_when_request`` There is a grant exactly when some input requests
``a_grant_index``        ``o_gnt_idx`` names the granted input
``a_bounded_wait``       An input that keeps requesting sees at most N - 1 grants to
                         other inputs before its own
======================== ==========================================================

The bound in ``a_bounded_wait`` is tight: with N = 5 the proof fails for a bound of N - 2.

Cache switch
------------

The requesters follow the rules of the switch chapter. A thread names a slice of the build,
the control block or the mesh egress, and the mesh ingress never names the mesh egress. A
kill comes only in the cycle after a handshake of the same thread. The slices, the control
block and the mesh egress have free ready inputs. In the request proofs each slice answers
only switched requests that it has taken and not yet answered, always to the first thread of
the next quad, and the other response inputs are idle. In the response proofs every request
input is idle. A source or destination other than the watched one sends arbitrary traffic.
Both harnesses give the switch a smaller answer limit (``OWED``) than the build's 8: 4 in the
request proofs and 2 in the response proofs.

Request path (``switch_req``), for a watched requester (thread or mesh ingress) and target:

======================== ==================================================================
Property                 Statement
======================== ==================================================================
``a_route``              Every request leaves at the target it named
``a_no_phantom``         A request of the watched path that arrives was accepted and not
                         killed, and has not arrived before
``a_order``              Requests of the watched path arrive in handshake order, killed
                         ones left out
``a_in_flight``          At most three requests of a switched path are between the
                         concentrator and the target
``a_direct_same_cycle``  On the own-slice path the request is at the slice in exactly the
                         cycle of its handshake
``a_direct_payload``     and carries the thread's request unchanged
``a_direct_kill``        ``o_slice_req_kill`` follows the thread's kill in the next cycle
``a_kill_only_direct``   A switched request at a slice is never followed by a kill
``a_answer_taken``       The switch takes every answer of a slice in the cycle it is
                         presented
======================== ==================================================================

A killed request on a switched path is never pushed into the reference queue, so
``a_no_phantom`` and ``a_order`` also show that it reaches no target.

``switch_req_reach`` follows one request from the cycle in which it is presented until it
reaches the target and counts the grants that the target gives to other requests meanwhile.
The request is presented while no earlier request of the same path is in flight, and the thread
holds it until it is accepted. ``a_reach`` states that fewer than 6 x 3 grants go to others,
with no assumption on the target's ready. In these two proofs a slice answers in the cycle
after it takes a switched request, so the answer limit is never reached and the switched
ports are never held. ``switch_req_live`` assumes that every target is
ready whenever it has a request and states two cycle bounds: a waiting request is accepted
within 16 cycles (``a_wait``), and a switched path with requests in flight delivers one within
8 cycles (``a_deliver``).

Response path (``switch_rsp``), for a watched source (slice, control block or mesh egress) and
destination (thread or mesh ingress):

======================== ==================================================================
Property                 Statement
======================== ==================================================================
``a_rsp_dest``           A response on ``o_rsp`` of thread t names thread t
``a_rsp_not_own``        and never comes from the own quad's slice
``a_lrsp_dest``          A response on ``o_lrsp`` names its thread and comes from the own
                         quad's slice
``a_min_rsp_dest``       A response to the mesh ingress names a mesh entry
``a_own_same_cycle``     An own-slice response is taken and appears on ``o_lrsp`` in the
                         same cycle
``a_own_payload``        unchanged
``a_no_phantom``         A response of the watched pair that arrives was sent and has not
                         arrived before
``a_order``              Responses of the watched pair arrive in the order they were sent
``a_in_flight``          At most ``OWED`` + 2 responses of a pair are in the return stages
======================== ==================================================================

``switch_rsp_live`` allows the mesh ingress to hold its ready low for at most one cycle at a
time and states that a pair with responses in flight delivers one within 12 cycles.

Memory switch
-------------

The bank remap proof reads ``alp_mem_remap`` with two ports and the defect map held constant
after reset. It covers every defect map and, in the full build, every row of the 2 MB space.

================== ======================================================================
Property           Statement
================== ======================================================================
``a_good_bank``    A row below MEM_SIZE maps to a good bank
``a_one_to_one``   Two different rows below MEM_SIZE map to different bank rows
``a_line_whole``   Both rows of a line map to one bank and adjacent bank rows
``a_interleave``   With every bank good, bank = line mod banks and bank row =
                   {line / banks, half}
================== ======================================================================

Because the good banks hold exactly MEM_SIZE of rows, ``a_good_bank`` and ``a_one_to_one``
make the map a bijection from the rows below MEM_SIZE onto the rows of the good banks.

The memory switch proof uses all banks good, so the expected bank and row come from the
interleave rule above, and models each bank as a two-cycle pipeline whose read data carries
the bank, row and tag of the access. Two requests of the watched requester to the watched bank
are marked with their own ids. The marks can fall on any two such requests, so the pairwise
properties hold for every pair.

==================== ====================================================================
Property             Statement
==================== ====================================================================
``a_no_early_issue`` No bank is accessed before every bank has finished its sweep
``a_issue_once``     A marked request reaches the bank once, after its handshake
``a_issue_order``    The second marked request reaches the bank after the first
``a_issue_row``      with the bank row and write flag of the reference map
``a_issue_wdata``    and a write carries its requester's data
``a_answer_once``    A marked request is answered once, after its bank access
``a_answer_order``   The second marked request is answered after the first
``a_answer_data``    The answer carries the row read for that access
``a_answer_ack``     ``ack`` is set exactly for a write
``a_answer_owner``   Every answer to a requester comes from its own access
==================== ====================================================================

``mem_switch_live`` states that a marked request is answered within 12 cycles of its
handshake once the sweep is done.

Barrier
-------

The barrier proof watches one enabled thread and one ``mbar`` bit of a barrier with local
scope. Enables change only in reset, and every other thread writes arbitrary values.

======================== ==================================================================
Property                 Statement
======================== ==================================================================
``a_no_early_release``   After the watched thread clears its bit, its view reads 0 only
                         once every enabled thread has held that bit at 0 in one cycle at
                         or after the clear
``a_release``            Two cycles after a cycle in which every enabled thread holds the
                         bit at 0, the view of a thread that has held 0 throughout reads 0,
                         which is the third cycle counting the last write
``a_follow``             A bit that the thread holds at 1 reads the OR of two cycles earlier
======================== ==================================================================

What the proofs leave out
-------------------------

* The cache switch is proved in the reduced build only. The full build has the same
  generate structure with more ports, and its grant bound scales as 6 x 9. The answer limit
  of a slice is proved at 4 and 2, and the build's 8 is covered by simulation only.
* The progress bounds of both switches and all memory switch properties are bounded proofs.
  The unbounded attempts did not converge within ten minutes.
* The memory switch proof uses all banks good and small banks, and leaves the defect map to
  the remap proof. It does not include the RAM or the ECC path of ``alp_bank``.
* Requests and responses of the cache switch are proved in separate harnesses, so
  interactions between the two directions are not covered. Only the tags and source fields
  of the payload are checked. Other payload bits are tied to zero.
* The barrier proof covers barriers with local scope. The global OR input, the mesh tree
  (``alp_barrier_tree``), BAR_PRESET and thread stop are not covered.
* The block engine, the slices and the mesh are not covered by any proof.

Planted faults
--------------

``dv/formal/faults.txt`` holds one or more one-line faults for every property: the proof,
the file, the property that must fail, and the line before and after. The entries are
applied to copies of the RTL under the build folder and never to the source.

============================= ======== =========================================
Proof                         Faults   Result
============================= ======== =========================================
``fifo``                      4        every proof fails on its property
``rr_arb``                    5        every proof fails on its property
``switch_req`` and bounded    12       every proof fails on its property
``switch_rsp`` and bounded    10       every proof fails on its property
``mem_remap``                 4        every proof fails on its property
``mem_switch``                11       every proof fails on its property
``barrier``                   3        every proof fails on its property
============================= ======== =========================================

Two runs share the copy of the RTL in the build folder, so only one ``make formal`` or
``make formal-faults`` may run at a time in one build folder.

Findings
--------

Every property that was decided holds on the RTL. The architecture counts at most four turns of the
requester's quad port, 4 x 9 grants, before a request reaches a saturated target. When the
request is presented, the two-entry target buffer and the concentrator register can hold three
requests of other threads, and two more threads can win the concentrator before it, so five
turns of others can come first, which allows up to 6 x 2 + 5 = 17 grants to others in the
reduced build. ``switch_req_reach`` holds the bound of 6 x 3 for 20 cycles. It also holds
5 x 3 for 20 cycles, so that depth does not reach the worst case of the count above, and the
tightness of 6 x 3 is not shown by the proof. The full build scales to 6 x 9 = 54 grants,
which still meets the 64-cycle fairness target.
