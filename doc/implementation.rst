Implementation
==============

The vector unit is taken to layout on ASAP7 with the stock OpenROAD flow scripts. We
place and route it in pieces, because the whole unit is well past the size that the
flow routes in an hour. A piece is a unit that fits in about 40,000 cells, or one
sub-block of a larger unit built with the parameters its unit gives it. Every piece is
built from the same configuration (``syn/config.mk``) and the same constraints
(``syn/bv.sdc``), and ``DESIGN_NICKNAME`` selects the piece. The whole default build is
synthesized and timed before placement.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - What it runs
   * - ``make pnr``
     - Each piece of ``PNR_UNITS`` (see Layout pieces) in turn, then
       ``scripts/pnr_check.sh`` over all of them.
   * - ``make -C syn pnr-bv_fma_slot32``
     - One piece and its check.
   * - ``make synth``
     - Synthesis of the default build (``bv_top`` from ``rtl/bv_top_default.f``) at
       2.5 ns, unit by unit, timed whole at the slow corner before placement (see
       Whole-build synthesis). It prints the worst setup slack and the total negative
       slack of the data paths, the cell count and worst setup slack of each unit, the
       20 worst paths with their start and end points, and the worst path into each unit
       in full.
   * - ``make synth-bv_disp``
     - Synthesis of one unit or piece (here ``bv_disp``) from its own folder, timed on the
       synthesized netlist with the 625 ps port budgets. ``bv_vrf`` and ``bv_seq`` are
       built with the ports of the default build (19 read and 7 write requesters, 8
       read and 7 write broadcasts, 8 completion ports).
   * - ``make gate``
     - The synthesized netlist of the default build: its ports against the RTL's, a
       reset from unknown state in Icarus and the top-level test ``gate_all`` in
       Verilator (see Gate-level simulation).

The results go to ``build/orfs`` (``WORK`` overrides it), under ``results``,
``reports`` and ``logs`` of ``asap7/<piece>/base``. A piece normally runs to the
``finish`` step. A piece whose ``PNR_STAGE_<piece>`` is ``grt`` stops after global
routing, and its check then fails with "stopped after global route".

``scripts/pnr_check.sh`` prints one line per piece with the cell count, the standard-cell
area, the worst slack and the total negative slack for setup and hold at both corners, the
router violations and the nets left without wires. It exits non-zero when any slack or
total is negative, when the router leaves a violation or an unrouted net, or when a report
it reads is missing or cannot be parsed. Its figures come from ``6_bv_summary.rpt``,
which ``syn/corner_report.tcl`` writes after the final report, and from the last
violation count in ``5_2_route.log``.

Layout pieces
-------------

The flow routes about 30,000 cells in an hour and needs 9 to 12 GB for 30,000 to 40,000
cells in detailed route, so we keep every piece below about 40,000 cells. ``bv_disp``
fits and is laid out whole. Every larger unit is laid out as its sub-blocks, and a
sub-block that the unit repeats (a lane, an FMA slot, a dot tree, a register-file column)
is laid out once. Each piece is synthesized first to check its size.

A piece is named by ``DESIGN_NICKNAME``, which also names its folders in the flow. In
``syn/config.mk`` an entry ``PIECE_<piece>`` gives the module and the parameters that
the unit gives that instance, as the unit's elaboration resolves them. For example
``PIECE_bv_fma_slot32 = bv_fma_slot CW 32 HAS_D 0`` is the FP32 slot that every FMA
lane holds, and ``bv_ialu_queue`` is the shared ``bv_uop_queue`` with the integer
unit's three requesters and 112-bit issue word. These values are copied from the
elaborated unit, so they must follow any change of the unit that moves them (a wider
tag, for example, widens ``META_W`` of ``bv_perm_red``). A piece without an
entry is the module
of that name with its defaults, and it reads the sources of the unit named in the piece
(``rtl/ialu`` for ``bv_ialu_lane``) and ``rtl/lib``. ``PNR_UNITS`` in ``syn/Makefile``
lists the pieces.

.. list-table:: Pieces by unit
   :header-rows: 1
   :widths: 15 55 30

   * - Unit
     - Sub-block pieces (instances in the unit)
     - Remainder pieces
   * - ``bv_disp``
     - none, laid out whole
     -
   * - ``bv_fma``
     - ``bv_fma_slot`` (FP64 slot, 4), ``bv_fma_slot32`` (4), ``bv_fma_slot16`` (8),
       ``bv_fma_queue``, ``bv_fma_wbuf``, ``bv_fma_route`` (2), ``bv_fma_decode``
     - ``bv_fma_lane_rest`` (4), ``bv_fma_rest``
   * - ``bv_ialu``
     - ``bv_ialu_lane`` (4), ``bv_ialu_queue``, ``bv_ialu_wbuf``, ``bv_ialu_route`` (2),
       ``bv_ialu_decode``
     - ``bv_ialu_rest``
   * - ``bv_imul``
     - ``bv_imul_quarter`` (quarter multiplier, 16), ``bv_imul_div`` (4),
       ``bv_imul_queue``, ``bv_imul_wbuf``, ``bv_imul_route`` (2), ``bv_imul_decode``
     - ``bv_imul_lane_rest`` (4), ``bv_imul_rest``
   * - ``bv_fdiv``
     - ``bv_fdiv_lane`` (4), ``bv_fdiv_queue``, ``bv_fdiv_wbuf``
     - ``bv_fdiv_rest``
   * - ``bv_dot``
     - ``bv_dot_tree`` (4), ``bv_dot_wb``, ``bv_dot_queue``
     - ``bv_dot_rest``
   * - ``bv_perm``
     - ``bv_perm_fadd`` (FP64 adder, 11), ``bv_perm_fadd32`` (8), ``bv_perm_red``,
       ``bv_perm_mask``, ``bv_perm_compress``, ``bv_perm_gather_pass``,
       ``bv_perm_slide``, ``bv_perm_elem``, ``bv_perm_dec``, ``bv_perm_queue``,
       ``bv_perm_wbuf``
     - ``bv_perm_fred_rest``, ``bv_perm_rest``
   * - ``bv_vrf``
     - ``bv_vrf_column`` (32-bit column of every bank and both crossbars, 8),
       ``bv_vrf_mask`` (mask return for half of the read ports, 2)
     - ``bv_vrf_rest`` (arbitration and request fields)
   * - ``bv_seq``
     - ``bv_seq_queue`` (ALU and memory queue, 2), ``bv_seq_perm_rd`` (read permission
       array of a scoreboard half with its 19 lookups, 2), ``bv_seq_perm_wr`` (write
       permission array with its 7 lookups, 2), ``bv_seq_older`` (older-tag scan of a
       scoreboard half, 4)
     - ``bv_seq_sb_rest`` (scoreboard half, 2), ``bv_seq_rest`` (tag pool, flags, launch)
   * - ``bv_lsu``
     - ``bv_lsu_probe`` (with the micro-TLB), ``bv_lsu_ld_drain``, ``bv_lsu_lrb`` (with its
       register-file macros), ``bv_lsu_st_seg``, ``bv_lsu_axi``
     - ``bv_lsu_ld_rest`` (load pipe), ``bv_lsu_st_rest`` (store pipe), ``bv_lsu_rest``
       (page queue, launch order, bus errors, fence)

What the sub-block pieces of a unit leave out (its own top level, the lane glue of
``bv_fma_lane``, the product sum and result stage of ``bv_imul_lane``, the tree
control of ``bv_perm_fred``, the arbitration of ``bv_vrf``) is laid out as a remainder
piece. The flow cannot place a design that holds a black box, so the remainder is the
unit with the modules of ``REST_<piece>`` as black boxes (``SYNTH_BLACKBOXES``), and
``syn/cut_blocks.tcl``, which the flow runs right after it reads the RTL
(``SYNTH_CANONICALIZE_TCL``), removes those instances and turns
their pins into ports of the remainder. Those ports carry the same budgets as any
other. In ``bv_fdiv_rest``, for example, the issue fields that the unit sends to each
lane leave through ports named after the lane's pins (``g_lane[0].u_lane.lane_start``),
and the lane results come back through input ports.

A piece can also sit inside a submodule of the remainder, as the write buffer sits in
``bv_perm_push`` and the integer tree in ``bv_perm_reduce``. The front end keeps the
hierarchy, so ``syn/cut_blocks.tcl`` first flattens the submodules that hold a piece
(and only those) into the remainder. The piece's pins then become ports named after its
path, for example ``u_push.u_wb.wb_push``. The submodules of ``bv_perm`` that hold no
piece (``bv_perm_move``) and the wrappers themselves are part of ``bv_perm_rest``, so
every line of the unit is in some piece.

A remainder keeps every port of its unit, so data that only passes from a unit port to
a sub-block piece, or from one piece to another, would cross the remainder as a pair of
ports joined by a wire, and synthesis puts a buffer on it. Such a wire is a connection of
the level above, so ``syn/cut_blocks.tcl`` removes it from the remainder together with its
ports. After the pins become ports, it takes the ports that touch no cell and keeps, as
feedthroughs, the outputs driven only by such ports or by constants and the inputs that
drive only those outputs. These are deleted with ``delete -port`` and cleaned away. The
canonicalize log of the synthesis step (``1_1_yosys_canonicalize.log``) names every
removed port, which the level above must connect directly, and gives the port bits
removed and left. The step fails if no cell is left or the port count cannot be read.

A port is removed only as a whole, and only when nothing on it reaches a cell. An input
that the remainder both uses and passes on keeps its pin, and so does an output that
repeats another output driven by logic. In ``bv_vrf_rest`` these are the bank addresses,
write selects and read fields that all eight columns get, so seven of the eight copies
(1,316 port bits) are still ports. A later pass could keep one copy and let the level
above fan it out.

.. list-table:: Remainders before and after feedthrough removal (``make -C syn synth-<piece>``,
   RTL of commit 50f4142, setup slack at the slow corner before placement)
   :header-rows: 1

   * - Piece
     - Port bits
     - Cells
     - Setup slack (ps)
   * - ``bv_vrf_rest``
     - 18,822 to 2,278
     - 16,784 to 8,272
     - 638.8, unchanged
   * - ``bv_fma_rest``
     - 8,128 to 4,612
     - 21,845 to 20,113
     - 623.1 to 609.5
   * - ``bv_fma_lane_rest``
     - 1,451 to 1,427
     - 1,165 to 1,153
     - 1,063.2, unchanged
   * - ``bv_ialu_rest``
     - 7,651 to 4,208
     - 14,261 to 12,485
     - 642.1, unchanged
   * - ``bv_imul_rest``
     - 8,649 to 5,206
     - 9,451 to 7,675
     - 724.0, unchanged
   * - ``bv_fdiv_rest``
     - 5,237 to 2,049
     - 4,360 to 2,697
     - 598.8 to 630.9
   * - ``bv_dot_rest``
     - 5,142 to 2,154
     - 11,538 to 9,991
     - 751.1, unchanged
   * - ``bv_perm_fred_rest``
     - 4,710 to 2,876
     - 19,684 to 18,767
     - 798.6, unchanged
   * - ``bv_perm_rest``
     - 14,615 to 10,569
     - 30,589 to 28,533
     - 604.0, unchanged

In seven of the nine remainders the cells removed are exactly the feedthrough buffers
(``BUFx2``), and cells and slack are otherwise unchanged. In ``bv_fma_rest`` and
``bv_fdiv_rest`` synthesis also maps a few cones differently once the ports around them
are gone, and their slack moves although the RTL is the same. In ``bv_fma_rest`` the
closest path still ends in ``u_queue.launch_last`` but now starts at
``seq_alu_uop[39]`` instead of ``u_decode.lw[0]``, and in ``bv_fdiv_rest`` it still runs
from ``u_queue.iss_data`` to a lane's ``lane_act``.

Pin capacity
~~~~~~~~~~~~

The flow places pins on M4 (left and right edges) and M5 (top and bottom), both on a
48 nm track pitch, and the pin placer keeps two tracks between pins unless told
otherwise. A square die of side *d* therefore holds *d* / 0.024 pins (*d* in um). The
die is the core, sized by the synthesized cell area at ``CORE_UTILIZATION``, plus a 1 um
margin on each side. At the default 45%, ``bv_vrf_rest`` (955 um2) gets a 48.1 um die
with 2,002 pin places for 2,278 port bits, so it does not fit. Every remainder that does
not fit gets its own utilization in ``syn/config.mk`` (``UTILIZATION_<piece>``), chosen so
that its die holds its port bits with at least 10% to spare.

.. list-table:: Pin places of the remainders (areas from ``make -C syn synth-<piece>``)
   :header-rows: 1

   * - Piece
     - Port bits
     - Area (um2)
     - Die and pin places at 45%
     - Utilization
     - Die and pin places
   * - ``bv_vrf_rest``
     - 2,278
     - 955.0
     - 48.1 um, 2,002
     - 28%
     - 60.4 um, 2,516
   * - ``bv_fma_rest``
     - 4,612
     - 2,452.5
     - 75.8 um, 3,159
     - 17%
     - 122.1 um, 5,087
   * - ``bv_fma_lane_rest``
     - 1,427
     - 94.6
     - 16.5 um, 687
     - 7%
     - 38.8 um, 1,615
   * - ``bv_ialu_rest``
     - 4,208
     - 1,600.6
     - 61.6 um, 2,568
     - 13%
     - 113.0 um, 4,706
   * - ``bv_imul_rest``
     - 5,206
     - 970.4
     - 48.4 um, 2,018
     - 5%
     - 141.3 um, 5,888
   * - ``bv_fdiv_rest``
     - 2,049
     - 270.9
     - 26.5 um, 1,105
     - 10%
     - 54.0 um, 2,252
   * - ``bv_dot_rest``
     - 2,154
     - 1,491.8
     - 59.6 um, 2,482
     - 45%
     - fits
   * - ``bv_perm_fred_rest``
     - 2,876
     - 2,409.2
     - 75.2 um, 3,132
     - 45%
     - fits
   * - ``bv_perm_rest``
     - 10,569
     - 3,545.5
     - 90.8 um, 3,781
     - 4%
     - 299.7 um, 12,488
   * - ``bv_seq_rest``
     - 2,730
     - 596.9
     - 38.4 um, 1,601
     - 12%
     - 72.5 um, 3,022
   * - ``bv_seq_sb_rest``
     - 2,738
     - 2,982.2
     - 83.4 um, 3,476
     - 45%
     - fits
   * - ``bv_seq_older``
     - 2,053
     - 540.4
     - 36.7 um, 1,527
     - 17%
     - 58.4 um, 2,433

The flow's own pin placement agrees. Run through floorplan, global placement without
pins and pin placement (the flow's ``3_2_place_iop`` step), ``bv_vrf_rest`` stops at 45%
because its 2,278 pins exceed the 1,940 places on a 192.3 um perimeter (``PPL-0024``).
At 28% it finds 2,452 places and assigns every pin, as do ``bv_imul_rest`` at 5%
(5,824 places for 5,206 pins) and ``bv_perm_rest`` at 4% (12,424 places for 10,569
pins). The placer keeps pins away from the corners, so it counts a few percent fewer
places than the estimate above on a small die (3% on ``bv_vrf_rest``, which keeps 7%
to spare).

These remainders are bound by their pins, not their cells, because each is the hub
between its unit's sub-blocks. The sub-block piece ``bv_seq_older`` is bound the same
way, because it takes and returns a slice set per tag around a few hundred cells of OR
trees. At 45% the flow found 1,464 places for its 2,053 pins, so it gets 17%. Of these
pieces only ``bv_fma_lane_rest`` (7%) and ``bv_fdiv_rest`` (10%) have been placed and
routed, and both pass.

Operand routers and decoders have no registers and no clock port. They are timed
against a virtual clock of the same period with the same port budgets, so a path from
an input to an output has 1,200 ps. Two pieces of ``bv_perm`` get budgets of their own
(see Constraints), because the registers of the unit sit right at their ports.

Configuration
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Reason
   * - ``SYNTH_HDL_FRONTEND = slang``
     - The RTL is read with the same front end that lint and ``make elab`` use.
   * - ``SYNTH_ARGS = -noabc``, empty ``ADDER_MAP_FILE``
     - Adders come out as parallel-prefix networks rather than ripple chains of
       full-adder cells.
   * - ``SYNTH_HIERARCHICAL = 1``
     - Timing reports keep the unit's instance names, so a failing path can be found
       in the RTL.
   * - ``CORNER = WC``, ``CORNERS = WC BC``
     - Optimization targets the slow corner, and every stage times both the slow
       corner (setup) and the fast corner (hold).
   * - ``fakeregfile_128x64`` LEF and Liberty
     - The flow refuses memories over 4,096 bits, so the load reorder buffer maps to
       these macros under ``SYNTHESIS``. Every unit reads the views, and a unit without
       a macro simply does not use them.
   * - ``CORE_UTILIZATION = 45``, ``PLACE_DENSITY = 0.60``
     - Leaves room for hold buffers and for the router on the wide datapaths. Remainders
       that need a larger die for their pins get their own utilization (see Pin
       capacity).
   * - ``HOLD_SLACK_MARGIN = 10``
     - Hold is repaired on global-route estimates and signed off on extracted wires
       (see Results).
   * - ``HOLD_BUFFER_PERCENT_bv_lsu_axi = 30``
     - Raises the hold repair's buffer cap from 20% of the instances (see Hold buffers).
   * - ``NUM_CORES = 4``
     - The flow shares the machine with simulation.

A unit reads every ``.v`` file in its own folder (``rtl/seq`` for ``bv_seq``) and in
``rtl/lib``. The top level reads the ``.v`` lines of ``rtl/bv_top_default.f``, or of the
file given as ``BV_FILELIST``.

Hold buffers
~~~~~~~~~~~~

ASAP7 has no flop with a load enable, so synthesis builds every register that keeps its
value as a plain flop with a multiplexer from its own output. At the fast corner that
loop (clock to Q of about 47 ps and about 13 ps through the multiplexer) meets hold by
only 1 to 2 ps, because the 50 ps clock uncertainty applies to hold too, and the repair
must give each loop a buffer of its own to reach the 10 ps margin. The repair stops with
an error (``RSZ-0060``) once its buffers reach 20% of the instances.

``bv_lsu_axi`` is mostly such registers: its two-entry request queues (two 289-bit
write data entries among them) and the read response register. We ran clock tree
synthesis again on the placed design of its failed run. After it, 1,197 of its endpoints are under the margin at the fast corner, and 1,156 of
them are these loops. The repair buffers every failing endpoint once per pass, worst
first, so its first pass lifted the second flop of the queue reset synchronizer
(``u_queue_rst.sync_q[1]``) from -15.7 ps to -3.7 ps and went on to the loops. It ran
out of buffers at 1,220 before the pass ended, and the run named that flop as the worst
endpoint left. The synchronizer itself was never the problem: with a higher cap the
second pass repairs it, and the repair ends with 1,259 buffers and a worst hold slack of
10.0 ps. ``syn/hold_buffers.tcl`` hands ``HOLD_BUFFER_PERCENT`` to the repair in clock
tree synthesis (through the flow's ``PRE_CTS_TCL``) for the pieces that set one.

Constraints
-----------

One clock, ``clk``, runs at 2.5 ns with 50 ps of uncertainty. Every input and output
port except ``clk`` has a maximum delay of 625 ps (a quarter of the period, left for the
logic outside the unit) and a separate minimum delay of 50 ps, so setup and hold are both
checked across the boundary.

The port delays are given against the clock pin of one register of the unit
(``-reference_pin``) rather than against the clock port. At the top level the
registers that drive and capture a unit's ports sit on the same clock tree as the unit's
own registers, so they see the same insertion delay. Against the clock port, an input
would arrive a whole insertion delay early once the clock is propagated. On ``bv_seq``
that made 11,250 inputs fail hold by up to 297 ps after clock tree synthesis, all of
them paths that meet hold at the top level. With the reference pin, 13 remained.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Exception
     - Reason
   * - ``set_false_path -from {rst_n axi_rst_n}`` on ``bv_top`` only
     - These pins drive the reset synchronizers, which sample them through two
       registers, and the gates of the port valids and readies, which follow them at
       any time in the cycle and open only after the synchronized reset has released.
       The synchronized resets are timed as usual.
   * - Maximum input delay 400 ps and maximum output delay 150 ps on ``bv_perm_elem``
     - Every input comes from a register of ``bv_perm`` (the current micro-op, the
       step's one-hot selects, the operand buffers and the viota count), and every
       output reaches a register (the push stage or the viota count) through one
       multiplexer. The budgets cover the register delay with its fanout on one side
       (up to 372 ps in ``make synth-bv_perm``, measured when the SEW field of the
       current micro-op still drove the piece) and the multiplexer with the setup time
       on the other (up to 88 ps). The selects that replaced the SEW field drive only
       this piece, so the budgets still hold.
   * - Maximum output delay 150 ps on ``bv_perm_dec``
     - Every decoded field goes straight into an entry register of the unit queue (up
       to 75 ps with the setup time in ``make synth-bv_perm``). The input keeps the
       budget of the launch port of ``bv_perm``.

There is no other exception in the constraints. The minimum delays stay at 50 ps on
every port. The report that ``syn/synth_timing.tcl`` writes after synthesis
(``1_bv_synth_timing.rpt``, for ``make synth`` and for every unit of ``make pnr``)
leaves out the recovery and removal checks of the asynchronous resets,
because the reset nets have no buffer tree before placement and those checks would fail
by tens of nanoseconds. They are timed from placement on, like everything else.

Whole-build synthesis
---------------------

Yosys does not finish ``bv_top`` in one piece on this machine. The last attempt was
stopped after 2 h 15 min in ``opt`` at about 6.5 GB. ``make synth`` therefore builds
the default build bottom up, in three steps:

#. Every unit of ``SYNTH_UNITS`` (all ten) is synthesized as its own block by the
   Yosys step of the flow, the same step that ``make synth-<unit>`` runs, with the
   parameters that ``bv_top`` gives it. The netlist goes to
   ``results/asap7/<unit>/base/1_2_yosys.v``.
#. ``bv_top`` is synthesized flat with the ten units as black boxes
   (``SYNTH_BLACKBOXES``, flow variant ``blocks``). What remains is the reset
   synchronizers and the glue between the units.
#. OpenSTA (``syn/top_timing.tcl``) reads the slow-corner libraries and all eleven
   netlists, links ``bv_top`` and reads ``syn/bv.sdc``. The 625 ps port budgets now
   apply only at the ports of ``bv_top``, and every path between two units is timed
   through the real cells on both sides. Paths from the reset synchronizers are
   reported on a line of their own and then cut, because the reset net has no buffer
   tree yet. The report is ``reports/asap7/bv_top/blocks/bv_top_timing.rpt``.

Before linking, ``syn/drop_params.awk`` removes the parameter lists that Yosys writes on
the black-box instances, because OpenSTA does not read them. OpenSTA also keeps the
later of two modules with the same name without a warning, so the run stops if any
module name is defined in two netlists. The front end names every submodule
after its instance path, so this should not happen. A unit whose instance links with
no cells also stops the run.

Like the unit runs, the whole-build figure has no wire load, an ideal clock and no
recovery or removal checks. It differs from a one-piece synthesis in two ways. Nothing
is optimized across a unit boundary, so a constant that ``bv_top`` ties to a unit input
is not propagated into the unit. The cells that drive a unit's outputs were sized for
the unit's own constraints and not for the load they see in ``bv_top``, and OpenSTA
times them with that load, so a path that crosses a boundary is, if anything,
pessimistic.

Make rebuilds a unit only when a file in its folder, in ``rtl/lib`` or in
``rtl/include`` changes, or ``syn/config.mk`` or ``syn/bv.sdc`` does, so a second run
after an RTL change in one unit synthesizes that unit, the top level and the timing
again. ``make synth-<unit>`` writes the same netlist. ``make -j2 synth`` runs two
units at a time.

Results
-------

Each figure below names the commit whose RTL was measured and the step that measured
it. Slacks are in picoseconds, and a total negative slack of zero is left out.

.. list-table:: Units after global routing (``make pnr``, global route step)
   :header-rows: 1

   * - Unit
     - RTL commit
     - Cells
     - Area (um2)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - ``bv_seq``
     - a611dd3
     - 59,674
     - 8,268.7
     - 560.8
     - 32.5
     - 1,072.3
     - 2.2

.. list-table:: Units after detailed routing (``make pnr``)
   :header-rows: 1

   * - Unit
     - RTL commit
     - Cells
     - Area (um2)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Router violations
     - Result
   * - ``bv_disp``
     - 1bceed5
     - 29,407
     - 3,801.9
     - 445.1
     - 39.1
     - 1,150.0
     - 2.6
     - 0
     - pass
   * - ``bv_perm_fadd32`` (``make -C syn pnr-bv_perm_fadd32``)
     - e2d84a0
     - 3,177
     - 416.9
     - 837.7
     - 31.9
     - 1,383.4
     - 4.4
     - 0
     - pass
   * - ``bv_perm_elem`` (``make -C syn pnr-bv_perm_elem``)
     - 7f14356
     - 6,949
     - 741.2
     - 249.4
     - 169.6
     - 1,124.0
     - 108.6
     - 0
     - pass
   * - ``bv_lsu_axi`` (``make -C syn pnr-bv_lsu_axi``)
     - 5bccaac
     - 6,973
     - 934.8
     - 1,000.0
     - 21.4
     - 1,106.9
     - 7.4
     - 0
     - pass

``bv_perm_elem`` passes on two threads in 78 minutes of wall time, of which detailed
routing took 52 minutes at 1.7 GB. Its RTL before the element move started from
one-hot selects (12,461 cells) routed cleanly but missed setup at the slow corner by
37.0 ps. The piece has no registers, so its setup figure is the slack against its own
port budgets.

``bv_lsu_axi`` passes on two threads in 49 minutes of wall time with the hold buffer cap
of its own (see Hold buffers), of which detailed routing took 38 minutes at 2.6 GB. Its
1,261 hold buffers (1,259 in clock tree synthesis, 2 after global routing) are half of
the difference between its 4,434 cells after synthesis and 6,973 at the end. Its closest
hold path keeps 10.3 ps after global routing and 7.4 ps on the extracted wires.

``bv_disp`` passes with hold repaired to a 5 ps margin (``HOLD_SLACK_MARGIN``). With no
margin it ended 1.3 ps short of hold at the fast corner after routing, and a 20 ps
margin ran out of hold buffers in clock tree synthesis. The margin is now 10 ps. Hold
repair works on global-route estimates and the final figures on extracted wires, and
min paths lose a few picoseconds between the two. With 5 ps, ``bv_perm_fadd32`` ended
0.2 ps short on the removal check of ``valid_s4`` (from ``rst_n``) at the fast corner.
With 10 ps it passes: the removal checks of its five reset registers keep 21.1 ps after
global routing and 17.6 ps at the end, and its closest hold path (``a_mant_s1`` to
``big_s2``) keeps 4.4 ps. The hold repair treats removal checks like hold checks and puts
its buffers on ``rst_n``, so no other change to the flow was needed. The pieces that
passed with 5 ps were not run again with 10 ps. Its detailed route took 1 hour
20 minutes on two threads and peaked at 8.6 GB.

``bv_seq`` met setup and hold at both corners after global routing. Its closest setup
path runs from ``u_mem_queue/queue_rd_q`` to the ``seq_mem_uop`` outputs. Its detailed
route was killed (signal 9) at a peak of 13.7 GB after 55 minutes, so there is no router
violation count or unrouted-net count for it, and its check fails. ``bv_vrf`` (a611dd3)
passed clock tree synthesis with 121.9 ps of setup slack (a recovery check from
``rst_n``) and 8.3 ps of hold slack over both corners. We stopped its global route
before it finished to free memory.

.. list-table:: Synthesis (cells and area from Yosys, slack at the slow corner after floorplan)
   :header-rows: 1

   * - Unit
     - RTL commit
     - Measured by
     - Cells
     - Area (um2)
     - WC setup
   * - ``bv_vrf``
     - a611dd3
     - ``make pnr``, floorplan step
     - 135,957
     - 18,549
     - 558.0
   * - ``bv_seq``
     - a611dd3
     - ``make pnr``, floorplan step
     - 55,492
     - 7,843
     - 1,119.1
   * - ``bv_fma``
     - 53a7057
     - ``make pnr``, floorplan step
     - 311,891
     - 38,198
     - 301.2

The register file, the FMA unit and the LSU are each well past the 30,000 cells that the
flow routes in about an hour, so none of them has been routed. The register file is
built from flip-flops (64 slices of 256 bits in eight banks of 2,048 bits), which is
most of its area. The FMA's closest path before placement is the first multiplier stage
(``ctl_s0`` into ``u_mul/pp_hh_s1``, about 45 cells deep), which has only 301 ps left
for wires.

Whole default build
~~~~~~~~~~~~~~~~~~~

``make synth`` on the RTL of commit 10d3e3f gives these figures at the slow corner
before placement. The full run, which synthesized every unit, took 1 h 17 min on this
machine, shared with other jobs, and its largest process (OpenSTA) peaked at 6.5 GB.
The figures come from a second run at 887f1d2, which reused the netlists and only timed
them again (3 min 15 s).

.. list-table:: Whole default build at the slow corner before placement (``make synth``)
   :header-rows: 1

   * - Figure
     - Value
   * - Worst setup slack, data paths
     - -220.7 ps (``u_perm/step[0]`` through ``u_perm/u_compress`` into
       ``u_perm/perm_wr_data[143]``)
   * - Total negative slack, data paths
     - -41,777.1 ps
   * - Worst setup slack from the reset synchronizers, reported apart
     - -71,530.6 ps (into ``u_lsu/u_probe/first_q[1][0]``)
   * - Cells
     - 1,751,571

All 20 worst paths start at ``u_perm/step[0]`` and end in ``u_perm/perm_wr_data``
(-220.7 to -204.9 ps). ``bv_perm`` is the only unit with a failing path before
placement, and its compress network is the one that fails. The report also gives
the worst path into each unit. Those into ``bv_fdiv`` (132.9 ps), ``bv_fma``
(133.1 ps), ``bv_imul`` (181.4 ps), ``bv_ialu`` (184.5 ps) and ``bv_dot`` (363.0 ps) all
start at ``u_perm/cur_sew[0]`` and end in the unit's issue queue (``entry_valid`` or
``q_head``), which is the register-file grant path across units. Alone, ``bv_fdiv``
keeps 759.3 ps and ``bv_ialu`` 671.0 ps. The per-unit start and end points come from a third timing
run at 93ee18a on the same netlists, with the same figures.

.. list-table:: Units in the whole build (``make synth``)
   :header-rows: 1

   * - Unit
     - Cells
     - Worst setup slack into its registers (ps)
   * - ``bv_disp``
     - 27,486
     - 898.0
   * - ``bv_seq``
     - 66,957
     - 1,542.3
   * - ``bv_vrf``
     - 226,446
     - 627.7
   * - ``bv_fma``
     - 313,654
     - 133.1
   * - ``bv_ialu``
     - 113,094
     - 184.5
   * - ``bv_imul``
     - 273,834
     - 181.4
   * - ``bv_fdiv``
     - 56,574
     - 132.9
   * - ``bv_perm``
     - 273,592
     - -220.7
   * - ``bv_dot``
     - 179,845
     - 363.0
   * - ``bv_lsu``
     - 220,078
     - 319.3
   * - glue of ``bv_top`` (reset synchronizers)
     - 11
     - cut (see below)

A later run on the RTL of commit a6f5615, after the overlapped ``bv_perm``, the
``bv_lsu`` address generator, probe and segment store changes and the FMA tree change,
took 54 minutes at two units at a time (``make -j2 synth``) and peaked at 6.8 GB. It
gives these figures.

.. list-table:: Units in the whole build, RTL of a6f5615 (``make synth``)
   :header-rows: 1

   * - Unit
     - Cells
     - Worst setup slack into its registers (ps)
   * - ``bv_disp``
     - 27,524
     - 913.5
   * - ``bv_seq``
     - 66,957
     - 1,533.5
   * - ``bv_vrf``
     - 226,446
     - 364.9
   * - ``bv_fma``
     - 314,805
     - -124.0
   * - ``bv_ialu``
     - 113,870
     - -100.0
   * - ``bv_imul``
     - 274,771
     - -81.3
   * - ``bv_fdiv``
     - 56,563
     - -67.4
   * - ``bv_perm``
     - 293,236
     - -876.2
   * - ``bv_dot``
     - 179,780
     - 125.1
   * - ``bv_lsu``
     - 262,519
     - -1,491.4

The worst data path (-1,491.4 ps, total -4,119,987.8 ps over 1,816,482 cells) runs from
the translation port's ``xlt_rsp_fault`` into the probe's page registers
(``u_lsu/u_probe/e_ppn_q``), through one NOR gate that drives an unbuffered enable and
takes 2.7 ns of it. ``bv_perm``'s worst path now ends in its write buffer
(``u_perm/u_wb/wbuf``). The paths into ``bv_fma``, ``bv_ialu``, ``bv_imul`` and
``bv_fdiv`` still start at ``u_perm/cur_sew[0]`` and end in their issue queues.

The register-file grant path was then made shallower in ``bv_vrf`` and in the shared unit
queue (see the register file in Sequencer and register file). ``make -j2 synth`` on the
RTL of commit c8b2e23 took 50 minutes beside other jobs and gives the figures below. A
run on the RTL just before the change (5839238) reproduced every slack of the a6f5615
run above.

.. list-table:: Units in the whole build before and after the grant-path change (``make synth``)
   :header-rows: 1

   * - Unit
     - Cells, c8b2e23
     - Worst setup slack, 5839238 (ps)
     - Worst setup slack, c8b2e23 (ps)
   * - ``bv_disp``
     - 27,602
     - 903.8
     - 903.8
   * - ``bv_seq``
     - 66,957
     - 1,533.5
     - 1,595.3
   * - ``bv_vrf``
     - 223,007
     - 364.9
     - 533.9
   * - ``bv_fma``
     - 314,908
     - -124.0
     - 113.7
   * - ``bv_ialu``
     - 113,702
     - -100.0
     - 245.2
   * - ``bv_imul``
     - 271,994
     - -81.3
     - 204.6
   * - ``bv_fdiv``
     - 56,845
     - -67.4
     - 185.7
   * - ``bv_perm``
     - 291,615
     - -876.2
     - -876.2
   * - ``bv_dot``
     - 179,759
     - 125.1
     - 346.3
   * - ``bv_lsu``
     - 262,519
     - -1,491.4
     - -1,491.4

The worst data path is unchanged (-1,491.4 ps into ``u_lsu/u_probe/e_ppn_q``), and so
are the 20 worst paths, all of them from ``xlt_rsp_fault[0]`` into the same registers
(-1,491.4 to -1,487.8 ps). The total negative slack is -4,106,601.9 ps over 1,808,919
cells. The paths into ``bv_fma``, ``bv_ialu``, ``bv_imul``, ``bv_fdiv``, ``bv_dot`` and
``bv_vrf`` still start at ``u_perm/cur_sew[0]``, and they now end in the read-broadcast
state of the unit queues (``rdb_pend``, ``v0_rem``) or in the grant registers of the
register file. Of the 2,322 ps that reach ``u_fma/u_queue/v0_rem``, 1,108 ps are spent
in ``bv_perm`` on the first slice of a requester's job, 430 ps in its requester on the
read permission of that slice, 331 ps in the arbitration and 454 ps in the FMA's unit
queue, from the grant through ``job_done`` to the v0 broadcast state. The paths are
below the 500 ps kept for wires because ``bv_perm`` hands its requesters a job whose
first slice is computed in the same cycle.

``bv_lsu`` then took the translation answers and the AXI ready and response inputs off
its wide enables, and ``bv_perm`` presents its read requests from job registers and
pushes its writes through one more stage before the write buffer. ``make -j2 synth`` on
the RTL of commit 0e3db98 took 44 minutes beside other jobs. The worst data-path slack
is 122.4 ps and no data path fails, over 1,818,034 cells.

.. list-table:: Units in the whole build on the RTL of commit 0e3db98 (``make synth``)
   :header-rows: 1

   * - Unit
     - Cells
     - Worst setup slack (ps)
   * - ``bv_disp``
     - 27,602
     - 903.8
   * - ``bv_seq``
     - 66,957
     - 1,595.3
   * - ``bv_vrf``
     - 223,007
     - 1,009.4
   * - ``bv_fma``
     - 314,908
     - 709.0
   * - ``bv_ialu``
     - 113,702
     - 804.0
   * - ``bv_imul``
     - 271,994
     - 567.4
   * - ``bv_fdiv``
     - 56,845
     - 691.7
   * - ``bv_perm``
     - 298,628
     - 122.4
   * - ``bv_dot``
     - 179,759
     - 816.8
   * - ``bv_lsu``
     - 264,621
     - 578.1

The 20 worst paths are all in ``bv_perm`` (122.4 to 306.3 ps). The worst four run from
its step register through the vcompress element count into the write buffer's
reservation count. Others end in its flush registers, and paths that start at a store
requester of ``bv_lsu`` and pass the register-file grant end in its gather stage and
requester jobs. These keep less than the 500 ps we leave for wires.

``bv_perm`` then moved onto the shared unit queue and ``bv_lsu`` gained its element store
stage. ``make -j2 synth`` on the RTL of commit 7152a7e gives 1,823,552 cells, a worst
data-path slack of 153.3 ps and no negative slack. Only ``bv_perm`` keeps less than 500
ps, on the path from its step register through the vcompress element count into the
write buffer's reservation count.

.. list-table:: Units in the whole build on the RTL of commit 7152a7e (``make synth``)
   :header-rows: 1

   * - Unit
     - Cells
     - Worst setup slack (ps)
     - Worst path
   * - ``bv_disp``
     - 27,602
     - 903.8
     - ``disp_req_s1`` to ``disp_send_s2``
   * - ``bv_seq``
     - 66,957
     - 1,595.3
     - ``seq_head_tag`` to the scoreboard's ``rd_ok``
   * - ``bv_vrf``
     - 223,007
     - 986.3
     - ``bv_lsu`` store requester to ``rd_mask_en_s1``
   * - ``bv_fma``
     - 315,889
     - 675.8
     - ``bv_lsu`` store requester through the grant to the queue's ``v0_rem``
   * - ``bv_ialu``
     - 113,084
     - 729.9
     - the same, to ``rdb_pend``
   * - ``bv_imul``
     - 274,551
     - 632.3
     - the same, to ``rdb_pend``
   * - ``bv_fdiv``
     - 57,600
     - 750.6
     - the same, to ``rdb_pend``
   * - ``bv_perm``
     - 300,044
     - 153.3
     - ``step`` to ``u_wb/wres``
   * - ``bv_dot``
     - 180,226
     - 708.2
     - tree ``inv_count_s4`` to ``lzc_s5``
   * - ``bv_lsu``
     - 264,581
     - 520.3
     - the probe's field address add (``e_faddr``)

After this run ``bv_perm`` took its step decisions, a gather copy of the step and each
step's vl limit into registers (``make synth-bv_perm``: 417.2 ps, see the permutation
unit document), and ``bv_fma`` changed the operand selection of its wide add forms.
The whole build has not been synthesized again since.

The reset synchronizers' paths are reported apart. Before placement the second stage
of the core reset synchronizer drives 12,714 loads through one inverter, and the
paths that use the synchronized reset as data (for example the probe registers of
``bv_lsu``) arrive 70 ns late. In a unit run the reset is an ideal input port, so
those paths are timed there with the port budget, and at the top level they are
timed after placement, once the reset tree is built.

An earlier one-piece run (commit 33aea17) reported -52 ns. That figure was the
recovery check of the same reset net, which the reports now leave out.

The two restructured paths were measured on their own instead, at 2.5 ns and the slow
corner before placement, with the same flow step and report script:

.. list-table:: Restructured paths before placement
   :header-rows: 1

   * - Block
     - Measured by
     - Cells
     - Worst setup slack (ps)
   * - ``bv_fma_slot`` (FP64 slot, registered inputs), former multiplier
     - flow synthesis step, outside the make targets
     - 36,812
     - 397.4 (stage 1, ``ctl_s0`` into the quarter products)
   * - ``bv_fma_slot`` (FP64 slot, registered inputs), Booth multiplier
     - flow synthesis step, outside the make targets
     - 37,031
     - 895.9 (stage 4), 996.1 in stage 1
   * - ``bv_vrf``, grant registered, banks accessed in the next cycle
     - ``make -C syn pnr-bv_vrf PNR_STAGE_bv_vrf=synth``
     - 128,534
     - 673.8 (inputs to ``vrf_rd_grant``, both port budgets), 1,204.1 into the bank
       read address registers

Every port of a unit run carries the 625 ps budget, so a path from an input to an
output, such as the grant, is left with the period minus both budgets. In the register
file the grant now ends in the bank address and write-port registers, and the bank read
and crossbar of the next cycle have 1,887 ps. The earlier unit run, with the bank read
in the grant cycle, had 558 ps after floorplan sizing.

Control units before placement
------------------------------

``make synth-bv_disp``, ``make synth-bv_seq`` and ``make synth-bv_vrf`` synthesize one
unit at 2.5 ns and time its netlist at the slow corner before placement, with the
625 ps port budgets. We keep at least 500 ps of setup slack on every path at this point,
because wire delay after placement takes about that much. In an earlier layout run
``bv_disp`` had 28.4 ps left after global routing. The sequencer's figures are in the
sequencer document.

.. list-table:: Dispatch and register file before placement
   :header-rows: 1

   * - Unit
     - RTL commit
     - Measured by
     - Cells
     - WC setup (ps)
   * - ``bv_disp``, trap and vtype write in decode
     - d76e0ff
     - ``make synth-bv_disp``
     - 25,906
     - 507.3
   * - ``bv_disp``, trap from the issue stage
     - 19e8355
     - ``make synth-bv_disp``
     - 27,486
     - 898.0
   * - ``bv_vrf``, 6 read and 2 write requesters (module defaults)
     - d76e0ff
     - ``make synth-bv_vrf`` before the requester count was set
     - 128,534
     - 673.8
   * - ``bv_vrf``, 19 read and 7 write requesters (default build)
     - 351a4e5
     - ``make synth-bv_vrf``
     - 226,446
     - 527.3

The total negative slack is zero in every run. In ``bv_disp`` the legality verdict of
decode, which runs through the instruction decode and the register-group checks, used to
drive the queue flush and the vtype and vl write enables in the same cycle. The worst
paths ran from the instruction word through that verdict into the queue head pointer
(507.3 ps) and into the vl registers of ``bv_disp_vcfg`` (534.4 ps). The trap now takes
effect when the illegal response leaves the issue stage, and a configuration instruction
writes vtype and vl from its own encoding check, so the verdict only ends in issue-stage
registers. The worst path is now the instruction word through decode and the group
checks into ``disp_send_s2`` (898.0 ps), and the next 19 end in the issue-stage
micro-op. Issue rate and the latency of legal instructions are unchanged.

In ``bv_vrf`` the grant is still combinational from the request to
``vrf_rd_grant`` and ``vrf_wr_grant``. Only the bank address and the write port are
registered behind it. All 20 worst paths run from ``seq_head_tag`` or a requester's tag
through the age subtraction, the pairwise compares and the grant AND to a grant
output, and carry both port budgets. With the 26 requesters of the default build the
worst is 527.3 ps (a write grant) and the worst read grant has 544.9 ps, against 673.8
ps with the module's default of eight. About 150 ps of it is the buffer tree of
``seq_head_tag``, which fans out to every age subtractor. Every path is above 500 ps,
so we left the arbitration as it is. The margin at the top level depends on the
requester logic on both sides of the grant (``bv_vrf_req`` and the unit queues behind
it), which only the whole-build run times.

``make synth-bv_lsu`` times the load/store unit alone in the same way. Its element
stores now take their page queue entries through a two-entry stage, so the ordering
compare of an element write no longer reaches the page queue pop (see the load/store
unit document, Timing). The unit then has 264,323 cells and keeps 520.3 ps, in the
probe's field address add, against 588.6 ps for the same run without the stage. The
whole-build figures above were measured before the stage and have not been measured
again.

Gate-level simulation
---------------------

``make gate`` runs the netlist of the default build that ``make synth`` writes, with
the macro model of ``rtl/lib/sim``. It links the unit netlists into ``bv_top``'s as
``make synth`` does (``syn/drop_params.awk``), flattens each netlist into one module
per unit with every cell replaced by its Liberty function (see Netlist forms below),
and runs three checks:

#. ``bv_top``'s ports in the netlist must be exactly the RTL's, name, direction and
   width (Yosys ``portlist`` of both).
#. A reset from unknown state in Icarus (``dv/gate/tb_gate_reset.v``). Nothing
   initializes a flop or a RAM bit, so every one starts at X. Both resets are held low
   for five cycles and released together between two edges, and from the second edge
   after the release the outputs are sampled in the middle of each of 200 idle cycles.
   Every output of ``bv_top`` must be 0 or 1 except the data outputs listed in
   ``dv/gate/data_ports.txt`` (addresses, data, strobes and scalar values, each with
   the valid that qualifies it). The port declarations, the instance and the checks are
   written from the netlist's port list by ``dv/gate/ports.awk``, so an output that is
   not listed as data is always checked, and a listed name that is not an output stops
   the run.
#. The top-level test ``gate_all`` in Verilator, with the top-level testbench, its
   reference model and its checks as in ``make test-top``. ``gate_all`` loads, runs
   ``vfmacc.vv``, integer add, multiply and divide, FP divide and square root,
   compares into v0, mask logic, ``vcpop.m``, a masked add, a slide, ``vredsum``,
   ``vfdot4`` and ``vftrv4``, and then stores across a page that faults at a random
   element, so the store traps and is restarted from the handler. It also runs in
   ``make test-top``.

The netlist build of the testbench is compiled with ``BV_TB_GATE``. The netlist keeps
the units' ports, so the register-file write ports that the testbench watches are
there, but no name inside a unit. The build therefore leaves out the checkers bound
into the units, the arbitration checker and the coverage module, and ties the copy
loop monitor's internal signals and the page-queue count to zero. No test that uses
them runs on the netlist.

Netlist forms
~~~~~~~~~~~~~

A module instance per cell costs too much. Icarus needs about 10 KB a cell to compile
the platform's cell models, and a Verilator build of 250,000 cells with cell modules
had reached 6.2 GB after 24 minutes without finishing. So ``make gate`` gives each
simulator the cells' logic inline, in one module per unit, built from the platform's
typical-corner RVT Liberty files.

Verilator gets gates. Yosys reads the cells' functions (``read_liberty
-ignore_miss_func``), flattens the unit, removes logic that drives nothing
(``opt_clean -purge``, which drops the unused second state bit of every flop model and
the names of internal nets) and writes AND, OR and NOT assignments and one ``always``
block per flop with a nonblocking update. A unit has about 2.5 gates a cell. The
testbench around it is compiled unoptimized (``GATE_OPT``), because ``gate_all`` is
short and gcc needs far longer to optimize the netlist's code than the run takes.

Icarus gets one primitive instance per cell output. Yosys flattens the unit with the
cells kept as black boxes, and ``dv/gate/cell_udp.py`` replaces each cell instance by
an instance of a user-defined primitive generated from the same Liberty function. A
combinational primitive lists the prime implicants of the output and of its
complement, so its output is X only when the unknown inputs could change it. A flop
primitive takes its next state on the clock edge, and its asynchronous set and clear
(with the Liberty's ``clear_preset_var`` when both are active) override the clock.
Where a clock edge, a set or a clear is unknown, the flop keeps its state only if every
outcome gives that state, and becomes X otherwise. No primitive has an initial value,
so every flop starts at X. This form needs about 3 KB a cell to compile, and sequential
primitives compile much faster than ``always`` blocks: Icarus had not finished the
gate form of ``bv_vrf`` (24,776 flops) after 5.7 minutes of processor time, against
16.5 s for its primitive form.

``cell_udp.py`` stops with an error on a cell it cannot express (a latch, a clock gate,
a cell without a function, or a flop whose set or clear is more than one pin). The
netlists of this release use only ``DFFHQx4_ASAP7_75t_R`` and
``DFFASRHQNx1_ASAP7_75t_R`` among sequential cells.

We cannot use the platform's models in Verilator. Verilator 5.052 turns their
sequential UDPs into blocking updates, all in one block that runs on the clock edge, in
an order that does not follow the data path. A flop that is updated after the flop
that drives it then loads the value taken on the same edge, so data skips a stage. On a
chain of five flops of the two types above, Verilator with these models moved data
through up to three stages in one edge, while Icarus with the same models and
Verilator with the Liberty functions matched a register chain over 200 cycles. In
``gate_all`` this made the ``bv_ialu`` netlist of ba31c73 write wrong bytes from cycle
133. The generated flop primitive was checked the same way in Icarus: a chain of 1,000
of them, instantiated in shuffled order, matched a chain of nonblocking registers on
random data over 10,000 cycles.

The write buffer of the ``bv_ialu`` netlist of ba31c73 (its ``bv_wr_buf`` module, 13,001
cells) was also run against the RTL ``bv_wr_buf`` on the same random stimulus for 3,000
cycles, with every register started at zero and the outputs compared while their valid
is set. With the platform's models in Verilator 670, 687 and 6 cycles differed (three
seeds), with the Liberty functions none. A bounded SAT proof of the same pair (Yosys
``miter -equiv`` over every output and ``sat``, registers started at zero, reset in the
first cycle and every input free) found no difference within 8 cycles, in 523 s. At 16
cycles it did not finish in 600 s. None of these runs is part of ``make gate``.

.. list-table:: Variables of ``make gate``
   :header-rows: 1
   :widths: 25 75

   * - Variable
     - Meaning
   * - ``GATE_WORK``
     - Flow folder with the unit netlists, ``build/orfs`` by default. There ``make
       gate`` first runs the rules of ``make synth`` for any netlist that is missing or
       older than its RTL. A folder given here is only read, and a missing netlist is an
       error.
   * - ``GATE_TOP_WORK``
     - Flow folder with ``bv_top``'s own netlist (``bv_top/blocks``), ``GATE_WORK`` by
       default.
   * - ``GATE_UNITS``
     - Units taken from their netlists, all ten by default. With fewer, ``bv_top`` and
       the other units stay RTL (with their bound checkers). The RTL ``bv_top`` sets
       parameters on ``bv_seq``, ``bv_vrf`` and ``bv_lsu``, which their netlists no
       longer have, so ``dv/gate/unit_params.awk`` declares them in a copy of each
       netlist. The netlist was synthesized with those values and does not read them.
   * - ``GATE_TESTS``
     - Top-level tests as ``test:seed``, ``gate_all:1`` by default.
   * - ``GATE_BUILD``, ``GATE_FLAT``
     - Build folder (``build/gate``) and the folder of the flattened netlists
       (``GATE_BUILD/flat``). Runs with different ``GATE_UNITS`` can share one
       ``GATE_FLAT`` as long as ``GATE_WORK`` stays the same.

``make gate`` fails if a netlist or a Liberty file is missing, if a netlist holds a
cell that cannot be converted, if the ports differ, if any check does not pass, or if a
run gives no verdict.

Gate-level results
~~~~~~~~~~~~~~~~~~

The netlists of this release come from one whole-build synthesis (``make synth``) of
the RTL of commit 3513f52. ``bv_disp``, ``bv_lsu`` and ``bv_top``'s own netlist were
synthesized from that commit, and the other eight units from c87bc18, whose modules are
the same. The RTL kept around a partial netlist is that of 9be7584, which differs from
3513f52 only in documents and tests. The second table lists the runs of earlier releases
on netlists whose units are unchanged in this one, each with the RTL of its own
release around it.

.. list-table:: Gate-level runs with this release's netlists (``make gate``)
   :header-rows: 1

   * - Netlist (``GATE_UNITS``), cells
     - Check
     - Result
   * - ``bv_top``
     - ports (``make gate-ports``)
     - all 75 match
   * - The whole netlist: ``bv_top`` and all ten units (the default ``GATE_UNITS``),
       1,961,532 cells
     - reset from X (``make gate-reset``)
     - passes, 6,800 output samples known over 200 cycles
   * - ``bv_disp`` and ``bv_lsu`` together, 349,414 cells, the rest RTL
     - ``gate_all`` seeds 1 and 2 (``make gate-test``)
     - passes, 786 and 711 cycles
   * - ``bv_seq`` and ``bv_perm`` of f3880e8 (191,740 and 284,938 cells), each alone, the
       rest RTL of 5bccaac
     - ``gate_all`` seeds 1 and 2
     - passes, 764 and 728 cycles each
   * - ``bv_fdiv`` and ``bv_ialu`` of 0ae0df2 together with the ``bv_disp`` of that
       commit, the rest RTL of 5bccaac
     - ``gate_all`` seeds 1 and 2
     - passes, 764 and 728 cycles

The reset check on the whole netlist of the previous release failed, with ``bv_idle``
unknown in 199 of the 200 cycles after reset, traced to the load reorder buffer's
``lrb_empty``. Its cause was not found. On this release's netlist, whose resets assert
through synchronizers on a clock edge, the same check passes.

.. list-table:: Gate-level runs on the RTL of 0ae0df2 (``make gate``)
   :header-rows: 1

   * - Netlist (``GATE_UNITS``), cells
     - Check
     - Result
   * - ``bv_vrf``, 224,202 cells, the rest RTL
     - reset from X (``make gate-reset``)
     - passes, 6,800 output samples known over 200 cycles
   * - every unit but ``bv_lsu`` (nine units, 1,641,854 cells), ``bv_top`` and
       ``bv_lsu`` RTL
     - reset from X
     - passes, 6,800 output samples known over 200 cycles
   * - ``bv_disp`` with the asynchronous set and clear of its 493 flops tied off (a
       planted fault in a copy of the netlist)
     - reset from X
     - fails as it must, 1,200 unknown output samples of 6,800 (``disp_req_ready``,
       ``disp_rsp_valid``, ``disp_rsp_status`` and others)
   * - ``bv_disp``, 27,603 cells
     - ``gate_all`` seed 1 (``make gate-test``)
     - passes, 764 cycles
   * - ``bv_vrf``
     - ``gate_all`` seeds 1 and 2
     - passes, 764 and 728 cycles
   * - ``bv_imul``, 271,196 cells
     - ``gate_all`` seeds 1 and 2
     - passes, 764 and 728 cycles
   * - ``bv_dot``, 174,676 cells
     - ``gate_all`` seeds 1 and 2
     - passes, 764 and 728 cycles
   * - ``bv_fma``, 307,856 cells
     - ``gate_all`` seeds 1 and 2
     - passes, 764 and 728 cycles
   * - ``bv_seq`` of 0ae0df2, 188,630 cells
     - ``gate_all`` seeds 1 and 2
     - passes, 764 and 728 cycles

``gate_all`` has not run on the whole netlist, because its Verilator build would not
fit (see below). On the ``bv_disp`` and ``bv_lsu`` netlists of this release it ran with
the rest of the design as RTL, and on the other eight units' netlists in earlier
releases, with the RTL of those releases around them. The cycle count of a run also changes with the
simulator's random seed (``+verilator+seed``) at the same test seed: with the
``bv_lsu`` netlist ``gate_all`` seed 1 took 783, 755, 783 and 751 cycles at
simulator seeds 1 to 4, and with the ``bv_seq`` netlist 764, 752 and 764 at seeds 1
to 3. The counts are therefore not compared between builds.

Earlier releases ran ``gate_all`` on the ``bv_disp``, ``bv_ialu`` and ``bv_fdiv``
netlists of ba31c73 and the reset check with the ``bv_disp`` netlist of 3148213, all
with cell modules. On the RTL of ba31c73 the reset check failed with no netlist at
all: the probe's store flag and the heads of the AXI address and write queues had no
reset and were X while their valid was low. Since 3148213 the probe loads its store
flag only with an accepted op and resets it, and the AXI trackers hold ``axi_arid``,
``axi_arlen``, ``axi_awlen`` and ``axi_wlast`` at zero while their valid is low.

The costs below were measured on the shared machine with other synthesis, layout and
simulation jobs running. Memory is that of the largest process of the step.

.. list-table:: Cost of the gate-level runs
   :header-rows: 1

   * - Run
     - Figures
   * - Icarus, reset testbench with the whole netlist's primitives (1,968,569 cells)
     - compile 130 s and 6.1 GB, run 92 s and 1.6 GB, 9.5 minutes for the whole
       ``make`` run with the conversion of ``bv_seq``, ``bv_perm``, ``bv_lsu`` and
       ``bv_top``
   * - Icarus, reset testbench with the ``bv_vrf`` primitives, the rest RTL
     - compile 16.5 s and 0.82 GB, run 13.6 s and 0.24 GB
   * - Icarus, reset testbench with the RTL alone
     - compile 2 s and 0.18 GB
   * - Yosys and ``cell_udp.py``, primitive form of one unit
     - about 1 to 3 minutes a unit, 1 to 2 GB
   * - Verilator, testbench with ``bv_disp`` gates (63,633 gates, 3,934 flops)
     - Verilator 94 s and 0.79 GB, 7.5 minutes for the whole ``make`` run
   * - Verilator, testbench with ``bv_vrf`` gates (552,578 gates, 24,776 flops)
     - Verilator 415 s and 3.4 GB, 15 minutes in all
   * - Verilator, testbench with ``bv_dot`` gates (450,515 gates, 13,676 flops)
     - Verilator 296 s and 2.8 GB, 13 minutes in all
   * - Verilator, testbench with ``bv_imul`` gates (733,186 gates, 27,297 flops)
     - Verilator 566 s and 4.4 GB, then 11 minutes of C++ compile, 25 minutes in all
   * - Verilator, testbench with ``bv_fma`` gates (872,238 gates, 23,534 flops)
     - Verilator 481 s and 4.9 GB, 14 minutes in all
   * - Verilator, testbench with ``bv_seq`` gates of 0ae0df2 (578,650 gates, 13,822 flops)
     - Verilator 342 s and 3.6 GB, 11 minutes in all
   * - Verilator, testbench with ``bv_seq`` gates (535,347 gates, 13,822 flops)
     - Verilator 347 s and 3.4 GB, 12 minutes in all
   * - Verilator, testbench with ``bv_disp``, ``bv_fdiv`` and ``bv_ialu`` gates (406,592
       gates, 21,366 flops)
     - Verilator 256 s and 2.6 GB, 8.3 minutes in all
   * - Verilator, testbench with ``bv_perm`` gates (676,894 gates, 29,401 flops)
     - Verilator 519 s and 4.0 GB, 16 minutes in all
   * - Verilator, testbench with ``bv_lsu`` gates (769,937 gates, 36,986 flops)
     - Verilator 458 s and 4.5 GB, 18 minutes in all with its gate form, largest process 7.0 GB
   * - Yosys, gate form of one unit
     - 16 s and 0.46 GB (``bv_disp``) to 256 s and 7.1 GB (``bv_fma``)

The primitive form needs about 3 KB a cell to compile in Icarus, so the whole netlist
fits. A Verilator build of the whole netlist does not: the builds above grow about
linearly at about 6 KB a gate, and the ten units have about five million gates, so
the build would need about 30 GB.
