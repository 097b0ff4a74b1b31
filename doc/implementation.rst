Implementation
==============

The vector unit is taken to layout on ASAP7 with the stock OpenROAD flow scripts. We
place and route it unit by unit, because the whole unit is well past the size that the
flow routes in an hour. Every unit is built from the same configuration
(``syn/config.mk``) and the same constraints (``syn/bv.sdc``), and ``DESIGN_NAME``
selects the unit. The whole default build is synthesized and timed before placement.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - What it runs
   * - ``make pnr``
     - Each unit of ``PNR_UNITS`` (``bv_vrf bv_seq bv_fma bv_disp bv_lsu``) in turn,
       then ``scripts/pnr_check.sh`` over all of them.
   * - ``make -C syn pnr-bv_seq``
     - One unit and its check.
   * - ``make synth``
     - Synthesis of ``bv_top`` from ``rtl/bv_top_default.f`` at 2.5 ns, timed at the
       slow corner before placement. It prints the worst setup slack and the total
       negative slack of the data paths, the cell count and worst setup slack of each
       unit, and the 20 worst paths with their start and end points.
   * - ``make synth-bv_disp``
     - Synthesis of one unit (here ``bv_disp``) from its own folder, timed and reported
       as ``make synth`` does, on the synthesized netlist. ``bv_vrf`` is built with the
       19 read and 7 write requesters of the default build.

The results go to ``build/orfs`` (``WORK`` overrides it), under ``results``,
``reports`` and ``logs`` of ``asap7/<unit>/base``. A unit normally runs to the
``finish`` step. A unit whose ``PNR_STAGE_<unit>`` is ``grt`` stops after global
routing, and its check then fails with "stopped after global route".

``scripts/pnr_check.sh`` prints one line per unit with the cell count, the standard-cell
area, the worst slack and the total negative slack for setup and hold at both corners, the
router violations and the nets left without wires. It exits non-zero when any slack or
total is negative, when the router leaves a violation or an unrouted net, or when a report
it reads is missing or cannot be parsed. Its figures come from ``6_bv_summary.rpt``,
which ``syn/corner_report.tcl`` writes after the final report, and from the last
violation count in ``5_2_route.log``.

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
     - Leaves room for hold buffers and for the router on the wide datapaths.
   * - ``NUM_CORES = 4``
     - The flow shares the machine with simulation.

A unit reads every ``.v`` file in its own folder (``rtl/seq`` for ``bv_seq``) and in
``rtl/lib``. The top level reads the ``.v`` lines of ``rtl/bv_top_default.f``, or of the
file given as ``BV_FILELIST``.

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
     - These pins drive only the reset synchronizers, which assert asynchronously and
       release through two registers. The synchronized resets are timed as usual.

There is no other exception in the constraints. The report that ``syn/synth_timing.tcl``
writes after synthesis (``1_bv_synth_timing.rpt``, for ``make synth`` and for every unit
of ``make pnr``) leaves out the recovery and removal checks of the asynchronous resets,
because the reset nets have no buffer tree before placement and those checks would fail
by tens of nanoseconds. They are timed from placement on, like everything else.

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
   * - ``bv_top``
     - 33aea17
     - ``make synth``
     - 622,180
     - 81,270
     - -52,031.7

The register file, the FMA unit and the LSU are each well past the 30,000 cells that the
flow routes in about an hour, so none of them has been routed. The register file is
built from flip-flops (64 slices of 256 bits in eight banks of 2,048 bits), which is
most of its area. The FMA's closest path before placement is the first multiplier stage
(``ctl_s0`` into ``u_mul/pp_hh_s1``, about 45 cells deep), which has only 301 ps left
for wires.

In the whole build the units have these cell counts: ``bv_fma`` 309,855, ``bv_vrf``
135,937, ``bv_lsu`` 94,130 (with four ``fakeregfile_128x64`` macros), ``bv_seq`` 55,503
and ``bv_disp`` 25,900. That run timed the register data pins as returned by
``all_registers -data_pins``, which include the asynchronous reset pins, so its -52 ns
was the recovery check of the synchronized core reset, whose second stage drives 7,518
reset pins through one inverter before placement. The report now leaves the recovery
and removal checks out (see Constraints).

``make synth`` has not completed on the current RTL. On this machine, shared with other
jobs, one run was killed by the out-of-memory killer after 53 minutes in Yosys, and a
second was stopped after 50 minutes while still in technology mapping, so the table
above keeps the last completed whole-build figure.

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
