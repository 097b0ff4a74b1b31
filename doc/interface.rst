Interface specification
=======================

bayadere-VPU sits beside one RV64 core. The core sends vector instructions through a
decoupled dispatch port and gets one response for each, in program order. The unit reads
and writes memory through its own AXI4 ports, translates virtual addresses through a
translation port to the core's TLB, and reports accrued floating-point and fixed-point
flags on a completion channel. This page defines every port of ``bv_top`` and the rules
that a core, a TLB and an interconnect must follow to use it.

All ports are synchronous to ``clk`` (one clock, about 400 MHz). A transfer on a
valid/ready channel happens in a cycle where both are high. Unless a rule below says
otherwise, a valid output never depends combinationally on the ready input of the same
channel, and the payload is stable from the cycle valid rises until the transfer.

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``rst_n``
     - in
     - 1
     - Unit reset, active low. It may fall at any time and is held low across at least
       three rising edges of ``clk`` (see Reset).
   * - ``axi_rst_n``
     - in
     - 1
     - Bus-side reset, active low, tied to the interconnect's reset. It resets only the
       trackers of AXI transactions, and ends every outstanding transaction as a bus
       error. It may fall at any time and is held low across at least three rising
       edges of ``clk`` (see Reset).

Dispatch request
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``disp_req_valid``
     - in
     - 1
     - The core presents a vector instruction.
   * - ``disp_req_ready``
     - out
     - 1
     - The unit takes it. Low while the dispatch queue is full, from a trap decision
       until ``disp_trap_ack``, and while in reset.
   * - ``disp_req_insn``
     - in
     - 32
     - Instruction word (OP-V, LOAD-FP and STORE-FP vector forms, custom-2).
   * - ``disp_req_rs1``
     - in
     - 64
     - ``x[rs1]``, or ``f[rs1]`` for ``.vf`` forms and ``vfmv.s.f``. An FP value narrower
       than 64 bits must be NaN-boxed as in the F extension; one that is not reads as
       the canonical NaN.
   * - ``disp_req_rs2``
     - in
     - 64
     - ``x[rs2]``, used as the stride of strided accesses and as the new vtype of
       ``vsetvl``.
   * - ``disp_req_frm``
     - in
     - 3
     - ``fcsr.frm`` at the instruction.
   * - ``disp_req_vxrm``
     - in
     - 2
     - ``vcsr.vxrm`` at the instruction.
   * - ``disp_req_vstart``
     - in
     - 9
     - ``vstart`` at the instruction.

Dispatch response
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``disp_rsp_valid``
     - out
     - 1
     - One response per request, in request order.
   * - ``disp_rsp_ready``
     - in
     - 1
     - The core takes the response.
   * - ``disp_rsp_status``
     - out
     - 2
     - 0 accept, 1 illegal instruction, 2 fault.
   * - ``disp_rsp_cause``
     - out
     - 5
     - Exception cause for illegal (2) and fault (see the table of causes), else 0.
   * - ``disp_rsp_tval``
     - out
     - 64
     - Fault: the virtual address of the faulting access. Illegal: the instruction word,
       zero-extended. Accept: 0.
   * - ``disp_rsp_vstart``
     - out
     - 9
     - Fault: the index *k* of the faulting element (segment for segment accesses).
       Otherwise 0.
   * - ``disp_rsp_result``
     - out
     - 64
     - Scalar result: the new vl of ``vsetvl``, ``vsetvli`` and ``vsetivli``; the result
       of ``vmv.x.s``, ``vfmv.f.s``, ``vcpop.m`` and ``vfirst.m``. 0 otherwise.
   * - ``disp_rsp_vl_valid``
     - out
     - 1
     - vl and vtype were written: the vsetvl family, and a fault-only-first load trimmed
       at element *k* > 0.
   * - ``disp_rsp_vl``
     - out
     - 10
     - New vl when ``disp_rsp_vl_valid`` is set.
   * - ``disp_rsp_vtype``
     - out
     - 64
     - New vtype when ``disp_rsp_vl_valid`` is set (``vill`` is bit 63).
   * - ``disp_trap_ack``
     - in
     - 1
     - One-cycle pulse from the core after it has taken an illegal or fault response.
       A pulse outside a trap window has no effect.

Completion and flags
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``cmpl_valid``
     - out
     - 1
     - One pulse for each micro-op that finishes. Not backpressured.
   * - ``cmpl_fflags``
     - out
     - 5
     - fflags raised by the micro-op (NV, DZ, OF, UF, NX at bits 4 to 0). The core ORs
       them into ``fcsr.fflags``.
   * - ``cmpl_vxsat``
     - out
     - 1
     - The micro-op saturated. The core ORs it into ``vcsr.vxsat``.

Fence
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``fence_valid``
     - in
     - 1
     - The core asks for a fence and holds the request until ``fence_ready``.
   * - ``fence_flush_tlb``
     - in
     - 1
     - Flush the micro-TLB as part of this fence. Stable while ``fence_valid`` is high.
   * - ``fence_ready``
     - out
     - 1
     - The fence is complete (one-cycle pulse, the transfer cycle).

Bus error
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``buserr_valid``
     - out
     - 1
     - An AXI read or write answered SLVERR or DECERR. The first error is held until it
       is taken. It rises at the third rising edge of ``clk`` after the edge that
       transfers the last beat of the failing read or the failing write response.
   * - ``buserr_ready``
     - in
     - 1
     - The system takes the error report.
   * - ``buserr_write``
     - out
     - 1
     - 1 for a write response, 0 for a read response.
   * - ``buserr_resp``
     - out
     - 2
     - The AXI response code (2 SLVERR, 3 DECERR), or 0 for transactions lost at a
       bus-side reset.
   * - ``buserr_addr``
     - out
     - 56
     - Physical start address of the failing transaction, or 0 for a bus-side reset.
   * - ``buserr_overflow``
     - out
     - 1
     - Another error arrived while this one was held. Those errors are not reported
       individually.

Translation
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``xlt_req_valid``
     - out
     - 1
     - The unit asks for the translation of one virtual page. Not gated with ``rst_n``
       (see Reset).
   * - ``xlt_req_ready``
     - in
     - 1
     - The TLB takes the request.
   * - ``xlt_req_vpn``
     - out
     - 52
     - Virtual page number (address bits 63 to 12).
   * - ``xlt_req_store``
     - out
     - 1
     - The access is a store (write permission is checked).
   * - ``xlt_rsp_valid``
     - in
     - 1
     - The answer, one cycle pulse, in request order, at least one cycle after the
       request. Never backpressured. Every request taken is answered, also across a
       reset of the unit alone (see Reset).
   * - ``xlt_rsp_ppn``
     - in
     - 44
     - Physical page number (physical address bits 55 to 12).
   * - ``xlt_rsp_fault``
     - in
     - 2
     - 0 no fault, 1 page fault, 2 access fault.

AXI4 read and write
~~~~~~~~~~~~~~~~~~~

The AXI4 ports are manager ports with 56-bit addresses and 256-bit data. The signals are
the standard ones:

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals
   * - AR
     - ``axi_arvalid``, ``axi_arready``, ``axi_arid`` (5), ``axi_araddr`` (56),
       ``axi_arlen`` (8), ``axi_arsize`` (3), ``axi_arburst`` (2), ``axi_arcache`` (4),
       ``axi_arprot`` (3)
   * - R
     - ``axi_rvalid``, ``axi_rready``, ``axi_rid`` (5), ``axi_rdata`` (256),
       ``axi_rresp`` (2), ``axi_rlast``
   * - AW
     - ``axi_awvalid``, ``axi_awready``, ``axi_awid`` (1), ``axi_awaddr`` (56),
       ``axi_awlen`` (8), ``axi_awsize`` (3), ``axi_awburst`` (2), ``axi_awcache`` (4),
       ``axi_awprot`` (3)
   * - W
     - ``axi_wvalid``, ``axi_wready``, ``axi_wdata`` (256), ``axi_wstrb`` (32),
       ``axi_wlast``
   * - B
     - ``axi_bvalid``, ``axi_bready``, ``axi_bid`` (1), ``axi_bresp`` (2)

Every burst is INCR with 32-byte beats (``AxSIZE`` = 5), ``AxCACHE`` = 0011 and
``AxPROT`` = 000. Reads use up to 32 IDs, and each read is one to four beats long and
may start at any beat. ARID 0 carries the reads of unit-stride, whole-register, mask
and unit-stride segment loads and of ordered indexed loads, and can have up to 32 reads
outstanding. The other reads (strided, unordered indexed and the remaining segment
loads) use the index of their reorder buffer entry, so ARID 1 to 31 have at most one
read outstanding each. The subordinate must return the reads of one ID in issue order, as AXI
requires, and must also perform the ARID 0 reads in issue order (read the memory
bytes of each before those of the next), which AXI guarantees for device regions and
which this interface requires of every region. Read data may return in any order
between IDs. Writes use the single ID 0 and stay inside one aligned 256-byte block
(one to eight beats). At most 16 writes wait for their responses. No burst crosses a
4 KB boundary.

Status
~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``bv_idle``
     - out
     - 1
     - Nothing is queued, executing or outstanding on any port. A trap response
       waiting for ``disp_trap_ack`` does not count, so the flag can be high in a trap
       window.

Dispatch protocol
-----------------

The core sends vector instructions in program order. It sends an instruction only after
every older scalar instruction that could trap has been resolved, and it reads the
scalar operands at that point. A request may be sent while older vector instructions
are still queued or executing; the unit holds up to 16 in its dispatch queue.

Every request gets exactly one response, in request order, unless a trap discards it
(see below). An arithmetic instruction is answered when it is decoded. A memory
instruction is answered when its probe has translated and checked every page it
touches, so an accept means that the instruction will complete without an exception.
The vsetvl family and instructions that return a scalar are answered with their result.
Instructions that write neither a register nor memory (vl = 0, or vstart >= vl) are
accepted and do nothing.

The core keeps ``vstart`` and sends it with every request. After an accept the core
clears its ``vstart`` as RVV 1.0 requires. After a fault it writes
``disp_rsp_vstart`` to ``vstart``, ``disp_rsp_tval`` to ``xtval`` and takes the trap.

.. list-table:: Exception causes
   :header-rows: 1

   * - Cause
     - Code
     - When
   * - Illegal instruction
     - 2
     - Reserved or unsupported encoding, vtype with vill set on an instruction that
       depends on vtype, misaligned or overlapping register groups, a feature removed
       from the build, nonzero vstart on an instruction that requires zero, an
       instruction whose unit is not in this build.
   * - Load address misaligned
     - 4
     - An active element of a load is not naturally aligned.
   * - Load access fault
     - 5
     - The translation port answered an access fault for a load page.
   * - Store address misaligned
     - 6
     - An active element of a store is not naturally aligned.
   * - Store access fault
     - 7
     - The translation port answered an access fault for a store page.
   * - Load page fault
     - 13
     - The translation port answered a page fault for a load page.
   * - Store page fault
     - 15
     - The translation port answered a page fault for a store page.

Traps
~~~~~

A trap is an illegal or fault response. From the cycle after the unit decides a trap,
``disp_req_ready`` is low, and it stays low after the trap response until the core
pulses ``disp_trap_ack``. The core may withdraw a request that it was presenting in that
window. Every instruction younger than the trapping one that the unit has taken, up to
and including the cycle of the decision, is discarded without a response and without
any effect: no register is written, no memory is accessed, no flag is reported. The core knows this and re-sends them after
the handler, starting with the trapping instruction if the handler restarts it.

A memory instruction that faults at element *k* completes elements [vstart, *k*): they
are written to registers or memory, and nothing from element *k* on is. ``tval`` is
the address of the first byte of element *k* (for a segment access, of the first field
of segment *k* that touches the faulting page). A fault-only-first load that faults at
*k* > 0 is accepted instead, with ``disp_rsp_vl_valid`` set and vl = *k*; at *k* = 0 it
traps. The core restarts a faulting instruction with vstart = *k*, and it ends in the
same architectural state as a run without the fault.

The faulting element is found by walking the active elements from ``vstart`` in
element order, and the fields of each segment in field order. *k* is the first active
element (segment) with a field that is not naturally aligned or that lies on a page
whose translation faults. Segments are checked whole, so when any field of segment
*k* faults, no field of segment *k* is written: the destination registers of all its
fields keep their old bytes, and no byte of it reaches memory. Every field of the
active segments below *k* is written. ``tval`` is the address of the first field of
segment *k*, in field order, that is misaligned or lies on the faulting page, and the
cause is that field's (misaligned before a translation fault, since alignment is
checked first).

A fault-only-first load (``vle<eew>ff.v``, ``vlseg<nf>e<eew>ff.v``) that is trimmed
answers with ``disp_rsp_status`` = 0 (accept), ``disp_rsp_vl_valid`` = 1,
``disp_rsp_vl`` = *k*, ``disp_rsp_vtype`` = the unchanged vtype, and
``disp_rsp_vstart``, ``disp_rsp_cause``, ``disp_rsp_tval`` and ``disp_rsp_result`` all
0. Elements [vstart, *k*) are written and elements from *k* to the old vl - 1 keep
their old bytes. Because *k* >= ``vstart``, a fault-only-first load with a nonzero
``vstart`` never traps on a fault at element *k* >= 1. Every instruction after it,
including a read of vl by the core, sees vl = *k*: the unit decodes no younger
instruction before it has taken the new vl. A fault-only-first load without a fault
answers like any other load (``disp_rsp_vl_valid`` = 0, vl unchanged).

Completion and flags
~~~~~~~~~~~~~~~~~~~~

Each micro-op (one per accepted vector instruction that does work) sends one pulse on
``cmpl_valid`` when it finishes, with the floating-point flags and the saturation flag
it raised. The order of these pulses is free. Discarded instructions send none.
``vmv.x.s``, ``vfmv.f.s``, ``vcpop.m`` and ``vfirst.m``, a memory instruction that
traps and a fault-only-first load trimmed at *k* = ``vstart`` may send one pulse or
none, and such a pulse carries no flags.

Fence
~~~~~

The fence orders the unit's work against the core. The core raises ``fence_valid`` and
sends no dispatch request until ``fence_ready``. The unit answers when every request
transferred before the fence has finished: answered (its response transferred),
executed, every write acknowledged on B, every read returned, and every completion
pulse sent. The core keeps taking responses while it waits for ``fence_ready``.
Requests still in the dispatch queue count, whether answered or not; requests
discarded by a trap count as finished. With ``fence_flush_tlb`` set, the micro-TLB is
emptied in the cycle of ``fence_ready``, so every later access translates again.

The core must use the fence:

* before a scalar load or store that must be ordered after vector memory accesses,
  before a vector memory access that must be ordered after scalar stores that may still
  be in the core's store buffer (the core drains its own buffer first), and before a
  vector memory access that must be ordered after scalar loads (for example after
  acquiring data that another master wrote), because without a fence a unit-stride
  load may take the last beat of the previous one instead of reading memory;
* before every read or write of ``fflags``, ``fcsr``, ``vxsat`` and ``vcsr``, so that
  the flags of older instructions are all reported first;
* with ``fence_flush_tlb``, around ``sfence.vma`` and on every change of effective
  privilege, ``satp``, ``mstatus.SUM`` or ``mstatus.MXR``, because the micro-TLB entries
  carry no privilege, address-space or permission context.

Memory access forms
-------------------

The table gives the AXI transactions of each form. The address of each element and
field is given in the instruction set specification, section Memory accesses. Only
active elements below the faulting element (or vl) are accessed, and no transaction
is issued for an element at or past the faulting element *k* or to a page whose
translation faulted. A transaction for an element below *k* can still carry bytes of
element *k* when the two share a 32-byte beat (a read returns them and they are
discarded, a write has their strobes low).

.. list-table::
   :header-rows: 1

   * - Form
     - Reads
     - Writes
   * - Unit-stride, whole-register, mask, fault-only-first (``vle<eew>ff.v``)
     - The needed beats in bursts of up to four, each starting at the first beat not
       yet read (or taken from the previous load) and ending at the page end at the
       latest
     - Bursts of the needed beats of each aligned 256-byte block, strobes on the
       active bytes
   * - Unit-stride segment (``vlseg<nf>e<eew>.v``, ``vlseg<nf>e<eew>ff.v``, ``vsseg``)
     - As unit-stride, over the bytes of segments [vstart, vl), or up to the end of
       the first page when the second page faults
     - As unit-stride, over the bytes of segments [vstart, vl): bursts of the needed
       beats of each aligned 256-byte block, strobes on the bytes of active segments
   * - Strided, indexed, and their segment forms
     - One single-beat read per field of each active segment, of the beat that holds
       it, in element and field order
     - One single-beat write per field of each active segment, strobes on that
       field's bytes only

The reads of one load instruction are issued in any order with respect to each other,
except for ``vloxei`` and ``vloxseg``, whose element reads are issued on ARID 0 in
element order, and the fields of each segment in field order. Up to 32 of them are in
flight. Because the subordinate performs ARID 0 reads in issue order, memory is read
in element order. Reads of other instructions may use ARID 0 as well and are then
ordered with these reads, which delays them but changes no result. The writes of a store instruction are issued on AWID 0
in element order and, within a segment, in field order, so they reach the subordinate
in that order. This holds for every store form except ``vsuxei`` and ``vsuxseg``,
whose write order is free: when two of their active elements write the same byte,
memory ends with the data of one of them, and a test must accept either.

A zero stride (rs2 = x0 or x[rs2] = 0) is executed like any other stride. A strided
load with stride 0 reads the same beat once per active element, and a strided store
with stride 0 writes once per active element in element order, so memory ends with
the data of the last active element.

Translation protocol
--------------------

The unit asks for one page at a time: after a request it waits for the answer before it
sends the next, also when the answer is owed from before a reset of the unit alone (see
Reset). The TLB may answer differently for the same page from one request to the next.
Every answer to a request sent since the last reset is used exactly once: the unit
keeps each translation it needs for the execution of an instruction and never translates that page again for the same
instruction, so a changed answer can only affect a later instruction. The one
exception is an indexed access that leaves a page and comes back to it after the
page's micro-TLB entry was replaced: the page is translated again, and every element
uses the answer of its own request. Unit-stride and strided accesses never come back
to a page they have left. Store pages are
requested with ``xlt_req_store`` set, and a page used by both a load and a store is
requested separately for each kind.

AXI protocol
------------

A read or write answered SLVERR or DECERR does not stop the unit. The bytes of a failing
read are not written to the register file (the destination keeps its old bytes), the
bytes of a failing write may or may not have been written by the subordinate, and every
transaction still completes. The error is reported on the bus-error port; it is
imprecise because the instruction was answered long before.

Ordering
--------

The table gives the outcome wherever two requests can meet on one address or resource.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A vector load and an older vector store to the same bytes
     - The load returns the store's data. No read of those bytes is issued before the
       store's write response.
   * - A vector store and an older vector load to the same bytes
     - The load returns the old data. No write of those bytes is issued before the
       load's read data has returned.
   * - Two vector stores to one address
     - Memory ends with the younger store's data. Writes are issued in program order on
       one ID.
   * - ``vsoxei`` with repeated indices
     - Elements are written in element order, so the last active element with that
       address wins.
   * - ``vsuxei`` with repeated indices
     - The order is free: memory ends with the data of one of the elements.
   * - ``vloxei``
     - Elements are read in element order: every element read is issued on ARID 0 in
       element order, and the subordinate performs and answers ARID 0 reads in issue
       order.
   * - A fence against work in flight
     - The fence is answered after everything transferred before it has finished.
   * - A fence raised in a trap window, before ``disp_trap_ack``
     - The fence is answered as above, without waiting for the acknowledge. The
       requests discarded by the trap count as finished. ``disp_req_ready`` stays low
       until the acknowledge, also after the fence is answered.
   * - A micro-TLB flush against a probe
     - The flush happens in the fence's answer cycle, when no probe is active. A probe
       after the fence translates again.
   * - Scalar and vector accesses without a fence
     - The order is free.
   * - Scalar and vector accesses with a fence between them
     - The access after the fence sees every effect of the accesses before it.
   * - A request presented in the cycle of a trap decision
     - If ``disp_req_ready`` is high in that cycle it is taken and then discarded
       without a response, like every younger queued request. Otherwise it is not taken
       until ``disp_trap_ack``, and the core may hold it or withdraw it.
   * - The kept beat of a unit-stride stream
     - A unit-stride load that starts in the last beat of the previous unit-stride load
       may take those bytes from the earlier read instead of reading memory again. It
       never does so when a store older than it wrote any byte of that beat after the
       beat was read, or was still unacknowledged when the beat was read. A fence drops
       the kept beat, and so does a bus-side reset, so a load whose reads are issued
       after the reset reads memory (see Bus-side reset alone for a load that took the
       beat before it). When the read of the beat was answered SLVERR or DECERR, a load
       that takes the beat leaves its bytes of that beat unwritten. The error is
       reported once, for the failing read.
   * - Register-file requests of one bank (inside the unit)
     - The oldest tag relative to the head of the tag pool wins the bank's read or
       write port, and of two requests with one tag the lower requester index wins. A
       refused request is held unchanged until it is granted. With *T* tags (16 in
       this release) a read request waits at most 37 *T* cycles (592) and a write
       request at most 64 *T* cycles (1,024).

The wait bounds of the register file follow from its arbitration. A request is
refused only in a cycle in which its bank grants an older request, or one of its own
tag at a lower index. A micro-op that arrives later is younger, so at most *T* - 1
older micro-ops and its own can take the bank ahead of it, and the wait is at most the
number of accesses that these make to one bank. A requester walks its run of slices in
order, and a run of up to 16 slices (a group at LMUL 8) meets each of the eight banks
at most twice. The most reads of one bank by one micro-op are those of a masked
``vrgatherei16.vv`` at SEW 64 and LMUL 8. It walks its ``vs2`` group once for each of
its 16 destination slices (32 reads of every bank), reads each of its four index slices
once for each of the four destination slices whose indices it holds (4 reads of a
bank), and reads v0 once, which makes 37. Every destination slice is written once, except
by strided and indexed segment loads, which write a slice once for each element it
holds. At EEW 8 that is 32 writes of each of two slices, or 64 writes of one bank.

Reset
-----

Each reset enters the unit through a two-stage synchronizer that asserts and releases
the internal reset on a rising edge of ``clk``. The logic behind ``rst_n`` or
``axi_rst_n`` is in reset from just after the second edge that samples its reset low
until just after the second edge that samples it high. The clock must run while a reset
is low, and a reset must stay low across at least three rising edges, so that its
synchronizer samples it low twice. Two edges are enough if it falls at least a setup time
before the first of them.

The valid and ready outputs of each port are gated with its reset input and with the
internal reset. A port closes as soon as its reset falls and opens only once the logic
behind it has left reset, so no port takes a transfer while that logic is in reset. While
``rst_n`` is low every valid and ready output of the unit is low, except the AXI
channels, which follow ``axi_rst_n`` as below, and ``xlt_req_valid``, which has no gate
and falls with the internal reset, after the second edge that samples ``rst_n`` low.

After ``rst_n`` vl is 0, vtype has ``vill`` set, the dispatch queue, the sequencer and
the micro-TLB are empty, and the flags channel is quiet. The vector registers are not
reset and read as unknown until written. The table gives the first transfers after each
reset, counting the rising edges of ``clk`` that sample the reset high. After both resets
together, each port follows its own column.

.. list-table::
   :header-rows: 1

   * - Port
     - After ``rst_n``
     - After ``axi_rst_n``
   * - Dispatch request
     - ``disp_req_ready`` can first be high after the third rising edge of ``clk`` that
       samples ``rst_n`` high, so a request can be taken at the fourth edge.
     - Not reset.
   * - Fence
     - ``fence_ready`` can first be high after the fifth edge when ``axi_rst_n`` stayed
       high or was released earlier, and after the third when ``axi_rst_n`` was low as
       well and is released at the same edge. After ``rst_n`` alone it also waits until
       no AXI transaction from before the reset is outstanding.
     - Not reset.
   * - AXI R and B
     - Not reset.
     - ``axi_rready`` and ``axi_bready`` are high after the third edge, so a read beat
       or a write response can be transferred at the fourth.
   * - AXI AR, AW and W
     - Not reset. New requests wait as described below.
     - A request waiting in the unit is taken by the trackers at the fourth edge and is
       presented after it, so it can be transferred at the fifth.

``rst_n`` alone (the interconnect stays up) abandons every instruction in flight. The
unit runs on until its internal reset asserts, so at the first two rising edges after
``rst_n`` falls (up to the third if it falls within the setup window of the first) the
load and store pipes can still hand requests and write beats to the AXI trackers. The
AXI trackers, which run on ``axi_rst_n``, finish what the interconnect is owed: the
addresses and write beats queued for the AXI ports by then (up to two per channel, and
one more per channel at each of those edges, so at most four per channel, or five when
``rst_n`` falls within the setup window) are sent, a write burst in progress is
completed with its remaining beats sent with all strobes low, and the responses of old
transactions are taken and discarded. Each byte of a store abandoned by the reset
therefore holds its old or its new value in memory. New AXI requests wait until no old
transaction is outstanding, so a response is never matched to the wrong request, and
the beats of a new store never join an old burst. No bus error is reported for the
abandoned transactions.

The TLB belongs to the core and stays up through ``rst_n`` alone, so it answers every
request that it has taken, also one taken before the reset. The unit takes that answer
and drops it, sends no translation request before it has arrived, and holds ``bv_idle``
low while it is owed. A flag that ``rst_n`` alone does not reset records a request taken
and not yet answered. It is reset, through a two-stage synchronizer, when a rising edge
of ``clk`` samples ``rst_n`` and ``axi_rst_n`` low together, because the unit takes the
two together as a reset of the TLB as well. A TLB must therefore not answer a request
taken before both resets were low together, and a system that holds both low together
(as at power-on) resets its TLB with them and keeps them low together across at least
three rising edges of ``clk``. Because ``xlt_req_valid`` changes only at clock edges, the
TLB and the flag see the same transfers. A request taken before the internal reset
asserts is owed like any other, and one not yet taken is withdrawn.

Bus-side reset alone
~~~~~~~~~~~~~~~~~~~~

``axi_rst_n`` alone (``rst_n`` stays high) resets the AXI trackers, and the interconnect
and the subordinates are reset with it. From the moment ``axi_rst_n`` falls until the
trackers leave reset, ``axi_arvalid``, ``axi_rready``, ``axi_awvalid``, ``axi_wvalid``
and ``axi_bready`` are low. Every transaction that is outstanding when ``axi_rst_n``
falls is lost, and the unit ends each of them as if it had been answered with a bus
error. A transaction is outstanding from the cycle the unit's AXI queues take it, which
can be before it is presented on the port, until its last read beat or its write
response is transferred. The trackers see ``axi_rst_n`` through its synchronizer, so
they can still take a request at the first and second rising edges of ``clk`` after
``axi_rst_n`` falls (up to the third if it falls within the setup window of the first).
Such a request is never presented on the port and is lost in the same way. A read beat
or write response transferred before ``axi_rst_n`` falls counts, and one presented
after it is not transferred, because ``axi_rready`` and ``axi_bready`` fall with
``axi_rst_n``. The table gives the outcome for each kind.

.. list-table::
   :header-rows: 1

   * - Transaction at the reset
     - Outcome
   * - A read that has not returned all its beats (including one queued but not yet
       presented on AR, and one presented on AR but not yet taken)
     - The read fails as a whole, as if one of its beats had been answered SLVERR. None
       of its bytes are written to the register file, including beats that arrived
       before the reset, and the destination keeps its old bytes there. The reset drops
       the kept beat, so a load whose reads are issued after the reset reads that beat
       from memory. A load that took the kept beat of this read before the reset, or at
       an edge where the queues can still take a request, leaves those bytes unwritten
       too.
   * - A write whose address was taken but not all of whose beats were transferred on
       W
     - The write is dropped. Its remaining beats are never sent, neither during nor
       after the reset, and no later write supplies them.
   * - A write with all beats sent, waiting for its response
     - The write is retired without a response.

The subordinate may or may not have written the bytes of a lost write, so memory holds
either the old or the new value of each of them. The instructions concerned are not
stopped: a load writes all its other bytes and a store sends all its other writes, and
each completes and sends its completion pulse as after any bus error. A lost write
counts as acknowledged for the fence and for the ordering of later loads.

One bus error is reported for the reset if at least one transaction was lost. It is
held on the bus-error port like any other, with ``buserr_resp`` = 0,
``buserr_write`` = 0 and ``buserr_addr`` = 0, and ``buserr_valid`` rises at the fourth
rising edge of ``clk`` after ``axi_rst_n`` falls (the fifth if ``axi_rst_n`` falls
within the setup window of the first). If an earlier error is still held, or
a read or write error is reported in the same cycle, the reset sets
``buserr_overflow`` instead. No error is reported for a reset while ``bv_idle`` is high,
nor for transactions already abandoned by an earlier ``rst_n``. If transactions are
outstanding only inside the unit's queues (none is visible on the ports), whether an
error is reported depends on that internal state. A transaction that failed with SLVERR
or DECERR before the reset reports its own error as usual.

The unit then reaches ``bv_idle`` without ``rst_n``. Instructions whose requests had
all been issued before the reset finish while ``axi_rst_n`` is still low. Requests that
had not been issued wait for the release and are then issued and answered as usual.
For example, take an aligned ``vle32.v`` at LMUL 8 (four reads of 128 bytes) that had
issued two reads, one of them fully answered, when the bus reset came. It writes its
register group except the 128 bytes of the unanswered read, once its last two reads
have been issued and answered after the release.

The trackers leave reset at the second rising edge of ``clk`` that samples
``axi_rst_n`` high and raise ``axi_rready`` and ``axi_bready`` at the third. A request
waiting in the unit is taken at the fourth edge and is presented on AR or AW from then
on (see the table in Reset). The subordinate may raise ``axi_arready``,
``axi_awready`` and ``axi_wready`` in the first cycle after its own reset. Nothing of
the old transactions is matched to new ones: the unit expects no response for a lost
transaction, so the interconnect must return none after the reset, and read IDs are
handed out again from the state of the reorder buffer as usual.

``rst_n`` and ``axi_rst_n`` together reset everything, and nothing is owed afterwards.

A reset can also come in a trap window, between a trap response and its
``disp_trap_ack``. ``rst_n`` ends the window, and the request channel takes a request
in the first cycle after reset without an acknowledge. ``axi_rst_n`` alone leaves the
window as it was, so ``disp_req_ready`` stays low until the acknowledge.
