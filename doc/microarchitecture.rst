Microarchitecture
=================

bayadere-VPU is a four-lane vector unit with VLEN 512 and ELEN 64. Instructions come
from the core in program order, are decoded into one micro-op per instruction (covering
the whole register group), and are launched in order from two queues, one for
arithmetic and one for memory. Every unit streams its register groups through the
register file one 256-bit slice a cycle. A consumer may read a slice as soon as its
producer has written it, so dependent instructions overlap. Completion is out of order.

.. code-block:: text

                 dispatch port                         completion, fence, bus error
                      |                                          ^
                +-----v------+   probe / answer   +-----------------------------+
                |  bv_disp   |<------------------>|            bv_lsu           |
                | queue, vl, |                    | probe, micro-TLB, page queue|<--> translation
                | decode     |                    | load pipe + reorder buffer  |<--> AXI4 read
                +-----+------+                    | store pipe                  |<--> AXI4 write
                      | micro-ops                 +------^-----------+----------+
                +-----v------+  launch (memory queue)    |           |
                |  bv_seq    +---------------------------+           |
                | tags,      |  launch (ALU queue)  +-----------+     |
                | scoreboard +--------------------->| bv_ialu   |     |
                +-----+------+                      | bv_imul   |     |
                      |                             | bv_fma    |     |
                      |                             | bv_fdiv   |     |
                      |                             | bv_dot    |     |
                      |                             +-----+-----+     |
                      | read/write permissions            |           |
                +-----v--------------------------------------v-----------v--+
                |             bv_vrf: 8 banks, read and write crossbars       |
                +-------------------------------------------------------------+

Data layout
-----------

A vector register is 512 bits, held as two slices of 256 bits. Slice *s* of register
*r* holds architectural bytes 32\ *s* to 32\ *s* + 31, and lane *l* holds bytes
32\ *s* + 8\ *l* to 32\ *s* + 8\ *l* + 7 of it. We number slices absolutely, 2\ *r* + *s*
(0 to 63), and the sequencer tracks every hazard on these numbers. The layout does not
depend on SEW, so a register written at one element width and read at another needs no
reshuffle, and one AXI beat of an aligned unit-stride access is exactly one slice.

Element *i* of width *w* bytes in a group that starts at register *r* is in absolute
slice 2\ *r* + (*i*\ *w*) / 32. For example vle32 into v8 at LMUL 8 with vl = 128 writes
slices 16 to 31, eight elements each.

Widening instructions read half a source slice for each destination slice, and
narrowing instructions write half a destination slice for each source slice. A narrowing
unit assembles the destination slice and writes it once. Masks come from a shadow copy
of v0 kept in the register file. Tail and masked-off elements keep their old values
through per-byte write enables, so an elementwise unit never reads the old destination
just to keep it. Mask-producing instructions write their destination once, at the end,
merged with the old value, which they read as an operand.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Role
     - Rate
   * - ``bv_disp``
     - 16-entry dispatch queue, vtype and vl, decode and legality checks, probe request
       for memory instructions, in-order responses with scalar results, discard of
       younger entries on a trap
     - one instruction a cycle
   * - ``bv_seq``
     - ALU and memory queues, thirty-two tags, scoreboard, launch, completion and flag
       collection
     - one launch per queue a cycle
   * - ``bv_vrf``
     - 32 x 512 bits in eight banks of 8 x 256-bit flops, one read and one write port a
       bank, read and write crossbars with oldest-first arbitration, v0 shadow
     - eight reads and eight writes a cycle
   * - ``bv_fma``
     - four lanes of a five-stage FMA (1 x FP64, 2 x FP32 or 4 x FP16 per lane), add,
       multiply, min/max, sign injection, classify, compares, merge and every conversion
     - one slice a cycle
   * - ``bv_lsu``
     - probe with a 16-entry micro-TLB and a 16-entry page queue, load and store pipes
       of 16 micro-ops each, a 32-entry reorder buffer, 16 outstanding writes,
       ordering, fence
     - 32 bytes a cycle each way
   * - ``bv_ialu``
     - integer and fixed-point lanes: add, logic, shifts, compares into masks,
       carries, widening and narrowing, saturating, averaging and scaling arithmetic
     - one slice a cycle
   * - ``bv_imul``
     - four pipelined 64-bit SIMD multiply lanes (multiply, high halves, multiply-add,
       widening, vsmul) and one radix-2 divider per lane
     - one slice a cycle for multiply
   * - ``bv_fdiv``
     - divide and square root in FP16, FP32 and FP64, one digit-recurrence unit per lane
     - iterative
   * - ``bv_dot``
     - double-buffered 4 x 4 matrix latch and four four-term FP32 dot trees
       (16 multipliers), six stages, for vftrv4 and vfdot4
     - one vertex a cycle
   * - ``bv_perm``
     - slides, gathers, ``vcompress``, integer and FP reductions, mask logic, ``vcpop``, ``vfirst``,
       ``vmsbf``/``vmsif``/``vmsof``, ``viota``, ``vid``, scalar moves
     - one slice a cycle for slides, mask operations, integer reductions and
       unordered FP reductions; one element per adder latency for ordered FP sums

The permutation unit (``bv_perm``) runs slides, gathers, ``vcompress``,
reductions, mask operations, ``viota``, ``vid`` and the scalar moves one
micro-op at a time, and returns the scalar results of ``vmv.x.s``,
``vfmv.f.s``, ``vcpop.m`` and ``vfirst.m`` to ``bv_disp``. Its page describes
it.

Dispatch
--------

``bv_disp`` takes requests into a 16-entry queue. The queue head moves into the decode
stage, where the instruction is decoded against the current vtype and vl, checked for
legality and turned into a micro-op with its slice sets. The issue stage holds the
registered micro-op and sends it to ``bv_seq`` (a memory instruction also to the probe
of ``bv_lsu``), or pushes its response without issue for a configuration instruction,
an illegal one, or one with vstart >= vl. One instruction moves from decode to issue per
cycle. A configuration instruction writes vtype and vl as it leaves decode, so the next
instruction decodes against the new values without a bubble.

An illegal instruction traps when its response leaves the issue stage, not when decode
finds it. The instruction behind it waits in decode until then and is discarded with the
rest of the queue. We do this to keep the legality verdict, the deepest logic of decode,
off the queue pointers. A configuration instruction can only be illegal by its own
encoding, which is checked on its own, so vtype and vl are written without waiting for
the full verdict either.

Micro-ops
---------

``bv_disp`` turns each instruction into one micro-op of 330 bits. The layout is in
``rtl/include/bv_uop.vh``. Besides the operation and the register numbers, a micro-op
carries everything a unit needs to run without looking back at the dispatcher: vl and
vstart, the resolved rounding mode, the scalar operands, the memory fields, and two
64-bit slice sets.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``UNIT``, ``OP``
     - Executing unit and its operation code
   * - ``SEW``, ``VD_WIDE``, ``VS2_WIDE``
     - Element width and which operands are twice as wide (widening, ``.w`` forms,
       narrowing)
   * - ``VD``, ``VS1``, ``VS2``, ``VM``
     - Register numbers and the mask flag (1 = unmasked)
   * - ``VS1_EN``, ``VS2_EN``, ``VD_RD``, ``VD_WR``, ``SCALAR_EN``, ``XD``
     - Which operands are read and written, whether vs1 is replaced by the scalar, and
       whether the instruction returns a scalar
   * - ``VL``, ``VSTART``
     - In elements of the micro-op (SEW for arithmetic, EEW for memory; the effective
       length for whole-register and mask accesses)
   * - ``FRM``, ``VXRM``
     - Rounding modes, with a dynamic frm already resolved
   * - ``MOP``, ``UMOP``, ``NF``, ``EEW``
     - Memory addressing fields
   * - ``SCALAR``, ``SCALAR2``
     - rs1 (or the NaN-boxed FP scalar) and rs2
   * - ``RDSET``, ``WRSET``
     - The absolute slices read and written, limited to the elements from vstart to vl

Sequencing and chaining
-----------------------

``bv_seq`` gives each micro-op one of thirty-two tags, allocated in order, so tag age is
program order. The oldest live tag is the head, and the age of any tag is its distance
from the head. The ALU queue and the memory queue each launch their head in order when
the target unit can take it, and the two queues launch independently.

The scoreboard keeps two 64-bit sets per live tag: the slices it still has to read, and
the slices it still has to write. Both start as ``RDSET`` and ``WRSET``. A unit clears
bits by broadcasting the slices it has finished with, and all of a tag's bits clear when
it completes. Each register-file requester names the tag it works on and gets that tag's
permissions back (a 64-bit row), so the interface does not grow with the tag count. The
permissions follow directly:

* a tag may read slice *a* when no older tag still has to write *a* (RAW);
* a tag may write slice *a* when no older tag still has to read or write *a* (WAR and
  WAW).

A unit broadcasts a source slice only at its last use: the second half of a widening
source, the second of two operands that name one register, and v0 after the last data
slice when it is the mask. A destination slice is broadcast only when all of its bytes
for the micro-op are written. Units that produce or consume out of slice order simply
keep those bits until they complete. Permissions are registered, so a slice written in
cycle *c* can be read by a request in cycle *c* + 2 at the earliest.

Every wait is on an older micro-op and register-file arbitration favours the oldest tag,
so the oldest micro-op always makes progress. This is the argument against deadlock.

Register file
-------------

``bv_vrf`` holds absolute slice *a* in bank *a* mod 8. Each bank has one read and one
write port. A request names a slice and its tag, and the grant comes in the same cycle;
data follows exactly two cycles after the grant. A slice written in one cycle is read by
a request granted in the next. Each requester of a unit has a queue of at least three
slices, so the three operands of vfmacc.vv on aligned groups, which all start in one
bank, settle one slice apart after the first conflict.

Each bank gives its read port and its write port to the oldest requesting tag, where the
age of a tag is its distance from ``seq_head_tag``. Requests of one tag on one bank go to
the lower requester index. The request fields are registered every cycle whether granted
or not, and the banks are read and written from those registers in the next cycle.

Because the grant is combinational, it chains the request logic of one unit through the
arbitration into the requesters of every other unit. A requester therefore uses the
grant only to select between values formed earlier in the cycle, and an entry of the unit
queue is freed from registered state alone. An idle ``bv_vrf_req`` requests straight
from the job it is given, so the job fields must come from registers through little
logic.

Unit queue and write buffer
---------------------------

bv_fma, bv_ialu, bv_imul, bv_fdiv, bv_dot and bv_perm share their front and back ends,
which sit in ``rtl/lib``. ``bv_uop_queue`` holds two launched micro-ops with the slice run
of each operand, runs one ``bv_vrf_req`` requester per operand over the entries in order,
sends a read broadcast when no requester of an entry still has a slice to read, and keeps
the issue pointer and step. A unit stores beside it only what its issue stage needs. v0
is released with the last slice of the mask requester, and a unit without a mask
requester sets ``MASK_REQ`` to the requester count. ``bv_wr_buf`` entries built with
``NOWR`` may carry no write: such an entry leaves in its turn without a request or a
broadcast and still completes its micro-op when it is the last.

bv_perm sets two options of the queue that the other units leave off. With ``RELEASE``
the unit frees the head itself, and the read set of the micro-op goes out in one
broadcast in the next cycle, because a gather reads its source group once per
destination slice and so has no last read of a slice. With ``PASSES`` an entry carries a
pass count, and each requester marked for it walks its run once per pass. A requester
of ``RUN_REQ`` takes the run of every pass after the first from the unit, which forms it
from the entry the requester is on, and the queue loads it into a register at the last
grant of the previous pass, so requests still start from registers.
``bv_wr_buf`` takes the results, requests each slice once the sequencer allows the write,
and sends the write broadcast one cycle after the grant and the completion one cycle
after that. A step that will write reserves its place at issue, so the pipelines never
stall on a full buffer.

.. list-table::
   :header-rows: 1
   :widths: 12 14 14 14 14 14

   * - Unit
     - Requesters
     - Requester queue
     - Issue step width
     - Write buffer
     - Status
   * - bv_fma
     - vs1, vs2, vd
     - 6 slices
     - 5 bits
     - 8 slices
     - fflags
   * - bv_ialu
     - vs1, vs2, vd
     - 6 slices
     - 4 bits
     - 8 slices
     - vxsat
   * - bv_imul
     - vs1, vs2, vd
     - 6 slices
     - 4 bits
     - 12 slices
     - vxsat
   * - bv_fdiv
     - vs1, vs2
     - 2 slices
     - 5 bits
     - 2 slices
     - fflags
   * - bv_dot
     - vs2, vs1 (matrix)
     - 6 slices
     - 5 bits
     - 8 slices
     - fflags
   * - bv_perm
     - vs1 or v0, vs2, old vd
     - 6 slices
     - 1 bit (one issue per micro-op)
     - 8 slices
     - fflags, scalar result

The v0 bits come back beside every slice of the mask requester (vs2), and v0 is
released with the last of them. bv_dot has no mask requester.

Memory instructions and traps
-----------------------------

A memory instruction is issued into ``bv_seq`` and handed to the probe in ``bv_lsu`` in
the same cycle, and decode of every younger instruction waits for the probe's answer. So
no younger instruction can be decoded, issued or change vl before an older memory
instruction is known to complete. The probe walks the active elements from vstart in
element order, checks natural alignment, and translates every page through the micro-TLB
and, on a miss, the translation port. Each translation goes into a page queue that the
address generators read, so the execution pass never translates again and cannot see a
different answer. The probe runs at most the queue depth (16 pages) ahead of execution.

When element *k* faults, the probe puts a stop marker into the page queue, the op
completes with elements below *k* done, and ``bv_disp`` answers with the fault and
discards every younger queued instruction. From the trap decision the request channel
stays closed until the core acknowledges the trap.

Loads and stores
----------------

The load pipe splits an access into reads of up to four beats, each starting at the
first beat still needed and never crossing 4 KB, and gives each read one of 32
reorder-buffer entries. These reads, and those of ordered indexed loads, are issued on
ARID 0, which the subordinate answers in issue order, and the other element reads use
their entry index as ARID. Each pipe holds 16 micro-ops.
Responses arrive in any order; the buffer drains in allocation order through the
aligner, one slice a cycle. The aligner keeps the last beat of a unit-stride load so
that an unaligned stream reads each beat once. The store pipe reads store data from the
register file, aligns it into beats with strobes, and writes aligned blocks of up to 256
bytes on a single write ID, so writes complete in order. The two pipes compare address
ranges so that a load never reads bytes that an older store has not had acknowledged,
and a store never writes bytes that an older load has not yet received.

Reset and build options
-----------------------

``rst_n`` resets the unit and ``axi_rst_n`` resets the AXI transaction trackers, each
through its own synchronizer (``bv_rst_sync_both``), which asserts and releases the
internal reset on a clock edge. Every path between the two domains is then an ordinary
timed path. ``bv_top`` gates the valid and ready outputs of each port with the reset
input and the internal reset, so a port closes as soon as its reset falls and opens when
the logic behind it leaves reset. The AXI trackers pass read beats and write responses
through two register stages, so that nothing they catch from the bus in the two cycles
before their reset asserts reaches the load and store pipes. ``make elab`` checks the
crossing: a flop that one reset alone does not reset (a flop of the other domain, the
owed-translation flag, or a flop without a reset) may not have a net that this reset
changes asynchronously in the cone of its data or enable inputs. The rules for each
reset, and for an access right after it, are in the interface specification.

FP64, FP16/BF16 and the dot-product extension each
come out of the build when ``BV_NO_FP64``, ``BV_NO_FP16`` or ``BV_NO_DOT`` is defined;
the file lists ``rtl/bv_top_no_fp64.f``, ``rtl/bv_top_no_fp16.f`` and
``rtl/bv_top_no_dot.f`` set them. A removed feature's instructions are illegal and its
hardware is not generated.
