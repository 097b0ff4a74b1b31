bv_fdiv divide and square-root unit
===================================

bv_fdiv executes ``vfdiv.vv``, ``vfdiv.vf``, ``vfrdiv.vf`` and ``vfsqrt.v`` in
FP16, FP32 and FP64. Each of the four 64-bit lanes has one radix-2
digit-recurrence divider that computes one element at a time, so a lane holds
one FP64, two FP32 or four FP16 elements of a slice and works through them in
turn. Every rounding mode, subnormal inputs and outputs, the canonical NaN and
the flags NV, DZ, OF, UF and NX are handled in hardware. UF follows the rule of
tininess after rounding. The hardware tests the quotient before rounding, which
gives the same flags here, because a quotient of two p-bit significands never
lies within one rounding step below the smallest normal number and a square root
is never tiny. For example the FP16 quotients closest to 2^-14 from below are
2^-14 * (1 - 2^-11) and further, never in the interval where a rounding up would
reach 2^-14. The testbench therefore cannot tell the two rules apart.

Operation
---------

A launched micro-op enters a two-entry queue. Two requesters (vs1, vs2) read
its source slices in order under ``seq_rdp_ok`` into two-slice queues, with the
v0 bits fetched beside vs2. The queue and its requesters are the shared
``bv_uop_queue``.

A step covers one destination slice. It applies vstart, vl and v0, selects the
operands and starts the four lanes together. ``vfdiv`` divides vs2 by vs1 or by
the scalar, ``vfrdiv`` divides the scalar by vs2, and ``vfsqrt`` takes vs2. A
scalar that is not NaN-boxed for its SEW reads as the canonical NaN. A lane
skips its inactive elements, so a masked-off element costs no cycles. When all
four lanes are done, the slice enters a two-entry write buffer with byte enables
for the active elements only, so tails and masked-off elements stay undisturbed.
The next step starts in the same cycle.

Each element passes these states in its lane's divider:

==========  ===================================================================
state       work
==========  ===================================================================
start       operands latched
unpack      field split, class, leading-zero count, subnormal normalization
setup       special operands, result exponent, denormalization amount,
            remainder and divisor or radicand loaded
iterate     one result bit a cycle, p + 1 cycles (12, 25 or 54)
shift       right shift of a tiny quotient with sticky, unbounded-exponent
            rounding check for tininess
round       rounding increment, overflow, pack and flags
==========  ===================================================================

Division first doubles the dividend when its significand is below the divisor,
so the quotient lies in [1, 2). It then subtracts the divisor from the
remainder for each bit. Square root makes the exponent even by doubling the
radicand, shifts two radicand bits into the remainder for each bit and
subtracts 4Q + 1. Both share one subtractor of p + 4 bits (57 bits with FP64).
The last result bit is the round bit, and a nonzero final remainder is the
sticky bit.

An element takes p + 5 cycles, which gives about 58 cycles a slice for FP64 and
FP32 and 64 for FP16 when every element is active. The testbench measures a
stream of four dependent LMUL 8 micro-ops (64 slices, one of them masked) at
3,359 cycles for FP64, 2,939 for FP32 and 3,237 for FP16, under random
permission, grant and launch delays.

Special values
--------------

===========================  ============================  ==========
operands                     result                        flags
===========================  ============================  ==========
any NaN                      canonical NaN                 NV if sNaN
0 / 0, inf / inf             canonical NaN                 NV
finite nonzero / 0           infinity, sign of the XOR     DZ
inf / finite                 infinity, sign of the XOR
0 / nonzero, finite / inf    zero, sign of the XOR
sqrt of -0 or +0             the same zero
sqrt of negative, -inf       canonical NaN                 NV
sqrt of +inf                 +inf
===========================  ============================  ==========

Completion and broadcasts
-------------------------

A read broadcast is sent when neither requester will read that slice again,
and v0 is released when the vs2 requester finishes. A write broadcast follows
each granted write. The completion carries the fflags ORed over the active
elements of the micro-op and follows the broadcast of its last write, so
micro-ops complete in launch order.

Build options
-------------

Without FP64 the datapath shrinks to 24-bit significands and a 28-bit
subtractor. Without FP16 the FP16 field handling is not generated. bv_disp
answers the removed formats as illegal instructions.

Ports
-----

The ports are those of the unit table in the interface specification, with the
requester order vs1, vs2. ``rtl/fdiv/bv_fdiv_chk.sv`` is bound to every
instance and checks the handshakes, the read and write permissions, quiet
outputs in reset and one completion per micro-op in launch order.

Verification
------------

``make -f dv/fdiv/fdiv.mk test-fdiv`` builds the testbench for the default
build and the builds without FP64 and without FP16. ``dv/fdiv/gen_fdiv_vectors.py``
draws groups of micro-ops and computes the expected register file and fflags
with softfloat. The groups cover every pair of 34 special values (zeros,
infinities, quiet and signalling NaNs, subnormals, the normal range limits and
values near one) in every rounding mode, square roots of the same values,
quotients on both sides of the normal range boundary, random operands with
masks, vstart and tails in all forms, NaN-boxing of the scalar, vl and vstart
edges, a mask written by an older micro-op, a reset in mid-traffic and the
LMUL 8 stream. Every divide and square-root line of the shared FP tables in
``dv/tests/cases/fp`` also runs as a one-element micro-op, so its flags are
checked alone, and the generator stops if a table line disagrees with
softfloat. The testbench drives the
unit through its real ports with random permission delays, bank conflicts,
write grants and launch gaps. It checks every register-file slice, every
permission (including v0 for the mask), each slice written at most once, the broadcasts and the fflags of
each completion.

The register file, the sequencer permissions and the launch come from
``dv/common/bv_tb_unit_env.sv``, which the testbenches of bv_fma, bv_ialu, bv_imul,
bv_fdiv, bv_dot and bv_perm share. It checks every read and write against its permission (v0
included), that reads stay in the micro-op's read set and never follow its read
broadcast, that each slice of the write set is written once, that broadcasts name
pending slices, and the order, status and broadcasts of every completion.

Timing
------

``make synth-bv_fdiv`` synthesizes the unit alone at 2.5 ns and times it at the slow
corner before placement, on data paths only. Its synthesis step gives these figures
for the RTL of commit 00ba6e1:

==========================  ==================  ==================
block                       cells               worst slack (ps)
==========================  ==================  ==================
whole unit                  56,574              759.3
one lane                    8,653 to 8,687      1,452.9
micro-op queue              14,358              820.9
write buffer                4,968               1,233.2
==========================  ==================  ==================

The standard-cell area is 7,149 square micrometres. The worst path runs from the
``seq_rd_ok`` input through a read requester of the queue to the ``fdiv_rd_valid``
output and carries both 625 ps port budgets. The recurrence keeps more than 1.4 ns,
so no path is below the 500 ps that we keep for wires after placement, and the
latency stays as it is. The unit has not been placed or routed.
