bv_ialu integer and fixed-point unit
====================================

bv_ialu executes the RVV 1.0 single-width, widening and narrowing integer
instructions: add and subtract, min/max, logic, add and subtract with carry,
merge and moves, compares into masks, saturating, averaging and scaling
arithmetic under vxrm, shifts, narrowing shifts and clips, zero and sign
extension and the whole-register moves. It streams one 256-bit slice a cycle
through four 64-bit lanes. A lane holds eight 8-bit, four 16-bit, two 32-bit or
one 64-bit element.

Operation
---------

A launched micro-op enters a two-entry queue. Three requesters, one each for
vs1, vs2 and the old value of a mask destination, walk the source slices in
order and request a slice only when ``seq_rdp_ok`` allows it. The v0 bits come
back beside every vs2 slice. The queue and its requesters are the shared
``bv_uop_queue``, and results leave through the shared ``bv_wr_buf``.

The issue stage takes one step a cycle. A step covers the elements of one
destination slice, or of one wide source slice when narrowing. Its element
width is the widest operand of the micro-op (2*SEW for widening and narrowing,
SEW otherwise). Narrower sources are cut from their slice and zero- or
sign-extended to the step width, so a widening source slice feeds two steps and
a ``vzext.vf8`` source slice feeds eight. The scalar (x register or immediate,
already extended by bv_disp) is cut to SEW, extended the same way and repeated.
The stage also forms the element write enables from vstart, vl and v0.

Two lane stages follow the operand register:

=====  ====================================================================
stage  work
=====  ====================================================================
A      73-bit SIMD add with a separator bit per byte, barrel shift with
       guard and sticky bits, logic, merge select, per-element carry out,
       overflow, equality and the extra sum bit for averaging
B      vxrm rounding increment (a second separator add), saturation,
       narrowing clip, min/max select, compare and carry-out mask bits
=====  ====================================================================

The separator bit below each byte either propagates the carry (inside an
element) or kills it and injects the element's own carry-in (at an element
start), so one carry chain serves every SEW and vadc/vsbc take their carry from
v0 in the same add.

Results
-------

Single-width and widening results are written once per step with byte enables,
so tail, prestart and masked-off bytes are left undisturbed without reading vd.
Narrowing results are packed into half a slice and the destination slice is
written once, when both halves (or the last step) are present. Compares and
vmadc/vmsbc collect their bits for one mask slice (256 elements) and write it
once, merged with the old value of vd: only bits of elements in [vstart, vl)
that are active change. At SEW 8 and vl above 256 the first mask slice is
written after step 7 and the second at the end.

A write buffer of eight slices holds every result until ``vrf_wr_grant``. The
issue stage counts buffer credits, so the lanes never stall. vxsat is ORed over
the active elements of the micro-op and reported with its completion.

Scoreboard protocol
-------------------

A slice is requested only with ``seq_rdp_ok`` and written only with
``seq_wrp_ok`` for its tag and slice. A source slice is broadcast as read when
its last read request is granted: a widening source slice after its second
half, a slice named by two operands after both reads, and the v0 slices after
the last vs2 slice. A destination slice is broadcast when its only write is
granted, and the completion follows the last write broadcast by one cycle.

======================  ===================================================
port                    meaning
======================  ===================================================
seq_ialu_valid          launch from the ALU queue
ialu_ready              queue has a free entry (not dependent on the valid)
ialu_rd_* / vrf_rd_*    requesters 0 vs1, 1 vs2 (with v0 bits), 2 old vd
ialu_wr_* / vrf_wr_*    one writer, held until granted
ialu_rdb_*              read broadcast, a set of slices of one tag
ialu_wrb_*              write broadcast, one slice a cycle
ialu_cmp_*              completion with vxsat
======================  ===================================================

Rate and latency
----------------

From the operand register a result reaches the write buffer after three
cycles. Independent ``vadd.vv`` at SEW 32 and LMUL 8 sustain 0.92 slices a cycle
in the unit testbench (128 slices in 139 cycles for eight micro-ops, including
the pipeline fill).

Timing
------

``make synth-bv_ialu`` synthesizes the unit alone at 2.5 ns and times it at the slow
corner before placement, on data paths only. Its synthesis step gives the figures
below for the RTL of commit d76e0ff. The later renaming of widths and fields does not
change the logic.

==========================  ==================  ==================
block                       cells               worst slack (ps)
==========================  ==================  ==================
whole unit                  113,094             671.0
one lane                    10,869 to 11,036    1,114.2 (lane 0)
micro-op queue              38,540              804.7
write buffer                14,714              1,282.6
==========================  ==================  ==================

The standard-cell area is 13,889 square micrometres. The worst path runs from the
``seq_rd_ok`` input through the read requester of the queue to the
``ialu_rd_valid`` output, so it carries both 625 ps port budgets. The lanes keep more
than 1.1 ns, so no path of the unit is below the 500 ps that we keep for wires after
placement, and the unit needs no further stage. The floorplan step of that target was
stopped, so there is no figure after floorplan sizing.

Verification
------------

``make -f dv/ialu/ialu.mk test-ialu`` runs ``tb_ialu`` with the bound checker
``bv_ialu_chk``. The shared ``dv/common/bv_tb_unit_env.sv`` holds a behavioural register file with bank
conflicts, random grant delays and the two-cycle read latency, and a sequencer
model that grants ``seq_rdp_ok`` and ``seq_wrp_ok`` from the scoreboard rules
after random delays. Expected values come from an element-level model of the
RVV 1.0 definitions in ``dv/ialu/tb_ialu_model.svh``. Every group checks the
register file, vxsat per completion, that no read leaves the micro-op's read set
and that every slice of the read and write sets was broadcast before
completion. The directed groups cover every operation at every legal SEW, e8 m8
compares across both mask slices, narrowing clips, averaging and scaling shifts
under each vxrm, and vl and vstart edges. Random groups follow, every 25th with
a reset in mid-traffic.
