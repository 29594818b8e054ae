Formal proofs
=============

The formal proofs cover the blocks in which an ordering, ownership or progress fault is least
likely to show in simulation: the common FIFO and round-robin arbiter, the cache switch, the
memory switch with its bank remap, the barrier OR tree with its held view, the mesh
router, and the record queues and merge of the trace unit. Each proof is a small harness module in ``dv/formal/<proof>/`` that instantiates the
unit, constrains its inputs to the interface rules of the unit's chapter, and holds the
reference state that the properties compare against. SymbiYosys runs it from the ``.sby``
file beside it.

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
  after reset, so the proof covers every pair. The harness writes the source and a check
  value into payload fields that the unit carries but does not interpret. In the request
  path of the cache switch the check value is a sequence tag compared with a reference queue.
  Elsewhere two items of the watched stream are marked, the second after the first, at
  cycles that the proof chooses freely. A marked item must arrive once, only after it was
  sent, and the second never before the first. Because the marks can fall on any two items,
  this covers order, loss and duplication for every pair, and the reference stays at four
  bits, small enough for the property-directed engine.
* Progress is counted either in grants of the target, which needs no assumption on its
  readiness, or in cycles, which needs a bound on how long a target may stall.
* An input rule that reads harness state is part of one concurrent assumption
  (``m_inputs``), which holds from the first reset edge on. In simulation it is sampled at
  the clock edge, so a random driver can change the inputs between edges.

Running the proofs
------------------

``make formal`` runs every proof and fails if any proof fails, is undecided or does not build.
``FORMAL_JOBS`` proofs run at a time, by default one per two cores and at least two, and the
proofs start in order of the processor time they took in the last measured run (the table at
the top of ``dv/formal/alp_formal.py``), longest first, so that no long proof is left running
alone at the end. A proof missing from that table starts ahead of the others. SymbiYosys is
given one job slot and no jobserver of a calling make, so every proof is one process at a time.
The base case and the induction step of a k-induction proof therefore run one after the other.

A proof that runs for more than ``FORMAL_TIMEOUT`` seconds of wall time (3600) is stopped and
counts as undecided. The longest proof took 470 s of processor time in the run below. In CI
the target shares two cores with one other target and runs two proofs, so a proof gets about
half a core, and the limit still leaves a factor of almost four for a slower or busier machine.
Every proof prints its result with its processor and wall time, and the last line gives the
totals of the run.

``make formal-faults`` plants each fault of ``dv/formal/faults.txt`` in its own copy of the RTL
under the build folder and requires its proof to fail on the named property. For that run
every other assertion is removed from the proof, so that another failure cannot stand in for
it. ``PROOFS`` selects proofs by folder or task name, for example ``make formal PROOFS="fifo
switch_req"``.

Engines
-------

Every proof uses the engine that decided it fastest in a comparison on one machine (eight
cores shared with other work, which inflates wall times more than processor times). Unbounded
proofs use ``abc pdr``, except at the router's real depth, where k-induction with invariants
is needed. Bounded proofs and covers were run with ``abc bmc3``, ``btor btormc`` and
``smtbmc`` with yices, bitwuzla or boolector, at the full depth where the run time allowed and
otherwise at a smaller depth to rank the engines. ``abc dc2; bmc3`` rewrites the AIG before the
unrolling. The rewriting is combinational, so registers and inputs stay as they are and a
counterexample replays on the proof's model.

The time of ``bmc3`` doubles with each further cycle near the depths of the switch, memory
switch and router proofs, while bitwuzla adds roughly the same time for every step. Bitwuzla
is therefore the faster engine on the deep bounded proofs, and ``bmc3`` on the shallow ones
and on ``switch_rsp_live``, where bitwuzla needed more than two minutes for step 20 alone.

========================= ========================= ====================== ========== =========
Proof                     Unit and size             Engine                 Depth      Processor
========================= ========================= ====================== ========== =========
``fifo_depth1/3/4``       ``alp_fifo``, 4 bits      pdr                    unbounded  1 to 3 s
``rr_arb_n4/n5/n9``       ``alp_rr_arb``            pdr                    unbounded  1 s each
``switch_req``            cache switch, reduced     pdr                    unbounded  470 s
``switch_req_reach``      cache switch, reduced     bitwuzla               24 cycles  182 s
``switch_req_live``       cache switch, reduced     bitwuzla               22 cycles  146 s
``switch_rsp``            cache switch, reduced     bitwuzla               11 cycles  57 s
``switch_rsp_paths``      cache switch, reduced     pdr                    unbounded  14 s
``switch_rsp_src``        return stage 1, reduced   pdr                    unbounded  2 s
``switch_rsp_dst``        return stage 2, quad      pdr                    unbounded  24 s
``switch_rsp_dst_mesh``   return stage 2, mesh      pdr                    unbounded  4 s
``switch_rsp_live``       cache switch, reduced     ``dc2; bmc3``          20 cycles  14 s
``mem_remap_full``        bank remap, 8 x 8192      pdr                    unbounded  3 s
``mem_remap_reduced``     bank remap, 2 x 512       pdr                    unbounded  1 s
``mem_switch_paths``      memory switch, 3 x 2 x 8  ``dc2; bmc3``          16 cycles  81 s
``mem_switch_live``       memory switch, 3 x 2 x 8  bitwuzla               24 cycles  45 s
``barrier_full``          barrier, 32 threads       pdr                    unbounded  15 s
``barrier_reduced``       barrier, 8 threads        pdr                    unbounded  3 s
``router_credits``        router, ``DEPTH`` 2       bitwuzla               9 cycles   30 s
``router_order``          router, ``DEPTH`` 2       bitwuzla               9 cycles   34 s
``router_full``           router, ``DEPTH`` 2       btormc cover           step 6     17 s
``router_credits_d1``     router, ``DEPTH`` 1       bitwuzla               13 cycles  70 s
``router_order_d1``       router, ``DEPTH`` 1       bitwuzla               13 cycles  69 s
``router_credits_d4``     router, ``DEPTH`` 4       bitwuzla k-induction   unbounded  107 s
``router_order_d4``       router, ``DEPTH`` 4       bitwuzla k-induction   unbounded  146 s
``router_full_d4``        router, ``DEPTH`` 4       yices cover            step 11    73 s
``mesh_if_answers``       mesh interface, reduced   ``dc2; bmc3``          9 cycles   15 s
``mesh_if_resets``        mesh interface, reduced   ``dc2; bmc3``          11 cycles  126 s
``mesh_if_egress``        mesh interface, reduced   ``dc2; bmc3``          12 cycles  11 s
``block_timeout``         block engine, reduced     bmc3                   20 cycles  26 s
``block_data``            block engine, reduced     bmc3                   20 cycles  88 s
``trace_order``           trace queues, 2 x 4       bmc3                   12 cycles  11 s
``trace_loss``            trace queues, 2 x 16      bmc3                   48 cycles  61 s
``trace_reach``           trace queues, 2 x 16      btormc cover           step 14    2 s
========================= ========================= ====================== ========== =========

The processor times come from one ``make formal FORMAL_JOBS=2`` on eight cores shared with
other builds, at a load average near 20. The run took 30.0 processor minutes and 18.1 minutes
of wall time. With the engines and depths it had before, the target took 65.5 processor
minutes in the last CI run, which ran on other cores and was not repeated here. ``switch_req``, which kept its engine, is now the longest proof by
far and takes a quarter of the total.

The engines were compared as follows, in seconds of processor time for the whole proof at its
depth unless another depth is given. A time after ">" is the wall time of a run that was
stopped without an answer.

========================= ==================================================================
Proof                     Engines compared
========================= ==================================================================
``switch_req_live``       At 24 cycles: bitwuzla 290, ``dc2; bmc3`` 435, ``bmc3`` 508. At 20
                          cycles: ``dc2; bmc3`` 33, ``bmc3`` 43 (with Glucose 57), bitwuzla
                          78, yices, boolector and btormc > 150
``switch_req_reach``      bitwuzla 177
``switch_rsp``            bitwuzla 55
``switch_rsp_live``       At 24 cycles: bitwuzla > 360, of which step 20 alone took more than
                          two minutes
``mem_switch_paths``      ``dc2; bmc3`` 72, bitwuzla 183
``mem_switch_live``       bitwuzla 39, btormc > 480
``router_credits_d1``     bitwuzla 66, ``dc2; bmc3`` > 400. At 10 cycles: ``bmc3`` and ``dc2;
                          bmc3`` 28, bitwuzla 30, btormc 89
``router_credits_d4``     bitwuzla 92
``router_order_d4``       bitwuzla 133, yices 192, boolector > 600
``router_full``           btormc 14, yices 22, bitwuzla 47
``router_full_d4``        yices 70, bitwuzla 280, btormc > 300
``mesh_if_answers``       ``dc2; bmc3`` 35, bitwuzla 37
``mesh_if_egress``        ``dc2; bmc3`` 30, bitwuzla 49
``block_timeout``         ``bmc3`` 27, ``dc2; bmc3`` 33, bitwuzla 244
``block_data``            ``bmc3`` 76, ``dc2; bmc3`` 77
``switch_rsp_dst``        ``pdr`` 25, ``dc2; pdr`` 23
``barrier_full``          ``pdr`` 15, ``dc2; pdr`` 15
========================= ==================================================================

The other proofs were not compared. The remaining ``pdr`` proofs decide in seconds.
``switch_req_reach`` and ``switch_rsp`` were run only with bitwuzla, which ranked first on
``switch_req_live``, and ``router_credits``, ``router_order`` and ``router_order_d1`` take the
engine of ``router_credits_d1`` without a run of their own. ``switch_rsp_live`` at 20 cycles
uses ``dc2; bmc3``, which was not compared with bitwuzla at that depth.
These figures come from runs at a load average of 15 to 24 on eight cores and vary by about a
sixth between repeats, so the engines of ``block_data``, ``mesh_if_answers`` and
``switch_rsp_dst``, which differ by less than that, were chosen by the smaller figure or left
as they were.

A bounded proof shows that no counterexample exists within the given number of cycles after
reset. The depth of each is chosen so that the shortest trace that could break its
properties from a full set of buffers fits inside it, as far as the run time allows:

========================= ==================================================================
Proof                     Why the depth suffices
========================= ==================================================================
``switch_req_reach``      Breaking ``a_reach`` takes 18 grants to others after the request
                          is presented, at most one a cycle. The earliest such trace ends at
                          step 20, so the bound holds it for a request presented up to four
                          cycles later. A request presented to a target whose buffers are
                          already full is not reached (see Findings).
``switch_req_live``       Breaking ``a_wait`` takes 16 cycles of waiting and ``a_deliver`` 8
                          cycles without a delivery. The concentrator register and the
                          two-entry target buffer of a path fill in the three cycles after
                          the reset cycle, so a wait that starts from full buffers breaks
                          ``a_wait`` at step 20. The bound of 22 cycles holds it with a cycle
                          to spare. It was 24 before and was lowered to save run time. The
                          steps are counted from the harness, not shown by a cover.
``switch_rsp``            It checks how the two return stages are joined, and their own
                          properties are proved without a bound. A response crosses both
                          stages in two cycles when they are free, and the four entries of a
                          pair fill in four cycles.
``switch_rsp_live``       Breaking ``a_deliver`` takes 12 cycles without a delivery, after at
                          most four cycles to fill the four entries of a pair. Such a trace
                          breaks it at step 17, so the bound of 20 cycles holds it with two
                          to spare. It was 24 before and was lowered to save run time, and
                          the steps are counted the same way.
``mem_switch_paths``      A request is answered 5 cycles after its handshake when the switch
                          is idle, and the sweep may end in the first cycle, so both marked
                          requests can be taken, issued and answered behind a full input
                          queue of two entries. Longer waits behind the return queues of
                          other requesters are not reached.
``mem_switch_live``       Breaking ``a_deliver`` takes 12 cycles after the handshake, which
                          leaves 12 cycles to fill the queues.
``router_*``              A one-flit packet crosses the router from a full buffer within the
                          bound, as described under Mesh router. The tasks at ``DEPTH`` 4
                          are unbounded.
``mesh_if_*``             A request crosses the interface and its answer could be injected
                          twice within the bound, as described under Mesh interface.
``trace_order``           Described under Trace unit.
========================= ==================================================================

The reduced cache switch has 8 threads, 2 slices and 3 ports per target. The memory switch is
proved with 3 requesters, 2 banks and 8 rows per bank, through its own parameters.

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

``switch_rsp_paths`` proves the first six properties without a bound. For the last three the
property-directed engine gave no answer on the whole switch, within 40 minutes for a free pair
and 15 minutes for a fixed one, so they are proved without a bound on each of the two return
stages, and to 11 cycles on the whole switch (``switch_rsp``), which checks how the stages
are joined. At the full build's sizes (nine destinations and eight entries, ten sources) the
stage proofs gave no answer within 7 minutes, and these runs were made on a heavily loaded
machine.

The first stage (``switch_rsp_src``) is one ``alp_switch_rsp_src`` of the reduced build, with
three destinations and two entries. Its destinations return a credit only for an entry that
they hold, and the watched destination gets the two marks.

======================== ==================================================================
Property                 Statement
======================== ==================================================================
``a_src_route``          A response is sent only to the destination it names
``a_src_room``           and only while that destination has room for it, counting a
                         credit that returns in the same cycle
``a_src_no_phantom``     A response to the watched destination is sent once, after it was
                         taken
``a_src_order``          in the order taken
``a_src_in_flight``      At most the queue depth of such responses are waiting
======================== ==================================================================

The second stage (``switch_rsp_dst`` with the four outputs of a quad, and
``switch_rsp_dst_mesh`` with the one output of the mesh ingress) is one ``alp_switch_rsp_dst``
of the reduced build, with four sources. Each source sends only on a credit, and may use a
credit in the cycle it returns, as ``alp_switch_rsp_src`` does. Outputs have free ready
inputs. One source and one output are watched.

======================== ==================================================================
Property                 Statement
======================== ==================================================================
``a_dst_route``          A response leaves at the output its thread names
``a_dst_credit``         A source never holds more credits than the buffer depth
``a_dst_no_phantom``     A response of the watched source and output leaves once, after
                         it arrived
``a_dst_order``          in the order it arrived
``a_dst_in_flight``      At most the buffer depth of such responses are inside
======================== ==================================================================

In the switch, the credits of every source and destination pair connect one stage to the
other. ``a_dst_credit`` gives the first stage's rule on returned credits, and ``a_src_room``
gives the second stage's rule on sends, so the per-pair order, uniqueness and capacity of
the two stages add up to ``a_order``, ``a_no_phantom`` and ``a_in_flight`` of the whole
path, with at most ``OWED`` + 2 responses of a pair in flight.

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
properties hold for every pair. The last requester stands for the memory window, and any of
its unmarked reads may carry the lock id. The live task takes no locks, because a lock waits
for its owner's write, which the harness does not promise.

===================== ====================================================================
Property              Statement
===================== ====================================================================
``a_no_early_issue``  No bank is accessed before every bank has finished its sweep
``a_issue_once``      A marked request reaches the bank once, after its handshake
``a_issue_order``     The second marked request reaches the bank after the first
``a_issue_row``       with the bank row and write flag of the reference map
``a_issue_wdata``     and a write carries its requester's data
``a_answer_once``     A marked request is answered once, after its bank access
``a_answer_order``    The second marked request is answered after the first
``a_answer_data``     The answer carries the row read for that access
``a_answer_ack``      ``ack`` is set exactly for a write
``a_answer_owner``    Every answer to a requester comes from its own access
``a_no_write_in_rmw`` No write of another requester reaches a row between a lock read of
                      the last requester and that requester's next write
===================== ====================================================================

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

Mesh router
-----------

The router proof drives all five ports. Every port has a sender that keeps a credit counter
and a receiver that keeps a buffer count per VC, following the link rules of the router
chapter, and every flit carries its input port in the payload. One input, one output and one
VC are watched, chosen freely and held after reset. Traffic uses VC 0 of the request network
and VC 2 of the response network (``VC_SET``), so both networks and every per-VC path of the
RTL take part. Links go down and up at any cycle in the credit tasks, with two cycles low at
least, and stay up in the order tasks.

======================= ==============================================================
Property                Statement
======================= ==============================================================
``a_rx_room``           A flit never reaches a receiver whose buffer is full
``a_send_credit``       A sender's credits never exceed ``DEPTH``, and no credit
                        returns while it holds ``DEPTH``
``a_conserve``          With every link up, the sender's credits plus the flits of its
                        port and VC inside the router equal ``DEPTH``
``a_order``             The watched stream leaves in order, with no flit lost or
                        repeated
``a_no_phantom``        A watched flit leaves only after it was sent, once
``a_route``             It leaves on the output given by XY routing
``a_one_output``        It leaves on one output only
``a_framing``           Every output VC carries head, body and tail in packet order
``a_flags``             Head and tail bits reach the output unchanged
======================= ==============================================================

At the real depth ``MESH_VC_DEPTH`` (4) the properties are proved without a bound, by
k-induction over four steps. Induction needs every state that satisfies the properties for four
cycles to be reachable, so these tasks add four invariants that tie the router's state to the
harness. They read the router's registers by hierarchical name and are switched on with the
harness parameter ``INVARIANTS``.

======================= ==============================================================
Invariant               Statement
======================= ==============================================================
``a_inv_input``         Every input buffer holds whole packets of its port and VC in
                        arrival order, heads with their XY route, ended as the input's
                        open flag says. A recovering input owes an error tail for exactly
                        its open VCs. A connected sender's credits plus the flits of
                        its port and VC in the buffer and on their way out equal
                        ``DEPTH``, and an input that is up without a connected sender
                        is empty
``a_inv_output``        The flit in an output register belongs where XY routing or the
                        undeliverable path sends it. Credits, the flit in the register
                        and the receiver's count add up to ``DEPTH`` while the link is
                        up. An output VC is owned by exactly the input whose packet has
                        its head out and its tail in, and is dropped only while that
                        receiver has no packet open
``a_inv_marks``         Each marked flit is inside the router at most once, between its
                        sending and its arrival, and the first ahead of the second
``a_inv_links``         A connected sender implies an input that is up, a recovering
                        input is down, and no link is up before the router has woken
======================= ==============================================================

The bounded tasks at ``DEPTH`` 2 and 1 are set by the cover ``c_full_crossed``. It follows a
one-flit packet that took the last credit of its sender, so that ``DEPTH`` flits of its port
and VC were inside the router when it entered, until it leaves the router. With ``DEPTH`` 2
the cover is first reached at step 6 after reset (``router_full``), and the proofs at that
depth run to 9 cycles, which covers a packet crossing the router from a full buffer and the
two cycles after it. With ``DEPTH`` 1 the proofs run to 13 cycles, which also covers a link
that goes down while a packet is open, its error tail and the restart from full credits. With
``DEPTH`` 4 the cover is first reached at step 11 (``router_full_d4``), which shows that the
assumptions let a full buffer drain.

======================== ======= ============================ =========== =========
Task                     DEPTH   Links                        Engine      Depth
======================== ======= ============================ =========== =========
``router_credits``       2       down and up at any time      bitwuzla    9 cycles
``router_order``         2       up                           bitwuzla    9 cycles
``router_full``          2       up, cover                    btormc      step 6
``router_credits_d1``    1       down and up at any time      bitwuzla    13 cycles
``router_order_d1``      1       up                           bitwuzla    13 cycles
``router_credits_d4``    4       down and up at any time      k-induction unbounded
``router_order_d4``      4       up                           k-induction unbounded
``router_full_d4``       4       up, cover                    yices       step 11
======================== ======= ============================ =========== =========

Bounded runs at ``DEPTH`` 4 needed about a minute for 8 cycles and several times as long for
each further cycle, and the property-directed engine gave no answer within 15 minutes, which
is why the real depth is proved by induction. Both induction tasks use bitwuzla, and the
cover at ``DEPTH`` 4 uses yices (see Engines). On a copy of the RTL whose route function sends
east-bound heads west, ``router_order_d4`` fails in its base case on ``a_inv_input``.

Mesh interface
--------------

The mesh interface proof instantiates ``alp_mesh_if`` in the reduced build, with a router
model that ejects on credits and takes injected flits into buffers that return credits at
random, a cache switch whose egress requests are held until taken, home slices that hold
every request they take and answer any of them at any later cycle, and a block engine that
sends framed line writes and reports one done per head it was given. The cluster reset is a
free input, and the cache switch, the slices and the engine drop what they hold while it is
asserted. The run and its valid bit are free inputs that change only in the cycle after a
cluster reset or while there is no run, as the run register behaves, and the runs that owe
nothing are free. Three things are watched, each chosen by a free input held after the mesh
fabric's reset: one set of return fields, which at most one request-network packet with
good return parity carries, one local thread, whose egress requests carry a sequence number
in their store data that restarts at every cluster reset, and one remote thread with one
address, whose requests carry a sequence number the same way and arrive on the VC of the
thread. Payload bits that no property reads are tied to zero, and body flits are all zeros
or all ones so that error tails occur.

The proof runs as three tasks. ``mesh_if_answers`` sends only single-flit packets on the
request network, with every fault of the packet table and every refused operation, and
uses a table of four entries with two per slice (``TABLE_ENTRIES`` and ``SLICE_CAP``), so
that the table fills and a slice reaches its cap within the bound. ``mesh_if_resets`` sends
the same traffic into a table of two entries with one per slice, so that a request can be
taken, answered by its slice and held for a credit when a cluster reset comes, within its
bound. ``mesh_if_egress`` sends only local requests and outgoing line writes, with the
build's queues.

===================== ===================================================================
Property              Statement
===================== ===================================================================
``a_answer_once``     The watched packet is answered at most once, by a response or an
                      acknowledgment, across any number of cluster resets, and no answer
                      carries its return fields before it arrives
``a_table``           The slices never hold more than ``TABLE_ENTRIES`` requests, nor one
                      slice more than ``SLICE_CAP``
``a_answer_room``     Every slice answer given outside a cluster reset finds room
``a_vc``              Every injected head leaves on the VC of its kind and thread (request
                      ``id[0]``, response ``2 + id[0]``, line write 0, acknowledgment 2),
                      and every body flit on VC 0
``a_egress_order``    Requests of the watched local thread leave in the order they were
                      taken
``a_egress_phantom``  and never more of them than were taken since the last cluster reset
``a_remote_order``    Requests of the watched remote thread reach the slice in the order
                      they arrived, none twice
``a_run``             Every request and line write leaves with the run that was valid,
                      outside a cluster reset, when it was granted
``a_reset_quiet``     While the cluster is in reset, no port toward the cache switch or
                      the block engine is ready or valid
===================== ===================================================================

All tasks are bounded. In ``mesh_if_answers`` a request ejected in the first cycle after
reset is shown to its slice in the third, answered in the fourth and injected in the sixth,
and a second injection of that answer would show in the eighth. Nine cycles therefore cover
a request's whole path through the interface, a repeated answer, and a slice filled past its
cap of two. ``mesh_if_resets`` needs two more cycles, for the reset and for the error answer
that the reset would give as well, and a copy of the RTL that also fails an entry whose slice
answer is queued breaks ``a_answer_once`` there at 11 cycles and not at 10. The answers task
itself took 15 s at 9 cycles and 14.6 minutes at 11. ``mesh_if_egress`` is proved to 12
cycles, which covers both egress queues full with the VC credits spent, line writes
interleaved with requests on VC 0, and a reset that discards the queues. Longer runs are
covered by the unit testbench and the random driver only. That every table entry is also
answered at least once is checked by the unit testbench and by an assertion in the RTL,
not by the proof.

The sim folder holds a random driver for the same harness, with the build's table of eight
entries, all traffic of both tasks at once, cluster resets of one to eight cycles and spells
without a run. It repeats every property as a concurrent assertion with an implication, and
counts the cycles in which each antecedent holds.

Block engine
------------

The block engine proof reads ``alp_block_engine`` in the reduced build with the incoming line
writes tied off. The harness models the memory switch, which answers every request once within
three cycles and holds off a request for at most two, and an AXI4 fabric that answers only open
bursts, in AXI4 order per ID, with ``RLAST`` on the sixteenth beat. Commands arrive only while
the queue has room. In ``block_timeout`` the tick is a free input and every command kind runs.
In ``block_data`` there is no tick and only bank-to-AXI4 moves run, so that every write beat
carries a row of the block.

======================== ==================================================================
Property                 Statement
======================== ==================================================================
``a_done_once``          A completion comes only while a command is open
``a_open_bounded``       At most four commands are open
``a_aw_hold``            An offered AW address and ID stay until taken, also across the end
                         of a timed-out command
``a_w_hold``             An offered write beat and its ``WLAST`` stay until taken, and its
                         strobes too, unless a timeout clears them
``a_ar_hold``            An offered AR address and ID stay until taken
``a_slot_free``          A bank read goes to a buffer slot only after the first beat of the
                         slot's previous row has been taken (``block_data``)
``a_timeout_ends``       A command of kind 0 or 1 that has seen three ticks without an AXI4
                         handshake completes within 12 cycles of the third
======================== ==================================================================

Both proofs are bounded at 20 cycles. Ticks may come in every cycle, so a command reaches its
third quiet tick three cycles after its start or its last handshake, and the 12 cycles that
follow cover the longest wait of a timed-out command for its bank reads and row writes under
the memory assumptions. Twenty cycles thus reach the timeout of a command that starts in the
first five cycles after reset, with up to four addresses issued, reads in flight and a write
beat waiting in its register, and the completion that follows it. The first reuse of a buffer
slot comes with the ninth row read, about eleven cycles after the first, so ``block_data``
covers the first reuse of every slot. Owed counts that earlier timeouts raised to three, and
later reuses of a slot, lie beyond the depth and are covered by the unit testbench only.

Trace unit
----------

The trace proof reads two ``alp_trace_former`` instances, each with its own
``alp_trace_queue``, and one ``alp_trace_merge`` of two inputs, in the reduced package. The
buffer, the cluster merge and the control of ``alp_trace`` are left out. The merge's output is
taken when a free input allows, but within eight cycles, as the cluster merge takes a group's
record within its round. The harness registers the enable and the mask as the unit does and gives each former
the hold enable of the trace chapter, stall mode and enable and mask bit unregistered.

Each thread follows the rules of a real one. It issues only while its own register of the
hold is low and retires or traps only what it issued, at most four instructions past issue, at
any cycle after issue. A trap ends every younger instruction, so nothing issues with it. A
thread stops only with nothing in flight and starts only while stopped. The stall mode and the watched thread
hold from reset. The host's actions (an enable or mask change, a start or a stop) come at
least 16 cycles apart, and a new trace starts only once the queues and the merge are empty,
as the unit's stop sequence ensures. The proof chooses the events, the enable and the mask
freely within these rules.

The spacing keeps the host from filling a queue with records that no hold can stop. Without
it the loss task fails on a thread that is stopped and started in alternate cycles, each time
with a ``CLOSE`` and a ``SYNC``. The interface chapter bases the rule that stall mode loses no
record on the hold, which stops only instructions, so that case is left outside the property.

======================== ==================================================================
Property                 Statement
======================== ==================================================================
``a_no_loss``            In stall mode no former reports a lost record and none pushes more
                         records than its queue has room for (``trace_loss``)
``a_order``              The n-th record of the watched thread that leaves the merge equals
                         the n-th record its former pushed, for an n that the proof marks
                         (``trace_order``)
``a_no_phantom``         No record of the watched thread leaves the merge before its former
                         has pushed it (``trace_order``)
``c_held``               A thread is held in stall mode (``trace_reach``)
``c_tight``              The watched queue has more than four records past the hold level
                         (``trace_reach``)
``c_marked_out``         A marked record leaves the merge (``trace_reach``)
======================== ==================================================================

``trace_loss`` runs at the unit's sizes, a queue of 16 records and a hold at 12 records of
room, because the hold rule depends on them. Its property reads only counts, so the record
fields drop out of the model and 48 cycles take 61 s. That depth holds three host actions 16
cycles apart after the queues have filled, so a thread can be untraced and traced again with
its instructions in flight and its queue still full. The property-directed engine found no
answer within four minutes with these input rules. ``trace_loss`` runs in ``make formal`` with
the other proofs. ``trace_order`` uses queues of four records, the smallest the queue accepts, with the hold at
four. A former pushes up to four records a cycle, so a queue of four fills in one cycle and its
pointers wrap after two. Twelve cycles hold a reset, the first records, a full queue behind a
merge that takes nothing, and several wraps of both queues, with the marked record anywhere in
them. With ``bmc3`` each further step took about three times as long as the one before (42 s
for step 11), and bitwuzla took 237 s for 16 cycles, so ``trace_order`` is bounded at 12.
``trace_reach`` shows at the unit's sizes that a held thread, a queue filled four records past
the hold level and a marked record leaving are reached by step 14, so the loss property is not
held by a harness that cannot fill a queue.

The harness runs in simulation with a random driver
(``dv/formal/trace/sim/alp_trace_formal_sim.sv``), which adds concurrent assertions over every
record rather than a marked one. ``a_sim_order`` compares each record that leaves the merge
with the oldest record its thread pushed, and ``a_sim_no_loss`` states ``a_no_loss`` as an
implication. The second simulator runs it for 20,000 cycles on seeds 1 and 2 in drop and in
stall mode (tools/README.rst names the target). The random driver changes the mask at random times and did not reach the loss
described under Findings.

What the proofs leave out
-------------------------

* The cache switch is proved in the reduced build only. The full build has the same
  generate structure with more ports, and its grant bound scales as 6 x 9. The answer limit
  of a slice is proved at 4 and 2, and the build's 8 is covered by simulation only.
* The progress bounds of both switches and all memory switch properties are bounded proofs.
  The unbounded attempts did not converge within ten minutes. The router is proved without a
  bound at its real depth of four, and to a bound with two-entry and one-entry buffers.
* The order, uniqueness and capacity of the response path are proved without a bound on
  each return stage of the reduced build, and on the whole switch to 11 cycles only.
* The memory switch proof uses all banks good and small banks, and leaves the defect map to
  the remap proof. It does not include the RAM or the ECC path of ``alp_bank``.
* Requests and responses of the cache switch are proved in separate harnesses, so
  interactions between the two directions are not covered. Only the tags and source fields
  of the payload are checked. Other payload bits are tied to zero.
* The barrier proof covers barriers with local scope. The global OR input, the mesh tree
  (``alp_barrier_tree``), BAR_PRESET and thread stop are not covered.
* The block engine proof covers the handshakes, the row buffer's slot order, completions and
  the timeout, but not the data of a move, the owed counts at three, remote moves in detail or
  the incoming line writes. The slices are not covered by any proof. The router proof uses VCs
  0 and 2, one of each network, and the harness drives VCs 1 and 3 only in simulation. The
  mesh interface is proved only to a bound, in the reduced build, with line writes to the
  interface left to simulation, and that every accepted packet is answered at least once is
  shown by the unit testbench, not by the proof.
* The trace proof covers two threads and one merge. The record fields, the buffer, the
  cluster merge, stop mode and the enable's effect on the hold are left to the unit testbench.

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
``switch_rsp_src``            5        every proof fails on its property
``switch_rsp_dst``            5        every proof fails on its property
``mem_remap``                 4        every proof fails on its property
``mem_switch``                12       every proof fails on its property
``barrier``                   3        every proof fails on its property
``mesh_if``                   12       every proof fails on its property
``block`` (both tasks)        7        every proof fails on its property
============================= ======== =========================================

After the engines and depths were changed, ``make formal-faults`` was run again for the
proofs that changed and have faults: ``switch_req_reach``, ``switch_req_live``,
``switch_rsp``, ``switch_rsp_live``, both memory switch tasks and both mesh interface tasks.
All 34 of their faults made the proof fail on its property, in 21.7 processor minutes. The
router has no entry in the list, and the other proofs kept their engines and depths, so their
faults were not run again.

Two runs share the copy of the RTL in the build folder, so only one ``make formal`` or
``make formal-faults`` may run at a time in one build folder.

Findings
--------

Every property that was decided holds on the RTL, ``a_no_loss`` of ``trace_loss`` included.

An earlier version of the former failed ``a_no_loss`` at step 40. A thread's mask bit cleared
while its queue held 11 records, and the thread, no longer held, issued four instructions. The
mask bit was set again 17 cycles later with five entries free, and the ``SYNC`` and the records
of the four instructions in flight needed six, so the trap's ``HANDLER`` was lost. The hold rule
counted the instructions past issue only from a cycle in which the hold was low with 12 entries
free, which a thread that becomes traced does not have. The former now opens a stretch in stall
mode only once its queue has that room, and the proof holds to 48 cycles with the thread's own
register of the hold. The unit testbench showed the same loss in ``test-trace-mask``. The first
version of the unit failed the same task at step 13, where a thread went on forming records
after its mask bit cleared.

The architecture counts at most four turns of the
requester's quad port, 4 x 9 grants, before a request reaches a saturated target. When the
request is presented, the two-entry target buffer and the concentrator register can hold three
requests of other threads, and two more threads can win the concentrator before it, so five
turns of others can come first, which allows up to 6 x 2 + 5 = 17 grants to others in the
reduced build. ``switch_req_reach`` holds the bound of 6 x 3 for 24 cycles. It was proved to
20 cycles before, a depth at which the bound cannot be broken at all: with the target's round
robin stopped, the earliest trace that gives 18 grants to others ends at step 20. The
tightness of 6 x 3 is not shown by the proof. The full build scales to 6 x 9 = 54 grants,
which still meets the 64-cycle fairness target.
