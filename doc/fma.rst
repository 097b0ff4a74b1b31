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
walk its source slices in order and request each one only when ``seq_rd_ok``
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
          products reduced to a sum and a carry row, min/max, sign
          injection, class, compares
2         product carry-propagate add, addend alignment with sticky
3         add or magnitude subtract
4         leading-zero count and normalize, capped at the format minimum
5         round, pack, overflow and integer saturation, special values
========  ==================================================================

The add forms multiply by one, and conversions enter as an addend with no
product, so the rounder is shared by every operation. Tininess is detected after
rounding. NaN results are the canonical NaN.

Results pass one of three paths into an eight-entry write buffer: whole slices
directly, narrowing results through an assembly register that writes each
destination slice once, and compare bits into a mask that is merged with the
old destination (read through the vd requester) and written at the end of the
micro-op. An issue step reserves a buffer place, so the lanes never stall and a
write that waits for ``seq_wr_ok`` or loses arbitration is kept.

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
A chain of 24 dependent ``vfmacc.vv`` at LMUL 8 and SEW 32 must sustain 0.9 slices
a cycle from the first launch to the last completion (7.2 FP32 FMAs a cycle). It
measures 0.960 (384 slices in 400 cycles).

The register file, the sequencer permissions and the launch come from
``dv/common/bv_tb_unit_env.sv``, which the testbenches of bv_fma, bv_ialu, bv_imul,
bv_fdiv and bv_dot share. It checks every read and write against its permission (v0
included), that reads stay in the micro-op's read set and never follow its read
broadcast, that each slice of the write set is written once, that broadcasts name
pending slices, and the order, status and broadcasts of every completion.

The stage timing at 2.5 ns has not been checked by synthesis yet.
