bv_dot dot-product and transform unit
=====================================

bv_dot executes ``vftrv4`` and ``vfdot4``/``vfdot4bf``. It holds four dot-product
trees of four FP32 multipliers each, so it computes one vertex of ``vftrv4`` (four
results) a cycle, or one source slice of ``vfdot4`` a cycle (two FP32 groups or four
FP16/BF16 groups). Every result is an exact four-term dot product aligned in a 96-bit
window and rounded once to FP32, nearest-even, as the dot-product arithmetic page
defines. The unit is not generated when the build removes the dot extension.

Operation
---------

A launched micro-op enters a two-entry queue (``bv_uop_queue``). Requester 0 streams the vs2 slices from
the one that holds vstart to the one that holds vl-1. Requester 1 streams the vs1
slices of ``vfdot4`` in the same order, or reads both slices of the matrix register of
``vftrv4``. Both request a slice only when ``seq_rdp_ok`` allows it and keep six slices
each in their own queue.

The matrix of a ``vftrv4`` goes into a 512-bit latch that belongs to its queue entry.
There are two latches, so the next ``vftrv4`` loads its matrix while the current one
streams, and back-to-back transforms run without a gap. Matrix loads and ``vfdot4``
operands share the vs1 queue and are taken from it strictly in queue order.

The issue stage starts one step a cycle:

=============  ==================================  ===========  ==================
micro-op       step                                results      trees used
=============  ==================================  ===========  ==================
vftrv4         one vertex (half a vs2 slice)       4            4, one per row
vfdot4 FP32    one vs2 and one vs1 slice           2            0 and 1
vfdot4 16-bit  one vs2 and one vs1 slice           4            4, one per lane
=============  ==================================  ===========  ==================

A step computes only the results in [vstart, vl), and only those trees load their
operand registers. For ``vftrv4`` tree *r* takes row *r* of the latched matrix and the
vertex, so vd[4k+r] = M[r] . v[k]. The vs2 queue is popped after the second vertex of
a slice, which means a slice is read whole before any result of it can be written and
vd may equal vs2.

Every tree has six stages after its operand registers:

=====  ==========================================================================
stage  work
=====  ==========================================================================
1      unpack and normalize the eight operands, exponent sums, NaN and infinity
       cases, sign of an all-zero sum
2      the two 24x12 halves of each product, anchor (largest exponent sum of the
       nonzero products) and alignment distances
3      product sum, distances capped at 96
4      window placement with sticky, inversion of negative terms, 4:2 carry-save
       reduction
5      100-bit sum and sum minus one side by side, magnitude, leading zeros
6      shift capped at the smallest normal exponent, round to nearest-even, pack,
       special results
=====  ==========================================================================

The rounding mode in the micro-op is ignored. NaN results are the canonical NaN
(0x7fc00000). Tininess is detected after rounding.

Results of one destination slice (eight FP32 elements) are assembled behind the trees
and written once with byte enables for the elements in [vstart, vl). A ``vfdot4``
destination slice therefore collects four FP32 steps or two 16-bit steps, and a
``vftrv4`` slice two vertices. The slice goes into an eight-entry write buffer. Each
step that ends a slice reserves a place at issue, so the trees never stall and a
write that waits for ``seq_wrp_ok`` or loses arbitration is kept.

A read broadcast is sent once neither requester will read a slice again (vs1 may lie
inside vs2 for ``vftrv4``). A write broadcast follows each granted write, and the
completion with the fflags ORed over the active results follows the broadcast of the
last write. Flags of results outside [vstart, vl) are dropped.

Ports
-----

The ports are those of the bv_dot entry in the interface specification. Requester 0
reads vs2 and requester 1 reads vs1. Mask bits are never requested, because the
instructions require vm = 1.

Build options
-------------

============  ====================================================================
option        effect
============  ====================================================================
BV_NO_DOT     bv_dot is not instantiated
BV_NO_FP16    the unpack stage has no FP16 or BF16 path and every source is FP32
============  ====================================================================

Verification
------------

``make test-dot`` builds ``dv/dot/tb_dot.sv`` for the default build and the build
without FP16. ``dv/dot/gen_dot_vectors.py`` computes expected register files and fflags
with its own window model in Python integers and fractions. It recomputes every entry
of the shared vfdot4 table and stops if one disagrees, and it checks each result
against the accuracy bound on the exact sum. The groups cover:

- the cancellation case (products 2, -2, 1, 0 give exactly 1) in all three formats;
- every table entry as its own micro-op (vstart = k, vl = k + 1, so each result is
  written at a different element with its own fflags), then each block in one
  micro-op;
- random ``vfdot4`` at every legal LMUL with vl not a multiple of the slice, and
  restarts from a nonzero vstart;
- ``vftrv4`` at LMUL 1, 2 and 8 with vd = vs2, chains of transforms with different
  matrices on the same group, odd vertex counts, a restart at vertex 9, special
  operands, and a ``vfdot4`` that overwrites the matrix register of an older
  ``vftrv4``;
- sums just below 2^-126, where tininess after rounding decides UF;
- a ``vftrv4`` whose matrix register lies inside its vs2 group, followed by a
  ``vfdot4`` that overwrites it;
- every frm value, on the case where a directed mode would break the accuracy bound.

The testbench drives the unit through the micro-op, register-file and permission
ports with random permission and grant delays, bank conflicts and launch gaps. It
checks every completion (order and fflags), that each destination slice is written
once with exactly the bytes of [vstart, vl), that broadcasts name pending slices, and
the final register file. Every fifth group is first cut short by a reset in mid-run.
The bound checker ``rtl/dot/bv_dot_chk.sv`` checks the handshakes and permissions.

The register file, the sequencer permissions and the launch come from
``dv/common/bv_tb_unit_env.sv``, which the testbenches of bv_fma, bv_ialu, bv_imul,
bv_fdiv, bv_dot and bv_perm share. It checks every read and write against its permission (v0
included), that reads stay in the micro-op's read set and never follow its read
broadcast, that each slice of the write set is written once, that broadcasts name
pending slices, and the order, status and broadcasts of every completion.

``make test-dot-accuracy`` runs the requirements' accuracy case on the RTL.
``dv/dot/dot_accuracy.py`` draws 100,000 groups with finite operands (random, every
exponent of the format, exact and near cancellation, terms at the window edge, subnormals,
overflow and underflow), a third each in FP32, FP16 and BF16, and 5,000 more with
infinities and NaNs. The testbench packs them into ``vfdot4`` micro-ops of 32 FP32 or 64
16-bit groups, runs them through the unit with random permission and grant delays, and
compares every result and the fflags with the reference model. The script then checks
each RTL result against the exact rational sum S of its products. A finite result R
must satisfy |R - S| <= ulp(R)/2 + 2^-93 max|p|, and an infinity is accepted only where
S, moved by the same 2^-93 max|p|, reaches the overflow threshold. It measured no group outside
the bound and none that differs from the model.

The last group streams eight back-to-back ``vftrv4`` at LMUL 8 without stalls. It
measures 1.000 vertices a cycle in steady state (192 vertices in 192 cycles between the
completions of the second and the last transform).

Timing
------

``make synth-bv_dot`` synthesizes the whole unit at 2.5 ns and times it at the slow
corner before placement, on data paths only. The figures below come from its
synthesis step on the RTL of commit 23683da.

==========================  ==================  ==================
block                       cells               worst slack (ps)
==========================  ==================  ==================
whole unit                  179,845             705.9
one tree                    31,321 to 31,739    831.2 (tree 1)
micro-op queue              25,610              840.9
result assembly (``u_wb``)  18,172              1,250.8
==========================  ==================  ==================

The standard-cell area is 22,336 square micrometres. The worst path of the unit runs
from the ``seq_rd_ok`` input through a read requester of the queue to the
``dot_rd_valid`` output and carries both 625 ps port budgets. In a tree the closest
paths are the stage 5 add, magnitude and leading-zero count (``inv_count_s4`` into
``lzc_s5``, 831 ps) and the stage 2 product halves (``a_sig_s1`` into ``prod_hi_s2``,
852 ps). No path is below the 500 ps that we keep for wires after placement, so the six
stages stay as they are. An earlier run of one tree alone, on older RTL, had 502 ps
after floorplan sizing with its worst path in stage 1.

The floorplan step of the target then times the reset recovery checks as well, which
fail by about 17 ns because the reset nets have no buffer tree yet. Those are timed
from placement on.
