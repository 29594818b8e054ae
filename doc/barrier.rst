Barrier
=======

Every thread has the 8-bit CSR ``mbar``. Barrier ``k`` owns bits ``2k`` and ``2k+1``, which take
turns as its current and next phase bit. ``alp_barrier`` ORs the ``mbar`` values of the enabled
threads and returns to each thread a held view of that OR, which is what a read of ``mbar``
returns.

OR tree
-------

The OR over the 32 threads' ``mbar`` registers is built in one registered level. Threads of
disabled quads (``o_thread_enable`` of the control block) are left out. The cluster OR therefore
reflects the ``mbar`` values of one cycle earlier. Counting the cycle of the CSR write, a release
is visible to every thread's read two cycles after the last arrival. The OR is a few gates deep,
and its inputs come straight from the threads' flops, so the single level meets the clock with
the wires across the cluster.

The BAR_SCOPE bit of barrier ``k`` selects, for its two bits, either the cluster OR or the global
OR of the mesh tree.

Mesh tree
---------

``alp_barrier_tree`` connects the clusters of the mesh over the ``bar_up``, ``bar_down`` and
``bar_link_up`` wires. Only the bits of barriers whose BAR_SCOPE bit is set enter the tree. The
reduction runs west along each row and then north along column 0 to the cluster at (0,0), which
returns the result south along column 0 and east along every row. Every hop has one register,
so a node (x, y) and its farthest peer in a W x H mesh see each other's change after
2 x ((W - 1) + (H - 1)) + 2 cycles of the tree, 6 in a 2 x 2 mesh. Adding the two cycles of
the cluster OR, a global release reaches every thread of a 2 x 2 mesh 8 cycles after the last
write.

=================  ==============  =====================================================
Wire               Direction       Use
=================  ==============  =====================================================
``bar_up``         W, or N in      Partial OR toward the root
                   column 0
``bar_down``       E, and S in     Global OR away from the root
                   column 0
``bar_link_up``    all             The sender's registers hold live values
=================  ==============  =====================================================

The tree's registers (the held inputs, the up and down registers, the frozen contribution, the
join and fill counts and link-up) are reset only in a cycle in which both the fabric reset
(``i_axi_rst_n``) and the cluster reset leaf are asserted, as at power-up. A cluster in reset
therefore keeps forwarding its neighbors' values, and a fabric reset alone changes neither any
node's view of the global OR nor a frozen contribution, so it never releases a barrier early. A
node raises ``o_bar_link_up`` 16 cycles after a reset of both, enough for a 4 x 4 mesh to refill.
An input whose link is down holds the last value received on it. The barrier itself runs on the
cluster reset alone.

When the cluster resets after it has been running, the tree freezes the cluster's own
contribution at its last value before the reset. A cluster that had not arrived therefore keeps
the barrier closed, and one that had arrived does not reopen it. The contribution follows the
cluster again four cycles after the next BAR_PRESET write, when the preset values have reached
the cluster OR. Software must therefore preset ``mbar`` to the current global phase after a
cluster reset before the cluster takes part in a global barrier again. The reset at power-up
freezes nothing.

Restart after a cluster reset
-----------------------------

No register shows the global phase, so after a cluster resets inside a running mesh, global
barriers restart from software. The host stops the participating threads of every cluster,
presets ``mbar`` of every cluster through ``BAR_PRESET``, and starts threads only when every
preset is written. Every participant then starts again from the phase of the preset, and no
contribution of the old run is left in the tree. The reset cluster gets its ``BAR_SCOPE``
written again before its preset, because the cluster reset clears it.

A preset reaches the cluster OR four cycles after its write and every other cluster one tree
latency later, 10 cycles in a 2 x 2 mesh. A started thread fetches its code and runs its
start-up before its first arrival, which takes far longer, so a start that follows the last
preset response sees every preset.

Held view
---------

The rule for a read of ``mbar`` is given in the interface chapter, section Custom CSRs. The OR
is only looked at from the cycle after the fall of the thread's bit. From that cycle on, the
cluster OR holds values of the fall cycle or later, so the view cannot clear on a value that
predates the write. For a global barrier the own 1 is in the global OR as well, because the
thread set it in the same write as an earlier arrival whose release it has already seen.

The view lets a thread that is stalled or in a trap during the few cycles of a release still see
it, although faster threads may already have set the bit again for their next arrival.

Protocol
--------

A barrier is used in two phases. Software presets the current bit of barrier ``k`` to 1 in every
participant. To arrive, a thread clears the current bit and sets the next bit in one CSR write,
then polls the view of the current bit until it reads 0. The next arrival swaps the roles of
the two bits.

Release is measured from the retirement of the last arrival's write to the first retired read
of every participant that shows the release. It is the two cycles above plus the longest run of
cycles in which a polling thread retires no read. The test runtime's loop (``alp_barrier``)
places the arrival write and the loop in one aligned 32-byte block: the write, four reads, the
test of the third read and the backward branch, followed by one word of the code after the
loop. The loop is therefore in the prefetch buffer before the write retires and never waits
for the I-cache, which eight threads share. The branch must not end the block, because fetch
would then move on to the next block while the branch waits in ID, and the prefetch that
follows would evict the loop on its first turn. Each turn takes seven cycles, of which three
retire no read (the test, the branch and the bubble of the taken branch), so the release takes
at most 5 cycles. The test takes the third read because the fourth is still in EX, which would
stall the test one cycle.

============================================== ======== ==========================================
Release, 32 threads                            Cycles   Make target
============================================== ======== ==========================================
Barrier unit, last ``mbar`` change to the view 1        ``make test-barrier``
Cluster, worst episode (target at most 6)      5        ``make top-barrier top-stream``
Cluster, earliest thread in an episode         2        ``make top-barrier top-stream``
============================================== ======== ==========================================

Verification
------------

``make test-barrier`` runs ``dv/units/barrier`` on the full configuration. It checks that every
bit reads 0 after reset, that release appears exactly one cycle after the last ``mbar`` change
(two after the write) for each barrier, the two-phase protocol over many rounds with all
threads, with one thread that polls only every 37 cycles and with one quad disabled (no thread
passes round ``n`` before every enabled thread has arrived at it, and every thread completes
every round), and the scope selection and hold of a global bit against a driven global OR.
``dv/units/barrier/alp_barrier_tree_tb.sv`` connects a 3 x 3 mesh of tree nodes and checks
link-up after the refill, the latency from every node, random patterns with random scopes, the
frozen contribution of a cluster reset before it arrived and its release after BAR_PRESET,
forwarding through a cluster in reset, and the hold of a down link. A fabric reset alone of one
to three cycles, during a waiting barrier and after a freeze, changes no node's view and keeps
link-up high, and a reset of both clears every node, frozen or not, and refills the links.
