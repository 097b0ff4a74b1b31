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
  (ordered, and unordered on a fixed tree), mask logic, vcpop, vfirst,
  vmsbf/vmsif/vmsof, viota, vid and the scalar moves.
- bv_lsu: unit-stride, strided, indexed (ordered and unordered) and segment loads and
  stores at every EEW (masked and unmasked), fault-only-first loads including segment
  ones, whole-register and mask accesses, a 16-entry micro-TLB, 32 reads in flight
  reordered into element order, 16 outstanding writes, load/store ordering by physical
  byte ranges, a fence handshake with micro-TLB flush, and bus-error reporting.
- Build options that remove FP64, FP16/BF16 and the dot-product extension.

The interface is specified in `doc/interface.rst`, the design in
`doc/microarchitecture.rst` and the instruction set in `doc/isa.rst` and
`doc/custom_instructions.rst`. Software sees the unit through `include/bv_vpu.h`.

## Building and testing

The test command is `make ci`, which runs `lint` and `elab`, then `test`, then `mutants`.
`.ci/run` installs the packages the flow uses and runs it. Each step runs its parts side
by side, up to the number of cores the process may use (`nproc`): the builds of lint and
elab, the test suites, the top-level tests (all on one Verilator model) and the mutants.
A model that several suites use is built once before the suites start. Every mutant
runs only the make target and seed named in its row of `dv/mutants.tsv`. Unit and
top-level models are compiled at `-O0` (the LSU testbench at `-O1`), because their runs
take seconds and the C++ compile of the model takes minutes. Cycle watchdogs decide hangs; the wall-clock limits
(1,200 s a top-level test, 1,800 s a mutant) only stop a stuck simulator and count as a
failure.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each build (default, no FP64, no FP16, no dot) |
| `make elab` | Yosys reads each build and checks for latches, loops, undriven and multiply driven nets |
| `make test` | Unit testbenches and the top-level testbench, the latter also built for each trimmed build (`test-top-no_fp64`, `test-top-no_fp16`, `test-top-no_dot`); prints the measured figures and `test: N passed, M failed` |
| `make mutants` | Runs each one-line fault of `dv/mutants.tsv` against the test and seed of its row, or proves it equivalent at the unit's ports |
| `make model` | Murphi models of the dispatch handshake and the LSU pipes (outside CI) |
| `make formal` | SymbiYosys proofs of the scoreboard and the load reorder buffer at two lanes and VLEN 128 (outside CI) |
| `make synth`, `make pnr` | ASAP7 synthesis and place-and-route with the OpenROAD flow (outside CI) |
| `make stim` | Rebuilds the test programs' stimulus from the reference ISS |

Required tools: Verilator 5.052, slang, Yosys with read_slang, Python 3 with softfloatpy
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
dispatch traffic.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Dependent vfmacc.vv chain at LMUL 8, SEW 32 | at least 7.2 FMAs a cycle | 7.82 | `make test-top` (`perf_vfmacc`) |
| vle32/vse32 copy, aligned, latency 40 to 60, 10% R stalls | at least 28 B a cycle each way | 27.59 read, 27.28 write (missed) | `make test-top` (`perf_copy`) |
| The same copy, unaligned source | at least 28 B a cycle each way | 26.30 read, 26.86 write (missed) | `make test-top` (`perf_copy_unaligned`) |
| vlse32 at LMUL 8, 64-byte stride, same memory (LSU testbench) | reported, no target | 0.49 elements a cycle | `make test-lsu` (`strided_rate`) |
| vluxei32 gather of 32 elements, same memory (LSU testbench) | reported, no target | 0.23 to 0.25 elements a cycle | `make test-lsu` (`gather_rate`) |
| vlse32 at LMUL 8, 64-byte stride, same memory as the copy | reported, no target | 0.49 elements a cycle | `make test-top` (`perf_vlse32`) |
| vluxei32 gather at LMUL 8 over 64 KB, same memory as the copy | reported, no target | 0.23 elements a cycle | `make test-top` (`perf_vluxei32`) |
| Load, vftrv4, store loop over 4,096 vertices, same memory | at least 0.85 vertices a cycle | 0.955 | `make test-top` (`vertex_loop`) |
| vfdot4 accuracy of the reference model on 100,000 random and adversarial groups | within half an ulp plus 2^-93 of the largest product | no violation | `make test-ref-fp` |
| vfdot4 accuracy of bv_dot's RTL on 100,000 random and adversarial groups | within half an ulp plus 2^-93 of the largest product, and bit for bit with the reference model | no violation; 0 of 105,000 groups (5,000 more with special operands) differ from the model | `make test-dot-accuracy` |
| vfdot4 cancellation case (2, -2, 1, 0) | exactly 1 | exactly 1 in FP32, FP16 and BF16 | `make test-top` (`dot4_cancel`) |
| Sequencer issue rate, independent stream | one micro-op a cycle | 1.000 | `make test-seq` |
| bv_fma, LMUL 8 vfmacc.vv stream in its own testbench | one slice a cycle | 0.960 (1.0 in steady state) | `make test-fma` |
| bv_dot, back-to-back vftrv4 at LMUL 8 | one vertex a cycle | 1.000 | `make test-dot` |
| bv_imul, dependent vmul.vv at e32 m8 | one slice a cycle | 1.000 | `make test-imul` |
| Dispatch handshake model | no error, no deadlock | 1,786,224 states, no error | `make model` |
| LSU pipeline model | no error, no deadlock | 225,699 states, no error | `make model` |
| Whole default build, synthesized | near 400 MHz on ASAP7 | not completed on the current RTL (see known issues); 622,180 cells on an older RTL | `make synth` |

Place and route of the units has not completed yet (see known issues).

## Known issues

Each line is a failing test, a missed target or a feature not yet built, with its
reason. The failing tests are also listed in `dv/known_failures.txt`, which `make test`
reads.

- Copy bandwidth below target: 27.59 B a cycle read and 27.28 write aligned, 26.30 and
  26.86 unaligned, against 28 (`top/perf_copy`, `top/perf_copy_unaligned`). Stores now
  leave the store pipe when their last beat is sent, which raised the figures from
  26.65/26.58 and 25.70/26.52. A per-cycle trace of the two tests shows what limits
  them now. In the aligned copy all 16 tags are in use in 62% of the cycles and the
  load address generator has no load to work on in 67%, so loads are not launched far
  enough ahead to cover the read latency (13 reads in flight on average). In the
  unaligned copy the load reorder buffer is full in 63% of the cycles, because a
  512-byte load needs five reads of about 3.2 beats each.
- bv_perm's FP reductions add one element per FP slot latency, so
  vfredusum, vfwredusum, vfredmin and vfredmax fall short of one source slice a cycle.
  Its pipelined integer reduction tree, two-stage population count and one-cycle
  prefix OR have no measured slack yet: `make synth-bv_perm` synthesized the unit
  (219,398 cells) but its floorplan and timing step did not complete.
- RVV 1.0 reserves `vrgatherei16.vv` whose `vs1` overlaps `vs2` at another element
  width, and QEMU rejects it, but the instruction-set document does not list it as
  illegal, so the reference model accepts it and the random programs avoid it.
- Unit-stride segment accesses are executed as element forms (one single-beat read or
  write per field), not as block reads deinterleaved one slice a cycle, and an ordered
  indexed load (`vloxei`) runs at one element per memory latency. Their rates are not
  measured at the top level yet.
- Rows 5 and 9 of the mutant table survive and are waived as equivalent at the ports,
  with the reason in the table, and have no proof. Rows 27 and 29 are proved equivalent
  (see the formal verification document), on the condition that registers without a
  reset power up alike in both copies.
- The LSU pipeline model (`make model`) does not cover the write table of
  unacknowledged writes that now orders loads behind a store that has left the store
  pipe. It was not changed or run again with it.
- `make pnr` routes no unit yet. In the last run (units bv_disp and bv_seq only, each
  job limited to 10 GB of virtual memory on a shared machine) bv_disp (25,658 cells)
  reached global route with WC setup slack 28.4 ps, WC hold 24.2 ps and BC hold 0.6 ps,
  and its detailed route was stopped by that memory limit at 30% with 1,320 open
  violations. bv_seq (59,609 cells) reached global route with WC setup 610.7 ps, WC
  hold 43.4 ps and BC hold 1.3 ps, and its detailed route ran out of that memory after
  10% of its first pass. Most units are far past the 30,000 cells the flow
  routes in an hour (bv_vrf 129k and bv_perm 219k cells on the current RTL, bv_fma
  312k and bv_imul 275k on an older one), so a reduced-size configuration or register-file macros are
  needed.
- `make synth` has not completed on the current RTL, so the README has no whole-build
  cell count or data-path slack for it. One run was killed by the out-of-memory killer
  after 53 minutes in Yosys and a second was stopped after about 50 minutes, still in
  technology mapping, on a machine shared with other jobs. The report now leaves out
  the reset recovery checks before placement; the former -52 ns was one of them.
- Paths below about 500 ps before placement: the bv_fma multiplier stage now has
  996 ps (FP64 slot synthesized alone, 397 ps before the change), and the register-file
  grant ends in registers instead of the bank read (see `doc/implementation.rst`). The
  other units have not been timed on the current RTL; the last figures before placement
  were bv_seq 1,119 ps, bv_fdiv 691 ps, bv_imul 807 ps and one bv_dot tree 502 ps, and
  bv_lsu, bv_disp and bv_ialu have no unit figure. The
  LSU probe's element walk puts a 64-bit address add and a 52-bit page compare in one
  cycle, and the ordering checks of the new access forms compare 16 x 2 56-bit ranges a
  pipe; neither has been through synthesis.
- The top-level testbench matches each register-file write to its micro-op by tag and
  completion count, which relies on the in-order completion report of the sequencer.
  If that order changed, the check would report errors rather than hide them.
- No top-level test measures bv_perm's throughput.
- Coverage is not measured yet, and the formal proofs run outside CI (`make formal`).
- The unordered FP reductions follow the tree of `doc/custom_instructions.rst`; QEMU
  adds in element order, so ISS programs avoid order-sensitive vfredusum data.
- In bv_ialu's own testbench no other unit writes v0, so moving its v0 read broadcast to
  the first data slice is not caught there.
- `make ci` has not been timed on a dedicated two-core machine, so its aim of half an
  hour there is not shown. In a fresh clone on eight cores, with one synthesis job
  running beside it, `.ci/run` took 15 minutes of wall time and 95 minutes of processor
  time, so two cores need at least 48 minutes and miss that aim. Under `taskset` on two cores of the shared eight-core machine
  (load average 20 to 36 from other work), lint, elab and test took 37 minutes of wall
  time and 24 minutes of processor time, and the first 25 mutant rows 29 minutes of
  processor time. A mutant that hangs the LSU testbench runs until its cycle watchdogs,
  which takes many minutes.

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
