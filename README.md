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
- Sixteen in-flight micro-ops with slice-granular chaining (256-bit slices), out-of-order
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
  gathers, vcompress and reductions of one kind follow each other without a gap.
- bv_lsu: unit-stride, strided, indexed (ordered and unordered) and segment loads and
  stores at every EEW (masked and unmasked), fault-only-first loads including segment
  ones, unit-stride segment loads and stores moved in blocks (loads deinterleaved one
  destination slice a cycle, stores interleaved one write beat a cycle), ordered indexed loads pipelined on ARID 0, whole-register and mask accesses, a 16-entry micro-TLB, 32 reads in flight
  reordered into element order, 16 outstanding writes, load/store ordering by physical
  byte ranges, a fence handshake with micro-TLB flush, and bus-error reporting.
- Build options that remove FP64, FP16/BF16 and the dot-product extension.

The interface is specified in `doc/interface.rst`, the design in
`doc/microarchitecture.rst` and the instruction set in `doc/isa.rst` and
`doc/custom_instructions.rst`. Software sees the unit through `include/bv_vpu.h`.

## Building and testing

The test command is `make ci`, which runs `lint` and `elab`, then `test`, then
`coverage`, `formal` and `formal-sim`, then `mutants`. `.ci/run` installs the packages
the flow uses and runs it. Each step runs its parts side by side, up to the number of
cores the process may use (`nproc`) and the free memory at 2 GB a build (`JOB_MEM_MB`;
`TEST_JOBS` and `MUTANT_JOBS` override it): the builds of lint and elab, the test suites,
the top-level tests (all on one Verilator model) and the mutants. A model that several
suites use is built once before the suites start. Every mutant runs only the make
target and seed named in its row of `dv/mutants.tsv` and ends at its first failing
test. Unit and top-level models are compiled at `-O0`, because their runs take seconds
and the C++ compile of the model takes minutes. Verilator compiles through ccache, and
the mutant copies share the cache in `build/ccache`, so a mutant recompiles only what
its line changes. The LSU testbench's whole-run cycle watchdog is
400,000 cycles. Cycle watchdogs decide hangs; the wall-clock limits
(1,200 s a top-level test, 1,800 s a mutant) only stop a stuck simulator and count as a
failure.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build (default, no FP64, no FP16, no dot) |
| `make elab` | Yosys reads each build and checks for latches, loops, undriven and multiply driven nets |
| `make test` | Unit testbenches and the top-level testbench, the latter also built for each trimmed build (`test-top-no_fp64`, `test-top-no_fp16`, `test-top-no_dot`); prints the measured figures and `test: N passed, M failed` |
| `make coverage` | After `make test-top`: RTL line and branch coverage of the top-level tests (Verilator's points, reported by lcov, testbench and checkers left out) and the test plan's cover points (`doc/test_plan.rst`, `dv/tb/bv_tb_cover.sv`) |
| `make mutants` | Runs each one-line fault of `dv/mutants.tsv` against the test and seed of its row, or proves it equivalent at the unit's ports |
| `make model` | Murphi models of the dispatch handshake and the LSU pipes (outside CI) |
| `make formal`, `make formal-sim` | SymbiYosys proofs of the scoreboard and the load reorder buffer at two lanes and VLEN 128, and the scoreboard properties run as SVA in Verilator |
| `make synth`, `make pnr` | ASAP7 synthesis and place-and-route with the OpenROAD flow (outside CI) |
| `make synth-<unit>` | One unit (or a bv_perm submodule such as `bv_perm_red`) synthesized and timed at the slow corner before placement (outside CI) |
| `make stim` | Rebuilds the test programs' stimulus from the reference ISS |

Required tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy, ccache, lcov, Python 3 with softfloatpy
and ml-dtypes (for the table generators), gcc-riscv64-unknown-elf and qemu-user (for the
stimulus), rumur (for `make model`) and the OpenROAD flow scripts with ASAP7 (for
`make pnr`).

The requirements name Spike as the reference ISS. Spike is not available from the
package registries this project can use, so the test programs run on QEMU's RISC-V user
emulator (qemu-riscv64 with v, Zvfh, VLEN 512 and ELEN 64), the nearest ISS that is.
`scripts/iss_trace.py` turns its log into the stimulus files in `dv/tests/cases/gen/`.

## Measured results

Every figure is in clock cycles and names the target that measured it. The top-level
figures come from the top-level testbench with the unit's real AXI, translation and
dispatch traffic. A back-to-back rate is the cycle count of a stream of 2n instructions
less that of a stream of n, so that the pipeline's fill and drain cancel; the whole-stream
average is given beside it as the figure with fill.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Dependent vfmacc.vv chain at LMUL 8, SEW 32 | at least 7.2 FMAs a cycle | 7.82 | `make test-top` (`perf_vfmacc`) |
| vle32/vse32 copy, aligned, latency 40 to 60, 10% R stalls | at least 28 B a cycle each way | 26.62 read, 25.97 write on seed 1 (26.3 to 28.0 read over seeds 1 to 4) (missed) | `make test-top` (`perf_copy`) |
| The same copy, unaligned source | at least 28 B a cycle each way | 26.64 read, 26.31 write (missed) | `make test-top` (`perf_copy_unaligned`) |
| vlse32 at LMUL 8, 64-byte stride, same memory (LSU testbench) | reported, no target | 0.49 elements a cycle | `make test-lsu` (`strided_rate`) |
| vluxei32 gather of 32 elements, same memory (LSU testbench) | reported, no target | 0.23 to 0.25 elements a cycle | `make test-lsu` (`gather_rate`) |
| vlse32 at LMUL 8, 64-byte stride, same memory as the copy | reported, no target | 0.49 elements a cycle | `make test-top` (`perf_vlse32`) |
| vluxei32 gather at LMUL 8 over 64 KB, same memory as the copy | reported, no target | 0.23 elements a cycle | `make test-top` (`perf_vluxei32`) |
| vloxei32 ordered gather at LMUL 8, same memory as the copy | reported, no target | 0.23 elements a cycle (4.37 cycles an element) | `make test-top` (`perf_vloxei32`) |
| vloxei32 ordered gather of 32 elements (LSU testbench) | reported, no target | 0.23 to 0.25 elements a cycle | `make test-lsu` (`ordered_gather_rate`) |
| vlseg4e8 and vlseg2e32 at LMUL 1 and 2, same memory as the copy | reported, no target | 22.14 and 25.52 B a cycle (vlseg4e8), 17.07 and 25.60 (vlseg2e32) | `make test-top` (`perf_vlseg`) |
| vsseg4e32 at EMUL 2 (LSU testbench) | reported, no target | 0.96 to 0.98 source slices a cycle | `make test-lsu` (`segment_store_rate`) |
| vlseg4e32 at EMUL 2 (LSU testbench) | one destination slice a cycle in the drain | 0.72 to 0.73 destination slices a cycle, one memory latency included | `make test-lsu` (`segment_rate`) |
| vfredusum, vfwredusum at LMUL 8 (bv_perm testbench) | one source slice a cycle | 16 source slices read in 16 cycles at every SEW, 77 cycles launch to completion | `make test-perm` (`fred_rate`) |
| vredsum at LMUL 8, back to back | one source slice a cycle | 1.00 at every SEW (16.0 cycles an instruction; 17.4 with fill) | `make test-top` (`perf_perm_ired`) |
| vfredusum and vfredmax at LMUL 8, back to back | one source slice a cycle | 1.00 each at every SEW (16.0 cycles an instruction; 20.1 and 17.5 with fill) | `make test-top` (`perf_perm_fred`) |
| vfredosum at LMUL 8 | one element per adder latency | 5.05, 5.10 and 5.20 cycles an element at SEW 16, 32 and 64 (five-cycle adder) | `make test-top` (`perf_perm_fredosum`) |
| vslidedown.vx and vslideup.vx at e32 LMUL 8, back to back | one destination slice a cycle | 1.00 and 1.00 (16.0 cycles an instruction; 17.2 and 17.1 with fill) | `make test-top` (`perf_perm_slide`) |
| vrgather.vv at e32 LMUL 8, back to back | one source slice a cycle | 1.00 (256.0 cycles an instruction; 258.4 with fill) | `make test-top` (`perf_perm_gather`) |
| vcompress.vm at e32 LMUL 8, back to back | one source slice a cycle | 1.00 (16.0 cycles an instruction; 17.2 with fill) | `make test-top` (`perf_perm_compress`) |
| Load, vftrv4, store loop over 4,096 vertices, same memory | at least 0.85 vertices a cycle | 0.969 | `make test-top` (`vertex_loop`) |
| vfdot4 accuracy of the reference model on 100,000 random and adversarial groups | within half an ulp plus 2^-93 of the largest product | no violation | `make test-ref-fp` |
| vfdot4 accuracy of bv_dot's RTL on 100,000 random and adversarial groups | within half an ulp plus 2^-93 of the largest product, and bit for bit with the reference model | no violation; 0 of 105,000 groups (5,000 more with special operands) differ from the model | `make test-dot-accuracy` |
| vfdot4 cancellation case (2, -2, 1, 0) | exactly 1 | exactly 1 in FP32, FP16 and BF16 | `make test-top` (`dot4_cancel`) |
| Sequencer issue rate, independent stream | one micro-op a cycle | 1.000 | `make test-seq` |
| bv_fma, LMUL 8 vfmacc.vv stream in its own testbench | one slice a cycle | 0.960 (1.0 in steady state) | `make test-fma` |
| bv_dot, back-to-back vftrv4 at LMUL 8 | one vertex a cycle | 1.000 | `make test-dot` |
| bv_imul, dependent vmul.vv at e32 m8 | one slice a cycle | 1.000 | `make test-imul` |
| RTL line and branch coverage of the top-level tests | at least 90% each | lines 99.5% (5,802 of 5,831), branches 96.9% (5,708 of 5,892) | `make coverage` |
| Test plan cover points reached by the top-level tests | every point | 38 of 40 (missed) | `make coverage` |
| Dispatch handshake model | no error, no deadlock | 1,786,224 states, no error | `make model` |
| LSU pipeline model, with the write table and a fence | no error, no deadlock | 375,662 states, no error | `make model` |
| Whole default build, synthesized unit by unit and timed whole before placement, slow corner, on the RTL of commit a6f5615 | near 400 MHz on ASAP7 | 1,816,482 cells; worst data-path setup slack -1,491.4 ps, total negative slack -4,119,987.8 ps (missed) | `make synth` |

Units synthesized alone and timed at the slow corner before placement, at 2.5 ns. Each
port carries a quarter-period budget. About 500 ps must be left for wires after
placement.

| Unit | Cells | Worst data-path setup slack | Make target |
|---|---|---|---|
| bv_disp | 27,486 | 898.0 ps | `make synth-bv_disp` |
| bv_seq | 55,426 | 1,127.1 ps | `make synth-bv_seq` |
| bv_vrf, with the default build's 19 read and 7 write requesters | 226,446 | 527.3 ps | `make synth-bv_vrf` |
| bv_ialu | 113,094 | 671.0 ps (lanes 1,114 ps or more) | `make synth-bv_ialu` |
| bv_dot | 179,845 | 705.9 ps (trees 831 ps or more) | `make synth-bv_dot` |
| bv_fdiv | 56,574 | 759.3 ps (lanes 1,453 ps or more) | `make synth-bv_fdiv` |
| bv_fma, one FP64 slot | 36,116 | 607.9 ps (operand format on the control input into the stage 1 multiplier tree rows) | `make synth-bv_fma_slot` |
| bv_imul | 273,834 | 640.3 ps (write grant through the write buffer to the write request; divider 807.6 ps, lanes 990 ps or more) | `make synth-bv_imul` |
| bv_perm_red (integer reduction tree), before the micro-op overlap | | 612 ps | `make synth-bv_perm_red` |
| bv_perm_mask (population count, prefix OR) | 9,715 | 924 ps (prefix OR to the mask result register 927 ps, population count 950 ps) | `make synth-bv_perm_mask` |
| bv_perm_fred (FP adder and compare-select trees), before the micro-op overlap | 98,136 | 805 ps | `make synth-bv_perm_fred` |
| bv_lsu, with the address generator and probe fault address changed, before the segment store interleaver | 218,800 | 497.4 ps (probe, 64-bit add from the request's base address into its capture register; load pipe 537.8 ps, page queue 670.9 ps, store pipe 701.0 ps) | `make synth-bv_lsu` |

Place and route (`make pnr PNR_UNITS=bv_disp`, two threads) passes bv_disp on the RTL
of commit 1bceed5 (before the two-EEW source rule): 29,407 cells in 3,801.9 um2, no
router violation and no unrouted net, setup slack 445.1 ps and hold slack 39.1 ps at the
slow corner, setup 1,150.0 ps and hold 2.6 ps at the fast corner. Hold is repaired to a
5 ps margin. Its detailed route took 1 h 20 min and 8.6 GB. The other units have not
been placed and routed (see known issues).

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with its
reason. The failing tests are also listed in `dv/known_failures.txt`, which `make test`
reads.

- Copy bandwidth below target: 26.62 B a cycle read and 25.97 write aligned, 26.64 and
  26.31 unaligned, against 28 (`top/perf_copy`, `top/perf_copy_unaligned`), after two
  attempts. The figure depends on the memory model's random latencies and stalls: the
  aligned copy reads 26.3 to 28.0 B a cycle over seeds 1 to 4, and a testbench change
  that added one process moved seed 1 from 27.59 to 26.62 with the same RTL. In the aligned copy all 16 tags are in use in 62% of the cycles and the
  load address generator has no load to work on in 67%, so loads are not launched far
  enough ahead to cover the read latency (13 reads in flight on average). In the
  unaligned copy the load reorder buffer is full in 63% of the cycles, because a
  512-byte load needs five reads of about 3.2 beats each. The LSU testbench's own copy
  reaches 27.6 to 28.3 B a cycle.
- bv_perm uses the shared write buffer (`bv_wr_buf`) but keeps its own two-entry
  micro-op queue and read tracking, and its testbench its own environment. The shared
  `bv_uop_queue` broadcasts a slice's read at its last grant, while a gather reads its
  whole source group again for each destination slice.
- Strided and indexed segment loads write their destination slices once per element.
- Two cover points of the test plan are not reached: no test raises a second bus error
  before the core has taken the first, so the bus-error overflow flag is never set
  (`coverage/cover_bus_error_overflow`), and no test resets the bus alone with work in
  flight (`coverage/cover_reset_bus_busy`).
- `top/r3_strided_store` is meant to meet the older store with the page queue full, but
  the queue never reaches its 16 entries in that test. Other tests fill it
  (`cover_pageq_full`), so the R-3 case with a full queue is not shown by one test.
- `fault_mem_chain` passes on seeds 1 and 2 because the pages it faults never cut a
  fault-only-first load short. A seed that did would end in a state QEMU's user mode
  cannot produce, so another seed can fail without a design fault.
- Rows 5 and 9 of the mutant table survive and are waived as equivalent at the ports,
  with the reason in the table, and have no proof (row 5's port does differ in and just
  after reset). Rows 27 and 29 are proved equivalent at the ports by eqy in
  `make mutants`, from the reset state.
- Paths below the 500 ps kept for wires, before placement: bv_lsu's probe keeps 497.4 ps
  on the 64-bit add from the request's base address (`make synth-bv_lsu`, measured
  before the segment store interleaver, which added about 40,000 cells to the store
  pipe; the current RTL of bv_lsu has not been synthesized alone). A split of that add
  into page offset and page number left 198.2 ps on the page decrement and was undone.
  The register-file grant is combinational from request to grant and keeps 527.3 ps
  with the default build's requesters when bv_vrf is timed alone. The integer and FP
  reduction trees of bv_perm were not synthesized alone after the micro-op overlap.
- `make synth` (whole default build) fails timing before placement, on the RTL of
  commit a6f5615 (the RTL of this release): worst data-path slack -1,491.4 ps, total
  -4,119,987.8 ps. Worst setup slack into each unit: bv_lsu -1,491.4 ps (from the
  translation port's fault input into the probe's page registers, through one NOR gate
  that drives an unbuffered enable with 2.7 ns of delay), bv_perm -876.2 (its write
  buffer), bv_fma -124.0, bv_ialu -100.0, bv_imul -81.3 and bv_fdiv -67.4 (the
  register-file grant path from bv_perm's SEW register into their issue queues), bv_dot
  125.1, bv_vrf 364.9, bv_disp 913.5, bv_seq 1,533.5. On the RTL of commit 10d3e3f,
  before this release's bv_perm and bv_lsu changes, the same run gave -220.7 ps (TNS
  -41,777.1 ps), with bv_lsu at 319.3 ps and bv_perm at -220.7 ps, so both units' changes
  made their worst paths longer. The figure is taken before placement, with no buffer
  tree on high-fanout nets. The paths from the reset synchronizers are reported on
  their own line and left out of the figure, because they are timed after placement.
  A whole run took 54 minutes at two units at a time and 6.8 GB.
- `make pnr` has passed bv_disp only. bv_seq's detailed route (on an older RTL) was
  stopped by the out-of-memory killer beside other work. Most units are far past the
  30,000 cells the flow routes in an hour (bv_fma 314k, bv_imul 274k, bv_perm 274k,
  bv_lsu 260k, bv_vrf 226k, bv_dot 180k, bv_ialu 113k), so a reduced-size configuration
  or register-file macros are needed.
- `make ci` does not meet its half-hour aim on two cores. A fresh-clone `.ci/run` on six
  cores of the shared machine (`taskset`, `nproc` 6), beside a whole-build synthesis,
  passed in 27.8 minutes and used 121 minutes of processor time (test 70, coverage and
  formal 16, mutants 29, lint and elab about 6), so two cores need at least an hour. The top-level model
  is compiled at `-O0` and simulates about 1,000 cycles a second; its 151 runs use
  about 38 processor minutes, and the dependent-chain programs (mem_chain,
  fault_mem_chain, perm_chain, fault_perm_chain) about 14 of them. A faster-compiled
  top-level model has not been tried since its C++ was cut to a fifth.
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
