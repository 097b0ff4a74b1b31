bv_perm permutation, reduction and mask unit
============================================

bv_perm runs one micro-op at a time behind a two-entry queue. Its three
requesters (the shared ``bv_vrf_req``) first load the short operands into local
buffers: the mask registers (at most two slices each), element 0 of ``vs1`` for
a reduction and element 0 of ``vs2`` for a scalar move. A step engine then
produces one result a cycle: one mask slice, one destination slice of ``viota``
or ``vid``, or one reduced ``vs2`` slice. Every result leaves through a single
write register that waits for ``seq_wr_ok`` and the register file grant. When the
last write is granted the unit broadcasts the whole RDSET and WRSET of the
micro-op, and completes it in the next cycle.

Operations built
----------------

=============================================  =====================================================
operation                                      behaviour
=============================================  =====================================================
``vmv.x.s``, ``vfmv.f.s``                      element 0 of ``vs2`` on ``perm_xres_data``, sign-extended
                                               (``vmv.x.s``) or NaN-boxed to 64 bits (``vfmv.f.s``)
``vmv.s.x``, ``vfmv.s.f``                      element 0 of ``vd`` by byte enables; a scalar that is
                                               not NaN-boxed for SEW writes the canonical NaN
``vcpop.m``, ``vfirst.m``                      count or lowest index of the active set bits below vl
                                               on ``perm_xres_data`` (-1 when none is set)
``vmand`` ... ``vmxnor`` (all eight)           bits [vstart, vl) of ``vd`` replaced, others kept
``vmsbf``, ``vmsif``, ``vmsof``                active bits below vl replaced, others kept
``viota``, ``vid``                             active elements at SEW written, others kept
``vredsum``, ``vredand``, ``vredor``,          element 0 of ``vd`` at SEW (2 x SEW for the widening
``vredxor``, ``vredminu``, ``vredmin``,        sums), starting from element 0 of ``vs1``
``vredmaxu``, ``vredmax``, ``vwredsumu``,
``vwredsum``
=============================================  =====================================================

A mask operation reads the old destination (``vd``) and writes each of its mask
slices once, all 32 bytes enabled, so bits outside the body keep their value.
For ``vmsbf``, ``vmsif`` and ``vmsof`` the search for the first set bit sees the
active bits of ``vs2`` only, and a found flag is carried from the first mask
slice to the second. ``viota`` counts the set bits of active elements only (RVV
1.0 masked example). Masked operations on mask sources read v0 as a data
operand on requester 0; reductions take their v0 bits beside each ``vs2`` slice.

Integer reductions extend each element to 64 bits (signed for ``vredmin``,
``vredmax`` and ``vwredsum``), combine the active elements of a slice in a
five-level pairwise tree, register the partial value and fold it into the
accumulator in the next cycle. Inactive elements enter as the identity of the
operation. The final value is truncated to the destination width.

Ports
-----

The ports are those of the interface definition for bv_perm: launch
(``seq_perm_valid``, ``perm_ready``), three requesters (0 ``vs1`` or v0, 1
``vs2``, 2 the old ``vd``), one writer, one read and one write broadcast, one
completion with ``perm_cmp_fflags`` (always 0 for the operations above) and the
scalar result (``perm_xres_valid``, ``perm_xres_data``), which is pulsed once
per XD micro-op in order, before its completion.

Not built
---------

Slides, ``vrgather``, ``vrgatherei16``, ``vcompress`` and every FP reduction
(``vfredosum``, ``vfredusum``, ``vfredmin``, ``vfredmax``, ``vfwredosum``,
``vfwredusum``) are not built and must be decoded as illegal instructions. If
such a micro-op reaches the unit anyway it completes without reading or
writing anything.

Limits
------

The reduction tree, the 256-bit population count and the prefix OR each sit in
one cycle and have not been timed at 2.5 ns. Only one micro-op runs at a time,
and results are broadcast at completion only, so a consumer of a bv_perm result
cannot chain on it.

Verification
------------

``make -f dv/perm/perm.mk test-perm`` runs ``dv/perm/tb_perm.sv`` through the
unit's ports with a behavioural register file (random read and write grants,
two-cycle read latency) and a sequencer model that grants a tag only the slices
of its own RDSET and WRSET, after older writers and readers, with random delays.
Expected values come from an element-level model written from RVV 1.0
(``dv/perm/tb_perm_model.svh``). The eight tests (mask logic, vmsbf/vmsif/vmsof,
vcpop/vfirst, viota/vid, scalar moves, integer reductions, a mix of all, and a
reset in mid-traffic followed by a request in the first cycle after reset) run
about 2,500 random instructions and compare the whole register file and every
scalar result. The bound checker ``bv_perm_chk`` checks permissions, stable
requests, quiet outputs in reset, and one completion per micro-op in order after
its scalar result. The plusargs ``+trace`` and ``+serial`` print every
instruction and write, and check the register file after each instruction.
