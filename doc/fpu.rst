Quad FPU
========

Each quad has one FPU (``alp_fpu``) shared by its four threads. It contains a fully
pipelined unit for fused multiply-add, add, multiply, conversions and compares, an iterative
unit for floating-point divide and square root, and an iterative integer divider. It supports
IEEE 754 binary32 and binary64 with all five rounding modes, subnormal inputs and outputs,
and the five exception flags. Floating-point moves, sign injection and ``fclass`` stay in the
thread.

Ports
-----

Every port except the clock and reset is a vector with one element per thread of the quad,
and its width is given as threads × bits.

================ ========= ======= ======= ==========================================================
Port             Direction Type    Width   Meaning
================ ========= ======= ======= ==========================================================
``i_clk``        in        logic   1       Clock
``i_rst_n``      in        logic   1       Reset, synchronous, active low
``i_req_valid``  in        logic   4 × 1   The thread offers a request
``i_req``        in        freq_t  4 × 209 Operation, format, rounding mode, operands and destination
``o_req_ready``  out       logic   4 × 1   The FPU accepts the thread's request in this cycle
``o_rsp_valid``  out       logic   4 × 1   A result for the thread is available
``o_rsp``        out       frsp_t  4 × 75  Result value, flags, ``rd`` and ``rd_fp``
``i_rsp_ready``  in        logic   4 × 1   The thread's FPU result register is empty
================ ========= ======= ======= ==========================================================

``o_req_ready`` depends only on FPU state and never on ``i_req_valid`` or ``i_req``. A request
is accepted only when its result is sure to find room, so results are never dropped and the
thread never has to refuse one for lack of space. A result is transferred in a cycle with
both ``o_rsp_valid`` and ``i_rsp_ready`` high, and an offered result stays stable until it is
taken.

Operations
----------

Operands ``a``, ``b`` and ``c`` are raw 64-bit register values. A binary32 operand must be
NaN-boxed (bits 63:32 all ones), and an operand that is not is read as the canonical NaN.
Every binary32 result is NaN-boxed. ``rm`` is the resolved rounding mode (0 to 4, as in
``frm``). The thread resolves the dynamic mode before it sends the request, and the values 5
to 7 must not be sent.

============= ========================= =====================================================
``op``        Result                    Format fields
============= ========================= =====================================================
``FOP_ADD``   a + b                     ``dbl``
``FOP_SUB``   a - b                     ``dbl``
``FOP_MUL``   a * b                     ``dbl``
``FOP_MADD``  a * b + c                 ``dbl``
``FOP_MSUB``  a * b - c                 ``dbl``
``FOP_NMSUB`` -(a * b) + c              ``dbl``
``FOP_NMADD`` -(a * b) - c              ``dbl``
``FOP_MIN``   minimum of a and b        ``dbl``
``FOP_MAX``   maximum of a and b        ``dbl``
``FOP_EQ``    1 if a = b, else 0        ``dbl`` gives the source format
``FOP_LT``    1 if a < b, else 0        ``dbl`` gives the source format
``FOP_LE``    1 if a <= b, else 0       ``dbl`` gives the source format
``FOP_F2F``   a converted               ``dbl`` gives the result format, the source is the other one
``FOP_F2I``   a rounded to an integer   ``dbl`` gives the source format, ``ifmt`` the result
``FOP_I2F``   integer a converted       ``dbl`` gives the result format, ``ifmt`` the source
``FOP_DIV``   a / b                     ``dbl``
``FOP_SQRT``  square root of a          ``dbl``
``FOP_IDIV``  signed quotient a / b     ``ifmt`` W or WU selects 32 bits, otherwise 64
``FOP_IDIVU`` unsigned quotient         as ``FOP_IDIV``
``FOP_IREM``  signed remainder          as ``FOP_IDIV``
``FOP_IREMU`` unsigned remainder        as ``FOP_IDIV``
============= ========================= =====================================================

Issue
-----

Each thread has one request slot, which accepts a request when it is empty or is being
emptied in the same cycle. A slot holding a pipe operation competes for the pipe, which takes
one operation a cycle from the slots in round-robin order. A slot holding a divide or square
root moves to the thread's wait register as soon as that is empty, so that later pipe
operations of the thread are not held behind it. The FP divide unit and the integer divider
each take the next operation from the wait registers in round-robin order whenever they are
idle. In every case a waiting thread sees at most three grants to other threads before its
own.

Each thread has a credit count of its results in flight, from acceptance until the thread
takes the result. A thread's requests are refused while it has nine results in flight. Its
response buffer holds nine results, so every finished result has room. Nine covers the pipe
latency and the cycle in which a credit returns. The thread's own FPU result register
(Thread and quad, FPU interface) takes a result only while it is empty, so a thread takes a
result at most every other cycle. One thread alone therefore issues pipe operations at most
every other cycle, and two threads together fill the pipe.

A finished result is first written into a result register of its thread and moves into the
thread's response buffer in the next cycle. While the buffer is empty, the thread is offered
the result from that register, and a result that the thread takes there never enters the
buffer. The register keeps the rounding logic from driving every buffer entry, and adds no
latency.

The pipe returns a thread's results in request order. Results of the iterative units can
overtake or fall behind the thread's pipe results, and the destination in every result tells
them apart. A thread must not have two operations with the same destination in flight, which
its scoreboard already guarantees.

Pipeline
--------

The pipe has seven stages. Every operation takes the same path, so a result leaves the pipe
seven cycles after issue.

===== ==============================================================================
Stage Work
===== ==============================================================================
I     Round-robin issue, operand unpacking, subnormal normalization, special values,
      compares, min and max, integer operand magnitude
M     Sixteen 16 x 16 partial products, addend alignment, F2I shift
T     Carry-save tree of the products and the aligned addend, F2I rounding decision
A     Carry-propagate add of the 163-bit sum in six segments, the low one also of its
      inverses and the others each with and without a carry in, the carry into each
      segment, F2I rounding increment, negation and limit check
L     Sum and its negation chosen segment by segment, leading-zero counts of both, F2I
      result into the bypass field
N     Normalizing shift, stopped at the subnormal boundary
R     Rounding, overflow and underflow, result select, write into the result register
===== ==============================================================================

Add, subtract and F2F use the multiply-add datapath with a multiplier of 1.0. I2F places the
integer magnitude in the addend position with a zero product.

The sum of stage T's carry-save pair is split over stages A and L, so that no stage adds or
negates across the whole field in one cycle. The +1 of an effective subtraction without
sticky bits is registered at the end of stage T as bit 0 of the carry vector, which the tree
always leaves at zero, so the low segment has no carry in. Stage A adds the pair in six
segments, the low one of 28 bits and five of 27 bits. It registers the low segment of the sum,
every other segment with and without a carry in, and the low segment of the negated sum. The
negated low segment is the sum of the inverted low segments of the pair and a carry in, with
bit 0 of the inverted carry vector forced to 1. A negative sum only comes from an effective
subtraction without sticky bits, whose +1 is set, so this is exactly the low segment of the
negation. Stage A also resolves the carry into each segment from the carries out of the
segments below, once for the sum and once for its negation, and registers both. A segment of
the sum carries out as its candidate with carry in does when it receives a carry, and as the
candidate without otherwise. A segment of the negation is the inverted candidate without
carry in when the negated segments below carry out, and the inverted candidate with carry in
otherwise, and it carries out exactly when the candidate that it inverts does not. Stage L
then only selects. It counts the leading zeros of both the
sum and its negation, and the sign of the sum selects the count and the magnitude, so that the
sign does not drive the 162 selects in front of the count.

The negation is formed in stage A rather than kept as a one's complement with the +1 folded
into the rounding increment, because the one's complement of a negative sum whose magnitude
is a power of two has one more leading zero than that magnitude, so stage N would need a
correction of its shift and of the sticky bits below it. The extra adder of the low segment
runs beside the other adders and adds no logic to the path of that stage.

Latency
-------

Latency is counted from the cycle in which the request is accepted to the first cycle in
which its result is offered, without contention.

================================ ==========================================================
Operation                        Cycles
================================ ==========================================================
Every pipe operation             8
FP divide, binary32 / binary64   34 / 63
Square root, binary32 / binary64 33 / 62
Integer divide and remainder     9 plus the number of significant bits of the dividend's
                                 magnitude, at most 41 for W forms and 73 otherwise, and 7
                                 for a zero dividend
================================ ==========================================================

Divides with a NaN, infinite or zero operand and square roots of such values or of negative
numbers finish in 5 cycles, and an integer divide by zero takes 6 cycles whatever the
dividend. The integer divider skips the leading zeros of the dividend, so that small dividends
finish early.

Both iterative units produce one quotient bit a cycle. The floating-point unit uses a single
add or subtract per step and keeps the minuend and subtrahend of the next step in registers,
so that the choice between divide and square root is made as they are loaded.

The integer divider is a radix-2 SRT divider whose partial remainder is kept as a sum and a
carry, so that a step holds no carry chain. The divisor is shifted left by its leading zeros
and the partial remainder by the same amount, and the quotient digit (-1, 0 or 1) is chosen
from the sum of the top four bits of the two halves. Each step shifts in the next dividend
bit at the position of the divisor's lowest bit. The quotient is converted on the fly into
three registers that hold it, less one and plus one, and a negative quotient is built from
the negated digits. After the last step, two cycles add the halves of the final remainder,
split at bit 34, both as they are and with the divisor added, and negate both for a negative
dividend. The sign of the final partial remainder selects the restored remainder and the
quotient less or plus one, and the last cycle shifts the remainder back and selects the
result.

When a pipe result and an iterative result for the same thread finish in one cycle, the
iterative result waits in the unit's result register, and the unit starts no new operation
until the result has left. If every pipe stage then holds that thread's operations and no
other thread is requesting, the thread's pipe issue is held for one cycle to open a write
slot. A divide or square root result waits at most 7 cycles. An integer result may also wait
behind a divide result of the same thread, so it waits at most 15.

Result rules
------------

The FPU follows the RISC-V F and D extensions:

- Every NaN result is the canonical NaN (``0x7FF8000000000000``, or
  ``0xFFFFFFFF7FC00000`` for binary32). The payload of an input NaN is never propagated.
- Tininess is detected after rounding. Underflow is raised only for an inexact tiny result.
- Overflow returns infinity or the largest finite number by the rounding mode and raises
  overflow and inexact.
- An exact zero sum of operands of opposite sign is +0, or -0 when rounding down.
- A fused multiply-add raises invalid for infinity times zero even when the addend is a quiet
  NaN.
- ``FOP_MIN`` and ``FOP_MAX`` order -0 below +0. When one operand is a NaN the other is
  returned, and when both are, the canonical NaN. A signaling NaN raises invalid.
- ``FOP_EQ`` raises invalid only for a signaling NaN, ``FOP_LT`` and ``FOP_LE`` for any NaN.
  Every compare with a NaN returns 0.
- ``FOP_F2I`` saturates as the table below gives and then raises only invalid. Otherwise it
  raises inexact when the value was not an integer. A negative value that rounds to 0 gives
  0 for the unsigned formats without invalid. W and WU results are sign-extended from 32 bits.

========== =============================== ============================
``ifmt``   NaN or too large a positive     Too large a negative
========== =============================== ============================
W          ``0x000000007FFFFFFF``          ``0xFFFFFFFF80000000``
WU         ``0xFFFFFFFFFFFFFFFF``          0
L          ``0x7FFFFFFFFFFFFFFF``          ``0x8000000000000000``
LU         ``0xFFFFFFFFFFFFFFFF``          0
========== =============================== ============================

The integer divider returns all ones for a quotient by zero and the dividend for a remainder
by zero. The signed overflow case (the most negative value divided by -1) returns the dividend
as quotient and 0 as remainder. W forms operate on bits 31:0 of the operands and sign-extend
the 32-bit result. Integer operations raise no flags.

Timing
------

At 2.5 ns the FPU alone meets the clock by 56 ps in synthesis (``make synth-unit
UNIT=alp_fpu``, commit db35f8b), and its latest path is a step of the integer divider
(``u_idiv.carry_r`` to ``u_idiv.remainder_r``). The quad with its FPU meets the clock by
47 ps (``make synth-unit UNIT=alp_quad``), and its latest path is the middle part of stage A
with its carry in (``u_fpu.u_pipe.carry_3_r`` to ``u_fpu.u_pipe.mid_one_carry_4_r``). The
reduced cluster meets the clock by 55 ps (``make synth-reduced``), and no FPU path is among
its latest. The full cluster (``make synth``) has not been run on this RTL.

On commit 2714110, with the subtraction's +1 as a carry in of the low part and the F2I
negation and limit check in stage L, the same runs gave +68 ps (FPU, on the middle part of
stage A), +63 ps (quad) and -82 ps (reduced cluster, on the carry out of the low part,
``u_fpu.u_pipe.sum_3_r`` to ``u_fpu.u_pipe.low_carry_4_r``), and the full cluster missed by
153 ps on the F2I result (``u_f2i.rounded_r`` to ``u_pipe.ctl_5_r``). With the add split in
two halves the FPU and quad runs gave +75 ps and +77 ps, and the full cluster missed by
196 ps on the upper half.

With the add in six segments and the carries resolved in stage A (commit 73b9317), the FPU
meets the clock by 69 ps (``make synth-unit UNIT=alp_fpu``), on stage L
(``u_pipe.carry_4_r`` to ``u_pipe.lead_zeros_5_r``), and the quad by 60 ps (``make
synth-unit UNIT=alp_quad``), on a thread's fetch request at its border. Stages A and L are no
longer the latest paths of the full cluster, which misses the clock by 131 ps (``make
synth``) on the FPU's operands from the issue slots into stage I (``u_fpu.u_issue.slot_r`` to
``u_fpu.u_pipe.x_1_r``), the normalization of a subnormal operand. With the three-part add
the full cluster had missed by 126 and 137 ps on stage A (commits 2230f8e and efd0e8b).

Reset
-----

Reset clears every slot, wait register, credit, pipe stage, iterative unit, result register
and response buffer, and the results of accepted operations are lost. ``o_req_ready`` and
``o_rsp_valid`` are low during reset and in the first cycle after it.

Verification
------------

``make test-fpu`` runs the unit testbench ``dv/units/fpu/alp_fpu_tb.sv``. The script
``dv/units/fpu/gen_vectors.py`` first writes about 200,000 vectors into the build folder, each
with the result and flags that SoftFloat (``softfloatpy``, RISC-V specialization, tininess
after rounding) gives, and with integer divide results computed in Python from the RISC-V
rules. The operands mix random values with zeros, subnormals, infinities, quiet and signaling
NaNs, the largest and smallest normals, sparse significands that produce ties, sums and
products aimed at the subnormal boundary, addends that cancel the product, improperly boxed
binary32 values, integer extremes, and negative 64-bit quotients and remainders whose low word
is zero (so that a carry of the divider's final add runs through the low word), in every
rounding mode. Further integer divides are drawn until each width and signedness has cases
whose last quotient digit is -1, 0 and 1, whose final partial remainder is restored, and whose
restored remainder is zero. The script finds them with its own model of the digit selection,
and their expected results come from the RISC-V rules as for the others.

All four threads issue at once with random request and drain rates, and the testbench checks
every result, the pipe order per thread, that every accepted operation returns exactly once,
that no thread sees more than three grants to others while it waits, the shortest pipe latency
of 8 cycles and a pipe throughput of one operation a cycle. A reset in mid-traffic checks that
both ports are idle during reset and that a request offered in the first cycle after it
completes. The run prints pass and fail counts for each operation and format.
