Release 1.0
===========

Release 1.0.0 (the ``VERSION`` file) is the first full version of
Eichstatt-VPU. It holds every unit of the architecture and executes every
instruction of RVV 1.0 with Zvfh at VLEN 512 and ELEN 64. This page lists what
the release contains, what it leaves out, and the runs that a release commit
must pass. The figures are in the README, each with the make target that
measured it.

Contents
--------

The release contains the RTL of ``ev_top`` and its units, the testbenches and
the reference model, the proofs, and the scripts that lint, elaborate,
synthesize and lay out the design.

=================== ==========================================================
part                contents
=================== ==========================================================
sequencer           ev_seq: decode, vtype, vl and vstart, ``vset*`` and the
                    vector CSRs, illegal-vtype and legality checks, a
                    16-entry instruction queue, the split into element-group
                    micro-ops by LMUL
scoreboard          ev_sb: per-row producer progress, so that a consumer
                    starts one 256-bit row behind its producer
lanes               four lanes, each with its register file slice (two
                    interleaved banks, operand collector), ev_fma (FP16, FP32
                    and FP64 fused multiply-add with widening forms and
                    three-operand leading-one prediction), ev_ialu (integer,
                    multiply, fixed point), ev_cvt (conversions and the other
                    FP operations) and ev_fdiv (divide, square root,
                    ``vfrec7``, ``vfrsqrt7``, integer divide)
permutation         ev_perm: slides, gathers, compress, mask logic and scans,
                    scalar and whole-register moves over a cross-lane network
reductions          ev_red with the lane trees: integer and FP reductions,
                    unordered sums in a fixed order, ordered sums element by
                    element
memory              ev_lsu: unit-stride, strided, indexed and segment accesses,
                    ordered and unordered, fault-only-first, a 16-entry
                    micro-TLB with pre-translation of every page, 64-byte AXI4
                    bursts, misaligned elements, precise traps
commit              ev_cmt: responses, faults and vstart, fflags and vxsat,
                    drained
ports               the issue, response, MMU, AXI4 and status ports of the
                    interface specification, and the CSR header for software
verification        the top-level testbench with its bus-functional models and
                    reference model, the unit testbenches, the bound checkers,
                    the SymbiYosys proofs of leading-one prediction and
                    scoreboard hazard freedom, the mutant table, the accuracy
                    runs against softfloatpy and the RVV test programs with
                    their traces
implementation      synthesis of the whole design and of each unit, the netlist
                    simulation and reset checks, and the block-by-block layout
                    flow
=================== ==========================================================

Left out
--------

The later work of the requirements is not in this release:

* BF16 widening FMA,
* Zvbb bit manipulation,
* register-file ECC,
* a second 256-bit load port,
* overlapped issue of independent memory and arithmetic instructions beyond
  the chaining window.

The release also leaves open every known issue of the README. The misses are
these:

* The port budget check of ``make synth`` fails on 10 ports with 534 port
  bits, worst −152.0 ps, after three rounds of fixes: the micro-op channel
  between ev_seq and the lanes and the LSU's shared write valid. The layouts
  of the blocks therefore do not show that the whole chip closes at 2.5 ns.
  The ports are in the README (Synthesis and layout).
* ``make pnr`` does not pass. Under the current flow settings, which keep a
  child block below M6 so that its parent can place it, ``red_fsum``,
  ``red_int``, ``mask_join`` and ``cmt`` have passed. No parent has passed:
  ``red`` was stopped in detailed routing with 16,614 hold buffers from its
  clock tree's delay. The other children must be laid out again under the
  current settings, and the top level is not laid out.
* ``make netlist-sim`` and ``make netlist-xreset`` have no result on the whole
  netlist, which needs more memory than the machine has. On unit netlists the
  reset check passes on every unit and the netlist simulation has passed on
  ev_cmt and ev_cvt only.
* CI with coverage took 50 min 57 s on eight cores, against the half hour
  aimed at, and has not been run on two cores, where its 20,090 s of CPU alone
  take at least 167 minutes against the 90 of the target.

The other known issues are limits of rate or area that the specification
allows, not faults of data or progress: the gather rate's margin,
the reduction unit's single read port, the permutation unit's one instruction
at a time, responses held behind a pending scalar answer, entry closed behind
an indexed access, strided and indexed segments at one field per transfer,
the size of ev_sb and ev_fdiv, the ev_ialu multiplier and the rate of
``vzext`` and ``vsext`` by 4 and 8. The reference model cannot predict an
access that rests on bytes an unordered indexed store left open, so the random
streams skip those draws. Mutant M042 is waived as equivalent.

Release runs
------------

These runs must pass on the release commit, beside ``make ci``. None has run on
a release commit yet, so the table gives no figures, and the figures of the
README come from earlier commits.

============================================== ===================================== =======
run                                            make target                           result
============================================== ===================================== =======
CI on two cores, empty ``HOME``                ``taskset -c 0,1 bash .ci/run``       not run
long top-level tests                           ``make test-top-long``                not run
FP accuracy against softfloatpy                ``make accuracy``                     not run
code coverage                                  ``make coverage``                     not run
whole-design synthesis                         ``make synth``                        not run
netlist simulation on every netlist            ``make netlist-sim``,                 not run
                                               ``make netlist-units``
reset from X on every netlist                  ``make netlist-xreset``,              not run
                                               ``make netlist-units``
layout of every block                          ``make pnr``                          not run
============================================== ===================================== =======
