Barrier
=======

Every thread has the 8-bit CSR ``mbar``. Barrier ``k`` owns bits ``2k`` and ``2k+1``, which take
turns as its current and next phase bit. ``alp_barrier`` ORs the ``mbar`` values of the enabled
threads and returns to each thread a held view of that OR, which is what a read of ``mbar``
returns.

OR tree
-------

The OR is built in two registered levels: one per quad over its four threads, then one over the
quads. Threads of disabled quads (``o_thread_enable`` of the control block) are left out. The
cluster OR therefore reflects the ``mbar`` values of two cycles earlier. Counting the cycle of the
CSR write, a release is visible to every thread's read three cycles after the last arrival.

The BAR_SCOPE bit of barrier ``k`` selects, for its two bits, either the cluster OR or the global
OR of the mesh tree.

Mesh tree
---------

``alp_barrier_tree`` connects the clusters of the mesh over the ``bar_up``, ``bar_down`` and
``bar_link_up`` wires. Only the bits of barriers whose BAR_SCOPE bit is set enter the tree. The
reduction runs west along each row and then north along column 0 to the cluster at (0,0), which
returns the result south along column 0 and east along every row. Every hop has one register,
so a node (x, y) and its farthest peer in a W x H mesh see each other's change after
2 x ((W - 1) + (H - 1)) + 2 cycles of the tree, 6 in a 2 x 2 mesh. Adding the three cycles of
the cluster OR, a global release reaches every thread of a 2 x 2 mesh 9 cycles after the last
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

The tree runs on the fabric reset (``i_axi_rst_n``) and not on the cluster reset, so a cluster
in reset keeps forwarding its neighbors' values. A node raises ``o_bar_link_up`` 16 cycles after
the fabric reset, enough for a 4 x 4 mesh to refill. An input whose link is down holds the last
value received on it.

When the cluster resets after it has been running, the tree freezes the cluster's own
contribution at its last value before the reset. A cluster that had not arrived therefore keeps
the barrier closed, and one that had arrived does not reopen it. The contribution follows the
cluster again four cycles after the next BAR_PRESET write, when the preset values have reached
the cluster OR. Software must therefore preset ``mbar`` to the current global phase after a
cluster reset before the cluster takes part in a global barrier again. The reset at power-up
freezes nothing.

Held view
---------

The rule for a read of ``mbar`` is given in the interface chapter, section Custom CSRs. The OR
is only looked at from the cycle after the fall of the thread's bit. In that cycle the OR still
contains the thread's own 1 from two cycles earlier, so the view cannot clear on a value that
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

Verification
------------

``make test-barrier`` runs ``dv/units/barrier`` on the full configuration. It checks that every
bit reads 0 after reset, that release appears exactly two cycles after the last ``mbar`` change
(three after the write) for each barrier, the two-phase protocol over many rounds with all
threads, with one thread that polls only every 37 cycles and with one quad disabled (no thread
passes round ``n`` before every enabled thread has arrived at it, and every thread completes
every round), and the scope selection and hold of a global bit against a driven global OR.
``dv/units/barrier/alp_barrier_tree_tb.sv`` connects a 3 x 3 mesh of tree nodes and checks
link-up after the refill, the latency from every node, random patterns with random scopes, the
frozen contribution of a cluster reset before it arrived and its release after BAR_PRESET,
forwarding through a cluster in reset, and the hold of a down link.
