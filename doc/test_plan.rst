Test plan
=========

The top-level tests run ``bv_top`` in the testbench of ``dv/tb`` against the reference
model. Most of them are ISS programs (``dv/tests/cases``) whose stimulus and expected
results come from QEMU, and the rest are directed or random tasks of the testbench that
add faults, bus errors, resets, slow memory and backpressure. Each test is named here as
``make test-top`` names it (``top/<test>``), and ``TOP_TESTS`` in ``dv/tb/tests.mk``
lists every test with its seeds. The unit suites (``make test-<unit>``) check each unit
alone and are not repeated here.

We measure what the tests reach in two ways. The default top-level model counts the
RTL's lines and branches, and the testbench carries the cover points of this plan as
named ``cover property`` statements in ``dv/tb/bv_tb_cover.sv``, which is bound into
``bv_top`` so that no design file changes. After ``make test-top``, ``make coverage``
merges the counts of all tests. It fails when lines or branches are below 90% of the
RTL (bound checkers and testbench files are left out) and prints
``FAIL coverage/<cover point>`` for every cover point that no test reached (the cover
properties of the bound checkers are counted as well). A cover point that is not
reached stays in the file and is listed as a known failure with its reason.

In every top-level test the core model matches completion pulses to micro-ops in issue
order, as it does register-file writes, and compares the flags of each pulse with the
reference model's flags for that micro-op. The model's accrued flags take a micro-op's
flags only when it completes, so after a unit reset they hold exactly the flags of the
micro-ops that completed before it, and the flags reported by then must equal them.
Every response is compared with the reference model, scalar result included, and every
illegal-instruction response must carry cause 2, the instruction word as tval, vstart 0,
result 0 and no vl.

Each table names a feature or case, the tests that exercise it and the cover point that
shows it happened in the run. A cover point fires on a single cycle, so it shows that
the case occurred, while the test's comparison with the model shows that the result was
right.

Instruction classes
-------------------

Every unit's instructions are run by the random ISS programs and by the directed tests
of its class. The cover points here show that each unit was driven to its limit and
that operands were read as soon as their producer wrote them.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Feature
     - Tests
     - Cover point
   * - Integer arithmetic, logic, shifts, compares and fixed point (``bv_ialu``)
     - ``rand_int_1`` to ``rand_int_3``, ``rand_arith_1`` to ``rand_arith_3``,
       ``mask_ops``
     - ``cover_ialu_queue_full``
   * - Integer multiply and divide (``bv_imul``)
     - ``rand_int_1`` to ``rand_int_3``, ``rand_arith_1`` to ``rand_arith_3``,
       ``div_special``
     - ``cover_imul_queue_full``
   * - FP add, multiply, multiply-add and conversions (``bv_fma``)
     - ``rand_fp_1`` to ``rand_fp_3``, ``fmacc_chain``, ``fp_mix``,
       ``load_fmacc_store``, ``perf_vfmacc``
     - ``cover_fma_queue_full``, ``cover_fflags_invalid``
   * - FP divide and square root (``bv_fdiv``)
     - ``div_special``, ``rand_arith_2``, ``rand_arith_3``
     - ``cover_fdiv_queue_full``
   * - vfdot4 and vftrv4 (``bv_dot``)
     - ``dot4_cancel``, ``dot4_frm``, ``dot_random``, ``vertex_loop``
     - ``cover_dot_queue_full``
   * - Slides, gathers, compress, reductions and mask instructions (``bv_perm``)
     - ``perm_slide``, ``perm_gather``, ``perm_ired``, ``perm_fred``, ``perm_mask``,
       ``perm_random``, ``rand_perm_1`` to ``rand_perm_6``, ``gatherei16_overlap``
     - ``cover_perm_refused``
   * - Unit-stride, whole-register, strided, indexed and segment accesses (``bv_lsu``)
     - ``copy``, ``copy_stream``, ``whole_reg``, ``mem_strided``, ``mem_indexed``,
       ``mem_segment``, ``seg_unit``, ``seg_stream``, ``rand_mem_1`` to ``rand_mem_6``
     - ``cover_lsu_load_refused``, ``cover_lsu_store_refused``,
       ``cover_ordered_index_load``
   * - vsetvl family and illegal encodings (``bv_disp``)
     - ``vsetvl_edges``, ``illegal_vill``, ``illegal_result``, ``gatherei16_overlap``,
       ``perm_edges``
     - ``cover_illegal``
   * - Tags, launch queues and register-file ports (``bv_seq``, ``bv_vrf``)
     - ``perf_copy``, ``copy_stream``, ``random_mix``, ``rand_mix_1`` to
       ``rand_mix_5``
     - ``cover_tags_all_live``, ``cover_seq_alu_queue_full``,
       ``cover_seq_mem_queue_full``, ``cover_vrf_read_refused``,
       ``cover_vrf_write_refused``, ``cover_chain_read``
   * - Masked instructions with an undisturbed mask policy
     - ``random_mix``, ``mask_ops``, ``seg_unit``, ``fp_mix``, ``dr2``
     - ``cover_mask_undisturbed``

``cover_chain_read`` fires when a unit is granted a read of a slice within three cycles
of the slice's write grant. That is the tightest chain the design allows, because the
write is broadcast in the cycle after its grant and the scoreboard registers the read
permission it gives. ``cover_mask_undisturbed`` fires on a write of a masked instruction
that leaves some bytes of the slice alone.

Register-file arbitration and unit overlap
------------------------------------------

These tests keep as many units as possible reading the register file in the same
cycles, so that a fault in read arbitration, in the grants into the units' queues, in
``bv_perm``'s request and write paths or in the LSU's translation path shows up as a
wrong register write or stored byte. Each of them prints the largest number of read
requesters seen in one cycle, the number of cycles with six or more, and its read
requests and grants. In ``make test-top``, ``stress_shared_read`` reaches 12, 10 and
11 requesters at once on seeds 1 to 3, ``stress_xlt_fault`` 8 to 11, and the
``rand_stress`` programs 5 to 8, because the in-order launch and their chains keep
some units waiting. ``stress_crowd`` (below) reaches 14 or more.

The ``rand_stress`` programs run in bursts. A burst sets a random vtype at LMUL 1 to 8
and then gives one instruction to each unit: two memory accesses first, because decode
waits for the answer to each of them, then an FP multiply-add, an integer operation, a
multiply, a gather, slide or vcompress and a reduction or mask operation in a random
order, and last a divide or square root on at most eight elements, since both dividers
are iterative. Strided, indexed and segment accesses, gathers and ordered FP reductions
work at element rate and would hold up the in-order launch for hundreds of cycles, so
the programs use them only on short groups. About a third of the sources are the
destinations of the last few instructions, so every unit consumes the slices of every
other one, in both orders.

QEMU does not know ``vftrv4`` and ``vfdot4``, so most bursts end in a dot slot: a
``vsetvli`` at SEW 32 and a whole-register load from the first kilobyte of the data
region. The testbench puts a ``vftrv4`` or ``vfdot4`` between the two, reading groups
that the last instructions wrote, followed by consumers in other units (a store outside
the program's region, an FP add or multiply-add, ``vredsum`` or ``vxor``) that write
only the slot's group. The reload then restores QEMU's state. Every program sets NV, OF,
UF and NX at its start, so the flags of the added instructions change nothing that QEMU
sees, while every added register write and stored byte is checked against the model.

``stress_crowd`` gives each unit one operation of its own in every round, all reading
the same two source groups at SEW 32 and LMUL 2, 4 or 8: a store and a load (each
masked at random), a ``vfmacc``, a ``vmacc``, a compare into v1, a reduction, slide,
``vcompress`` or gather, and a ``vftrv4``, with a short ``vfdiv`` in about one round
of four. Each unit writes a group that no other unit of the round reads, and in a
third of the rounds one source is a result of the round before, so the in-order
launch seldom waits on a chain. The source groups are aligned, so every unit starts
in bank 0 and the requests pile up on one bank. In ``make test-top`` it reaches
15, 14 and 14 read requesters at once on seeds 1 to 3, and twelve or more
in 48, 67 and 67 cycles.

Every top-level test also runs a reference check of ``bv_vrf`` at its ports
(``bv_tb_arb_chk``, bound into ``bv_vrf``). It predicts each cycle's read and write
grants from the requests, their tags and ``seq_head_tag`` by the rule of the register
file specification, and reports every difference with the bank's requests, their
ages, and the grants expected and seen. It also checks that a refused read or write is
presented unchanged in the next cycle, that a granted read returns two cycles later
with the slice and v0 bits that the writes granted before it left (bytes not yet
written since power-on are not compared), and that no request waits longer than the
interface specification allows (section Ordering): 37 cycles per tag for a read and
64 per tag for a write, so 592 and 1,024 cycles with 16 tags. The check takes the tag
count from the width of ``seq_head_tag``. The bounds rest on the most grants that one
micro-op gets from one bank (37 reads, 64 writes), and the check counts those as well,
per tag from its first grant until the head of the pool passes it. At the end of a
test it prints its request and grant counts, the largest number of requesters in one
cycle, the longest wait and the most grants of one bank to one micro-op. The longest
read wait we have seen is 25 cycles (``stress_crowd``, seed 3). The per-micro-op
counts reach their bounds: 37 reads in ``perm_gather`` and 64 writes in ``mem_segment``
and ``fault_mem_chain``.
``cover_vrf_reads_12`` fires in a cycle with twelve or more read requests and
``cover_vrf_bank_contest_4`` in one with four or more refused.

The check was shown to fail on three deliberate test bugs in ``bv_vrf``, each applied
to a copy of the RTL and never to the product. The copies were built for the top
level without the register file's own bound checker (``bv_vrf_chk``), so that only
this check could report them, and every error in these runs came from it. The rows
are not in the mutant table, because the table's lines are drawn by its script and a
top-level model takes several minutes of processor time to build.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Deliberate fault
     - ``stress_crowd`` seed 1
     - ``rand_stress_1`` seed 1
   * - Read order reversed, the youngest tag wins (``<=`` and ``<`` of the read
       age compare turned into ``>=`` and ``>``)
     - 1,273 errors, first at cycle 219
     - 52 errors, first at cycle 294
   * - Equal read tags go to the higher requester index (``j < i`` turned into
       ``j > i``)
     - 496 errors, first at cycle 250
     - 48 errors, first at cycle 260
   * - Write age taken from the tag alone, without ``seq_head_tag``
     - 24 errors, first at cycle 313
     - passes (no write conflict across the tag wrap)

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Case
     - Tests
     - Cover point
   * - Every unit streaming at once, chained to each other at slice granularity
     - ``rand_stress_1`` to ``rand_stress_6``, ``fault_rand_stress_1``,
       ``fault_rand_stress_4``, ``fault_rand_stress_6``
     - ``cover_chain_read``, ``cover_vrf_read_refused``
   * - Seven units reading one source group right behind its producer
     - ``stress_shared_read``
     - ``cover_vrf_read_refused``
   * - A slow reader and a younger writer of one group in different units, then a
       consumer of the new value
     - ``stress_war``
     - ``cover_chain_read``
   * - ``vrgather.vv`` at LMUL 8 beside a ``vfmacc`` chain that reads the gather's
       source, a load stream, and a load that overwrites the source
     - ``stress_gather``
     - ``cover_vrf_read_refused``
   * - Slow translation answers with page and access faults while five units have reads
       of shared groups queued
     - ``stress_xlt_fault``
     - ``cover_xlt_page_fault``, ``cover_xlt_access_fault``, ``cover_trap_vstart``
   * - Twelve or more read requesters asking in one cycle, four or more of them refused
     - ``stress_crowd``
     - ``cover_vrf_reads_8``, ``cover_vrf_reads_12``, ``cover_vrf_bank_contest_4``

Traps and restarts
------------------

A fault response carries the first faulting element in ``vstart``, and the handler in
the testbench's core model sends the instruction again from there.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Feature
     - Tests
     - Cover point
   * - Page and access fault at a later element
     - ``fault_random``, ``fault_forms``, ``fault_copy``, ``fault_load_fmacc_store``,
       ``fault_mem_strided``, ``fault_mem_indexed``, ``fault_mem_segment``,
       ``fault_mem_chain``
     - ``cover_trap_vstart``, ``cover_xlt_page_fault``, ``cover_xlt_access_fault``
   * - Restart from the faulting element
     - the fault tests above, ``dot4_vstart``, ``seg_unit_fault``
     - ``cover_restart_vstart``
   * - Fault at element 0
     - ``fault_forms``, ``fault_mem_segment``, ``ff_trim``, ``dr6``
     - ``cover_fault_first_element``
   * - Illegal instruction and the closed request window after a trap
     - ``illegal_vill``, ``dr8``
     - ``cover_illegal``

The ``fault_`` form of an ISS program injects page and access faults on three pages of
its region that the program touches, each for the access kind (load or store) that
touches it. The pages come from a run of the whole program on a copy of the reference
model in which no translation faults. At the end, every injected fault must have been
met: its page repaired by the handler, or last answered with the fault (a trimmed load).
Only after a trim, which changes vl and so the pages of later instructions, is a fault
that was not met noted instead of failing the test. A handler repairs a page for loads
and stores alike, so a fault of the other kind on the same page is met with it. A trap and its restart end in the ISS's fault-free state, but a
fault that trims a fault-only-first load does not, because every later instruction
runs with the trimmed vl. From that response on, the program is checked against the
reference model alone: its answers and register-file writes as before, the reads of vl
and the flag CSRs, and the final registers and memory. Faults on random pages rarely
trim a load, because an unmasked load of the same page traps first and the handler
repairs the page. So from a random masked ``vle<eew>ff.v`` of the program on, each one
is put behind a fence that flushes the micro-TLB, and the first of them whose element 0
is masked off gets a load fault on its page as it is presented. The fault then trims
the load at its first active element. ``fault_mem_chain`` runs on seeds 1 to 4, on each
of which one ``vle<eew>ff.v`` of the chain is trimmed this way (the log shows the
response with the new vl), and it fails when no load was trimmed.

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Case
     - Tests
     - Cover point
   * - Fault-only-first faulting at element 0 versus a later element
     - ``ff_trim``, ``mem_ff``, ``seg_unit_fault``, ``dr7``
     - ``cover_fault_first_element``, ``cover_ff_trim``
   * - A segment load faulting mid-segment across a page
     - ``seg_fault_page``, ``seg_unit_fault``
     - ``cover_segment_fault_page``
   * - vl = 0 and vstart >= vl
     - ``vl0_vstart``, ``vl0_forms``, ``perm_edges``, ``perm_vl0_all``
     - ``cover_vl_zero``, ``cover_vstart_ge_vl``
   * - An ordered FP reduction with signed zeros and NaNs
     - ``fred_zero_nan``, ``fred_edges``, ``perm_fred_hand``
     - ``cover_fred_nan``
   * - vfdot4 restarted from a nonzero vstart
     - ``dot4_vstart``
     - ``cover_restart_vstart``

``cover_segment_fault_page`` fires when a segment access faults at an address past the
start of its segment. The first field then lies on the page before, because a fault on
the segment's own page would have been taken at its first field. ``cover_fred_nan``
fires when the FP reduction takes a source slice with a NaN in an element that the
mask enables (elements past vl are not told apart).

Design review cases
-------------------

The design review lists each failing case of the plan with the test that checks its
fix. The cover points show that the condition behind each case came up in the run.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Case
     - Tests
     - Cover point
   * - DR-1
     - ``dr1``
     - ``cover_chain_read``
   * - DR-2
     - ``dr2``
     - ``cover_mask_undisturbed``
   * - DR-3, DR-4
     - ``perf_copy``, ``perf_copy_unaligned``, ``copy_stream``
     - ``cover_tags_all_live``, ``cover_lsu_store_refused``
   * - DR-5
     - ``dot4_frm``
     - ``cover_dot_queue_full``
   * - DR-6
     - ``dr6``, ``dr6_forms``
     - ``cover_xlt_page_fault``, ``cover_restart_vstart``
   * - DR-7
     - ``dr7``
     - ``cover_trap_vstart``
   * - DR-8
     - ``dr8``
     - ``cover_trap_vstart``, ``cover_illegal``
   * - DR-9, R-6
     - ``fp_mix``, ``fence_stores``
     - ``cover_fence_waits_stores``
   * - DR-10
     - ``dr10``
     - none (line coverage only)
   * - DR-13
     - ``dr13``
     - ``cover_load_waits_store``
   * - DR-14
     - ``dr14``
     - ``cover_bus_error_read``
   * - DR-16
     - ``arid0_strided``, ``arid0_pair``
     - none (both tests require element reads on ARID 0 themselves)
   * - R-1
     - ``fence_stores``
     - ``cover_fence_flush_tlb``
   * - R-2
     - ``kept_beat_fence``, ``seg_stream``
     - ``cover_load_waits_store``
   * - R-3
     - ``r3_strided_store``
     - ``cover_load_waits_store``, ``cover_pageq_full``
   * - R-4
     - ``reset_unit``, ``reset_both``, ``reset_bus``, ``reset_bus_busy``
     - ``cover_reset_core_busy``, ``cover_reset_bus_busy``
   * - R-5
     - ``r5_vloxei_order``, ``r5_vloxei_pairs``
     - ``cover_ordered_index_load``, ``cover_read_out_of_order``

Ordering rules of the interface
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Rule
     - Tests
     - Cover point
   * - A load waits for an older store to the same bytes
     - ``r3_strided_store``, ``rand_mem_1`` to ``rand_mem_6``, ``rand_mix_1`` to
       ``rand_mix_5``, ``seg_stream``
     - ``cover_load_waits_store``
   * - A store behind an older load, two stores to one address, ``vsoxei`` with
       repeated indices
     - ``r3_strided_store``, ``mem_indexed``, ``rand_mem_1`` to ``rand_mem_6``
     - none (line coverage only)
   * - Read data out of order between IDs, in order on ARID 0
     - ``r5_vloxei_order``, ``r5_vloxei_pairs``, ``perf_vlse32``, ``perf_copy``
     - ``cover_read_out_of_order``, ``cover_lrb_full``
   * - A fence waits for the work before it, and a micro-TLB flush
     - ``fence_stores``, ``kept_beat_fence``
     - ``cover_fence_waits_stores``, ``cover_fence_flush_tlb``
   * - A bus error on a read and a write
     - ``slverr``
     - ``cover_bus_error_read``, ``cover_bus_error_write``
   * - A second bus error before the core takes the first
     - ``bus_error_overflow``
     - ``cover_bus_error_overflow``
   * - A request presented in the cycle of a trap decision
     - ``dr8``
     - ``cover_trap_vstart``
   * - A load of the bytes of an older store whose write response is 60 cycles late
     - ``dr13``
     - ``cover_load_waits_store``
   * - Write responses held until 16 writes wait, then returned back to back, with
       loads of the stored bytes and stores over loaded bytes
     - ``axi_b_bunch``
     - ``cover_load_waits_store``
   * - Read data held until 32 reads wait, then returned without a stall in any order
       between IDs, with older readers holding back the loads' destinations
     - ``axi_r_bunch``
     - ``cover_read_out_of_order``, ``cover_lrb_full``
   * - Stores across a page edge with a store fault on either page, each followed by a
       load across the same edge that overlaps the stored bytes, with late write
       responses
     - ``page_edge_overlap``
     - ``cover_trap_vstart``, ``cover_load_waits_store``
   * - A kept beat whose read failed, taken by the next load
     - ``dr14``
     - ``cover_bus_error_read``
   * - A fence in a trap window
     - ``corner_trap_fence``
     - ``cover_fence_flush_tlb``
   * - A unit reset, a bus reset, or both in a trap window, and an acknowledge outside
       any window
     - ``corner_trap_reset``, ``trap_unit_reset``, ``trap_bus_reset``
     - none
   * - Register-file requests of one bank: order, held requests, wait bounds
     - every test, through ``bv_tb_arb_chk``
     - ``cover_vrf_read_refused``, ``cover_vrf_bank_contest_4``

``cover_read_out_of_order`` fires when read data fills a load reorder buffer entry
while the oldest entry still waits for its data.

``r3_strided_store`` builds the R-3 case in each round. The memory takes no read until
the probe has filled the page queue with the first 16 elements of a ``vlse32`` (stride
4096, vl 32), so element *HIT* (18 to 31) has not been translated when the queue is
full, and the test checks both. In even rounds an older ``vse32`` covers element *HIT*
and the memory holds back its write response until the load has read every element
below *HIT*. The read of element *HIT* must be issued after that response, and it
returns the stored bytes. In odd rounds the store is younger, and its write must be
issued after element *HIT*'s data has returned. The order is checked at the AXI ports
and the data against the reference model.

``dr13`` stores a register group and loads it back from the same bytes, four times as
``vse32``/``vle32`` (one of them with a short vl) and four times as ``vs8r.v``/
``vl8re32.v``, half of them at an address that is not 32-byte aligned. Every write
response comes exactly 60 cycles after the last beat of its burst, and the memory model
changes its bytes only when it sends the response. The test checks that the load was
answered before the store's first write response, so the order really mattered, that
no read of a byte of the store was issued before the response of the write that covers
it (at the AXI ports), and through the reference model that the load returned the
stored bytes.

``axi_b_bunch`` and ``axi_r_bunch`` hold back one response channel until the unit has
the most transactions outstanding that the interface allows on it (16 writes, 32
reads), or for up to 400 cycles, and then return everything owed at once, over and over
until the program ends. Both fail if the limit was never reached. ``axi_b_bunch`` also
needs at least 16 write responses on consecutive edges. In both, every access covers
whole aligned beats, so the testbench can check at the ports that no read and write of
the same bytes are outstanding together (a read issued while an overlapping write
waits for its response, or the reverse), besides the data check of the reference
model. The loads of ``axi_r_bunch`` are strided (a read per element on IDs 1 to 31),
unit-stride, unordered indexed, and unit-stride behind a ``vfdiv.vv`` that reads the
load's destination.

``page_edge_overlap`` draws EEW, LMUL and vl in each of 24 rounds and stores a group so
that the page edge falls at a random element. A store fault on the second page (or, in
one round of six, on the first) makes the store trap at the edge element (or element
0) and restart. The load that follows starts a random number of elements before or
after the store, masked or not, and is a unit-stride load, a fault-only-first load, a
strided load that walks down across the edge, or a whole-register load that starts at
most 64 bytes before the edge; a third of the rounds put a load fault on the second
page. Physical pages are scrambled, and write responses come 20 to 90 cycles after
their bursts, so the loads meet stores that are not yet acknowledged. The test fails
if fewer faults are taken than stores faulted.

``dr14`` runs six rounds of four ``vle32`` loads at LMUL 1 that follow each other
through memory from an address 4 to 28 bytes past a beat boundary, so each starts in
the last beat of the one before. The first read of one of these shared beats answers
SLVERR (DECERR in odd rounds). From the read log it finds whether the next load read
the beat again or took the kept beat. The bytes of the failing read must keep their
old value in the earlier load's register, and so must the later load's bytes of the
beat when it took the kept beat. A read of the beat again must succeed and write them.
Each round must give exactly one bus-error report, with the failing read's address and
code, and at least one round must take the failed kept beat.

``trap_bus_reset`` takes a load fault in each of four rounds and holds back the
acknowledge. Once ``bv_idle`` is high it resets the bus alone. The request channel
must stay closed through the reset and until the acknowledge, which comes in the first
cycle after the bus reset in odd rounds, and the restarted load must read and match the
model. ``trap_unit_reset`` resets the unit in a trap window, alone on odd seeds and with
the bus on even ones. The new program is presented from the first cycle after the
reset, without an acknowledge, and the core pulses ``disp_trap_ack`` in the cycle its first
request is taken, which must change nothing. ``corner_trap_fence`` raises a fence in
every trap window and acknowledges only after the fence is answered, so a fence that
waited for the acknowledge would hang the test.

``bus_error_overflow`` leaves the bus-error report untaken while errors arrive: a read,
a write and a read (DECERR) error, then a write and a read error, and last a single
read error. The report must show the first error of each group with its physical burst
address, stay unchanged until it is taken, and carry ``buserr_overflow`` when more
errors followed. After it is taken no other report may follow. Each failing read is one
four-beat burst of an aligned unit-stride load, and the registers it would have written must keep
their old bytes, while the rest of the load is written.

Resets
------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Case
     - Tests
     - Cover point
   * - Core reset with work in flight
     - ``reset_unit``, ``reset_both``
     - ``cover_reset_core_busy``
   * - Core reset alone with reads outstanding and a write burst half sent (DR-15)
     - ``reset_unit``
     - ``cover_reset_core_busy``
   * - Core reset alone during a translation walk, answered after the release, with
       new loads and a store to other pages (odd seeds) or nothing sent until the answer
       (even seeds)
     - ``reset_unit_xlt_owed``
     - ``cover_reset_core_busy``
   * - Bus reset with the core reset high and work in flight
     - ``reset_bus_busy`` (``reset_bus`` resets the bus while the unit is idle)
     - ``cover_reset_bus_busy``
   * - Bus reset with a read request held at the read address port
     - ``reset_bus_ar_waiting``
     - ``cover_reset_bus_busy``
   * - Bus reset during a read burst while an older load drains
     - ``reset_bus_drain``
     - ``cover_reset_bus_busy``
   * - Bus reset with a write burst half sent
     - ``reset_bus_write``
     - ``cover_reset_bus_busy``
   * - Bus reset while a fence waits for write responses
     - ``reset_bus_fence``
     - ``cover_reset_bus_busy``
   * - Bus reset while a store waits for an older load to the same bytes
     - ``reset_bus_store_held``
     - ``cover_reset_bus_busy``
   * - Bus reset while a trimmed fault-only-first load or a fault waits to be answered
     - ``reset_bus_ff``, ``reset_bus_trap``
     - ``cover_reset_bus_busy``
   * - Bus reset while the read of a kept beat is outstanding
     - ``reset_bus_kept_beat``
     - ``cover_reset_bus_busy``
   * - Bus reset while only the read of an unaligned load's last beat is outstanding,
       then, without a fence, a load that starts in that beat (it must read memory)
     - ``reset_bus_kept_drop``
     - ``cover_reset_bus_busy``
   * - Requests waiting through a bus reset, first request after it
     - ``reset_bus_first_cycle``
     - ``cover_reset_bus_busy``
   * - Core and bus resets overlapping, in both orders
     - ``reset_overlap_bus_first``, ``reset_overlap_unit_first``
     - ``cover_reset_core_busy``, ``cover_reset_bus_busy``
   * - Bus reset one cycle before and 0 to 3 cycles after the last read beat or the
       write response of the only transaction
     - ``reset_bus_edges``
     - ``cover_reset_bus_busy``
   * - Bus reset while a bus-error report is held, with every request of the work in
       flight at the ports; completions and the fence during the reset
     - ``reset_bus_held_report``
     - ``cover_reset_bus_busy``
   * - Two bus resets 0 to 8 cycles apart, the second while the release of the first
       is still passing the synchronizers
     - ``reset_bus_twice``
     - ``cover_reset_bus_busy``
   * - Bus reset while 24 or more reads and 12 or more writes, held back by the memory,
       are being answered back to back
     - ``reset_bus_bunch``
     - ``cover_reset_bus_busy``
   * - Core reset alone falling at every cycle offset from four before to four after a
       read request, a write request or a beat in the middle of a write burst
     - ``reset_unit_ar_sweep``, ``reset_unit_aw_sweep``, ``reset_unit_w_sweep``
     - ``cover_reset_core_busy``
   * - A request, a fence and the AXI ports in the first cycle that each allows after
       the core reset, the bus reset and both, at the shortest pulse (DR-17)
     - ``reset_first_access_unit``, ``reset_first_access_bus``,
       ``reset_first_access_both``
     - ``cover_reset_core_busy``, ``cover_reset_bus_busy``
   * - Bus reset falling at every offset from two cycles before to two after the last
       beat of a unit-stride or a strided read, or a write response (DR-18)
     - ``reset_bus_last_edge``
     - ``cover_reset_bus_busy``
   * - Core reset alone at a random point of a translation walk, with accesses to fresh
       pages after it
     - ``reset_xlt_random``
     - ``cover_reset_core_busy``

The resets are sampled on the clock, which keeps running through them, and the two
reset cover points are the only ones not disabled during reset.

Apart from the copy loops described below, each bus reset test runs a program whose
loads write every register byte at most once and whose stores write every memory byte
at most once, and resets the bus when the traffic is in the state the test names. The
memory model keeps a list of what the reset took from it: reads still owed beats,
writes not fully taken or owed their response, and addresses waiting at the ports. The unit must finish the program and reach
``bv_idle`` without ``rst_n``. Everything the reset did not touch is compared with the
reference model as usual, and the rest is checked against the interface specification
as follows.

* A load byte that no read served, other than a read the reset took away, keeps its old
  value. Where a finished read and a lost one both cover its beat (a kept beat that the
  next load may read again), either value is allowed.
* A write beat that was not taken before the reset is never sent after it. Memory keeps
  either the old or the new value of every byte of a lost write. The first two writes
  that had sent nothing may have been lost in the unit's queues, so each of them is
  either missing or sent whole.
* Exactly one bus error is reported, with code 0, address 0, no overflow and not a
  write, and ``buserr_valid`` is first sampled high at the fifth edge after
  ``axi_rst_n`` falls. A bus reset of an idle unit (``reset_bus``) reports none.

``reset_bus_busy`` and ``reset_bus_ar_waiting`` reset the bus in a copy loop through
v8, so a load byte that keeps its old value is stored by the next store. The test
follows this through the loop: each byte of the target must hold a value that v8 could
have held when its store read it.

``reset_bus_first_cycle`` holds the bus in reset for 60 cycles while new loads and a
store reach the unit. The trackers leave reset at the second edge that samples
``axi_rst_n`` high and raise ``axi_rready`` at the third, so it must be first sampled
high at the fourth edge. They take the first waiting read request at the fourth edge,
so it must be first sampled at the fifth. The memory answers with no latency, so the
first read's data returns while the next requests go out.

``reset_bus_edges`` runs ten phases, each with one 128-byte ``vle32`` or ``vse32``
whose transaction is the only one on the bus. The bus reset falls 0.3 ns after the edge
that transfers the last read beat or the write response, or after one of the three
edges that follow, or in the cycle before that transfer, with the beat or the response
valid and ready. The trackers pass read beats and write responses through two
registers, which their synchronized reset clears two edges after ``axi_rst_n`` falls,
so a transfer in the cycles before the reset is still in flight inside the unit. When
the transfer came first,
nothing is lost: every byte of the load must be written, the store stands (a load
after the reset reads it back), and no bus error may be reported. When the reset came
first, the transaction is lost as the table above says and one report is expected.

``reset_bus_held_report`` holds the core's bus-error input low after a read answered
SLVERR, so the report stays up. A load (its four reads taken, their data held back by
the memory), a store (both writes sent, their responses held back), a younger add and a
fence are then in flight, and nothing else. The bus resets and stays in reset for 300
cycles. Every micro-op not complete at the reset must send its completion pulse, the
fence must be answered and ``bv_idle`` must rise while ``axi_rst_n`` is still low. After
the reset, exactly one report may be taken: the held one, with its own code and address
and ``buserr_overflow`` set by the reset. The lost load's bytes keep their old values
and the store's bytes may hold either value.

``reset_bus_bunch`` runs the copy loop of ``reset_bus_busy``. The memory holds write
responses until 12 writes wait and then read data until 24 reads wait (the stores need
the loads' data, so the other order never gets past four writes, which is how the
test's own guard first failed), returns them all without a stall and resets the bus 0
to 20 cycles later. The copy's outcome and the report are checked as for
``reset_bus_busy``.

``reset_bus_twice`` resets the bus twice in a stream of four loads and four stores,
with the hold of each reset and the gap between them drawn from the seed (seed 1: gap 0,
seed 2: gap 7). The byte outcomes are checked as above over both resets. Each reset
that took a transaction from the ports must be reported, by a report of its own or by
the overflow flag of the report before it. A second reset that met only requests
inside the unit's queues may add a report, as the interface specification leaves
that to the unit's internal state (seeds 7 and 12 show such a report).

``reset_overlap_bus_first`` and ``reset_overlap_unit_first`` draw the gap between the
two assertions and the order of the releases from the seed. Seeds 1 and 2 release the
resets in the reverse order of their assertion and seed 4 in the same order. A new
program is presented from the first cycle after the unit reset ends.

The memory model also checks the unit reset alone. A request whose valid rises after
the unit has left reset must wait until nothing from before the reset is outstanding,
and a burst from before the reset may carry at most four beats with strobes set after
it: the two already queued and two that the trackers can take before the unit's
synchronized reset asserts. ``reset_unit`` resets the unit with reads outstanding and a write
burst half sent, and its new program starts with a store that needs no load, so that
the store's beats would meet the old burst. No bus error may be reported for
transactions that a unit reset abandoned.

A request whose valid rises while a transaction from before the unit reset is still
outstanding counts as one the unit had queued before the reset, because a new one
would have to wait. The memory model allows at most four requests a channel from before
the reset to be taken after it (two queued and one at each of the two edges before the
unit's synchronized reset asserts), and it marks the write bytes of old bursts, so the store checker
can check the stores after the reset byte by byte while those of the abandoned work
drain unchecked.

The sweep tests (``reset_unit_ar_sweep``, ``reset_unit_aw_sweep`` and
``reset_unit_w_sweep``) run nine rounds each. A round starts two loads or two stores of
512 bytes, and the memory lets one of their read requests, write requests or write
beats (drawn from the seed) wait at the port and then takes it at a known edge. ``rst_n``
falls in the cycle that ends four edges before that edge in the first round and four
edges after it in the last, at a random point of the cycle or 40 ps before the edge,
and stays low for three to six edges. The waiting transfer must still be taken at its
edge, because the trackers send what they had queued. After the reset the core sends
a store of ``vid.v`` data to an unaligned address before anything else, then a load of
fresh data and its store, and loads every register again. Every byte of these is
checked against the model, each of their beats must be read or written exactly once
and each old read or write at most once, and each byte of the area of the abandoned
stores must hold its old value or the value that its store writes.

``reset_first_access_unit``, ``reset_first_access_bus`` and ``reset_first_access_both``
hold their resets low across three edges, the shortest pulse, in four rounds of loads
and stores. Edges are counted from the first one that samples the reset high. With
``rst_n`` the core holds a request (even rounds) or a fence (odd rounds) across the
reset. ``disp_req_ready`` must not be sampled high before the fourth edge, the request
must be taken and answered, and the fence must be answered exactly once, not before the
sixth edge after ``rst_n`` alone and not before the fourth after both resets (after
``rst_n`` alone the unit answers it once the old AXI transactions have drained). With
``rst_n`` alone the memory returns the old read data and write responses from the
first cycle after the release, and the new work that follows is checked as in the
sweep tests. With ``axi_rst_n`` alone, further reads and writes of a load and of three
stores wait in the unit behind a read and a write request held at the ports.
``axi_rready`` and ``axi_bready`` must be first sampled high at the fourth edge and
never refuse a response afterwards, the waiting read and write requests must be first
sampled at the fifth, and the memory, answering with no latency from then on, must see
the first read beat taken at the sixth. The byte outcomes and the report are checked
as in the other bus reset tests.

``reset_bus_last_edge`` runs thirty phases: a four-beat unit-stride read on ARID 0, a
one-element strided read and a four-beat write, each with ``axi_rst_n`` falling in the
cycle that ends two edges before to two edges after the transfer of the last read beat
or the write response, once 40 ps before that edge and once at a random point. The
memory holds the data or the response and releases it so that each beat is taken at a
known edge, which the test checks for the beats before the fall. A transaction whose
last transfer came before the fall must not be lost: every byte of the load is written
and the store is read back. One whose last transfer came after it is lost: every byte
of the load keeps its old value, the store's bytes may hold either value, and one bus
error is reported at the fifth edge after the fall.

``reset_xlt_random`` runs twelve rounds with scrambled pages. In each, a load to a new
page needs a translation that the TLB walks for 8 to 120 cycles, and ``rst_n`` falls at
a random point of that walk (or, in a quarter of the rounds, just before the edge that
would take the request) for three or four edges. After the reset the core sends three to
six accesses (unit-stride loads and stores that may cross a page, whole-register loads
and strided loads over three pages) to fresh pages, each of which may fault for its
kind of access, and sometimes one to the first page again. In half of the rounds they
are sent at the release, in the other half after the owed answer. The test watches the
translation port: no request may be taken while an answer is owed, ``bv_idle`` must stay
low until the owed answer arrives, and the answers and the data of every access are
checked against the reference model, so an access that used another page's answer
shows as a wrong fault or wrong bytes. At least half of the rounds must have the answer
owed at the release.

The LSU tests ``bus_reset_read_60``, ``bus_reset_half_burst_61`` and
``bus_reset_write_resp_62`` check the same outcome at the ports of ``bv_lsu``.

Deliberate test bugs in the top-level and unit environment checks
-----------------------------------------------------------------

To show that the newest checks can fail, we planted one fault for each of them in a
copy of the sources and ran the test on the copy. These are deliberate test bugs and
none of them is in the product. Each fault was switched on by a plusarg of the copy, so
one build served all of them, and the same test on the same copy without the plusarg
passed. The cycle is the testbench's cycle count at the first error line. For the
rows of the LSU testbench it is that testbench's simulation time, ten units a cycle,
counted from the start of the run.

.. list-table::
   :header-rows: 1
   :widths: 34 22 30 14

   * - Fault planted in the copy
     - Test and seed
     - Check that reported it
     - First report
   * - ``bv_vrf`` hands the last read port (the second ``bv_dot`` requester) the bank
       word of port 0 (``bv_fma``) whenever both were granted in one cycle
     - ``top/stress_shared_read``, seed 1
     - register write compared with the model (a ``vftrv4`` result byte)
     - cycle 686
   * - ``bv_lsu`` does not set the overflow flag when an error arrives while a report
       is held
     - ``top/bus_error_overflow``, seed 1
     - the held report's fields, in ``take_bus_error``
     - cycle 356
   * - ``bv_lsu`` page queue stops at 15 entries
     - ``top/r3_strided_store``, seed 1
     - "the page queue never held 16 entries", in every round
     - cycle 4194
   * - ``bv_lsu_probe`` reports the faulting element plus one in ``vstart``
     - ``top/fault_mem_chain``, seed 1
     - the core model's comparison of the fault answer with the model
     - cycle 49
   * - ``bv_lsu_axi`` keeps its count of outstanding reads through every bus reset
       after the first
     - ``top/reset_bus_busy``, seed 1
     - "unit or memory not idle 5000 cycles after the program" for the program run
       after the unit reset, then the cycle watchdog
     - cycle 7277
   * - ``bv_perm`` returns the ``vcpop.m`` count plus one as its scalar result
     - ``perm/cpop_first`` (``make test-perm``, seed 1)
     - the environment's scalar result check at completion
     - cycle 5255
   * - ``bv_wr_buf`` withdraws its write request in the cycle after a refused grant
     - ``perm/mask_logic`` (``make test-perm``, seed 1)
     - the bound checker of ``bv_perm`` ("write request dropped or changed before its
       grant"), and with assertions off (``+verilator+noassert``) the environment's
       held-request rule
     - cycle 30 for both
   * - ``bv_lsu_axi`` read address queue ignores every bus reset after the first
     - ``top/reset_bus_ar_waiting``, seeds 1 and 2
     - "an AXI valid or ready output is high in bus reset" in the testbench, and the
       bound checker of ``bv_lsu`` (``axi_quiet_in_reset``) in the same cycle
     - cycle 223 (seed 1) and 236 (seed 2)
   * - ``bv_lsu_ld`` never aborts the reorder buffer at a bus-side reset
     - ``lsu/bus_reset_read_60``, seed 0
     - "unit not idle 5000 cycles after a bus reset with reads in flight", then the
       byte classification of the test
     - time 52415
   * - ``bv_lsu_st`` sends the remaining beats of a burst lost at a bus-side reset
     - ``lsu/bus_reset_half_burst_61``, seed 0
     - the bound checker of ``bv_lsu_st`` (``no_beat_of_lost_burst``)
     - time 8145
   * - ``bv_lsu`` reports no error for a bus-side reset
     - ``lsu/bus_reset_read_60``, seed 0
     - the bound checker of ``bv_lsu`` (``bus_reset_reported``)
     - time 485
   * - ``bv_lsu_axi`` takes new read requests while old ones are still outstanding
       after a unit reset
     - ``lsu/reset_unit_burst_63``, seed 0
     - "hang" in ``run_prog``: the new load's data was dropped as stale
     - time 200365
   * - Reference model: a segment store also writes its segments below vstart
     - ``top/seg_store_vstart``, seed 1
     - "store to pa ... never written" and the memory compare, in the final check
     - cycle 6537
   * - Reference model: a store that faults at element *k* also writes element *k*
     - ``top/page_edge_overlap``, seed 1
     - "store to pa ... never written", in the final check
     - cycle 3343
   * - Memory model: write responses are sent while the test holds them back
     - ``top/axi_b_bunch``, seed 1
     - "16 writes never waited for their responses together"
     - cycle 1979
   * - Memory model: read data is sent while the test holds it back
     - ``top/axi_r_bunch``, seed 1
     - "32 reads never waited for their data together"
     - cycle 8694
   * - Stimulus: the bus reset falls in the cycle before the last read beat or write
       response, where the test expects it 0 to 3 cycles after
     - ``top/reset_bus_edges``, seed 1
     - "transactions outstanding at the reset", then the byte outcomes
     - cycle 355
   * - Stimulus: the core takes the held report just before the bus reset
     - ``top/reset_bus_held_report``, seed 1
     - the report after the reset (code 0, address 0, no overflow, where the held
       SLVERR report with the overflow flag was expected)
     - cycle 680
   * - Core model: a micro-op's flags join the model's flags when it is answered, as
       before the flags were matched to completions
     - ``top/edge_reset_random``, seed 2 (seeds 1 and 3 to 8 abandon no micro-op with
       flags and pass)
     - "unit reset: fflags ... reported, completed micro-ops raised ..." in
       ``restart_after_unit_reset`` (the reset abandoned a micro-op that raised vxsat)
     - cycle 883
   * - Stimulus: the one injected fault is on the page below the program's region,
       which the program never touches
     - ``top/fault_rand_int_1``, seed 1
     - "no fault was taken" and "the load fault injected on page ... was never met"
     - cycle 1643
   * - Stimulus: the core never takes a bus-error report
     - ``top/reset_bus_twice``, seed 1
     - "0 reports (0 with overflow) for 1 bus resets that took transactions"
     - cycle 654
   * - Reference model: every ``vfadd.vv`` raises NX
     - ``top/random_mix``, seed 1
     - "completion of micro-op ... fflags ..., model ..." (the flags of one completion
       pulse against the model's flags of its micro-op)
     - cycle 757
   * - ``bv_lsu_st_rd`` drops a refused read request instead of holding it
     - ``lsu/basic``, seed 0
     - the bound checker of ``bv_lsu_st_rd`` (``rd_request_held``)
     - time 465
   * - ``bv_lsu_st_rd`` keeps the old permission tag when a store is launched into the
       entry of its walk
     - ``lsu/basic``, seed 0
     - the bound checker of ``bv_lsu_st_rd`` (``rd_port_tag``)
     - time 215
   * - Memory model: a burst from before a unit reset ends one beat early when its
       next-to-last beat has no strobes, so its last beat opens the next burst (with the
       model's own ``wlast`` check off)
     - ``top/reset_unit_w_sweep`` and ``top/reset_unit_aw_sweep``, seeds 1 and 2,
       ``top/reset_first_access_unit``, seed 1
     - "store to pa ... model ..." for the first store after the reset
     - cycles 235 and 231, 235 and 227, 251
   * - Memory model: the first read after a unit reset returns the data of the last read
       taken before it
     - ``top/reset_unit_ar_sweep``, seeds 1 and 2
     - register write compared with the model (the load after the reset)
     - cycle 244 for both
   * - Stimulus: a transaction whose last transfer falls in the cycle of the bus reset
       is expected to have ended
     - ``top/reset_bus_last_edge``, seeds 1 and 2
     - "the transaction was outstanding at the reset", then the byte outcomes
     - cycles 1109 and 1074
   * - Stimulus: the first request after ``rst_n`` and the response readies after
       ``axi_rst_n`` are expected one edge later and one edge earlier
     - ``top/reset_first_access_unit``, ``top/reset_first_access_both`` and
       ``top/reset_first_access_bus``, seed 1
     - "disp_req_ready sampled high at edge 4", and "rready and bready first sampled
       high at edges 4 and 4"
     - cycles 272, 272 and 267

The two faults of ``bv_lsu_st_rd`` were planted as edits of the copy's RTL rather than
by a plusarg, one copy each, and so were the faults of the memory model and the
stimulus of the reset sweep, first-access and last-edge tests, one copy for the
memory model's write fault, one for its read fault and one for the stimulus. These
were run with the RTL whose resets assert and release on a clock edge.

A first attempt at ``reset_bus_busy`` planted a read address queue that ignores every
bus reset after the first. ``reset_bus_busy`` passed with it on seeds 1 and 2, because
no read request waited in that queue when the bus reset came. ``reset_bus_ar_waiting``
was added for this case, and it reports the same fault (last row of the table). These
two rows were run on ``reset_bus_busy`` and ``reset_bus_ar_waiting`` as they were before
they expected the unit to finish without a unit reset, and they have not been run
again since.

Edges of vstart, vl and the trap window
---------------------------------------

These tests go after cases that the program-based tests reach rarely. The reference
model gives every expected value, and each test also counts the traps and trims that
its cases must produce.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Case
     - Tests
     - Cover point
   * - Every instruction class with a random vtype (every SEW, fractional LMUL, both
       tail and mask policies), vl = 0 and vl = VLMAX, AVL above VLMAX, reserved vtypes
       through ``vsetvl``, random masks, vstart below, at and past vl, groups at the
       last register numbers and reserved ``frm`` values
     - ``corner_random`` (seeds 1, 3, 4 and 5), ``corner_random_trap`` (seeds 2 and 68)
     - ``cover_vl_zero``, ``cover_vstart_ge_vl``, ``cover_illegal``
   * - An FP micro-op (``vfwadd.wv``, ``vfwadd.vv``, ``vfwmacc``, ``vfadd`` at LMUL 8,
       ``vfncvt.f.f.w``) still executing when a younger instruction traps: an FP
       reduction with vstart > 0, a reserved ``frm``, an illegal integer form or a load
       fault
     - ``corner_fp_trap``
     - ``cover_illegal``
   * - ``vfwadd.wv`` and ``vfwsub.wv`` with a subnormal narrow ``vs1`` just above a much
       smaller wide ``vs2``, at SEW 16 and 32, in every rounding mode
     - ``corner_widen_subnormal``
     - none
   * - A faulting page touched only by inactive elements, by elements below vstart or
       past vl, in unit-stride, strided, indexed, segment and fault-only-first forms,
       and misaligned inactive indexed elements
     - ``corner_inactive_fault``
     - none (no trap may be taken)
   * - A fault-only-first load restarted from vstart > 0 that faults at vstart or
       later, and a masked one whose first active element faults
     - ``corner_ff_vstart``
     - ``cover_ff_trim``
   * - Instructions that need vstart = 0, legal ones with a nonzero vstart (``vid``,
       the scalar moves, slides, gathers, whole-register moves under ``vill``, the
       vsetvl family) and segment, widening and whole-register groups that end at v31
       or run past it
     - ``corner_vstart_legal``
     - ``cover_illegal``
   * - fflags and vxsat of instructions discarded behind a fault or an illegal
       instruction and sent again
     - ``corner_flags_trap``
     - ``cover_trap_vstart``
   * - Unit-stride, strided and ordered indexed segment stores from every vstart from 0
       to vl, masked and unmasked; strided and indexed segment stores and a strided
       segment load with one segment per page and a fault on every page, so that they
       trap and restart at every segment
     - ``seg_store_vstart``
     - ``cover_restart_vstart``, ``cover_segment_fault_page``
   * - ``vmv.s.x`` and ``vfmv.s.f`` with 0 < ``vstart`` < vl, at vl - 1, at vl and past
       it, at every SEW and LMUL, with FP values NaN-boxed or not. The expected
       register is formed from the rule of the instruction set specification alone and
       compared with the model and the unit.
     - ``scalar_move_vstart``
     - none
   * - ``vrgatherei16.vv`` whose ``vd`` meets its ``vs2`` group or its EEW-16 index
       group, at SEW 8, 16, 32 and 64
     - ``gatherei16_dest``
     - ``cover_illegal``
   * - An acknowledge held back for up to 400 cycles with the request held and slow
       responses; a fence raised in the trap window before the acknowledge; a unit
       reset in the trap window and in a fence that waits for slow write responses
     - ``corner_ack_late``, ``corner_trap_fence``, ``corner_trap_reset``,
       ``corner_reset_fence``
     - ``cover_reset_core_busy``
   * - The ``corner_random`` generator with page and access faults on the pages its
       loads, stores and index tables touch (physical pages scrambled), with each
       instruction mostly reading or overwriting the last destination across vtype
       changes, with no backpressure and latencies of 0 or 1 cycle, with latencies of
       200 to 600 cycles, and with data and FP scalars mostly of special values
     - ``edge_random_fault``, ``edge_random_chain``, ``edge_random_fast``,
       ``edge_random_far``, ``edge_random_special``
     - ``cover_illegal``
   * - A fault at a high element of every memory form, with vl at or next to VLMAX, the
       faulting element in the last quarter or last, and a restart from vstart > 0
     - ``fault_forms_long``
     - ``cover_trap_vstart``
   * - A fault-only-first load at LMUL 8 and VLMAX trimmed at every element K (every K
       at EEW 64 and 32, 43 values at EEW 16 and 8), masked or not; K = 0 traps
     - ``edge_ff_every``
     - ``cover_ff_trim``
   * - A destination that shares registers with a source of another EEW, as RVV 1.0
       allows: narrowing shifts, clips and conversions written over the low part of
       their wide source, widening arithmetic and conversions with a narrow source in
       the high part of the destination, ``.wv`` forms over the wide source, extensions,
       compares into the first register of a source, in-place slides down, reductions
       onto a source, and masked compares, ``vmadc``, ``vmsbc`` and reductions written
       over v0, each followed by a consumer. The overlaps that RVV 1.0 reserves (a
       fractional narrow source) come up too and must be illegal.
     - ``overlap_legal``
     - ``cover_illegal``
   * - A unit reset, alone or with the bus reset, at a random cycle of a
       ``corner_random`` program, then a program that needs no old state from the
       first cycle after it. Flags of the abandoned instructions are lost, so the flags
       reported before the reset must be exactly those of the micro-ops that completed.
     - ``edge_reset_random``, ``edge_reset_random_both``
     - ``cover_reset_core_busy``

In the second part of ``seg_store_vstart``, the segments start a random number of
fields before a page end, 4 KB apart, so that most of them straddle two pages, and
every page gets a fault. Each restart repairs one page, so the instruction must trap
exactly once per segment, and once more at segment 0 when it straddles (its first
page faults first). The test counts the traps.

``edge_random_slow`` and ``edge_random_far`` take 12,000 to 30,000 cycles a seed, so
they are not in the top-level list and run by name (``make test-top
TOP_TESTS="edge_random_far:1"``).

``corner_random_trap`` runs the same generator as ``corner_random`` on seeds 2 and 68,
where an illegal FP instruction follows a ``vfwadd.wv`` that is still executing. The
trap turned out not to matter. On both seeds one or two elements of the ``vfwadd.wv``
have a subnormal ``vs1`` just above a much smaller wide ``vs2``, and bv_fma used to
drop ``vs2`` to a sticky bit (see Operation in bv_fma floating-point unit).
``corner_widen_subnormal`` repeats the seed 2 element directly, for ``vfwadd.wv`` and
``vfwsub.wv`` at SEW 16 and 32 in every rounding mode and every slot, and checks the
stored results.

The ``slow_`` form of an ISS program runs it with backpressure on every port: the
translation port takes 30% of requests and answers after 2 to 30 cycles, AR and AW take
25% and W 30% of cycles, read data stalls 50%, write responses stall 50% and come after 5
to 100 cycles, the core takes 15% of responses and leaves gaps between its requests.
The ``fault_`` form of the arithmetic, permutation and chain programs injects page and
access faults as for the memory programs. The trimmed builds run ``corner_random``,
``corner_inactive_fault``, ``corner_flags_trap`` and ``corner_trap_reset`` as well.

Code coverage
-------------

``make coverage`` merges the line and branch counts of every run of ``make test-top``
and reports them for the RTL alone. The last run gave the figures below.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Covered
     - Target
   * - RTL lines
     - 99.8% (5,801 of 5,814)
     - 90%
   * - RTL branches
     - 97.3% (5,997 of 6,165)
     - 90%
   * - Test plan cover points
     - 43 of 43
     - every point

The tests below were written for lines and branches that no other test reached. Each
one compares every response, register and stored byte with the reference model, and
checks the outcome that RVV 1.0 or the interface specification fixes on its own (the
cause, element and ``tval`` of each fault, the illegal answers, the bus-error report).
``cov_fp_corners`` is an ISS program, so QEMU checks it as well.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``cov_misaligned``
     - Misaligned unit-stride, segment and fault-only-first accesses, masked and
       unmasked, from zero and nonzero ``vstart``. The fault lands on the first active
       element, a fault-only-first load whose first active element is not element 0 is
       trimmed to it, and an access with no active element is accepted.
   * - ``cov_illegal_forms``
     - Reserved lumop and sumop values, whole-register stores with a width other than
       EEW 8, ``vlm.v`` and ``vsm.v`` with a mask, two fields or a wide EEW, custom-2
       encodings without an instruction, ``vfdot4`` at SEW 8 and 64, ``vfmv.f.s`` at SEW
       8, reserved VWXUNARY0 and VMUNARY0 forms, EMUL above 8, and ``vmv<nr>r.v``
       while vtype has vill.
   * - ``cov_pageq_hit``
     - The memory takes no read while unit-stride loads over translated pages fill the
       page queue. The queue reaches 16 entries, but the probe never finds a micro-TLB
       hit with no room to push it (see below).
   * - ``cov_read_error_beats``
     - Two failing beats in one read burst (SLVERR then DECERR, and the reverse). They
       are one error, to be reported once with the first beat's code and no overflow,
       and the registers of the failing block keep their old bytes.
   * - ``cov_fp_corners``
     - Narrowing FP-to-integer conversions whose rounding carries into 2^n, in every
       rounding mode, and FP16, FP32 and FP64 sums that overflow in the reduction tree.

``cov_pageq_hit`` puts an older strided load ahead of the unit-stride loads, so the probe
finds a micro-TLB hit while the page queue is full, and ``cov_misaligned`` has a
misaligned masked access whose active elements all lie on its second page. One point
may be reachable, and no test reaches it yet:

* ``bv_perm_fadd``, the FP64 overflow arm in the reduction-tree adders built without
  FP64. The FP64 overflow sums of ``cov_fp_corners`` reach the FP64 adders of the tree,
  and we have not shown whether the other adders can take this arm.

The other uncovered points cannot be reached in the default build. They are grouped by
reason in the table below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Where
     - Why no test reaches it
   * - ``bv_fma_misc``, ``bv_fma_unpack``, ``bv_fma_round`` (format arms)
     - Each FMA slot is built with its own ``HAS_H``, ``HAS_S``, ``HAS_D`` and integer
       width, so a test of one of them has a fixed outcome in every instance. The FP64
       slot never skips its FP64 arm, and the narrower slots never take it.
   * - ``bv_fma_mul`` (``sign_offset``)
     - A constant function that is only called for a localparam, so it never runs in
       simulation.
   * - ``bv_disp_decode`` (unit availability)
     - Every unit is present in ``bv_top``, so the tests that refuse an instruction whose
       unit is missing always pass.
   * - ``bv_uop_queue`` in ``bv_dot``
     - The dot unit has no mask requester and needs both sources of every micro-op, so
       the mask release and the unused-source arm never apply.
   * - ``bv_disp_group`` (``group_end`` out of range)
     - ``group_end`` serves only the vs2 group of the gathers and ``vslidedown``, whose
       EMUL is LMUL, and whole-register operands of one to eight registers. An
       instruction with EMUL above 8 fails the range check elsewhere
       (``cov_illegal_forms``).
   * - ``bv_perm`` (``vfmv.f.s`` at SEW 8)
     - The decoder answers an FP instruction at SEW 8 as illegal (``cov_illegal_forms``
       checks it), so the FP move never sees that width.
   * - ``bv_perm_fred`` (reduction start with vl = 0)
     - An instruction with vl = 0 is accepted by the dispatch unit and never issued.
   * - ``bv_perm_fred`` (fourth pairing without a held node)
     - A reduction covers at most 16 slices, so the fourth pairing gets two nodes at
       most. When it gets two, the first is held, and a single node is the root.
   * - ``bv_lsu_probe`` (``default`` of the probe state)
     - The probe has 17 states in a 5-bit register, and no transition leads to the
       other codes.
