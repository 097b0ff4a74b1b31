Formal proofs
=============

Two blocks are proved with SymbiYosys at two lanes and VLEN 128: the sequencer
scoreboard ``bv_seq_sb`` (16 tags, 32 slices, three read broadcast ports, two write
broadcast ports and three completion ports, as in ``bv_top``) and the load reorder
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

The proof is unbounded (k-induction, smtbmc with yices, depth 1). Slices never
interact in the scoreboard, so every run proves the properties of one slice and
synthesis removes the other 31 from the cone. The make target runs all 32 slices, two
at a time. The run of slice 0 also proves the two pool lemmas, and the runs of slices
1 to 31 assume them. One slice takes about 24 s of processor time, so the scoreboard
takes about 6.5 minutes on two idle cores. On the shared build machine with a load
near 15 it took 16.5 minutes, so ``make formal`` as a whole is over its ten-minute aim
there.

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

This proof is bounded: BMC to a depth of 10 cycles, four minutes of processor time. Each step past
nine costs several minutes with yices because the 16 Kbit RAM and 128-bit data are solved as
arrays, so the bound does not yet reach a wrap of the 32 entries. Deeper BMC (another
engine, or a narrower data word) and an induction proof are not done.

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
ports, so no test can kill them. ``make mutants`` proves such a row equivalent instead
when its test column names the unit's top module and file list
(``prove:bv_wr_buf:rtl/dot/bv_dot.f``). ``scripts/mutants.py`` reads the original and
the mutated unit with ``read_slang``, builds a Yosys miter of the two, starts both copies
in reset and writes it as AIGER for ABC's ``dprove``, which proves that no input
sequence makes any output differ. Registers without a reset start at zero in both
copies, so a difference that shows only with other power-up contents of such a register
would be missed. A proof that finds a difference is a surviving mutant, and one that
does not decide within the mutant time limit fails the run.

Row 27 resets ``wr_hold`` of the shared write buffer ``bv_wr_buf`` to one. The hold only
matters while the buffer has an entry, and the buffer is empty in reset and in the first
cycle after it, when ``wr_hold`` takes its first computed value. The proof is made at the
ports of ``bv_wr_buf`` with its default parameters, where ``dprove`` takes about 45
seconds (5,064 latches in the miter).

Row 29 sets the clip control of ``bv_ialu_decode`` for every operation. The lanes read it
only for the narrowing class, where the decoder sets it explicitly. The miter of the
whole ``bv_ialu`` has 22,211 latches and ``dprove`` did not finish on it, so the proof is
made on ``formal/mutants/bv_ialu_ctl_lane.v``, which feeds the decoder's control word
straight into one lane and brings out every other decoder output. In ``bv_ialu`` the
control word only passes through the micro-op queue and the stage 1 register on its
way to the four identical lanes, and no other logic reads its clip bit, so equivalence
of this pair carries over to the unit's ports. ``dprove`` takes about 30 seconds. As a
check that the pair can show a difference, setting the clip bit for every narrowing
shift (line ``clip = (op == BV_IALU_NCLIPU || op == BV_IALU_NCLIP);``) makes the same
proof report the outputs as different.

We use a miter rather than eqy because eqy proves each partition from arbitrary
register values, while both equivalences depend on the reset values.

Left out
--------

The proofs cover the scoreboard and the reorder buffer alone. ``bv_seq`` around the
scoreboard (queues, launch, completion channel) is checked only by its bound checker
in simulation. The error address and response outputs of the reorder buffer
(``lrb_done_*``) are not checked, and the reorder buffer harness has no Verilator run
yet.
