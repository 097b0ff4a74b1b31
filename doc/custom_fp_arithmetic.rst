Dot-product arithmetic
======================

vfdot4 and vftrv4 compute every result as one four-term dot product. The four products
are formed exactly, aligned to the largest of them in a 96-bit window with a sticky bit,
added, and rounded once to FP32. Rounding is always to nearest-even, whatever frm holds,
because a directed mode would break the accuracy bound below. The sources of vfdot4 can
be FP32, FP16 or BF16, and the result is always FP32. vftrv4 uses the same tree with FP32
sources, where output *i* is the dot product of matrix row *i* with the vertex.

The hardware must match the reference function ``bv_fp_dot4_fp32`` bit for bit, including
fflags. The rule below is what that function implements.

Products
--------

Each operand is first normalized, so a subnormal operand gets a leading one and a smaller
exponent. We call *ea* and *eb* the unbiased exponents of the normalized operands and
*ma* and *mb* their significands with the leading one. The product ``ma * mb`` is exact and
is left-justified into a 48-bit value *P*.

.. list-table::
   :header-rows: 1

   * - Source format
     - Significand bits
     - Product bits
     - Left shift into *P*
   * - FP32
     - 24
     - 48
     - 0
   * - FP16
     - 11
     - 22
     - 26
   * - BF16
     - 8
     - 16
     - 32

Because the product of two normalized significands lies in [1, 4), bit 47 of *P* always
has weight 2^(*ea* + *eb* + 1). A product with a zero operand is left out of everything
that follows.

Window and sticky
-----------------

The anchor *A* is the largest *ea* + *eb* over the nonzero products. It is taken from the
exponents alone, so the alignment shifts can be computed beside the multipliers. A product
whose exponent sum is *A* - *d* is placed as follows:

.. list-table::
   :header-rows: 1

   * - Step
     - Value
   * - Window
     - ``{P, 48'b0} >> d``, kept to 96 bits
   * - Sticky
     - OR of the bits of ``{P, 48'b0}`` shifted out below window bit 0 (all of *P* when *d* is 96 or more)
   * - Term
     - ``{window, sticky}``, 97 bits

Window bit 95 has weight 2^(*A* + 1) and bit 0 has weight 2^(*A* - 94), so the sticky bit
sits at 2^(*A* - 95). The product that sets the anchor always fits whole. The four terms
are added or subtracted according to their product signs into an exact two's complement
sum *Z*. A 100-bit adder is wide enough, since each term is below 2^97.

For example, the products 2, -2, 1 and 0 of the reference documents' cancellation case
have exponent sums 1, 1 and 0, so *A* is 1 and the third product is shifted by one place.
No bits leave the window, *Z* is exactly 2^94 in units of 2^-94, and the result is exactly
1.0 with no flags.

Rounding
--------

The value *Z* x 2^(*A* - 95) is rounded to FP32 with round-to-nearest-even, with
subnormal results and overflow to infinity as in IEEE 754. Tininess is detected after
rounding, as for every other RISC-V floating-point operation.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
     - Flags
   * - *Z* nonzero
     - *Z* x 2^(*A* - 95) rounded
     - NX if the rounding is inexact or any term's sticky bit is set, UF if NX and the result is tiny, OF and NX on overflow
   * - *Z* zero, some product nonzero
     - +0
     - NX if any sticky bit is set
   * - every product zero
     - -0 if all four products are -0, else +0
     - none

Note that NX follows the sticky bits as well as the final rounding, because a nonzero
sticky bit means the window did not hold the exact sum. A zero *Z* never raises UF.

Special operands
----------------

.. list-table::
   :header-rows: 1

   * - Operands
     - Result
   * - any NaN
     - canonical NaN (``0x7fc00000``)
   * - a pair of infinity times zero
     - canonical NaN
   * - infinite products of both signs
     - canonical NaN
   * - infinite products of one sign, the rest finite
     - infinity of that sign

NV is raised when any of the eight operands is a signaling NaN, when any pair is infinity
times zero, or when the pairs without a NaN give infinite products of both signs, whether
or not another pair holds a NaN. No other flag is raised in these cases, and DZ is never
raised.

Accuracy
--------

Each truncated term is off by less than one sticky position, and at most three terms are
truncated, so the window sum is within 3 x 2^(*A* - 95) of the exact sum. The largest
product is at least 2^*A*, so this is below 2^-93 of the largest product. The final
rounding adds at most half an ulp of the result. The requirement is that the error
against the exact rational sum stays within half an ulp of the result plus 2^-93 of the
largest product.

The testbench checks ``bv_fp_dot4_fp32`` against tables written by
``scripts/gen_fp_tables.py``, which computes the same window rule independently and
records the correctly rounded exact sum beside it. It also checks the bound on 100,000
random and adversarial groups (exact pair cancellations, near cancellations, a term at
the window edge and subnormal operands) against an exact wide-integer sum. Run it with
``make test-ref-fp``.
