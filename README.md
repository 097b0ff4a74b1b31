# bayadere-VPU

bayadere-VPU is a four-lane RISC-V vector unit with VLEN 512 and ELEN 64 for the
application cores of a mixed-reality headset SoC. It implements a subset of RVV 1.0 with
half precision (Zvfh) and a custom four-term dot-product and 4x4 transform extension,
and sits behind a decoupled dispatch port of an RV64 core. It is written in Verilog-2005
for one clock near 400 MHz on ASAP7.

```
  core: dispatch / response / trap-ack / fence / completion     translation port (TLB)
        |                                                        ^
  +-----v-----+  probe   +--------------------------------------+-----+
  |  bv_disp  |<-------->|                bv_lsu                      |<--> AXI4 read  (256 bit, 32 IDs)
  +-----+-----+          |  probe + micro-TLB, page queue,            |<--> AXI4 write (256 bit)
        | micro-ops      |  load pipe + reorder buffer, store pipe    |
  +-----v-----+  launch  +--------------------^-----------------------+
  |  bv_seq   |------------------+            |
  |  tags,    |------> bv_ialu, bv_imul,      |
  | scoreboard|        bv_fma, bv_fdiv, bv_dot|
  |           |        bv_perm        |       |
  +-----+-----+          |       |            |
        | permissions    |       |            |
  +-----v----------------v-------v------------v------+
  |      bv_vrf: 8 banks x 8 x 256 bits, crossbars    |
  +---------------------------------------------------+
```

## Features

- RVV 1.0 vtype/vl handling (vsetvl, vsetvli, vsetivli), decode and legality checks for
  the whole instruction set, in-order responses with precise, restartable memory traps.
  The legality checks include RVV 1.0's rule against reading one register at two element
  widths (the .wv forms, narrowing shifts and clips, widening multiply-adds and
  reductions, vrgatherei16, vcompress and indexed stores). Where QEMU accepts such an
  encoding, the unit follows RVV 1.0.
- Thirty-two in-flight micro-ops with slice-granular chaining (256-bit slices), out-of-order
  completion, and a scoreboard of pending reads and writes per tag.
- bv_fma: FP16, FP32 and FP64 arithmetic, fused multiply-adds, widening forms, min/max,
  sign injection, classify, compares, merges and every conversion, all five rounding
  modes, at one 256-bit slice a cycle.
- bv_dot: vftrv4 (4x4 FP32 transform, one vertex a cycle) and vfdot4 (FP32, FP16 and BF16
  sources, FP32 results) with exact products and one rounding.
- bv_ialu: integer and fixed-point arithmetic, compares into masks, carries, widening and
  narrowing, saturation and the vxrm rounding modes, at one slice a cycle.
- bv_imul: pipelined multiply, multiply-add and vsmul at one slice a cycle, and an
  iterative divide and remainder.
- bv_fdiv: divide and square root in FP16, FP32 and FP64.
- bv_perm: slides, vrgather, vrgatherei16, vcompress, integer and FP reductions
  (ordered at one element per five-cycle adder latency; unordered sums, vfredmin and
  vfredmax through a pipelined FP adder tree and compare-select tree that take one
  source slice a cycle), mask logic, vcpop, vfirst,
  vmsbf/vmsif/vmsof, viota, vid and the scalar moves. Its micro-ops overlap, so slides,
  gathers and reductions of one kind follow each other without a gap, and vcompress with
  a gap of at most one cycle (see known issues).
- bv_lsu: unit-stride, strided, indexed (ordered and unordered) and segment loads and
  stores at every EEW (masked and unmasked), fault-only-first loads including segment
  ones, unit-stride segment loads and stores moved in blocks (loads deinterleaved one
  destination slice a cycle, stores interleaved one write beat a cycle), whole-register
  and mask accesses, a 16-entry micro-TLB, load and store pipes of 16 micro-ops each,
  block loads read on ARID 0 in bursts of up to four beats from the first beat still
  needed, ordered indexed loads pipelined on ARID 0, 32 reads in flight reordered into
  element order, 16 outstanding writes, load/store ordering by physical byte ranges, a
  fence handshake with micro-TLB flush, bus-error reporting, and a bus-side reset that
  ends every outstanding transaction as one bus error while the unit runs on.
- Build options that remove FP64, FP16/BF16 and the dot-product extension.
- Top-level stress tests of the register-file arbitration and unit overlap: random
  programs that keep every unit busy at LMUL 1 to 8 with chains between units
  (`rand_stress_1` to `rand_stress_6`, QEMU programs into which the testbench inserts
  vftrv4 and vfdot4), directed tests of shared reads, reads behind a younger writer
  in another unit, a long gather beside a vfmacc chain and translation faults under
  queued reads, and `stress_crowd`, random rounds in which every unit streams from two
  shared source groups (up to 15 read requesters in one cycle).
- Top-level corner tests (`corner_*`) of vstart and vl edges over every instruction
  class, inactive faulting elements, trap windows and resets, and coverage tests
  (`cov_*`) of misaligned accesses, reserved encodings and bus-error bursts. Any ISS
  program also runs as `slow_<name>`, with backpressure on every port.
- Top-level edge tests: the corner generator with page and access faults on the pages
  it touches, with dependent chains across vtype changes, with the quickest and with
  very slow ports, with special FP data, and with a unit reset at a random cycle
  (`edge_random_*`, `edge_reset_random*`); traps at high elements of every memory form
  (`fault_forms_long`); fault-only-first loads trimmed at every element (`edge_ff_every`);
  and destinations that share registers with a source of another EEW, as RVV 1.0
  allows (`overlap_legal`).
- Top-level tests of the bus-side reset alone in mid-traffic (`reset_bus_*`: read
  bursts, half-sent write bursts, a waiting fence, a store held behind a load, a pending
  trap or trim answer, a kept beat, requests waiting through the reset) and of the two
  resets overlapping in both orders (`reset_overlap_*`). Each checks the lost bytes
  against the interface's outcome and everything else against the reference model.
  The unit reset alone falls at every cycle offset around a read request, a write
  request and a beat of a write burst (`reset_unit_ar_sweep`, `reset_unit_aw_sweep`,
  `reset_unit_w_sweep`) and during a translation walk that the TLB answers after the
  release (`reset_unit_xlt_owed`, `reset_xlt_random`), the bus reset at every offset
  around the last read beat or the
  write response (`reset_bus_last_edge`), and each port is used in the first cycle it
  allows after each reset at the shortest pulse (`reset_first_access_*`).
- Top-level tests of the AXI response paths. Write responses and read data are held
  until 16 writes or 32 reads wait, then returned back to back (`axi_b_bunch`,
  `axi_r_bunch`). The bus-side reset falls around the last read beat or write response
  (`reset_bus_edges`), meets a held report while instructions complete and a fence is
  answered (`reset_bus_held_report`), comes twice in a row (`reset_bus_twice`) and
  meets bunched responses (`reset_bus_bunch`). Stores and loads overlap across page
  edges with faults (`page_edge_overlap`), and segment stores start at every vstart and
  restart at every segment (`seg_store_vstart`). Each completion's fflags and vxsat are
  checked against the reference model's flags for that micro-op.

The interface is specified in `doc/interface.rst`, the design in
`doc/microarchitecture.rst` and the instruction set in `doc/isa.rst` and
`doc/custom_instructions.rst`. Software sees the unit through `include/bv_vpu.h`.

## Building and testing

The test command is `make ci`, which runs `lint` and `elab`, then `test`, then
`mutants`, `formal`, `coverage` and `formal-sim` side by side. `.ci/run` installs the packages
the flow uses and runs it. Each step runs its parts side by side, up to the number of
cores the process may use (`nproc`) and the free memory at 2 GB a build (`JOB_MEM_MB`;
`TEST_JOBS` and `MUTANT_JOBS` override it): the builds of lint and elab, the test suites,
the top-level tests (all on one Verilator model) and the mutants. A model that several
suites use is built once before the suites start. Every mutant runs only the make
target and seed named in its row of `dv/mutants.tsv` and ends at its first failed
check, which is the first `ERROR` line of the testbench or a failing test. The top-level
models and the bv_fdiv testbench are compiled at `-O1`, except the top-level model's
largest C++ file (the testbench's initial process, one function of over 200,000 lines),
which is compiled unoptimized like Verilator's cold code. The other
unit testbenches are compiled at `-O0`, because their runs take seconds and the C++
compile takes minutes. Suites, top-level tests and mutant rows start longest first, and
`make ci` prints each step's wall-clock and processor time. The proofs use smtbmc with
bitwuzla. Verilator compiles through ccache, and
the mutant copies share the cache in `build/ccache`. The unit testbenches that mutant
rows run are built without Verilator's DFG pass and with one object per generated C++
file, so a mutant copy compiles only the one to a dozen files its line changes. An LSU
row takes about 30 s of processor time for its build and run, where a build of the whole
LSU testbench without the cache takes about 260 s. The LSU testbench's whole-run cycle
watchdog is 400,000 cycles. Cycle watchdogs decide hangs; the wall-clock limits
(1,200 s a top-level test, 1,800 s a mutant) only stop a stuck simulator and count as a
failure.

The mutant table has 62 rows, 27 in control logic and 35 in data, over every unit and
the shared modules of `rtl/lib` (unit `lib`, whose rows run the bv_imul testbench).
Of these, 55 run a test and 7 are proved equivalent at the ports by eqy (rows 27, 29,
47, 53, 55, 59 and 61, described in `doc/formal.rst`). Row 5 survives its test and is
waived. The twelve rows of bv_imul, bv_fdiv and `rtl/lib` (53 to 64) take 10 to 52 s
of processor time each on a test and 112 to 431 s on a proof.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build (default, no FP64, no FP16, no dot) |
| `make elab` | Yosys reads each build and checks for latches, loops, undriven and multiply driven nets, and lists every flop that one reset alone does not reset and that sees a net this reset changes asynchronously (there must be none) |
| `make test` | Unit testbenches and the top-level testbench, the latter also built for each trimmed build (`test-top-no_fp64`, `test-top-no_fp16`, `test-top-no_dot`); prints the measured figures and `test: N passed, M failed` |
| `make coverage` | After `make test-top`: RTL line and branch coverage of the top-level tests (Verilator's points, reported by lcov, testbench and checkers left out) and the test plan's cover points (`doc/test_plan.rst`, `dv/tb/bv_tb_cover.sv`) |
| `make mutants` | Runs each one-line fault of `dv/mutants.tsv` against the test and seed of its row, or proves it equivalent at the unit's ports |
| `make model` | Murphi models of the dispatch handshake and the LSU pipes (outside CI) |
| `make formal` | SymbiYosys proofs of the scoreboard and the load reorder buffer at two lanes and VLEN 128, both unbounded (k-induction; the buffer at 4 and 8 entries of four beats), then the planted faults of `formal/faults.txt`, each of which must make its own property fail; prints `formal: N passed, M failed` |
| `make formal-sim` | The same properties as concurrent SVA in Verilator on random legal traffic: the scoreboard, and the reorder buffer at 4 and at 32 entries with the buffer filled and both pointers wrapped thousands of times; prints `formal-sim: N passed, M failed` |
| `make synth`, `make pnr` | ASAP7 synthesis and place-and-route with the OpenROAD flow (outside CI) |
| `make gate` | After `make synth`: the netlist's ports against the RTL, a reset from unknown state in Icarus with every control output checked, and the top-level test `gate_all` in Verilator on the netlist, each netlist flattened into one module per unit with its cells' Liberty functions (outside CI; `GATE_UNITS` takes some units from their netlists and keeps the rest RTL, see Gate-level simulation in `doc/implementation.rst`) |
| `make synth-<unit>` | One unit (or a bv_perm submodule such as `bv_perm_red`) synthesized and timed at the slow corner before placement (outside CI) |
| `make stim` | Rebuilds the test programs' stimulus from the reference ISS |

Required tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy, ccache, lcov, Python 3 with softfloatpy
and ml-dtypes (for the table generators), gcc-riscv64-unknown-elf and qemu-user (for the
stimulus), rumur (for `make model`), Icarus Verilog (for `make gate`) and the OpenROAD flow
scripts with ASAP7 (for `make pnr`).

The requirements name Spike as the reference ISS. Spike is not available from the
package registries this project can use, so the test programs run on QEMU's RISC-V user
emulator (qemu-riscv64 with v, Zvfh, VLEN 512 and ELEN 64), the nearest ISS that is.
`scripts/iss_trace.py` turns its log into the stimulus files in `dv/tests/cases/gen/`.

## Measured results

Every figure is in clock cycles and names the target that measured it. The top-level
figures come from the top-level testbench with the unit's real AXI, translation and
dispatch traffic. A back-to-back rate is the cycle count of a stream of 2n instructions
less that of a stream of n, so that the pipeline's fill and drain cancel; the whole-stream
average is given beside it as the figure with fill. The AXI trackers pass read beats and
write responses through two registers, which adds two cycles of latency, and every memory
figure includes it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Dependent vfmacc.vv chain at LMUL 8, SEW 32 | at least 7.2 FMAs a cycle | 7.82 | `make test-top` (`perf_vfmacc`) |
| vle32/vse32 copy, aligned, latency 40 to 60, 10% R stalls | at least 28 B a cycle each way | 28.56 to 28.67 read, 28.56 to 28.68 write over seeds 1 to 4 | `make test-top` (`perf_copy`) |
| The same copy, unaligned source | at least 28 B a cycle each way | 28.72 to 29.09 read, 28.74 to 29.10 write over seeds 1 to 4 | `make test-top` (`perf_copy_unaligned`) |
| vlse32 at LMUL 8, 64-byte stride, same memory (LSU testbench) | reported, no target | 0.48 elements a cycle | `make test-lsu` (`strided_rate`) |
| vluxei32 gather of 32 elements, same memory (LSU testbench) | reported, no target | 0.23 to 0.25 elements a cycle | `make test-lsu` (`gather_rate`) |
| vlse32 at LMUL 8, 64-byte stride, same memory as the copy | reported, no target | 0.48 elements a cycle | `make test-top` (`perf_vlse32`) |
| vluxei32 gather at LMUL 8 over 64 KB, same memory as the copy | reported, no target | 0.23 elements a cycle | `make test-top` (`perf_vluxei32`) |
| vloxei32 ordered gather at LMUL 8, same memory as the copy | reported, no target | 0.23 elements a cycle (4.36 cycles an element) | `make test-top` (`perf_vloxei32`) |
| vloxei32 ordered gather of 32 elements (LSU testbench) | reported, no target | 0.23 to 0.25 elements a cycle | `make test-lsu` (`ordered_gather_rate`) |
| vlseg4e8 and vlseg2e32 at LMUL 1 and 2, same memory as the copy | reported, no target | 28.44 and 27.68 B a cycle (vlseg4e8), 17.36 and 29.05 (vlseg2e32) | `make test-top` (`perf_vlseg`) |
| vsseg4e32 at EMUL 2 (LSU testbench) | reported, no target | 0.97 to 0.98 source slices a cycle | `make test-lsu` (`segment_store_rate`) |
| vlseg4e32 at EMUL 2 (LSU testbench) | one destination slice a cycle in the drain | 0.71 to 0.76 destination slices a cycle, one memory latency included | `make test-lsu` (`segment_rate`) |
| vfredusum, vfwredusum at LMUL 8 (bv_perm testbench) | one source slice a cycle | 16 source slices read in 16 cycles at every SEW, 73 cycles from the launch handshake to completion | `make test-perm` (`fred_rate`) |
| vredsum at LMUL 8, back to back | one source slice a cycle | 1.00 at every SEW (16.0 cycles an instruction; 17.4 with fill) | `make test-top` (`perf_perm_ired`) |
| vfredusum and vfredmax at LMUL 8, back to back | one source slice a cycle | 1.00 each at every SEW (16.0 cycles an instruction; 20.1 and 17.5 with fill) | `make test-top` (`perf_perm_fred`) |
| vfredosum at LMUL 8 | one element per adder latency | 5.05, 5.10 and 5.20 cycles an element at SEW 16, 32 and 64 (five-cycle adder) | `make test-top` (`perf_perm_fredosum`) |
| vslidedown.vx and vslideup.vx at e32 LMUL 8, back to back | one destination slice a cycle | 1.00 and 1.00 (16.0 cycles an instruction; 17.19 and 17.12 with fill) | `make test-top` (`perf_perm_slide`) |
| vrgather.vv at e32 LMUL 8, back to back | one source slice a cycle | 1.00 (256.0 cycles an instruction; 258.4 with fill) | `make test-top` (`perf_perm_gather`) |
| vcompress.vm at e32 LMUL 8, back to back, sparse random mask (random bits 0 to 6 of each 32-bit word) | one source slice a cycle | 1.00 (16.0 cycles an instruction; 17.12 with fill) | `make test-top` (`perf_perm_compress`) |
| vcompress.vm at LMUL 8, back to back, other masks (n = 12) | one source slice a cycle | e32: 1.00 (16.0 cycles an instruction) with all ones and with elements 0 to 99 set, 0.94 (17.0) with every element but 0, with elements 28 to 127 and with four random masks of 74 to 100 set bits. e8: 0.94 (17.0) with all ones, with every element but 0 and with a random mask. e64: 1.00 (16.0) with a random mask of 35 set bits | `make test-top` (`perf_perm_compress`) |
| Load, vftrv4, store loop over 4,096 vertices, same memory | at least 0.85 vertices a cycle | 0.966 | `make test-top` (`vertex_loop`) |
| vfdot4 accuracy of the reference model on 100,000 random and adversarial groups | within half an ulp plus 2^-93 of the largest product | no violation | `make test-ref-fp` |
| vfdot4 accuracy of bv_dot's RTL on 100,000 random and adversarial groups | within half an ulp plus 2^-93 of the largest product, and bit for bit with the reference model | no violation; 0 of 105,000 groups (5,000 more with special operands) differ from the model | `make test-dot-accuracy` |
| vfdot4 cancellation case (2, -2, 1, 0) | exactly 1 | exactly 1 in FP32, FP16 and BF16 | `make test-top` (`dot4_cancel`) |
| Sequencer issue rate, independent stream | one micro-op a cycle | 1.000 | `make test-seq` |
| bv_fma, LMUL 8 vfmacc.vv stream in its own testbench | one slice a cycle | 0.960 (1.0 in steady state) | `make test-fma` |
| bv_dot, back-to-back vftrv4 at LMUL 8 | one vertex a cycle | 1.000 | `make test-dot` |
| bv_imul, dependent vmul.vv at e32 m8 | one slice a cycle | 1.000 | `make test-imul` |
| RTL line and branch coverage of the top-level tests | at least 90% each | lines 99.8% (6,012 of 6,025), branches 96.4% (6,136 of 6,364) | `make coverage` |
| Test plan cover points reached by the top-level tests | every point | 43 of 43 | `make coverage` |
| Dispatch handshake model | no error, no deadlock | 1,786,224 states, no error | `make model` |
| LSU pipeline model, with the write table and a fence | no error, no deadlock | 375,662 states, no error | `make model` |
| Whole default build, synthesized unit by unit and timed whole before placement, slow corner, on this release's RTL (commit 3513f52; the eight units other than bv_disp and bv_lsu synthesized from commit c87bc18, whose modules are the same) | near 400 MHz on ASAP7, with about 500 ps left for wires | 1,961,532 cells; worst data-path setup slack 256.8 ps, total negative slack 0. The 500 ps margin is missed in bv_perm, bv_lsu, bv_fma, bv_fdiv and bv_ialu (see known issues) | `make synth` |

The same `make synth` run gives each unit's cells and its worst setup slack in the
whole build, with the real connections between units.

| Unit | Cells | Worst setup slack in the whole build |
|---|---|---|
| bv_disp | 25,689 | 841.8 ps |
| bv_seq | 191,740 | 1,485.1 ps |
| bv_vrf | 224,202 | 835.5 ps |
| bv_fma | 307,856 | 421.8 ps |
| bv_ialu | 105,288 | 486.3 ps |
| bv_imul | 271,196 | 504.5 ps |
| bv_fdiv | 52,203 | 467.1 ps |
| bv_perm | 284,938 | 256.8 ps |
| bv_dot | 174,676 | 607.1 ps |
| bv_lsu | 323,725 | 266.0 ps |

Units synthesized alone and timed at the slow corner before placement, at 2.5 ns. Each
port carries a quarter-period budget. About 500 ps must be left for wires after
placement.

| Unit | Cells | Worst data-path setup slack | Make target |
|---|---|---|---|
| bv_disp | 27,486 | 898.0 ps | `make synth-bv_disp` |
| bv_seq with thirty-two tags and the default build's 8 read, 7 write and 8 completion ports and 19 read and 7 write permission ports | 205,784 | 810.2 ps (permission tag input through the lookup to `seq_rdp_ok`, both port budgets; scoreboard 1,189.2 ps, queues 1,334.5 ps or more) | `make synth-bv_seq` |
| bv_vrf, with the default build's 19 read and 7 write requesters, timed alone on the netlist of `make synth` | 223,007 | 615.4 ps (`seq_head_tag` to `vrf_rd_grant`) | `make synth` (the step of `make synth-bv_vrf`) |
| bv_ialu | 113,094 | 671.0 ps (lanes 1,114 ps or more) | `make synth-bv_ialu` |
| bv_dot | 179,845 | 705.9 ps (trees 831 ps or more) | `make synth-bv_dot` |
| bv_fdiv | 56,574 | 759.3 ps (lanes 1,453 ps or more) | `make synth-bv_fdiv` |
| bv_fma, one FP64 slot | 36,116 | 607.9 ps (operand format on the control input into the stage 1 multiplier tree rows) | `make synth-bv_fma_slot` |
| bv_imul | 273,834 | 640.3 ps (write grant through the write buffer to the write request; divider 807.6 ps, lanes 990 ps or more) | `make synth-bv_imul` |
| bv_perm, on the shared unit queue with the step registers | 298,803 | 417.2 ps (requester 0's queue read pointer through the first vcompress step's selection slice and element count into the write buffer's reservation count; integer tree 551.7 ps, queue 612.0 ps, FP trees 851.5 ps, gather stage 960.5 ps, mask unit 961.0 ps) | `make synth-bv_perm` |
| bv_perm_red (integer reduction tree), before the micro-op overlap | | 612 ps | `make synth-bv_perm_red` |
| bv_perm_mask (population count, prefix OR) | 9,715 | 924 ps (prefix OR to the mask result register 927 ps, population count 950 ps) | `make synth-bv_perm_mask` |
| bv_perm_fred (FP adder and compare-select trees), before the micro-op overlap | 98,136 | 805 ps | `make synth-bv_perm_fred` |
| bv_lsu, with the element store stage, before the sixteen-op pipes, four-beat bursts and bus-side reset of this release (not measured again) | 264,323 | 520.3 ps (probe's field address add; store pipe 568.1, load pipe 633.3, AXI trackers 682.0, page queue 730.7 ps); 588.6 ps in the same flow on the RTL before the element store stage | `make synth-bv_lsu` |

Place and route (`make pnr PNR_UNITS=bv_disp`, two threads) passes bv_disp on the RTL
of commit 466a470, which is this release's bv_disp: 28,270 cells in 3,673.3 um2, no
router violation and no unrouted net, setup slack 363.0 ps and hold slack 38.4 ps at the
slow corner, setup 1,146.8 ps and hold 8.2 ps at the fast corner. Hold is repaired to a
10 ps margin. Its detailed route took 1 h 18 min and 8.2 GB, after a first attempt was
stopped by the kernel for lack of memory beside other runs. bv_seq, with the default
build's ports, on the RTL of commit 5839238 (`make pnr PNR_UNITS=bv_seq`, two threads),
passed placement, clock tree synthesis and global route with 76,050 cells in 9,899.2 um2,
setup slack 652.8 ps and hold slack 47.3 ps at the slow corner, setup 1,076.5 ps and hold
5.0 ps at the fast corner, on global-route parasitics. Its detailed route was stopped at
30% (7,486 open violations, 15.2 GB after 14 minutes), because the machine's memory ran
out beside other work. A third run on the RTL of commit edf6c57 (the same bv_seq) at
35% core utilization instead of 45% (`make pnr-bv_seq CORE_UTILIZATION=35`, two
threads) passed global route with 76,286 cells in 9,923.4 um2, setup slack 557.0 ps
and hold slack 30.8 ps at the slow corner, setup 1,081.3 ps and hold 5.0 ps at the fast
corner. Its detailed route was stopped at 10% with no violation, when it passed the
14 GB we allowed it beside other work.

### Layout pieces

The flow routes about 30,000 cells in an hour, so every unit past about 40,000 cells is
laid out in pieces (see Layout pieces in `doc/implementation.rst`). A sub-block piece is
one sub-block built with the parameters that its unit gives it, laid out once however
often the unit repeats it. A remainder piece (`_rest`) is the unit with those sub-blocks
cut out and their pins turned into ports. `make pnr` runs every piece of `PNR_UNITS` and
prints one line for each (`scripts/pnr_check.sh`). The cells and the setup slack at the
slow corner before placement come from the flow's synthesis step (`make -C syn
synth-<piece>`) on the RTL of commit 78a25c1. The remainder rows were measured again on
the RTL of commit 50f4142, after their feedthrough ports were removed (see Layout pieces
in `doc/implementation.rst`). The bv_seq rows come from the RTL of commit 0ac9506, the
rows of bv_disp, bv_lsu_axi, bv_lsu_probe, bv_lsu_rest, bv_lsu_st_rest, bv_perm_elem and bv_perm_rest
from this release's RTL, and the other bv_lsu rows from the RTL before this release's
store-pipe change.

| Piece | Stands for (instances in the unit) | Module and parameters | Cells | Setup slack before placement (ps) | Layout |
|---|---|---|---|---|---|
| bv_disp | bv_disp (whole) | defaults | 25,689 | 841.8 | pass (see above) |
| bv_fma_slot | bv_fma, FP64 slot (4) | bv_fma_slot defaults | 36,116 | 607.9 | detailed route not finished (below) |
| bv_fma_slot32 | bv_fma, FP32 slot (4) | bv_fma_slot CW 32, HAS_D 0 | 13,084 | 815.1 | not run |
| bv_fma_slot16 | bv_fma, FP16 slot (8) | bv_fma_slot CW 16, HAS_S 0, HAS_D 0 | 4,843 | 957.4 | pass (below) |
| bv_fma_queue | bv_fma, unit queue | bv_uop_queue NREQ 3, REQ_DEPTH 6, STEP_W 5, DATA_W 129, MASK_REQ 1 | 40,373 | 668.9 | not run |
| bv_fma_wbuf | bv_fma, write buffer | bv_wr_buf DEPTH 8, STAT_W 5 | 14,887 | 783.7 | pass (below) |
| bv_fma_route | bv_fma, operand router (2) | bv_fma_route | 953 | 979.0 | pass (below) |
| bv_fma_decode | bv_fma, decoder | bv_fma_decode | 120 | 941.0 | pass (below) |
| bv_ialu_lane | bv_ialu, lane (4) | bv_ialu_lane | 10,455 | 769.3 | pass (below) |
| bv_ialu_queue | bv_ialu, unit queue | bv_uop_queue NREQ 3, REQ_DEPTH 6, STEP_W 4, DATA_W 112, MASK_REQ 1 | 40,078 | 668.9 | not run |
| bv_ialu_wbuf | bv_ialu, write buffer | bv_wr_buf DEPTH 8, STAT_W 1 | 14,713 | 692.2 | pass (below) |
| bv_ialu_route | bv_ialu, operand router (2) | bv_ialu_route | 1,967 | 829.0 | pass (below) |
| bv_ialu_decode | bv_ialu, decoder | bv_ialu_decode | 137 | 972.7 | pass (below) |
| bv_imul_quarter | bv_imul, quarter multiplier (16) | bv_imul_quarter | 7,950 | 917.9 | pass (below) |
| bv_imul_lane_rest | bv_imul, product sum and result stage (4) | bv_imul_lane without its quarters | 12,600 | 826.6 | not run |
| bv_imul_div | bv_imul, divide lane (4) | bv_imul_div | 9,925 | 375.4 | pass (below) |
| bv_imul_queue | bv_imul, unit queue | bv_uop_queue NREQ 3, REQ_DEPTH 6, STEP_W 4, DATA_W 101, MASK_REQ 1 | 39,915 | 668.9 | not run |
| bv_imul_wbuf | bv_imul, write buffer | bv_wr_buf DEPTH 12, STAT_W 1 | 21,762 | 715.4 | not run |
| bv_imul_route | bv_imul, operand router (2) | bv_imul_route | 869 | 966.4 | pass (below) |
| bv_imul_decode | bv_imul, decoder | bv_imul_decode | 219 | 898.6 | pass (below) |
| bv_fdiv_lane | bv_fdiv, lane (4) | bv_fdiv_lane | 8,783 | 1,456.7 | pass (below) |
| bv_fdiv_queue | bv_fdiv, unit queue | bv_uop_queue NREQ 2, REQ_DEPTH 2, STEP_W 5, DATA_W 103, MASK_REQ 1 | 15,560 | 691.0 | pass (below) |
| bv_fdiv_wbuf | bv_fdiv, write buffer | bv_wr_buf DEPTH 2, STAT_W 5 | 5,083 | 723.6 | pass (below) |
| bv_dot_tree | bv_dot, dot tree (4) | bv_dot_tree | 31,958 | 502.4 | not run |
| bv_dot_wb | bv_dot, result stage and write buffer | bv_dot_wb | 18,166 | 760.0 | not run |
| bv_dot_queue | bv_dot, unit queue | bv_uop_queue NREQ 2, REQ_DEPTH 6, STEP_W 5, DATA_W 27, MASK_REQ 2 | 25,980 | 679.5 | not run |
| bv_perm_fadd | bv_perm, FP64 tree adder (11) | bv_perm_fadd HAS_D 1, TAG_W 7 | 5,198 | 994.2 | pass (below) |
| bv_perm_fadd32 | bv_perm, FP32 tree adder (8) | bv_perm_fadd HAS_D 0, TAG_W 7 | 2,917 | 1,064.8 | pass (below) |
| bv_perm_red | bv_perm, integer reduction | bv_perm_red META_W 11 | 30,583 | 588.7 | not run |
| bv_perm_mask | bv_perm, mask unit | bv_perm_mask | 9,715 | 924.0 | pass (below) |
| bv_perm_compress | bv_perm, vcompress | bv_perm_compress | 19,522 | 337.1 | not run |
| bv_perm_gather_pass | bv_perm, vrgather | bv_perm_gather_pass | 32,409 | 572.2 | not run |
| bv_perm_slide | bv_perm, slides | bv_perm_slide | 10,779 | 619.7 | detailed route stopped for lack of memory (see known issues) |
| bv_perm_elem | bv_perm, element moves | bv_perm_elem, own port budgets | 6,025 | 643.3 | pass (below) |
| bv_perm_dec | bv_perm, decoder | bv_perm_dec UOP_W 330, own output budget | 1,151 | 686.0 | pass (below) |
| bv_perm_queue | bv_perm, unit queue | bv_uop_queue NREQ 3, REQ_DEPTH 6, STEP_W 1, MASK_REQ 1, DATA_W 243, RELEASE 1, PASSES 1, PASS_W 4, RUN_REQ 4 | 39,239 | 688.6 | not run |
| bv_perm_wbuf | bv_perm, write buffer | bv_wr_buf DEPTH 8, STAT_W 70, NOWR 1 | 17,802 | 737.0 | pass (below) |
| bv_vrf_column | bv_vrf, 32-bit column of every bank word and both crossbars (8) | bv_vrf_column NRD 19, NWR 7 | 21,773 | 1,397.6 | not run |
| bv_vrf_mask | bv_vrf, mask return for ten read ports (2) | bv_vrf_mask NRD 10 | 21,148 | 1,242.7 | not run |
| bv_fma_lane_rest | bv_fma, lane glue (4) | bv_fma_lane without its slots | 1,153 | 1,063.2 | pass (below) |
| bv_fma_rest | bv_fma, top level | bv_fma without lanes, queue, write buffer, routers, decoder | 20,113 | 609.5 | not run |
| bv_ialu_rest | bv_ialu, top level | bv_ialu without lanes, queue, write buffer, routers, decoder | 12,485 | 642.1 | not run |
| bv_imul_rest | bv_imul, top level | bv_imul without lanes, dividers, queue, write buffer, routers, decoder | 7,675 | 724.0 | detailed route stopped for lack of memory (see known issues) |
| bv_fdiv_rest | bv_fdiv, top level | bv_fdiv without lanes, queue, write buffer | 2,697 | 630.9 | pass (below) |
| bv_dot_rest | bv_dot, top level and matrix latch | bv_dot without trees, result stage, queue | 9,991 | 751.1 | pass (below) |
| bv_perm_fred_rest | bv_perm, FP tree control | bv_perm_fred META_W 11 without adders | 18,767 | 798.6 | not run |
| bv_perm_rest | bv_perm, top level | bv_perm without its sub-block pieces | 28,832 | 620.0 | not run |
| bv_vrf_rest | bv_vrf, arbitration and request fields | bv_vrf NRD 19, NWR 7 without columns and mask groups | 8,272 | 638.8 | pass (below) |
| bv_seq_queue | bv_seq, ALU and memory queue (2) | bv_seq_queue DEPTH 8, WIDTH 335 | 12,844 | 1,462.1 | not run |
| bv_seq_perm_rd | bv_seq, read permission array of a scoreboard half with its 19 lookups (2) | bv_seq_perm TAGS 32, TAG_W 5, SLICES 32, PORTS 19 | 32,730 | 907.8 | not run |
| bv_seq_perm_wr | bv_seq, write permission array of a scoreboard half with its 7 lookups (2) | bv_seq_perm TAGS 32, TAG_W 5, SLICES 32, PORTS 7 | 13,622 | 908.8 | not run |
| bv_seq_older | bv_seq, older-tag scan of a scoreboard half (4) | bv_seq_older TAGS 32, TAG_W 5, SLICES 32, 17% utilization | 5,461 | 614.0 | not run at 17% (stopped at pin placement at 45%) |
| bv_seq_sb_rest | bv_seq, scoreboard half (2) | bv_seq_sb TAGS 32, LANES 4, VLEN 256, NRDB 8, NWRB 7, NCMP 8, NRDP 19, NWRP 7 without older-tag scans and permission arrays | 24,044 | 1,388.6 | not run |
| bv_seq_rest | bv_seq, tag pool, flags and launch | bv_seq NRDB 8, NWRB 7, NCMP 8, NRDP 19, NWRP 7 without scoreboard halves and queues, 12% utilization | 5,664 | 1,015.0 | pass (below) |
| bv_lsu_probe | bv_lsu, probe and micro-TLB | bv_lsu_probe UOP_W 330, TAG_W 5 | 23,098 | 605.3 | detailed route stopped for lack of memory (see known issues) |
| bv_lsu_ld_drain | bv_lsu, load drain | bv_lsu_ld_drain TAG_W 5 | 53,345 | 112.6 | not run, too large (see known issues) |
| bv_lsu_lrb | bv_lsu, load reorder buffer with its macros | bv_lsu_lrb LANES 4, ENTRIES 32, BEATS 4, ADDR_W 56 | 15,207 | 649.5 | not run |
| bv_lsu_ld_rest | bv_lsu, load pipe | bv_lsu_ld UOP_W 330, TAG_W 5 without drain and reorder buffer | 84,627 | 144.5 | not run, too large (see known issues) |
| bv_lsu_st_seg | bv_lsu, segment store interleaver | bv_lsu_st_seg | 39,484 | 897.0 | not run |
| bv_lsu_st_rest | bv_lsu, store pipe | bv_lsu_st UOP_W 330, TAG_W 5 without interleaver | 91,707 | 75.3 | not run, too large (see known issues) |
| bv_lsu_axi | bv_lsu, AXI trackers | bv_lsu_axi, own hold buffer cap | 5,966 | 1,065.2 | pass (below) |
| bv_lsu_rest | bv_lsu, page queue, launch order, bus errors, fence | bv_lsu TAG_W 5 without probe, pipes and trackers | 2,089 | 1,081.1 | pass (below) |

bv_fdiv_lane passes `make -C syn pnr-bv_fdiv_lane` (two threads) on the RTL of
commit 78a25c1: 8,612 cells in 1,111.1 um2, no router violation and no unrouted net,
setup slack 1,073.5 ps and hold slack 37.9 ps at the slow corner, setup 1,602.4 ps and
hold 3.7 ps at the fast corner, every total negative slack zero. Its detailed route
took 2 h 5 min of wall time on the loaded machine and peaked at 3.0 GB. bv_fma_slot (`make
pnr PNR_UNITS=bv_fma_slot`, two threads, same RTL) was still in its third detailed-route
iteration after 3 h 40 min and 9.9 GB, with 9,951 violations after the first iteration
and 1,747 after the second, and was stopped unfinished. After
global routing, on global-route parasitics, it had 37,677 cells in 4,572.9 um2, setup
slack 173.1 ps and hold slack 25.8 ps at the slow corner, setup 1,027.3 ps and hold
6.2 ps at the fast corner.

Twenty-seven more pieces pass `make -C syn pnr-<piece>` (two or three threads each, beside
synthesis runs and tests). The first eight are on the RTL of commit ba31c73 or, for
bv_perm_dec and bv_ialu_route, 87e9595. bv_fma_lane_rest, bv_fdiv_rest and bv_perm_fadd
are on the RTL of commit 0ae0df2, bv_fma_slot16 on 5bccaac, bv_perm_elem on 7f14356
(after its element step was given one-hot selects, see below) and bv_perm_fadd32 on
e2d84a0. bv_lsu_axi, with a hold buffer cap of its own (see known issues), and
bv_lsu_rest are on the RTL of commit 0facdce, which has this release's two response
stages and reset. bv_fdiv_wbuf, bv_imul_quarter, bv_seq_rest, bv_vrf_rest, bv_perm_mask,
bv_ialu_lane, bv_fdiv_queue, bv_ialu_wbuf, bv_fma_wbuf, bv_dot_rest and bv_perm_wbuf
were laid out for the first time in this release, on the RTL of commit c87bc18. The
detailed routes of this release's runs took 4 to 45 minutes and 2.3 to 5.7 GB.
None of these modules changed after those commits. Every one has no router violation,
no unrouted net and a zero total negative slack at both corners. bv_imul_div, which
keeps only 375.4 ps before placement, keeps 102.7 ps with the wires in, so it is left
as it is. Its detailed route took 1 h 43 min and 3.4 GB. Hold is repaired to a 10 ps
margin for bv_perm_fadd32, bv_fma_slot16, bv_lsu_axi and the pieces first laid out in
this release. The others were repaired to 5 ps and were not run again.

| Piece | Cells | Area (um2) | Slow corner setup / hold (ps) | Fast corner setup / hold (ps) |
|---|---|---|---|---|
| bv_fma_decode | 145 | 12.9 | 884.8 / 107.5 | 1,054.6 / 78.3 |
| bv_ialu_decode | 141 | 12.8 | 871.9 / 50.0 | 1,052.3 / 50.0 |
| bv_imul_decode | 331 | 31.5 | 794.2 / 100.7 | 1,006.9 / 74.6 |
| bv_fma_route | 1,441 | 131.0 | 628.5 / 117.1 | 930.8 / 83.3 |
| bv_imul_route | 1,287 | 119.4 | 596.3 / 114.2 | 907.8 / 82.1 |
| bv_imul_div | 9,527 | 1,111.4 | 102.7 / 61.4 | 989.2 / 4.4 |
| bv_perm_dec | 1,301 | 120.0 | 500.4 / 50.0 | 1,147.9 / 50.0 |
| bv_ialu_route | 2,271 | 227.0 | 462.7 / 116.8 | 840.1 / 83.1 |
| bv_fma_lane_rest | 1,436 | 102.7 | 699.5 / 18.3 | 957.4 / 6.7 |
| bv_fdiv_rest | 3,961 | 365.4 | 326.8 / 37.0 | 777.6 / 3.5 |
| bv_perm_fadd | 5,360 | 706.8 | 722.7 / 14.1 | 1,325.7 / 3.4 |
| bv_perm_elem | 6,949 | 741.2 | 249.4 / 169.6 | 1,124.0 / 108.6 |
| bv_perm_fadd32 | 3,177 | 416.9 | 837.7 / 31.9 | 1,383.4 / 4.4 |
| bv_lsu_axi | 8,225 | 1,128.6 | 949.9 / 25.1 | 1,082.4 / 8.0 |
| bv_fma_slot16 | 5,012 | 631.4 | 767.2 / 19.4 | 1,343.1 / 6.7 |
| bv_fdiv_wbuf | 4,518 | 577.7 | 771.4 / 32.8 | 1,002.4 / 9.5 |
| bv_imul_quarter | 8,077 | 1,034.7 | 719.7 / 58.5 | 1,306.5 / 8.6 |
| bv_seq_rest | 4,217 | 496.0 | 830.7 / 50.0 | 1,035.3 / 7.7 |
| bv_vrf_rest | 9,133 | 1,026.4 | 200.6 / 17.1 | 708.9 / 9.6 |
| bv_perm_mask | 10,900 | 1,153.2 | 417.8 / 43.2 | 1,161.3 / 8.9 |
| bv_ialu_lane | 9,942 | 1,075.9 | 418.5 / 25.4 | 1,173.4 / 8.8 |
| bv_fdiv_queue | 15,135 | 1,895.1 | 739.5 / 27.1 | 986.3 / 6.9 |
| bv_ialu_wbuf | 15,427 | 2,067.1 | 695.2 / 36.2 | 1,016.6 / 6.0 |
| bv_fma_wbuf | 15,648 | 2,098.7 | 799.0 / 33.5 | 1,048.9 / 7.4 |
| bv_dot_rest | 13,134 | 1,772.1 | 572.4 / 28.5 | 903.7 / 10.2 |
| bv_perm_wbuf | 19,518 | 2,612.6 | 711.8 / 36.7 | 1,042.0 / 4.2 |
| bv_lsu_rest | 9,633 | 1,290.8 | 977.5 / 18.4 | 1,107.1 / 6.5 |

bv_perm_elem and bv_perm_dec sit between registers of bv_perm and get port budgets of
their own in `syn/bv.sdc` (400 ps in and 150 ps out, and 625 ps in and 150 ps out), taken
from `make synth-bv_perm`. With quarter-period budgets they missed by 162.4 ps and kept
16.4 ps. With its own budgets bv_perm_elem still missed setup by 37.0 ps after routing
(from `sew` through the element move). bv_perm now keeps the element step's word and
shift selects and the one-hot SEW as registers beside the step, so the move is a 16-way
AND-OR and an 8-way shift from registers (6,025 cells and 643.3 ps before placement,
where it had 12,461 and 537.6). bv_perm_fadd32 first missed the fast corner's removal
check of `rst_n` by 0.2 ps. Hold repair does act on removal checks, but it works on
global-route estimates, and the extracted wires took up to 5.6 ps from the minimum paths,
more than the 5 ps margin, so the margin is now 10 ps (`HOLD_SLACK_MARGIN`).

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with its
reason. The failing tests are also listed in `dv/known_failures.txt`, which `make test`
reads.

- Strided and indexed segment loads write their destination slices once per element.
- The bus-side reset tests (`top/reset_bus_*`, `top/reset_overlap_*`) see only what
  reached the AXI ports. A write that the unit's AXI queues held but had not presented
  when `axi_rst_n` fell, or took in the two cycles after, is lost by the specification,
  so the tests let the first two blocks of the stores that had sent nothing three cycles
  after the reset be either lost whole or sent whole, and a unit that dropped one of
  them wrongly would pass (`top/reset_bus_store_held`, whose
  store may not be issued yet, allows no such loss).
- The bus inputs change with `axi_rst_n` in the two cycles before the trackers'
  synchronized reset asserts. Read beats and write responses pass through two registers,
  so what the first catches there is cleared before the pipes see it, but the queue
  counts and the read and write counts sample the bus handshakes directly, and the
  pipes see the readies and the idle flag formed from them one edge later. Either value
  of each is an outcome that the interface allows, but a count that goes metastable has
  one clock period to resolve, not a second flop. If `axi_rst_n` falls within the setup
  window of an edge, the synchronizer can take it one edge late, and a beat that the
  first register catches at that edge, when R or B changes in the same window, reaches
  the pipes. Simulation cannot show either.
- The random ISS stress programs reach only 5 to 8 read requesters of the register file
  in one cycle, because in-order launch and their dependent chains keep units waiting.
  The directed `stress_crowd` reaches 14 or 15 and `stress_shared_read` 12. Every
  top-level test checks the register file's grants cycle by cycle against the
  oldest-first rule (`dv/tb/bv_tb_arb_chk.sv`), so a fault that only changes the grant
  order fails the test. It also asserts the interface specification's bounds on how
  long a request may wait (37 cycles per tag for a read, 64 for a write) and that a
  refused read request is held until granted.
- Row 5 of the mutant table survives and is waived as equivalent at the ports, with the
  reason in the table, and has no proof (its port does differ in and just after reset).
  Row 9 left the table because the register-file grant change removed its line, and row
  46 because it does not build (a zero-width replication). Rows 27, 29, 47, 53, 55, 59
  and 61 are proved equivalent at the ports by eqy in `make mutants`, with every
  register that has no reset starting at zero in both copies, so a difference that
  needs other power-up contents would be missed. Four of the twelve rows drawn for
  bv_imul, bv_fdiv and `rtl/lib` change nothing at the ports and needed such a proof. Run
  one at a time on a cache that `make test` had filled (`python3 scripts/mutants.py run ID`),
  the LSU rows took 30 to 35 s of processor time each, except row 19 (60 s) and row 20
  (219 s, because its width change alters the model header and the whole testbench is
  compiled again). bv_perm row 33 took 41 s, and the proof of row 55 took 480 s, nearly
  all of it in one SAT run over the merged partition.
- The whole build misses the 500 ps kept for wires before placement. `make synth` on
  this release's RTL keeps 256.8 ps on its worst data path (37.6 ps on the RTL of commit
  ba31c73, where the store pipe's register-file read request reached bv_vrf at 1,642 ps;
  that request now leaves from registers). The worst path is inside bv_perm, from the
  front end's `pre_hi` register into the write buffer's reservation count (256.8 ps;
  bv_perm alone kept 391.8 ps in `make synth-bv_perm` on the RTL of commit ba31c73, so the split or
  the element step's selects may have cost up to 135 ps). bv_lsu's worst path (266.0 ps)
  starts in bv_fma's write buffer (`wb_rd`) and ends at the reorder buffer's head
  pointer, and bv_fma (421.8 ps), bv_fdiv (467.1 ps) and bv_ialu (486.3 ps) are limited
  by paths from one unit queue's `busy` flag into another unit's read-broadcast pending
  bits (`rdb_pend`), across bv_vrf. These cross-unit paths need a register stage on the
  read broadcast or the write grant, which has not been made. Synthesis took 4 to 83 minutes a unit, and the whole
  build has been synthesized three times, so the misses stand at these figures.
- `gate_all` has not run on the whole netlist, whose Verilator build would need about
  30 GB. `make gate-test` (seeds 1 and 2) passes with this release's `bv_disp` and
  `bv_lsu` netlists in one build and the rest of the design as RTL. The other eight
  units' netlists passed it in earlier releases, with the RTL of those releases around
  them, and their modules have not changed since (see Gate-level results in
  `doc/implementation.rst`). The reset check from unknown state (`make gate-reset`)
  passes on this release's whole netlist (1,961,532 cells). It failed on the previous
  release's, with `bv_idle` unknown after reset, and that cause was not found. The
  cycle count of `gate_all` changes with Verilator's random seed, so it is not compared
  between builds.
- Back-to-back vcompress misses one source slice a cycle for some selection masks: at
  LMUL 8 it takes 17.0 cycles an instruction instead of 16.0 (`make test-top`,
  `perf_perm_compress`, see Measured results). When the last source slice fills a
  destination slice and leaves a remainder, the remainder waits in its register and
  the next micro-op's first step waits for it. A selection mask of two slices (SEW 8 at
  LMUL 8 with vl above 256) takes a preload cycle of its own. The two costs overlap.
- The port check that no read and write of the same bytes are outstanding together
  works on whole beats, so only `axi_b_bunch` and `axi_r_bunch` use it. Elsewhere the
  order is checked through the data. No test has seen the unit refuse a read beat or a
  write response (it never lowered `axi_rready` or `axi_bready` outside reset, even with
  32 reads or 16 writes outstanding).
- After a fault-only-first load is trimmed, an injected region fault may go unmet
  because vl changed, and the ISS fault tests then only note it. The flag check per
  completion and the flags expected after a unit reset rely on the sequencer's in-order
  completion reports, as the write check does.
- The figures before placement have no buffer tree on high-fanout nets. The paths from
  the reset synchronizers are reported on their own line of `make synth` and left out of
  its figure, because they are timed after placement.
- `make pnr` does not pass. It lists 62 pieces (see Layout pieces above), and 29 pass:
  bv_disp, bv_fdiv_lane, the three decoders of bv_fma, bv_ialu and bv_imul, the operand
  routers of bv_fma, bv_ialu and bv_imul, bv_imul_div, bv_perm_dec, bv_fma_lane_rest,
  bv_fdiv_rest, bv_perm_fadd, bv_perm_fadd32, bv_perm_elem, bv_lsu_axi, bv_fma_slot16,
  bv_fdiv_wbuf, bv_imul_quarter, bv_seq_rest, bv_vrf_rest, bv_perm_mask, bv_ialu_lane,
  bv_fdiv_queue, bv_ialu_wbuf, bv_fma_wbuf, bv_dot_rest, bv_perm_wbuf and bv_lsu_rest.
  bv_fma_slot did not finish detailed
  route in its one attempt. bv_perm_compress (337.1 ps before placement, 61.4 ps at
  the slow corner after global route, 17,203 violations after the first detailed-route
  iteration) was stopped by the kernel for lack of memory (7.6 GB) in detailed route
  after 3 h 40 min, beside a whole-build timing run, and was not run again. Three
  pieces were stopped by the kernel for lack of memory in their first detailed-route
  iteration, beside the CI run and synthesis, and have not been run again. After global
  route they had, at the slow corner: bv_imul_rest (5% utilization, so a large die for
  its 12,012 cells, 9.0 GB when stopped) 590.2 ps of setup and 32.3 ps of hold slack,
  bv_perm_slide 156.1 ps and 143.4 ps, and bv_lsu_probe (this release's RTL) 291.3 ps
  and 33.3 ps. bv_seq_older stopped at pin placement at 45% utilization and has not
  been run at its own 17%. The other pieces have not been run: one of
  30,000 to 40,000 cells needs 9 to 12 GB in detailed route, so the whole list needs
  more than a day of this machine. The layout has had
  its two attempts for this release and stands at these figures. bv_seq whole passed
  global route with positive setup and hold slack at both corners in three runs, but
  its detailed route needed more than 14 GB each time and was stopped.
- Every register with a load enable holds its value through a multiplexer loop (ASAP7
  has no enable flop), and that loop meets hold by only 1 to 2 ps at the fast corner
  before repair, because the 50 ps clock uncertainty also applies to hold. A piece made
  mostly of such registers can need more hold buffers than the flow's cap of 20% of its
  instances. bv_lsu_axi needed 1,259 and gets its own cap of 30% (`syn/hold_buffers.tcl`,
  which wraps the flow's repair procedure, see Hold buffers in `doc/implementation.rst`).
  The other pieces have not been checked for this. A smaller hold uncertainty would
  change every piece's sign-off and was not made.
- bv_lsu_st_rest, the store pipe without its interleaver, has 91,707 cells (`make -C syn
  synth-bv_lsu_st_rest`), 8,692 of them in the data reader `bv_lsu_st_rd`, so it needs
  more sub-modules before it can be laid out. Its worst setup slack before placement,
  75.3 ps, runs from the page slot input `st_slot_entry` to `st_dist_hi` and carries both
  port budgets. The element-store pointer to `st_dist_lo` keeps 193.7 ps and the launch
  fields into `op_end_q` keep 440.8 ps, both below the 500 ps kept for wires. No piece
  of bv_lsu has been placed.
- bv_lsu_ld_rest, the load pipe without its drain and reorder buffer, has 84,627 cells
  (`make -C syn synth-bv_lsu_ld_rest`), twice the 40,000 that a piece should keep to, and
  bv_lsu_ld_drain has 53,345. A split of both into an op table, store compares and
  segment bit planes (pieces of 5,044 to 33,227 cells, same behaviour in every test) was
  tried and taken out. In the whole build it put the address generator's op pointer
  (`ag_e`), through the op table, the write-table compares and a chain of OR gates, into
  the drain's mask descriptor queue at 3,364 ps, 933.8 ps past the clock, where the
  single module had kept positive slack. Laying the load side out needs a cut that keeps
  that path inside one module.
- The remainder pieces are bound by their pins, not their cells. With the feedthrough
  ports removed, bv_vrf_rest still has 2,278 port bits for 955 um2 of cells, and at the
  default 45% utilization its die edge holds 2,002 pins. All remainders but bv_dot_rest,
  bv_perm_fred_rest and bv_seq_sb_rest are short in the same way, so `syn/config.mk` gives
  them utilizations from 4% (bv_perm_rest) to 28% (bv_vrf_rest), 12% for bv_seq_rest.
  Of these only bv_fma_lane_rest (7%) and bv_fdiv_rest (10%) have been placed, and both
  pass.
- A remainder output that repeats another output driven by logic keeps its port. In
  bv_vrf_rest the seven extra copies of the bank and read fields sent to the columns
  are 1,316 of its 2,278 port bits.
- The pieces are checked one by one. A path that crosses from one piece into another is
  checked on each side against the quarter-period port budget, and as a whole only
  before placement (`make synth`). The ports that a remainder piece gets for the pins of
  its removed sub-blocks carry the same budgets. Pieces without registers (operand
  routers and decoders) are timed against a virtual clock, so an input-to-output path
  gets 1,200 ps unless the piece has its own budget. bv_perm_elem and bv_perm_dec have
  budgets taken from `make synth-bv_perm` on the RTL before the decoder change, and
  bv_perm has not been synthesized whole since that change.
- `make ci` misses its half-hour aim on two cores. A fresh-clone `.ci/run` of the
  previous release's tree before its layout, LSU, gate and test changes were merged,
  with an empty HOME and an empty compiler cache, pinned to two cores (`taskset -c 0,1`, so `nproc` is 2) of the
  shared machine while other jobs kept 20 to 37 processes runnable on its eight cores, took 95 minutes of wall time and 134.5 minutes
  of processor time. Lint and elab took 9.7 minutes (9.2 of processor time), test 51.6
  (60.4), and mutants, formal, coverage and formal-sim 33.6 (64.9, of which the mutants
  took 40.1, formal 17.4, formal-sim 6.6 and coverage 0.9). The other jobs stretch the
  wall time, so the processor time is the better guide. The largest parts of test were
  the default top-level suite (its model build and 273 tests, 21.9 minutes of processor
  time, of which the build with coverage takes about 7), the three trimmed top-level
  suites (5.6 to 5.8 minutes each) and the LSU testbench (6.3 minutes). In formal the
  32 scoreboard slices take 18 to 25 s each and the wrap fault 181 s, and in formal-sim
  the scoreboard run at 32 tags takes 316 s. The eqy proofs are the largest mutant rows.
- A fresh-clone `.ci/run` of this release's RTL and tests (commit b923109, empty HOME,
  empty compiler cache) on all eight cores of the shared machine, beside synthesis,
  layout and gate-level runs, passed in 22.8 minutes of wall time and 106 minutes of
  processor time (lint and elab 5.5, test 46.4, mutants, formal, coverage and
  formal-sim 54.2). On two cores that processor time alone is about 53 minutes, so the
  half-hour aim is missed there.
- In the two-core run mutant row 55 had no verdict, so `make ci` failed: the kernel stopped its
  eqy SAT run for lack of memory (3.4 GB resident) while other jobs filled the machine.
  Run alone, the row is proved in 480 s of processor time. `make mutants` sizes its
  parallel rows at 2 GB each (`JOB_MEM_MB`), which this proof exceeds.
- The scoreboard is proved at 16 tags (the `TAGS` parameter of `bv_seq_sb`), not at the
  product's 32. At 32 tags a slice takes about 140 s of processor time instead of 12 s,
  so the 32 slices need about 75 minutes, and the wrap fault needs a BMC depth of 38,
  which did not finish in 40 minutes. Slices 0 to 13 were proved at 32 tags by hand. The
  scoreboard's logic is the same for every tag count, and `make formal-sim` runs the
  same properties at 32 tags.
- The load reorder buffer is proved at 4 and 8 entries of four beats, not at the
  product's 32 entries with its macro RAM, which run only in `make formal-sim`. The
  proof assumes that read beats come in order within a burst and never for a null
  entry or past a burst's end, and that a bus reset meets no read beat or read
  allocation in its cycle.
- The tag ports of the LSU modules still take their width from a module parameter
  (`TAG_W`, set from `BV_TAG_W` by `bv_top` and the LSU testbench), although their port
  declarations now follow the shared include files. Inside the LSU modules, local
  arithmetic (byte offsets within an op, beat numbers, probe counters) keeps literal
  widths, and the generic `bv_lsu_lrb` and `bv_lsu_fifo` keep their parameter-width
  port lists with the two-bit AXI response of `bv_lsu_lrb` written as a literal.
- Several files are longer than the about 600 lines of logic past which the
  requirements split a file: `bv_top.v` (820 lines of logic, nearly all of it unit
  instances connected by name), `bv_lsu_st.v` (726, after its data reader moved into
  `bv_lsu_st_rd.v`), `bv_lsu_ld.v` (725), `bv_perm_fred.v` (691), `bv_lsu_probe.v` (681),
  `bv_lsu.v` (659) and `bv_fma.v` (654). bv_perm was split into six modules this release
  (599 lines of logic left in `bv_perm.v`).
- bv_perm's split was checked by every perm and top-level perm test with identical cycle
  counts, and by eqy up to induction length 2 with its base cases proven (the run was
  stopped at 5.5 GB). bv_seq's new permission blocks were proved equivalent to the old
  sequencer with Yosys (`equiv_simple` and `equiv_induct` over 107,002 points), because
  eqy's per-bit partitions (over 10,900) did not finish.
- The LSU order model takes 116 s on a quiet machine and 272 s at a load average of
  30, near the 300 s limit of `make model`.
- The top-level testbench matches each register-file write to its micro-op by tag and
  completion count, which relies on the in-order completion report of the sequencer.
  If that order changed, the check would report errors rather than hide them.
- The unordered FP reductions follow the tree of `doc/custom_instructions.rst`; QEMU
  adds in element order, so ISS programs avoid order-sensitive vfredusum data, and
  `top/perm_fred_e16`, `perm_fred_e32`, `perm_fred_e64` and `perm_fred_hand` check
  order-sensitive sums against the reference model's tree.
- In bv_ialu's own testbench no other unit writes v0, so moving its v0 read broadcast to
  the first data slice is not caught there.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, shared include files in `rtl/include`, per-build file lists `rtl/bv_top_*.f` |
| `dv/` | Unit testbenches, the top-level testbench (`dv/tb`), the reference model (`dv/ref`), test inputs (`dv/tests/cases`) |
| `doc/` | Specification and design documents (reStructuredText) |
| `model/` | Murphi models |
| `formal/` | SymbiYosys proofs |
| `syn/` | OpenROAD flow configuration and constraints |
| `include/` | Register header for software |
| `scripts/` | Stimulus, table and mutant scripts |
