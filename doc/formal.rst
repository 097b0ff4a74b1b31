Formal proofs
=============

Two blocks are proved with SymbiYosys at two lanes and VLEN 128: the sequencer
scoreboard ``bv_seq_sb`` (32 tags as in the design, 32 slices, three read broadcast
ports, two write broadcast ports and three completion ports, as in ``bv_top``) and the load reorder
buffer ``bv_lsu_lrb`` (32 entries of four 128-bit beats, RAM through the
``fakeregfile_128x64`` model). The harnesses are in ``formal/``. ``make formal`` runs
every proof and prints one ``PASS formal/<property>`` or ``FAIL formal/<property>``
line each, then ``formal: N passed, M failed``. A run that ends in a counterexample, a
failed induction step, an error or a time-out fails all the properties it carries.

Every property is one expression. The proofs take it as an immediate assertion, and
the same expression is a concurrent assertion when the harness runs in Verilator
(``make formal-sim``, 200,000 cycles of random legal traffic with resets, all 32
slices checked every cycle).

Scoreboard
----------

The harness drives ``bv_seq_sb`` the way ``bv_seq`` does. Tags are allocated in order
into a free tag, the head is the oldest live tag and steps over one completed tag at a
time, no earlier than the cycle after the completion clears its sets (reclaim may be
late, which covers the eager reclaim of ``bv_seq``). Broadcasts and one completion per
tag name only live tags that have not completed. Reset may come at any cycle. A
reference copy of every pending set is kept in the harness.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
     - Also in ``bv_seq_sb_chk``
   * - ``sb_raw_safe``
     - no live tag may read a slice that an older live tag still has to write
     - ``sb_raw_safe``
   * - ``sb_war_waw_safe``
     - no live tag may write a slice that an older live tag still has to read or write
     - ``sb_war_waw_safe``
   * - ``sb_pend_shrink``
     - pending sets only lose bits, except for the tag allocated at the last edge
     - ``sb_pend_shrink``
   * - ``sb_progress``
     - the oldest live tag may read and write every slice
     - no
   * - ``sb_cmp_empty``
     - a tag's sets are empty from the cycle after its completion until it is reused
     - no
   * - ``sb_pend_match``
     - pending sets equal the reference (every broadcast lands on its own tag)
     - ``sb_pend_match``
   * - ``sb_ok_exact``
     - permissions are the previous cycle's blocking sets, so nothing waits without cause
     - ``sb_rd_ok_exact``, ``sb_wr_ok_exact``
   * - ``sb_pool``, ``sb_age_order``
     - tag pool bookkeeping, and live tags keep their age order (lemmas)
     - no

The proof is unbounded (k-induction, smtbmc with bitwuzla, depth 1). Slices never
interact in the scoreboard, so every run proves the properties of one slice and
synthesis removes the other 31 from the cone. The make target runs the slices one per
core, after the reorder buffer's proof has started. The run of slice 0 also proves the
two pool lemmas, and the runs of slices 1 to 31 assume them. With 32 tags one slice
takes about 140 s of processor time (the run of slice 0 with the lemmas 162 s), most of
it in the induction step, so the 32 slices take about 75 minutes of processor time. With
16 tags a slice took about 12 s. Each run has a wall-clock limit of 600 s
(``FORMAL_TIMEOUT``), which a slice stays below only on an unloaded core.

We tried one run over all 32 slices (word level, and gate level after ``techmap``) and
a run with the slice index as a free constant. Neither finished its induction step in
ten minutes, which is why the proof is split by slice.

Load reorder buffer
-------------------

The harness allocates only when ``lrb_alloc_ready`` is high, sends exactly one read
beat per allocated beat of a non-null entry (in beat order within an entry, in any
order between entries, with any response), and pops only a valid beat. Each
allocated beat gets a sequence number in allocation order. One beat, chosen freely by
the solver, is tracked: its sequence number, the data filled into it and whether its
entry is null or saw an error.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``lrb_alloc_order``
     - an allocation takes the entry after the last one allocated
   * - ``lrb_release_order``
     - one entry at a time is released, and it is the oldest
   * - ``lrb_count_bound``
     - the valid entries are exactly the allocated, unreleased ones (none lost or
       duplicated), and the output never runs ahead of allocation
   * - ``lrb_fill_live``
     - every fill is counted against its own entry
   * - ``lrb_data``
     - the tracked beat leaves at its place in allocation order with its own data
   * - ``lrb_off``
     - a null entry or one with an error response is marked on every beat
   * - ``lrb_empty``
     - ``lrb_empty`` only when nothing is allocated and no beat waits at the output

This proof is bounded: BMC to a depth of 10 cycles with bitwuzla, about 15 s of processor
time. With yices the same depth took over three minutes, and each step past nine cost
several more, because the 16 Kbit RAM and 128-bit data are solved as arrays. The bound does
not yet reach a wrap of the 32 entries. Deeper BMC and an induction proof are not done.

Planted faults
--------------

``make formal-faults`` applies each fault of ``formal/faults.txt`` to a copy of the RTL
under ``build/formal/faults`` and runs BMC on it. A fault passes when its own property
fails.

.. list-table::
   :header-rows: 1

   * - Fault
     - Change
     - Property that must fail
   * - ``raw``
     - read permission computed from older readers instead of writers
     - ``sb_raw_safe``
   * - ``war``
     - WAR term dropped from the write permission
     - ``sb_war_waw_safe``
   * - ``shrink``
     - allocation sets loaded without ``alloc_valid``
     - ``sb_pend_shrink``
   * - ``progress``
     - a tag counted as older than itself
     - ``sb_progress``
   * - ``lost``
     - completion leaves the write set
     - ``sb_cmp_empty``
   * - ``match``
     - last read broadcast port ignored
     - ``sb_pend_match``
   * - ``exact``
     - reads also wait for older readers
     - ``sb_ok_exact``
   * - ``wrap``
     - wrapped tags miss the older tags above the head
     - ``sb_raw_safe``
   * - ``lrb_alloc``
     - allocation reports the head entry
     - ``lrb_alloc_order``
   * - ``lrb_release``
     - the wrong entry is released
     - ``lrb_release_order``
   * - ``lrb_fill``
     - a fill counts two beats
     - ``lrb_fill_live``
   * - ``lrb_row``
     - every beat written to row 0 of its entry
     - ``lrb_data``
   * - ``lrb_err``
     - error responses not marked on the output
     - ``lrb_off``
   * - ``lrb_idle``
     - empty ignores the output queue
     - ``lrb_empty``

Equivalent mutants
------------------

Some rows of the mutant table change a line that makes no difference at the unit's
ports, so no test can kill them. ``make mutants`` proves such a row equivalent with eqy
instead when its test column names an eqy configuration
(``eqy:formal/mutants/bv_wr_buf.eqy``). ``scripts/mutants.py`` fills in the original
sources as gold and the mutated copy as gate and runs eqy in the mutant's folder. The
row passes only when eqy ends with ``DONE (PASS, rc=0)``. A partition that eqy could not
prove, whether the strategy found a difference or ran out of depth, makes the row a
survivor, and one that does not end within the mutant time limit fails the run.

Both configurations read the unit with ``read_slang``, simulate one clock edge in reset
and write the resulting register values back as initial values (``sim -w``). eqy proves
each partition from those values, so the proofs hold from reset. eqy matches the two
copies by signal name and cuts the design into partitions at every matched signal,
which is why each configuration leaves unmatched the signals whose difference only
cancels further on.

.. list-table::
   :header-rows: 1

   * - Row
     - Change
     - Proof
     - Result
   * - 27
     - ``bv_wr_buf`` resets ``wr_hold`` to one
     - ``formal/mutants/bv_wr_buf.eqy``, ports of ``bv_wr_buf`` with its default
       parameters
     - proved, 328 partitions, 50 s of processor time in a mutant run
   * - 29
     - ``bv_ialu_decode`` sets its clip control for every operation
     - ``formal/mutants/bv_ialu_ctl_lane.eqy``, decoder feeding one lane
     - proved, one partition, 87 s of processor time alone and 345 s in a mutant run
       on the loaded build machine
   * - 47
     - ``bv_lsu_utlb`` resets ``result_hit`` to one
     - ``formal/mutants/bv_lsu_utlb_look.eqy``, micro-TLB with the hit flag qualified
       by ``result_valid``
     - proved, 247 partitions, 42 s of processor time alone and 36 s in a mutant run

Row 27 only matters while the buffer holds an entry, and the buffer is empty in reset
and in the first cycle after it, when ``wr_hold`` takes its first computed value. We
leave ``wr_hold`` and ``wb_count`` unmatched, so they are proved together with
``wr_valid``. The SAT strategy cannot close the induction on that partition, and the
``abc pdr`` strategy proves it.

Row 29 is proved on ``formal/mutants/bv_ialu_ctl_lane.v``, which feeds the decoder's
control word straight into one lane and brings out every other decoder output. In
``bv_ialu`` the control word only passes through the micro-op queue and the stage 1
register on its way to the four identical lanes, and no other logic reads its clip bit,
so equivalence of this pair carries over to the unit's ports. The lanes read the clip
bit only for the narrowing class, where the decoder sets it explicitly. Only the ports
are matched and all outputs form one partition, which SAT induction at depth 3 proves.
A split into partitions at the decoder's fields fails, because the class and the clip
bit then reach the lane as unrelated inputs. The lane's data registers have no reset,
and the configuration starts them at zero in both copies, so a difference that shows
only with other power-up contents of those registers would be missed.

We checked that both configurations can find a difference. With ``wr_hold`` loaded
from ``wr_valid`` alone (the grant ignored), eqy fails partition ``wr_valid``. With the
clip bit set for every narrowing shift (``clip = 1'b1;`` in place of
``clip = (op == BV_IALU_NCLIPU || op == BV_IALU_NCLIP);``), eqy fails the merged
partition.

Row 47 is proved on ``formal/mutants/bv_lsu_utlb_look.v``, which brings out the
micro-TLB's valid and address outputs and its hit flag ANDed with ``result_valid``.
``bv_lsu_probe`` reads the hit flag only in a cycle with ``result_valid`` (the hit push
and the ``PS_LOOK`` and ``PS_ELOOK`` states), so equivalence of this wrapper carries
over to the LSU's ports. The hit flag differs only in reset and in the first cycle
after it, and ``result_valid`` is low in both, because a lookup takes two cycles. We
leave the hit flag and the valid pipe unmatched and merge the outputs into one
partition, so the proof sees the valid pipe from reset. With the valid pipe matched,
eqy cuts the design at ``result_valid`` and finds the difference at an unreachable
state. With the hit flag also set by ``lookup_store_q`` (``result_hit <= |tlb_match |
lookup_store_q;``), eqy fails partition ``look_hit``.

Rows 5 and 9 stay waived without a proof. Row 5 resets ``cmpl_fflags`` of ``bv_seq``
to all ones. That output port then differs in reset and in the first cycle after it,
while ``cmpl_valid`` is low, so the two copies are not equivalent at the ports and eqy
cannot prove it. Row 9 enables every bank read of ``bv_vrf``, so an idle bank loads
address zero into its read address register instead of holding it. We have not tried
eqy or sby on row 9.

Left out
--------

The proofs cover the scoreboard and the reorder buffer alone. ``bv_seq`` around the
scoreboard (queues, launch, completion channel) is checked only by its bound checker
in simulation. The error address and response outputs of the reorder buffer
(``lrb_done_*``) are not checked, and the reorder buffer harness has no Verilator run
yet.
