# Eichstatt-VPU

Eichstatt-VPU is a RISC-V vector unit for RVV 1.0 with Zvfh (VLEN 512, ELEN 64).
It sits beside a server-class core, takes vector instructions from the core's
commit stage in program order and runs them on four 64-bit lanes with
row-level chaining, precise memory traps and a 256-bit AXI4 port. It is one
design for ASAP7 at 400 MHz, on one clock shared with the core. This is
release 1.0.0 (`VERSION`), and `doc/release.rst` says what it holds and what
it leaves out.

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
      v                        +---------+   (ev_perm, ev_red and ev_lsu take
                                              whole instructions from ev_seq)
   +------+------+------+------+   +-------------------------------+
   |lane 0|lane 1|lane 2|lane 3|<->| ev_perm: slides, gathers,     |
   |ev_vrf|ev_vrf|ev_vrf|ev_vrf|   | compress, mask logic, mask    |
   |fma   |fma   |fma   |fma   |-->| assembly, scalar moves        |
   |ialu  |ialu  |ialu  |ialu  |   +-------------------------------+
   |cvt   |cvt   |cvt   |cvt   |  mask bits
   |fdiv  |fdiv  |fdiv  |fdiv  |   +-------------------------------+
   +------+------+------+------+<->| ev_red: lane results, lanes   |
                                   | step, scalar, ordered sums    |
                                   +-------------------------------+
      ^  operand exchange  |  row reads and writes, v0 broadcast
      |                    v
   +-------------------------------------------+
   | ev_lsu: page checker + micro-TLB,         |---- MMU port
   |         read pipe, write pipe             |---- AXI4 master (256 bit)
   +-------------------------------------------+
```

## Features

Every instruction of RVV 1.0 and Zvfh is executed at every SEW and LMUL that
the specification allows, so no instruction is answered illegal for want of an
implementation. A consumer starts one 256-bit row behind its producer through
a per-row scoreboard (ev_sb).

| class | instructions | executed in |
|---|---|---|
| configuration | `vsetvli`, `vsetivli`, `vsetvl`, CSR accesses to vstart, vl, vtype and vlenb, illegal-vtype handling | ev_seq |
| FP multiply-add | add, subtract, multiply and the eight multiply-add forms, their widening forms, FP16, FP32 and FP64, all five rounding modes, exact flags | ev_fma, one per lane: one FP64, two FP32 or four FP16 per cycle in five stages, with three-operand leading-one prediction, concurrent correction and a 2-bit-grouped leading-zero counter |
| FP divide | `vfdiv`, `vfrdiv`, `vfsqrt`, `vfrec7`, `vfrsqrt7`, and the integer divide and remainder | ev_fdiv, one per lane, a radix-4 recurrence shared by the SIMD slices, early out on special operands |
| FP conversion and other FP | every conversion including `.rtz` and round-to-odd narrowing, sign injection, min/max, classify, merge, move, compares | ev_cvt, one per lane |
| integer and fixed point | single-width, widening and narrowing arithmetic, `vzext`/`vsext`, carry and borrow, compares, min/max, merge, move, multiply and multiply-add, averaging, saturating, `vsmul`, scaling shifts, `vnclip`, rounding per vxrm and saturation into vxsat | ev_ialu, one per lane |
| permutation and mask | slides, `vrgather`, `vrgatherei16`, `vcompress`, mask logic, `vcpop`, `vfirst`, `vmsbf`/`vmsif`/`vmsof`, `viota`, `vid`, scalar moves, whole-register moves, the mask destinations of compares, `vmadc` and `vmsbc` | ev_perm |
| reductions | integer, widening integer, FP and widening FP. The unordered sums follow a fixed tree (each lane's rows and slots, then across the lanes), the ordered sums run element by element | each lane's FMA, IALU or CVT for its own elements, ev_red for the lane results and the scalar |
| loads and stores | unit-stride, strided, indexed (ordered and unordered, index EEW 8 to 64), segment (unit-stride, strided, indexed and fault-only-first, nf 2 to 8), whole-register, mask and fault-only-first, misaligned elements | ev_lsu: a 16-entry micro-TLB for 4 KiB, 2 MiB and 1 GiB pages, every page translated before any store beat leaves, 64-byte AXI4 bursts |

Each lane unit has its own operand queue, so a long divide holds up only its
own instructions. Later work of the requirements (BF16, Zvbb, register-file
ECC, a second load port, wider overlap of issue) is not in this release.

## Interfaces

`ev_top` has flat ports, specified with the CSRs and the ordering rules in the
interface specification (`doc/interface.rst`). The CSR header for software is
`include/ev_vpu_csr.h`. Inside, the units meet at SystemVerilog interfaces with
modports, described in the microarchitecture (`doc/microarchitecture.rst`).

| port | signals | what it carries | section of the interface specification |
|---|---|---|---|
| clock and reset | `clk_i`, `rst_ni` | one clock, synchronous active-low reset, at least one cycle | Clock and reset |
| issue | `issue_*` | instruction word, rs1, rs2, frm and vxrm from the core's commit stage, trap-taken pulse | Issue port |
| response | `resp_*` | one answer per instruction in program order: done, value, trim, fault with element index and tval, illegal | Response port |
| MMU | `mmu_*` | Sv39 translation requests and responses with page and access faults, micro-TLB flush | MMU port |
| memory | `axi_*` | AXI4 master, 256-bit data, 56-bit addresses, up to 32 reads of 64 bytes outstanding | AXI4 master port |
| status | `fflags_*`, `vxsat_valid_o`, `drained_o`, `mem_busy_o`, `bus_error_*` | sticky flag updates, drained for fences, memory busy for the core's scalar accesses, sticky bus error | Status |

## Run-time modes

Everything that changes behaviour is a run-time mode, set by the instruction
stream: SEW (8 to 64), LMUL (1/8 to 8), the tail and mask policy, vstart, and
frm and vxrm, which the core sends with every instruction. Tail and inactive
elements are left undisturbed under either policy. An frm of 5, 6 or 7 makes
every vector FP instruction illegal, and a nonzero vstart resumes at that element.

## Latencies and rates

| case | figure | make target |
|---|---|---|
| answer of a unit-stride access whose pages hit, after acceptance | 3 cycles | `make test` (`answer_latency`) |
| divide and square root latency (FP16, FP32, FP64), longest measured | `vfdiv` 14, 20, 35 cycles, `vfsqrt` 12, 19, 33, the full table in the interface specification | `make test` (`fdiv_unit`) |
| ordered FP sums | 5 cycles per active element | `make test` (`red_unit`) |
| extra cycle where a shared port writes a bank that another port owned last | 1 cycle | `make test` (`owner_bubble`) |
| 48 compares in a row at SEW 32, LMUL 1 and vl 16, `vmfeq.vv`, `vmslt.vx` and `vmadc.vv` in turn, from the first acceptance to drained | 0.180 per cycle into six mask registers, 0.037 into one | `make test` (`rev_compare_rate`) |
| shared register-file read (ev_lsu, ev_perm, ev_red), from the cycle the lanes take it to the response | 2 cycles, 3 when a micro-op that was turned away reads its bank first | `make test`, held by the assertions `a_rd_resp` and `a_rd_resp_req` of `ev_lane_chk` in every test |
| unit-stride segment loads and stores, nf 2 to 8, EEW 8 and 64, at the largest LMUL with nf·LMUL at most 8, consecutive accesses on two register groups in turn | 32.0 bytes per cycle in the LSU unit testbench, 32.00 at the top level | `make -f dv/unit/lsu/lsu.mk lsu-perf`, `make test` (`seg_rate`) |
| the same at the top level with one register group for every access | loads 21.3 to 24.4 bytes per cycle, stores 32.00 | `make test` (`seg_rate_one_group`) |

## Targets and measured results

Each figure was measured by the make target beside it. The rates, the
proofs, the mutants, coverage and CI were measured on this version, `make
synth` and the accuracy figures on earlier trees, and none of the release runs
of `doc/release.rst` has been made on a release commit yet. Memory
figures use the memory model at 40-cycle latency and no backpressure.

| figure | required | measured | make target |
|---|---|---|---|
| FMA accuracy, 39 format and operation combinations | 0 mismatches in 1,000,000 triples each | 0 in 39,000,000 | `make accuracy` |
| ev_cvt accuracy, 96 combinations | 0 mismatches in 1,000,000 inputs each | 0 in 96,000,000 | `make accuracy` (`accuracy-cvt`) |
| ev_fdiv accuracy, `vfdiv`, `vfrdiv`, `vfsqrt` at FP16, FP32, FP64 | 0 mismatches in 1,000,000 inputs each | 0 in 9,000,000. `vfrec7` and `vfrsqrt7` 0 in 200,000 each at FP32 and FP64 and over every FP16 input | `make accuracy` (`accuracy-fdiv`), `make test` (`fdiv_unit`) |
| 64 iterations of `vle64.v v8`, `vfmacc.vf v16, f, v8`, `vse64.v v16` at SEW 64, LMUL 8 and vl 64, the same registers every iteration, 64-byte aligned | 3.6 FMAs per cycle | 3.76 in steady state (iterations 8 to 56 of 64), 3.36 over the whole run | `make test` (`fma_loop_64`) |
| the same loop, 16-byte aligned | 3.6 FMAs per cycle | 3.76 in steady state, 3.36 over the whole run | `make test` (`fma_loop_16`) |
| gather, `vluxei64` with random indices over a 64 KiB table | 0.75 elements per cycle | 0.780 | `make test` (`gather`) |
| `vrgather.vv`, SEW 64, LMUL 8, indices inside their own row (target of the interface specification) | 0.75 elements per cycle | 1.04 at the ports of ev_perm, 1.01 at the top level (512 elements in 505 cycles) | `make test` (`perm_unit`, `vrgather_rate`) |
| unit-stride segment accesses on two register groups in turn (target of the interface specification) | 16 bytes per cycle | 32.00 | `make test` (`seg_rate`) |
| RTL line coverage | 90% | 100% (6,217 of 6,217) | `make ci` (coverage report), `make coverage` |
| RTL branch coverage | 90% | 100% (2,854 of 2,854), same run | `make ci` (coverage report), `make coverage` |
| leading-one prediction bound and correction at 16 bits | proved | proved by k-induction | `make formal` (`lop_bound`) |
| scoreboard hazard freedom at 4 IDs and 8 rows | proved | proved by 2-step induction and by a bounded run to depth 9 | `make formal` (`sb_hazard_induction`, `sb_hazard_bmc`) |
| the same with a second port counted from its read reports, as ev_sb counts the FMA, against the rows actually written | proved | proved by 6-step induction, an early release reached at step 8 | `make formal` (`sb_fixed_induction`, `sb_fixed_cover`) |
| mutants | 30 rows drawn, every survivor killed or proved equivalent, at most two waived | 40 rows, 39 killed, M042 waived as equivalent (M019 left the table with its line, M002 moved to the new entry ready) | `make mutants-ci` (the mutant stage of `make ci`) |
| CI on eight cores, with coverage | about 10 minutes for lint, elaboration and tests, half an hour for the whole run | 50 min 57 s (20,090 s of CPU) with no other heavy job, 183 of 183 checks passed | `.ci/run` |
| CI on two cores, empty `HOME` | under 90 minutes | not run with coverage; 84.9 minutes (8,202 s of CPU) on an earlier version without it | `taskset -c 0,1 bash .ci/run` |
| whole design at the ASAP7 slow corner, 2.5 ns, before placement | positive slack | +706.3 ps, no failing endpoint | `make synth` |
| port budgets of the units between blocks, 500 ps outside each port or a delay pair | no failing port | 10 ports fail with 534 port bits, worst −152.0 ps (the previous version: 21 port bits, worst −309.4 ps) | `make synth` (`budget.rpt`) |

## Synthesis and layout

Synthesis runs at the ASAP7 slow corner at 2.5 ns, before placement, with
ideal clocks and wires. How each run was made, its paths and the earlier runs
are in the verification plan (`doc/verification.rst`, Synthesis and layout).

| unit | RTL of the run | cells | flip-flops | worst slack | make target |
|---|---|---|---|---|---|
| whole design | this version before the held flush step of the page checker | 1,582,141 (203,000 µm², 21 fakeregfile macros) | 149,323 listed by `syn/summary.py`, which leaves out the lanes' second register banks | +706.3 ps, from ev_perm's engine into its compare data register, no failing endpoint, 1 h 49 min, 5.8 GB | `make synth` |
| one lane (lane 0) with its units | this version's lane, before the last ev_seq changes | 223,665 | not counted | +782.3 ps, unit-alone port check passes with the shared write pairs | `make synth-lane` |
| ev_lsu | this version | 247,897 (21 macros) | not counted | +631.2 ps, unit-alone port check fails 2 ports (`chk.ready` and `mmu.flush_req`, −157.7 ps each), the delay pairs hold, 49 min, 5.0 GB | `make synth-lsu` |
| ev_sb (ev_sb_core) | this version | 89,896 | 4,451 | +888.7 ps, unit-alone port check passes, 4 min 28 s, 0.85 GB | `make synth-sb` |
| ev_perm | this version | 194,132 | 19,785 | +717.6 ps, unit-alone port check passes | `make synth-perm` |
| ev_red | this version | 71,644 | 5,348 | +909.8 ps, unit-alone port check passes | `make synth-red` |
| ev_seq | this version | 67,202 | 11,867 | +1,115.6 ps, unit-alone port check fails 4 ports, all of the core's issue port into the decode, 1 min 56 s, 0.35 GB | `make synth-seq` |
| ev_fma | the same logic, since split into two halves | 42,406 | 2,582 | +765.8 ps | `make synth-fma` |
| ev_ialu | the same as now | 35,648 | 2,234 | +698.7 ps | `make synth-ialu` |
| ev_fdiv | before the flop of its rounding-step flag | 35,424 | 1,749 | +885.0 ps | `make synth-fdiv` |
| ev_cvt | the same as now | 23,742 | 1,887 | +1,115.8 ps | `make synth-cvt` |
| ev_cmt | this version | 6,480 | 1,105 | +1,373.4 ps, unit-alone port check passes | `make synth-cmt` |

Every unit is laid out on its own with 500 ps outside each port, so `make
synth` also checks every signal between the units of `ev_top` against that
split (`syn/budget.tcl`, `budget.rpt`). These ports fail the check.

| instance | port | worst slack | the side that spends it |
|---|---|---|---|
| `g_lane[0..3]` | `uop.valid` | −152.0 ps | ev_seq's offer valid and ev_top's gating, at 652 ps |
| `g_lane[0..3]` | `uop.uop` (132 of 135 bits) | −60.1 ps | ev_seq, which now shows the chosen offer buffer's head through a read mux, at 560 ps |
| `u_seq` | `uop.ready` | −100.8 ps | the lanes' unit readies and ev_top's pick by the micro-op's unit, at 601 ps |
| `u_lsu` | `vrf_wr.valid` | −31.1 ps | the lanes, which now take a shared row on their own ready |

This run was made on this version before the held flush step of the page
checker (one flop and the step stage's hold), which ev_lsu_chk alone times
with `chk.ready` at 437.5 ps. The rows of the previous version's list for
the lanes' load write valid, the divide write agreement, ev_cmt's
`resp_in.ready` and `resp_in.spare`, `chk.ready` and the LSU's `vrf_wr.row`
pair now pass. The micro-op channel has moved from the receiving side to the
sending side: the 135-bit micro-op no longer leaves an output register, so
the bit count of the failures grew although the worst slack halved.

`make pnr` lays the design out block by block with the stock OpenROAD flow,
from one configuration (`syn/pnr/config.mk`) and one constraint file
(`syn/pnr/constraint.sdc`). The requirements limit a block to 40,000 cells, so
a unit above that is laid out as its children, with its own logic in a parent
block that places them as macros (ev_fma as `fma_front` and `fma_back`, ev_seq
as `seq_iq` and `seq`, ev_lsu_rd as four stages and ev_lsu_wr as five, ev_perm's row pipeline as its
two stages), and ev_sb at a reduced size, as its core at 8 IDs. A block passes
with at most 40,000 cells, every net routed, no router DRC violation and no
negative setup or hold slack at WC and BC (`syn/pnr/report.py` after
`make pnr-<block>`). Inputs have a maximum delay of 500 ps and a minimum of
60 ps, outputs 500 ps and 30 ps, except the eight delay pairs of
`syn/pnr/port_budget.tcl`, each with its reason and wire allowance (the LSU's
answer into ev_cmt, `chk.instr` into the page checker, and the row and ready
of the three shared write ports across the lane's owner select).

`make pnr` lays out two blocks at once (`PNR_JOBS`), each on half the cores
that `nproc` reports, children before their parents. Detailed routing takes
about 0.35 GB per thousand cells, so a block of more than 20,000 cells after
synthesis is laid out with no other block beside it. Every unit of `ev_top`
is in a block, with these exceptions:

- `ev_top`'s own gates are in no block: the status outputs `mem_busy_o` and
  `drained_o`, the AND of the lanes' readies and the valid gating of the six
  shared ports, the pick of the micro-op ready and the divide issue and write
  agreement. Only `make synth` times them, with its port budget check.
- ev_sb is laid out at 8 IDs, not 16 (`sb`, ev_sb_core). Its wrapper ev_sb
  holds only wiring.
- The `lane` block is lane 0. Lanes 1 to 3 differ from it only in what their
  `LANE` parameter selects (the operand exchange's source words and the slots
  of the lane's mask bits), and they are not laid out.

Blocks laid out on this version's flow settings (`make pnr-<block>`, report
lines of `syn/pnr/report.py`):

| block | cells after synthesis (limit 40,000) | cells after layout | utilization | WC setup / hold (ps) | BC setup / hold (ps) | DRC | run time | result |
|---|---|---|---|---|---|---|---|---|
| `red_fsum` | 34,897 | 37,156 | 42.0% | +530.2 / +56.5 | +1,329.9 / +21.4 | 0 | 80.1 min, 12.0 GB | pass |
| `red_int` | 5,634 | 6,012 | 41.2% | +696.6 / +12.7 | +1,156.7 / +32.5 | 0 | 14.6 min | pass |
| `mask_join` | 77 | 454 | 35.1% | +1,365.4 / +102.3 | +1,439.3 / +95.9 | 0 | 2.2 min | pass |
| `cmt` | 6,437 | 8,016 | 45.7% | +1,009.6 / +16.6 | +1,334.3 / +26.3 | 0 | 42.6 min on two cores | pass |
| `red` (parent of `red_fsum` and `red_int`) | 21,003 with the 2 macros | not finished | 40% with the macros' area, 202.7 µm die | after global routing +567.6 / +47.3 | | 8,422 after the first pass | stopped after 68 min | fail, see Known issues |

`v0_bcast` (692 cells, +1,517.0 / +8.6 ps at WC, +1,771.2 / +28.6 ps at BC,
5.3 min) and `lane_join` (12 cells, 2.2 min) passed on this version's RTL
under the settings before the pin spacing change, which `make pnr` lays out
again. The earlier runs below were made under the earlier settings, in which
a child could route on M6 and M7, so a parent cannot place their abstracts
and every child among them must be laid out again.

| block | cells after synthesis | cells after layout | utilization | WC setup / hold (ps) | BC setup / hold (ps) | DRC | result then | RTL since the run |
|---|---|---|---|---|---|---|---|---|
| `cvt` | 24,123 | 24,878 | 41.2% | +945.7 / +42.6 | +1,539.2 / +33.5 | 0 | pass | unchanged |
| `ialu` | 36,941 | 39,771 | 42.1% | +327.0 / +54.0 | +1,248.0 / +24.7 | 0 | pass | unchanged |
| `fdiv` | 35,884 | 36,983 | 41.0% | +59.7 / +91.6 | +1,353.4 / +48.9 | 0 | pass | changed (a flop for the rounding-step flag) |
| `lsu_rd_asm` | 15,334 | 17,425 | 44.0% | +820.1 / +38.9 | +1,191.7 / +30.2 | 0 | pass | changed (the load write queue) |
| `fma_front` | 20,259 | 21,872 | 41.9% | +624.9 / +42.7 | +1,386.6 / +32.0 | 0 | pass | unchanged |
| `fma_back` | 22,939 | 25,611 | 43.2% | +440.6 / +38.7 | +1,527.5 / +28.8 | 0 | pass | unchanged |
| `lane_red` | 20,302 | 20,991 | 41.6% | +492.7 / +47.2 | +1,039.7 / +34.1 | 0 | pass | changed (registered reduction rows and fields) |
| `vrf_bank` | 17,612 | 17,977 | 41.3% | +690.0 / +43.2 | +1,081.0 / +31.4 | 0 | pass | unchanged |
| `seq_iq` | 25,505 | 28,809 | 43.9% | +832.8 / +79.3 | +1,394.6 / +42.5 | 0 | pass | changed (the queue head register) |
| `lsu_chk` | 34,105 (16 macros) | 47,955 | 44.9% | +298.2 / +103.6 | +1,168.7 / +23.4 | 0 | pass | changed (entry closed from a register at a flush, the held flush step) |
| `sb` | 29,381 | 30,803 | 41.6% | +754.9 / +69.1 | +1,670.3 / +34.9 | 0 | pass | unchanged |
| `lsu_rd_req` | 32,114 | 44,141 | 27.5% | +121.1 / +102.7 | +867.6 / +19.0 | 0 | pass | unchanged |
| `lsu_rd_row` | 32,620 | 44,812 | 21.9% | +12.9 / +79.4 | +821.8 / +36.0 | 0 | pass | changed (the load write port register) |
| `lsu_rd_pick` | 12,717 | not finished | 40% | | | | global routing congested | unchanged |

The write pipe's children went through the flow's synthesis step only:
`lsu_wr_seglow` 29,416 cells, `lsu_wr_seghigh` 21,363, `lsu_wr_rows` 22,225,
`lsu_wr_ag` 12,442 and `lsu_wr_beat` 11,148. `seq`, `perm_plan`, `perm_pass`,
`perm_cmp`, `perm_mwr` and the parents `vrf`, `lane`, `perm` and `lsu` have
not been laid out. As one block the write pipe (`ev_lsu_wr`) came to 112,309
cells with 3 macros, so it is laid out as five children in the `lsu` parent
(its address generator, row reader, the two halves of its store interleave and
its beat stage). The store interleave alone came to 47,238 cells, so its banks
are split by stream row into `lsu_wr_seglow` and `lsu_wr_seghigh`. A block
placed in its parent ties the power rails of its RAM macros to its own grid
(`syn/pnr/block_pdn.tcl`). `syn/pnr/pin_util.py` now puts pins on every track
before it lowers a block's utilization, and counts a parent's children from
their abstracts.

## Building and testing

The tools are Verilator 5.052, slang 11, Verible (`verible-verilog-format`
built from its sources of 2026-06-09, which carry no release number), Yosys
0.69 with SymbiYosys 0.68, eqy and OpenSTA 3.1.0, Icarus Verilog 13 for the
netlist reset check, OpenROAD 26Q2 with the OpenROAD flow and its ASAP7
platform (in `FLOW_HOME`) for `make pnr`, and Python 3.11 with softfloatpy
1.2.3.post1 and docutils 0.19. The RVV test programs are built with
gcc-riscv64-unknown-elf 14.2 and run bare-metal on Spike 0.0.5.dev20 (the PyPI
package `spike`, which carries the Spike RISC-V ISA Simulator and
`libriscv.so` and needs `dtc` from Debian's `device-tree-compiler`).
`make traces` writes their committed traces in `dv/tests/traces`, so CI
neither installs nor runs Spike.

CI calls `.ci/run`, which installs what the run needs and runs `make ci` with
one job per core it may use (`nproc`). `make ci` runs these in one run that
ends with one `N passed, N failed` line:

| target | what it checks |
|---|---|
| `make lint` | Verible format of every file under `rtl/` (`rtl/verible.flags`), Verilator `-Wall` and slang on `rtl/ev_top.f`, and again with the bound checkers of `rtl/ev_top_chk.f`, waivers with their reasons in `rtl/lint.vlt` and `rtl/lint_chk.vlt` |
| `make elab` | Yosys reads each unit and then `ev_top`, and finds no latch, combinational loop, undriven or multiply driven net |
| `make formal` | the SymbiYosys proofs of `formal/` |
| `make docs` | docutils builds every page of `doc/` without a warning |
| `make test` | the unit tests of `dv/tests.list` and the top-level tests of `dv/tests/top.list` |
| `make mutants-ci` | every row of `dv/mutants/mutants.tsv` on a copy of the tree, against its test (see `doc/mutants.rst`) |

`make test` runs on testbenches built with line coverage, so every test runs
once, and the run ends with the coverage report, which fails below 90% of the
RTL's lines or branches or on a test-plan cover bin neither hit nor listed as
unreachable (`dv/coverage_exclusions.txt` gives every exclusion with its
reason). `make ci CI_COVERAGE=0` runs the same tests on plain testbenches
without the report. Outside CI run `make accuracy`,
`make test-top-long`, `make traces`, `make synth` and `make synth-<unit>`,
`make pnr` and `make pnr-<block>`, `make ready-cone`, and `make netlist-sim`
and `make netlist-xreset` on the whole netlist or with `UNIT=<unit>`
(`make netlist-units` runs both on every unit).

`dv/tests/top_long.list` (`make test-top-long`) holds the tests that run only
outside CI: the long streams `random_long`, `random_units_long`,
`random_segidx_long`, `random_review_long` and `random_wrport_long`, the whole
`int_fixed` trace (`trace_int_fixed_full`, of which CI replays the first 543
instructions), and further seeds of tests that CI runs with fewer (the random
streams, `hazards`, `fixed_point`, `perm` and the FMA tests), among them 20
seeds of every random stream of the CI list, and the full dependency crosses
(`dep_*_full`, `random_dep_long`). All 350 of its lines passed (1,074 s on
five jobs) on the previous version (6ecfe6e), and the list has not been run on
this version. The 20 seeds of `random_store_war`, which that run did not have,
pass when run alone. Unit tests have no long form. `dv/known_failures.list`
names tests that fail and do not fail CI, and holds none.

## Known issues

- **Port budgets between units.** `make synth` fails its port budget check
  on 10 ports with 534 port bits, worst −152.0 ps (`budget.rpt`; the previous
  version failed 21 port bits, worst −309.4 ps). What is left is the
  micro-op channel between ev_seq and the lanes (`uop.valid` −152.0 ps,
  `uop.uop` −60.1 ps, `uop.ready` −100.8 ps), whose cut moved the failure from
  the lanes' ready side to ev_seq's offer side, and the LSU's `vrf_wr.valid`
  into the lanes (−31.1 ps). The run was made before the page checker's held
  flush step and has not been repeated on the final tree. This is a miss after
  three runs with fixes. ev_seq alone still fails its own issue port, whose
  inputs feed the decode (`make synth-seq`, 4 ports, worst `issue_insn_i` at
  −384.4 ps), because registering them would make the scalar answer four
  cycles; the block constraints give those inputs 2,000 ps.
- **Layout.** `make pnr` does not pass. Of the 35 blocks, four passed on
  this version's flow settings and `red` was stopped. `v0_bcast` and
  `lane_join` passed before the pin spacing change. The children in the table
  of earlier runs were laid out when a child could still route on M6 and M7,
  so a parent cannot place their abstracts and they must be laid out again.
  The `red` parent, the first parent to be tried, was stopped in
  detailed routing after 68 minutes (8,422 violations after the first pass,
  15.1 GB): its clock tree reaches its flip-flops 291 ps after the clock port
  at BC, so every input needed about 230 ps of buffers to meet the 60 ps
  minimum input delay, and clock tree synthesis placed 16,614 hold buffers.
  A denser floorplan made hold worse. No parent has passed, so the `vrf`,
  `lane`, `perm`, `red`, `lsu` and `seq` parents remain misses, and clock skew
  between blocks is not counted. The write pipe's five children, `lsu_rd_pick`
  and the perm children have not been laid out. `v0_bcast` meets hold only
  with 806 hold buffers, because one minimum input delay serves both corners.
  A full `make pnr` takes many hours on eight cores: `red_fsum` alone took
  80 minutes and 12.0 GB.
- **Netlist checks.** The whole netlist needs more memory than the 23 GB machine
  has, so `make netlist-sim` and `make netlist-xreset` run per unit, with the
  wiring between units left as RTL. The reset check passes on every unit, but
  only the netlists of ev_ialu, ev_cvt and ev_fma have the logic of the current
  RTL, and `make netlist-sim` has passed only on ev_cmt and ev_cvt.
- **CI time.** With coverage on, the last `.ci/run` took 50 min 57 s on
  eight cores, against the half hour aimed at, and 20,090 s of CPU, which on
  two cores is at least 167 minutes against the 90 of the target (not run on
  two cores).
- **Gather margin.** `gather` is only about 4% over its target (0.780 elements
  per cycle in `make test`). With 32 read slots, each held about 42 cycles, the
  ceiling is about 0.76 to 0.78 per cycle.
- **Reductions.** ev_red reads its source rows through one register-file port,
  so a lane steps through R rows in about R cycles rather than R/2. The ordered
  sums hold their sources for the length of their adds.
- **Permutation unit.** It runs one instruction at a time and writes its first
  row after its last source row is read, so a chain through a slide or gather
  waits for the whole source group. Short compares issue at two per round trip
  through the lane pipeline (0.037 per cycle into one mask register,
  `rev_compare_rate`).
- **Pending scalar answers.** A pending `vmv.x.s`, `vfmv.f.s`, `vcpop.m` or
  `vfirst.m` holds the responses of younger instructions, and the fourth younger
  instruction waits for the value (`rev_pending_value`).
- **Indexed accesses** keep entry closed until their answer, which waits for the
  older writers of the index rows. A gather behind a `vdivu` of its index at
  LMUL 4 was answered 335 cycles after acceptance (`rev_idx_window`, design
  review R26).
- **Strided and indexed segment accesses** move one field per transfer, by design.
- **Area.** ev_sb computes the limits of all 16 IDs every cycle (89,896 cells
  in `make synth-sb`) and cannot shrink until its interface changes. The shared
  ev_fdiv recurrence is no smaller than the per-slot unit it replaced, and the
  ev_ialu multiplier is an AND array without Booth recoding.
- **Wide extensions.** `vzext` and `vsext` by 4 and 8 register their source at
  whole-group rate, so a younger writer of that source waits until they retire.
- **Reference model.** It cannot predict results that rest on bytes an unordered
  indexed store left open, so every random stream skips such draws and counts them.
- **Design review tests in part.** No run gives the gather figure for a 1 MiB
  table (R11).
- **slang on unit testbenches.** No make target runs slang on a testbench.
  slang stops on the testbenches of ev_cmt and the page checker (names used
  before their declaration), ev_seq (assignment patterns without a type, and a
  name used before its declaration) and ev_lsu (files without a time scale
  beside files with one). Verilator builds and runs all of them.
- **v0 wait of masked accesses.** `mask_fma_v0`, `mask_fma_v0_late` and
  `mask_noaccess_random` still pass when the LSU uses its v0 copy after three
  free cycles of the v0 limit instead of four (a planted fault in
  `ev_lsu_v0`). `mask_fma_v0_late` chains the FMA writer of v0 behind a slow
  load, so the masked access is already waiting for v0, and the fault only
  moves its first transfer one cycle earlier. No test yet catches the fault.
  The verification plan (Planted faults) gives the runs.
- **Mutant M042** survives and is waived as equivalent, proved by a miter in ABC
  and a bounded run because eqy cannot match its registers (`doc/mutants.rst`).
