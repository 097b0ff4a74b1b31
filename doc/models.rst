Protocol models
===============

Two Murphi models check the memory protocol of the unit before and beside its RTL. The
first covers the messages between the core, ``bv_disp`` and the probe in ``bv_lsu``. The
second runs the load and store pipes of ``bv_lsu`` one clock at a time. Both are in
``model/`` and run with ``make model`` (rumur, the generated C compiled with ``-O2
-mcx16``). They are not part of CI. Each run is limited to five minutes, and a run over
the limit fails.

Dispatch and trap handshake
---------------------------

``model/bv_dispatch.m`` has one rule per message or local step. The core presents
requests (arithmetic, illegal, memory and fault-only-first memory, one or two pages),
withdraws a presented request in the trap window, pulses trap-acknowledge, sends fences
with or without a micro-TLB flush, and changes its translation context (privilege,
satp, SUM or MXR) when every request is answered. ``bv_disp`` queues requests, decodes
them in order, answers arithmetic ones at decode and memory ones on the probe answer,
and opens the not-ready window at a trap decision. The probe looks up the micro-TLB,
asks the translation port on a miss, pushes each page or a stop marker into the page
queue and answers after the last page. The translation port answers every request
afresh (fault or not), so the answer for a page changes from one request to the next.
Every message receiver asserts that its state expects the message.

.. list-table::
   :header-rows: 1

   * - Size
     - Value
   * - dispatch queue
     - 2
   * - micro-ops in flight in ``bv_seq`` and ``bv_lsu``
     - 2
   * - pages per op, micro-TLB entries
     - 2
   * - page queue
     - 1
   * - response tags
     - 8

The checks are:

* every response answers the oldest unanswered request, and after a trap response no
  response comes for a discarded request;
* no request is transferred in the not-ready window, which runs from the trap decision
  to the trap-acknowledge;
* no instruction is decoded while an older memory instruction is unanswered;
* a fence is answered only when every request transferred before it has finished
  (completed, or discarded by a trap);
* every micro-TLB hit and every translation used belongs to the current context;
* from every reachable state, a state with every request answered, every op finished
  and no fence pending is reachable, and no state only stutters.

The model explores 1,786,224 states in about 21 s with two threads and finds no error.
Two changes each give a counterexample, which shows that the checks can fail. With
``FLUSH_AFTER_CONTEXT`` false, a micro-TLB entry filled before a context change is hit
afterwards. With the ready register left high at a trap decision, a request is
transferred in the window.

Load and store pipes
--------------------

``model/bv_lsu_order.m`` has a single rule, one clock cycle, whose parameters are what
the outside does in that cycle: which outstanding read returns its beat, whether the
oldest write is committed to memory and whether the oldest committed write gets its
response, whether the register file refuses the drain, and whether store data arrives.
The memory samples read data at the response and applies a write at its commit, so
reads and writes race in both orders. The program is two loads and one store in every
order over every byte range of a four-byte memory, either without a fence or with a
fence before the third op, 6,000 programs in all. When the fence is answered the core
stores a byte of its own (byte 1), which a load after the fence must return.

Inside the cycle, the probe pushes one page a cycle into the page queue, each page
moves to its op's page slot, the memory queue launches one op a cycle in program order,
the load address generator issues one read per beat into the next load reorder buffer
entry (which must be free), or takes the kept beat, the store address generator issues
one write per beat, the buffer drains in allocation order one beat a cycle, and the last
beat of every load is kept at the drain. A store leaves the store pipe with its last
write, and each write holds an entry of the write table until its response. A read
waits while an older store still in the store pipe overlaps the load's bytes in that
beat, or while a write in the table (of any age) overlaps them. A write waits while an
older load that overlaps the store's bytes in that beat has not received its data. The
kept beat is usable only if no store in the store pipe and no write in the table
overlaps the beat when its read is issued. The fence is answered when every load before
it has drained, every store before it has left the store pipe and the write table is
empty, and it drops the kept-beat candidate. Setting ``WRITE_TABLE`` to false gives
the earlier rule, where a load waits for the whole range of every older store until
all its writes are acknowledged.

.. list-table::
   :header-rows: 1

   * - Size
     - Value
   * - memory
     - 2 beats of 2 bytes, one page per beat
   * - ops
     - 2 loads, 1 store
   * - load reorder buffer
     - 2 entries, read responses in any order
   * - page queue, page slots per op
     - 1, 1
   * - writes in flight (write table)
     - 2, responses in order
   * - fences
     - none, or one before the third op, with one scalar byte stored at its answer

The checks are:

* every byte a load returns equals the byte of the youngest older store to it, or the
  initial value, which covers both ordering rules;
* every outstanding read has exactly one buffer entry, and every outstanding write
  exactly one response to come;
* buffer entries are in use exactly from head to tail;
* the write table holds the writes in program order, each of a store that has
  launched;
* when the fence is answered, memory holds the bytes of the youngest store before it;
* from every reachable state, a state with every load drained and every store
  acknowledged is reachable.

The model explores 375,662 states and finds no error. The run took about 120 s of
processor time (two threads, 116 s of wall time on a quiet machine, 272 s under a load
average above 30). The earlier version without the write table and the fence explored
225,699 states. Four faults, each planted in a copy of the model and run once, give a
counterexample, which shows that the new checks can fail:

.. list-table::
   :header-rows: 1

   * - Fault planted in a copy
     - Assertion that fails
   * - the load's check leaves out the write table
     - load returned a wrong byte
   * - the kept-beat rule leaves out the write table
     - load returned a wrong byte from the kept beat
   * - the fence keeps the kept-beat candidate
     - load returned a wrong byte from the kept beat
   * - the fence does not wait for the write table to empty
     - fence answered before an older write reached memory

Counterexamples
---------------

Each counterexample below is a directed test of the ``bv_lsu`` testbench
(``make test-lsu``), or of the top-level testbench (``make test-top``) where its name
begins with ``top/``.

.. list-table::
   :header-rows: 1

   * - Case
     - Trace
     - Rule in the design
     - Test
   * - kept beat older than a store
     - A store writes byte 0. A load of byte 1 reads beat 0 before the store is
       committed, since their bytes do not overlap. A load of byte 0 then takes beat 0
       from the kept beat and returns the old byte.
     - A load's last beat may be reused only if no store overlapping any byte of that
       beat is unacknowledged when its read is issued, and no store overlapping it gets
       its page before the next load takes it. The RTL checks a store when its page
       slot is filled, which is when its physical range is first known.
     - ``kept_beat_store``
   * - store ahead of a load on the kept beat
     - A load of byte 0 reads beat 0. A younger load of bytes 0 to 2 takes beat 0 from
       the kept beat and reads beat 1. A store to byte 1, younger still, sees that
       load's reads returned and writes byte 1 before the first read samples beat 0,
       so the second load returns the new byte.
     - A load that takes the kept beat has received its data only when the read that
       fills the kept beat has returned. The RTL counts loads as received in program
       order, which covers this.
     - ``kept_beat_source``
   * - op waiting for its own range
     - A two-page store whose first request waits until its own last page is known
       deadlocks: its first page holds the page slot and its second page fills the
       page queue behind it.
     - Each request is compared with the complete ranges of older ops only, so an op
       never waits for its own later pages.
     - ``page_queue_full``
   * - kept beat across a fence
     - A load keeps beat 0. After the fence the core stores byte 1, and the next load,
       which starts in beat 0, takes the kept beat and misses the scalar byte.
     - The fence drops the kept-beat candidate.
     - ``top/kept_beat_fence``
   * - load behind a store that has left the store pipe
     - A store's write is still unacknowledged when the store leaves the pipe. A younger
       load of the same bytes that looked only at the store pipe would read old data.
     - A read also waits for every overlapping write in the write table, and the kept
       beat is unusable while one overlaps it.
     - ``late_write_load`` and ``kept_beat_late_write``
   * - stale micro-TLB entry
     - A page translated before a change of satp hits in the micro-TLB after it.
     - The core sends a fence with micro-TLB flush after every change of effective
       privilege, satp, SUM or MXR and before the next vector instruction.
     - ``tlb_change``

The first three ``bv_lsu_order`` cases are reproduced by setting ``KEPT_BEAT_FIX`` or
``KEPT_SOURCE_RECEIVED`` to false or ``OWN_RANGE_WAIT`` to true, and the two write-table
and fence cases by the planted faults above.

Decisions
---------

Writing the models forced several choices that the specification now states:

* A trap decision and the fall of ``disp_req_ready`` happen in the same cycle, because
  ready is a register and may otherwise rise again before the window opens.
* The core sends no request while its fence is pending, so a fence answered on an idle
  unit covers exactly the requests transferred before it. The micro-TLB is flushed when
  the fence is answered, when no probe is running.
* The core changes its translation context only when every request is answered, since
  a younger scalar instruction cannot commit past an unanswered vector one.
* A memory op is issued into ``bv_seq`` when its probe starts, so an op with more pages
  than the page queue holds executes its first pages before its answer.
* Ranges are recorded by the probe at op start, from the base address and the element
  count, so they are complete before any request of a younger op is issued.

What the models leave out
-------------------------

The dispatch model has no data, no bus errors and no reset. It does not distinguish
loads from stores, and execution is abstracted to one step per page. The order model
has identity translation, no faults and no bus errors, a fence only before the last of
its three ops, no scalar loads, and read blocks of one beat, so the 128-byte block reads of the RTL, strided and indexed accesses, and
masked elements are not in it. Neither model has a reset, so the unit reset in
mid-traffic and the bus reset are covered by directed tests only. Ordered indexed loads
and stores (element order) are a rule of the specification that no model checks.
