bv_perm permutation, reduction and mask unit
============================================

bv_perm has the shared unit queue ``bv_uop_queue`` (two entries and three
``bv_vrf_req`` requesters), a step engine and the shared write buffer ``bv_wr_buf``.
A micro-op is decoded at launch, so each entry holds the decoded fields and the slice
run of every operand. The step engine takes the entry at the issue pointer and works
on it while it is the head. It first loads the short operands into local
buffers: the mask registers (at most two slices each), element 0 of ``vs1`` for a
reduction and element 0 of ``vs2`` for a scalar move. It then produces one result
a cycle: one mask slice, one destination slice of ``viota``, ``vid`` or a slide, or
one reduced ``vs2`` slice. FP reductions run in their own engine instead (see
below). The requesters do not wait for the step engine. Each one walks the queue
in order, and once it has read its operand of the head entry it starts on the
other entry, so the next micro-op's first slices are already queued when the step
engine reaches it.

Results enter the write buffer, which requests each slice once ``seq_wrp_ok``
allows it and broadcasts the slice one cycle after the register file grant. Every
slice the unit writes is written once and whole for its micro-op, so it can be
broadcast at once. The last entry of a micro-op completes it two cycles after its
grant, or, for an entry that writes nothing, two cycles after it reaches the head.
Such entries carry the completion of micro-ops that end without a write (for
example ``vcpop.m`` or a slide with nothing to write) and the scalar result, which
goes out on ``perm_xres_data`` in the cycle of the completion. The read set is
broadcast when the step engine releases the entry, because by then every slice of
it has been read. The sequencer clears the rest of the write set at completion.

A slide, gather, ``vcompress`` or integer reduction releases its entry in the
cycle of its last step and the next micro-op starts in the next cycle. Its last
write is marked as the micro-op's last, and the tree, shifter or write buffer
drains behind the next micro-op. Two integer reductions in a row share the tree,
because every slice carries its operation, its start value and its destination
through the tree levels. Any other micro-op after an integer reduction waits until
the tree is empty, so results always enter the write buffer in program order. FP
tree reductions follow each other the same way (see below). The other micro-ops
end in a tail cycle, in which the unit waits for its last mask result, count or
``vcompress`` remainder and puts a completion entry into the write buffer.

Modules
-------

``bv_perm.v`` holds the step engine: the current micro-op, the step registers, the
hand-over and the tail, and the steps of the mask operations, ``viota``, ``vid`` and
gathers. The other parts sit in modules of their own.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``bv_perm_front``
     - Launch decoder (``bv_perm_dec``), unit queue with its requesters, and the operand
       buffers with their preload counts
   * - ``bv_perm_slide_win``
     - Slide window (the lower source slice and its priming) and the slide step
       (``bv_perm_slide``)
   * - ``bv_perm_reduce``
     - Start values and active elements of the reductions, the integer tree
       (``bv_perm_red``) and the FP engine (``bv_perm_fred``)
   * - ``bv_perm_move``
     - Scalar moves into and out of element 0
   * - ``bv_perm_push``
     - ``vcompress`` counting and remainder flush (``bv_perm_compress_ctl`` around
       ``bv_perm_compress``), the push stage, the write buffer and completion

The instance paths in the timing tables below were taken before this split. The queue
is now ``u_front.u_queue``, the write buffer ``u_push.u_wb``, the integer tree
``u_reduce.u_red`` and the ``vcompress`` counts sit in ``u_push.u_compress_ctl``.

Micro-op queue
--------------

bv_perm runs the queue with its ``RELEASE`` and ``PASSES`` options. The step engine
frees the head itself (``head_release``) in the cycle it releases the micro-op, and the
queue broadcasts the micro-op's whole read set one cycle later. A slice can not be
broadcast at its last read as in the other units, because a gather reads the ``vs2``
group once per destination slice.

A gather's entry carries its number of destination slices less one as the pass count,
and requesters 1 and 2 walk their runs once per pass. Requester 1 reads the same ``vs2``
group on every pass. Requester 2 reads the index slices of the pass: the run of the
first pass comes from the launch decoder with the rest of the jobs, and that of each
later pass is formed from the entry requester 2 is on and loaded into a register at the last grant of the pass before, so
the next pass starts in the following cycle from registers. For example
``vrgather.vv`` at SEW 32 and LMUL 2 with vl = 16 has two passes. Requester 1 reads
``vs2`` slices 0 to 3 twice, and requester 2 reads slice 0 of ``vs1`` and then slice 1.
The ``.vx`` and ``.vi`` forms have no index run, so requester 2 is done at once.

The queue tells the step engine which requesters are done with the head. The tail
cycle looks at the requesters done in an earlier cycle, and the hand-over at the last
step also counts a requester whose run on the head needs no read. A last grant of the
same cycle is not counted, because the register-file grant comes too late in the cycle
to decide a hand-over. This costs no cycle, since the last step uses its last operand
slice at least three cycles after that slice's grant. A requester presents the next
entry's run in the cycle after its launch, or in the cycle after its last grant on the
entry before.

Operations
----------

=============================================  =====================================================
operation                                      how it runs
=============================================  =====================================================
``vmv.x.s``, ``vfmv.f.s``                      element 0 of ``vs2`` on ``perm_xres_data``
``vmv.s.x``, ``vfmv.s.f``                      element 0 of ``vd`` by byte enables
``vcpop.m``, ``vfirst.m``                      one mask slice a step, result on ``perm_xres_data``
``vmand`` ... ``vmxnor`` (all eight)           one mask slice a step, merged with the old ``vd``
``vmsbf``, ``vmsif``, ``vmsof``                one mask slice a step, merged with the old ``vd``
``viota``, ``vid``                             one destination slice a step
slides (all eight forms)                       one destination slice a step from a two-slice window
``vrgather``, ``vrgatherei16``                 one destination slice per pass over the ``vs2`` group
``vcompress``                                  one ``vs2`` slice a step, a destination slice when full
``vredsum`` ... ``vredmax``, ``vwredsum[u]``   one ``vs2`` slice a step into a pairwise tree
``vfredusum``, ``vfredmin``, ``vfredmax``      one ``vs2`` slice a step into an FP tree
``vfwredusum``                                 one ``vs2`` slice a step into an FP tree
``vfredosum``, ``vfwredosum``                  one active element per adder latency (five cycles)
=============================================  =====================================================

A mask operation reads the old destination (``vd``) and writes each of its mask
slices once, all 32 bytes enabled, so bits outside the body keep their value.
For ``vmsbf``, ``vmsif`` and ``vmsof`` the search for the first set bit sees the
active bits of ``vs2`` only, and a found flag is carried from the first mask
slice to the second. ``viota`` counts the set bits of active elements only (RVV
1.0 masked example). Masked operations on mask sources read v0 as a data
operand on requester 0; reductions take their v0 bits beside each ``vs2`` slice.

Integer reductions extend each element to 64 bits (signed for ``vredmin``,
``vredmax`` and ``vwredsum``) and combine the active elements of a slice in a
five-level pairwise tree with a register after every level, so a stage holds one
64-bit add or compare. The slice's value is folded into the accumulator after the
fifth level, and the result is written once the tree is empty. Inactive elements
enter as the identity of the operation. The final value is truncated to the
destination width. The operation, the start value, the tag, ``vd`` and the
destination width travel beside each slice, and the first slice of a reduction
folds into its start value instead of the accumulator. The start value is only
needed at the end of the tree, so the first step may take it from requester 0 in
the same cycle.

``vcpop.m`` counts the active bits of a mask slice in 16-bit groups in the step
cycle and adds the sixteen group counts to its total in the next one. The prefix
OR of ``vmsbf``, ``vmsif`` and ``vmsof`` is a log-depth network of eight OR
levels. The mask result merged from it is registered, so a mask slice enters the
write buffer one cycle after its step. ``vfirst.m`` takes its lowest set bit from
the same prefix OR (a bit with no set bit below it) instead of a 256-bit
increment. ``bv_perm_mask`` holds this logic with the registers behind it (the
found flag of the search, the mask result, the group counts, the total and the
first position), so it can be synthesized and timed alone.

Slides
------

A slide by ``OFFSET`` elements moves every byte by B = ``OFFSET`` x SEW/8, so
destination slice *k* is a 32-byte window of source slices *k* + B/32 and
*k* + B/32 + 1 (down) or *k* - B/32 - 1 and *k* - B/32 (up). Requester 1 reads
the needed source slices once, in order, and the step engine keeps the lower one
of the pair, so after one priming read every step takes one new source slice
and writes one destination slice (``bv_perm_slide``: a funnel shift of the pair,
the scalar insertion of the ``1up``/``1down`` forms, and the byte enables of
[first, vl) and v0). ``OFFSET`` is first clamped to VLMAX, which keeps B within
a group of 512 bytes and changes no result. Source slices outside the operand's
read set, and for ``vslidedown`` the bytes at or past VLMAX (a fractional LMUL),
read as zero. For example ``vslidedown`` at SEW 32 by 10 has B = 40: destination
slice 0 takes bytes 8 to 31 of source slice 1 and bytes 0 to 7 of source
slice 2. The v0 bits come from requester 0 before the first step. When a slide
follows another micro-op that hands over at its last step, its priming read is
done in the hand-over cycle, provided the last step leaves requester 1's queue
free or the slide's first window slice is zero. Otherwise it costs one cycle.

Gathers
-------

A gather builds one destination slice per pass over the whole ``vs2`` group
(the slices that hold VLMAX elements), so it takes one source slice a cycle and
source slices x destination slices cycles in all. Requester 1 reads the ``vs2``
group once per destination slice and requester 2 reads the index slices of that
destination slice: slice *k* of ``vs1`` for ``vrgather.vv``, and bytes
*k* x (64 >> SEW) onward of the 16-bit index group for ``vrgatherei16`` (two
slices at SEW 8, a half or a quarter slice at SEW 32 and 64). ``bv_perm_gather``
decodes every index into a source slice and an element, and while the ``vs2``
slices stream past each destination element takes its bytes from the slice that
holds it. An index at or past VLMAX matches no slice and leaves the element 0.
The ``.vx`` and ``.vi`` forms read no index slices. The write takes the byte
enables of the slides (elements from ``vstart`` to vl, v0). The index slice of a
pass is taken in the cycle of the pass's first source slice and feeds the network
directly in that cycle, so the passes follow each other without a gap. Only
``vrgatherei16`` at SEW 8, whose pass needs two index slices, takes one extra
cycle per pass for the first of them.

vcompress
---------

``vcompress`` preloads its selection mask (``vs1``, one or two slices) on
requester 0 and streams the ``vs2`` slices below vl on requester 1, one a step.
The first step may run in the cycle that the last mask slice leaves the queue,
because that slice goes straight to ``bv_perm_compress`` as well as into its
buffer, so a ``vcompress`` with a mask of one slice behind another loses no cycle.
A mask of two slices (SEW 8 at LMUL 8 with vl above 256) takes one cycle more for
its first slice.
``bv_perm_compress`` packs the selected elements of the slice to the bottom by
their prefix count and appends them behind the elements still pending from
earlier slices (at most one slice less one element). The elements of a step below
vl come from a register that counts down from vl by one slice of elements a step,
so the popcount of the selection bits starts from registers. Integer reductions take
their active elements from the same register. When the pending elements
fill a destination slice it is written with every byte enabled and the rest
moves down. After the last source slice the remaining elements, if any, are
written with byte enables for them alone, so every element from the count of
selected bits on keeps its value. Their byte enables are formed in the cycle after the
step, from the registered count. When the last source slice also fills a
destination slice, the remainder is a second write of that step. It waits in a
register until the write buffer has room, and the first step of the next
micro-op waits for it, which costs one cycle. The preload of the next mask
still runs in that cycle.

FP reductions
-------------

``bv_perm_fred`` takes the ``vs2`` slices from requester 1 with their mask bits.
The unordered sums, ``vfredmin`` and ``vfredmax`` take one slice a cycle, and the
ordered sums one active element per adder latency, which their order allows.

Every addition is done by ``bv_perm_fadd``, a five-stage FP adder (unpack and
compare, align, add, normalize, round and pack). Both operands are in one format
and the sum is rounded once to the destination format with ``frm``, which is the
same format or, for the first level of a widening sum, the format twice as wide.
An operand can be an empty node. A lone value then passes through exactly,
converted to the destination format, so every level of the tree has the same
latency. The adder raises NV, OF and NX. It never raises UF, because a sum that is
tiny is exact when neither operand is wider than the result.

The unordered sums follow the tree of the custom instructions document (section
Unordered FP reductions). A slice holds 16, 8 or 4 elements at SEW 16, 32 or 64,
so its elements are always the leaves of a complete subtree, and the slices are
the leaves of the tree above it. The elements of a slice enter a four-level adder
tree (8, 4, 2 and 1 adders) whose root is the slice's node. At SEW 32 and 64 the
upper levels only pass the node up. The slice nodes are then paired by three
cross-slice adders, one per level, each holding the even node until its partner
arrives. A node that is last in its stream is paired with an empty node. The
first node that is alone in its stream (first and last) is the root of the whole
tree, and a shared adder adds it to ``vs1``\ [0]. If the root is empty, the
result is ``vs1``\ [0] unchanged. The shared adder also makes the fourth
cross-slice pairing (LMUL 8 gives 16 slice nodes) and runs the ordered sums, which
never overlap with the tree.

For example, ``vfredusum`` at SEW 32, LMUL 2 and vl = 20 reads three slices. The
in-slice trees give the nodes of elements 0 to 7, 8 to 15 and 16 to 19. The first
cross-slice adder adds the first two and passes the third (last, with no partner),
the second cross-slice adder adds those two results, which are first and last in
its stream, and that sum is the root.

The unit has 19 adders. One slice a cycle at SEW 16 needs 15 additions a cycle
inside the slice, so the in-slice tree can not be smaller. Only the adders that
can see an FP64 result are built 64 bits wide: 8 of the 15 (the first four of
level 1, two of level 2, one of level 3 and the last), because a slice has at
most four FP64 leaves or eight FP32 leaves widened to FP64. The other 7 stop at
FP32. The cross-slice levels get an adder each, rather than sharing one, because
their operands become ready in cycles that collide when the reads stall, and
sharing one would need a scheduler with buffers for the waiting pairs.
Without FP16 the in-slice tree has three levels (7 adders, 11 in all), and without
FP64 every adder is 32 bits wide. In ``make synth-bv_perm_fred`` an adder that reaches FP64
takes about 5,300 cells and one that stops at FP32 about 2,700 to 2,900, and the 19
adders are 83,255 of the 98,136 cells of ``bv_perm_fred``.

``vfredmin`` and ``vfredmax`` use a compare-select tree of the same shape with one
level a cycle (15 compare-selects), and fold each slice node into the accumulator,
which starts as ``vs1``\ [0]. Minimum and maximum do not depend on the order, so
no cross-slice tree is needed. A compare-select raises NV for a signaling NaN,
returns the number when one operand is NaN and the canonical NaN when both are,
and orders -0 below +0.

The ordered sums walk the active elements in order. The next active element is
widened exactly to the destination width in a register ahead of the shared adder
(a signaling NaN stays signaling, so the addition raises NV as the widening
would), and the adder's result is fed back to its input in the cycle it comes
out, so an element goes in every five cycles.

Two tree reductions in a row (``vfredusum``, ``vfwredusum``, ``vfredmin`` or
``vfredmax``) with the same operation, SEW, ``frm`` and vl overlap. The second
starts in the cycle the first one's last slice enters the trees, takes its
``vs1``\ [0] from requester 0 afterwards, and its slices wait for that value.
Every node carries the flags raised at and below it, a stream that ends with its
last node leaves the cross-slice adder empty for the next one, and the first slice
of a compare-select reduction folds into its own start value. Both reductions have
the same tree shape, so their roots, results and write buffer entries come in
order. The start values and the destinations of at most four reductions wait in a
small queue. An empty root goes through a five-stage delay line beside the shared
adder, so it can not overtake the root ahead of it. Any other micro-op waits until
the FP engine is empty.

The flags of every addition and compare-select are ORed and reported with the
completion. Empty nodes raise nothing, so an instruction with no active element
raises no flag. An inner node that passes a signaling NaN up already raises NV and
gives the canonical NaN, which is what the root addition would do with it.

Results
-------

This section gives what the unit writes, for the reference model and the tests. Every
rule below holds in every build; an FP form exists only for the formats the build has.
In the tables, *i* is an element index, ``OFFSET`` the slide amount and VLMAX =
LMUL x VLEN/SEW.

Common rules
^^^^^^^^^^^^

* Every destination element that is not written by the rules below keeps its old value
  (tail and mask undisturbed). No instruction of the unit ever writes an agnostic
  pattern.
* A masked instruction writes only the active elements, those whose bit in v0 is set.
  Inactive elements are never read as data for a result and never raise a flag.
* With vl = 0, or with ``vstart`` >= vl, no vector register is written (reductions
  included) and no flag is raised. ``vmv.x.s`` and ``vfmv.f.s`` still return element 0.
* ``vstart`` other than 0 is an illegal instruction for reductions, ``vcompress``,
  ``viota``, ``vcpop.m``, ``vfirst.m``, ``vmsbf``, ``vmsif`` and ``vmsof``. Slides and
  gathers honour ``vstart``: elements below it keep their value.
* An FP scalar operand (``vfslide1up``, ``vfslide1down``, ``vfmv.s.f``) that is not
  NaN-boxed for SEW (the bits above SEW are not all ones) is used as the canonical NaN
  of SEW. ``vfmv.f.s`` returns element 0 NaN-boxed to 64 bits, ``vmv.x.s`` returns it
  sign-extended. ``vmv.s.x`` takes the low SEW bits of ``rs1``.

Slides
^^^^^^

``OFFSET`` is ``x[rs1]`` as an unsigned 64-bit number for the ``.vx`` forms and the
zero-extended 5-bit immediate for the ``.vi`` forms. The scalar of ``vslide1up`` and
``vslide1down`` is the low SEW bits of ``x[rs1]``.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Active element *i*, ``vstart`` <= *i* < vl
   * - ``vslideup``
     - vd[*i*] = vs2[*i* - ``OFFSET``] for *i* >= ``OFFSET``; elements below ``OFFSET``
       keep their value, so an ``OFFSET`` >= vl writes nothing
   * - ``vslidedown``
     - vd[*i*] = vs2[*i* + ``OFFSET``] if *i* + ``OFFSET`` < VLMAX, else 0. Source
       elements from vl up to VLMAX - 1 are read; an ``OFFSET`` >= VLMAX gives 0 in every
       active element
   * - ``vslide1up``, ``vfslide1up``
     - vd[0] = scalar, vd[*i*] = vs2[*i* - 1] for *i* > 0
   * - ``vslide1down``, ``vfslide1down``
     - vd[vl - 1] = scalar, vd[*i*] = vs2[*i* + 1] for *i* < vl - 1

For example, at SEW 32, LMUL 1 and vl = 16, ``vslidedown.vi v1, v2, 14`` writes
v2[14], v2[15] and then fourteen zeros, and ``vslideup.vx`` with ``x[rs1]`` = 2^63
leaves ``v1`` unchanged. ``vslideup``, ``vslide1up`` and ``vfslide1up`` with ``vd``
overlapping ``vs2`` are illegal instructions, as is any masked slide whose ``vd`` group
contains v0. The down slides may overlap their source.

Gathers and vcompress
^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Instruction
     - Result
   * - ``vrgather.vv``
     - vd[*i*] = vs2[vs1[*i*]] if vs1[*i*] < VLMAX, else 0; the index is vs1[*i*] at
       SEW, unsigned
   * - ``vrgather.vx``, ``.vi``
     - every active vd[*i*] = vs2[``x[rs1]``] (64-bit unsigned) or vs2[``uimm``], or 0
       when that index is >= VLMAX
   * - ``vrgatherei16.vv``
     - as ``vrgather.vv`` with 16-bit unsigned indices at any SEW; ``vs1`` has
       EEW 16 and EMUL = (16/SEW) x LMUL, which must be legal (1/8 to 8) and aligned
   * - ``vcompress.vm``
     - the elements vs2[*i*], *i* < vl, whose bit *i* of ``vs1`` is set, are packed in
       order into vd[0], vd[1], ...; every vd element from the count of set bits on keeps
       its value

A gather index is compared with VLMAX, not with vl, so an index between vl and VLMAX
reads that element of ``vs2``. The gathers and ``vcompress`` are illegal when ``vd``
overlaps ``vs2`` or ``vs1`` (for ``vcompress``, ``vs1`` is the one mask register).
``vcompress`` must be unmasked (``vm`` = 1); its bit source is ``vs1``, never v0.

Reductions
^^^^^^^^^^

A reduction reads element 0 of ``vs1`` and the active elements of ``vs2`` below vl and
writes element 0 of ``vd`` only. The widening forms read ``vs1`` and write ``vd`` at
2 x SEW. When no element is active (vl > 0) the result is ``vs1``\ [0] unchanged, bit
for bit, and no flag is raised.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Result
   * - ``vredsum`` ... ``vredmax``
     - ``vs1``\ [0] combined with every active element, modulo 2^SEW
   * - ``vwredsumu``, ``vwredsum``
     - elements zero-extended (``vwredsumu``) or sign-extended (``vwredsum``) to
       2 x SEW, summed modulo 2^(2 x SEW) with ``vs1``\ [0]
   * - ``vfredosum``
     - acc = ``vs1``\ [0], then acc = acc + vs2[*i*] for every active *i* in increasing
       order, each addition rounded once to SEW with ``frm``
   * - ``vfredusum``
     - ``vs1``\ [0] + root of the pairwise tree fixed in the custom instructions
       document (section Unordered FP reductions), each addition rounded once with
       ``frm``
   * - ``vfredmin``, ``vfredmax``
     - the minimum or maximum of ``vs1``\ [0] and the active elements with the rules of
       ``vfmin`` and ``vfmax``: a NaN operand is ignored when the other is a number,
       -0 is below +0, and only NaNs give the canonical NaN
   * - ``vfwredosum``, ``vfwredusum``
     - as ``vfredosum`` and ``vfredusum`` with every active element first widened
       exactly to 2 x SEW (FP16 to FP32, FP32 to FP64); the additions round at 2 x SEW

The additions follow IEEE 754: x + (-x) is +0 except under RDN, where it is -0, and
-0 + -0 is -0 in every mode, so an ordered sum of only -0 terms starting from
``vs1``\ [0] = -0 is -0. Every NaN produced by an addition is the canonical NaN of the
destination width. fflags of a reduction are the OR of the flags of every addition,
comparison and widening it performs (NV for a signaling NaN operand or for
infinity - infinity, OF, UF and NX from rounding with tininess after rounding), and
they are reported once, on the instruction's completion.

Ports
-----

The ports are those of the interface definition for bv_perm: launch
(``seq_perm_valid``, ``perm_ready``), three requesters (0 ``vs1`` or v0, 1
``vs2``, 2 the old ``vd``), one writer, one read and one write broadcast, one
completion with ``perm_cmp_fflags`` (the flags of an FP reduction, 0 for every
other operation) and the scalar result (``perm_xres_valid``, ``perm_xres_data``),
which is pulsed once per XD micro-op, in the cycle of its completion.
``perm_ready`` is low in the first cycle after reset, so a launch presented in that
cycle is taken in the next one. The sequencer never launches in that cycle.

Limits
------

The step engine runs one micro-op at a time, and the queue has two entries, so a
short micro-op pays part of the read latency: at LMUL 1 a reduction or slide of two
slices takes 3 to 3.5 cycles back to back (``make test-top``, ``perf_perm_ired``
and ``perf_perm_slide``). Mask operations, ``viota``, ``vid``, the scalar moves, the ordered
FP sums and any micro-op after an integer or FP reduction of another kind end in a
tail cycle and start the next one from the idle state.

Timing
------

The trees are timed one submodule at a time, right after synthesis, at the slow
corner. ``make synth-bv_perm_red``, ``make synth-bv_perm_mask`` and
``make synth-bv_perm_fred`` synthesize ``bv_perm_red``, ``bv_perm_mask`` or
``bv_perm_fred`` alone with the OpenROAD flow and the unit's SDC, print the flow's
report and then the worst setup slack into every register group and at the
outputs (``syn/perm_groups.tcl``). The SDC charges a quarter period to every input
and every output, so a path from an input or to an output is timed against less
than it has inside bv_perm, where these submodules sit between registers and
short multiplexers.

.. list-table:: Slack before placement, slow corner, 2.5 ns
   :header-rows: 1

   * - Submodule (cells)
     - Path
     - Slack
     - Make target
   * - ``bv_perm_red`` (31,038)
     - first tree level, from the inputs
     - 612 ps
     - ``make synth-bv_perm_red``
   * - ``bv_perm_red``
     - tree levels 2 to 5, accumulator
     - 1,162 ps or more
     - ``make synth-bv_perm_red``
   * - ``bv_perm_mask`` (9,715)
     - population count, inputs to the 16 group counts
     - 950 ps
     - ``make synth-bv_perm_mask``
   * - ``bv_perm_mask``
     - population count, group counts to the total
     - 1,540 ps
     - ``make synth-bv_perm_mask``
   * - ``bv_perm_mask``
     - prefix OR to the ``vfirst`` position
     - 924 ps
     - ``make synth-bv_perm_mask``
   * - ``bv_perm_mask``
     - prefix OR to the mask result register
     - 927 ps
     - ``make synth-bv_perm_mask``
   * - ``bv_perm_mask``
     - search flag, mask result to the output
     - 1,073 ps, 1,607 ps
     - ``make synth-bv_perm_mask``
   * - ``bv_perm_fred`` (98,136)
     - every path, the worst being stage 1 of a first-level adder (SEW register,
       leaf selection, exponent difference)
     - 805 ps
     - ``make synth-bv_perm_fred``
   * - ``bv_perm_fred``
     - cross-slice and shared adders, compare-select tree, control
     - 1,195 ps or more
     - ``make synth-bv_perm_fred``
Every path of ``bv_perm_mask`` keeps more than 900 ps. The prefix OR had 316 ps
when the merged mask result left the module unregistered, because the path was
charged a quarter period at both ends. The result is now registered inside the
module, which costs each mask write one cycle and no rate, since the slices of a
mask operation still leave one a cycle. The ``bv_perm_red`` and ``bv_perm_fred``
figures above were measured before their trees carried the fields of each
reduction beside its slices, and were not measured again.

``make synth-bv_perm`` synthesizes and times the whole unit. It gives 298,803 cells
and 37,142 square micrometres, and a worst setup slack of 417.2 ps. The step engine
keeps copies of the step register's decisions (last step, first step) and a copy of
the step for the gather pass, and a register counts down the elements of each step
below vl, so neither the integer tree nor the ``vcompress`` popcount starts from the
step register. The counts after a ``vcompress`` step need one add or compare after the
element count, the remainder's byte enables are formed a cycle after the step, and the
flush registers load at every last step. Before these changes the worst slack was
153.3 ps, from the step register through the ``vcompress`` element count into the
write buffer's reservation count.

The worst paths now start at a read pointer of the queue. The first ``vcompress`` step
takes its last selection slice straight from requester 0's queue, and the popcount,
the fill decision and the reservation follow in the same cycle. Paths into the integer
tree start at requester 1's read pointer. These paths keep less than the 500 ps we
leave for wires before placement, so that margin is still missed in bv_perm. The whole
build was not synthesized again with these changes. The worst slack into the
registers of each part is given below.

.. list-table:: Ten worst paths of ``make synth-bv_perm``, slow corner, 2.5 ns
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
   * - ``u_queue/g_req[0].u_req/rd_ptr[1]``
     - ``u_wb/wres[3]``, ``[2]``, ``[1]``, ``[0]``
     - 417.2, 423.7, 454.9, 502.1
   * - ``u_queue/g_req[0].u_req/rd_ptr[1]``
     - ``cmp_need[3]``
     - 523.3
   * - ``u_queue/g_req[1].u_req/rd_ptr[1]``
     - ``u_red/level1[0][233]`` to ``[237]``
     - 551.7

.. list-table:: Worst setup slack into each part (``make synth-bv_perm``)
   :header-rows: 1

   * - Part
     - Cells
     - Slack (ps)
   * - write buffer (``u_wb``)
     - 17,782
     - 417.2
   * - integer tree (``u_red``)
     - 29,687
     - 551.7
   * - queue and requesters (``u_queue``)
     - 39,195
     - 612.0
   * - FP engine (``u_fred``)
     - 100,377
     - 851.5
   * - gather stage (``u_gather``)
     - 31,798
     - 960.5
   * - mask step (``u_mask``)
     - 9,565
     - 961.0
   * - ``bv_perm_compress`` (``u_compress``)
     - 20,155
     - 999.2

The step engine's own registers are not listed apart. Their worst path is the one into
``cmp_need`` above.

The element step of ``viota`` and ``vid`` (``bv_perm_elem``) and the launch decoder
(``bv_perm_dec``) have no registers and are layout pieces of their own, timed against a
virtual clock. Both sit right between registers of the unit. The element step reads
the current micro-op, the step's selects, the operand buffers and the ``viota`` count,
and its results enter the push stage and the count through one multiplexer. Every field of
the decoder goes straight into an entry register of the queue, since the decoder
also forms the index run of a gather's first pass and its pass count. The SDC
therefore gives them budgets of their own (see the implementation document). The
slide offset is clamped to VLMAX by testing the scalar's bits from VLMAX's exponent up,
and the shifted and compared forms of the clamped and the unclamped offset are formed
side by side, so the clamp only selects among them.

The mask bits of a ``viota`` step are the 32-bit word of the group's mask that holds
the step's elements, shifted by a multiple of four elements, because a slice of E
elements starts at element k*E and E is at least four. Beside the step register,
bv_perm keeps the step's first element (``step_base``), the word and the shift as
one-hot selects (``step_word_hot``, ``step_shift_hot``) and the SEW as a one-hot copy
(``cur_sew_hot``), and the bound checker compares them with the step register and the
SEW field in every cycle of a micro-op. The move is then a 16-way AND-OR and an 8-way
shift from registers. It used to be a 512-bit shift by an amount formed from the SEW
field, which took 12,461 cells and kept 537.6 ps before placement, and missed setup by
37.0 ps after routing. Now the piece routes with 249.4 ps of setup slack at the slow
corner (``make -C syn pnr-bv_perm_elem``).

.. list-table:: Pieces without registers, slow corner before placement, 2.5 ns
   :header-rows: 1

   * - Piece (cells)
     - Budgets (input, output)
     - Slack
     - Make target
   * - ``bv_perm_elem`` (6,025)
     - 400 ps, 150 ps
     - 643.3 ps, from a word select through the mask word, the prefix count and the
       pack to ``data``
     - ``make -C syn synth-bv_perm_elem``
   * - ``bv_perm_dec`` (1,151)
     - 625 ps, 150 ps
     - 686.0 ps, from the scalar operand through the slide geometry to requester 1's
       last slice
     - ``make -C syn synth-bv_perm_dec``

With a quarter period on every port, as before, the element step missed by 162.4 ps
and the decoder kept 16.4 ps. The budgets come from ``make synth-bv_perm`` on the RTL
before the decoder change, where the worst path through the element step (from the
step register into the ``viota`` count) keeps 595.9 ps and the worst through the
decoder (from the launch port into the queue's last-slice register of requester 1)
keeps 609.3 ps. That run's worst path in the unit keeps 391.8 ps, from the preload
count through the ``vcompress`` step into the write buffer's reservation count.

Verification
------------

``make test-perm`` runs ``dv/perm/tb_perm.sv`` through the unit's ports on the
environment that the unit testbenches share (``dv/common/bv_tb_unit_env.sv``): a
behavioural register file with bank conflicts, random read and write grants and the
two-cycle read latency, and a sequencer model that grants ``seq_rdp_ok`` and
``seq_wrp_ok`` from the scoreboard rules after random delays and launches the micro-ops
in order with random gaps. The environment checks every read and write against its
permission, that reads stay in the micro-op's read set and never follow its read
broadcast, that each slice is written at most once, that broadcasts name pending
slices, and the order, fflags and read broadcasts of every completion. bv_perm turns on
three more checks in it: every scalar result comes in the cycle of its XD micro-op's
completion with the model's value, every v0 slice read as a mask is in the read set and
not yet released, and a write request keeps its slice, tag, data and byte enables until
its grant. Because the sequencer clears unwritten write-set slices at completion, a
write-set slice of bv_perm need not be broadcast.

Expected values come from an element-level model written from RVV 1.0
(``dv/perm/tb_perm_model.svh``), whose FP arithmetic is the reference model's
(``dv/ref/bv_ref_fp.svh``). The testbench also stands in for the dispatcher's no-op rule:
an instruction with vl = 0 or ``vstart`` >= vl sends no micro-op, except ``vmv.x.s`` and
``vfmv.f.s``, and leaves the model's registers as they are. Each test starts from reset
and ends by comparing the whole register file, and the random tests present their first
request in the unit's first cycle after reset. Every run prints the number of checks that the environment and the
testbench evaluated.

.. list-table:: Tests of ``make test-perm``
   :header-rows: 1

   * - Test (seed)
     - What it runs
   * - ``mask_logic`` (11), ``mask_set_first`` (12), ``cpop_first`` (13), ``iota_id`` (14),
       ``scalar_moves`` (15), ``int_reductions`` (16), ``slides`` (19),
       ``fp_reductions`` (20), ``gathers`` (21), ``compress`` (22)
     - 300 to 600 random instructions of one family at every SEW and LMUL, masked and
       unmasked
   * - ``mixed`` (17)
     - 600 random instructions of every family
   * - ``vl_vstart`` (25)
     - 600 random instructions of every family, with vl = 0 one time in eight and
       ``vstart`` at 0, below vl, at vl - 1, at vl and past vl wherever RVV 1.0 allows a
       nonzero ``vstart``
   * - ``write_backpressure`` (26)
     - 400 random instructions of every family with the write grant withheld in bursts
       of up to 64 cycles
   * - ``fp_corner`` (23)
     - ``vfredosum`` and ``vfredusum`` on signed zeros and NaNs under every rounding mode
   * - ``fred_rate`` (24)
     - every FP reduction at LMUL 8 and vl = VLMAX, with every grant given at once
   * - ``reset_mid_traffic`` (18)
     - a reset 25 cycles into a stream of reductions, ``viota``, mask logic and
       ``vcpop``, then 20 more instructions
   * - ``reset_mid_op`` (27)
     - 16 rounds of 12 instructions of every family cut by a reset 2 to 120 cycles
       after they start, under write bursts of up to 64 or 8 cycles, each followed by
       12 instructions that run to the end and are checked

Every 40 to 200 cycles the random tests draw again whether grants are delayed (three
times in four) and the longest burst of withheld write grants (none, 2 or 8 cycles, and
in ``write_backpressure`` none, 16 or 64 cycles). Slides and gathers draw fractional LMUL, nonzero
``vstart`` and offsets or indices at, past and far past VLMAX. The FP reductions draw
every rounding mode and registers filled with signed zeros, infinities, quiet and
signaling NaNs, tiny and huge values. The FP corner test runs ``vfredosum`` and
``vfredusum`` under every rounding mode on all -0 terms (-0), +0 and -0 terms (-0 under
RDN only, +0 otherwise), an active signaling NaN (canonical NaN and NV), a quiet NaN
(canonical NaN, no NV) and a masked-off signaling NaN (no NV), and checks those results
against their IEEE 754 values as well as the model. The reset tests also check that
every output is low from the second cycle of a reset on. Note that bv_perm keeps
``perm_ready`` low in its first cycle after reset, so the request that meets that cycle
is taken in the next one.

The rate test (``fred_rate``) runs every FP reduction at LMUL 8 with vl = VLMAX,
unmasked, with every grant given at once, and prints the cycles from the launch
handshake to the completion and the cycles over which the 16 ``vs2`` slices are read. For the
unordered forms those 16 reads must fit in 18 cycles, or the test fails. The
results are checked against the model like every other test.

.. list-table:: FP reductions at LMUL 8, vl = VLMAX (``make test-perm``, ``fred_rate``)
   :header-rows: 1

   * - Instruction
     - SEW
     - Cycles, launch to completion
     - Cycles over which 16 ``vs2`` slices are read
   * - ``vfredusum``
     - 16, 32, 64
     - 73
     - 16
   * - ``vfwredusum``
     - 16, 32
     - 73
     - 16
   * - ``vfredmin``, ``vfredmax``
     - 16, 32, 64
     - 31
     - 16
   * - ``vfredosum``
     - 16 / 32 / 64
     - 1,295 / 655 / 335
     - 720 / 360 / 180

The bound checker ``bv_perm_chk`` checks permissions, stable requests,
quiet outputs in reset, one completion per micro-op in order, not before its
scalar result, and broadcasts only for micro-ops that are still in the unit. The
plusargs ``+trace`` and ``+serial`` print every instruction and write and check the
register file after each instruction, and ``+only=NAME`` runs one test.

Top-level tests
^^^^^^^^^^^^^^^

The top-level testbench (``make test-top``) runs the unit behind the real dispatcher,
sequencer and register file. Every register-file write is compared with the reference
model, so the unordered FP sums are checked against the model's tree there, not against
the reference ISS, which adds in element order. The directed tests are:

=====================  ==============================================================
test                   what it runs
=====================  ==============================================================
``perm_fred_hand``     FP reductions worked out by hand from IEEE 754 and the tree
                       (rounding in the tree, signed zeros, NaNs, infinities,
                       overflow in every rounding mode, min/max, widening)
``perm_fred_e16``,     ``vfredusum`` and ``vfwredusum`` in every rounding mode, and
``perm_fred_e32``,     ``vfredosum``, ``vfwredosum``, ``vfredmin`` and ``vfredmax``, on
``perm_fred_e64``      spread, cancelling, overflowing, tiny, special, zero and
                       masked-off special data at LMUL 1/2 to 8, with vl rarely a
                       multiple of a slice and the flags of every reduction checked
                       alone
``fred_edges``         ISS program: the ordered forms and min/max on overflowing,
                       tiny, cancelling and special data, checked against the model
                       and the ISS
``perm_vlmax``         slide offsets and gather indices at, past and far past VLMAX,
                       indices between vl and VLMAX, at fractional and whole LMUL
``perm_vl0_all``       every operation of the unit with vl = 0, with ``vstart`` at and
                       past vl, and with ``vstart`` below vl
=====================  ==============================================================

The random programs ``rand_perm_<seed>`` (``scripts/gen_random_programs.py``) run on
until they have drawn every instruction and form of the unit. Their ``vfredusum`` and
``vfwredusum`` operands are small integers and signed zeros, whose sum and flags do not
depend on the order, so that the ISS agrees.

Dependent chains check that micro-ops which follow each other closely see each other's
results. ``perm_chain`` is an ISS program that runs, at every SEW and LMUL 1 to 8,
slides, gathers, ``vcompress``, integer and widening reductions and the mask family,
each reading the previous result, with ``vsetvli`` changes in between, in-place down
slides, writes to a group that the previous instruction reads, ALU producers and
consumers, and scalar results used at once by the next instruction. Its FP part does
the same with the FP slides and reductions, with ``vfredusum`` on integers from -2 to 1
and their sums. ``mem_chain`` feeds every unit-stride, strided, indexed, segment and
fault-only-first load straight into a permutation, stores over the bytes that the loads
around it read, and gives the probe index groups and v0 made by the unit just before.
``ff_trim_reduce`` trims a fault-only-first load at a random element at every SEW and
LMUL 1 to 8 and reduces the trimmed group at once, checked against the model.
The random
programs ``rand_chain_<seed>`` draw permutation, memory and arithmetic instructions that
mostly read the result of the instruction just before, with a new ``vsetvli`` every 3 to
10 instructions.

Rates
^^^^^

The ``perf_perm_*`` tests time streams of independent instructions at VLMAX from the
first request to the last completion. A rate is taken back to back: the cycles of a
stream of 2 x *n* instructions less those of a stream of *n*, divided by *n*, so the
fill and the drain of the pipelines (the dispatch, the first reads, the tree latency
and the last completion) cancel. The average over the longer stream, fill and drain
included, is printed beside it, and so is the same stream at LMUL 1. A rate below its
target fails the test. ``vfredosum`` is timed over one stream of four instructions.
``perf_perm_compress`` also times ``vcompress`` at LMUL 8 under other selection
masks with *n* = 12, and reports those rates without failing.

=====================================  =================  ======================  ======================
figure                                 target             measured                test
=====================================  =================  ======================  ======================
``vredsum`` at LMUL 8, SEW 8 to 64     1 source slice     1.00 (16.0 cycles;      ``perf_perm_ired``
                                       a cycle            17.4 with fill, 3.5
                                                          at LMUL 1)
``vfredusum`` at LMUL 8, SEW 16 to 64  1 source slice     1.00 (16.0 cycles;      ``perf_perm_fred``
                                       a cycle            20.1 with fill, 11.8
                                                          at LMUL 1)
``vfredmax`` at LMUL 8, SEW 16 to 64   1 source slice     1.00 (16.0 cycles;      ``perf_perm_fred``
                                       a cycle            17.4 with fill, 3.5
                                                          at LMUL 1)
``vfredosum`` at LMUL 8                6 cycles an        5.05 (e16), 5.10        ``perf_perm_fredosum``
                                       element            (e32), 5.20 (e64)
``vslidedown.vx``, ``vslideup.vx``     1 slice a cycle    1.00, 1.00 (16.0        ``perf_perm_slide``
at e32, LMUL 8                                            cycles; 17.2 and 17.1
                                                          with fill)
``vrgather.vv`` at e32, LMUL 8         1 source slice     1.00 (256.0 cycles;     ``perf_perm_gather``
                                       a cycle            258.4 with fill)
``vcompress.vm`` at e32, LMUL 8        1 slice a cycle    1.00 (16.0 cycles;      ``perf_perm_compress``
                                                          17.1 with fill, 3.5
                                                          at LMUL 1), sparse
                                                          random mask
``vcompress.vm`` at LMUL 8, n = 12     1 slice a cycle    e32: 1.00 (16.0         ``perf_perm_compress``
                                                          cycles) with all ones
                                                          or elements 0 to 99,
                                                          0.94 (17.0) with
                                                          every element but 0,
                                                          elements 28 to 127
                                                          or random masks of
                                                          74 to 100 selected
                                                          elements.
                                                          e8: 0.94 (17.0) with
                                                          all ones, every
                                                          element but 0 or a
                                                          random mask. e64:
                                                          1.00 (16.0) with a
                                                          random mask of 35
                                                          selected elements
=====================================  =================  ======================  ======================

The six-cycle target of ``vfredosum`` is one element per latency of the FMA slot (the
operand register and five stages).
