Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked
concrete cases through it and reported only faults they could show. A second reading of
the plan against the requirements added the cases marked R, and later reviews of the
changes to the plan (thirty-two tags and the bus-side reset, then ARID 0 reads and
reset assertion) added DR-11 to DR-18. The table keeps each failing
case, its severity, the fix, and the tests or runs that cover it, with their result on
the current design. Tests are named as suite/test, so ``top/dr1`` is the ``dr1`` test of
``make test-top`` and ``lsu/kept_beat_store`` a test of ``make test-lsu``.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - vle32 v8 (e32 m8), vfncvt.f.f.w v4, v8 (e16 m4), vse16 v4. The narrowing result
       slice was reported written after its first half, so the store read it with stale
       upper bytes while a read-channel stall held back the second half. A younger
       vle16 v4 could also overwrite it first.
     - high
     - A destination slice counts as written only when all of its bytes for the micro-op
       are written. Narrowing units, vfdot4 and vftrv4 assemble a slice and write it once.
     - ``top/dr1`` passes
   * - DR-2
     - vfadd.vv v8, v16, v24, v0.t at e32 m8 released v0 after its first data slice, so a
       younger vmslt writing v0 could change the mask under the later slices. The same
       happened to the halves of a widening source and to two operands naming one
       register.
     - high
     - A source slice counts as read at its last use (v0 after the last data slice).
       Units that read out of slice order release their sources at completion.
     - ``top/dr2`` passes
   * - DR-3
     - With eight tags and two-entry unit queues, stores waiting for data blocked younger
       loads, and a copy loop reached about 21 bytes a cycle.
     - high
     - Sixteen tags freed at the last register-file access, and eight micro-ops in each
       of the load and store pipes. A store leaves its pipe when its last beat is sent,
       and a 16-entry table of unacknowledged writes orders the loads behind it.
     - ``top/perf_copy`` fails: the copy runs below 28 bytes a cycle (known issue)
   * - DR-4
     - An unaligned copy source reads 17 beats for 16 slices because the beat shared by
       two loads is read twice, which caps the copy at 27.1 bytes a cycle.
     - high
     - The aligner keeps the last beat of a unit-stride load for the next load that
       starts in it. An overlapping older store or a fence drops it.
     - ``lsu/kept_beat_store``, ``lsu/kept_beat_stream`` and ``lsu/copy_rate`` pass;
       ``top/perf_copy_unaligned`` fails on the rate (known issue)
   * - DR-5
     - vfdot4 under round-up: pairs (1, 1), (2^-15, 2^-15), (0, 0), (0, 0) give 1 + 2^-23
       against an exact 1 + 2^-30, almost one ulp.
     - medium
     - vfdot4 and vftrv4 always round to nearest-even. The accuracy test runs under every
       frm value.
     - ``dot`` frm groups and ``top/dot4_frm`` pass
   * - DR-6
     - vlse8 with a 4096-byte stride at e8 m8 touches 512 pages, more than the micro-TLB
       holds, so the execution pass translated again after the accept and a changed
       answer had no response left to carry it.
     - high
     - Every translation passes from the probe to the pipes in a 16-entry page queue.
       Execution never translates, and the probe runs at most the queue depth ahead.
     - ``lsu/page_queue_full``, ``lsu/tlb_change``, ``lsu/strided_pages`` and ``top/dr6`` and ``top/dr6_forms``
       (strided and indexed accesses whose translation changes after the answer) pass
   * - DR-7
     - vle8ff trimmed vl from 512 to 100, but the following vmseq and vfirst had already
       been decoded with vl 512. A vsetvli queued behind a faulting vle32 survived the
       discard.
     - high
     - Decode of every younger instruction waits until the memory instruction is
       answered.
     - ``top/dr7`` passes
   * - DR-8
     - A request held valid while ready was low was taken in the cycle after a fault
       response. An illegal-instruction response had no closed window at all.
     - medium
     - From every trap decision the request channel stays closed until the core pulses
       trap-acknowledge.
     - ``top/dr8`` passes
   * - DR-9
     - vfdiv by zero, then csrwi fflags, 0: the divide's DZ flag arrived after the clear.
     - medium
     - The core uses the fence before every access to fflags, fcsr, vxsat and vcsr.
     - The scalar-core model fences before every flag CSR access of the ISS programs (``top/fp_mix`` and ``top/fence_stores`` pass)
   * - DR-10
     - After reset (vill set) vl8re32.v trapped although it does not depend on vtype, and
       vmsof.m with vstart 3 was accepted.
     - medium
     - vill is checked only by instructions that depend on vtype. vmsbf, vmsif and vmsof
       are illegal with a nonzero vstart.
     - ``top/dr10`` and ``disp`` pass
   * - DR-11
     - In the e32 m8 copy the in-order memory queue launches each store right behind its
       load, and the store holds a store pipe entry from launch to its last write beat.
       With eight entries a pipe at most eight iterations were in flight, as with sixteen
       tags, so thirty-two tags alone left the copy at 26 to 28 B a cycle.
     - high
     - The load and store pipes hold sixteen micro-ops each (half the tags).
     - ``top/perf_copy`` and ``top/perf_copy_unaligned``, seeds 1 to 4, pass: 28.57 to
       28.87 B a cycle read and write. The pipes hold about 14 loads and 14 stores on
       average, and the cycle accounting puts no idle read-channel cycle down to a full
       pipe
   * - DR-12
     - Source 0x10004 with the kept beat read five pieces of the aligned 128-byte blocks
       (3, 4, 4, 4 and 1 beats), so 32 reorder buffer entries held 6.4 loads and were
       full in 63% of the cycles.
     - high
     - Unit-stride, whole-register, mask and unit-stride segment reads are bursts of up
       to four beats from the first beat still needed, split only at 4 KB, so a 512-byte
       load that starts in the kept beat takes four entries. With that alone the
       entries filled with data answered ahead of older reads, so these reads are also
       issued on ARID 0 and come back in order.
     - ``lsu/kept_beat_stream`` passes (five reads for the first unaligned 512-byte load,
       four for each later one, every beat read once). ``top/perf_copy_unaligned``
       passes on seeds 1 to 4 (28.57 to 28.87 B a cycle read)
   * - DR-13
     - ``vse32 v8, (a0)`` then ``vle32 v16, (a0)``. A store left the load/store compare at
       its last write beat, before its write response, so the load issued in the next
       cycle could be served before the write landed.
     - high
     - The byte range of every write still waiting for its response is kept in a
       16-entry table, and a load's reads are compared with it as well.
     - ``top/dr13`` (vse32/vle32 and vs8r.v/vl8re32.v, aligned and not, every write
       response 60 cycles late), ``top/fence_stores`` and ``top/r3_strided_store`` pass
   * - DR-14
     - Copy from 0x10004, the one-beat read of 0x10200 fails (SLVERR, or lost at a bus
       reset). The next load was split without that beat and wrote 28 stale bytes of it
       into v8.
     - medium
     - The drain keeps the failing flag of the kept beat with its data, so a load that
       takes a failed beat leaves those bytes unwritten. The error is reported once, by
       the read. The same case worked through a trimmed fault-only-first load showed
       that a load ended by a fault marker kept the candidate after draining beats of
       its own. It now drops the candidate.
     - ``top/dr14`` (SLVERR and DECERR on the shared beat of an unaligned vle32 stream),
       ``top/reset_bus_kept_beat`` (the kept beat's read lost at a bus reset) and
       ``lsu/kept_beat_error`` pass, the last failing when the drain drops the kept beat's
       flag. ``lsu/kept_beat_trim`` passes, and fails without the candidate drop (each
       fault planted in a copy of the RTL)
   * - R-1
     - Requests carry no privilege or address space. A kernel vs8r.v fills a micro-TLB
       entry for a supervisor page, sret needs no sfence.vma, and a user vle32.v from
       that page hits and reads kernel data. A satp switch has the same effect across
       processes.
     - high
     - The interface specification requires a fence with micro-TLB flush on every
       change of effective privilege, satp, SUM or MXR.
     - ``make model`` (dispatch model) and ``lsu/tlb_change`` pass
   * - R-2
     - A load read a whole beat while an older store to its other half was still waiting
       for data. The beat was kept, the store then wrote and was acknowledged, and a
       later load took the stale kept bytes.
     - high
     - A kept beat is not reused when an older store overlapping it was unacknowledged
       when the beat was read or launched after it.
     - ``lsu/kept_beat_store`` and ``lsu/kept_beat_source`` pass
   * - R-3
     - vlse32 with stride 4096 and vl 32 after a vse32 to the page of element 20. The
       page queue holds elements 0 to 15 only, so waiting for the load's full range
       deadlocks and comparing the partial range lets element 20 pass the store.
     - high
     - Each AXI request's translated address is compared, when issued, with the ranges
       of older ops, which are complete because decode waits for each answer.
     - ``lsu/page_queue_full`` and ``lsu/strided_pages`` (strided loads and stores against
       older stores and younger loads while the page queue is full) and
       ``top/r3_strided_store`` pass
   * - R-4
     - A unit reset with a read outstanding on ARID 0 and a write burst half sent. The
       shared L2 is not reset, so the old read data went to the first new load and the
       new store's beats completed the old burst.
     - high
     - AXI trackers run on the interconnect's reset. After a unit reset they finish the
       open handshakes and bursts (strobes low) and drop old responses before new
       requests go out.
     - ``top/reset_unit``, ``top/reset_both`` and ``lsu/reset_mid_8`` pass
   * - R-5
     - vloxei elements read with different ARIDs can be served out of order, so a flag
       read as 1 paired with data read as 0, which RVV forbids for ordered loads.
     - medium
     - vloxei issues its element reads on ARID 0 in element order, and the interface
       requires the subordinate to perform and answer ARID 0 reads in issue order, so
       up to 32 of them are in flight.
     - ``lsu/indexed_order`` (every read on ARID 0, in element order, at least four in
       flight), ``top/r5_vloxei_order`` (a vloxei of a flag and its data under
       out-of-order reads between IDs) and ``top/r5_vloxei_pairs`` (two to six flag and
       data pairs per vloxei, masked and unmasked, under random read latencies; its
       order check fires when the load in a copy of the test is made unordered) pass
   * - R-6
     - The fence covered instructions "accepted before it", and a store still waiting in
       the dispatch queue behind a long vluxei had no response yet, so a scalar load
       after the fence read old data.
     - high
     - The fence covers every request transferred before it, answered or not. Requests
       discarded by a trap count as finished.
     - ``make model`` (dispatch model) and ``top/fence_stores`` pass
   * - DR-15
     - ``rst_n`` alone with reads in flight and a write burst half sent. With every AXI
       ready and valid low during ``rst_n``, old read data and write responses would be
       matched to new requests after the reset, and the next store's beats would
       complete the old burst.
     - high
     - The AXI trackers run on ``axi_rst_n``. During ``rst_n`` alone they take and drop
       old responses, finish a burst in progress with its remaining beats at all
       strobes low, and hold back new requests until nothing old is outstanding. The
       design already did this (R-4). A bus-side reset alone now ends every
       outstanding transaction as one bus error, and the unit finishes without
       ``rst_n``.
     - ``lsu/reset_unit_burst_63`` (reads in flight and a burst held part way through
       W: its beats after the two already queued reach memory with no strobe, and a
       load of other bytes, a store and a load of the stored bytes issued right after
       the reset are exact), ``lsu/reset_mid_8``, ``lsu/reset_mid_9``,
       ``top/reset_unit`` (seeds 1 and 2: reads outstanding and a write burst half sent
       at the reset, then a store first) and ``top/reset_both`` pass. The bus-side reset
       alone: ``lsu/bus_reset_read_60``, ``lsu/bus_reset_half_burst_61`` and
       ``lsu/bus_reset_write_resp_62`` pass, and so do ``top/reset_bus_busy``,
       ``top/reset_bus_ar_waiting``, the other ``top/reset_bus_*`` tests and
       ``top/reset_overlap_bus_first`` and ``top/reset_overlap_unit_first``
   * - DR-16
     - The plan had only block reads push their entry into the ARID 0 queue, but an
       element read that takes entry 0 is issued on ARID 0 as well. A ``vlse32`` at e32
       m8 (128 one-beat reads) would leave entry 0 owed forever, and a short ``vlse32``
       followed by a ``vle32`` would pair the element beat with the block read's entry.
     - high
     - Every read issued on ARID 0, whatever its kind, pushes its entry into the queue,
       each ARID 0 beat goes to the entry at its head, and the last beat pops it. The
       design already did this, and the plan was corrected.
     - ``top/arid0_strided`` (``vlse32`` of 33 to 128 elements, one beat each, ARID 0
       answered 100 to 300 cycles late) and ``top/arid0_pair`` (a short ``vlse32``
       followed at once by a ``vle32``, 24 rounds) pass on seeds 1 to 3. Each fails on a
       planted fault in a copy of the testbench's memory model (a block read answered
       ahead of an older element read on ARID 0, or each element read answered with the
       previous one's data)
   * - DR-17
     - Port outputs gated with the raw reset alone open as soon as the input rises, two
       edges before the synchronized reset releases the logic behind them, so a request
       taken in that cycle is lost and the core waits for it forever. A pulse shorter
       than the synchronizer reopens the gate before the internal reset asserts.
     - high
     - Both resets assert and release through synchronizers on a clock edge. Each port's
       valid and ready outputs are gated with the AND of the reset input and the
       internal reset. The interface specification gives the shortest pulse (three
       rising edges, two if the reset falls a setup time before the first) and the edge
       at which each port first accepts after each reset.
     - ``top/dr10`` (a request in the first cycle after ``rst_n``),
       ``top/reset_bus_first_cycle`` (``axi_rready`` and a waiting read request at the
       first edges the specification allows after ``axi_rst_n``) and
       ``top/reset_first_access_unit``, ``_bus`` and ``_both`` (the shortest pulse of
       each reset, then a request, a fence, read data and write responses at the first
       edge each port allows) pass
   * - DR-18
     - ``axi_rst_n`` falls just before an edge while the last beat of a read is on R. The
       handshake changes within the cycle, so the reorder buffer's write enable and the
       ARID 0 queue's pop can capture different values, and 32 stale bytes drain into
       the destination. B has the same exposure for the write table.
     - high
     - Read beats and write responses pass through two tracker registers, and the
       synchronized bus reset clears what the first caught at the last two edges before
       it asserts before any flop of the ``rst_n`` domain sees it. ``make elab`` lists
       every flop that one reset alone does not reset and that sees a net this reset
       changes asynchronously, and fails unless there is none.
     - ``top/reset_bus_edges`` (seeds 1 and 2, the reset at every offset from the cycle
       before a last read beat or write response to three edges after it) and
       ``top/reset_bus_last_edge`` (two edges before to two after the last read beat
       of a block or element read or a write response, 40 ps before the edge and at a
       random point) pass. ``top/reset_unit_ar_sweep``, ``_aw_sweep`` and
       ``_w_sweep`` put ``rst_n`` at every offset around a read request, a write request
       and a beat of a write burst and pass. The crossing report of ``make elab`` is
       empty on every build. Simulation cannot show the capture itself.
