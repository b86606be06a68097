# Eichstatt-VPU

Eichstatt-VPU is a RISC-V vector unit for RVV 1.0 with Zvfh (VLEN 512, ELEN 64).
It sits beside a server-class core, takes vector instructions from the core's
commit stage in program order and runs them on four 64-bit lanes with
element-group chaining, precise memory traps and a 256-bit AXI4 port. The
target is ASAP7 at 400 MHz, one clock shared with the core.

```
             issue port                      response port, fflags, drained
                 |                                      ^
                 v                                      |
   +-------------------------+   answers   +-------------------------+
   | ev_seq                  |------------>| ev_cmt                  |
   | decode, vtype/vl/vstart |             | responses, retirement,  |
   | 16-entry queue, IDs,    |<------+     | flags, drained          |
   | unit queues, sequencers |       |     +-------------------------+
   +-------------------------+       |                ^ done
      |            |        \        |                |
      | micro-ops  | loads/  \  +---------+           |
      v            | stores   ->| ev_sb   |<-- progress from every unit
   +------+------+------+------+ +---------+
   |lane 0|lane 1|lane 2|lane 3|    ^ limits
   |ev_vrf|ev_vrf|ev_vrf|ev_vrf|    |
   |ev_fma|ev_fma|ev_fma|ev_fma|<---+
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
- Chaining at the granularity of one 256-bit row through a per-row scoreboard.
- Unit-stride, strided, whole-register, mask and fault-only-first loads and
  stores with precise traps, a 16-entry micro-TLB with 4 KiB, 2 MiB and 1 GiB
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
driven net) and `make test` (unit and top-level tests listed in
`dv/tests.list`). Other targets are `make formal`, `make accuracy`,
`make synth` and `make traces`.

The tools are Verilator 5.052, slang 11, Yosys 0.69 with SymbiYosys, OpenSTA
and Python 3 with softfloatpy. The traces of the RVV test programs were made
with QEMU user mode (qemu-user) in place of Spike, which no package registry
available to the project serves.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|

## Known issues

