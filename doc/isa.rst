Instruction set
===============

The unit implements RVV 1.0 with VLEN = 512 and ELEN = 64, the Zvfh half-precision
extension, and the custom ``vftrv4`` and ``vfdot4`` instructions described on the custom
instructions page. ``vfrec7`` and ``vfrsqrt7`` are not implemented. Instructions reach
the unit through the dispatch port, where bv_disp decodes each one into a single
micro-op for a whole register group, checks it, and answers it in program order.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Value
   * - VLEN
     - 512 bits (``vlenb`` = 64)
   * - ELEN
     - 64
   * - SEW
     - 8, 16, 32, 64
   * - LMUL
     - 1/8 to 8, with SEW <= LMUL x ELEN for fractional LMUL
   * - FP formats
     - FP16 (SEW 16), FP32 (SEW 32), FP64 (SEW 64)
   * - Largest vl
     - 512 (SEW 8, LMUL 8)

Supported instructions
----------------------

Every RVV 1.0 instruction is supported apart from ``vfrec7.v`` and ``vfrsqrt7.v``, which
raise an illegal-instruction exception. The table shows which unit executes each class.
A class whose unit is not yet in the build is answered as an illegal instruction (see
the last section).

.. list-table::
   :header-rows: 1

   * - Class
     - Instructions
     - Unit
   * - Configuration
     - ``vsetvli``, ``vsetivli``, ``vsetvl``
     - bv_disp
   * - Loads and stores
     - unit-stride, whole-register, mask, strided, indexed (ordered and unordered),
       segment, fault-only-first
     - bv_lsu
   * - Integer and fixed point
     - add, subtract, reverse subtract, min/max, logic, shifts, carries and compares
       into masks, merge and moves, widening and narrowing forms, extension,
       saturating, averaging and scaling arithmetic, ``vnclip``, ``vmv<nr>r.v``
     - bv_ialu
   * - Integer multiply and divide
     - ``vmul``, ``vmulh*``, multiply-add, widening multiplies, ``vsmul``, divide and
       remainder
     - bv_imul
   * - FP arithmetic
     - add, subtract, multiply, fused multiply-add, min/max, sign injection, classify,
       compares, ``vfmerge``/``vfmv.v.f``, all conversions, widening forms
     - bv_fma
   * - FP divide and square root
     - ``vfdiv``, ``vfrdiv``, ``vfsqrt``
     - bv_fdiv
   * - Permutation and reductions
     - slides, ``vrgather``, ``vrgatherei16``, ``vcompress``, integer and FP reductions,
       mask logic, ``vcpop``, ``vfirst``, ``vmsbf``/``vmsif``/``vmsof``, ``viota``,
       ``vid``, ``vmv.x.s``, ``vmv.s.x``, ``vfmv.f.s``, ``vfmv.s.f``
     - bv_perm
   * - Custom
     - ``vftrv4``, ``vfdot4``, ``vfdot4bf``
     - bv_dot

vtype and vl
------------

vtype and vl live in the unit and change only through the vsetvl family and a trimmed
fault-only-first load. After reset vl is 0 and vtype has ``vill`` set, so the vtype
value read back is 0x8000_0000_0000_0000.

A new vtype is unsupported, and sets ``vill`` with vl = 0 and every other vtype bit 0,
when any of these holds: a bit from 8 to 63 is set, ``vsew`` is above 3, ``vlmul`` is
100, or SEW > LMUL x ELEN for a fractional LMUL (for example e64 with mf2, e32 with
mf4, e16 with mf8). Otherwise VLMAX = LMUL x VLEN/SEW and vl is chosen as follows.

.. list-table::
   :header-rows: 1

   * - Form
     - AVL
     - New vl
   * - ``vsetivli``
     - the 5-bit immediate
     - min(AVL, VLMAX)
   * - ``vsetvli``/``vsetvl``, rs1 != x0
     - x[rs1], all 64 bits
     - min(AVL, VLMAX)
   * - rs1 = x0, rd != x0
     - infinite
     - VLMAX
   * - rs1 = x0, rd = x0
     - the current vl
     - min(vl, VLMAX)

We always take vl = min(AVL, VLMAX), which RVV 1.0 allows for every AVL, including
VLMAX < AVL < 2 x VLMAX. With rd = rs1 = x0 and an unchanged SEW/LMUL ratio, vl keeps
its value. Each vsetvl-family instruction is answered with the new vl as its scalar
result and with the new vl and vtype, also when the new vtype is unsupported. The
encoding with bits 31:30 = 10 and bits 29:25 not zero is reserved.

A fault-only-first load whose first faulting element *k* is above 0 sets vl = *k* and
leaves vtype unchanged. The response carries the new vl and vtype.

Instructions that do no work
----------------------------

Every element-wise instruction acts on elements from ``vstart`` to vl - 1. An instruction
with vl = 0 or ``vstart`` >= vl is still checked, then accepted without writing anything.
For whole-register loads, stores and moves the length is the whole group
(NFIELDS x VLEN/EEW) and for mask loads and stores ceil(vl/8) bytes. Some instructions
differ:

* ``vmv.x.s`` and ``vfmv.f.s`` read element 0 whatever vl and ``vstart`` are.
* ``vmv.s.x`` and ``vfmv.s.f`` write element 0 whenever ``vstart`` < vl, also when
  ``vstart`` is above 0, and do nothing otherwise. This is what RVV 1.0, the reference
  ISS and the reference model do. For example, with vl = 8 and ``vstart`` = 3,
  ``vmv.s.x v4, a0`` writes element 0 of v4 and leaves elements 1 to 7 alone.
* ``vcpop.m`` with vl = 0 returns 0, ``vfirst.m`` with vl = 0 returns -1.

Legality
--------

An instruction raises an illegal-instruction exception (cause 2, ``tval`` = the
instruction word) in any of these cases. The check happens before anything is written.

* The encoding is reserved, or it is ``vfrec7.v`` or ``vfrsqrt7.v``.
* ``vill`` is set and the instruction depends on vtype. The vsetvl family, whole-register
  loads and stores and ``vmv<nr>r.v`` do not depend on vtype and run while ``vill`` is
  set (``vmv<nr>r.v`` then uses EEW 8).
* An operand's EMUL = (EEW/SEW) x LMUL is below 1/8 or above 8, or its register number is
  not a multiple of EMUL when EMUL > 1. The EEW is the element width of that operand:
  2 x SEW for wide operands, SEW/2, SEW/4 or SEW/8 for the sources of ``vzext`` and
  ``vsext``, 16 for the index of ``vrgatherei16``, and the encoded width for memory
  data and indices.
* A widening or narrowing instruction, a widening reduction or a ``.w`` form at SEW 64,
  or an extension whose source would be narrower than 8 bits.
* A destination group overlaps a source group with a different EEW, other than in the
  cases RVV 1.0 allows: a narrower destination (including a mask) that starts at the
  first register of the source, or a wider destination whose last registers hold a
  source with EMUL >= 1. The destination of a reduction is one register and may
  overlap any source, as RVV 1.0 allows (``vwredsum.vs v9, v8, v16`` at SEW 32 and
  LMUL 2 is legal).
* The destination overlaps a source it must not overlap: ``vslideup``, ``vslide1up``,
  ``vfslide1up``, ``vrgather``, ``vrgatherei16``, ``vcompress``, ``viota``, ``vmsbf``,
  ``vmsif`` and ``vmsof`` (their vector sources), indexed segment loads (the index
  group), and the custom instructions as their page states. For the RVV instructions
  of this list no register may be shared at all, whatever the EEWs. ``vrgatherei16.vv`` reads ``vs2`` at SEW and LMUL
  and its index ``vs1`` at EEW 16 with EMUL = (16/SEW) x LMUL, so at SEW 8 and LMUL 1
  the index is a group of two registers and ``vrgatherei16.vv v5, v8, v4`` is illegal,
  while at SEW 64 and LMUL 4 it is one register and ``vrgatherei16.vv v8, v4, v12``
  is legal.
* A masked instruction whose destination is a vector group (not a mask and not the
  scalar of a reduction) has ``vd`` = v0. ``vadc``, ``vsbc`` and ``vmerge`` count as
  masked. ``vmsbf``, ``vmsif`` and ``vmsof`` also must not write v0 when masked.
* A masked instruction reads v0 as data, so one register would be read at two element
  widths. This covers every source group that starts at v0 and is not a mask operand:
  ``vs1`` and ``vs2``, the data of a store, the index of an indexed access and the
  scalar ``vs1`` of a reduction. ``vadc``, ``vsbc``, ``vmerge``, ``vfmerge`` and
  ``vmadc``/``vmsbc`` with carry-in count as masked. A mask operand at v0 stays legal,
  as in ``vcpop.m a0, v0, v0.t``.
* One vector register is read at two element widths, because RVV 1.0 reserves such
  encodings, also when the register sits at different places in two source groups. A
  mask source has EEW 1 here, and ``vd`` counts as a source where the instruction reads
  it as data (the multiply-adds and the data of a store), not where a mask destination
  keeps its old bits. The instructions whose vector sources differ in EEW are these:

  .. list-table::
     :header-rows: 1

     * - Instructions
       - Sources and their EEW
       - Reference ISS
     * - ``vwaddu.wv``, ``vwadd.wv``, ``vwsubu.wv``, ``vwsub.wv``, ``vfwadd.wv``,
         ``vfwsub.wv``
       - ``vs2`` at 2 x SEW, ``vs1`` at SEW
       - traps
     * - ``vnsrl.wv``, ``vnsra.wv``, ``vnclipu.wv``, ``vnclip.wv``
       - ``vs2`` at 2 x SEW, ``vs1`` at SEW
       - traps
     * - ``vwmaccu``, ``vwmacc``, ``vwmaccsu``, ``vwmaccus``, ``vfwmacc``, ``vfwnmacc``,
         ``vfwmsac``, ``vfwnmsac`` (.vv and .vx/.vf)
       - ``vd`` at 2 x SEW, ``vs1`` and ``vs2`` at SEW
       - traps
     * - ``vwredsumu.vs``, ``vwredsum.vs``, ``vfwredusum.vs``, ``vfwredosum.vs``
       - ``vs1`` (one register) at 2 x SEW, ``vs2`` at SEW
       - accepts
     * - ``vrgatherei16.vv`` at SEW 8, 32 or 64
       - ``vs1`` at 16, ``vs2`` at SEW
       - traps
     * - ``vcompress.vm``
       - ``vs1`` at 1, ``vs2`` at SEW
       - accepts
     * - Indexed stores whose index EEW differs from SEW
       - every field group of the data at SEW, ``vs2`` at the index EEW
       - traps when the index meets the first field, accepts it in a later field

  The reference ISS column gives what QEMU does with a register shared this way. Where
  it accepts the encoding we follow RVV 1.0, so the rule there is checked against the
  reference model by directed tests only. At SEW 32 and LMUL 1, for example,
  ``vwadd.wv v4, v8, v9`` (``vs1`` in the upper half of ``vs2``), ``vwmacc.vv v8, v2, v9``
  (``vs2`` in the upper half of ``vd``, which the destination rule alone would allow),
  ``vwredsum.vs v4, v8, v8`` and ``vsoxseg2ei8.v v8, (a0), v9`` are illegal, and
  ``vwadd.wv v4, v8, v10``, ``vwredsum.vs v4, v8, v9`` and ``vsuxei32.v v8, (a0), v8``
  are legal. At SEW 32 and LMUL 2, ``vrgatherei16.vv v4, v8, v9`` is illegal and
  ``vrgatherei16.vv v4, v8, v10`` legal. Sources of one EEW may share registers freely,
  as in ``vmacc.vv v8, v8, v8``, ``vrgatherei16.vv`` at SEW 16, or ``vfdot4`` and
  ``vftrv4``, whose two sources are both read at SEW.
* A mandatory mask field is wrong: ``vadc``/``vsbc`` with ``vm`` = 1; mask logic,
  ``vcompress``, the scalar moves, ``vmv<nr>r.v``, whole-register and mask loads and
  stores with ``vm`` = 0; ``vmv.v.*``, ``vfmv.v.f`` and ``vid`` with a nonzero ``vs2``
  field.
* A nonzero ``vstart`` on a reduction, ``vcompress``, ``viota``, ``vcpop.m``,
  ``vfirst.m``, ``vmsbf``, ``vmsif`` or ``vmsof``.
* An FP element width that the build does not have: 8 always, 16 without the FP16
  option, 64 without the FP64 option. Every FP width an instruction uses is checked, so
  ``vfwcvt.f.f.v`` at SEW 32 needs FP64 and ``vfwcvt.f.x.v`` at SEW 8 needs FP16. The
  integer side of a conversion follows the same rule, because the lane slots that
  convert 64-bit and 16-bit integers are removed with FP64 and FP16: without FP64,
  ``vfwcvt.x.f.v`` and ``vfncvt.f.x.w`` at SEW 32 are illegal, and without FP16,
  ``vfwcvt.f.x.v`` and ``vfncvt.x.f.w`` at SEW 16 are illegal.
* An FP instruction (``funct3`` OPFVV or OPFVF) while ``frm`` holds a reserved value
  (5, 6 or 7). The custom instructions ignore ``frm``.
* Memory: ``mew`` = 1, a width field that is not a vector width, a reserved ``lumop`` or
  ``sumop``, a fault-only-first store, NFIELDS x EMUL above 8, or a segment group that
  runs past v31. Whole-register accesses need NFIELDS of 1, 2, 4 or 8 and ``vd`` aligned
  to it, and whole-register stores the EEW 8 encoding. Mask loads and stores need
  NFIELDS = 1 and the EEW 8 encoding.
* The instruction's unit or feature is not in the build.

Memory accesses
---------------

The data of unit-stride and strided accesses has the encoded EEW and
EMUL = (EEW/SEW) x LMUL. Indexed accesses take the data at SEW and LMUL and the index at
the encoded EEW. Every active element must be naturally aligned, otherwise the access
faults with cause 4 (load) or 6 (store) at that element. A faulting access completes
the elements below the faulting element *k* and reports *k* as the new ``vstart``.

The address of field *f* of element *i* is computed modulo 2^64 as follows, where
*b* is the element size in bytes (EEW/8 for unit-stride and strided forms, SEW/8 for
indexed forms) and NF is 1 without segments.

.. list-table::
   :header-rows: 1

   * - Form
     - Address
   * - Unit-stride (also fault-only-first)
     - x[rs1] + (*i* x NF + *f*) x *b*
   * - Strided
     - x[rs1] + *i* x x[rs2] + *f* x *b*, with x[rs2] taken as a signed 64-bit value
   * - Indexed
     - x[rs1] + zext(vs2[*i*]) + *f* x *b*, with the index element of the encoded EEW
       zero-extended to 64 bits

Field *f* of a segment access lives in register group vd + *f* x max(EMUL, 1), so a
segment group occupies NF x max(EMUL, 1) registers. A zero stride (rs2 = x0 or
x[rs2] = 0) gets no special treatment: every active element is accessed, exactly as
for any other stride. The access order and the transactions seen on the bus are given
in the interface specification, section Memory access forms.

Scalar results
--------------

The response to the vsetvl family carries the new vl. ``vmv.x.s``, ``vfmv.f.s``,
``vcpop.m`` and ``vfirst.m`` are answered with their result once the executing unit has
returned it; ``vfmv.f.s`` returns the element NaN-boxed to 64 bits and ``vmv.x.s`` the
element sign-extended. Younger instructions wait in the dispatch queue until then.

Build options and units
-----------------------

The localparams ``BV_HAS_FP64``, ``BV_HAS_FP16`` and ``BV_HAS_DOT`` remove FP64, FP16 and
BF16, and the custom instructions. Their instructions then raise illegal-instruction
exceptions as listed above. Integer loads, stores and arithmetic at SEW 16 and 64 are
not affected.

The decoder also keeps one flag per executing unit, so that a unit can be left out of a
test build. Every flag is set in the shipped builds, and the whole supported set is
executed: the vsetvl family, every load and store form, and the instructions of
bv_ialu, bv_imul, bv_fma, bv_fdiv, bv_dot and bv_perm.
