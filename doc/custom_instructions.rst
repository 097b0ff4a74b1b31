Custom instructions
===================

The unit adds two instructions for geometry and inference kernels: ``vftrv4`` transforms
groups of four FP32 elements by a 4x4 matrix held in one vector register, and ``vfdot4``
reduces groups of four pairs to one FP32 element. Both live in the custom-2 major opcode
(0x5B) with the OP-V register layout, run in bv_dot, and compute every output as a
four-term dot product rounded once. This page also fixes the summation order of the
unordered FP reductions, which RVV 1.0 leaves to the implementation.

Encoding
--------

The fields sit where OP-V puts them: ``funct6`` in bits 31:26, ``vm`` in bit 25, ``vs2``
in bits 24:20, ``vs1`` in bits 19:15, ``funct3`` in bits 14:12, ``vd`` in bits 11:7 and
the opcode 0x5B in bits 6:0. ``funct3`` selects the source format, the way OPFVV does
for IEEE formats.

.. list-table::
   :header-rows: 1

   * - Assembler form
     - funct6
     - vm
     - funct3
     - Sources
     - SEW
   * - ``vftrv4 vd, vs2, vs1``
     - 000000
     - 1
     - 001
     - FP32
     - 32
   * - ``vfdot4 vd, vs2, vs1``
     - 000001
     - 1
     - 001
     - FP32 or FP16 (IEEE binary of width SEW)
     - 32 or 16
   * - ``vfdot4bf vd, vs2, vs1``
     - 000001
     - 1
     - 010
     - BF16
     - 16

Every other ``funct6``/``funct3`` combination of custom-2, and ``vm`` = 0, is reserved
and raises an illegal-instruction exception. For example ``vftrv4 v4, v8, v12`` encodes as
0x0286125B and ``vfdot4 v2, v8, v16`` as 0x0688115B. The register header
``include/bv_vpu.h`` provides assembler macros and C inline-assembly macros for all three.

vftrv4
------

``vftrv4`` treats ``vs2`` as a list of vertices, four FP32 elements each, and multiplies
every vertex by the matrix in ``vs1``. The matrix is the first 16 FP32 elements of the
single register ``vs1`` in row-major order, so element 4\ *r*\ +\ *c* holds M[*r*][*c*].
For vertex *k*:

   vd[4\ *k*\ +\ *r*] = dot4(M[*r*][0..3], vs2[4\ *k*\ +0 .. 4\ *k*\ +3]),  *r* = 0..3

that is, the vertex is a column vector and the result is M times it. A vertex
(1, 2, 3, 1) with the translation matrix whose rows are (1, 0, 0, 5), (0, 1, 0, 6),
(0, 0, 1, 7) and (0, 0, 0, 1) gives (6, 8, 10, 1).

The matrix is read once, when the instruction starts, and held for its whole run, so a
later write to ``vs1`` never changes the result. ``vd`` may be the same group as ``vs2``,
because every element of a vertex is read before any of its results is written.

``vl`` and ``vstart`` count FP32 elements, as for any instruction at SEW 32, and both must
be multiples of four. Vertices from ``vstart``/4 to ``vl``/4 - 1 are computed; elements
of ``vd`` below ``vstart`` and from ``vl`` on are left unchanged.

vfdot4
------

``vfdot4`` reduces every group of four pairs from ``vs2`` and ``vs1`` to one FP32 result:

   vd[*k*] = dot4(vs2[4\ *k*\ +0 .. 4\ *k*\ +3], vs1[4\ *k*\ +0 .. 4\ *k*\ +3])

The sources are FP32 (SEW 32), FP16 (SEW 16, ``funct3`` 001) or BF16 (SEW 16,
``funct3`` 010). The result is always FP32.

``vl`` and ``vstart`` count results, so a run with ``vl`` = *n* reads 4\ *n* elements of
each source. vtype describes the sources the way it describes the narrow operands of a
widening instruction: VLMAX = LMUL x VLEN/SEW results, each source group has
EMUL = 4 x LMUL, and the destination group has EMUL = LMUL x 32/SEW. Strip-mining
therefore works as usual, with the AVL given in results.

.. list-table:: Group sizes of vfdot4
   :header-rows: 1

   * - SEW
     - LMUL
     - Results (VLMAX)
     - Source EMUL
     - Destination EMUL
   * - 32
     - 1/2
     - 8
     - 2
     - 1/2
   * - 32
     - 1
     - 16
     - 4
     - 1
   * - 32
     - 2
     - 32
     - 8
     - 2
   * - 16
     - 1/4
     - 8
     - 1
     - 1/2
   * - 16
     - 1
     - 32
     - 4
     - 2
   * - 16
     - 2
     - 64
     - 8
     - 4

A run restarted with a nonzero ``vstart`` computes results from ``vstart`` on and reads
source elements from 4 x ``vstart`` on. Results below ``vstart`` and from ``vl`` on are
left unchanged.

Arithmetic of dot4
------------------

Both instructions compute each output the same way. The four products are formed
exactly (BF16 and FP16 sources are widened exactly first). They are aligned to the
exponent of the largest product inside a 96-bit window, and every bit that falls below
the window is ORed into a sticky bit. The aligned products are summed, normalized and
rounded once to FP32.

The rounding mode is always round-to-nearest-even, whatever ``frm`` holds, and a reserved
``frm`` value does not make these instructions illegal. The error against the exact
rational sum stays within half an ulp of the result plus 2\ :sup:`-93` of the largest
product magnitude. For example the products 2, -2, 1 and 0 give exactly 1.

.. list-table:: Special cases
   :header-rows: 1

   * - Inputs
     - Result
     - Flags
   * - Any NaN, or infinity times zero, or infinite products of opposite signs
     - Canonical NaN (0x7FC00000)
     - NV for a signaling NaN input and for the two invalid cases
   * - Infinite products of one sign, no NaN
     - That infinity
     - none
   * - Exact sum zero
     - +0, or -0 when all four products are -0
     - none
   * - Finite result too large
     - Infinity with the sign of the sum
     - OF, NX
   * - Tiny result
     - Subnormal or zero after rounding (no flush)
     - UF and NX when tiny and inexact, tininess after rounding
   * - Inexact result
     - Rounded value
     - NX

Subnormal inputs are used as they are. DZ is never raised. The flags of one
instruction are ORed over its outputs and reported on the completion channel.

Legality
--------

An encoding that breaks any of these rules raises an illegal-instruction exception,
in addition to the general rules of the ISA page (vill, reserved encodings):

* ``vm`` must be 1.
* The build must have the dot extension. ``vfdot4`` at SEW 16 and ``vfdot4bf`` also
  need the FP16 build option.
* ``vftrv4``: SEW must be 32, and ``vl`` and ``vstart`` must be multiples of four. ``vd``
  and ``vs2`` must be aligned to LMUL. ``vs1`` must not lie inside the ``vd`` group.
* ``vfdot4`` and ``vfdot4bf``: SEW must be 32 or 16 (16 only for ``vfdot4bf``). Both
  source groups and the destination group must have an EMUL from 1/8 to 8 (so LMUL is
  at most 2) and be aligned to it. ``vd`` must not overlap ``vs1`` or ``vs2``.

With ``vl`` = 0 or ``vstart`` >= ``vl`` a legal instruction does nothing.

Unordered FP reductions
-----------------------

``vfredusum`` and ``vfwredusum`` add their active elements in a fixed pairwise tree over
element positions, so that a reference model can match them bit for bit. ``vfwredusum``
first widens each element exactly to 2 x SEW; every addition is then done at the
destination width with the rounding mode in ``frm``.

Leaf *i* holds element *i* of ``vs2`` if *i* < ``vl`` and the element is active, and is
empty otherwise. Level *L* + 1 combines the pair of nodes 2\ *j* and 2\ *j* + 1 of level
*L*: two values are added, one value passes up unchanged, and two empty nodes give an
empty node. The tree grows until one node is left; padding with empty leaves to any
power of two gives the same root. The result is ``vs1``\ [0] + root, or ``vs1``\ [0]
unchanged when the root is empty.

With ``vl`` = 6 and every element active, for example, the additions are
s01 = x0 + x1, s23 = x2 + x3, s45 = x4 + x5, then s0123 = s01 + s23, then
root = s0123 + s45, and the result is ``vs1``\ [0] + root. If element 3 is masked off,
x2 passes up unchanged in place of s23.

Because an empty node is never replaced by an identity value, the sign of a zero
survives: a single active element of -0 with ``vs1``\ [0] = -0 gives -0. The flags are
ORed over every addition of the instruction.
