bv_imul integer multiply and divide unit
========================================

bv_imul executes the RVV 1.0 integer multiply, multiply-add, widening multiply,
fractional multiply and divide instructions: ``vmul``, ``vmulh``, ``vmulhu``,
``vmulhsu``, ``vmacc``, ``vnmsac``, ``vmadd``, ``vnmsub``, ``vwmul``,
``vwmulu``, ``vwmulsu``, ``vwmacc``, ``vwmaccu``, ``vwmaccsu``, ``vwmaccus``,
``vsmul``, ``vdiv``, ``vdivu``, ``vrem`` and ``vremu``. Multiplies stream one
256-bit slice a cycle through four pipelined 64-bit lanes, each of which does one
64x64, two 32x32, four 16x16 or eight 8x8 products a cycle. Divides run on a
SIMD divider, one per lane, that retires one quotient bit of every element of
the slice a cycle.

Operation
---------

A launched micro-op enters a two-entry queue (``bv_uop_queue``). Three requesters
fetch vs1, vs2 and vd (the accumulator) in slice order under ``seq_rdp_ok``. The
v0 bits come back beside every vs2 slice.

The issue stage takes one step a cycle, and a step produces one destination
slice. For the widening forms a source slice feeds two steps, and its elements
are zero- or sign-extended to 2*SEW before they enter the lanes. A widening
product is then the low half of a single-width product at 2*SEW, so the lanes
have no widening mode of their own. ``vmadd`` and ``vnmsub`` swap the roles of
vd and vs2 at this point (vd is multiplied and vs2 is added). The stage forms
the byte enables from vstart, vl and v0.

Multiply pipeline
-----------------

======  ======================================================================
stage   work
======  ======================================================================
s1      operand registers
s2      all 64 byte-by-byte products of the lane
s3      16 products of 16x16 (four byte products each), byte diagonal kept
s4      4 products of 32x32, diagonals kept
s5      the 64x64 product, diagonals kept
s6      per-element product picked by SEW, signed correction of the high half
s7      half select, negation, accumulate, vsmul rounding and saturation
======  ======================================================================

Each stage from s3 to s5 adds four products of the level below, so the widest
add is the 128-bit sum in s5 and no stage holds more than one multiplier level.
The products are unsigned. For a signed operand that is negative, s6 subtracts
the other operand from the high half of the element product, which gives the
signed high half for ``vmulh``, ``vmulhsu`` and ``vsmul``.

``vsmul`` takes product bits [2*SEW-2 : SEW-1] and adds the vxrm rounding
increment, which comes from bits SEW-1 (lsb), SEW-2 (guard) and below
(sticky). Only the most negative value squared overflows, and it saturates to
the largest positive value and sets vxsat. ``vnmsac`` and ``vnmsub`` add the
inverted product with a carry-in of one.

Divider
-------

Each lane holds a restoring divider over the whole 64-bit lane, with its
partial remainders and quotients split at the element boundaries. It loads
the operand magnitudes, takes SEW steps of one quotient bit, and applies the
signs in a final cycle. The issue stage waits while a slice is being divided,
so a divide step occupies the unit for SEW + 4 cycles and never meets a
multiply result at the write buffer. The testbench measures 64 slices of
``vdivu`` in 757 cycles at SEW 8 and in 4,285 cycles at SEW 64.

The RVV rules for the special cases are applied in the sign cycle:

===================  ===========================  ===========================
case                 quotient                     remainder
===================  ===========================  ===========================
divisor zero         all ones                     dividend
min / -1 (signed)    min (no special logic)       0
===================  ===========================  ===========================

Results
-------

Every step writes one destination slice once, with byte enables, so tail,
prestart and masked-off elements are left undisturbed without reading vd. A
write buffer of twelve slices holds the results until ``vrf_wr_grant``. The
issue stage counts buffer credits, so the pipeline never stalls. vxsat is ORed
over the active elements of the micro-op and reported with its completion.

Scoreboard protocol
-------------------

A slice is requested only with ``seq_rdp_ok`` and written only with
``seq_wrp_ok`` for its tag and slice. A source slice is broadcast as read when
its last read request is granted. That is after both halves of a widening
source have been fetched (one read serves both), after both reads of a slice
that two operands name, and for v0 after the last vs2 slice. A destination
slice is broadcast when its write is granted, and the completion follows the
last write broadcast by one cycle.

======================  ===================================================
port                    meaning
======================  ===================================================
seq_imul_valid          launch from the ALU queue
imul_ready              queue has a free entry (not dependent on the valid)
imul_rd_* / vrf_rd_*    requesters 0 vs1, 1 vs2 (with v0 bits), 2 vd
imul_wr_* / vrf_wr_*    one writer, held until granted
imul_rdb_*              read broadcast, a set of slices of one tag
imul_wrb_*              write broadcast, one slice a cycle
imul_cmp_*              completion with vxsat
======================  ===================================================

Rate and latency
----------------

A multiply result reaches the write buffer seven cycles after its step issues.
In the unit testbench a stream of 64 dependent ``vmul.vv`` at SEW 32 and LMUL 8
writes 1024 slices in 1024 cycles, one slice a cycle, measured from the first
to the last write.

``make synth-bv_imul`` synthesizes the unit alone (273,834 cells) and times it at
the slow corner before placement, with a quarter-period budget on every port. Its
worst setup slack is 640.3 ps, from ``seq_wr_ok`` through the write buffer to
``imul_wr_valid``, so no path is below the 500 ps we keep for wires and the
pipeline keeps its seven stages. The worst paths that start and end inside the
unit keep 807.6 ps (the divider load flag into the result registers of the
dividers), and the multiply lanes keep 990.0 ps or more. Place and route has not
been run.

That figure predates the current RTL and the shared port budgets. ``make
synth-bv_imul`` was started on the current RTL but its synthesis step was terminated
during technology mapping, after about an hour on a shared machine, so the unit has no
current figure before placement.

Verification
------------

``make -f dv/imul/imul.mk test-imul`` runs ``tb_imul`` with the bound checker
``bv_imul_chk``. The shared ``dv/common/bv_tb_unit_env.sv`` holds a behavioural register file with bank
conflicts, random grant delays and the two-cycle read latency, and a sequencer
model that grants ``seq_rdp_ok`` and ``seq_wrp_ok`` from the scoreboard rules
after random delays. Expected values come from an element-level model of the
RVV 1.0 definitions in ``dv/imul/tb_imul_model.svh``. Every group checks the
register file, vxsat per completion, that no access leaves the micro-op's read
or write set, and that every slice of both sets was broadcast before
completion.

The directed groups run every operation at every legal SEW under each vxrm,
and corner groups put the most negative value against -1, zero and itself for
the divides and ``vsmul``. Operands are biased to 0, 1, -1, the extremes and
the vsmul rounding ties. Random groups of mixed micro-ops on a small register
pool follow, every 25th with a reset in mid-traffic. The run fails unless zero
divisors, divide overflows and vsmul saturations were all reached.
