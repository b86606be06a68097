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
- Integer, widening integer, FP and widening FP reductions. Each lane reduces
  its own elements on its own FMA, IALU or CVT in the cycles its micro-ops
  leave free (the lane tree), and the reduction unit combines the four lane
  results and the scalar. The unordered sums follow a fixed association order
  (a tree over each lane's rows and slots, then across the lanes), and the
  ordered sums run element by element at one add per FMA latency.
- Chaining at the granularity of one 256-bit row through a per-row scoreboard.
- Unit-stride, strided, indexed (ordered and unordered, index EEW 8 to 64),
  segment (unit-stride, strided, indexed and fault-only-first, nf 2 to 8),
  whole-register, mask and fault-only-first loads and stores with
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

It runs `make lint` (Verible's format check of every file under `rtl/` in the
style of `rtl/verible.flags`, then Verilator `-Wall` and slang on the shipped file list, and
again with the bound checkers of `rtl/ev_top_chk.f` added, with the waivers and
their reasons in `rtl/lint.vlt` and, for the checkers, `rtl/lint_chk.vlt`), `make elab` (Yosys reads each unit
on its own and finds no latch, combinational loop, undriven or multiply
driven net, then checks the nets of `ev_top` and the loops across units, all
in parts side by side), `make formal` (the SymbiYosys proofs), `make docs` (docutils
builds every page of `doc/` without a warning), the unit and top-level tests
of `make test` (listed in `dv/tests.list` and `dv/tests/top.list`) and the
mutants of `dv/mutants/mutants.tsv` (deliberate test bugs, applied to
copies only, see `doc/mutants.rst`), all in one run that ends with one
`N passed, N failed` line. The mutant rows of a unit share one copy of the
tree, in which each row's line is rewritten as a schema that behaves as the
row's new text when a selection file in the copy names the row and as the old
text otherwise. The selection and the rewritten lines exist only in that copy,
so each unit's testbench is built once for all its rows. A row named in
`dv/mutants/cases.txt` runs only the cases of its test that reach its line
(the ev_red rows run only the FP sums). `make mutants-ci
MUTANT_JOBS=3` took 27.1 minutes and 4,715 s of CPU on the shared machine,
with 40 rows killed and M042 waived. With `make ci CI_COVERAGE=1`, every unit and
top-level test runs once on a testbench built with line coverage, and the
run ends with the coverage report of `make coverage`, which fails below its
limits. The default is `CI_COVERAGE=0` (plain tests, no report) until the
report has passed a whole run. `.ci/run` installs what the run needs and calls `make ci` with one job
per core it may use (`nproc`, which follows `taskset`). The 5,000-instruction
streams `random_long`, `random_units_long`, `random_segidx_long`,
`random_review_long` and `random_wrport_long` and the whole `int_fixed` trace
(`trace_int_fixed_full`, of which CI replays the first 543 instructions as
`trace_int_fixed`) run only in `dv/tests/top_long.list` (`make test-top-long`),
beside further seeds of tests that CI runs with fewer seeds. The unit tests
of `dv/tests.list` run whole in CI and have no long form, because their builds
and not their runs take most of their CPU time. Other targets are `make synth` and the
single-unit runs `make synth-seq`, `synth-sb`, `synth-cmt`, `synth-fma`,
`synth-ialu`, `synth-cvt`, `synth-fdiv`, `synth-perm`, `synth-red`, `synth-lane` and `synth-lsu`,
`make ready-cone` (the input cones of one lane's shared port readies in
Yosys), `make netlist-sim` and `make netlist-xreset` on the netlist of
`make synth` or, with `UNIT=<unit>`, on one unit's netlist
(`make netlist-units` runs both on every unit), `make pnr`,
`make coverage` (the tests of `make test` and the coverage report alone),
`make accuracy`, `make traces` and `make test-top-long`.

The tools are Verilator 5.052, slang 11, Verible (`verible-verilog-format`
built from its sources of 2026-06-09, which carry no release number), Yosys
0.69 with SymbiYosys, OpenSTA and Python 3 with softfloatpy. The traces of the RVV test programs were made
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
| FMA-loop throughput, 64-byte aligned arrays | 3.6 FMAs per cycle | 4.00 executed in the lanes in steady state (iterations 8 to 56 of 64), 3.58 over the whole run | `make test` (`fma_loop_64`) |
| FMA-loop throughput, 16-byte aligned arrays | 3.6 FMAs per cycle | 3.76 executed in the lanes in steady state (iterations 8 to 56 of 64), 3.39 over the whole run | `make test` (`fma_loop_16`) |
| Answer of a unit-stride access that hits | 3 cycles after acceptance | 3 cycles | `make test` (`answer_latency`) |
| Unit-stride segment loads, nf 2 to 8 at EEW 8 and 64, 40-cycle memory, no back-pressure, at the top level | 16 bytes per cycle | 32.00 in steady state at every shape, every byte of the range once at the port, in unit-stride bursts | `make test` (`seg_rate`) |
| Unit-stride segment stores, same shapes and memory | 16 bytes per cycle | 32.00 in steady state at every shape, every byte of the range once at the port, in unit-stride bursts | `make test` (`seg_rate`) |
| Unit-stride segment loads, 24 back to back per shape, nf 2 to 8 at EEW 8 and 64, 40-cycle memory, in the LSU unit testbench | 16 bytes per cycle | 32.0 at every shape, from the first R beat to the last, with 32 bytes per R beat | `make -f dv/unit/lsu/lsu.mk lsu-perf` |
| Unit-stride segment stores, same shapes and memory, in the LSU unit testbench | 16 bytes per cycle | 32.0 at every shape, from the first W beat to the last, with 32 bytes per W beat | `make -f dv/unit/lsu/lsu.mk lsu-perf` |
| Gather throughput (vluxei64, random indices over a 64 KiB table in 4 KiB pages) | 0.75 elements per cycle | 0.780 elements written to the lanes per cycle | `make test` (`gather`) |
| vrgather.vv, SEW 64, LMUL 8, indices inside their own row, at the ports of ev_perm | 0.75 elements per cycle | 1.10 | `make test` (`perm_unit`) |
| vrgather.vv, SEW 64, LMUL 8, indices inside their own row, eight in a row at the top level | 0.75 elements per cycle | 1.09 (512 elements in 468 cycles) | `make test` (`vrgather_rate`) |
| ev_fma alone at the ASAP7 slow corner, 2.5 ns, before placement, with the lane's tag and a fifth of the period outside each port | positive slack | 42,406 cells (5,120 µm², 2,582 flip-flops), +765.8 ps worst slack, from an operand input into the first stage's slice register | `make synth-fma` |
| Whole design at the ASAP7 slow corner, 2.5 ns, before placement | positive slack | 1,508,338 cells (192,000 µm², 142,119 flip-flops, 21 fakeregfile macros), −221.9 ps worst slack and 16,384 failing endpoints (missed, second attempt; −969.5 ps and 18,779 endpoints in the first). Every failing endpoint is a register-file bank flip-flop in a lane. The worst path starts at ev_perm's mask writer and runs through the shared write ports' chain of design review R44 (the four-lane AND of the `perm_wr` readies, each lane's write arbitration, the AND of the `red_wr` readies, the divide buffer's ready and `fdiv_wr_go`) into a bank's write address. The read-port chain of the first run is gone. Run on the tree before the store interleave, the pick change of R38 and the registered write owners of R44, in 2 h 04 min, at most 7.97 GB, and not run again since | `make synth` |
| ev_sb_core alone at the ASAP7 slow corner, 2.5 ns, before placement | positive slack | 89,622 cells (4,188 flip-flops), +616 ps worst slack, from a progress input to a read front | `make synth-sb` |
| ev_perm alone, same conditions, with the row pipeline split into its plan and pass stages | positive slack | 187,113 cells (18,317 flip-flops), +680.6 ps worst slack, from the engine's body flag to the value register | `make synth-perm` |
| ev_lsu alone, same conditions, before the store interleave (not yet run after it) | positive slack | 206,216 cells (23,751 flip-flops, 21 fakeregfile macros), +687.9 ps worst slack, from the checker's instruction input through the range multiply of a segment access into its step register. The segment buffer of the read pipe accounts for most of the 55,082 cells over the run before it | `make synth-lsu` |
| ev_fdiv alone (one carry-save recurrence shared by the SIMD slices), same conditions, with the lane's tag | positive slack | 35,424 cells (4,020 µm², 1,749 flip-flops), +885.0 ps worst slack, from the element width register of slice 0 into that slice's integer result register. The per-slot unit it replaced counted 27,032 cells inside the lane run below, so sharing the recurrence has not made the unit smaller | `make synth-fdiv` |
| One lane (lane 0) with its units and its reduction engine, same conditions, with the registered grant of the shared read ports and the registered owners of the shared write ports | positive slack | 223,837 cells (20,652 flip-flops), +755.4 ps worst slack and no failing endpoint, from `fdiv_issue_ok_i` through the micro-op pick and the bank port addresses into the shared read response registers of ev_perm and ev_red (design review R45). Every bank flip-flop has more than 1 ns of slack. The run before the write owners, also before the pick change of R38, gave 222,132 cells and +626.4 ps on the same path (223,512 cells and +502.1 ps before the registered read grant) | `make synth-lane` |
| ev_red alone, same conditions | positive slack | 69,647 cells (4,866 flip-flops, its FMA 41,894 cells), +876.7 ps worst slack, from the sum engine's step counter into the first FMA stage | `make synth-red` |
| CI (`make ci`), 8 cores | about 10 minutes for lint, elaboration and tests, half an hour for the whole run, at most an hour with coverage | met for the whole run on the previous version: the CI of its landing took 1,616 s (26.9 minutes) on eight cores. This version was not run on eight idle cores. Coverage stays outside CI (`make coverage`, see Code coverage) | `.ci/run` |
| CI on two cores (`taskset -c 0,1 bash .ci/run`, empty `HOME`) | under 90 minutes | met: 84.9 minutes (5,096 s) with 8,202 s of CPU on a clean clone, all 139 checks passed, every mutant row killed but the waived M042, while a layout used four of the machine's other cores. The top-level build took 978 s (1,704 s of CPU), the mutant stage 957 s (1,356 s), the 120 top-level tests 2,155 s of CPU together. Stage times are in the CI section of `doc/verification.rst` | `.ci/run` |
| RTL line coverage, unit and top-level tests | 90% | 99.97% (5,859 of 5,861 lines), one whole run of all 14 unit tests and 122 top-level tests, on the RTL before the split of ev_fma | `make coverage` |
| RTL branch coverage, same runs | 90% | 99.8% (2,730 of 2,735 branches), same run | `make coverage` |
| Leading-one prediction bound and correction at 16 bits | proved | proved (k-induction) | `make formal` (`lop_bound`) |
| Scoreboard hazard freedom at 4 IDs and 8 rows | proved | proved by 2-step induction, and by a bounded run to depth 9 | `make formal` (`sb_hazard_induction`, `sb_hazard_bmc`) |

### Whole-design synthesis by unit

The units of the `make synth` run in the table above (ASAP7 slow corner,
2.5 ns, before placement, ideal clocks and wires). Cells and area include a
unit's submodules, and a lane holds ev_fma, ev_ialu, ev_cvt, ev_fdiv and the
register file with its two banks. ev_red is flattened into the top level, so
its cells are counted with the top's own logic. The worst slack is that of
the unit's endpoints, with the start of that path. Units whose endpoints all
have more than 1 ns of slack show ">1,000".

| unit | cells | area (µm²) | flip-flops | macros | worst slack (ps) | worst path starts at | make target |
|---|---|---|---|---|---|---|---|
| four lanes | 889,202 | 110,620 | 82,800 | 0 | −221.9 (bank write) | ev_perm's mask writer | `make synth` |
| ev_lsu | 205,884 | 31,733 | 23,751 | 21 | +840.5 | the write pipe's address generator | `make synth` |
| ev_perm | 190,001 | 22,800 | 18,317 | 0 | +514.3 | its mask writer | `make synth` |
| ev_sb | 89,907 | 10,100 | 4,188 | 0 | +918.1 | its write fronts | `make synth` |
| ev_seq | 56,478 | 7,500 | 9,356 | 0 | +896.1 | an issue stage's current instruction | `make synth` |
| ev_cmt | 6,598 | 901 | 1,003 | 0 | >1,000 | | `make synth` |
| ev_red and the top's own logic | 70,268 | 8,346 | 2,704 | 0 | +837.7 (ev_red's FMA), +865.7 (top) | ev_red's sum engine, ev_perm's mask writer | `make synth` |
| whole design | 1,508,338 | 192,000 | 142,119 | 21 | −221.9 | ev_perm's mask writer | `make synth` |

Inside the lanes, the endpoints of ev_fdiv have +378.5 ps and the lane's own
logic +280.1 ps at worst, both on paths from the same start. ev_fma, ev_ialu
and ev_cvt have more than 1 ns at every endpoint.

### Netlist checks by unit

The whole netlist of `make synth` is too large for either netlist check on
this machine (see Known issues), so both run on the netlist of one unit at a
time. `make netlist-sim UNIT=<unit>` turns the netlist of the unit's synth
target into plain Verilog with every cell replaced by its Liberty function,
wraps it in a module with the unit's RTL ports, and builds the top-level
testbench with that module in place of the unit. Every other unit stays RTL
with its bound checkers, and only the replaced unit's checkers are left out.
It then runs `smoke` and one or two tests that work the unit, from
`dv/netlist/<unit>.list`.

The lane units (ev_fma, ev_ialu, ev_cvt and ev_fdiv) take their tag as a
type parameter, which is one bit by default. Their synth targets therefore
synthesize each of them through a wrapper in `syn/<unit>/` that gives it the
tag the lane gives it (`fma_tag_t` or `unit_tag_t`) under the unit's own port
names, so the netlist maps straight onto the RTL ports. The four lanes share
one module of each unit, so in `make netlist-sim` the netlist takes the
unit's place in every lane. The FMA netlist also takes the place of the
ev_fma inside ev_red's sum engine, whose tag is narrower than `fma_tag_t`.
Verilator connects that tag zero-extended and takes the low bits of the
result back, which is right only while the FMA carries its tag through
unchanged. The width warnings of that connection are hidden by `-Wno-lint`
of the testbench build, and the FMA build has not run.

Verilator inlines the unit netlist into each of the four lanes, so a lane
unit's netlist weighs four times in the build. With the ev_cvt netlist
(`make netlist-sim UNIT=cvt DVTOP_JOBS=4`) the Verilator process peaked at
4.52 GB, against 2.6 GB with the small ev_cmt netlist, and with its four compile
jobs beside it the build's processes held 7.56 GB together (sampled every
5 s). A larger lane unit can therefore need fewer compile jobs to stay
within a given memory.

`make netlist-xreset UNIT=<unit>` compiles the
unit netlist in Icarus with the platform's cell models, so every flip-flop
starts at X. It holds `rst_ni` low for one rising edge, the shortest reset
the specification allows, with every other input at 0, then releases it.
Every bit of the unit's control outputs listed in
`dv/netlist/xreset_outputs.list` is checked after that edge (cycle 0) and in
each of the 16 cycles after release (cycles 1 to 16), and the log names every
bit that is X and its cycle.

The cell models give X wherever logic reconverges on an unknown value, so a
bit can be X in simulation although the gates give it one value from every
starting state. `dv/netlist/xreset_tb.py` therefore runs a proof in Yosys for
every bit and cycle that is X, and the check passes only when each of them
is proved 0 or 1. A bit that is X in cycle 0 and is driven by a flip-flop on
`clk_i`, directly or through buffers and inverters, is decided by
`make netlist-reset-d UNIT=<unit> D_NET=<net> VALUE=<v>`. It cuts the
flip-flops open and proves that the D input is v whenever `rst_ni` is low,
with every input and flip-flop free, so the flip-flop takes v at the reset
edge from any state. Every other X bit, one driven through logic from several
flip-flops or one that is X in a later cycle, is proved as the output bit
itself by `make netlist-reset-out UNIT=<unit> OUT_BIT=<bit> CYCLE=<n>
VALUE=<v>`. That proof unrolls the netlist over the reset edge and the n
cycles after release, starts every flip-flop from a free value and holds the
inputs at 0 as the simulation does. Before unrolling, the netlist is cut
down to the part that can reach the bit by then. A flip-flop n stages back
from the port (n = 1 when only gates lie between) can reach the bit in
cycle n - 2 at the earliest, and then only through the value it powered up
with. The proof keeps the gates to the port, and the logic of the D inputs
of the flip-flops up to n = CYCLE + 1, and deletes every other cell. The D
inputs of the flip-flops at the cut are then free in every step, which can
only add behaviours, so the cut never makes a false proof and leaves the
bit's function in that cycle unchanged. The cut is made with the cells as
black boxes, and only the remaining cells are given their Liberty
functions, because flattening those functions over the whole lane netlist
took 6 GB before the proof began. `make netlist-reset-d` is cut the same
way, to the gates between the flip-flops and the D net. A value the output
proof finds is therefore the bit's value in that cycle from every state the
netlist can power up in, which is what the simulation would show without
the pessimism of X. We
prove the output bit rather than every flip-flop in its input cone, because
a cone often holds data flip-flops that are not reset and are masked by a
control bit, and those would fail a proof that the output does not depend
on. Yosys steps every flip-flop once per time step, which matches the
netlist only when every flip-flop is clocked by `clk_i`, so the output proof
first asserts that every sequential cell is a rising-edge flip-flop on
`clk_i` and fails otherwise. Each value is tried as 0 and then as 1. A
proof that ends without a result (a Yosys error, its 30-minute time-out or
more memory than `PROOF_MEM_GB`, 8 GB by default), a bit that is proved
neither 0 nor 1, more than 64 proofs, a simulation log without its end line
and any line of it that the script does not read fail the check, as does a
listed output that the netlist lacks. Once one cycle of a bit has failed,
its later cycles are not tried, because their proofs are longer and the
check has already failed. `make netlist-units` runs both checks
on every unit.

The unrolled proof grows with every cycle, because each step brings in the
D logic of one more stage of flip-flops. On the lane netlist it took 15,211
variables in cycle 0 and 5.35 million in cycle 4, with 5.2 GB, so cycle 16
is out of reach. For a bit listed in `dv/netlist/xreset_hold.list`, the
cycles from 2 on are therefore proved by induction. The list names nets of
the netlist and the value each holds after release. Each of those nets is
first proved to have its value in cycle 1 by `make netlist-reset-out`. Then
`make netlist-reset-hold UNIT=<unit> OUT_BIT=<bit> HOLD='<net>=<v> ...'
VALUE=<v>` proves one step from any state in which the held nets have their
values, with `rst_ni` high and the inputs at 0: in the next cycle they have
them again and the bit is v. Together these give the bit's value in every
cycle from 2 on, not only up to cycle 16. We choose the nets by reading the
RTL, which decides only whether the proof can succeed. A net that does not
keep its value, or a set that leaves the bit open, fails the check. For
`fdiv_wr_ready_o` of the lane they are the divide buffer's owner bits of
both banks and of v0 and its wait bit, because the buffer can take a bank
only after it has waited on it (`fdiv_wr_next_i`). Synthesis removed its
hold bits as constant.

The output proof was also run by hand on the
ev_cmt netlist with a made-up simulation log that named four bits. A bit
driven by a flip-flop was proved through its D input, `resp_in.ready` in
cycle 0 and `drained_o` in cycle 2 were proved 0 as output bits, which
agrees with the simulation, and bit 3 of `resp_value_o`, a data bit that is
not reset, was proved neither 0 nor 1 and failed the check.

The ev_fma and ev_fdiv rows are of the RTL of commit f7e007c, synthesized
and checked with the flow of this tree. ev_fma has since been split into its
two layout halves, so its row is of the older RTL. The ev_ialu and ev_cvt rows
are of the RTL of commit df1c675. The other netlists were
synthesized from the RTL of commit d990599, one synthesis at a time on a
machine shared with other builds, and the reset check was run on them. The
netlist-sim results are of the netlists of commit 06b6e67. The sb netlist is
ev_sb_core with the eight progress ports of `make synth-sb`, which replaces
ev_sb_core inside ev_sb. The perm and red netlists are those of the
flat-port synthesis wrappers, and `syn/netlist/ev_perm_net.sv` and
`ev_red_net.sv` map them back onto the units' interfaces. The lane netlist
is lane 0, and lanes 1 to 3 stay RTL. The lane was synthesized again from
the RTL of commit f1bb71f, beside a layout and a testbench build, and its
row gives that run. The reset checks of the other units were not run again
after the proofs were cut down, and of them only the sb check needed a
proof. Since commit d990599 only the bound checkers of ev_cmt, ev_sb and
ev_perm have changed, so their netlists stand for the current RTL. ev_seq
and ev_lsu have changed since, and so has the ev_fma inside ev_red's sum
engine, so their rows are of the older RTL. Since commit f1bb71f the lane
has changed only in its ev_fma, which was split into two halves.

| unit | netlist (cells, flip-flops, worst slack) | synthesis time, peak memory | netlist-sim tests | netlist-sim result | xreset outputs checked | bits X in simulation | bits proved | xreset result | make targets |
|---|---|---|---|---|---|---|---|---|---|
| ev_fma (ev_fma_syn) | 42,406 cells, 2,582 flip-flops, +765.8 ps | 6 min 4 s, 0.89 GB | `smoke`, `fma_fp16`, `fma_fp64` | not run | 1 (1 bit): `out_valid_o` | none | none needed | pass, 21 s and 0.48 GB | `make synth-fma`, `make netlist-sim UNIT=fma`, `make netlist-xreset UNIT=fma` |
| ev_ialu (ev_ialu_syn) | 35,648 cells, 2,234 flip-flops, +698.7 ps | 4 min 19 s, 0.25 GB | `smoke`, `int_extremes`, `fixed_point` | not run | 1 (1 bit): `out_valid_o` | none | none needed | pass, 15 s and 0.41 GB | `make synth-ialu`, `make netlist-sim UNIT=ialu`, `make netlist-xreset UNIT=ialu` |
| ev_cvt (ev_cvt_syn) | 23,742 cells, 1,887 flip-flops, +1,115.8 ps | 1 min 49 s, 0.21 GB | `smoke`, `fp_convert` | pass (both), build 18 min 40 s and 4.52 GB | 1 (1 bit): `out_valid_o` | none | none needed | pass, 15 s and 0.27 GB | `make synth-cvt`, `make netlist-sim UNIT=cvt`, `make netlist-xreset UNIT=cvt` |
| ev_fdiv (ev_fdiv_syn) | 35,424 cells, 1,749 flip-flops, +885.0 ps | 7 min 32 s, 0.27 GB | `smoke`, `trace_fp_cvt_div`, `wrport_div` | not run | 3 (3 bits): `in_ready_o`, `out_valid_o`, `out_soon_o` | none | none needed | pass, 24 s and 0.40 GB | `make synth-fdiv`, `make netlist-sim UNIT=fdiv`, `make netlist-xreset UNIT=fdiv` |
| ev_cmt | 6,762 cells, 1,003 flip-flops, +1,113.9 ps | 7 s, 0.16 GB | `smoke`, `flags` | pass (both) | 8 (8 bits): `resp_in.ready`, `resp_in.spare`, `sb.free_valid`, `resp_valid_o`, `fflags_valid_o`, `vxsat_valid_o`, `drained_o`, `mem_busy_o` | none | none needed | pass | `make synth-cmt`, `make netlist-sim UNIT=cmt`, `make netlist-xreset UNIT=cmt` |
| ev_seq | 56,632 cells, 9,356 flip-flops, +668.4 ps | 3 min 24 s, not measured | `smoke`, `hazards` | not run | 13 (13 bits): `issue_ready_o`, `idle_o`, the valids of `resp`, `chk`, `ld`, `st`, `perm`, `red`, `sb.alloc` and `uop`, and the `v0_busy` of `chk`, `ld` and `st` | none | none needed | pass | `make synth-seq`, `make netlist-sim UNIT=seq`, `make netlist-xreset UNIT=seq` |
| ev_sb (ev_sb_core) | 89,622 cells, 4,188 flip-flops, +615.7 ps | 2 min 44 s, 0.84 GB | `smoke`, `chaining` | not run | 2 (560 bits): every bit of `src_lim_o` and `dst_lim_o` | 1: `src_lim_o[147]` (ID 5, source slot 1, bit 0) in cycle 0 | 1, proved 0 through its flip-flop (`make netlist-reset-d UNIT=sb D_NET=src_lim_o_DFFHQx4_ASAP7_75t_R_Q_134_D VALUE=0`) | pass | `make synth-sb`, `make netlist-sim UNIT=sb`, `make netlist-xreset UNIT=sb` |
| ev_red | 69,647 cells, 4,866 flip-flops, +876.7 ps | 2 min 52 s, 0.88 GB | `smoke`, `trace_reductions` | not run | 8 (11 bits): `instr_ready_o`, `busy_o`, the valids of the read request, write, both progress ports and done, and the four `lane_row_valid_o` bits | none | none needed | pass | `make synth-red`, `make netlist-sim UNIT=red`, `make netlist-xreset UNIT=red` |
| ev_perm | 188,925 cells, 18,317 flip-flops, +645.7 ps | 8 min 4 s, 1.60 GB | `smoke`, `perm` | not run | 10 (10 bits): `instr_ready_o`, `busy_o`, both credits, and the valids of the read request, write, both progress ports, done and value | none | none needed | pass | `make synth-perm`, `make netlist-sim UNIT=perm`, `make netlist-xreset UNIT=perm` |
| ev_lane (lane 0) | 223,303 cells, 20,652 flip-flops, +782.5 ps | 22 min 38 s, 3.49 GB | `smoke`, `fma_loop_64` | not run | 31 (34 bits), listed | 1: `fdiv_wr_ready_o` in all 17 checks (cycles 0 to 16) | cycles 0 and 1 proved 0 as an output bit (`make netlist-reset-out UNIT=lane OUT_BIT=fdiv_wr_ready_o CYCLE=<n> VALUE=0`), cycles 2 to 16 proved 0 by the induction over the four held owner and wait bits of `dv/netlist/xreset_hold.list` (`make netlist-reset-hold UNIT=lane`), 7 proofs, 8 min 43 s and 2.5 GB for the whole check | pass | `make synth-lane`, `make netlist-sim UNIT=lane`, `make netlist-xreset UNIT=lane` |
| ev_lsu | 257,794 cells, 28,200 flip-flops, 21 register file macros, +759.6 ps | 18 min 8 s, 4.95 GB | `smoke`, `seg_access` | not run | 21 (21 bits), listed | none | none needed | pass | `make synth-lsu`, `make netlist-sim UNIT=lsu`, `make netlist-xreset UNIT=lsu` |

The ev_fma netlist has also been run in the unit testbench in place of the
RTL, without the unit's bound checker. Its simulation netlist and wrapper
were written by the Yosys and `unit_wrap.py` steps of `make netlist-sim
UNIT=fma`, run by hand, and `make -f dv/unit/fma/fma.mk test-fma
FMA_DIR=build/netlist/fma/unit FMA_RTL='rtl/fma/ev_fma_pkg.sv
build/netlist/fma/netlist_sim.v build/netlist/fma/wrap.sv'` passed the 4,177
directed and 117,000 random elements of the unit test (10 elements in flight
at the test's mid-run reset are left unchecked by the testbench). The build took
5 min 47 s and 1.56 GB. The ev_fdiv testbench reads a state register inside
the unit, so it does not build on the netlist.

The times are those of `/usr/bin/time` around each make target (for
netlist-sim, around its testbench build, which `build.time` in the unit's
folder records), except for the synthesis of seq, whose time is from the
build slot's log and whose memory was not measured. The peak memory is that of the largest process.
The synthesis times of the units from commit d990599 are about a fifth of
those of earlier runs of the same targets, and the cause was not looked into.

### Code coverage

`make coverage` (`--coverage-line`, merged by `dv/tb/cov_report.py`) passed a
whole run on the RTL of `rtl/ev_top.f` as it stood before ev_fma was split
into its two halves, without the bound checkers. It ran all 14 unit tests and
the 122 top-level tests that `dv/tests/top.list` then held, 183 simulation
runs in all, in 75 minutes at four jobs (199 minutes of CPU) on a shared
machine. Its instrumented top-level build took 1,067 s. A line is hit when any
point that spans it was hit, and a branch is one arm of an `if`, `case` or
`?:`. The excluded code and bins are in `dv/coverage_exclusions.txt`, each
with its reason. Every test-plan cover bin was hit or is listed as
unreachable with its reason, and the report passed.

That was commit 95f0908. The split of ev_fma moved its logic into two new
modules without changing it, and was not measured again. The run missed two
lines and five branch arms. Three now have a directed case in their unit's
testbench, and the other two cannot be reached and are listed in
`dv/coverage_exclusions.txt` (a `branch` line excludes one arm and keeps its
line counted), each with a check that fails if the arm is reached. The Code
coverage section of `doc/verification.rst` gives the reasons. The unit figures
were read by `dv/tb/cov_report.py --rtl` on each unit's file list.

| missed arm | outcome | measured by |
|---|---|---|
| `rtl/cmt/ev_cmt.sv` lines 89-90, answer arriving with its memory record | hit 60 times in 5 seeds by the answer-at-entry case of `cmt_unit` | `make -f dv/unit/cmt/cmt.mk test-cmt COVERAGE=1` |
| `rtl/lsu/ev_lsu_chk.sv` line 394, full translation buffer at a second page | hit 131 times in 4 runs by the full-buffer case of `lsu_chk_unit` | `make -f dv/unit/lsu_chk/lsu_chk.mk test-lsu-chk COVERAGE=1` |
| `rtl/perm/ev_perm_eng.sv` line 524, drain behind a mask job report | hit 32 times in 3 seeds by the report-collision case of `perm_unit` | `make -f dv/unit/perm/perm.mk test-perm COVERAGE=1` |
| `rtl/lsu/ev_lsu_seg_pick.sv` line 50, `else` of a constant-loop guard | unreachable, every source byte lies in the bank (elaboration check in `ev_lsu_seg_pick_chk`) | `make lint` |
| `rtl/lsu/ev_lsu_segbuf.sv` line 139, `if` closing an open bank for a new group | unreachable, segment stream rows have no gap (assertion `a_open_closed` in `ev_lsu_segbuf_chk`, argued from the row assembly, no formal proof) | `make -f dv/unit/lsu/lsu.mk test-lsu COVERAGE=1`, not reached in 16 runs |

A whole `make coverage` has not been run since. The data of the whole run,
read again by `dv/tb/cov_report.py` with the two branch exclusions, count
2,730 of 2,733 branches (99.9%), though that report fails because today's file
list names the two halves of ev_fma, which the run did not have. The table
below is the whole run as measured.

| unit | lines hit | branches hit | make target |
|---|---|---|---|
| ev_cmt | 84 / 86 (97.7%) | 40 / 41 (97.6%) | `make coverage` |
| common | 17 / 17 (100%) | 14 / 14 (100%) | `make coverage` |
| ev_cvt | 307 / 307 (100%) | 146 / 146 (100%) | `make coverage` |
| ev_fdiv | 637 / 637 (100%) | 227 / 227 (100%) | `make coverage` |
| ev_fma | 283 / 283 (100%) | 95 / 95 (100%) | `make coverage` |
| ev_ialu | 367 / 367 (100%) | 167 / 167 (100%) | `make coverage` |
| lane | 679 / 679 (100%) | 266 / 266 (100%) | `make coverage` |
| ev_lsu | 1,435 / 1,435 (100%) | 641 / 644 (99.5%) | `make coverage` |
| ev_perm | 523 / 523 (100%) | 262 / 263 (99.6%) | `make coverage` |
| ev_red | 310 / 310 (100%) | 174 / 174 (100%) | `make coverage` |
| ev_sb | 194 / 194 (100%) | 57 / 57 (100%) | `make coverage` |
| ev_seq | 981 / 981 (100%) | 637 / 637 (100%) | `make coverage` |
| top | 42 / 42 (100%) | 4 / 4 (100%) | `make coverage` |
| all RTL | 5,859 / 5,861 (99.97%) | 2,730 / 2,735 (99.8%) | `make coverage` |

## Place and route

`make pnr` lays the design out with the stock OpenROAD flow on ASAP7, block by
block, outside CI, and `make pnr-<block>` lays out one block. The whole design
(about 1.5 million cells) is far too large for one layout, so every block
holds at most 40,000 cells after synthesis. All blocks share one flow
configuration, `syn/pnr/config.mk`, which picks the block with `BLOCK=<name>`,
and one constraint file, `syn/pnr/constraint.sdc`. The flow runs in the
layout folder, `$(BUILD)/pnr`. The clock is 2.5 ns. Inputs have a maximum
delay of 500 ps and a minimum of 60 ps, and outputs a maximum of 500 ps and a
minimum of 30 ps. There is no timing exception. The lane joins
(`ev_lane_join`, `ev_lane_mask_join`) have no clock port, so their ports are
timed against a virtual clock of the same period. Synthesis and repair use
the slow corner (WC), and the routed block is timed at WC and BC.
`make -j2 pnr` runs two blocks at once.

The minimum input delay stands for the neighbouring block that drives the
input. Its flip-flop is clocked through at least the root and one leaf buffer
of its own clock tree, and its output leaves through the port buffer that the
flow places on every block output. `syn/pnr/neighbour.v` holds that path with
the smallest cells (BUFx2 and DFFHQNx1) and no wire, and `make hold-budget`
times it. The input changes 64.7 ps after the clock edge at the neighbour's
clock port at BC and 132.8 ps at WC. One figure serves both corners, so it has
to hold at BC, and 60 ps is the BC figure rounded down. `make hold-budget`
fails if the constraint file ever sets more. The WC hold check is therefore
about 70 ps stricter than the model needs, and the hold repair pays for that
with buffers. The model assumes that the clock reaches the clock ports of
neighbouring blocks at the same time. The top level is not laid out, so the
skew between blocks is not counted yet and will come off the blocks' hold
slack.

The flow repairs hold after clock tree synthesis and again after global
routing, and it stops the step with an error (RSZ-0060) once the new buffers
reach a fifth of the instance count. `syn/pnr/hold_repair.tcl` raises that
cap to one buffer per instance in both steps. A block whose repair stays under
the flow's own cap is laid out exactly as before.

A block passes when it has at most 40,000 cells, every signal net is routed,
the detailed router reports no DRC violation, and the worst setup and hold
slack are not negative at WC or BC. `syn/pnr/report.py` prints these figures
per block with its area, utilization and run time, and fails on a missing
report or an unparsed line.

A unit over 40,000 cells is laid out as its submodules, and its own logic in a
parent block that holds the children as macros, placed from the abstracts that
the children's layouts write. Macros are one level deep. The lane block, for
example, holds `ev_lane` with the register file's own logic and operand
collector, and places the arithmetic units, `ev_lane_red` and the two
register banks as macros. The arithmetic units go through wrappers in
`syn/pnr/` that give them the lane's tag type, so their pins match the lane.
The FMA (42,614 cells as one block) is placed as its two halves,
`ev_fma_front` (stages 1 and 2, block `fma_front`) and `ev_fma_back` (stages
3 to 5, block `fma_back`), which meet at the stage-3 flip-flops, so the
outputs of both halves come straight from flip-flops. The valid pipeline of
`ev_fma` is part of the lane block.
ev_sb is laid out as its core at 8 IDs (29,121 cells), because the core at 16
IDs is 89,622 cells. The row pipeline of ev_perm (67,136 cells) is laid out as
its two stages, `ev_perm_rows_plan` (39,335 cells) and `ev_perm_rows_pass`
(36,311 cells), which `ev_perm_rows` only connects. The sum engine of the
reduction unit, `ev_red_fsum`, is 35,178 cells since its rebuild (94,019
before), so it stays one block. These three counts come from the synthesis
step of `make pnr-perm_plan`, `make pnr-perm_pass` and `make pnr-red_fsum`.
ev_seq is laid out as its instruction queue (`seq_iq`, ev_seq_iq with the
sequencer's instruction record through `syn/pnr/ev_seq_iq_instr.sv`) and the
rest of the sequencer (`seq`), which places the queue as a macro. The entry
stage and the dispatcher would not do as blocks. Their queues hold whole
instruction records, and synthesis drops the fields that no unit reads only
when a queue and its readers are in the same block, so ev_seq_disp on its own
came out larger than all of ev_seq in a trial synthesis. ev_lsu_rd is laid out
as its request side (`lsu_rd_req`), row assembly (`lsu_rd_asm`), row write
stage (`lsu_rd_row`) and segment read-out network (`lsu_rd_pick`), which `lsu`
places as macros beside the page checker and the write pipe, with the wiring
of ev_lsu_rd and ev_lsu's own logic, as `lane` does with the register banks.
The core utilization is 40% unless a block sets its own (`UTIL_<block>` in
`syn/pnr/config.mk`). The v0 broadcast and the two lane joins have far more
pins than cells, so theirs is set low (12%, 5% and 8%) to give the pins room
around the die. The segment read-out network (`lsu_rd_pick`) is set to 30%,
because at 40% its global routing ended with two overflowing M4 edges
(GRT-0116). The pin placer puts a pin on every second M4 and M5 track, about
40.6 positions per micron of die side, so a die at 40% holds fewer positions
than some blocks have port bits. The request side of the read pipe
(`lsu_rd_req`, 5,525 port bits) stopped in pin placement (PPL-0024) at 40%,
where its die has about 4,520 positions, and went through at 24%. Every block
is therefore laid out at the lower of its set utilization and the highest one
at which its port bits, with 5% to spare, fit around the die.
`syn/pnr/pin_util.py` works that figure out from the port bit count and area
in the block's synthesis report when the floorplan starts. `lsu_rd_row`
(6,110 port bits), `perm_plan` (5,462), `perm_pass` (5,202), `perm_cmp`
(4,924) and `lsu_wr` (4,539) are the blocks it can lower.

Blocks laid out to the end, each with `make pnr-<block>` (figures from
`syn/pnr/report.py`), on a machine shared with other builds. `cmt` and the
lane joins were laid out in an earlier run, before `syn/pnr/hold_repair.tcl`
and the model behind the minimum input delay, with the same 60 ps figure, and
were not laid out again. Their repair stayed under the flow's cap, so the
larger cap would not change them.

| block | top | cells after synthesis | cells after layout | area (µm²) | utilization | WC setup / hold slack (ps) | BC setup / hold slack (ps) | DRC violations | run time | result |
|---|---|---|---|---|---|---|---|---|---|---|
| `cmt` | `ev_cmt` | 7,113 | 8,096 | 1,023.6 | 43.7% | +916.9 / +16.7 | +1,238.4 / +26.0 | 0 | 122.1 min | pass |
| `red_int` | `ev_red_int` | 5,634 | 6,017 | 637.0 | 41.2% | +671.1 / +10.7 | +1,121.8 / +30.3 | 0 | 52.6 min | pass |
| `v0_bcast` | `ev_v0_bcast` | 692 | 2,399 | 258.8 | 22.2% | +1,517.0 / +8.6 | +1,771.2 / +28.6 | 0 | 17.1 min | pass |
| `lane_join` | `ev_lane_join` | 12 | 68 | 3.7 | 19.3% | +1,369.4 / +102.2 | +1,441.5 / +95.9 | 0 | 3.5 min | pass |
| `mask_join` | `ev_lane_mask_join` | 77 | 454 | 31.9 | 35.1% | +1,365.1 / +102.2 | +1,439.0 / +95.9 | 0 | 4.2 min | pass |
| `cvt` | `ev_cvt_lane` | 24,123 | 24,878 | 2,929.9 | 41.2% | +945.7 / +42.6 | +1,539.2 / +33.5 | 0 | 28.6 min | pass |
| `ialu` | `ev_ialu_lane` | 36,941 | 39,771 | 4,975.5 | 42.1% | +327.0 / +54.0 | +1,248.0 / +24.7 | 0 | 26.2 min | pass |
| `fdiv` | `ev_fdiv_lane` | 35,884 | 36,983 | 4,162.3 | 41.0% | +59.7 / +91.6 | +1,353.4 / +48.9 | 0 | 35.7 min | pass |
| `lsu_rd_asm` | `ev_lsu_rd_asm` | 15,334 | 17,425 | 2,210.3 | 44.0% | +820.1 / +38.9 | +1,191.7 / +30.2 | 0 | 96.4 min | pass |
| `fma_front` | `ev_fma_front_lane` | 20,259 | 21,872 | 2,626.6 | 41.9% | +624.9 / +42.7 | +1,386.6 / +32.0 | 0 | 91.6 min | pass |
| `fma_back` | `ev_fma_back_lane` | 22,939 | 25,611 | 2,883.5 | 43.2% | +440.6 / +38.7 | +1,527.5 / +28.8 | 0 | 50.2 min | pass |
| `lane_red` | `ev_lane_red` | 20,302 | 20,991 | 2,776.0 | 41.6% | +492.7 / +47.2 | +1,039.7 / +34.1 | 0 | 43.2 min | pass |

Every signal net of these blocks is routed. The router needed five passes on
`red_int` (2,206, 320, 301, 3 and 0 violations) and on `lsu_rd_asm` (3,993,
432, 205, 1 and 0), and seven on `fma_front` (4,013, 463, 273, 5, 3, 3 and 0) and `fma_back`
(6,607, 1,055, 810, 13, 1, 1 and 0), and on `lane_red` (4,485, 541, 254, 3,
2, 2 and 0). These three ran with four threads (`NUM_CORES=4`). The detailed routing of `lsu_rd_asm` took 70 minutes on
the flow's two threads and at most 5.4 GB, and its clock tree step placed
1,470 hold buffers. Its detailed routing was
stopped once when the memory that the machine had free fell under 3 GB, and
restarted from the global routing result. The run time counts the restarted
routing only.

`v0_bcast` is a pin-limited block (1,180 input and 295 output bits) whose 294
data, byte-enable and row flip-flops each take an input port through its
input buffer and one gate. Its clock tree is three buffers deep and clocks
them 123 to 141 ps after the clock port at WC (63 to 75 ps at BC). The 60 ps
figure, which has to hold at BC, is far below that at WC, so the repair placed
806 hold buffers after clock tree synthesis and 2 more after global routing.
The worst hold path now passes two hold buffers around the input buffer. Most
of these buffers pay for the single figure, because at WC the neighbour model
changes an input no earlier than 132.8 ps. The earlier run, with the flow's
cap, stopped in clock tree synthesis (RSZ-0060) after 321 buffers. An RTL
change would not remove these paths. The broadcast's inputs already come
straight from the lanes' v0 flip-flops (the registered `v0_wr` of each lane's
v0 copy), and taking the register out of the broadcast would only move the
same port, gate and flip-flop paths into the lanes and the LSU.

The other blocks have not passed:

- `lsu_rd_req` (29,093 cells after synthesis) was started twice with
  `make pnr-lsu_rd_req`. The first run stopped in pin placement (PPL-0024),
  because its 5,525 port bits did not fit around a die of 40% utilization.
  The second, at 24%, was ended by the out-of-memory killer at 14.3 GB in
  the second pass of detailed routing (7,826 violations after the first),
  while a CI run shared the machine. After global routing (the flow's
  metrics, WC) it had 38,588 cells, a worst setup slack of +10.2 ps and hold
  slack of +9.6 ps, with 2,798 hold buffers from clock tree synthesis. The
  worst setup path runs from a flip-flop of the address generator's output
  (`u_ag.out_o`) through about 30 gates of the ready logic to the output
  `addr_ready_o`, and reaches the port at 1,989.8 ps against 2,000 ps. It has
  not been run a third time.
- `lsu_rd_pick` (12,717 cells after synthesis) was laid out once at 40%. Its
  global routing ended with congestion (GRT-0116), two overflowing M4 edges
  after 30 extra iterations at 77% of the routing resources in use, 24
  minutes into the run. After clock tree synthesis (the flow's metrics, WC)
  it had 14,658 cells, a worst setup slack of +344.0 ps and hold slack of
  +153.5 ps. A second run at 30% has not been started, because the layout
  runs were stopped after `lsu_rd_asm` to give the machine to `make coverage`.
- `perm_cmp` was started once in an earlier run and stopped 10 minutes later,
  still in the technology mapping of its synthesis, when the memory that the
  machine had free fell under 3 GB. It has no cell count yet.
- `seq_iq` (25,505 cells) was synthesized only. `lsu_rd_row` has not been
  through the flow's synthesis, so whether it is under the limit is not
  known. The synthesis of `lsu_wr` was stopped after 27 minutes in an earlier
  run, still in its coarse optimization, so it has no count with the store
  interleave yet. `perm_plan`, `perm_pass` and `red_fsum` were synthesized
  only, in an earlier run. These counts come from the synthesis step of
  `make pnr-<block>`. Before the read pipe was split into its stages, the
  flow's synthesis of trial blocks counted 10,155 cells for its address
  generator (`ev_lsu_ag`), 14,167 for its instruction table (`ev_lsu_itab`)
  and 56,909 for the segment buffer with its read-out network
  (`ev_lsu_segbuf`). The read-out network that shifted the bank and then
  chose each output byte among 32 positions came to 31,609 cells in
  `lsu_rd_pick`, and the present one, which takes each output byte straight
  from its source bytes, to 12,717.
- `perm_mwr`, `vrf_bank`, `lsu_chk`, `seq_iq`, `sb`, `red_fsum`,
  `perm_pass`, `perm_plan`, `perm_cmp`, `lsu_rd_row` and `lsu_wr` have not
  been started, for the same reason. `make synth` (before placement, about
  7% below the flow's own count on `ev_cmt`) counts 17,615 cells for
  `ev_vrf_bank` and 20,122 for `ev_lsu_chk`, and 30,537 for `ev_lsu_wr`
  before the store interleave.
- The flow's synthesis of the whole of `ev_seq` was ended by the
  out-of-memory killer at 11.7 GB in an earlier run. The `seq` block leaves
  out the instruction queue but still holds the decoder, and its synthesis
  was not tried again. The parents `seq`, `vrf`, `lane`, `perm`, `red` and
  `lsu` have not been laid out, because they need their children's
  abstracts first.

The top level's own logic (the AND of the lanes' ready signals and the divide
issue and write agreement) is in no block.

## Known issues

Tests listed in `dv/known_failures.list` fail on this design and do not fail
CI. It holds no test at present. `seg_reset_store` failed only because no
reset came between the beats of a segment store's write burst while segment
stores used single-beat transfers, and it passes with the store bursts.

- The reduction unit still reads the source rows through its one VRF port,
  one row per cycle, and hands each lane its word of every row, so a lane's
  rows step takes about R cycles for R rows rather than R/2. The reduction
  latencies in the microarchitecture page are derived from pipeline depths
  and not measured, except the ordered sums' 5 cycles per active element
  (`make test`, `red_unit`). The ordered sums read their source rows at the
  pace of their adds, so they hold their sources longer than the other
  reductions. vfredmax and vfredmin run on the lane's CVT unit, because the
  FMA has no maximum or minimum.
- The FMA-loop figures count FMA results in the lanes over a steady-state
  window. Over the whole run of 64 iterations, which includes the fill of a
  40-cycle memory, they are lower (3.58 and 3.39 FMAs per cycle).
- Unit-stride segment loads and stores move their range in 64-byte bursts. A
  segment buffer turns a load's stream into field rows, and a store interleave
  turns a store's field rows into stream rows. In the LSU unit testbench both
  stream at 32.0 bytes per cycle at every nf from 2 to 8 at EEW 8 and 64, the
  rate of the R and W channels (`make -f dv/unit/lsu/lsu.mk lsu-perf`), and at
  the top level at 32.00 bytes per cycle (`seg_rate`). Segment stores used to
  move one field per single-beat transfer (0.71 bytes per cycle), and
  `seg_rate` has left `dv/known_failures.list`. Strided and indexed segment
  accesses move one field per transfer by design.
- The gather figure is about 4% over its target, because a read slot is held
  about 42 cycles and 32 slots give a ceiling of about 0.76 to 0.78.
- The permutation unit runs one instruction at a time and writes its first
  destination row only after its last source row has been read, so a chain
  through a slide or gather waits for the whole source group. The mask rows of
  the lane compares pass through a two-row queue per unit, guarded by credits
  from the lane sequencer, so back-to-back compares at LMUL 1 or fractional
  LMUL issue at two per round trip through the lane pipeline. Forty-eight
  compares at SEW 32 and LMUL 1 run at 0.251 per cycle into six mask registers
  and 0.060 per cycle into one (`make test`, `rev_compare_rate`, which prints
  the rate and checks no figure, because none is specified).
- A pending `vmv.x.s`, `vfmv.f.s`, `vcpop.m` or `vfirst.m` holds the responses
  of younger instructions, and entry closes when the four-entry response
  queue fills behind it (see the specification). The record an instruction
  holds in entry counts against the queue, so the fourth younger instruction
  waits for the value (`rev_pending_value`).
- An indexed access keeps entry closed until its answer, and the answer waits
  for the older writers of its index rows, so a long divide in front of a
  gather keeps every younger instruction out (design review R26). A gather
  behind a `vdivu` of its index at LMUL 4 was answered 335 cycles after
  acceptance (`rev_idx_window`).
- The data fault that `random_review_memwait` (seed 77) saw while the program
  and the bus models shared one generator was in the reference model, which
  gave the unmasked `vmadc` and `vmsbc` a carry or borrow in from v0. The model
  is fixed, and `memwait_v0_store` starts with the instruction sequence of that
  failure. With the fixed model, `random_review_memwait` seed 77 and
  `memwait_v0_store` pass, and the new checker `ev_top_raw_chk` (no register
  row is written after a younger instruction's LSU read of it) has not fired
  in any test of `make test`.
- `seg_reset` used to fail in its second round, where the reads of
  `vlseg2e64.v v8` are cut off by the reset. The fault was in the reference
  model. Register contents are undefined after a reset, so the design's v8
  still held its old bytes, which `vsseg8e64.v v8` stored and
  `vlseg3e8.v v24` loaded back. The model let the store write any value but
  expected the load to return its own stale v8. It now takes a load of bytes
  stored from unknown registers as unknown, and `seg_reset` passes.
- `mmu_once_indexed` used to expect one MMU request per page also where the
  specification lets an indexed access ask again. Its check now follows the
  specification: no request for a page that no element touches, exactly one
  per page while the access touches at most 16 pages, and above that at least
  one and at most one per visit to a page. It passes (`make test`).
- The ev_ialu multiplier is a plain AND array without Booth recoding, which
  costs area. vzext and vsext by 4 and 8 register their source at whole-group
  rate, so a younger writer of that source waits until they retire.
- The random top-level tests now draw the program, the AXI model, the MMU
  model and the core side of the issue port from four generators, so a seed
  gives the same program whatever the design's timing (each run prints a
  program checksum). The split gave every seed a new program. One seed gave
  the same checksum under two bus timings (`+BUS_SEED`, `+AXI_EXTRA_LATENCY`)
  for one seed each of seven random tests, and `two_timings` checks it for
  `random_review_memwait` seed 77. All 327 runs of `make test-top-long`
  (seeds 401 to 420 of every random test among them) passed on the testbench
  of this version's `.ci/run`, whose RTL is that of this version. Before that,
  38 of the new seeds had been run on the design and model of the previous
  version, and four of them failed, two programs each in two bus modes:
  `random_units_memwait` and `random_units_b2b` seed 401 stored bytes of v28
  that the model did not expect, which masked instructions had left unwritten
  in the register file, and `random_review_memwait` and `random_review_b2b`
  seed 403 wrote W bytes that no store of the model wrote. A v0 mask that an
  unmasked `vmadc` writes feeds the masked load of seed 401, so the model's
  fault in `vmadc` and `vmsbc` is the likely cause, but the design changed
  too and the cause was not confirmed step by step.
- ev_sb computes the limits of all 16 IDs every cycle, because its interface
  hands every unit the limits of every ID. Its minimum trees hold one leaf per
  pair of a live ID and an older one (120 pairs). It synthesizes to 89,622
  cells (`make synth-sb`), and its size cannot follow what the units consume
  until that interface changes.
- The whole design misses 2.5 ns by 221.9 ps (`make synth`, 16,384 failing
  endpoints), after two attempts at the clock. This is listed as a miss. The
  first run (−969.5 ps) failed on the shared register read ports, whose
  ready in each lane depended on that lane's arbitration between the ports
  and was ANDed over the four lanes. Each lane now makes those ports ready
  from a flop, and none of the failing paths of the second run passes through
  them. Every failing endpoint of the second run is a bank flip-flop of a
  lane's register file at the end of the shared write ports' chain (design
  review, R44), in which ev_perm's, ev_red's and the divide buffer's write
  readies followed from the fires of the ports ahead of them, each fire a
  valid ANDed with the four lanes' readies. Each lane now holds a registered
  owner for each bank and for v0, chosen a cycle ahead, so a write port's
  ready is an owner flop selected by its own row and a fire reaches only the
  bank write enables. The lane unit test, the cone check (`make ready-cone`)
  and `make synth-lane` were run on it and pass. Every top-level test of `make test`, the new write port tests among them, passed on it in a `.ci/run`. `make synth` of the whole design was not run again
  after this change, so −221.9 ps is the figure of the old chain, and whether
  the whole design now meets 2.5 ns is not known. The second run measured
  the tree before the store interleave and the pick change of R38. Outside
  the lanes' banks its worst slack is +280.1 ps.
- The registered write owners cost a cycle where a shared port writes a bank
  that another port owned last. `make test`, test `owner_bubble`, measures it
  on a quiet bus with a store of the result behind each write. A
  `vslidedown.vi`, a `vmand.mm` into v0 and a `vredsum.vs` behind a load that
  has drained take one cycle more from acceptance to the store's first W beat
  than behind a drained write of their own port, at SEW 32 and LMUL 1/2 and at
  SEW 64 and LMUL 1 (slide 22 and 21 cycles, 23 and 22; `vmand.mm` 27 and 26
  at both; `vredsum.vs` 30 and 29, 31 and 30). Directly behind the load the
  slide takes 22 and 24 cycles and `vmand.mm` 32, because it also waits for
  the load's v0 rows. For a chain of eight reductions, each taking the one
  before as vs1, the figures include any owner cycle of each result and do
  not separate it from the rest of a reduction. From the first acceptance to
  drained, one `vredsum.vs` at SEW 64 and LMUL 1 takes 26 cycles and a chain
  of eight 180 (22.0 for each further one), `vfredusum.vs` at SEW 32 and LMUL 8 95 and 725 (90.0), and
  `vfredosum.vs` at SEW 64 and LMUL 1 56 and 413 (51.0). The specification
  gives no figure for these, so the test checks the results against the
  model and no rate.
- `outside_row` passes on this design. In none of its 30 cases (narrowing,
  widening, extension, compare, mask and index forms at fractional LMUL, and
  one widening at LMUL 1, with their sources in v31, and one narrowing with
  vs2 in v30) does the store of the result wait for the `vfdiv` at LMUL 8
  that writes the register past the group, directly or through a move. The
  store sends its first W beat 18 to 27 cycles after the instruction is
  accepted (95 and 44 for the two indexed loads), 480 to 560 cycles before
  the divide retires. A read of a row past the group, if a step makes one,
  therefore holds nothing up at the ports, and only an assertion inside the
  design can see it. The test's 25 further cases, with an older writer or a
  younger writer of the top source register itself, match the model as well.
- `make netlist-sim` and `make netlist-xreset` have no result on the whole
  netlist (1,508,338 cells, 853 MB of Verilog written by `make synth`). The
  first step of `make netlist-sim`, in which Yosys flattens the netlist and
  replaces every cell by its Liberty function for Verilator, reached 17.4 GB
  in 7 minutes and was stopped before the 23 GB machine ran out. Icarus
  Verilog, compiling the netlist with the platform's cell models for
  `make netlist-xreset`, was stopped twice, once when memory ran out beside
  that Yosys run and once alone at 14.6 GB after 5 minutes, still growing.
  Both checks therefore run on the netlists of single units (`UNIT=<unit>`,
  see Netlist checks by unit). That checks each unit's gates, but the wiring
  between units stays RTL in every build, and a unit netlist is synthesized on
  its own, with ideal port timing. Without `UNIT`, `make netlist-xreset` runs
  no proofs and fails on any X bit.
- `make netlist-sim` has run on two units only. With the ev_cmt netlist in
  place of its RTL, `smoke` and `flags` pass (`make netlist-sim UNIT=cmt`).
  That testbench build took 56 minutes and 2.6 GB at a low priority on a
  loaded machine. With the ev_cvt netlist in every lane, `smoke` and
  `fp_convert` pass (`make netlist-sim UNIT=cvt`), and the build took
  18 min 40 s and 4.52 GB on the shared machine. The builds of ev_fma, ev_ialu, ev_fdiv, ev_seq,
  ev_sb, ev_red, ev_perm, the lane and ev_lsu have not run. Each needs a
  testbench build of about 20 minutes on the shared machine, and every unit
  but ev_ialu a unit synthesis of the current RTL first, in the build slot
  that the layouts and other testbench builds also use, and the slot had no
  time left for them. The generated wrappers of ev_ialu and ev_cvt were
  elaborated in ev_top with slang without an error. The generated
  wrappers of ev_cmt and ev_seq were read, and the order in which the
  unpacked row limits are streamed into a netlist port was checked against
  Yosys in a small Verilator run. The generated wrappers of ev_fma and
  ev_fdiv were read, and the fdiv build's file list was elaborated with
  slang. It reported errors only in testbench files (declaration order in
  two bus models and a time scale), none in the netlist or its wrapper. The
  hand-written wrappers of ev_perm and ev_red have not been compiled. The
  lane's wrapper, which keeps lanes 1 to 3 as RTL through a renamed copy of
  ev_lane, has not been run at all.
- `make netlist-xreset` passes on every unit (see Netlist checks by unit).
  The checks of ev_cmt, ev_seq, ev_sb, ev_red, ev_perm and ev_lsu ran on
  netlists of commit d990599, before the proofs were cut to the bit's cone,
  and were not run again. The synthesized RTL of ev_seq, ev_lsu, ev_red and
  the lane (through ev_fma) has changed since, and so has that of ev_fma
  since its own netlist (commit f7e007c).
- In the ev_sb_core netlist, bit 147 of `src_lim_o` (ID 5, source slot 1,
  bit 0) is X in Icarus after the one reset edge and known from the next edge
  on, although the RTL resets that register synchronously. The platform's
  cell models give X where the logic reconverges on an unknown value. `make
  netlist-xreset UNIT=sb` now proves the flip-flop's D input 0 under reset
  through `make netlist-reset-d` and passes. The proof covers the gates'
  functions from the Liberty files, and the X of the cell models in the
  simulation is not a fault of the netlist.
- ev_lsu is 257,794 cells (28,200 flip-flops and 21 register-file macros,
  +759.6 ps, `make synth-lsu`) with the store interleave and the read-out
  network before its change below. Before the store interleave it was 206,216
  cells, 55,082 more than before the segment buffer, most of them in the
  buffer's read-out network as it was then (31,609 cells in the synthesis step of `make pnr-lsu_rd_pick`). The
  network now takes each output byte straight from its source bytes, which
  that step counts at 12,717 cells, and `make synth-lsu` has not been run
  on it. Reading out 16 bytes per cycle would save little, because 16 output
  bytes would still need 1,676 byte paths, against 1,858 for 32. The store
  row buffer (8 rows, 2,472 bits), the segment buffer and the store
  interleave (2 banks of 8 rows, 4,096 bits each) are at or under the
  4,096-bit limit and stay in flip-flops.
- `make pnr` has laid out twelve blocks to the end within the 40,000-cell
  limit: ev_cmt, ev_red_int, ev_v0_bcast, the lane joins, the lane's four
  arithmetic units (the FMA as its two halves), its reduction engine and the
  row assembly of the read pipe. ev_v0_bcast meets hold only with 806 hold buffers, because one minimum
  input delay serves both corners. Most blocks have not been laid out. The
  detailed routing of ev_lsu_rd_req needed more than 14 GB and was ended by
  the out-of-memory killer. `ev_seq`, `ev_lsu_rd` and `ev_fma` are over the
  40,000-cell limit and are laid out as their children, whose cells have not
  all been counted (see Place and route).
- CI passes on two cores in 84.9 minutes (8,202 s of CPU), 5.1 minutes
  inside its budget, so a slower two-core machine may not land in 90
  minutes. Most of the CPU is the top-level build (1,704 s), the top-level
  tests (2,155 s), the unit tests (1,821 s) and the mutant stage (1,356 s).
  `red_widen_limits` and `segidx_fields` (164 and 155 s) have no shorter CI
  form, because the testbench fixes their length. With `CI_COVERAGE=1`,
  `make ci` runs every test once on instrumented testbenches and then the
  coverage report. The default is 0.
- Every access other than an indexed one asks the MMU once per page
  (`make -f dv/unit/lsu_chk/lsu_chk.mk test-lsu-chk` counts the requests of
  every check, and `mmu_once_per_page` those of strided accesses over up to 48
  pages).
- The issue BFM models the core's scalar loads and stores that `mem_busy_o`
  holds back (`scalar_mem_busy`, and about 4% of the stores in the random
  streams).
- `make coverage` builds every testbench with line coverage and fails below
  90% of the RTL's lines or branches or on a test-plan cover bin that is
  neither hit nor listed in `dv/coverage_exclusions.txt`. It passed one whole
  run (99.97% of lines, 99.8% of branches, every bin hit or listed) on the RTL
  before the split of ev_fma, and runs outside CI. Of the two lines and five
  branch arms it missed, three now have unit tests that hit them and two are
  listed as unreachable (see Code coverage). A whole run has not been made
  since.
- Mutant row M042 survives and is waived as equivalent. eqy cannot prove it,
  because it matches registers by name and the mutated reset value makes the
  walk state differ. A miter of the two address generators from reset was
  proved by ABC's `dprove` and by a bounded run to depth 8
  (`dv/mutants/equiv.py`, see `doc/mutants.rst`). M039 and M040 were killed
  on the reduction unit before its rebuild and left the table with their
  lines. In the two-core `.ci/run` of this version every other row, M045
  and M046 of ev_red among them, was killed.
  M010, M022 and M029, whose text stands on two lines, are pinned in
  `dv/mutants/moved.txt` to the text of the line above their drawn
  statement, so the pins hold when lines move. M010 had been planted on the
  other line since its text doubled, and it is killed on the pinned one.
- The reference model cannot predict an indexed access whose index bytes it
  does not know, a memory access under an unknown mask bit, or the scalar answer
  of `vmv.x.s`, `vfmv.f.s`, `vcpop.m` and `vfirst.m` read from unknown bytes.
  Such bytes follow loads of bytes that an unordered indexed store wrote with
  different values. `decode_sweep`, `random_review_*` and `random_segidx_*`
  therefore skip these draws and log how many they skipped. Before the model marked the loaded bytes unknown, it compared
  a load from its placeholder index as known, which failed `decode_sweep` at
  seed 101 with 2,450 instructions and seeds 101 and 102 with 10,000
  (`idx_unknown` is the short case). The fixed model has passed
  `make -f dv/tests/traces.mk model-traces` and `model-legality`. On a build
  of the top-level testbench with it, `idx_unknown`, `decode_sweep` seed 91
  and the three long runs pass (`dv/run_tests.py`), the runs of 10,000
  skipping 507 draws (seed 101) and 275 (seed 102).
- The rows of the first mutant draw were committed after their first run had
  started. The table those runs used is byte for byte the committed one. The
  rows of the later draws were committed before they ran.
- The twins of the proofs (`doc/verification.rst`, Proofs) run in the sb,
  FMA and reduction unit tests and, through `rtl/ev_top_chk.f`, in every
  top-level test of `make ci`.
