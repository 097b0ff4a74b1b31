bv_fma floating-point unit
==========================

bv_fma executes the RVV 1.0 floating-point arithmetic, compare, sign-injection,
classify, merge and conversion instructions in FP16, FP32 and FP64. It streams
one 256-bit slice a cycle, which is 4 FP64, 8 FP32 or 16 FP16 fused multiply-adds.
Each of the four 64-bit lanes holds four slots: slot 0 handles every format up to
FP64 and 64-bit integers, slot 1 up to FP32, and slots 2 and 3 FP16 only. Slots 2
and 3 are not generated without FP16, and slot 0 shrinks to 32 bits without FP64.

Operation
---------

A launched micro-op enters a two-entry queue (``bv_uop_queue``). Three requesters (vs1, vs2, vd)
walk its source slices in order and request each one only when ``seq_rdp_ok``
allows it, with the v0 mask bits fetched beside vs2. Each requester has its own
six-slice queue. That is enough for the three operands of ``vfmacc.vv`` on aligned
groups to drift two slices apart after their first bank conflict and then stream
without conflicts.

The issue stage takes one step a cycle. A step covers the elements of one
destination slice, or of one wide source slice for narrowing instructions. It
applies vstart, vl and v0, routes half a source slice to double-width containers
for widening instructions, replaces vs1 by the scalar for ``.vf`` forms and
loads the lane operand registers. A scalar that is not NaN-boxed for its SEW
reads as the canonical NaN.

Every operation takes five stages after the operand register:

========  ==================================================================
stage     work
========  ==================================================================
1         unpack, exponent and alignment amount, radix-4 Booth partial
          products reduced to four rows, min/max, sign injection, class,
          compares
2         last two levels of the product tree and its carry-propagate add,
          addend alignment with sticky
3         add or magnitude subtract
4         leading-zero count and normalize, capped at the format minimum
5         round, pack, overflow and integer saturation, special values
========  ==================================================================

The addend is aligned in a frame of ``3 * 53 + 5`` bits for FP64, with the product
in the middle, room for the addend above it and three bits below it, and shifted
right by the exponent difference. The three low bits matter when a multiplicand is
subnormal, because the unit does not normalize subnormal operands. The product's top
bit can then sit up to 52 places lower, and after a one-bit cancellation the
result still needs a guard and a round bit above the sticky bit. Its sticky bit is taken
from the unshifted significand, masking the bits that the shift moves below the
frame. A subnormal addend is not normalized, so its upper bits can be zero while
its set bits fall below the shifter's low end, and only the mask keeps them. For
example ``vfmsac.vv`` at SEW 64 under RDN with the product near -2^-878 and the
addend 0x0000001500000014 rounds the result's magnitude up by one unit through
that sticky bit alone.

The add forms multiply by one, and conversions enter as an addend with no
product, so the rounder is shared by every operation. Tininess is detected after
rounding. NaN results are the canonical NaN.

When the addend's exponent lies above the frame top, the product is reduced to a
sticky bit. That is only safe while the addend is in the result format, or in the
format of a product multiplied by one, because a subnormal addend of a narrower
format has its leading one far below its exponent. ``vfwadd.wv`` and ``vfwsub.wv``
(and their ``.wf`` forms) therefore take the wide ``vs2`` as the addend and
multiply the narrow ``vs1`` by one. For example, at SEW 16 under RUP the narrow
0x000f plus the wide 0xaac9e69b gives 0x356ffffa. With the operands the other
way round the wide operand would be lost to the sticky bit, giving 0x35700000.
The checker asserts this format rule on every launched micro-op.

Results pass one of three paths into an eight-entry write buffer: whole slices
directly, narrowing results through an assembly register that writes each
destination slice once, and compare bits into a mask that is merged with the
old destination (read through the vd requester) and written at the end of the
micro-op. An issue step reserves a buffer place, so the lanes never stall and a
write that waits for ``seq_wrp_ok`` or loses arbitration is kept.

A read broadcast is sent when no requester of the micro-op will read that slice
again, and v0 is released when the vs2 requester finishes. A write broadcast
follows each granted write, and the completion with the ORed fflags of the
active elements follows the broadcast of the last write.

Ports
-----

The ports are those of the unit table in the interface specification, with the
requester order vs1, vs2, vd.

Verification
------------

``make -f dv/fma/fma.mk test-fma`` builds the testbench for the default build and
the builds without FP64 and without FP16. ``dv/fma/gen_fma_vectors.py`` draws
groups of micro-ops with special values, subnormals, near-cancelling addends,
every rounding mode, masks, vstart and tails, and computes the expected register
file and fflags with softfloat. The testbench drives the unit through the
micro-op, register-file and permission ports with random grant and permission
delays, bank conflicts and launch gaps, and checks every completion and the
final register file. It also checks the read broadcasts: each one names slices that
the micro-op had still to read, and a micro-op completes only after all of its read
slices are broadcast. One directed group starts ``vs1`` of three micro-ops in its
second slice (vstart above zero) while the register below ``vs1`` is read as ``vs2``
or ``vd``, so a wrong first ``vs1`` slice would hold back that slice's broadcast.
Further directed groups put the addend 1 to 200 exponents below the product, often
subnormal and mostly with an exact product, for every fused form and for ``vfadd``
and ``vfsub``, in every rounding mode and format, with the ``vfmsac.vv`` element
above as the first group. Two more groups run ``vfwadd.wv`` and ``vfwsub.wv`` at
SEW 16 and 32 under RUP with a subnormal ``vs1`` just above a small wide ``vs2``,
in every slot, starting with the SEW 16 element above.
A chain of 24 dependent ``vfmacc.vv`` at LMUL 8 and SEW 32 must sustain 0.9 slices
a cycle from the first launch to the last completion (7.2 FP32 FMAs a cycle). It
measures 0.960 (384 slices in 400 cycles).

The register file, the sequencer permissions and the launch come from
``dv/common/bv_tb_unit_env.sv``, which the testbenches of bv_fma, bv_ialu, bv_imul,
bv_fdiv, bv_dot and bv_perm share. It checks every read and write against its permission (v0
included), that reads stay in the micro-op's read set and never follow its read
broadcast, that each slice of the write set is written once, that broadcasts name
pending slices, and the order, status and broadcasts of every completion.

Timing
------

Stage 1 recodes the multiplier significand in radix-4 Booth digits, 27 partial
products for FP64, and reduces them with full adders (one Verilog level per
``bv_fma_csa`` instance) from 28 rows to four, which are registered. Stage 2 takes
the four rows to a sum and a carry row in two more levels and adds them, beside the
addend alignment. Each negative partial product is inverted, its +1 goes into a
constant row, and its sign extension is replaced by an inverted sign bit on the row
and a constant, so every row stays as wide as its own bits. The exponent room
(frame top minus the format minimum) is formed for both candidates of the frame top,
the product and the addend exponent, and the alignment compare only picks one.

``make synth-bv_fma_slot`` synthesizes one FP64 slot (``bv_fma_slot``, 36,116 cells)
at 2.5 ns and times it at the slow corner before placement, with a quarter-period
budget on every port. Its worst setup slack is 607.9 ps, from the control input
``slot_ctl_s0`` (the operand format) into the stage 1 tree rows, with no negative
slack. About 480 ps of that path is a chain of buffers on the format bit, which
selects the fields of both multiplicands. In the unit that input comes from a
register of the lane rather than a port with a quarter-period budget, but it also
drives all sixteen slots, so its buffer tree takes part of that margin.

We timed the same netlist per register group with OpenSTA, outside the make
targets, to see the margin of each stage:

=====  ======================================  ===========
stage  worst path into                         slack (ps)
=====  ======================================  ===========
1      ``rows_s1`` (multiplier tree rows)      607.9
1      ``room_s1`` (exponent room)             656.7
2      ``prod_s2`` (product)                   1,648.5
3      ``mag_s3`` (sum magnitude)              1,525.5
4      ``norm_s4`` (normalized sum)            918.6
5      ``slot_res_s5`` (result)                1,307.2
=====  ======================================  ===========

Before the last two tree levels moved to stage 2, the stage 1 tree ended in a sum and
a carry row and the slot kept 496.3 ps on the same target (35,796 cells), and before
the Booth recoding stage 1 formed four 27x27 quarter products with their own
carry-propagate adds and kept 301 ps in the whole unit.
