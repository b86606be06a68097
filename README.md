# Eichstatt-VPU

Eichstatt-VPU is a RISC-V vector unit for RVV 1.0 with Zvfh (VLEN 512, ELEN 64).
It sits beside a server-class core, takes vector instructions from the core's
commit stage in program order and runs them on four 64-bit lanes with
element-group chaining, precise memory traps and a 256-bit AXI4 port. The
target is ASAP7 at 400 MHz, one clock shared with the core.

```
             issue port                      response port, fflags, vxsat, drained
                 |                                      ^
                 v                                      |
   +-------------------------+   answers   +-------------------------+
   | ev_seq                  |------------>| ev_cmt                  |
   | decode, vtype/vl/vstart |             | responses, retirement,  |
   | 16-entry queue, IDs,    |<------+     | flags, drained          |
   | unit queues, sequencers |       |     +-------------------------+
   +-------------------------+       |          ^ done    ^ scalar values
      |                  |     +---------+      |         |
      | micro-ops        +---->| ev_sb   |<-- progress from every unit
      v                        +---------+   (ev_perm and ev_lsu take whole
                                              instructions from ev_seq)
   +------+------+------+------+   +-------------------------------+
   |lane 0|lane 1|lane 2|lane 3|<->| ev_perm: slides, gathers,     |
   |ev_vrf|ev_vrf|ev_vrf|ev_vrf|   | compress, mask logic, mask    |
   |fma   |fma   |fma   |fma   |-->| assembly, scalar moves        |
   |ialu  |ialu  |ialu  |ialu  |   +-------------------------------+
   |cvt   |cvt   |cvt   |cvt   |  mask bits
   |fdiv  |fdiv  |fdiv  |fdiv  |
   +------+------+------+------+
      ^  operand exchange  |  row reads and writes, v0 broadcast
      |                    v
   +-------------------------------------------+
   | ev_lsu: page checker + micro-TLB,         |---- MMU port
   |         read pipe, write pipe             |---- AXI4 master (256 bit)
   +-------------------------------------------+
```

## Features

- RVV 1.0 vector state: vtype, vl, vstart and vlenb, vset* and CSR accesses on
  the issue port, illegal-vtype handling and the full legality checks at entry.
- FP16, FP32 and FP64 fused multiply-add in every lane (one FP64, two FP32 or
  four FP16 per cycle), with the widening forms, all five rounding modes and
  exact flags. Normalization uses a three-operand leading-one prediction with
  concurrent correction and a 2-bit-grouped leading-zero counter.
- Integer, multiply, multiply-add, widening, narrowing and fixed-point
  instructions (vxrm rounding, saturation reported in vxsat) in every lane,
  every FP conversion including round-to-odd narrowing, FP sign injection,
  min/max, classify, merge, move and compares, and an iterative divide and
  square root (with vfrec7, vfrsqrt7 and integer divide) per lane. Each lane
  unit has its own operand queue, so a long divide holds up only its own
  instructions.
- Slides, vrgather and vrgatherei16, vcompress, mask logic, vcpop and vfirst,
  vmsbf/vmsif/vmsof, viota, vid, the scalar moves (scalar results answered on the
  response port) and whole-register moves in the permutation unit, which also
  writes the mask destinations of the compares, vmadc and vmsbc.
- Chaining at the granularity of one 256-bit row through a per-row scoreboard.
- Unit-stride, strided, segment (unit-stride, strided and fault-only-first,
  nf 2 to 8), whole-register, mask and fault-only-first loads and stores with
  precise traps, a 16-entry micro-TLB with 4 KiB, 2 MiB and 1 GiB
  pages, pre-translation of every page, 64-byte AXI4 bursts and misaligned
  elements.

The ports, the CSRs and the ordering rules are specified in
`doc/interface.rst`. The internal contracts between units are described in
`doc/microarchitecture.rst` and the test plan is in `doc/verification.rst`.
The CSR header for software is `include/ev_vpu_csr.h`.

## Layout

| folder | content |
|---|---|
| rtl/ | SystemVerilog RTL, one folder per unit, file lists `rtl/ev_top.f` and `rtl/ev_top_chk.f` (bound checkers) |
| dv/ | testbench, bus-functional models, reference model, unit testbenches, test programs and traces |
| doc/ | specification, microarchitecture, verification plan, design review |
| formal/ | SymbiYosys proofs |
| syn/ | elaboration check and synthesis scripts |
| include/ | CSR header |

## Building and testing

The test command, which CI runs, is

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the shipped file list, with
the waivers and their reasons in `rtl/lint.vlt`), `make elab` (Yosys reads the
whole design and finds no latch, combinational loop, undriven or multiply
driven net), `make formal` (the SymbiYosys proofs), the unit and top-level
tests of `make test` (listed in `dv/tests.list` and `dv/tests/top.list`) and
the mutants of `dv/mutants/mutants.tsv` (deliberate test bugs, applied to
copies only, see `doc/mutants.rst`), all in one run that ends with one
`N passed, N failed` line. `.ci/run` installs what the run needs and calls
`make ci` with one job per core. Other targets are `make synth`,
`make synth-sb`, `make synth-fma`, `make accuracy`, `make traces` and
`make dvtop-coverage`.

The tools are Verilator 5.052, slang 11, Yosys 0.69 with SymbiYosys, OpenSTA
and Python 3 with softfloatpy. The traces of the RVV test programs were made
with QEMU user mode (qemu-user) in place of Spike, which no package registry
available to the project serves.

## Measured results

Each figure was measured by the make target named beside it, on the design
as committed here. Synthesis figures are before placement, with ideal clocks
and wires.

| figure | target | measured | make target |
|---|---|---|---|
| FMA accuracy, 39 format and operation combinations | 0 mismatches in 1,000,000 triples each | 0 mismatches in 39,000,000 triples | `make accuracy` |
| ev_cvt accuracy, 96 format and operation combinations | 0 mismatches in 1,000,000 inputs each | 0 mismatches in 96,000,000 inputs | `make accuracy` (`accuracy-cvt`) |
| ev_fdiv accuracy, vfdiv, vfrdiv and vfsqrt at FP16, FP32 and FP64 | 0 mismatches in 1,000,000 inputs each | 0 mismatches in 9,000,000 inputs; vfrec7 and vfrsqrt7 0 mismatches in 200,000 each at FP32 and FP64 and over every FP16 input | `make accuracy` (`accuracy-fdiv`), `make test` (`fdiv_unit`) |
| FMA-loop throughput, 64-byte aligned arrays | 3.6 FMAs per cycle | 4.00 executed in the lanes in steady state (iterations 8 to 56 of 64), 3.57 over the whole run | `make test` (`fma_loop_64`) |
| FMA-loop throughput, 16-byte aligned arrays | 3.6 FMAs per cycle | 3.76 executed in the lanes in steady state (iterations 8 to 56 of 64), 3.38 over the whole run | `make test` (`fma_loop_16`) |
| Answer of a unit-stride access that hits | 3 cycles after acceptance | 3 cycles | `make test` (`answer_latency`) |
| Gather throughput (vluxei64, random indices over a 64 KiB table in 4 KiB pages) | 0.75 elements per cycle | not met, indexed accesses are not built and vluxei64 is answered illegal | `make test` (`gather`) |
| vrgather.vv, SEW 64, LMUL 8, indices inside their own row, at the ports of ev_perm | 0.75 elements per cycle | 1.10 | `make test` (`perm_unit`) |
| vrgather.vv, SEW 64, LMUL 8, indices inside their own row, eight in a row at the top level | 0.75 elements per cycle | 1.09 (512 elements in 468 cycles) | `make test` (`vrgather_rate`) |
| ev_fma at the ASAP7 slow corner, 2.5 ns | positive slack | +1156 ps worst slack, stage 4 worst | `make synth-fma` |
| Whole design at the ASAP7 slow corner, 2.5 ns, before placement | positive slack | not measured, see known issues | `make synth` |
| ev_sb_core alone at the ASAP7 slow corner, 2.5 ns, before placement | positive slack | 146,066 cells (5,408 flip-flops), +751 ps worst slack, from a progress input to a read front | `make synth-sb` |
| Flip-flops per unit (lane counts once) | none | FMA 2,577, register file 5,756, rest of lane 232, LSU 24,660 with 8 fakeregfile macros for the translation buffers, ev_sb 5,408, ev_seq 6,321, ev_cmt 734 | `make synth` (log of the stopped run) |
| lint, elaboration and tests in CI, 8 cores | about 10 minutes | 22 minutes to the last top-level test, 37 minutes with the mutants (missed) | `.ci/run` |
| Leading-one prediction bound and correction at 16 bits | proved | proved (k-induction) | `make formal` (`lop_bound`) |
| Scoreboard hazard freedom at 4 IDs and 8 rows | proved | proved by 2-step induction, and by a bounded run to depth 9 | `make formal` (`sb_hazard_induction`, `sb_hazard_bmc`) |

## Known issues

Tests listed in `dv/known_failures.list` fail on this design and do not fail
CI.

- The reduction instructions and indexed loads and stores (including indexed
  segment accesses) are not built yet. ev_seq answers them illegal. The trace
  test `trace_mem_access` fails for that reason (it holds indexed
  instructions), and so does `gather`, so the gather target is not met.
- The FMA-loop figures count FMA results in the lanes over a steady-state
  window. Over the whole run of 64 iterations, which includes the fill of a
  40-cycle memory, they are lower (3.57 and 3.38 FMAs per cycle).
- Segment accesses are checked against the LSU unit testbench's own model
  (`make -f dv/unit/lsu/lsu.mk test-lsu`, test `segment`). The top-level
  reference model does not cover them yet, so no top-level test runs them.
  They move one field per transfer, about one field per cycle. No mutant rows
  have been drawn for the segment logic yet.
- The permutation unit runs one instruction at a time and writes its first
  destination row only after its last source row has been read, so a chain
  through a slide or gather waits for the whole source group. Its mask writer
  cannot hold back the mask bits of the lane compares. A compare now starts
  only when its mask destination may be written (`mask_blocked`), but a long
  run of compares at fractional LMUL from two units while the VRF ports stay
  busy could still overflow its two-row queues, which an assertion in
  `ev_perm_chk` reports. No test covers that.
- A pending `vmv.x.s`, `vfmv.f.s`, `vcpop.m` or `vfirst.m` holds the responses
  of younger instructions, and entry closes when the four-entry response
  queue fills behind it (see the specification). No test measures this.
- ev_fdiv gives every element slot its own recurrence (160 bits in all)
  instead of one 64-bit datapath segmented across the slots, and uses full
  carry-propagate subtractions. The ev_ialu multiplier is a plain AND array
  without Booth recoding. Both cost area. vzext and vsext by 4 and 8 register
  their source at whole-group rate, so a younger writer of that source waits
  until they retire.
- Timing of ev_ialu, ev_cvt, ev_fdiv, ev_perm and the new lane structure has
  no make target yet. Ad hoc slow-corner runs of the three lane units alone
  showed positive slack, but those figures are not quoted here because no
  committed target measured them.
- ev_sb keeps a masked 16-way minimum tree per source slot and destination of
  every ID (144 trees for 80 limits), because its interface hands every unit
  the limits of all 16 IDs each cycle. It synthesizes to 146,066 cells
  (`make synth-sb`), and its size cannot follow what the units consume until
  that interface changes.
- The whole design is not timed yet. The one run of `make synth` (Yosys with
  the slang front end, ABC mapping to ASAP7, OpenSTA at the slow corner with
  500 ps of input and output delay on every port), on the design before the
  new lane units, was stopped by the out-of-memory killer after 81 minutes,
  during ABC mapping, on a machine whose memory was taken by other jobs. Its
  log gives mapped logic cells (flip-flops apart) for the units it reached:
  ev_fma 39,800 and ev_vrf 40,500 per lane, ev_lsu_wr 41,100, ev_lsu_rd
  29,400, ev_lsu_itab 11,400 per pipe, ev_lsu_ag 9,000 per pipe, ev_lsu_chk
  9,500 and ev_utlb 5,600. The LSU came to about 167,000 cells (24,660
  flip-flops) with the two 512-entry translation buffers in eight fakeregfile
  macros. The lane fan-out path (every lane's micro-op valid from the ready of
  all four) was timed only in a separate harness of four operand queues
  (404 ps), not in the whole design.
- `make pnr` does not exist yet.
- The CI run is over its budget. In a clean `.ci/run` on this eight-core
  machine the checks and the top-level testbench build took 18 minutes, most
  of the build compiling one 12 MB C++ file in one thread, and the top-level
  tests another 4 minutes, of which `trace_int_fixed` alone takes 3 to 6.
- The page checker may ask the MMU again for a page it already checked when
  one strided instruction touches more than 16 pages and the micro-TLB evicts
  the page in between.
- The top-level test `masked_unmapped` does not reach its case: the mask it
  loads covers only eight elements, so an element on the unmapped page is
  active and both the model and the design answer a fault. The page checker's
  unit test covers a masked access whose faults all lie on inactive elements.
- The testbench checks `mem_busy_o` but does not model the core's scalar
  accesses that it holds back.
- The reset test resets the unit with 26 reads outstanding, not the 32 the
  plan asks for.
- Coverage is collected (`make dvtop-coverage`) but no figure is enforced and
  CI does not run it.
- The rows of the first mutant draw were committed after their first run had
  started. The table those runs used is byte for byte the committed one. The
  rows of the second draw were committed before they ran.
