Load/store unit
===============

``bv_lsu`` executes the vector loads and stores. Its work is split in two. The probe
checks and translates every page of a memory instruction before ``bv_disp`` answers
the core, and the load and store pipes execute the instruction later from those
translations, without translating again. The two halves meet in the page queue.
Loads read memory through a 32-entry load reorder buffer and reach the register file
in element order, stores write memory in program order on one AXI ID, and the two
pipes order their AXI requests against each other by physical byte ranges.

The ports and their protocols are specified in the interface specification. This
version executes unit-stride accesses at every EEW, masked and unmasked,
fault-only-first loads, whole-register loads and stores, ``vlm.v``/``vsm.v``,
strided and indexed (ordered and unordered) loads and stores, and segment loads and
stores of every form with NFIELDS 2 to 8, including fault-only-first segment loads.
We call unit-stride, whole-register and mask accesses, and unit-stride segment loads
and stores, block forms: each covers at most 512 contiguous bytes (EMUL x NFIELDS is
at most 8 for a segment access), so it spans at most two pages. Strided and indexed
accesses and the other segment accesses are element forms, which are walked one
element (one field of a segment) at a time.

.. code-block:: text

   probe request --> probe --> micro-TLB --(miss)--> translation port
                       |
                       v
                  page queue (16) --> distributor --> page slots of each op
                                                         |              |
   launch (memory queue) --> load pipe (16 ops)     store pipe (16 ops)
                               AG -> AR               data reads <- bv_vrf
                               reorder buffer (32)    beat assembly, AG -> AW, W
                               drain -> bv_vrf        responses (16)
                                     \                  /
                                      AXI trackers (axi_rst_n)

Probe
-----

The probe takes one instruction at a time, in program order. From the base address,
``vstart``, ``vl`` and EEW it finds the first byte and the last byte, and with them
the one or two pages. For a masked instruction it reads v0 in 32-element chunks and
finds the first active element on each page. An unmasked instruction has every
element active. A page without an active element is not translated. A base that is
not a multiple of EEW faults at the first active element with a misaligned cause.

Each page with an active element is looked up in the micro-TLB, and on a miss it is
translated through the translation port. The micro-TLB has 16 entries, each keyed by
virtual page number and by load or store, filled round robin and emptied by a fence
with ``fence_flush_tlb``. Its compare has a pipeline stage of its own, so a hit is
known two cycles after the lookup. The probe then pushes one page queue entry per
page:

.. list-table::
   :header-rows: 1

   * - Entry
     - Meaning
   * - OK
     - The physical page number of a translated page.
   * - SKIP
     - The page holds no active element. Nothing of it is read or written.
   * - STOP
     - The first active element of this page faults. The instruction ends before it.

The answer (``lsu_ans_*``) leaves the cycle after the last entry is pushed. A fault
reports element *k* (the first active element of the faulting page), its cause and
its virtual address. A fault-only-first load with *k* > 0 is answered with
``lsu_ans_trim`` and ``vl`` = *k* instead. An unmasked, aligned instruction whose
single page hits in the micro-TLB is answered four cycles after the request (six for a
unit-stride segment load, see below). A block form that faults takes two more cycles,
in which the probe forms the byte offset of element *k* and then its address, to
keep the multiply and the 64-bit add in separate cycles.

The instruction's fields are registered in every cycle in which the probe is ready,
so the request valid never reaches their enables. At the port we add only the page
offsets of the first and last byte, into registers that also load every cycle. The
first byte's carry out of the page offset and the last byte's page step (-1, 0 or
+1, since a request covers at most 4 KB) then pick the two page numbers in the plan
cycle, from the registered base page and its neighbours. A 64-bit add behind the uop
bits, which arrive late at the port, does not fit the cycle, and neither did a page
decrement at the port (see Timing).

While the probe waits for a translation, the registers that take the answer (the
element walk's page slot, or the staged page queue entry, and the fault address)
load the answer port in every waiting cycle. Only narrow state looks at
``xlt_rsp_valid`` and ``xlt_rsp_fault``: the slot's valid bit, the next state and the
fault cause. The slot being filled is therefore invalid until a good answer arrives.
The micro-TLB writes its fill the cycle after the answer, from a register stage of
its own. A lookup compares one cycle after it is made, and none is made before the
cycle after the answer, so every lookup sees the fill.

Block segment accesses
~~~~~~~~~~~~~~~~~~~~~~

A unit-stride segment load or store is probed as a block form over its segments, each of
NFIELDS x EEW/8 bytes. Two extra plan cycles form the first and last byte
(base + ``vstart`` x segment bytes, by shift and add, since NFIELDS is at most 8) and
the number of segments that touch only the first page (the page room divided by the
segment bytes, with a reciprocal multiply that is exact below 1024). A segment that
straddles the page boundary counts as active on both pages, so its fields are
translated before either page queue entry is pushed, as for the element walk. The
first active segment of a faulting page is *k*, and ``tval`` is the address of its
first field on that page: the segment start on the first page, the page boundary on
the second. A STOP entry carries *k*, and the load pipe writes no field of segment *k*
or later, although it reads the bytes of the first page up to the boundary. The store
pipe cuts its writes on the first page at the first byte of segment *k* (see Store
pipe).

Element walk
~~~~~~~~~~~~

For an element form the probe walks the active elements from ``vstart`` in element
order. For a strided access it keeps the address of the current element and adds the
stride for the next one, so no multiplier is needed beyond the start address (base +
``vstart`` x stride, formed by shift and add over the nine bits of ``vstart`` before
the walk). For an indexed access it reads the index group one slice at a time on its
register-file port, under the same ``seq_rdp_ok`` permission as any other read (the
index group is in the instruction's read set), and adds the zero-extended index of
the next element to the base while the current one is pushed. Masked element forms
read v0 in 32-element chunks on the same port. Every
active element is checked for natural alignment, and its page is compared with the
page of the last translation. On the same page the element goes into the page queue
in the same cycle, otherwise the new page is looked up in the micro-TLB (and on a
miss translated) first. An element form therefore pushes one page queue entry per
active element, carrying the element's physical address and index:

.. list-table::
   :header-rows: 1

   * - Entry
     - Meaning for an element form
   * - OK
     - Active element at this physical address. The last one is marked.
   * - SKIP
     - No active element at all (pushed alone, marked last).
   * - STOP
     - The element *k* faults. Nothing from *k* on is accessed.

A segment is probed whole. The probe first checks every field of the segment for
alignment and translates the one or two pages its fields touch (it keeps two
translations for this), and only then pushes one entry per field, so a segment whose
later field faults has no entry in the page queue and none of its fields is read or
written. The fault reports the segment index and the address of the first faulting
field. Each entry carries its field number as well as the segment index.

Note that an indexed access can come back to a page it left. The page is then looked
up in the micro-TLB again, and if its entry was replaced in the meantime it is
translated again. A stride of zero is not special. Every active element gets its own entry and its own
AXI transaction, and a zero-stride store writes its elements in element order, so the
last active one stays in memory. The probe runs at most 16 elements ahead of
execution, because the page queue holds 16 entries, and the answer leaves with the
last entry as for the block forms. A 4096-byte stride with 512 elements (the DR-6
case of the design review) is therefore translated 512 times, each answer is used by
exactly one element, and a translation that changes after the answer cannot reach
the execution pass.

Page distribution
-----------------

The memory queue of ``bv_seq`` launches instructions in program order into the load
pipe or the store pipe, and the unit records the launch order in a 32-entry queue.
The distributor pairs the head of the page queue with the oldest launched
instruction that still needs pages and writes the entry into that instruction's page
slot (one slot per page). Because both queues are in program order, every older
instruction has all its page slots before a younger one gets its first. A store
waiting for its data therefore never holds back the pages of a younger load.

An element form has no page slots. Its pipe's address generator takes the entries
straight from the head of the page queue, one element a cycle, once it has reached
that instruction, and the launch queue moves on with the last entry. Every older
instruction's entries have been taken by then, and no younger instruction gets an
entry before the last one is taken, so the address range of an element form (the
lowest and highest physical byte of its elements, gathered as the entries are taken)
is complete before any younger instruction can issue a request.

The store pipe takes its element entries into a two-entry stage in front of its
address generator instead of writing straight from the queue head (see Store pipe).
An element joins its store's range when it is taken, not when it is written,
because the last entry may leave the page queue while earlier ones still wait in
the stage. The range is then still complete before a younger instruction gets an
entry.

Ordering
--------

Each live instruction publishes its physical byte range to the other pipe: one range
per page for the block forms, and one range from its lowest to its highest element
byte for the element forms. A load's read is issued only when no older store that is
not fully acknowledged has a range overlapping the read's bytes. A store that has left
the store pipe is represented instead by the byte range of each of its writes that
still awaits a response, held in the write table (see Store pipe). A store's write is
issued only when no older load that has not received all its data has a range
overlapping the write's bytes. The check is made when each AXI request issues, with
the complete ranges of the older instructions (the R-3 case of the design review: a
strided load whose later element hits an older store's bytes waits for that store,
even when the page queue could not hold the load's whole walk). The range of an
element form is conservative, so a strided access with a large stride waits for any
older instruction of the other kind between its lowest and highest byte.

Load pipe
---------

Each pipe holds up to 16 instructions, half the sequencer's tags. In a copy loop the
memory queue launches every store right behind its load, and a store stays in its
pipe until its last write beat, so the store pipe bounds the loop iterations in
flight as much as the tags do.

The address generator works on one load at a time. It walks the instruction's bytes
in bursts of up to four beats. Each burst starts at the first beat the load still
needs and ends four beats later, at the instruction's last beat or at the end of the
page, whichever comes first, so no burst crosses 4 KB. An aligned 512-byte load
takes four reads, and so does an unaligned one that starts in the kept beat (see
below). For example, a load of 0x10204 to 0x10403 that takes the kept beat 0x10200
reads 0x10220 to 0x1029f, 0x102a0 to 0x1031f, 0x10320 to 0x1039f and 0x103a0 to
0x1041f. An unaligned load that reads its first beat needs 17 beats and five reads.
Each read takes the next entry of the load reorder buffer and is issued on ARID 0,
which the subordinate answers in issue order. The drain takes the beats in order
anyway. With the entry index as ARID, as element reads use it, a read answered ahead
of an older one holds its entry until the older one has returned, and in the copy
loop about half of the 32 entries held such data while the read channel waited for
reads that could not be issued. A read is issued
only when no older store that is not fully acknowledged overlaps the bytes the load
needs from the burst. The compare uses the read's physical address against two sets
of ranges: the complete physical ranges of older stores still in the store pipe,
which are known because their page slots were filled first, and the byte range of
every write in the store pipe's write table (see Store pipe). The write table is
compared without regard to age, because a younger store never sends a write that
overlaps a load still waiting for its data.

The generator keeps the address and the last beat of its next request in registers
rather than as an offset from the start of the load. The first request of a load
takes the start address directly and a last beat computed at launch. The page
select, the byte range of the request and the kept-beat compare therefore need no
adder before the ordering compares, which lie on the path into the reorder buffer
allocation. With 16 instructions in each pipe a load's read is compared with 32 store
ranges (two pages each) and 16 writes, and a store's write with 32 load ranges.

The reorder buffer holds 32 entries of four 256-bit beats in a 1R1W RAM
(``bv_ram_1r1w``, four ``fakeregfile_128x64`` macros in synthesis). Beats are
written at row {entry, beat} as they arrive, in any order between IDs. Entries are
released in allocation order. The head entry is read beat by beat once all its beats
are in, so an entry whose read was answered SLVERR or DECERR on any beat is marked
as failing on every beat.

The drain turns beats into register slices. Slice *j* of the destination group takes
its low part from beat *j* and its high part from beat *j* + 1, counted from the
beat that holds the base address, rotated by the base address modulo 32. In steady
state every beat completes one slice, so the drain writes one slice a cycle. Byte
enables cover the active elements between ``vstart`` and the effective ``vl``, minus
failing beats. A masked load reads its mask bits from v0 on its own read port, one
read per slice, ahead of the data.

A load counts as received once all its reads have returned. Loads become received in
program order, which matters for the kept beat below.

An element load (strided or indexed) issues one single-beat read per active element,
one element a cycle
while reorder buffer entries are free, so up to 32 element reads are in flight. Its
drain descriptor is pushed when the address generator reaches it, and an element
queue beside the reorder buffer records, for each read, the element index and the
element's byte offset in its beat. The drain takes one element a cycle from the beats
in allocation order, moves its bytes to the element's place in the destination slice
and writes the slice when the next element belongs to a later slice or the
instruction ends. An element whose read failed with SLVERR or DECERR keeps its old
bytes. An element load drops the kept beat candidate.

A strided or indexed segment load writes each field element into register group
vd + *f* x EMUL (EMUL rounded up to 1) as it arrives, so a destination slice is written
once per element that it holds. Its slices therefore count as written only when the
load completes, like the other units whose results do not come out in slice order.

Block segment loads
~~~~~~~~~~~~~~~~~~~

A unit-stride segment load (``vlseg<nf>e<eew>.v`` and its fault-only-first form) is
read like a unit-stride load over bytes ``vstart`` x *S* to vl x *S* of the segment
array, with *S* = NFIELDS x EEW/8 bytes per segment. The drain's aligner produces the
32-byte slices of this byte stream as for any block load, one a cycle. Because a
destination slice holds 32 / (EEW/8) elements, the segments of one destination slice
occupy exactly NFIELDS stream slices. We call these a group: group *g* holds slice *g*
of every field. The aligner fills a group buffer of eight slices, and when a group is
complete (or the load ends) it hands the group to the field stage in one cycle. The
field stage writes one field slice a cycle, field 0 first, to register
vd + *f* x EMUL, slice *g*. It takes field *f* from the group by shifting the buffer by
*f* x EEW/8 bytes per step and selecting every NFIELDS-th element, so the select is a
fixed pattern per EEW and NFIELDS. The aligner fills the next group meanwhile, so the
drain keeps writing one destination slice a cycle and never waits for a group as long
as beats arrive.

For example, take ``vlseg3e16.v v4`` with LMUL 1 and vl = 32. A segment is 6 bytes
and a destination slice holds 16 elements, so a group is three stream slices
(96 bytes, segments 0 to 15). Field 0's slice 0 takes bytes 0-1, 6-7, ..., 90-91 of
the group, field 1's bytes 2-3, 8-9, ..., 92-93, and field 2's bytes 4-5, 10-11, ...,
94-95. The load writes v4, v5 and v6 slice 0 from group 0 and then slice 1 of each
from group 1, six writes in six cycles.

Byte enables are formed per element when the group is handed over: element
16\ *g* + *e* (in this example) is written if it lies between ``vstart`` and the end
element and, for a masked load, its v0 bit is set. The mask is read as for a
unit-stride load of the same EEW, one 32-bit chunk per group. The end element is vl,
or *k* when the second page faults, so no field of the faulting segment is written.
Bytes of a beat answered SLVERR or DECERR are marked in the buffer and follow their
bytes through the select, so they are not written. Each field slice is written
exactly once, so these loads broadcast their slice writes like unit-stride loads,
and younger instructions can chain on them.

An ordered indexed load (``vloxei``) issues its element reads in element order on
ARID 0, which the interface specification requires the subordinate to perform and
answer in issue order, so memory is read in element order although reads with other
IDs are answered out of order. It issues one read a cycle while reorder buffer
entries are free, with up to 32 reads in flight, like the unordered form. Because
the ARID is not the entry index for these reads, every read issued on ARID 0 (the
ordered ones, the block-form reads and the element reads of entry 0) pushes its entry
into a 32-entry queue, and
ARID 0 data is written to the entry at the head of that queue, which is popped with
the entry's last beat. An ordered indexed store needs nothing of the kind, because
every write goes out on AWID 0 in element order anyway.

Kept beat
~~~~~~~~~

The drain keeps the last beat it used. If the next load starts in that beat, the
address generator does not read it again and the drain uses the kept copy. An
unaligned stream (a copy loop from 0x10004, for example) then reads every beat once.
The beat may be reused only if it still holds what memory holds for the next load,
so the rule is:

* when the read of a load's last beat is issued, the beat becomes the candidate, and
  it is usable only if no store that overlaps any byte of the beat is unacknowledged
  at that moment (older or younger, in the store pipe or with a write in the write
  table);
* a store whose page slot is filled later, or an element store entry taken later,
  that overlaps the beat makes it unusable. Its range is registered first, so it
  takes effect one cycle later, and in that cycle a load that would take the beat
  reads it from memory instead;
* a fence drops the candidate, and so does a bus-side reset, because the read that
  filled the beat may be lost. No load takes the candidate in the ``bus_lost`` cycle;
* an element load drops it, and so does a load ended by a fault marker (a trimmed
  fault-only-first load, for example), because the beats it read before the marker
  pass through the drain after the candidate and replace it there.

The kept beat carries the error state of its read. The drain keeps the failing flag
of the last beat with its data, so a load that takes a beat whose read was answered
SLVERR or DECERR leaves the bytes from that beat unwritten, like the load that read
it. The error itself is reported once, when the read completes.

Because loads are received in order, a load that took the kept beat is received only
after the load whose read filled the beat, so a younger store cannot overwrite those
bytes before the kept copy was read.

Store pipe
----------

The store pipe has four stages that work on different instructions at once. The data
reader (``bv_lsu_st_rd``) requests the source slices of the oldest store that still
needs data, when ``seq_rdp_ok`` allows it (and, for a masked store, when the v0 slice
with the mask bits is allowed too), and broadcasts each slice read. The assembler rotates the slices into
memory beats with strobes. The address generator splits the instruction into bursts
of 256-byte aligned blocks (up to eight beats) and issues each AW once no older load
that overlaps its bytes is still waiting for data. Bursts on a SKIP or STOP page are
dropped together with their beats. The W stage sends the beats of each burst in
order. All writes use AWID 0, so write responses return in order. Each write takes
the tail entry of the 16-entry write table when its AW is issued, and the entry holds
the write's physical page, first byte and last byte until its response frees the head
entry. A full table holds back the next AW.

The reader's walk steps through the slices of its store (slice *j* of every field
before slice *j* + 1 for a segment store) and checks each one against the permission
row and the four places of its slice queue. A slice that passes is loaded into the
request register, and the register-file request (``st_rd_valid``, slice, tag and mask
fields) comes straight from that register. A refused request stays there unchanged
until it is granted. In the cycle of a grant the register takes the walk's next slice
if it is ready, so the reader still issues one read a cycle. A slice is requested one
cycle after its permission was seen, which is safe because a permission bit of a live
tag never falls. We register the request because the walk's op pointer fans out to
every field multiplexer, the slice arithmetic and the tag, and in the whole-build
synthesis a request formed from it reached ``bv_vrf`` late in the cycle, from where
the grant went on into the queues of every unit.

The permission port (``st_rdp_tag``) names the store of the walk, not that of the
pending request. At the boundary between two stores the walk checks the first slice
of the next store while the register still holds the last slice of the previous one,
so the stores follow each other without a gap. When the walk has no store to work
on, the port keeps the tag it named last. A queue place is counted from the cycle a
slice enters the request register until the assembler takes it from the queue. A
place that the assembler frees is reused in the same cycle, because with the
two-cycle read latency a slice holds its place for four cycles.

A store completes towards ``bv_seq`` once all its source slices are read, and it
leaves the store pipe once its last beat is sent, without waiting for its write
responses. From then on the write table stands for its bytes: younger loads compare
against it, the kept-beat rule checks it, and the fence waits for it to empty. We do
not keep the store's entry until its last response because, with responses 40 to 60
cycles late, three or four of the eight entries would hold stores that only wait.
The memory queue launches in order, so the loads behind a store that cannot launch
would wait as well.

An element store (strided or indexed) reads its source slices as a unit-stride
store does, without rotation. The index group has been read by the probe already. Its address generator issues one single-beat write per active element, in
element order, and the W stage moves the element's bytes from its slice to its
offset in the beat, with strobes on those bytes only. The page queue entries pass
through a two-entry stage on the way. The stage takes the head entry whenever it
held at most one at the start of the cycle, so it delivers one element a cycle, and
each write's ordering compare starts from the staged entry and its last byte, which
is formed from the op's EEW as the entry is taken. The compare result therefore
never reaches the page queue pop. A write leaves at the earliest one cycle after its
entry is taken. A strided or indexed segment
store reads slice *j* of every field before slice *j* + 1, and the W stage holds the
slices *j* of all fields in a segment buffer of eight slices while it writes the
segments of that slice in element and field order. Source slices that hold no active
element are dropped.

Block segment stores
~~~~~~~~~~~~~~~~~~~~

A unit-stride segment store (``vsseg<nf>e<eew>.v``) is written like a unit-stride
store of bytes ``vstart`` x *S* to vl x *S* of the segment array, with
*S* = NFIELDS x EEW/8, in 256-byte bursts of whole beats, one beat a cycle. The data
reader reads slice *j* of every field in field order. These NFIELDS slices hold the
same segments, so interleaved they make NFIELDS slices of the byte stream, the group
*j* of the load side seen the other way round. The interleaver (``bv_lsu_st_seg``)
scatters each field slice into a group buffer as it arrives: byte *q* of the group
belongs to stream element *q* / (EEW/8), which is field (*q* / (EEW/8)) mod NFIELDS of
segment (*q* / (EEW/8)) / NFIELDS, a fixed pattern per EEW and NFIELDS. A full group
goes to the assembler one stream slice a cycle, with a byte enable per byte from the
v0 bit of its segment. Two group buffers let the next group fill while one drains.
The assembler then rotates the stream slices into beats as for any unit-stride
store, and its byte range check covers ``vstart`` and vl. Stream slices of the first
and last group that lie outside the store's bytes are not handed over.

For example, ``vsseg3e16.v v4`` with LMUL 1 reads slice 0 of v4, v5 and v6. Byte 0-1
of v4 goes to stream bytes 0-1, byte 0-1 of v5 to bytes 2-3, byte 0-1 of v6 to bytes
4-5, byte 2-3 of v4 to bytes 6-7, and so on, and the 96 bytes leave as three stream
slices.

A segment that straddles a faulting second page must not be written at all, so a
block segment store on two pages sends no burst until its second page slot is
filled. When that slot is a STOP, its entry carries *k*, and the W stage clears the
strobes of every byte from the first byte of segment *k* on.

AXI requests
------------

The AXI trackers (``bv_lsu_axi``) send every request through a two-entry queue per
channel (AR, AW and W). A pipe sees the queue's count as its ready, so the bus's
``axi_arready``, ``axi_awready`` and ``axi_wready`` only pop the queues and never
reach the address generators or the beat registers. A request is presented the cycle
after the pipe issues it, and with two entries one request a cycle keeps flowing
while the bus takes one a cycle. The AXI outputs are the head entries of the queues.

Bus errors
----------

A read or write answered SLVERR or DECERR does not stop the unit. A failing read's
bytes are not written to the register file, and every transaction still completes.
The first error is held on ``buserr_*`` with its physical address until
``buserr_ready``. An error arriving while one is held sets ``buserr_overflow``.
The AXI trackers pass the read beat or write response through two registers, each
pipe registers its error report from it in the next cycle (the load pipe with the
reorder buffer entry whose address it reports), and the held report is one more
register. The interface specification (section Bus error) gives the resulting timing
of ``buserr_valid``.
The held address alternates between two registers, and ``buserr_ready`` moves only
the select between them.

Resets and fence
----------------

``rst_n`` resets the probe, the pipes and the micro-TLB. The AXI trackers run on
``axi_rst_n``. During and after a unit reset they are stale until every old
transaction has finished: the requests and beats already in their queues are sent,
the beats still owed to accepted AWs go out with all strobes low, and R and B
responses are taken and dropped. New requests wait until the trackers are idle, so an
old response can never be matched to a new read with the same ID, and a new store's
beats never fill an old burst. ``lsu_prb_ready``, ``lsu_ld_ready`` and
``lsu_st_ready`` rise one cycle after ``rst_n`` deasserts.

The TLB stays up through a unit reset and answers what it took before it, so the
probe keeps one flag out of the ``rst_n`` domain. ``xlt_owed_q`` is set when the TLB
takes a request and cleared by the next answer. While it is set, ``xlt_req_valid`` and
``prb_idle`` are held low. Only ``PS_XWAIT`` takes an answer (and fills the micro-TLB),
and the probe reaches that state only through a request of its own, so an answer owed
from before a reset arrives in another state and is dropped. The flag is reset by
``xlt_rst_n``, which ``bv_top`` makes with a ``bv_rst_sync_both`` from
``rst_n | axi_rst_n``, so it is cleared only when both resets are low together, and
only at a clock edge.

Both resets reach ``bv_lsu`` from the synchronizers in ``bv_top``, which assert and
release them on clock edges, so every signal between the pipes and the trackers changes
only at an edge and is timed like any other path. ``bv_top`` closes the ports as soon as
a reset input falls, while the logic behind them runs on for two more edges. In those
two edges after ``rst_n`` falls the pipes can still hand the trackers requests and
write beats. The trackers take them whole, because ``lsu_alive_q`` and the pipes'
request registers only change at edges, and send them like the ones already queued.
When ``lsu_alive_q`` falls the trackers turn stale, so a write burst started in those
edges is completed with beats whose strobes are low.

A bus-side reset alone clears the trackers, queues and counts included, so the pipes
have to end what they had outstanding themselves. The trackers' alive flag
(``axi_alive``) falls with the reset of ``bv_lsu_axi`` and holds ``axi_arvalid``,
``axi_awvalid``, ``axi_wvalid``, ``axi_rready`` and ``axi_bready`` low. ``bus_up_q``
turns its falling edge into ``bus_lost``, high for one cycle from the edge at which the
reset asserts. The trackers take no request while ``axi_alive`` is low, so none is taken
in the ``bus_lost`` cycle. The interconnect returns nothing for the lost transactions,
and the response stages are empty, so nothing is answered either, and the pipes can
settle all their bookkeeping in that cycle:

* The reorder buffer completes every entry still owed beats and marks it failed, so
  the drain writes none of its bytes. A load that took such a read's last beat as the
  kept beat before ``bus_lost`` leaves those bytes unwritten too.
* The load pipe counts every issued read of each op as returned, empties its queue
  of ARID 0 entries and drops the kept beat candidate, so a load that reaches that
  beat later reads it from memory.
* The store pipe marks every burst in its burst queue as lost (``w_lost_q`` counts
  them down from the head). A lost burst's beats are taken from the assembler and
  dropped instead of sent, as for a skipped page.
* The write table is emptied, which retires every write waiting for a response.

``bv_lsu`` registers one error report (``bus_err_q``) if a read or a write was open,
and it enters the error latch behind the load and store reports with code 0 and
address 0. The pipes then finish their ops as usual, and requests that had not been
issued wait for ``axi_alive`` and go out as they would have. The alive flag rises at
the first clock edge after the reset of ``bv_lsu_axi`` is released, together with
``axi_rready`` and ``axi_bready``, so a request waiting in a pipe is taken at the second
edge and is on the port from then on.

The bus inputs are a different matter. The subordinates are reset with the interconnect
as soon as ``axi_rst_n`` falls, so R and B can change at any time in the two cycles
before the trackers' reset asserts, and a register that samples them there can catch a
beat half taken, with its valid and its data from different moments. R beats and B
responses therefore pass through two register stages (``r_valid_s1_q``,
``r_valid_s2_q`` and their payload, and the same for B) before the pipes see them,
two cycles after the port. Whatever the first stage catches in those two cycles is
cleared with the second stage when the reset asserts, before any pipe register samples
it, and its transaction is lost like any other outstanding one. The stale flag is
sampled with each response as it enters the first stage, so an old response that was
taken just before the trackers became fresh is still dropped, and again as it moves to
the second, so a response still in the first stage when ``rst_n`` asserts never
reaches the pipes after their reset.

The queue counts and the read and write counts sample the bus handshakes in the same
two cycles, and the pipes see them one edge later as the trackers' readies and through
``axi_idle``. Each of those is one bit, and either value is an outcome that the interface
allows (a request taken and lost, or left for after the reset), but a count that goes
metastable has one clock period to resolve rather than a second flop.

The fence is answered (``fence_ready``, one cycle) when ``fence_valid``,
``disp_idle`` and ``seq_idle`` are high and the unit is idle: probe idle, page queue
and launch queue empty, both pipes and the write table empty and no AXI transaction
outstanding. The micro-TLB flush happens in the answer cycle.

Timing
------

``make synth-bv_lsu`` synthesizes the unit alone and times it at the slow corner
before placement, with the 2.5 ns clock and a quarter of the period on every port.
We keep 500 ps of setup slack on every path for the wires that placement adds.

No enable or data select of a wide register depends on an input that comes from
outside the vector unit: the translation answer, the AXI ready and response inputs
and ``buserr_ready``. Their valid, ready, ID, response and fault bits reach only
narrow state, namely queue pointers and counts, valid bits, per-entry beat counters
of the reorder buffer, the probe's state and fault cause, and the bus-error select,
and their data bits only the data inputs of registers. The reorder buffer RAM is a
macro, and its write enable and address come straight from the R channel. Before
placement a net has no buffer tree, so an input that drives the enable of a wide
register through one gate can take nanoseconds. In the whole-build timing (``make
synth``) the translation fault input did exactly that into the element walk's page
registers.

The paths below had less than 500 ps and were restructured:

.. list-table::
   :header-rows: 1

   * - Path
     - Before
     - Change
   * - Load address generator into the reorder buffer allocation (beat counts), through
       the start-plus-offset add, the page select and the ordering compares
     - 319.3 ps
     - The next request's address is a register, the first request of a load takes
       the start address, and the request's last byte is a compare and select against
       the load's last byte, with no adder (see Load pipe).
   * - The same path through an element load's ordering compare into the page queue pop
     - 384.7 ps
     - As above.
   * - Probe request valid into the last-page register, through an adder that
       synthesis shared between the request and the segment plan, and the request
       valid into ``lsu_ans_tval`` through a shared shifter
     - 381.3 ps
     - The request's first and last byte are formed in registers of their own, and a
       block form's fault address takes two cycles (see Probe).
   * - ``xlt_rsp_fault`` into the element walk's page registers (``e_ppn_q``), through
       one gate that drives their enables (whole build, ``make synth``)
     - -1,491.4 ps
     - The page registers load in every waiting cycle and the micro-TLB fill comes
       from a register stage (see Probe).
   * - Probe request uop into the first-byte and last-page registers, through a
       64-bit add
     - 395.7 ps
     - Only the page offsets are added at the port, and the page numbers are
       selected in the plan cycle (see Probe).
   * - Element walk's field address add through the page compares into the page
       queue entries
     - 435.3 ps
     - The field address is a register of its own.
   * - ``axi_rid`` through the reorder buffer's address select into the bus-error
       address, and the AXI ready inputs into the pipes' request and beat registers
     - 694.6 ps
     - Bus errors are registered, and the requests leave through two-entry queues
       (see AXI requests).
   * - Store address generator's op pointer through an element store's ordering
       compare (the element's last byte depends on the op's EEW) and
       ``st_elem_take`` into the page queue's count
     - 442.6 ps
     - Element entries pass through a two-entry stage that carries their last byte,
       and the write's compare starts from it (see Store pipe).
   * - Store data reader's op pointer through the op field multiplexers, the slice
       arithmetic and ``seq_rdp_ok`` into the register-file read request, and the
       grant on into the queues of every unit (whole build, ``make synth``)
     - 37.6 ps
     - The request and the permission tag leave from registers that the walk loads a
       cycle ahead, and the grant only selects whether they reload (see Store pipe).

None of the first seven changes adds a cycle to a load, a store or a fault-free
answer. A bus error is reported one cycle later than before, and a translation miss
fills the micro-TLB one cycle later. ``make test-lsu`` gives the same figures as before
them. At the top level (``make test-top``, seeds 1 to 4, before and after) the aligned
copy reads 26.29 to 27.96 and 26.00 to 26.94 B a cycle and writes 25.68 to 27.49 and
26.29 to 26.61, the unaligned copy reads 26.64 to 27.32 and 26.61 to 27.94 and writes
26.31 to 27.03 and 26.28 to 27.61, and the vertex loop runs at 0.951 to 0.969 and
0.959 to 0.965 vertices a cycle. The differences lie within the spread over seeds.
The element store stage delays each element store's writes by one cycle and leaves
its rate at one element a cycle. Block forms do not use it. With the stage,
``make test-lsu`` passes its 164 runs and gives the same figures as without it. The
top-level memory, fault, segment, fault-only-first and stress tests (``make
test-top``, 53 runs) pass, except the two copy rate tests, which measure exactly the
figures of the known issue below on seed 1.

The synthesis result of the element store path varies by about 200 ps from one run
to the next. A run of the RTL without the element store stage kept 588.6 ps over the
whole unit (264,621 cells) and 616.0 ps on this path. With the stage the unit has 264,323
cells and keeps 520.3 ps. The page queue's count keeps 730.7 ps, and its worst path
now starts at the queue's own read pointer. The stage itself keeps 868.4 ps on its
input side and 981.2 ps from its head into the AXI write trackers. The ten worst
paths of the two runs were these:

.. list-table:: Ten worst paths, ``make synth-bv_lsu``
   :header-rows: 1

   * - Run
     - Start
     - End
     - Slack (ps)
   * - before the stage
     - ``seq_mem_uop[68]``
     - ``u_st/op_two_q`` (eight entries)
     - 588.6
   * - before the stage
     - ``seq_mem_uop[62]``
     - ``u_ld/op_two_q[7]`` and ``[0]``
     - 591.7
   * - with the stage
     - ``u_probe/e_faddr[0]``
     - ``u_probe/e_faddr[63]``
     - 520.3
   * - with the stage
     - ``seq_mem_uop[69]``
     - ``u_st/op_two_q`` (eight entries)
     - 568.1 to 568.3
   * - with the stage
     - ``u_probe/e_faddr[0]``
     - ``u_probe/e_faddr[60]``
     - 584.2

The worst path of the second run is the 64-bit add of the next field address
(``e_faddr_q``) in the probe's element walk. That logic did not change, and the
probe kept 706.9 ps in an earlier run.
Both launch uop paths come from the store pipe's segment byte range into the two-page
flag. Every path keeps at least 500 ps in both runs.

``make -C syn synth-bv_lsu_st_rest`` (the store pipe without its interleaver, slow
corner before placement) gives 91,707 cells, 8,692 of them in the data reader. The
read request leaves the piece by 143.7 ps after the clock (``st_rd_valid``; the slice,
tag and mask fields by 112.1 ps) and the permission tag by 95.9 ps, against the
625 ps that the next unit's input budget allows. The grant and ``seq_rdp_ok`` reach the
reader's registers with 1,456.0 ps and 1,327.4 ps to spare. The reader's worst path
keeps 580.2 ps. It runs from the assembler's op pointer through the slice queue's pop
into the walk's registers, because a queue place freed by a pop is reused in the
same cycle. The piece's worst path, 75.3 ps, is the page slot input ``st_slot_entry``
through the op's start and end offsets to ``st_dist_hi``. It carries both port
budgets and does not involve the data reader.

The registered request adds one cycle between a slice's permission and its read, and
stores still follow each other without a gap. With it the copy (``make
test-top``, ``perf_copy`` and ``perf_copy_unaligned``, seeds 1 to 4) reads 28.38 to 29.23
B a cycle aligned and 28.27 to 28.78 unaligned, and writes 28.40 to 29.23 and 28.28 to
28.79. ``make test-lsu`` passes its 188 runs with its figures inside their earlier
ranges.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Structure
     - Size
   * - page queue
     - 16 entries
   * - micro-TLB
     - 16 entries, fully associative
   * - load and store pipes
     - 16 instructions each
   * - launch order queue
     - 32 entries
   * - load drain descriptor queues
     - 16 entries each
   * - load reorder buffer
     - 32 entries x 4 beats x 256 bits (32 Kbit RAM)
   * - write table (writes awaiting a response)
     - 16 entries
   * - store bursts between AW and W
     - 4
   * - segment store group buffers
     - 2 x 8 slices x 256 bits

Verification
------------

The unit has its own testbench in ``dv/lsu`` (``make test-lsu``). It drives the real
ports with a behavioural dispatch and sequencer (tags, RDSET/WRSET permissions with
the scoreboard rules, launch from an in-order memory queue), a register file with
random grants and the two-cycle read latency, a translation port that can fault on
any request, whose mapping can change and whose walk goes on through a unit reset
alone, and an AXI memory with random latency,
out-of-order and interleaved read IDs (reads of one ID in issue order), SLVERR and
DECERR pages and backpressure on every channel. Writes become visible in memory with their response, so reads race
with them. A reference model applies every instruction in program order when it is
answered. It checks the answer (fault element, cause, tval, trim), every register
write and every translation request, and at the end the register file, the memory the
model wrote, and every byte the unit wrote, so a stray write outside the model's
effects (a masked-off element, a faulting segment) fails the test.
Indexed accesses use four index groups (v24 to v31, one per index EEW) that the
test fills before it starts and that no load of the test writes. Within one probe the
translation model answers a page it was asked for again with the same fault status,
so the model can attribute every element to one answer. The bound checkers
``bv_lsu_chk``, ``bv_lsu_lrb_chk``, ``bv_lsu_probe_chk`` (page queue entries of each
form in element and field order, each element op ended by one SKIP or STOP entry, at
most two entries for a block form, only the answers to the probe's own requests
taken), ``bv_lsu_ld_chk``, ``bv_lsu_st_chk`` (no read
or write request without a translated page queue entry or page slot, so nothing at or
past a fault marker reaches AXI) and ``bv_lsu_st_rd_chk`` (a refused read request held
unchanged, its permission visible whenever the port names its tag, the port naming the
store of the walk, at most four slices between request and queue) run in every test. For the bus-side reset they also
check that no reorder buffer entry is owed data after an abort, that no beat of a lost
burst is sent, that every W beat belongs to an address taken since the last bus reset
with ``wlast`` on its last beat, that the write table is empty after the reset, and
that a reset that lost transactions raises ``buserr_valid`` two edges later.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - basic
     - aligned and unaligned unit-stride at every EEW, ``vstart`` > 0
   * - random_nomask, random_masked, random_dense
     - 150 to 200 random loads and stores over 1 to 8 KB, so that they meet on the
       same bytes, with fences
   * - random_all_17
     - 250 random accesses with masks, faults and restarts, fault-only-first, a
       SLVERR page, whole-register accesses and fences together
   * - whole_mask
     - whole-register loads and stores (1, 2, 4, 8 registers), ``vlm.v``/``vsm.v``,
       a load of v0 followed by masked accesses
   * - faults_6, faults_7
     - page and access faults on random pages, restart from the fault, fault-only-first
   * - kept_beat_store
     - model counterexample: kept beat read before an older store was written
   * - kept_beat_source
     - model counterexample: younger store ahead of the read that filled the kept beat
   * - late_write_load
     - a load of the bytes of the store just before it, with write responses 40 to 80
       cycles late, so the store has left the store pipe before the load reads
   * - kept_beat_late_write
     - a kept beat read while an overlapping write waits for its response, then a load
       that needs the written bytes from that beat
   * - kept_beat_stream
     - 24 back-to-back unaligned 512-byte loads, no store: every 32-byte beat is read
       from memory exactly once, in five bursts for the first load and four for each
       later one (one more where a load crosses a page)
   * - kept_beat_error
     - loads that end one beat into a SLVERR page, then loads that start in that beat:
       the failed kept beat is read once and its bytes stay unwritten
   * - kept_beat_trim
     - a fault-only-first load trimmed on its second page between a load and the next
       load that starts in its last beat
   * - kept_beat_bus_reset
     - a bus-side reset while the read of an unaligned load's last beat is the only one
       open, then a load that starts in that beat: it reads the beat again and writes
       memory's bytes
   * - page_queue_full
     - model counterexample: more pages in flight than the page queue holds, behind a
       slow overlapping store
   * - tlb_change
     - changed translations with and without a flushing fence
   * - bus_error
     - SLVERR and DECERR pages for reads and writes
   * - reset_mid_8, reset_mid_9
     - unit reset with AXI traffic in flight, an access in the first cycle after it
   * - reset_both_10
     - unit and bus resets together with traffic in flight
   * - axi_reset_idle
     - bus-side reset alone while the unit is idle, then traffic
   * - bus_reset_read_60
     - bus-side reset alone with reads in flight, one part way through its burst: the
       bytes of every read open at the reset, or taken and never presented, stay
       unwritten, all others are written, one report with code 0, the unit idles
       without ``rst_n``, a read waiting at the release is on AR in the second cycle
   * - bus_reset_half_burst_61
     - bus-side reset alone with a write burst part way through W: its other beats are
       never sent, writes answered before the reset are in memory, lost ones are not,
       later ones are exact, a write waiting at the release is on AW in the second cycle
   * - bus_reset_write_resp_62
     - bus-side reset alone with writes waiting 60 to 120 cycles for their responses,
       the same checks
   * - reset_unit_burst_63
     - DR-15: unit reset alone with reads in flight and a write burst part way through
       W, then a load of other bytes, a store, and a load of the stored bytes: the old
       burst ends with strobes low, the new data is exact
   * - strided_basic
     - strided loads and stores at every EEW with positive, negative, zero and
       page-sized strides, masked, with ``vstart`` > 0 and a misaligned element
   * - strided_random_34, strided_random_35
     - 200 strided and unit-stride accesses with masks, faults and restarts,
       fault-only-first, a SLVERR page and fences
   * - strided_pages
     - DR-6: two ``vlse8`` over 512 pages with translations that change after each
       answer; R-3: strided loads and stores against older stores and younger loads on
       the same bytes while the page queue is full
   * - indexed_basic
     - every index EEW against every data EEW, ordered and unordered, masked and
       unmasked, repeated indices, ``vstart`` > 0
   * - indexed_random_44, indexed_random_45
     - 200 indexed, strided and unit-stride accesses with faults, restarts, a SLVERR
       page and fences
   * - indexed_order
     - R-5: ``vloxei`` under out-of-order read data with other IDs; every read must be
       issued on ARID 0 in element order, with at least four in flight
   * - segment_basic
     - unit-stride, strided and indexed segment loads and stores for NFIELDS 2 to 8,
       fields of one and of four registers
   * - segment_random_52, segment_random_53
     - 160 segment and other accesses with faults across pages (segments probed
       whole), fault-only-first segment loads, a SLVERR page and fences
   * - segment_block_54, segment_block_55
     - unit-stride segment loads for NFIELDS 2 to 8 at every EEW and every field size
       with EMUL x NFIELDS <= 8, masked and unmasked, ``vstart`` > 0, fault-only-first,
       random faults, and a segment straddling a faulting page with its first fields
       before it (trap and restart, and a fault-only-first trim)
   * - segment_rate
     - 16 ``vlseg4e32`` at EMUL 2 (reported figure)
   * - segment_store_block_56, segment_store_block_57
     - unit-stride segment stores for NFIELDS 2 to 8 at every EEW and every field size
       with EMUL x NFIELDS <= 8, masked and unmasked, ``vstart`` > 0, random faults
       with restarts, segment loads of the same bytes, and a segment straddling a
       faulting page with its first fields before it (trap, nothing of the segment
       written, restart)
   * - segment_store_rate
     - 16 ``vsseg4e32`` at EMUL 2 (reported figure)
   * - strided_rate, gather_rate, ordered_gather_rate
     - 16 ``vlse32`` at LMUL 8 with a 64-byte stride, and 16 ``vluxei32`` and
       ``vloxei32`` gathers of 32 elements, under the memory conditions of the copy test
       (reported figures)
   * - copy_rate
     - ``vle32``/``vse32`` copy of 512-byte blocks from an unaligned source with 40 to
       60 cycles of read latency and 10% read-channel stalls

``make test-lsu`` runs the 48 tests with four seeds (0, 6, 8 and 10), 192 runs in
all, and all pass. Seeds 6, 8 and 10 are in the list because each found a fault in the
drain of a load that takes the kept beat. The kept-beat test fails when the kept-beat
rule is removed, and five tests fail when the store-after-load check is removed.
``indexed_order`` fails when the ordered-load rule is removed, and the three segment
tests fail when the drain's field register offset or the segment buffer's field
select in the W stage is changed (each fault planted by hand, run, and reverted,
before unit-stride segment loads took the block path).
``segment_store_block_56`` and ``_57`` fail when the cut at a faulting segment is
removed, and when the interleaver ignores the mask (each planted in a copy of the
RTL and run with seed 0).
``kept_beat_stream`` fails when the kept beat is never usable (row 19 of the mutant
table), which costs only bandwidth.
``kept_beat_bus_reset`` fails when the bus-side reset leaves the candidate in place
(run with seed 0 on a copy of the RTL).
With seeds 0 and 6, ``kept_beat_late_write`` fails when the write table is left out of
the kept-beat rule, and ``late_write_load`` fails when it is left out of the load's
ordering check.

The copy test returns due reads in the order they became due and measures from the
first read beat to the last write beat, as the requirements do. It gives 27.7 to
28.2 B a cycle each way over the four seeds. Its testbench has 16 tags, so the copy
of the whole unit is measured at the top level (``make test-top``, ``perf_copy`` and
``perf_copy_unaligned``, seeds 1 to 4): 28.63 to 28.76 B a cycle read and write
aligned, 28.57 to 28.87 read and 28.58 to 28.90 write unaligned, against the target
of 28 and the ceiling of about 28.8 that 10% read-channel stalls leave. The tests'
cycle accounting puts nearly every idle read-channel cycle down to those stalls.

The element forms are measured by ``make test-lsu`` from the first read request to
the last register write. A ``vlse32`` at LMUL 8 with a 64-byte stride reaches 0.49
elements a cycle: every element needs its own read and reorder buffer entry, so 32
reads in flight over about 60 cycles of latency set the rate. The ``vluxei32`` gather
of 32 elements reaches 0.23 to 0.25 elements a cycle, because each instruction also
waits for its index slices and its probe before the first read.
The ordered ``vloxei32`` gather of the same kind (``ordered_gather_rate``) reaches
the same 0.23 to 0.25 elements a cycle, against one element per memory latency
(about 0.02 elements a cycle) when each read waited for the previous one.

The block segment path is measured the same way by ``segment_rate``: 16
``vlseg4e32`` loads at EMUL 2, each of 512 bytes and 16 destination slices, reach 0.72
to 0.73 destination slices a cycle over the four seeds, one memory latency included.
The element walk that these loads used before read one field a cycle, which for
this load is at most one destination slice in eight cycles.

``segment_store_rate`` measures 16 ``vsseg4e32`` stores at EMUL 2 from the first
source read to the last write beat: 0.96 to 0.98 source slices a cycle over the four
seeds, against at most one field (an eighth of a slice) a cycle on the element walk
they used before.

Known issues
------------

* A strided or indexed segment load writes its destination slices once per element,
  so a younger instruction that reads them waits for the load's completion.
* A masked instruction's probe reads v0 in up to 16 chunks, and its rate is not
  measured.
