Verification plan
=================

The unit is verified at its ports. A testbench written in plain SystemVerilog
modules drives ``ev_top`` like the core, the MMU and the memory would, and a
transaction-level reference model predicts every response, every flag, every
memory byte and the final vector register state. The model and the tests are
written from the interface specification and the RVV 1.0 specification only,
never from the RTL. Where the two disagree, the interface specification
decides.

Testbench
---------

================================ ====================================================
file                             contents
================================ ====================================================
``dv/tb/ev_tb_top.sv``           clock, reset, ``ev_top``, the bus models, reset and
                                 ``mem_busy_o``/``drained_o`` checks, cycle watchdog,
                                 test selection and the final ``PASS`` or ``FAIL``
                                 line
``dv/tb/ev_issue_bfm.sv``        the core side of the issue and response ports
``dv/tb/ev_axi_slave_bfm.sv``    AXI4 slave with sparse memory
``dv/tb/ev_mmu_bfm.sv``          Sv39 translations, faults and micro-TLB flush
``dv/tb/ev_tb_pkg.sv``           encoders for every instruction used, weighted FP
                                 operands, the error log and the random source
``dv/model/``                    the reference model, its page table and memory
                                 images (the exact FP arithmetic is a package of its
                                 own)
``dv/tb/ev_top_tests.svh``       the named tests (the lane-unit and permutation tests
                                 are in ``ev_unit_tests.svh``, the reductions in
                                 ``ev_red_tests.svh``, round to odd and the NaN
                                 compares in ``ev_fp_tests.svh``, the cases of the
                                 design review's rows R20 to R29 in
                                 ``ev_review_tests.svh``)
``dv/tb/ev_mem_tests.svh``       the tests and random streams of indexed and segment
                                 accesses, and the AXI address monitor
``dv/tb/ev_busy_tests.svh``      stores under write backpressure, MMU requests per
                                 page and the core's scalar accesses
``dv/tb/ev_seg_check_tests.svh`` unit-stride segment cases with a check after every
                                 access (design review rows R46 to R52)
``dv/tb/ev_tlb_tests.svh``       MMU requests at the micro-TLB's 16-entry bound
``dv/tb/ev_store_war_tests.svh`` younger writers right behind a store of their
                                 registers (design review R117)
``dv/tb/ev_dep_tests.svh``       dependencies between units at the tightest issue
                                 spacing and the random dependency streams
``dv/tb/ev_port_edge_tests.svh`` flushes, response backpressure, busy lane units,
                                 divide writes, load writes and segment stores at
                                 every cycle of the paths between units
``dv/tb/ev_trace_replay.svh``    the trace replay, checked against Spike and the
                                 model
``dv/tb/ev_tb_cov.sv``           the covergroups
``dv/tb/ev_tb_dpi.cpp``          writes the coverage data file before the testbench
                                 exits with its own code
``dv/tb/cov_report.py``          sums coverage data files and prints the bins hit
``dv/tb/run_top.sh``             runs one test and prints ``FAIL`` if the simulator
                                 stops
``dv/tb/run_two_timings.sh``     runs one test under two bus timings and compares
                                 the program checksums
================================ ====================================================

A test is selected with ``+TEST=<name>`` and ``+SEED=<n>``. The random choices
come from four generators, all seeded from ``+SEED``: one for the program (the
instructions, their operands and the test's own settings) and one each for the
AXI slave, the MMU model and the core side of the issue port (response ready,
trap delay, withdrawals). The bus models draw every cycle, so with a single
generator any change in the design's timing would also change the program. With
separate generators a seed gives the same program whatever the timing.
``+BUS_SEED=<n>`` reseeds the three bus generators alone and
``+AXI_EXTRA_LATENCY=<n>`` adds n cycles to every AXI latency, so one program can
be run under other timing. Every run prints a checksum of the program as the
issue port accepted it (instructions with rs1, rs2, frm and vxrm, and the
scalar accesses) and the cycle it ends at before its last line, and two runs
of one seed must print the same checksum. ``dv/tb/run_two_timings.sh`` runs a
test once as it is and once with another ``+BUS_SEED`` and more AXI latency,
and fails unless both pass, end at different cycles and print one checksum.
``+ERROR_LINES=<n>`` prints the first n errors instead of 20, and
``+STEP_DUMPS`` runs a ``random_units`` or ``random_red`` program in step mode
with a dump after every instruction (``decode_sweep`` runs in step mode anyway
and takes the same switch), so the first wrong register write of a failing
seed can be found. Both are for diagnosis only.
Verilator's own random
initialization (``+verilator+rand+reset+2``) starts the vector register file
and all uninitialized state at random values, so a test that depends on the
register contents before it writes them fails. ``rst_ni`` is low for the first
five rising edges, or for n with ``+RESET_CYCLES=<n>`` (at least 1). The last
line of a run is ``PASS <test>`` or ``FAIL <test>: <first error>``, and a
failing run exits with a nonzero code. An RTL assertion stops the simulator,
and the run script then prints the ``FAIL`` line. Assertions are off for the
first two clock edges, because the first edge samples the random power-up state
before the synchronous reset has acted on it. After a one-cycle reset they are
on from the second edge, the first with ``rst_ni`` high. No property of a bound
checker looks back past a reset. A checker whose properties read k cycles back
(``$past`` or a shadow pipeline that is not reset) keeps ``reset_free``, a shift
register cleared by the reset, and reads back only while ``reset_free[k]`` is
set.

Issue side
~~~~~~~~~~

The issue model offers instructions with their rs1, rs2, frm and vxrm in one of
three modes: step (wait for every response, like a core that commits one vector
instruction at a time), back-to-back (offer the next instruction at once and let
``issue_ready_o`` hold it) and memory-wait (wait for the answer of every memory
instruction only). It takes every response, checks it against the model's
prediction in program order, and pulses ``issue_trap_taken_i`` a random 0 to 2
cycles after a fault or illegal response. An instruction offered behind a trap is
withdrawn at random and offered again after the trap. Any instruction accepted
between a fault or illegal acceptance and the trap pulse is an error. With the
``no_gap`` switch the next instruction is offered in the cycle after an
acceptance, so two instructions can be accepted in consecutive cycles, and an
instruction offered until a trap goes on the port in the cycle after the
acceptance of the instruction that traps. The
model executes an instruction in the cycle the port accepts it, so its state is
always the architectural state behind the last accepted instruction.

The issue model also plays the core's scalar loads and stores, in program order
with the instructions. It holds one while ``mem_busy_o`` is high or a trap is
not yet taken and then acts on the testbench memory in that cycle. A load must
read what the model's memory holds after every older vector store. A store
writes both memory images, and an AXI write that changes one of its bytes
before a younger vector store has written that byte is an error (an older store
arriving late). The random streams follow 4% of their stores with a scalar
load or store of 1 to 8 bytes near the store's base address.

Bus models
~~~~~~~~~~

The AXI slave keeps a sparse byte memory whose untouched bytes read as a hash of
their address. It answers in order after a random latency, drops ready and
valid at random on every channel, and answers SLVERR or DECERR in configured
physical address windows (the data is still returned and written, so the model
stays exact). It checks that valid holds and the payload is stable until ready,
that AxSIZE is 5, AxBURST INCR, the ID 0, addresses 32-byte aligned, bursts
at most two beats and inside 4 KiB, WLAST on the last beat and at most 32 reads
outstanding. Read bytes below an unaligned start address are randomized, and a
write strobe below it is an error. Every written byte must be a value that an
accepted vector store writes to that physical byte.

The MMU model answers from one page table (4 KiB, 2 MiB and 1 GiB pages, read and
write permission, page and access faults per page) after a configurable latency,
in request order. It scrambles the low PPN bits of large pages, which the VPU
must ignore. Every answer for a mapped page carries its real PPN and
permissions, also when the requested access faults, because the micro-TLB may
cache them. A page that faults for every access is answered with neither read
nor write permission. A flush raises ``mmu_flush_req_i`` until the acknowledge and
lowers it in the cycle after. A check that is under way at the flush request
may still ask for its pages, but no check may start before the acknowledge. A
request that starts between the flush request and the acknowledge is therefore
an error when every memory instruction accepted before the flush request
already has its response. An acknowledge without a request or with
translations outstanding, and a request for a page that a test has marked as
changed without a flush, are errors too.
While a test asks for it, the MMU model counts requests per page, keyed by the
page size and number of the table's answer.

Reference model
~~~~~~~~~~~~~~~

The model holds vtype, vl, vstart, the 32 registers (with a known bit per byte,
so state left from reset is never compared), the accumulated fflags and the
memory image. It executes vset*, the vector CSR instructions, the FP
instructions of the unit and unit-stride, strided, whole-register, mask and
fault-only-first loads and stores at every EEW, masked and unmasked, from
vstart, with tail and inactive elements undisturbed. It also executes every
indexed and segment form: ``vluxei``, ``vloxei``, ``vsuxei`` and ``vsoxei`` at
index EEW 8 to 64 under every SEW, ``vlseg``/``vsseg``, ``vlsseg``/``vssseg``,
the indexed segment forms and ``vlseg...ff`` at nf 2 to 8. The FP instructions are the
eight multiply-adds and the four widening multiply-adds, ``vfadd``, ``vfsub``,
``vfmul``, ``vfwadd``, ``vfwsub`` and ``vfwmul`` in ``.vv`` and ``.vf`` form,
``vfrsub.vf``, and ``vfwadd.w`` and ``vfwsub.w`` in ``.wv`` and ``.wf`` form. A
widening instruction reads its narrow operands at SEW and LMUL and writes (and,
in the ``.w`` forms, reads ``vs2``) at 2*SEW and 2*LMUL, with the register group
alignment and overlap rules of the RVV specification. All arithmetic comes from
the FP reference package, and a widening result is rounded once from the exact
value.

The model also executes every instruction of the integer, conversion, divide
and permutation units: the integer, multiply, divide and fixed-point
instructions with their widening, narrowing and extension forms, the FP
conversions (``.rtz`` and ``.rod`` included), sign injection, min/max,
classify, merge, move and compares, ``vfdiv``, ``vfrdiv``, ``vfsqrt``,
``vfrec7`` and ``vfrsqrt7``, and the slides, gathers, ``vcompress``, mask
logic, mask scans, ``viota``, ``vid``, scalar moves and whole-register moves.
Each is decoded from its funct6, funct3 and selector fields, and its legality
follows the SEW, EMUL, register group alignment, overlap and vstart rules of the
RVV specification where the interface specification does not decide otherwise
(``vmv<nr>r.v`` is illegal under vill). Sources are read from a copy of the
registers taken before the instruction writes, so an allowed overlap of source
and destination reads the old values. The FP package computes divide and square
root exactly from wide integer quotients and roots and rounds once, and the two
estimates follow the algorithm of the specification with tables computed from
the midpoint of each input interval. Fixed-point results use the rounding
increment of vxrm, and vxsat is set when an active element saturates. The
scalar results of ``vmv.x.s``, ``vfmv.f.s``, ``vcpop.m`` and ``vfirst.m`` are
the model's RESP_VALUE answers.

The reductions write ``vd[0]`` from ``vs1[0]`` and the active elements of
``vs2`` as the interface specification states, with the illegal cases of its
reduction section (vstart not zero, FP at SEW 8 or under frm 5 to 7, widening
at SEW 64, ``vs2`` not aligned). Widening reductions are legal at LMUL 8,
because only ``vs2`` has a group there. The ordered sums add in element order,
and ``vfredmax``/``vfredmin`` fold the RISC-V maximumNumber and minimumNumber.
``vfredusum`` and ``vfwredusum`` build the tree of the specification: each
active element is placed by lane, slot and row, rows and then slots are paired
per lane, then lanes (0, 1), (2, 3) and the two results, and ``vs1[0]`` is added
last. A node with one valid input passes it on without rounding or flags. A
widened signaling NaN stays signaling, so NV comes from the add that takes it.
The tree was compared once, outside CI, with a separate SoftFloat (softfloatpy)
implementation written from the same section of the specification, over about
3,000 random cases at every SEW, LMUL, vl and mask, with no mismatch. A
deliberately wrong order on the SoftFloat side (rows paired as (0, R/2), or
element order) gives mismatches, so the comparison does see the order. The
test ``red_usum_cancel`` keeps a few of those SoftFloat results typed in and
checks the model against them.

The model is checked against Spike on its own: ``make -f dv/tests/traces.mk
model-traces`` replays every committed trace on the model alone
(``dv/tb/ev_model_trace.sv``) and compares every listed register, stored byte
and response value, and the fflags and vxsat of the trace comments, by the
rules given under "Traces from Spike".

The model's legality answers are checked on their own as well. ``make -f
dv/tests/traces.mk model-legality`` (``dv/tb/ev_model_legality.sv``) runs the
model on every load and store encoding (width, mew, mop, nf, vm, every vs2 or
lumop value and 19 destination numbers) and on 40 arithmetic, permutation,
mask and reduction forms with vd, vs1 and vs2 from the same 19 numbers, both
vm, at every SEW and LMUL. A second reading of RVV 1.0 and the interface
specification, written apart from the model with one rule per form, gives the
expected answer, and any difference fails. It needs about a minute.

A memory instruction walks its active elements in order, finds the first
faulting byte and answers as the interface specification states, and only the
elements below the fault take effect. A fault-only-first load answers RESP_FAULT
only when element 0 faults. Any later first faulting active element gives
RESP_TRIM with that index as the new vl, also when it equals vstart or when every
element below it is inactive. The model predicts illegal for every encoding it
does not execute, so the random streams use only the instructions above.

Indexed and segment accesses follow the RVV 1.0 rules for EMUL and register
groups. An indexed access reads its byte offsets, zero-extended, from ``vs2``
at the index EEW and moves data at SEW and LMUL. A segment is handled as one
element: every field of segment ``i`` lies at the segment address plus the
field number times EEW, goes to ``vd + field*EMUL`` (one register for a
fractional EMUL), and the whole span of the segment is checked for faults,
so a fault in any field of segment ``i`` leaves every field of segment ``i``
and above unwritten. ``resp_tval_o`` is the lowest faulting byte of the
segment. The model makes these accesses illegal where RVV 1.0 reserves them:
nf times EMUL above 8, a field group past v31, a group not aligned to its
EMUL, a masked load into v0, an indexed load whose destination overlaps the
index group other than as RVV 1.0 allows (never for a segment load), and a
segment store with sumop 10000, which RVV 1.0 reserves because stores have no
fault-only-first form.

Stores in element order (strided, segment, ordered indexed) write the model
image in that order, so the last active element wins. For an unordered indexed
store, where the interface specification leaves the order free, a byte that the
store's active elements write with different values is kept as undecided with
the list of those values. Active elements that start on the same address, and
whose bytes no element of another address writes, are also kept together as
one choice, because one whole element wins there. The final memory comparison
accepts a byte of such a span only when the whole span on the bus equals one
of those elements, and any listed value for the other undecided bytes (partly
overlapping elements, where the specification names no winner). The AXI write
check accepts any listed value for each byte, a later store to a byte decides it
again and ends its choice, and a load of an undecided byte makes the register
byte unknown to the model, so it is not compared. ``rev_idx_window`` checks once
that the comparison refuses a span put together from two elements.

Register contents are undefined after a reset, so the model marks every
register byte unknown there. A store of an unknown register byte may leave any
value in memory. The final memory comparison and the check of a scalar load
accept any value for such a byte as long as that store is the latest in program
order to write it. A later store of a known byte or a scalar store makes the
byte known again, and from then on it is compared. The AXI write check accepts
any value on a byte that such a store wrote until the next reset, because the
store's beat can reach the port after the model has already executed a younger
store to the same byte. A load of a byte whose latest store wrote an unknown
byte gives an unknown register byte. An unknown byte keeps a placeholder value in
the model, which the design's byte need not match, so the model never takes an
address, a mask bit or a selector from it as if it were known. An element of a
load or store under an unknown mask bit may or may not take effect, so its
register bytes, or the memory bytes it would write, become unknown. The same
holds for an element of an indexed access with an unknown index byte, though
the model can only place it at the address its placeholder gives. An unknown
mask bit also makes the element unknown in a slide, gather or ``viota``, and an
unknown selector bit of ``vcompress`` makes every later destination element up
to vl unknown. Whether such an access faults, and the scalar answer of
``vmv.x.s``, ``vfmv.f.s``, ``vcpop.m`` or ``vfirst.m`` read from unknown bytes,
cannot be predicted at all. ``unknown_operand`` in the model names those
instructions. Every random stream (``random_step`` to ``random_long``,
``random_units_*``, ``random_red_*``, ``random_review_*``,
``random_segidx_*`` and ``random_wrport_*``) and ``decode_sweep`` drop them in
the issue model (its ``skip_unknown`` switch) and print how many they dropped
when the stream ends. A test whose name begins with ``random_``, or
``decode_sweep``, fails when no such count was printed. Only the streams with
unordered indexed stores can draw such an instruction, so the others should print 0.
``wild_overwrite`` checks the model's
bookkeeping for a unit-stride and a segment store of known bytes over part of
two such spans. For example, in the second round of ``seg_reset`` the reads of
``vlseg2e64.v v8`` are cut off by the reset, so v8 keeps whatever it held, the
``vsseg8e64.v v8`` after the reset stores those bytes, and the
``vlseg3e8.v v24`` behind it loads some of them back into v24.

The comparators check every response (kind, value, cause, element, tval),
fflags as the OR of all ``fflags_valid_o`` updates and vxsat as any
``vxsat_valid_o`` pulse against the model at every drained point, every written AXI byte, the final memory image and the register
state. Registers are read through the ports only. The testbench saves vstart,
stores all 32 registers with four ``vs8r.v`` into a dump area, restores
vstart and compares the dump against the model, after every instruction in step
mode and at the end of every test.

Estimate tables
~~~~~~~~~~~~~~~

The 128-entry tables of vfrec7 and vfrsqrt7 in ``ev_fdiv_est_pkg`` and the
estimate vectors of the ev_fdiv unit testbench are taken from the Spike RISC-V
ISA Simulator, as the PyPI package ``spike`` 0.0.5.dev20 ships it.
``rtl/fdiv/gen_est_tables.py`` writes a bare-metal program, builds it with
``riscv64-unknown-elf-gcc`` and runs it on Spike with the ISA string
``rv64gcv_zfh_zvfh_zvl512b`` (VLEN 512, ELEN 64, Zvfh). The program runs every
table input of both instructions at FP16, FP32 and FP64, every FP16 input, and
196 FP32 and 312 FP64 special cases (zeros, infinities, NaNs, subnormals with
every count of leading zeros, the largest normals, whose reciprocals are
subnormal, and 32 random values, each with both signs). The special cases and
the FP16 inputs run under all five rounding modes. Each element is run alone,
and its result and fflags are stored to memory, which Spike writes out at exit
(``+signature``). The generator stops
when Spike or the compiler is missing, when the program traps, when Spike
reports another VLEN, or when the three formats give different tables.

The generator writes the package and ``dv/unit/fdiv/est_spike.vec``, whose
first line names the generator and Spike's version. Each line of the vector
file is one word of four FP16, two FP32 or one FP64 inputs with Spike's results
and the OR of their flags. A word whose answer depends on frm, such as the
reciprocal of a small subnormal that overflows, is given under all five modes,
and any other word under one mode that steps from word to word. The file has
35,056 words, which hold all 65,536 FP16 inputs of each instruction. ``make -f
dv/unit/fdiv/fdiv.mk test-fdiv`` (``fdiv_unit``) runs every word through the
testbench and fails unless every line passes. It also compares the estimate
model of ``dv/unit/fdiv/gen_vectors.py`` with every word, because the random
FP32 and FP64 estimates of ``make accuracy`` come from that model. ``make -f
dv/unit/fdiv/fdiv.mk check-est-tables`` runs the generator again and compares
both files with the committed ones. It installs Spike and the compiler as
``make traces`` does, and CI does not run it.

Tests
-----

======================= ===========================================================
test                    what it does
======================= ===========================================================
smoke                   register set-up, one FMA, one store, a dump
csr                     every CSR read, vstart writes with all six CSR forms, every
                        vset* form, illegal vtype, ``x0,x0`` keeping vl, writes to
                        read-only CSRs and a non-vector opcode
fma_fp16/32/64          chained FP programs at one SEW, every multiply-add, add,
                        subtract and multiply in ``.vv`` and ``.vf`` form, masked
                        and unmasked, random vl and LMUL, all five rounding modes,
                        weighted operands
fma_widen               every widening instruction at SEW 16 and 32 with v0 masks
                        that change, ``.wv`` with ``vs2`` on the destination group,
                        and a misaligned wide ``vs2`` and a narrow ``vs1`` in the
                        bottom half of the destination (both illegal)
rdn_cancel              ``a*b - c`` with ``c = a*b`` exactly in FP16, FP32 and FP64
                        under every rounding mode; RDN must give -0
random_step             random stream in step mode with a dump after every
                        instruction
random_b2b              random stream back-to-back with backpressure, AXI errors
                        and MMU faults
random_memwait          the same, waiting for every memory answer
random_quiet            back-to-back without faults or backpressure
chaining                vle64, vfmacc.vf, vse64 at 40-cycle latency; the cycles from
                        the first R beat to the first W beat must not grow by more
                        than 2 from LMUL 1 to LMUL 8 (consumer one row behind)
hazards                 WAW and WAR on groups written at other SEW and LMUL, vset*
                        between dependent instructions, random streams on v8-v15
illegal_behind_long     an illegal instruction behind FMAs at LMUL 8 with a younger
                        instruction offered; the younger one is held off and the
                        registers are compared before it is sent again
trap_holdoff            vset* behind a faulting load, and ``csrw vstart`` behind a
                        faulting load and behind an illegal instruction, are held
                        off; the handler reads vtype, vl and vstart; an instruction
                        kept offered from the cycle after a fault response is taken
                        only after the trap
resume_vstart           vstart 5 under mask undisturbed, a dependent vfmacc at once
                        and ``csrr vstart``
flags                   OF from a long FMA, a clear and a read after drained, an sNaN
                        on an inactive element and below vstart
mem_faults              page, access and permission faults at element 0 and later
                        for unit-stride and strided loads and stores, every EEW
ff                      fault-only-first at element 0 (fault) and later (trim),
                        with vstart, and directed trims with the faulting element at
                        vstart and with every element below it inactive
straddle                misaligned elements across a faulting page, load and store
offsets                 unit-stride loads and stores at byte offsets 0 to 31, every
                        EEW, with backpressure
mem_overlap             loads and stores on the same bytes in both orders, also
                        through two virtual pages on one physical page
axi_errors              SLVERR on a read and DECERR on a write: ``bus_error_o``, its
                        address and ``bus_error_clear_i``
axi_write_slverr        SLVERR on a unit-stride, strided, segment and ordered indexed
                        store, DECERR on a unit-stride and strided load and SLVERR on
                        a load: ``bus_error_o`` and its address after each, then
                        ``bus_error_clear_i``; a store outside the windows raises
                        nothing
tlb_flush               a flush while a load waits for its translation, then a page
                        moved after the acknowledge
masked_unmapped         ``v0`` loaded with 16 bits, elements 0 to 7 active and 8 to
                        15 on the next page inactive, for unit-stride and strided
                        loads and stores, with that page unmapped and then
                        page-faulting: every answer must be no-fault, and every
                        AR and AW burst must lie on the page of the active
                        elements (checked at the AXI port); an MMU request for
                        the inactive page is only reported
masked_unmapped_segidx  the same with ``vlseg2e32``, ``vsseg3e32``, ``vlsseg2e32``,
                        ``vluxei32``, ``vsoxei32`` and ``vloxseg2ei32``
mask_noaccess           masked unit-stride, segment, fault-only-first, strided and
                        indexed loads and stores with v0 = 0, with the one active
                        element on the page before or after the inactive ones, and
                        beside an unmapped and a page-faulting page. No AR, AW or W
                        may reach a page that only inactive elements touch, and the
                        answers, registers and memory are compared with the model
mask_v0_wait            a v0 writer (``vlm.v`` at 40 cycles latency, ``vmflt.vf`` at
                        LMUL 8 or ``vmv1r.v``), then back to back a masked
                        ``vle64.v``, an unmasked ``vle64.v``, a ``vse64.v`` and a
                        masked ``vse64.v``, all on pages the micro-TLB holds, at
                        SEW 64 and LMUL 8, with the masked accesses across two pages
                        and the old v0 the complement of the new one. Every memory
                        instruction must be answered at most 3 cycles after its
                        acceptance, and no transfer may reach a page without an
                        active element
mask_v0_switch          ``vmseq.vv``, ``vmadc.vvm``, ``vmv1r.v``, ``vmv.v.v``, ``vlm.v``
                        and ``vle8.v`` into v0, offered 1, 2 or 3 cycles before a
                        masked ``vle`` or ``vse`` that hits, at SEW 8 and LMUL 1 and
                        at SEW 64 and LMUL 8. The old v0 makes only the lower of the
                        access's two pages active and the new v0 only the upper, or
                        the other way round; no transfer may reach the page the new
                        v0 leaves without an active element, answers take at most 3
                        cycles, and the loaded group and memory are compared after
                        each case. It fails when no access came within 3 cycles of
                        its writer, or behind ``vlm.v`` and ``vle8.v`` in the first
                        cycle after their answer, because entry stays closed until
                        then
mask_v0_flush           a masked ``vle64.v`` or ``vse64.v`` behind a ``vlm.v`` of its
                        v0 at 20 cycles latency, with a micro-TLB flush requested in
                        each cycle from the access's answer to its first burst (the
                        window measured by a run without a flush) and both of its
                        pages moved to other frames after the acknowledge. No AR or
                        AW of the access may come from the cycle of the acknowledge
                        on, the loaded group and memory must hold the data of the
                        old frames, and a load of the moved pages must read the new
                        ones
mask_fma_v0             an FMA writer of v0 (``vfmacc`` or ``vfmadd``, ``.vv`` or
                        ``.vf``, at SEW 64, 32 and 16, LMUL 1 and a group from v0 of
                        LMUL 2, 4 or 8), then 0 to 12 independent instructions and a
                        masked ``vle``, ``vse``, ``vlseg``, ``vsseg``, ``vleff``,
                        ``vlse``, ``vsse``, ``vluxei`` or ``vsuxei``, 72 cases per
                        SEW. ``+SEW=<n>`` runs one SEW alone, as the test list does,
                        and without it all three run. The operands give a chosen
                        new v0 whatever the old one held, so that at least one page
                        of the access is active under the old v0 only, and that
                        page is unmapped in every other case. With gap
                        instructions, two cases in three run the access at SEW 8
                        and LMUL 8 (vl 512), where the second row of v0, the last
                        one the FMA writes, decides a page. No transfer may reach a
                        page without an active element of the new v0, and the
                        answer, the loaded group and memory are compared with the
                        model. It fails when no access came within 3 cycles of its
                        FMA, or when no case of a SEW and form lost a page to the
                        new v0
mask_fma_v0_late        ``vle64.v v8`` at 40, 16 or 72 cycles latency, then
                        ``vfmacc.vv v0, v16, v8`` at SEW 64 and LMUL 1 with v16 of
                        1.0, 0 to 8 independent instructions, ``vsetvli`` to SEW 8,
                        LMUL 8 and vl 512, and a masked ``vle8.v`` or ``vse8.v``
                        of v24 from 256 bytes below a page boundary, 18 rounds. The
                        FMA waits for the load, so the access is already waiting
                        for v0 when the FMA writes its second row. That row clears
                        every bit that the old v0 had set for the upper page, and
                        the first row keeps, clears or sets the bits of the lower
                        page. No transfer may reach the upper page, and the loaded
                        group and memory are compared with the model. It fails
                        when no access was accepted before the data of v8 were due
mask_noaccess_random    150 random masked accesses (``+ROUNDS=<n>`` for another
                        count): unit-stride, fault-only-first, strided and indexed,
                        with 1 to 8 fields, loads and stores, at random SEW, LMUL,
                        vl and vstart, near page ends. The masks have long inactive
                        runs, and some of the pages the access touches lose every
                        active element. In half of the accesses 5 to 40% of the
                        touched pages fault (unmapped, page fault, access fault or
                        no permission), with or without active elements on them,
                        and the bus timing is drawn for every access. v0 is loaded
                        ahead or written right before the access by ``vmv1r.v``,
                        ``vlm.v`` or ``vfmadd.vf``. No transfer may reach a page
                        without an active element (the read of ``vlm.v`` aside), and
                        the answers, registers and memory are compared with the
                        model
stale_translation       a 64-element strided store over 64 pages; its first page is
                        unmapped right after the answer and must not be asked again
strided_in_beat         8-byte strided elements at offset 4 and 12 inside one beat
answer_latency          unit-stride answers at most 3 cycles after acceptance on
                        micro-TLB hits
mem_busy                ``mem_busy_o`` from a store's acceptance to its last B
fma_loop_64/16          throughput of the loop ``vle64.v v8``,
                        ``vfmacc.vf v16, f, v8``, ``vse64.v v16`` with the same
                        registers in every iteration, 64 iterations 512 bytes apart
                        at SEW 64 and LMUL 8, with 64-byte and 16-byte aligned
                        arrays, 40 cycles memory latency, the MMU answering after 4
                        cycles, no backpressure and memory answers awaited. It
                        fails below 3.6 FMAs per cycle executed in the lanes from
                        the end of iteration 8 to the end of iteration 56, and
                        prints the same figure on the bytes stored on W
reset                   reset with all 32 reads outstanding (a strided load asks for
                        64 single-beat reads at 300 cycles latency), a two-beat
                        write burst with one beat sent and the translation of the
                        next strided load outstanding;
                        the test fails if any of the three is not reached. An
                        instruction offered in the first cycle after reset must be
                        taken in that cycle, and the model takes over the memory
                        image the bus holds at reset. From then on only stores
                        accepted after the reset may write, and a byte that only
                        an older store writes is reported as such
reset_start             a power-up reset of ``+RESET_CYCLES`` rising edges (five unless
                        given, 1, 2 and 3 in the test list) from random flop values,
                        100 idle cycles and then the smoke program
page_sizes              loads and stores on 2 MiB and 1 GiB pages
large_page_faults       loads and stores, unit-stride and strided, on read-only,
                        access-faulting and page-faulting 2 MiB and 1 GiB pages, at
                        element 0 and at a later element after a good page
class_sweep             one instruction of every ``cg_insn`` class at every SEW and
                        LMUL that sets no vill, including the ones the vtype makes
                        illegal (widening at SEW 64, FP at SEW 8, groups past
                        v31), indexed segment accesses of five fields, registers
                        and flags compared after each vtype
fixed_point             every fixed-point instruction on all pairs of edge operands
                        (zero, one, minimum, maximum and their neighbours) at every
                        SEW and vxrm, ``.vv``, ``.vx`` and ``.vi``, masked and
                        unmasked, with vxsat compared after each instruction;
                        ``vsmul`` of the most negative values, also with those
                        elements inactive (no vxsat); every shift amount of
                        ``vssrl``, ``vssra``, ``vnclipu`` and ``vnclip``
int_extremes            ``vadc``/``vmadc`` and ``vsbc``/``vmsbc`` carry chains over an
                        LMUL 8 group with the carry-out mask fed back as v0, and
                        multiply-high, divide and remainder (by zero and of the most
                        negative value by -1) of edge operands at every SEW, widening
                        multiplies and extensions
fp_convert              every single-width, widening and narrowing conversion,
                        ``vfsqrt``, ``vfrec7``, ``vfrsqrt7`` and ``vfclass`` on the
                        special values and on values at and past the integer limits
                        in all five rounding modes; ``vfdiv`` and ``vfrdiv`` on all
                        pairs of specials; every compare with signaling and quiet
                        NaNs; a masked ``vfdiv`` and ``vfsqrt`` whose inactive
                        elements would raise flags; frm 5 on rounding and
                        non-rounding instructions; a ``vfdiv`` chained into a
                        ``vfmacc`` and a store. fflags are compared after each
                        instruction
fp_rod                  ``vfncvt.rod.f.f`` from FP64 and FP32 against typed-in round-to-odd
                        results (exact, even and odd truncations with a sticky bit, the
                        largest numbers, overflow and subnormal results) under all five
                        frm, then masked with the overflowing and underflowing elements
                        inactive
fp_compare_snan         ``vmfgt``, ``vmfge``, ``vmflt`` and ``vmfle`` ``.vf`` with a
                        signaling and a quiet NaN scalar (NV both times), ``vmfeq`` and
                        ``vmfne`` ``.vf`` (NV for the signaling NaN only), at every SEW
perm                    at every SEW and LMUL 1, 8, 1/2 and 2: slides by 0, 1, 2,
                        VLMAX-1, VLMAX, VLMAX+3, 2^63 and 2^64-1, slide1 and FP
                        slide1, ``vrgather`` with repeated and out-of-range indices,
                        ``vrgatherei16``, ``vcompress`` with all-zero, all-one and
                        random masks, ``viota`` and ``vid``; scalar results with
                        masks, with vl 0 and with vstart (illegal for the scans and
                        ``vcompress``); ``vfmv.s.f`` of unboxed values; mask scans
                        with no set bit and mask destinations under ta and tu;
                        whole-register moves, misaligned and under vill
vrgather_rate           eight ``vrgather.vv`` at SEW 64, LMUL 8 with every index in
                        its own row; fails below 0.75 elements per cycle from the
                        first acceptance to drained
reset_units             reset with a ``vfdiv``, a ``vrgather``, a ``vdivu`` and a
                        ``vsmul`` at LMUL 8 in flight, an instruction in the first cycle
                        after reset, then one instruction of each new unit
mask_blocked            compares whose mask destination is held by an older masked
                        vfmacc (v0) or written by an older vfdiv, four in a row
random_units_*          random streams (step, back-to-back and memory-wait) of every
                        instruction above on rotating register groups with random
                        vxrm and frm, mixed with FMA, memory, vset* and vstart writes
idx_scatter_ordered     ``vsoxei`` at four SEW and index EEW pairs with repeated and
                        partly overlapping offsets, masked and unmasked, and 64
                        elements on one address under backpressure; the memory is
                        compared byte by byte after each store
idx_scatter_unordered   ``vsuxei`` at every SEW with distinct shuffled offsets (exact
                        comparison) and with repeated offsets (any active element
                        may win), then a load of the undecided bytes
idx_faults              ``vluxei`` and ``vloxei`` gathers and ``vsuxei`` and ``vsoxei``
                        scatters at every SEW and index EEW with a fault at element
                        0 and in the middle (an element straddling into an unmapped
                        page, a later element on a page without permission), masked
                        and unmasked; the answer, tval, registers and memory
idx_index_hazard        indexed loads and stores back-to-back behind the ``vle64``,
                        ``vid.v``, ``vsll.vi`` or ``vxor.vi`` that writes their index
                        group, at 40 cycles latency, and a ``vloxseg4ei16`` read by
                        a younger ``vsseg4e16``
seg_access              ``vlseg``/``vsseg``, ``vlsseg``/``vssseg`` and
                        ``vloxseg``/``vsoxseg`` at nf 2, 3 and 8 (EEW 8 to 64, LMUL up
                        to 4 and 1/2), misaligned so that the middle segment
                        straddles a page boundary, with the next page mapped and
                        then unmapped (fault at the middle segment, tval the page
                        boundary), masked and unmasked
seg_ff                  ``vlseg<nf>e<eew>ff`` at nf 2, 3 and 8 and every EEW: a trim
                        at a straddling segment (vl read back), a fault at segment
                        0, a masked one from vstart 1 and one without a fault
random_segidx_*         random streams (step, back-to-back and memory-wait) of
                        indexed and segment accesses of every kind mixed with
                        unit-stride and strided accesses, FMAs and vset*, with
                        noisy AXI and MMU timing, SLVERR and DECERR windows and
                        faulting pages; index groups v24 to v31 hold 64-bit words
                        below 2^16, so every index EEW stays near the data area
segidx_fields           ``vluxseg``/``vloxseg`` and ``vsuxseg``/``vsoxseg`` at nf 2 to
                        8 and every index EEW, at every SEW with LMUL 1 and 1/2,
                        masked and unmasked, back to back, with a fifth of the
                        offsets repeated; registers compared after each index EEW
                        and memory at the end
seg_rate                twelve unit-stride ``vlseg`` or ``vsseg`` back to back at nf
                        2 to 8, EEW 8 and 64, LMUL 4, 2 or 1 (the largest group
                        with nf times LMUL at most 8), on v8 and v16 in turn,
                        64-byte aligned, at 40 cycles latency without
                        backpressure. It prints the bytes
                        of the range moved per cycle between the last beats of
                        the third and the tenth access and fails below 16. It
                        also fails when a byte of a range crosses the AXI port
                        twice or never, when a block that the range covers in
                        both halves is not moved by one 64-byte burst, or when a
                        two-beat burst carries a beat without a byte of the
                        range, for these and for one misaligned load and store
                        per shape with vl one below VLMAX. The answer time is
                        printed
seg_rate_one_group      the aligned accesses of ``seg_rate`` with v8 as the group of
                        every access. It prints the bytes per cycle of each shape
                        over the same window and checks no rate, because the
                        interface specification gives a target for two groups in
                        turn only. The port checks of ``seg_rate`` apply, and the
                        registers are compared after each shape
seg_fault_page          unit-stride segments at nf 2, 3, 5 and 8 and every EEW that
                        straddle a page boundary by one byte, half and all but one
                        byte of the segment, the upper page unmapped or with an
                        access fault, loads and stores, unmasked and masked (the
                        straddling segment inactive, the next one faulting). The
                        answer, the memory and no WSTRB on the faulting and later
                        segments are checked, then the instruction resumes from
                        vstart with the page mapped and no WSTRB below vstart
seg_ff_burst            ``vlseg<nf>e<eew>ff`` at nf 2, 4 and 7, every EEW, LMUL 1
                        and 2, trimmed at segment 1, in the middle and at the last
                        segment, by a segment that straddles the page or starts
                        on it, masked and from a nonzero vstart; vl is read back
                        and a load at the trimmed vl follows; a fault at segment 0
seg_masked_store        masked ``vsseg`` at nf 2 to 8 and every EEW, misaligned,
                        with alternating, random, last-only and sparse masks and vl
                        below VLMAX; no WSTRB on inactive and tail segments, memory
                        compared after each store; masked loads of the same shapes
seg_overlap_b2b         segment loads back to back into overlapping groups, FMAs
                        reading a loaded field (field 0 while an FMA at LMUL 8
                        keeps the lanes writing), a store of groups still being
                        written, a load into that store's source and a load of the
                        bytes it writes, SEW 8 to 64, at 40 cycles latency and on a
                        noisy bus
seg_reset               reset with a ``vsseg8e64`` write burst stopped after its
                        first beat and a load's reads outstanding, then with two
                        segment loads' reads in flight; a whole-register access in
                        the first cycle after reset, then segment loads and stores
                        back to back
seg_misaligned          ``vlseg``/``vsseg`` at nf 2 to 8 and every EEW from byte
                        offsets 1, 31, 33 and 63 into a block and 100 bytes below a
                        page boundary, vl below VLMAX and some from a nonzero
                        vstart, on a noisy bus
seg_resume_mu           masked ``vlseg``/``vsseg`` under mask undisturbed from a
                        nonzero vstart, with vstart equal to vl, and a masked load
                        that faults on an active straddling segment and is resumed
                        from it
seg_store_ro_page       ``vsseg`` at nf 2 to 8 and every EEW whose segment straddles
                        into a read-only page by 1 byte, all but one byte and half
                        the segment, with the page held in the micro-TLB by a
                        segment load of the same bytes or asked of the MMU; the
                        answer and cause, no WSTRB on the faulting and later
                        segments, no burst on the page and the memory, then the
                        store resumed with the page writable
seg_ff_trim_each        ``vlseg<nf>e<eew>ff`` at nf 2 to 8, EEW 8 and 64, trimmed at
                        segment 1 and in the middle by a segment that starts inside
                        the last block below an unmapped or access-faulting page,
                        unmasked, masked and from a vstart equal to the trimming
                        segment; vl and every register compared after each load,
                        and no burst on the access-faulting page
seg_overlap_each        seven sets of two or three segment loads back to back into
                        overlapping groups (EEW 8 to 64, LMUL 1 to 4, a shorter
                        younger load, a store over the loads' group) with a store of
                        the overlapped group behind; registers and memory compared
                        after each set, at 40 cycles latency and on a noisy bus
seg_reset_store         reset while segment stores have their writes cut off after
                        the address alone and after one to three W beats; a
                        whole-register load of other data in the first cycle after
                        reset, no byte changed before the next store, then the same
                        store and a segment load of its bytes. It fails when no
                        round cuts a write burst between its beats
seg_misaligned_each     ``vlseg``/``vsseg`` at nf 2 to 8, EEW 8 and 64, from bytes 1,
                        29 and 63 of a block (checked to cross a beat and a block),
                        vl below VLMAX and from a nonzero vstart; registers after
                        every load, memory and no WSTRB around the range, in the
                        tail or below vstart after every store, and a store from
                        vstart at and above vl
seg_store_war           a store followed, after 0 to 8 other instructions, by a
                        writer of every register it reads (an integer add or xor,
                        an FMA, a load, a move, a slide or gather, for the mask a
                        compare, load or move, and for the index group a load), on
                        a slow W channel, in half the cases with slow MMU answers
                        after a micro-TLB flush, and memory compared after each
                        store. The stores are ``vssseg2e8.v v16`` with v17
                        rewritten first at every gap and at strides up, down and
                        zero, then ``vssseg`` at nf 2 to 8, every EEW and every
                        EMUL with nf times EMUL at most 8 (e8 also at SEW 16 and
                        twice the LMUL, up to LMUL 8), some with strides across
                        pages, ``vsseg`` at nf 2 to 8, ``vsoxseg`` and ``vsuxseg``,
                        and plain unit-stride, strided and indexed stores
random_store_war        the stores of ``seg_store_war`` with random vtype, vl, mask,
                        register group, gap and writers, some of them at another
                        vtype whose groups overlap the store's in part, and at times
                        the same store again behind the writers; the cases run back
                        to back and memory is compared after every sixth
red_osum_nan            ``vfredosum`` and ``vfwredosum`` at SEW 16, 32 and 64, LMUL 1
                        and 8, with a quiet NaN and a signaling NaN in the middle of
                        the vector, the signaling NaN inactive and last, and vl of 0
                        (``vd`` unchanged, no flag); fflags after each instruction
red_usum_cancel         ``vfredusum`` with cancellation under all five rounding
                        modes: typed-in SoftFloat results in the association order of
                        the specification (SEW 32 LMUL 1 unmasked and masked, SEW 16
                        LMUL 2, SEW 64 LMUL 8, ``vfwredusum`` from SEW 32), each of
                        which differs from the element-order sum, then near-cancelling
                        pairs at every SEW and LMUL with random vl and masks
red_widen_limits        ``vfwredusum`` and ``vfwredosum`` from FP16 and FP32 over the
                        largest, smallest and subnormal numbers, infinities of both
                        signs and a signaling NaN, with a scalar at the limit of the
                        wide format, in all five rounding modes, at LMUL 1, 4 and 8
red_int_wrap            integer reductions at every SEW over all-ones groups (the sum
                        wraps, checked against typed-in values), edge values and
                        fractional LMUL, and ``vwredsum``/``vwredsumu`` wrapping at
                        2*SEW
red_masked_none         every reduction masked with no active element, at LMUL 8
                        and with set mask bits only at and above vl: ``vd[0]`` is
                        ``vs1[0]``, a signaling NaN included, and no flag rises
red_chain               back to back: a load, a ``vfmacc`` into the group, a reduction
                        of it, a store of the result and an FMA that reads it, at every
                        SEW
red_flags               OF and NX of an overflowing sum, NV from infinities and a
                        signaling NaN in every FP reduction, nothing when those
                        elements are inactive, then 24 reductions back to back;
                        fflags are compared as the core sees them after drained
red_illegal             the illegal reductions (vstart, frm, SEW, widening at SEW 64,
                        misaligned ``vs2``, vill) and legal neighbours with ``vd`` and
                        ``vs1`` on v0 and inside ``vs2``
random_red_*            the ``random_units`` stream with 30% reductions on any
                        registers, step and back-to-back
rev_red_window          24 rounds at SEW 16, 32 and 64 and LMUL 8, back to back on a
                        noisy bus: a ``vmflt`` into v0 (masked rounds), a ``vfdiv``
                        that writes ``vs2``, the reduction, and right behind it a
                        ``vfmacc`` that rewrites ``vs2``, a ``vmfle`` that rewrites
                        v0, a load that rewrites ``vs1``, a ``vfredosum`` that takes
                        ``vd`` as its ``vs1`` and a ``vs1r.v`` of ``vd``, in both
                        orders; ``vd`` and ``vs1`` on ``v1``/``v2``, on the first
                        register of ``vs2``, inside ``vs2`` and on v0 under the mask;
                        vl of 0, random and VLMAX; an illegal reduction behind them;
                        then a load into ``vs2`` that faults at element 40, is resumed
                        from vstart 40 and is followed at once by two reductions
rev_red_reset           reset while a ``vfredosum`` at LMUL 8 holds ``vs2`` against a
                        younger ``vfmacc``, an instruction in the first cycle after
                        reset, then the same sequence to completion
rev_idx_window          12 rounds at SEW 64 and LMUL 4, index EEW 64, 32 and 16,
                        back to back at 20 to 40 cycles latency under backpressure: a
                        ``vdivu`` makes the index group, a ``vfmul``/``vfmacc`` chain
                        the store data and a compare v0, then a gather and a scatter
                        (ordered and unordered, masked and unmasked, repeated
                        offsets) read them while a ``vadd``, a ``vfmacc`` and a
                        compare rewrite all three right behind; the gathered group
                        is read by a ``vfadd`` and a store, a second scatter goes
                        through the new index, and gathers whose data group is their
                        own index group (equal widths, and SEW 32 at its lowest
                        register) follow a ``vdivu``; the answer time of the gather
                        behind the divide is printed. Then every kind of indexed
                        access faults at element 5 to 26, the handler makes a new
                        index with a ``vdivu`` and resumes from vstart
rev_compare_rate        48 ``vmfeq``, ``vmslt`` and ``vmadc`` back to back at SEW 32
                        LMUL 1 and 1/2 and SEW 16 LMUL 1, into one mask register and
                        into six; the compares per cycle from the first acceptance to
                        drained are printed (the specification gives no figure).
                        Then eight rounds of compares into v0 (masked, and
                        ``vmadc`` with v0 as carry in), v1 to v3, with masked
                        ``vfmacc`` and ``vfmsac`` reading v0 between them, loads,
                        a store of a mask register, AXI and response backpressure
rev_pending_value       ``vmv.x.s``, ``vfmv.f.s``, ``vcpop.m`` and ``vfirst.m`` of a
                        register that a ``vfsqrt`` of a ``vfdiv`` result writes, at
                        LMUL 8, followed by a vset*, a load and a ``vfadd`` and a
                        fourth instruction (``csrr vl``): the three are accepted
                        before the value leaves, the fourth only after it, and every
                        younger response, the load's no-fault answer included, leaves
                        after the value; the same with response backpressure, where
                        only the order and values are checked
rev_vset_illegal        ``vsetvli`` at e64, m1 and vl 8, then the illegal
                        ``vfmacc.vv v0, v4, v5, v0.t`` with a ``vsetvli`` at e32
                        and m4 offered from the next cycle until the trap pulse,
                        in four rounds with other trap delays, the last with
                        response backpressure and vstart 5; the ``vsetvli`` must
                        stay out, and vtype, vl and vstart must read 0x18, 8 and
                        the vstart of the illegal instruction
rev_illegal_divide      ``vfdiv.vv v8, v16, v24`` at SEW 64 and LMUL 8 on normal
                        operands, the illegal ``vfmacc.vv v9, v16, v24`` in the
                        next cycle and ``vadd.vi v16, v24, 1`` offered from the
                        cycle after until the trap pulse, in three rounds with
                        other trap delays; the ``vadd`` must stay out, the divide
                        must still be running at the trap, and once drained every
                        register outside v8-v15 must hold its value from before the
                        divide
rev_flags_divide        ``vfdiv.vv v8, v16, v24`` at SEW 64 and LMUL 8 with exact
                        quotients except 1.0 / +0 in element 63 or 0: DZ alone
                        must have arrived by ``drained_o``; the flags are then
                        cleared, a ``vfdiv.vv v8, v16, v16`` that raises nothing
                        follows, and no flag update may arrive after the clear
random_review_*         random streams (back-to-back and memory-wait, 400
                        instructions) of reductions, divides, indexed and segment
                        accesses, compares and FMAs with unit-stride and strided
                        accesses, vset* and vstart writes, on a noisy bus with
                        faulting pages and an SLVERR window; destinations stay below
                        the index groups v24 to v31
memwait_whole_store     ``vs8r.v``, ``vs4r.v`` and ``vs2r.v`` to misaligned
                        addresses (inside a page and across two pages) in
                        memory-wait mode, with 150 to 400 cycles of AXI latency,
                        AW and W ready 8% of the cycles and B valid 30%; in half the
                        rounds an older ``vse64`` at LMUL 8 goes first. Behind each
                        store come ``vfadd``, ``vadd``, ``vle64``, ``vfmacc`` on
                        v8-v15 and single-register writes of the first and last
                        source register. The stored bytes are compared with the
                        model after every round
memwait_v0_store        one to four mask writes of v0 (``vmsbc`` and ``vmadc`` with v0
                        as carry, an unmasked ``vmadc``, compares masked by v0,
                        ``vmxor``) at SEW 8 to 64, right in front of a ``vs1r.v`` to
                        ``vs8r.v`` of v0 to a misaligned address, in memory-wait and
                        back-to-back mode, with 100 to 300 cycles of AXI latency, AW
                        and W ready 10% of the cycles and MMU latency up to 30; in
                        half the rounds an older ``vse64`` at LMUL 8 goes first.
                        Younger mask writes of v0 follow. The stored bytes are
                        compared with the model after every round
mmu_once_per_page       one strided store or load at a time with the micro-TLB
                        flushed: 40 and 48 pages of 4 KiB forward and backward,
                        every other page, and 24 pages of 2 MiB. Every page the
                        instruction touches must be asked for exactly once
mmu_once_indexed        ``vluxei64``, ``vsoxei64`` and ``vsuxei64`` alone with the
                        micro-TLB flushed, 48 elements visiting 16 pages three times
                        in turn, 12 pages four times in a scattered order, and 24
                        pages twice in turn. No page that no element touches may
                        be asked for. With at most 16 distinct pages every page
                        must be asked for exactly once. Over 24 pages every page
                        must be asked for at least once and at most once per
                        visit (a run of consecutive elements on the page),
                        because the specification lets an indexed access ask
                        again only for a page that the micro-TLB has evicted
tlb_bound_indexed       ``vluxei64``, ``vsoxei64`` and ``vsuxei64`` alone with the
                        micro-TLB flushed, whose elements visit page P, then 15,
                        16 or 17 other pages, then P and the first other page
                        again, on a one-cycle and on a noisy MMU. The requests per
                        page must equal those of a 16-entry table filled in turn
                        (a page leaves once 16 others have been filled after it):
                        with 15 others no page is asked for twice, with 16 P is
                        asked for again and its new fill evicts the first other
                        page, with 17 both have left. A last case hits P after 15
                        others, fills a 16th page and comes back to P, which must
                        be asked for again, because a hit does not renew an entry
tlb_bound_strided       the same visits by strided loads or stores, split over two
                        or three instructions because a strided walk never comes
                        back to a page: the first walks P and the 15, 16 or 17
                        pages after it, the second P and the next page (or P and
                        the 16th page, then a third P alone), with the micro-TLB
                        flushed before the first only. The requests of all of
                        them must equal those of the same table
two_timings             ``random_review_memwait`` (seed 77) under two bus timings
                        through ``run_two_timings.sh``; the program checksums must
                        be equal
scalar_mem_busy         vector stores (unit-stride, whole-register, strided, at EEW
                        64 and 8) on a slow bus, each followed by a scalar load and
                        a scalar store on its bytes, a younger vector store over
                        half of them, a scalar load of both halves and a vector
                        load of the scalar store's bytes
wrport_load_perm        at every SEW and LMUL (fractional included), under all four
                        tail and mask policies in turn, each kind of load
                        (unit-stride, strided, unordered and ordered indexed,
                        segment, strided segment, fault-only-first) followed with no
                        gap by a slide, ``vrgather``, ``vcompress``, mask logic,
                        ``vcpop``/``vfirst``, a compare, ``viota``, ``vid``,
                        ``vmv.s.x`` or ``vmv<nr>r.v``, so that ev_perm and the mask
                        writer write while the load data come in; then a
                        ``vslide1down`` and a ``vslideup`` into the load
                        destination group itself. The bus is quiet, at the
                        40-cycle latency, or noisy with up to 60 cycles, by turns
wrport_red_load         at every SEW and LMUL, integer, unordered and ordered FP
                        reductions (widening ones included) between loads and a
                        ``vfmacc`` or ``vadd`` stream, so that ``vd[0]`` is written
                        while load data and lane results take the banks; flags are
                        compared after each vtype
wrport_div              ``vfdiv`` and ``vfsqrt`` at FP16, FP32 and FP64 and LMUL 8, 4,
                        1 and 1/2, with loads of every kind, permutations,
                        reductions, ``vfmul`` and, at LMUL 1 and below, ``vfrdiv``
                        issued behind them at LMUL 1 or 1/2 outside their groups, so
                        that the divide results leave while all of them write; then
                        a divide of the other width and a ``vdivu`` behind a load
wrport_reset            five rounds with a ``vfdiv`` at FP64 LMUL 8, loads, a slide,
                        a ``vfredosum``, a store of the slide result, a segment load
                        and a compare in flight; reset 3 to 220 cycles after the
                        last acceptance (the unit must not be drained yet), a
                        ``vl8re64.v`` offered in reset and taken in the first cycle
                        after it, then a divide, loads, a gather and a reduction
                        that must match the model
wild_overwrite          stores of registers that are undefined after reset
                        (unit-stride and segment), then stores of known bytes over
                        part of each span; the model must keep exactly the bytes no
                        known store covered as wild, and a scalar load and the
                        final memory comparison check the rest
random_wrport_*         random streams (back-to-back and memory-wait, 500
                        instructions) weighted to loads of every kind (30%),
                        permutations, mask and compare instructions (18%),
                        reductions (10%) and divides (6%), with FMAs, other lane
                        instructions, stores, vset* at every SEW and LMUL with
                        random policies, vstart writes and a bus timing redrawn
                        every 60 instructions
outside_row             instructions at a fractional LMUL (and a widening one at
                        LMUL 1) with their sources in the top registers, behind a
                        ``vfdiv`` at FP64 and LMUL 8 that writes the register just
                        past their groups, either directly (v0 to v7) or through a
                        move of its last register issued to another unit. The
                        forms are the narrowing ``vnsrl``, ``vnsra``, ``vnclipu``,
                        ``vnsrl.wv`` and ``vfncvt.f.f.w`` at SEW 8 to 32 and LMUL
                        1/8 to 1/2 (vs2 in v31, and once in v30), the widening
                        ``vwaddu.vv``, ``vwadd.wv``, ``vfwcvt.f.f.v`` and
                        ``vfwmacc.vv``, ``vzext`` by 2, 4 and 8, ``vmseq``,
                        ``vmadc``, ``vmand.mm``, ``viota.m``, ``vrgatherei16`` and
                        two indexed loads, with the sources in v31 and v30. A store
                        of the destination follows each, and its first W beat must
                        come before the divide's fflags update, which marks its
                        retirement, because the instruction needs nothing the
                        divide or the move writes. Then 25 cases with a hazard on
                        the top register itself, which a step past the group must
                        not lose: the divide and a move write it first (RAW), or
                        the form waits in its unit behind a ``vadd`` at LMUL 8 that
                        chains on the divide while a younger ``vfadd`` writes it
                        (WAR). Every register is compared with the model after
                        each case
owner_bubble            a ``vslidedown``, a ``vmand.mm`` into v0 and a ``vredsum``,
                        each directly behind a unit-stride load, behind a load that
                        has drained and behind a drained write of its own port, at
                        SEW 32 and LMUL 1/2 and at SEW 64 and LMUL 1, with a store
                        of the destination behind it; then one and eight chained
                        ``vredsum``, ``vfredusum`` and ``vfredosum`` (each taking
                        the one before as vs1). It prints the cycles (figures
                        below), compares the results with the model and checks no
                        rate, because the specification gives none
dep_raw_e64m1           a producer (``vfmacc``, ``vadd``, ``vmul``, ``vfsgnjn``,
                        ``vfdiv``, ``vle``, ``vlse``, ``vslidedown``, ``vrgather``,
                        ``vcompress``, ``vredsum``, ``vfredosum``, the compares
                        ``vmsltu`` and ``vmflt``, ``vmand`` and ``viota``) followed
                        with no gap by a consumer of its destination (FMA as
                        vs1, vs2 and vd, IALU as vs2 and vd, ``vfcvt``, ``vfmax``,
                        ``vfdiv``, unit-stride, strided and masked stores,
                        ``vslideup``, ``vslidedown``, ``vrgather`` on the data and
                        on the indices, ``vcompress``, ``vredxor`` on vs2,
                        ``vfredusum`` on vs1, ``vmslt``, ``vmfle``, ``vmxor``,
                        ``vmv.x.s``, ``vcpop`` and ``vmv<nr>r.v``), then a store
                        of the consumer's result, back-to-back on a quiet bus at
                        SEW 64 and LMUL 1, for the third of the 384 pairs whose
                        numbers add up to 0 modulo 3; some loads read what a
                        store three pairs before wrote. Registers and flags are
                        compared after each producer
dep_raw_e32m2/e16mf2    the next two thirds of the pairs at SEW 32, LMUL 2 and at
                        SEW 16, LMUL 1/2, so the three tests take every pair once
dep_raw_full_*          every pair at SEW 64 LMUL 1, SEW 32 LMUL 4 and SEW 16
                        LMUL 1/2 (``make test-top-long``)
dep_war                 a slow reader (unit-stride, strided and masked stores on
                        a W channel ready 30% of the time, an ordered indexed
                        store and an indexed load on their index, ``vrgather`` on
                        data and indices, ``vcompress``, ``vfredosum``,
                        ``vfdiv``, ``vfsqrt``, a masked ``vfmacc`` and ``vfdiv``,
                        ``vzext``, ``vslideup``, a masked ``vredsum``), then with
                        no gap a fast writer of its source (FMA, IALU, CVT, load,
                        slide, reduction, compare, mask logic, ``vid``,
                        ``vmv.s.x``), or of v0 for the masked readers, then stores
                        of the reader's result and of the new value, over four
                        vtypes. Each reader meets three writers, and
                        ``dep_war_full`` every writer
dep_waw                 a slow writer (``vfdiv``, ``vfredosum``, unit-stride and
                        strided loads, ``vrgather``, ``vcompress``, ``vfmacc``, a
                        compare, ``vdivu``, ``vfsqrt``, ``vfcvt``) followed by a
                        fast writer of the same register, unmasked, masked (the
                        two results merge) or at another SEW on part of the group,
                        then a store of the group, on a quiet or a noisy bus. Each
                        slow writer meets four fast ones, and ``dep_waw_full``
                        every one on both buses
dep_ids                 a slow head at LMUL 8 (``vfdiv``, ``vfredosum``, strided
                        load and store, ``vrgather``) with a 40-step chain of
                        short instructions over every unit behind it, so all 16
                        IDs are taken and freed in a burst; 16 producers and 16
                        consumers each reading the register of the producer 16,
                        15 or 17 instructions before it, which held the same ID or
                        a neighbour; a chain of 240 instructions at vl 1 to 4
                        with a ``vfdiv`` taken up a few steps later
dep_mask                v0 written by ``vmslt``, ``vmadc``, ``vmflt``, ``vmand``,
                        ``vmxor``, ``vmsbf``, ``vlm.v``, ``vl1re8.v``,
                        ``vmv.s.x``, ``vredor`` and a masked compare into v0, and
                        used at once by a masked load, store, strided load,
                        multiply-add, ``vadd``, ``vfsgnj``, ``vfdiv``,
                        ``vslideup``, ``vrgather``, ``vredsum`` and compare, by
                        ``vmerge`` and ``vadc``, as the ``vcompress`` selector,
                        by ``vcpop``, a masked ``vfirst``, ``vsm.v``, ``vid`` and
                        ``viota``, at SEW 8 LMUL 8 (both rows of v0), SEW 16
                        LMUL 2, SEW 64 LMUL 1 and SEW 32 LMUL 1/2 in turn. It
                        takes half of the 209 pairs, and ``dep_mask_full`` all
dep_trap                twelve rounds of a load, a ``vfmacc`` chained on it, a
                        compare into v0 and a store of the result, (in four rounds
                        a chain of twelve ``vadd``), then a load into the
                        ``vfmacc`` destination or a store of it that faults at
                        element 0 or later on an unmapped or read-only page, masked
                        or not, while all of them are in flight; the handler
                        reads vstart, then the load runs again on the mapped page,
                        or the next instruction runs from vstart
random_dep_*            random streams (back-to-back quiet and noisy, memory-wait,
                        300 instructions, and ``random_dep_long`` with 3,000) on
                        seven register groups, where most instructions read one
                        of the last four destinations and write another or one
                        just read, over FMA, IALU, CVT, divide, loads, stores,
                        permutations, reductions, masks into v0 and the selector,
                        scalar reads, vset* and vstart writes
resp_stall              the core holds its responses while plain instructions, CSR
                        reads, a load and a store are offered back to back: exactly
                        four may enter, the load's place counting once its answer
                        is in the queue. Then bursts of fifteen instructions from
                        drained with the response ready low in two windows of 1 to
                        5 cycles at every start from 0 to 5, or every second to
                        fifth cycle, and a random stream of 300 instructions with
                        loads, stores, faults and illegal instructions under
                        response ready of 20% to 100%. Throughout, at most four
                        accepted instructions may be without their response and a
                        RESP_ACCEPT answer must be offered at most two cycles
                        after its acceptance or after the previous response was
                        taken. In the bursts, entry must be open whenever fewer
                        than four responses are owed and no memory instruction or
                        trap is outstanding
div_agree               ``vfdiv`` at FP16, FP32 and FP64 and ``vfsqrt`` at FP32, each
                        at three LMULs, with the iterating elements in one lane only
                        (each lane in turn), in all lanes or in none (zero or
                        power-of-two divisors, NaN dividends, negative or zero
                        radicands). One lane's slow words may cost at most two
                        cycles more than all lanes' slow words, and each further
                        word per lane at most one issue interval of the divide
                        table (6 cycles for an early word) with two cycles of slack
                        per register. ``vdivu`` at SEW 8 and 64 with only one lane's
                        elements active compares the same way. Then for each slow
                        lane, 34 FP16 divides, each with a reduction, ``vmv.s.x``,
                        load, ``vfadd``, ``vslideup`` or ``vfredosum`` offered 0 to
                        33 cycles behind it and a ``vfadd`` of the quotient, some
                        with a second divide right behind
load_writers            one program of a divide, a unit-stride load, a
                        ``vredsum``, a ``vslideup``, a ``vmv.s.x``, a masked load,
                        an indexed load, a ``vadd`` and a multiply-add of the
                        loaded rows and two stores, run with a fixed AXI latency of
                        1 to 24 cycles, so that the load rows meet every other
                        writer of the shared ports in every cycle; SEW 8 to 64 and
                        LMUL 1 and 2 in turn, registers compared after each latency
uop_stall               a long instruction that holds one lane unit (``vfdiv`` at
                        FP64 LMUL 8, ``vfwmacc`` to LMUL 8, ``vmul`` at LMUL 8,
                        ``vfwcvt.f.f`` to LMUL 8), then ten instructions over all
                        four lane units with RAW, WAR and WAW on it and on each
                        other, offered 0 to 4 idle cycles apart. Then a ``vfmacc``
                        and a store of its result behind a ``vfdiv`` at FP64 LMUL 8
                        with every element iterating: the store must write at least
                        200 cycles before drained, because a divide that waits for
                        its unit must not hold up the FMA
flush_sweep             eight accesses (unit-stride load and store, masked strided
                        load, indexed load, segment load and store, a trimming
                        fault-only-first load and a faulting load), each with the
                        flush request raised 2 cycles before to 12 cycles after its
                        acceptance, with its first page in the micro-TLB or not
                        and a MMU latency of 5. At the acknowledge no read may be
                        outstanding and no read or write address offered.
                        Another page that was in the micro-TLB is moved there, and
                        so is the access's own first page when it was asked for or
                        answered before the acknowledge; loads of both pages after
                        drained must ask the MMU again and read the new frames
seg_store_sweep         for every nf from 2 to 8 and every EEW, back to back under
                        random write backpressure: a misaligned unit-stride segment
                        store across a mapped page boundary at the largest LMUL, a
                        masked one at a fractional LMUL, one whose segment near the
                        middle faults on an unmapped or read-only page (straddling
                        it or starting on it) and its resume from vstart, which
                        faults again, a masked one whose segments on such a page
                        are all inactive (no fault), a strided segment store and a
                        segment load of the first store's bytes. No W strobe may
                        reach a byte of an inactive segment, a tail segment or a
                        segment at or above the fault, and memory is compared
                        after each batch
trace                   replay of ``+TRACE=<file>``
trace_<name>            replay of ``dv/tests/traces/<name>.trace``, one test per
                        committed trace
======================= ===========================================================

``resp_stall``, ``div_agree``, ``load_writers``, ``uop_stall``, ``flush_sweep``
and ``seg_store_sweep`` pass on this version, also with another ``+BUS_SEED``
and 7 cycles of extra AXI latency, and take about two minutes of CPU together.
In ``resp_stall`` every RESP_ACCEPT answer came two cycles after its start.
In ``div_agree`` the time of a divide with one slow lane equalled the time with
every lane slow, for every lane, SEW and LMUL. For example, ``vfdiv`` at FP64
took 88, 160 and 304 cycles from acceptance to drained at LMUL 1, 2 and 4
(36 cycles per further word, the issue interval) and 28, 40 and 64 cycles with
every word ending early. At FP16 and FP32 the second word of a lane cost 9 and 15
cycles, less than the interval. ``uop_stall`` saw the store of the FMA result
write 22 cycles after its acceptance, while the divide ahead of it drained 588
cycles after that acceptance.

The review tests pass on the design. ``random_review_memwait`` (seed 77) saw
store bytes that the model did not expect while the program and the bus
models shared one generator. Since the generators were split, seed 77 runs
another program and passes, and so does its directed form
``memwait_whole_store``, so that failure is not reproduced by any test now.
Replayed on the design and testbench from before the split, seed 77 fails
again in the same way. The older writers of v0 are, at SEW 16, LMUL 8 and vl
256, ``vfnmsac.vv v0, v8, v8``, ``vmsbc.vv v0, v0, v0``, ``vmadc.vv v0, v0, v8``
and ``vfmadd.vv v0, v16, v8``, and the store is ``vs8r.v v0`` eight bytes into a
beat. The fault was in the reference model. It gave the unmasked ``vmadc`` and
``vmsbc`` (vm set, no carry or borrow in) bit i of v0 as carry or borrow in. With
vs2 equal to vs1, ``vmsbc`` must clear every mask bit, and the model kept the old
bits of v0 instead. The instruction ``vmsbc.vv v0, v0, v0`` alone at SEW 16 and
LMUL 8 shows it on a quiet bus, through the trace test, and the register dump at
the end differs as well, so neither back-pressure nor the store is needed. Random
data rarely hits it, because the two forms differ only where vs2 equals vs1
(``vmsbc``) or the sum is all ones (``vmadc``). ``memwait_v0_store`` starts with
the sequence above and then puts other mask writes of v0 right in front of the
store. With the model fixed, ``random_review_memwait`` seed 77 and
``memwait_v0_store`` pass, and the checker ``ev_top_raw_chk`` has not fired in
any test of ``make test``.
The existing tests of unordered indexed stores pass with the check by whole
elements.

``memwait_whole_store``, ``mmu_once_per_page`` and ``scalar_mem_busy`` pass.
``mmu_once_indexed`` expected one request per page also where the specification
lets an indexed access ask again, and failed. It now checks exactly the rule of
the specification, and passes.

One seed gave the same program checksum under the default bus timing and under
``+BUS_SEED=7 +AXI_EXTRA_LATENCY=25`` for ``random_b2b`` (seed 12),
``random_memwait`` (13), ``random_red_b2b`` (58) and ``random_review_memwait``
(77, the setting of ``two_timings``), and under four timings
(bus seeds 7, 8 and 9, the last with 300 cycles more AXI latency) for
``random_units_memwait`` (401). These runs compared the checksums by hand.
``two_timings`` runs seed 77 of ``random_review_memwait`` under two timings and
passes.

Of the ``seg_*`` tests, all pass on the design with the burst paths for
segment loads and stores. ``seg_rate`` measures 32.00 bytes per cycle for the
segment loads and the segment stores of every shape it runs (the stores
measured 0.71 bytes per cycle while they moved one field per single-beat
transfer). With every access on v8, ``seg_rate_one_group`` measures 21.33 to
24.38 bytes per cycle for the loads (21.33 at nf 5, 24.38 at nf 2, 4 and 8, the
same at EEW 8 and 64) and 32.00 for the stores, with every byte crossing the
port once and the registers matching the model.
``seg_reset`` used to fail in its second round with v24 bytes that the model
did not expect. They were the bytes of v8 that the design had stored and
loaded back, and v8 is undefined after the reset. The model compared them
because it took a load of bytes stored from unknown registers as known, and it
now treats them as unknown (see the reference model above).

``seg_store_ro_page``, ``seg_ff_trim_each``, ``seg_overlap_each`` and
``seg_misaligned_each`` pass on the same design. ``seg_reset_store`` failed
while segment stores used single-beat transfers, because no round could cut a
write burst between its beats. With the store bursts, two of its four rounds
cut a burst after its first beat, and it passes (seed 95).

``seg_store_war`` (seed 98) and ``random_store_war`` (seeds 181 to 183 in
``dv/tests/top.list``, 401 to 420 in ``dv/tests/top_long.list``) pass. The
directed test runs 121 stores and 1,449 instructions in all, in 81,585 cycles
(84 s). The 23 listed seeds of the random test take 7,582 to 19,276 cycles
each, and seeds 181 to 187 took 11 to 18 s. Under ``+BUS_SEED=7
+AXI_EXTRA_LATENCY=25`` the directed test and seeds 181 to 183 pass as well,
with the program checksums of the default timing. The younger instructions enter
once the store has its answer, a median of 76 cycles after the store, and the
next case, which starts only after the unit has drained, begins a median of
467 cycles after the first of them. So the writers reach the design while the
store is still moving its data on the slow W channel. In the first case the
``vadd.vi`` of v17 is accepted 72 cycles after ``vssseg2e8.v v16``, and the
next case begins 631 cycles after the store. A planted fault that lets a
writer overtake a segment store fails both tests (see Planted faults).

``owner_bubble`` measures the cycle that the registered write owners cost
where a shared port writes a bank that another port owned last, on a quiet bus
with a store of the result behind each write. A ``vslidedown.vi``, a
``vmand.mm`` into v0 and a ``vredsum.vs`` behind a load that has drained take
one cycle more from acceptance to the store's first W beat than behind a
drained write of their own port, at SEW 32 and LMUL 1/2 and at SEW 64 and
LMUL 1 (slide 22 and 21 cycles, 23 and 22, ``vmand.mm`` 27 and 26 at both,
``vredsum.vs`` 30 and 29, 31 and 30). Directly behind the load the slide takes
22 and 24 cycles and ``vmand.mm`` 32, because it also waits for the load's v0
rows. For a chain of eight reductions, each taking the one before as vs1, the
figures include any owner cycle of each result and do not separate it from
the rest of a reduction. From the first acceptance to drained, one
``vredsum.vs`` at SEW 64 and LMUL 1 takes 26 cycles and a chain of eight 180
(22.0 for each further one), ``vfredusum.vs`` at SEW 32 and LMUL 8 95 and 725
(90.0), and ``vfredosum.vs`` at SEW 64 and LMUL 1 56 and 413 (51.0). The
specification gives no figure for these, so the test checks the results
against the model and no rate. The reduction latencies of the
microarchitecture are derived from pipeline depths and are not measured,
except the ordered sums' 5 cycles per active element (``red_unit``).

``outside_row`` passes. In none of its 30 cases (narrowing, widening,
extension, compare, mask and index forms at fractional LMUL, and one widening
at LMUL 1, with their sources in v31, and one narrowing with vs2 in v30) does
the store of the result wait for the ``vfdiv`` at LMUL 8 that writes the
register past the group, directly or through a move. The store sends its
first W beat 18 to 27 cycles after the instruction is accepted (95 and 44 for
the two indexed loads), 480 to 560 cycles before the divide retires. A read of
a row past the group, if a step makes one, therefore holds nothing up at the
ports, and only an assertion inside the design can see it. The test's 25
further cases, with an older writer or a younger writer of the top source
register itself, match the model as well.

The gather figure (0.780 elements per cycle against 0.75) is close to its
ceiling. A read slot is held about 42 cycles, and 32 slots give about 0.76 to
0.78 elements per cycle.

The ``wrport_*``, ``random_wrport_*`` and ``wild_overwrite`` tests passed on
the design with the registered write owners, in a ``.ci/run`` of that design.
They were not run on the design with the combinational write readies before
it. ``random_wrport_long`` passed in the one whole run of ``make
test-top-long``, which predates this version's last RTL changes.
The bins of ``cg_wrport`` and ``cg_wrport_lane`` have not been measured, and
some of them (an LSU write held off, which needs a lane's own result in its
bank) may turn out to be unreachable and need an entry with its reason in the
exclusion list.

The eleven ``dep_*`` and ``random_dep_*`` tests of ``dv/tests/top.list`` pass
on the design before and after the port changes of this version (``make
test``, 22 s together on three jobs). Before they first ran, on a testbench built with a stand-in for ``ev_top`` that accepts everything,
the model answers none of the directed tests' instructions illegal at the
seeds of both test lists. ``dep_trap`` faults in all twelve rounds at seed 158
and in eleven at seed 547, where the masked store of round 9 has every
element on the read-only page masked off.

``rev_vset_illegal``, ``rev_illegal_divide`` and ``rev_flags_divide`` pass
when their lines of ``make test-top`` are run alone (seeds 78 to 80, 0.2, 2.6
and 3.9 s of CPU). They offer the younger instruction from the cycle after the
illegal instruction is accepted. The trap comes 5 to 14 cycles after that
acceptance for the ``vsetvli`` and 5 to 84 cycles after it for the ``vadd``,
while the ``vfdiv`` is still running, and neither is accepted before it. The
DZ update of the ``vfdiv`` arrives in the cycle before the testbench sees
``drained_o`` high, in both rounds. No planted fault that lets an instruction
in behind an illegal one or moves a flag update past ``drained_o`` has been
run against these tests.

Some checks run in every test: the response order and contents, the trap
window, valid and ready low in reset, ``mem_busy_o`` high while AXI writes are
outstanding, ``drained_o`` low while any AXI transfer is outstanding, and the
cycle watchdog (2,000,000 cycles, plus 20,000 cycles for any single instruction
or response). A hang therefore ends as a ``FAIL`` with the instruction it
stopped on.

Cover points
~~~~~~~~~~~~

The testbench collects these covergroups (``ev_tb_cov``):

==================== ===================================== ====================================
covergroup           sampled                               points and crosses
==================== ===================================== ====================================
``cg_insn``          every accepted instruction, with the   class (vset, CSR, multiply-add,
                     vtype and vstart in force before it    widening multiply-add, add/sub/mul,
                                                            widening add/sub/mul, each load and
                                                            store kind with the indexed and
                                                            segment kinds, other) x SEW x LMUL,
                                                            class x masked, class x vstart
                                                            above 0
``cg_fp``            every accepted FP instruction          operation x ``.vv``/``.vf`` form,
                                                            frm (five modes and reserved)
``cg_resp``          every response taken                   kind x issue mode, fault cause x
                                                            faulting element 0 or later
``cg_axi``           every R beat and B response            direction x OKAY, SLVERR, DECERR
``cg_mmu``           every MMU answer                       page size x no fault, page fault,
                                                            access fault
``cg_segidx``        every indexed and segment access       kind (unit-stride, strided,
                     accepted with a legal vtype            unordered and ordered indexed,
                                                            fault-only-first) x load or store
                                                            x nf 1 to 8, and indexed kind x
                                                            load or store x index EEW
``cg_plan``          the scenarios of the plan below,       one bin per scenario
                     from the accepted instructions, the
                     model state, the answers and the
                     ports
``cg_wrport``        every cycle in which two or more of    for each pair of the LSU, ev_perm,
                     the shared write ports (``lsu_wr``,    ev_red and the divide result, both
                     ``perm_wr``, ``red_wr`` and the        writing, or one held off (valid
                     divide result) are valid               without ready) and the other
                                                            writing or held off
``cg_wrport_lane``   every cycle in which a lane's divide   lane 0 to 3 x the writer in that
                     result waits for its bank              cycle (LSU, ev_perm, ev_red, or the
                                                            lane's own pipelines when no shared
                                                            port writes)
==================== ===================================== ====================================

The scenarios of ``cg_plan`` are these. An answer is matched to its instruction
by order, because every accepted instruction gets exactly one response.

=============================== ===========================================================
bin                             hit when
=============================== ===========================================================
``osum_vl_zero``                a ``vfredosum`` or ``vfwredosum`` is accepted with vl 0
``osum_nan_middle``             one of them has a NaN on an active element other than the
                                first and the last
``resume_mask_undisturbed``     a masked arithmetic instruction is accepted with vstart
                                above 0 under mask-undisturbed policy
``ff_fault_first``              a fault-only-first load (also segment) answers a fault at
                                element 0
``ff_trim``                     any answer trims vl
``scatter_ordered_overlap``     two active elements of an ordered indexed store write a
                                common byte
``fma_rdn``                     a multiply-add is accepted under RDN (the exact
                                cancellation of ``rdn_cancel`` is checked by that test,
                                not sampled)
``reset_busy``                  reset is asserted while ``drained_o`` is low
``accept_after_reset``          after such a reset, an instruction is accepted in the
                                first cycle out of reset
``flush_translating``           ``mmu_flush_req_i`` is high while a translation is
                                outstanding
``flag_nx`` to ``flag_nv``      an ``fflags_valid_o`` update carries that flag
``vxsat``                       ``vxsat_valid_o`` pulses
``bus_error``                   ``bus_error_o`` rises
``vl_zero``                     an arithmetic instruction is accepted with vl 0
``seg_fault_later``             a segment access answers a fault above element 0
``idx_fault_later``             an indexed access answers a fault above element 0
=============================== ===========================================================

Each row of the test table maps to cover points as follows. The rows whose
purpose is a rate or a latency (``chaining``, ``answer_latency``, ``mem_busy``,
``fma_loop_64/16``, ``vrgather_rate``, ``rev_compare_rate``) check their own
figure and have no cover point. So have ``hazards``, ``offsets``,
``straddle``, ``mem_overlap``, ``masked_unmapped``, ``stale_translation``,
``strided_in_beat``, ``idx_index_hazard``, ``mask_blocked``, the
``rev_*_window`` rows and the ``red_*`` rows other than ``red_osum_nan``, whose
scenarios (register and address overlaps between instructions in flight,
addresses inside beats and pages, the operand values of reductions) are not
sampled.

=================================== ======================================================
test rows                           cover points
=================================== ======================================================
``smoke``, ``csr``                  ``cg_insn`` classes vset, CSR, multiply-add and stores
``fma_*``, ``fma_widen``            ``cg_insn`` FP classes x SEW x LMUL, ``cg_fp``
``rdn_cancel``                      ``cg_plan.fma_rdn``, ``cg_fp.cp_frm``
``random_*``, ``trap_holdoff``,     ``cg_resp.x_kind_mode``
``illegal_behind_long``,
``rev_vset_illegal``,
``rev_illegal_divide``
``resume_vstart``                   ``cg_plan.resume_mask_undisturbed``,
                                    ``cg_insn.x_class_vstart``
``flags``, ``red_flags``,           ``cg_plan.flag_*``
``fp_compare_snan``,
``rev_flags_divide``
``mem_faults``, ``idx_faults``,     ``cg_resp.x_cause_elem``, ``cg_plan.idx_fault_later``,
``seg_access``                      ``cg_plan.seg_fault_later``
``ff``, ``seg_ff``                  ``cg_plan.ff_fault_first``, ``cg_plan.ff_trim``,
                                    ``cg_segidx`` fault-only-first bins
``axi_errors``,                     ``cg_axi``, ``cg_plan.bus_error``
``axi_write_slverr``
``tlb_flush``                       ``cg_plan.flush_translating``
``reset``, ``reset_units``,         ``cg_plan.reset_busy``, ``cg_plan.accept_after_reset``
``rev_red_reset``
``page_sizes``,                     ``cg_mmu``
``large_page_faults``
``class_sweep``                     ``cg_insn.x_class_sew_lmul``, ``cg_segidx`` indexed
                                    kinds at nf 5
``fixed_point``, ``int_extremes``   ``cg_insn`` integer classes, ``cg_plan.vxsat``
``fp_convert``, ``fp_rod``          ``cg_insn`` conversion and divide classes, frm reserved
``perm``                            ``cg_insn`` permutation, mask and scalar classes
``idx_scatter_*``                   ``cg_segidx.x_indexed_dir_eew``,
                                    ``cg_plan.scatter_ordered_overlap``
``random_segidx_*``,                ``cg_segidx``
``segidx_fields``
``red_osum_nan``                    ``cg_plan.osum_nan_middle``, ``cg_plan.osum_vl_zero``
``wrport_*``, ``random_wrport_*``   ``cg_wrport``, ``cg_wrport_lane``
``wrport_reset``                    ``cg_plan.reset_busy``, ``cg_plan.accept_after_reset``
=================================== ======================================================

The testbench is always built with ``--coverage-user``, and a run writes its
counts only when given ``+COVERAGE_FILE=<file>`` (``run_top.sh`` gives it when
``DVTOP_COVDIR`` is set). The counts are read from the data files, because
``get_coverage()`` returns 0 in Verilator. ``dv/tb/cov_report.py`` sums the
files, prints the bins hit per cover point and cross and fails on any bin that
is neither hit nor listed as unreachable, with its reason, in
``dv/coverage_exclusions.txt``. A listed bin that is hit fails the report too.
The unreachable bins are the reserved vtypes (a SEW above LMUL times ELEN runs
under vill and is counted at no SEW), the masked bins of encodings without a
vm bit, ``vfrsub.vv`` (which does not exist) and the ``cg_segidx`` kinds that
only segment classes reach (unit-stride, strided and fault-only-first at one
field, and fault-only-first stores).
An instruction that its vtype makes illegal (a widening instruction at SEW 64
or LMUL 8, an FP instruction at SEW 8, a segment group past eight registers) is
still accepted and answered, so it is counted at that SEW and LMUL. Its bins
are reachable and are not listed. ``class_sweep`` sends one instruction of
every class at each of them.

The bins were measured on the plain top-level testbench, which always collects
the covergroups: the 117 tests of ``dv/tests/top.list`` at the time ran with
``DVTOP_COVDIR`` set and ``cov_report.py --no-code`` read their files. All 117
passed, and every bin was hit or listed except
``cg_wrport.x_perm_red.held_x_held``, in which ``ev_perm`` and ``ev_red`` are
both held off in one cycle. Seeds 139, 143 and 144 of ``random_wrport_b2b``
hit it, so it is reachable. Seed 143 is in the list, and seed 144 is in
``dv/tests/top_long.list``, because every bin it hits is also hit by other
tests of the list. Of
the 128 bins left open by an earlier partial run of ``make coverage``,
``class_sweep`` alone hits 69 class, SEW and LMUL bins, ``large_page_faults``
alone the four faults on 2 MiB and 1 GiB pages, ``red_osum_nan``,
``rev_red_window`` and a trace hit ``osum_vl_zero``, and the indexed segment
stores at nf 5 and 6 come from ``class_sweep`` and the random segment streams.
The SLVERR answer to a write was hit once, by ``random_segidx_memwait``, and
``axi_write_slverr`` was written to hit it on purpose. ``axi_write_slverr`` and
``segidx_fields`` were checked with slang but have not been built or run.

Code coverage
~~~~~~~~~~~~~

``make coverage`` builds the unit testbenches and the top-level testbench with
``--coverage-line`` (``COVERAGE=1``), runs the tests of ``make test`` once,
with every run writing its own data file into ``build/coverage``, and then runs
``cov_report.py`` on all of them. The
report counts the RTL of ``rtl/ev_top.f`` and the lists it names. The bound
checkers, the testbenches and the models are not counted, and
``dv/coverage.vlt`` turns the line coverage of ``dv/`` off so that the
testbench is not instrumented. The report fails when the lines or the branches
of the whole RTL fall below 90%, and it writes the lines and branches not hit,
by unit, to ``build/coverage/missing.txt``.

Verilator 5.052 has no separate branch coverage. ``--coverage-line`` gives two
kinds of point, and the report counts them as follows:

* A line point is a run of statements (a block, or one arm of an ``if`` or
  ``case`` that holds statements) with the source lines it spans. The line
  figure counts source lines: a line is hit when any point that spans it was
  hit.
* A branch point is one arm of a decision: the ``if`` and ``else`` arm of
  every ``if`` (an ``else`` arm is counted even when the source has no
  ``else``), every ``case`` item, and the two arms of every ``?:``. The branch
  figure counts these arms, each once per source position, hit when any
  instance in any run took it.

A continuous assignment carries no point of its own, only the arms of a ``?:``
in it, so a module written only with ``assign`` (``ev_lop3``, for example) is
not in the figures. Points of a module instantiated several times are merged,
so a figure is per line of source, not per instance. The report fails when a
counted file with an ``always`` block has no point in any run, which means no
testbench compiled it. Code points can be excluded by file and line in
``dv/coverage_exclusions.txt``, each with its reason, and a single branch arm
by file, line and arm (``branch rtl/lsu/ev_lsu_seg_pick.sv:50:else``), which
leaves the line and the other arm counted. An exclusion that matches no point,
or whose point was hit, fails the report. Verilator 5.052 never counts an arm
whose body is a ``return`` inside a function, so the functions of the RTL
assign their result in every arm and return it once at the end. When six
functions (in ``ev_ialu_alu``, ``ev_opc``, ``ev_perm_rows_plan``,
``ev_seq_dec``, ``ev_lsu_chk`` and ``ev_perm_eng``) were rewritten that way,
each was compiled in its old and its new form into one small module, which
was not kept, and both were run over every input (2,000 random rows for
``sew_elem``). The two forms agreed on all 256,104 inputs.

Built with coverage, the ev_red unit testbench used to compile for over half an
hour. Verilator 5.052 gives both arms of every ``?:`` a branch point, and in a
generate loop every bit gets its own pair. Inlined into each of the four lanes,
the bit-level shifters, leading-zero counters and multiplier trees that the
ev_red testbench takes from ev_fma, ev_ialu and ev_cvt carried most of the
counters. The ev_red model had 67,715 counters for 876 source positions (26,400
of them on the two arms of one line of ``ev_fma_segshift``), in 259 MB of C++
against 130 MB without coverage, and its files took 60 to 150 s each to compile
at ``-Os`` on the shared machine. Two settings of every ``COVERAGE=1`` build
deal with this:

* ``dv/coverage.vlt`` keeps ten bit-level modules (``ev_fma_segshift``,
  ``ev_fma_lopfix`` and the others listed there) as modules of their own
  (``no_inline``), so their code is generated once and shared by every
  instance. The ev_red model then has 14,837 counters in 186 MB of C++, with
  the same 876 source positions, so the report counts the same points.
* The model is compiled at ``-O1``. One file of the ev_red model that took
  151 s at ``-Os`` compiled in 65 s at ``-O1`` and in 36 s at ``-O0``. We do not
  use ``-O0``, because the ev_red tests simulate too slowly at ``-O0``.

These figures come from verilating the ev_red testbench with and without the
settings and compiling single files. With them the top-level testbench built in
2,457 s (``DVTOP_JOBS=4``, at a load of 15 to 19). The ev_red unit build was
stopped by the memory guard of the shared machine after 57 minutes at that
load, while one file of its model compiled at about a quarter of a core and
3 GB, so its build time is still not known.

Without coverage, ``dv/unit/red/red.mk`` verilates the ev_red testbench
hierarchically: the arithmetic blocks listed in ``dv/unit/red/red_hier.vlt``
(the multiplier, three-input adder, aligner and leading-one logic of ev_fma,
the ALU and multiplier of ev_ialu, and the converters of ev_cvt) are verilated
once per parameter set and shared by the four lanes and the ordered-sum FMA of
ev_red. The flat build and the hierarchical build of the model
(``make -f dv/unit/red/red.mk test-red``) took about the same CPU time (927 s
at a load of 5 to 10, and 932 s at a load of 10 to 15), and peak memory fell
from 1.8 GB to 1.0 GB. The model's own C++ fell from 130 MB to 46 MB. Run side
by side at a load of about 14, the three seeds of ``test-red`` took 43 to 48 s
of CPU each on the hierarchical model and 97 to 112 s on the flat model. ev_fma, ev_ialu and ev_cvt cannot be hierarchical blocks
themselves in Verilator 5.052, because a struct given to their ``tag_t``
parameter stops Verilator with an internal error. The coverage build was not
tried hierarchically, so it stays flat.

Whole run
^^^^^^^^^

``make ci`` runs the coverage report at the end of every run, on the data of
its own tests. The figures below come from the last ``.ci/run`` (eight cores, 236 runs
with a data file each, 50 min 57 s and 20,090 s of CPU for the whole CI run).
Every test-plan cover bin was hit or is listed as unreachable. An
excluded line inside a hit block fails the report.

========== ====================== ======================
unit       lines hit              branches hit
========== ====================== ======================
ev_cmt     102 / 102 (100%)       43 / 43 (100%)
common     17 / 17 (100%)         14 / 14 (100%)
ev_cvt     307 / 307 (100%)       146 / 146 (100%)
ev_fdiv    642 / 642 (100%)       229 / 229 (100%)
ev_fma     283 / 283 (100%)       95 / 95 (100%)
ev_ialu    367 / 367 (100%)       167 / 167 (100%)
lane       744 / 744 (100%)       289 / 289 (100%)
ev_lsu     1,537 / 1,537 (100%)   686 / 686 (100%)
ev_perm    565 / 565 (100%)       275 / 275 (100%)
ev_red     325 / 325 (100%)       178 / 178 (100%)
ev_sb      235 / 235 (100%)       71 / 71 (100%)
ev_seq     1,051 / 1,051 (100%)   657 / 657 (100%)
top        42 / 42 (100%)         4 / 4 (100%)
all RTL    6,217 / 6,217 (100%)   2,854 / 2,854 (100%)
========== ====================== ======================

In the coverage build ``red_unit`` is the longest line (1,454 s, its build
833 s of it), and the instrumented top-level build peaks at 4.2 GB in
Verilator's own pass and 6.5 GB over all its processes, which
``dv/tests/top_build.list`` and ``dv/tests.list`` declare.

Cases for arms the top level misses
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The cases below were added to unit testbenches for arms that the tests of the
top level do not reach, and they run in every form of those tests.

``rtl/perm/ev_perm_eng.sv``, the value state waiting while the mask writer
reports. A scalar answer and a lane mask job read through the one read port
of ev_perm and answer a fixed number of cycles after their read, so with the
write port open the report never falls in the cycle of the value. The
value-collision case of ``perm_unit`` shuts the write port for 0 to 31 cycles
from the first mask beat, which moves the report across that cycle, and fails
if no value was held.

``rtl/cmt/ev_cmt.sv``, the ``?:`` arm that applies a page
check answer to the memory record entering in the same cycle when no record
is pending. In the random traffic of ``cmt_unit`` entry stays closed while a
memory record waits and answers come a cycle or more after entry, so the
answer-at-entry case drives 12 memory records, each behind up to two plain
records, with the answer in their entry cycle, and checks every response.

``rtl/lsu/ev_lsu_chk.sv``, the wait of the second-page visit of a
unit-stride access on a full translation buffer. With the pipes held, the
load buffer takes 515 entries (512 in its RAM and 3 read ahead). The new case
of ``lsu_chk_unit`` fills it with a strided load over 510 or 511 pages and
then sends three unit-stride loads across a page boundary, each of which adds
its first page at the visit of its second and its second page at its end. So
after 511 pages the third load finds the buffer full at its second page.

``rtl/perm/ev_perm_eng.sv``, the drain state waiting on a progress
report that has not been sent. The engine's report waits while the mask
writer reports, and a slide at a small vl ends with rows that have no enabled
byte, which leave without the write port. The report-collision case of
``perm_unit`` issues such a slide and, a swept 0 to 23 cycles later, the
beats of a lane mask job, with the register file ports never stalling, 300
times per seed. It counts the drain cycles with a report held through the
hierarchy and fails if there are none.

``rtl/lsu/ev_lsu_seg_pick.sv`` line 50, the ``else`` of ``if (src <
BANK_BYTES)`` inside the constant loops of the read-out network. The highest
source byte over every output byte, nf, EEW and field is 8 times
``ROW_BYTES`` less one, and the bank holds ``SEG_BANK_ROWS`` (8) rows of
``ROW_BYTES``, so the guard always passes. ``ev_lsu_seg_pick_chk`` computes
that highest byte at elaboration and stops with ``$fatal`` if it lies outside
the bank, which fails ``make lint``.

A row of a new group in ``ev_lsu_segbuf`` always finds the previous bank
closed. The row assembly emits the rows of a unit-stride segment load one
after the other without a gap (``ev_lsu_ag`` walks every 64-byte block of the
range, and a block without access still passes as a plan-only step with its
rows), and a bank closes on the last row of its group or on the final entry.
The segment buffer therefore has no logic that closes an open bank for a new
group. It had such an arm once, which no test reached and which was listed
here as an exclusion. The assertion ``a_open_closed`` of
``ev_lsu_segbuf_chk`` fails any test in which a new group finds a bank open.
This rests on that reading of the row assembly and the assertion, not on a
formal proof.

The new cases were measured in their unit's testbench built with coverage,
and each unit's data were read by ``dv/tb/cov_report.py`` with ``--rtl`` set
to that unit's file list:

=================== ==================== ================ ==================================================
unit test           arm                  times hit        make target
=================== ==================== ================ ==================================================
``cmt_unit``        ev_cmt 89 ``?:``     60 in 5 seeds    ``make -f dv/unit/cmt/cmt.mk test-cmt COVERAGE=1``
``lsu_chk_unit``    ev_lsu_chk 394 else  131 in 4 runs    ``make -f dv/unit/lsu_chk/lsu_chk.mk test-lsu-chk COVERAGE=1``
``perm_unit``       ev_perm_eng 524 else 32 in 3 seeds    ``make -f dv/unit/perm/perm.mk test-perm COVERAGE=1``
=================== ==================== ================ ==================================================

In these unit builds ev_cmt has 86 of 86 lines and 40 of 41 branches hit and
ev_perm 523 of 523 lines and 260 of 263 branches. The arms that each unit
test leaves open are hit by the top-level tests of the whole run.

``lsu_unit`` built with coverage (``make -f dv/unit/lsu/lsu.mk test-lsu
COVERAGE=1``, 16 runs) passed with ``a_open_closed`` and
``ev_lsu_seg_pick_chk`` in place. The report, given the file list
``rtl/lsu/ev_lsu_pipe.f``, found both branch exclusions matched and neither
arm hit, and counted 928 of 929 lines and 391 of 396 branches of the LSU pipe
in these runs. That was before the arm of ``ev_lsu_segbuf`` was removed.

These unit tests ran again with coverage in the ``.ci/run`` whose report is
given under Whole run, and every line and branch arm of ev_cmt, ev_lsu and
ev_perm was hit there.

ev_seq's own unit test has 163 legality cases, with their answers from the RVV
specification and the interface specification, and a random sweep of
encodings over every opcode group, SEW, LMUL, mask and tail policy, vstart,
frm and the CSR and vset forms, each answer checked against the reference
model. The top-level ``decode_sweep`` sends legal and illegal encodings
through the issue port and checks every answer against the reference model.
It skips a drawn instruction whose address, mask or scalar answer rests on
register bytes the model does not know, as every random stream does (see the
reference model above). Such
bytes come from loads of bytes that an unordered indexed store wrote with
different values, and before the skip the long runs of seeds 101 and 102 failed
on them. ``idx_unknown`` is the short form of that failure: an index written
under an unknown mask bit to the same value either way, where the design loads
from that index and the old model loaded from its placeholder and compared the
result as known. With the fixed model, which passed
``make -f dv/tests/traces.mk model-traces`` and ``model-legality``,
``idx_unknown``, ``decode_sweep`` seed 91 and the three long runs pass on a
build of the top-level testbench (``dv/run_tests.py``). The runs of 10,000
instructions skipped 507 draws at seed 101 and 275 at seed 102.
It then sends a list of reserved encodings and their legal neighbours, one
rule of RVV 1.0 each (segment stores with sumop 10000, ``vcompress`` with a
misaligned or masked form, whole-register and mask accesses of a reserved
width or count, ``mew``, the overlap rules of slides, gathers, mask scans,
narrowing and widening forms and indexed segment loads, ``vid.v`` and
``vmv.x.s`` fields, FP conversions at SEW 8 and index and ``vrgatherei16``
EMUL limits). There the design is compared with the model as everywhere, and
the model's answer with the one the specification gives.

Every test compares the design's answer with the model's for every accepted
instruction. The issue model also keeps each instruction on whose legality
the two differ, and the end of every test lists them all with the instruction
word, vtype, vl, vstart, frm and both answers, and fails.

CI and longer runs
~~~~~~~~~~~~~~~~~~

``.ci/run`` is what CI calls on a clean clone. It checks for the tools,
installs what the run needs (ccache from Debian, softfloatpy and docutils from
PyPI), works with an empty or unwritable ``HOME``, and runs ``make ci`` with
one core per job (``nproc``, which counts only the cores the run may use).
``make ci`` hands the lists to ``dv/run_tests.py`` in one run, so its last
line (``N passed, N failed``) counts every check. The lists form four chains
that share the cores and run side by side:

1. ``dv/tests/top_build.list`` and ``dv/tests/top.list``: the build of the
   top-level testbench, then the top-level tests, longest first,
2. ``dv/mutants/ci.list``: the mutant rows of the units in
   ``dv/mutants/ci_units.txt``. A copy builds with two threads and then runs
   its test on one, so the line runs three copies at a time on four cores
   and one on two. It is the longest chain, so it is queued second and starts
   beside the top-level build,
3. ``dv/tests.list``: the unit tests, then ``fp_ref_unit``, which reuses the
   FMA unit's model,
4. ``dv/ci.list``: lint, elaboration, the proofs and the documentation build
   (``make docs``, every page of ``doc/`` through docutils with a warning
   counted as a failure).

Each list line names the cores it keeps busy and the memory it can reach
(``build:top 4c 4g``), and a line starts only when both fit beside the
lines already running. The cores are the job count, and the memory is the
machine's less 3 GB, which is also checked against what the kernel reports
free. A line is told its cores in ``SLOT_CORES`` and sizes its own jobs from
them, so on two cores the top-level build, the elaboration and the mutant
copies each run with two threads and one line at a time. A line that has
waited 30 seconds holds back the lines queued behind it until it fits, so a
build that needs four cores is not starved by a stream of one-core tests.

A line holds its declared cores for its whole run, even where it uses fewer,
as in the serial pass of the elaboration or the last copies of the mutant
chain. So ``dv/run_tests.py`` also reads ``/proc/stat`` for the cores it may
use and counts how many of them stood idle, on average, over the last ten
seconds. When no line started in that time, the next queued line that fits in
that count and in memory starts, up to twice the job count in declared cores. Such a start is printed
as ``started on idle cores``. Nothing starts this way behind a line that has
waited five minutes, so a wide line still gets its cores once the lines
running then have ended. Every line prints its CPU time beside its wall time (user and
system time of its whole process tree), and the run ends with its wall time
and the sum of the CPU times.

Verilator expands every call of a testbench task in place. A test that
calls a long case task from many lines therefore becomes one huge coroutine,
and the top-level tests run their cases from tables through a single call
instead. ``outside_row`` once called its two case tasks from 55 lines, which
made a 300,000-line function. Verilator's own pass then reached 11 GB, that
one file compiled for over 25 minutes, and the run that put every CI line
side by side lost the build to the kernel's out-of-memory killer. With the
table the build (``make dvtop-build DVTOP_JOBS=4``) peaks at 2.8 GB and
takes 10.3 minutes.
A line that the kernel kills is run once more and named at the end
of the summary.

The top-level tests wait only for their own build, not for the unit tests.
Within a chain a ``---`` line waits for everything above it, and a failed build
step fails the rest of its own chain. Lists given after a ``=`` wait for every
chain and run last. ``make test`` runs the top-level chain and the unit tests.

``CI_COVERAGE`` decides whether ``make ci`` includes coverage, and its default
is 1. The first two chains then run exactly as in ``make
coverage``: every unit and top-level testbench is built once with line
coverage (``COVERAGE=1``), every run writes its own data file, and the report
of ``dv/coverage.list`` runs after every chain has ended. It fails below 90%
of the lines or branches or on a cover bin neither hit nor listed, and then
``make ci`` fails. No test runs twice. ``make ci CI_COVERAGE=0`` runs the same
tests on plain testbenches and no report. The root ``Makefile`` sets
``COVERAGE=1`` for both targets before ``dv/coverage.mk`` records the mode,
because an outer make that recorded ``0`` would make every instrumented
testbench look stale to the builds under it. The mutant copies are always
built without coverage, because ``dv/mutants/run.py`` removes ``COVERAGE``
and ``DVTOP_COVDIR`` from their environment.

``dv/mutants/run.py`` has no unmutated run of its own, because the unit
tests of the second chain run every unit test on the unmodified tree in the
same run. The rows of a unit share one copy of the tree, in which the line of
every row is rewritten as a schema. That line behaves as the row's new text
when the copy's selection names the row and as the old text otherwise. The
selection is a package variable (``ev_mutant_pkg::selected``) that reads its
row number from ``mutant.sel`` in the copy when the simulation starts. The
package and the rewritten lines exist only in the copy, so the design holds
no switch (the forms of the rewrite are on the mutant page). Each unit's
testbench is therefore built once, and the unit's rows then run one after
another, each ending at its first failing seed or check. The units run side
by side. The copies compile their models at ``-O0``, except the units of
``dv/mutants/optimized.txt`` (the LSU), which keep their test's own flags and
start first.

A row named in ``dv/mutants/cases.txt`` runs only the cases of its unit test
that reach its line, chosen by make variables of the test that the runs read
and the build does not (``RED_INSTRS`` of ``dv/unit/red/red.mk``). The cases
kept are exactly those of the whole run, because the generator draws every
case and drops the others. M045 sits in ev_red_fsum, which only the FP sums
use, and M046 in ev_red_ostream, which only the ordered FP sums use, so they
run those instructions alone, and the ev_red copy builds at ``-O0`` as well.
``make mutants-ci MUTANT_FLAGS=--ids=M045,M046`` runs a few rows as CI runs
them.

A mutant that stalls a unit must end at the testbench's cycle watchdog and not
at a whole-run limit. The ev_seq testbench fails when no handshake happens at
any port for 4,000 cycles while an instruction is offered, the sequencer is
busy or an ID is live, as the LSU testbench does. The ev_red testbench ends a
seed at the first case whose done never came, because the unit then takes no
further case and the run would otherwise go on to its 400,000-cycle limit.

``make elab`` runs in parts side by side, ``ELAB_JOBS`` at a time (the job
count by default). Each unit instantiated in ``ev_top`` is read on its own and
flattened (``syn/elab.tcl``), every lane once for each value of ``LANE``, and
is checked for latches and, with Yosys ``check``, for loops and for undriven
and multiply driven nets. ``LANE`` picks the slices of the shared buses that a
lane drives and reads, and the words that a narrowing micro-op takes in
``ev_xchg_sel``, so it changes the wiring and not only constants, and no lane
stands in for another. ``read_slang`` drives a variable that nothing assigns
with ``x`` through a buffer, which ``check`` counts as a driver. The check
gives the ``x`` bits of every buffer a driver of its own and fails on the
buffers that got one, naming their nets, so no list of all buffers is written.

After its checks, each unit part removes every flip-flop, clocked memory read
and memory write and keeps only the cells that lie on a path from an input to
an output. These port arcs go to ``build/elab/arcs``, one file per unit and set
of parameter values. The last part (``syn/elab_top.tcl``) starts once every
unit part has passed. It reads ``ev_top`` over stubs of the units, which
``syn/elab_stubs.py`` writes from each unit's header, so no unit body is
elaborated or processed a second time. A stub carries the parameter values of
its instance. The part checks the nets of ``ev_top`` itself as above and fails
when ``ev_top`` holds an instance that is not one of the checked units, when no
unit part had the instance's parameter values, or when the ports of the arcs
differ from those of the instance. It then puts the port arcs in place of the
stubs, flattens, and runs ``check`` bit by bit for loops that pass through more
than one unit. The nets of ``ev_top`` are also checked by a part of their
own that does not wait for the units, so they are reported when a unit part
fails. Yosys ``scc`` was not used, because it works on whole cells and
reports loops through wide cells that no single bit closes (it finds one in
``ev_seq``, which ``check`` shows to be none). A latch written as an
incomplete ``always_comb`` reads in as a loop through its own multiplexers and
fails ``check``, and an ``always_latch`` gives a latch cell.

The top-level testbench runs every test task in a process of its own
(``EV_TEST`` in ``dv/tb/ev_tb_top.sv``), which Verilator turns into a coroutine
of its own. With all tasks in one process, Verilator inlined every test into
a single 22 MB function that compiled in one thread and took 7.9 GB to
verilate. Verilator now joins its output files into at most ``DVTOP_GROUPS``
(24) compile units of fast code and as many of slow code, which build in
parallel.

Elaboration cost
~~~~~~~~~~~~~~~~

The pass across units used to read the whole design with its hierarchy kept,
which gives one module for each instance (17,899), and lowered every process of
it once more. It took 609 s of CPU, about half of it in ``proc_prune``. Reading
``ev_top`` over the stubs and the port arcs now takes under a second. The unit parts each
add one read of their stub and the port arcs, a few seconds for the large ones.
The undriven check no longer writes every buffer of a unit to a file, which
was 14 MB for each lane and 13 MB for ev_red.

The whole of ``make elab`` was timed before and after the change, on the
shared build machine pinned to six cores (``taskset -c 2-7``) while other jobs
kept it at a load of 11 to 18, so the wall times are far above those of idle
cores. CPU time is user plus system time of the whole make:

================================== ============ ========== =========
run (make target)                  ELAB_JOBS    wall time  CPU time
================================== ============ ========== =========
``make elab``, before              4            854 s      1,132 s
``make elab``, before              2            1,012 s    1,197 s
``make elab``                      4            446 s      541 s
``make elab``                      2            483 s      526 s
================================== ============ ========== =========

The CPU time of the parts, in the two runs with ``ELAB_JOBS=4``, was as
follows (seconds):

=============================== ========= =========
part                            before    after
=============================== ========= =========
pass across units               609       0.5
nets of ``ev_top`` on their own           0.3
``ev_lsu``                      302       311
four lanes together             174       171
``ev_sb``                       20        24
``ev_red``                      18        23
the other six units             9         12
=============================== ========= =========

``ev_lsu`` is now the longest part, and at two jobs it ends the run. Half of
its time is spent in ``check`` and a sixth in ``opt_clean``, and that part was
not changed.

Port budgets
~~~~~~~~~~~~

Every unit of ``ev_top`` is laid out on its own with ``syn/pnr/constraint.sdc``,
which gives each port 500 ps outside the block at 2.5 ns, and nothing times
``ev_top`` after placement. The chip therefore closes only if every signal
between two units keeps to those figures, and ``syn/budget.tcl`` checks them
on the synthesized netlist. Take a signal from an output of unit U through the
top's own gates to an input of unit V. The top's gates are the AND of the
lanes' readies, the divide issue and write agreement, ``ev_v0_bcast`` and the
lane joins, and they count on the side of the unit that they follow. The
sending side is U's logic from its flip-flop to the port plus those gates, and
the signal must arrive at V's input within V's input delay. The receiving side
is V's logic from the port to its flip-flop, and the required time where the
top's gates end must be at least the period less U's output delay. Inputs fed
from the ports of ``ev_top`` and outputs to them are checked in the same way,
against the 500 ps that ``syn/sta.tcl`` gives the top's own ports.

``make synth`` runs the check after the timing report and the summary and
writes ``budget.rpt`` beside them, and ``make synth-budget`` runs it again on
an existing netlist. The report has one row per unit instance and port name
(a bus without its bit index) with the worst arrival at its input bits or the
worst required time at its output bits, the limit, the slack, the failing
bits and the bits that carry no timing (a constant, or an output that nothing
reads). The violations follow, and the last line is ``budget: PASS`` or
``budget: FAIL, N ports``. The target fails on a violation and also when an
instance, its pins or a port of a delay pair can't be found. OpenSTA has no
timing vertex on a hierarchical pin, so the arrival is taken at the leaf
driver of the pin's net and the required time at its leaf loads, which with
ideal wires are the figures at the pin. The clock and reset ports are not
checked, because reset is buffered only in layout, as in ``syn/sta.tcl``.

The unit targets (``make synth-seq``, ``synth-sb``, ``synth-cmt``,
``synth-lane``, ``synth-perm``, ``synth-red`` and ``synth-lsu``) run the same
check on the unit alone under the block constraints, which takes minutes
where the whole design takes about two hours. An output must arrive within the
default input delay of its receiver, and an input's required time must be at
least the period less the default output delay of its sender. A combinational
path from an input to an output spends both budgets, so it always fails here.
These runs only report and print the last line, so the unit's synthesis
figures are kept either way.

A path that cannot be cut without losing a specified rate gets a delay pair in
``syn/pnr/port_budget.tcl``. The pair gives the sender's output delay, the
receiver's input delay, an allowance for the wire between the two blocks and
the reason, and the two delays and the allowance must add up to at most the
period. ``constraint.sdc`` gives the pair's delays to the ports of the block
being laid out (the flow names its unit in ``PORT_BUDGET_MODULE``), and the
check holds those ports to them. The file holds eight pairs, listed with the third run below.

The unit-alone check was run on the netlists that ``make synth-lsu`` and
``make synth-lane`` wrote from the RTL before any budget fix, on the shared
machine.

The whole-design check was first run on the netlist of ``make synth`` of the
tree before any budget fix (a tree that was not kept as a commit, where ``ev_red`` is kept as its own
netlist so that its ports can be timed). The run gave +256.3 ps of worst slack
with no failing endpoint, so the whole design met 2.5 ns, and the check failed
on 235 ports. The check itself took 2 min 22 s and 5.3 GB.

================== ======= ======= ======= ========== ==================================
instance           failing inputs  outputs worst      worst port
                   ports                   slack (ps)
================== ======= ======= ======= ========== ==================================
``u_seq``          15      5       10      −848.0     ``chk.instr`` (required)
``u_sb``           5       3       2       −1,337.9   ``sb.src_lim`` (required)
``u_cmt``          4       1       3       −342.9     ``resp_in.ready`` (required)
``g_lane[0]``      66      17      49      −827.4     ``uop.valid`` (arrival)
``g_lane[1..3]``   24 each 17      7       −827.4     ``uop.valid`` (arrival)
``u_perm``         17      3       14      −742.3     ``prog.rd_id`` (required)
``u_red``          32      0       32      −740.8     ``done.id`` (required)
``u_lsu``          24      0       24      −749.4     ``st_prog.rd_id`` (required)
================== ======= ======= ======= ========== ==================================

A failing output is one whose receiver has more than its 500 ps between the
port and a flip-flop. The progress outputs of every unit (``prog.*``,
``done.*``) fail because ``ev_sb`` and ``ev_cmt`` take them through deep logic,
and ``sb.src_lim`` fails because ``ev_seq``, ``ev_lsu``, ``ev_perm`` and
``ev_red`` compared the limits straight from the port. Lane 0 has more rows
than the other lanes because it alone drives the progress and done ports.

The second run was made on the tree with the registered ports of this version
(also not kept as a commit, its RTL that of the first port commits of this
version) and took 1 h 42 min and 5.9 GB for ``make synth`` as a whole.
That tree registers the lanes' shared reads, the divide permission, the
exchange words, the sequencer's micro-op offers, the LSU's register requests,
load writes, AXI and MMU paths and several limits and releases. It gave
1,565,840 cells, 155,421 flip-flops and +663.6 ps of worst slack with no
failing endpoint, and the check failed on 158 ports.

================== ======= ======= ======= ========== ==================================
instance           failing inputs  outputs worst      worst port
                   ports                   slack (ps)
================== ======= ======= ======= ========== ==================================
``u_seq``          9       2       7       −741.0     ``chk.instr`` (required)
``u_sb``           4       2       2       −265.5     ``sb.alloc_entry`` (arrival)
``u_cmt``          4       1       3       −284.6     ``resp_in.ready`` (required)
``g_lane[0]``      43      11      32      −739.5     ``fdiv_prog.rd_id`` (required)
``g_lane[1]``      13      12      1       −658.5     ``perm_wr.valid`` (arrival)
``g_lane[2]``      12      11      1       −658.5     ``perm_wr.valid`` (arrival)
``g_lane[3]``      13      12      1       −658.5     ``perm_wr.valid`` (arrival)
``u_perm``         12      3       9       −914.2     ``prog.rd_id`` (required)
``u_red``          30      0       30      −843.3     ``done.id`` (required)
``u_lsu``          18      1       17      −857.5     ``st_prog.rd_id`` (required)
================== ======= ======= ======= ========== ==================================

Most of what is left is the progress and done ports, whose receivers
``ev_sb`` and ``ev_cmt`` were not changed. ``make synth-sb`` on the same RTL
(89,622 cells, +615.7 ps, 4 min) fails 12 input ports of ``ev_sb_core`` in the
unit-alone check, the worst ``rd_id_i`` at −884.3 ps and the progress counts at
−479.7 to −662.4 ps, so the limits of all 16 IDs follow the progress inputs
through about 1.4 ns of logic. Registering the progress inputs costs one cycle
of chaining distance, and this has not been tried. The other groups are
``chk.instr``, which ``ev_lsu`` keeps unregistered for the three-cycle answer
and which needs a delay pair, the write valid of ``ev_perm``'s mask writer
(1,158 ps at the lanes) and ``uop.valid`` into the lanes (811 ps).

The third run was made on the tree of this version after the second round of
port changes (design review R91 to R112): ev_sb and ev_cmt register every
input, ev_perm and ev_red send their write ports and ev_perm its read
responses from registers, ev_seq sends the micro-op channel from an output
register and keeps its queue head and limits in registers, and the lanes
register the reduction rows and the divide's rounding-step flag. Eight delay
pairs in ``syn/pnr/port_budget.tcl`` cover the LSU's answer into ``ev_cmt``,
``chk.instr`` into the page checker, and the row and ready of the three shared
write ports across the lanes' owner select. ``make synth`` took 1 h 17 min and
6.0 GB beside a ``.ci/run``. It gave 1,572,777 cells (201,000 µm², 21
fakeregfile macros) and +642.3 ps of worst slack with no failing endpoint, and
the check failed on 21 port bits, worst −309.4 ps.

================== =============================== ========== ====================================
instance           port                            slack (ps) side that spends it
================== =============================== ========== ====================================
``g_lane[0..3]``   ``lsu_wr.valid`` (arrival)      −309.4     ``ev_lsu``, valid at 809 ps
``g_lane[0..3]``   ``fdiv_wr_next_i`` (arrival)    −123.0     ``ev_top``'s divide write agreement
``g_lane[0..3]``   ``fdiv_wr_go_i`` (arrival)      −3.7       ``ev_top``'s divide write agreement
``g_lane[0..3]``   ``uop.unit_ready`` (required)   −78.8      ``ev_top``'s ready pick and ``ev_seq``
``u_seq``          ``uop.uop`` (required)          −78.8      the same path
``u_cmt``          ``resp_in.ready`` (required)    −231.6     ``ev_seq``'s entry ready
``u_cmt``          ``resp_in.spare`` (required)    −254.4     ``ev_seq``'s entry ready
``u_seq``          ``chk.ready`` (arrival)         −164.6     ``ev_lsu``, after ``mmu_flush_req_i``
``u_lsu``          ``vrf_wr.row`` (pair, 1,700)    −20.1      the lanes' owner select
================== =============================== ========== ====================================

The unit-alone checks of this version pass on ``ev_sb`` (``make synth-sb``),
``ev_cmt``, ``ev_perm``, ``ev_red`` and the lane (``make synth-lane``, with the
shared write pairs). ``make synth-seq`` failed 9 ports on the tree of that run:
the VPU's issue port, which the core side times, ``resp.ready`` and ``resp.spare`` into
``issue_ready_o``, ``sb.alloc_valid`` (555.6 ps) and ``uop.ready``. ``make synth-lsu`` on this version
(247,897 cells, +631.2 ps, 49 min, 5.0 GB) fails 2 ports: ``chk.ready`` and
``mmu.flush_req`` (−157.7 ps each, the flush path). Its delay pairs hold.
On the previous version (240,705 cells) ``axi_wr.b_ready`` failed as well, by
60.0 ps, and the answer left at 141.7 ps against 250 and ``chk.instr`` was
required at 1,234.5 ps against 1,000. Registering
``resp.ready`` would cost a response-queue place or the entry rate of one
instruction per cycle, and registering the issue inputs would make the
scalar answer four cycles. The cost of the second round in rates is in the
README: ``fma_loop_64`` fell from 4.00 to 3.76 FMAs per cycle in steady state
(target 3.6), ``vrgather_rate`` from 1.05 to 1.01 elements per cycle and the
compare rate from 0.200 to 0.180, because a consumer now starts one or two
cycles later behind its producer. The budget check stays a miss after these
two rounds.

The lanes were then changed on the two lane rows of the third run. A lane
takes a shared row when the sender's valid meets its own ready, so ``ev_top``'s
AND of the write readies goes back only to the sender, and the lane drives
``fdiv_wr_valid_o`` and ``fdiv_wr_ready_o`` from flops of their own. ``make
synth-lane`` on that tree (222,793 cells, +782.3 ps, 22 min, 3.4 GB) passes its
unit-alone check. The three divide outputs leave at 107.4 to 108.5 ps, and the
lane reaches a flop from ``fdiv_wr_go_i`` in 383.9 ps and from
``fdiv_wr_next_i`` in 287.8 ps. A shared row reaches the bank flops within
the lane in 710.4 ps, 89.6 ps inside the pair's 800 ps, and its own ready in
258.2 ps, which holds the row pair with 41.8 ps to spare when the sender takes
its full 500 ps after the ready. The lane-alone run could not time them,
so the divide agreement and ``vrf_wr.row`` of ``u_lsu`` were checked with
the gates of ``ev_top`` only in the fourth run below.

Since the third run, ``ev_seq`` keeps the ports of that list off its long
paths without a cycle more anywhere (design review R96, R107, R108 and R111).
The micro-op channel shows the chosen offer buffer's head straight from its
storage, so the lanes' ready moves only selects and read pointers. Entry
counts its open instructions from the response port's handshake, which
``ev_cmt`` and ``ev_top`` give it, so ``issue_ready_o`` starts at flops and
``resp.spare`` is gone. Dispatch is decided a cycle ahead, so
``sb.alloc_valid`` leaves a flop. ``make synth-seq`` on this version (67,202 cells, 11,867 flip-flops,
+1,115.6 ps, 1 min 56 s, 0.35 GB) fails 4 ports, all of the VPU's issue port:
``issue_insn_i`` (required at 1,615.6 ps against 2,000), ``issue_rs2_i``,
``issue_rs1_i`` and ``issue_frm_i`` (−5.4 ps). They feed the decode, which the
block constraints give 2,000 ps, and the core sends them from its commit stage.
``uop.uop`` leaves at 430.8 ps, ``issue_ready_o`` at 427.1 ps and
``sb.alloc_valid`` at 300.4 ps, and ``uop.ready`` and ``uop.unit_ready`` are
required at 2,194.5 and 2,179.3 ps, ``resp.port_valid`` and
``resp.port_ready`` at 2,308.3 and 2,309.3 ps. No path runs from an input of
``ev_seq`` to an output. ``make synth-cmt`` (6,480 cells, 1,105 flip-flops,
+1,373.4 ps) passes, with ``resp_in.port_valid`` at 354.5 ps. The fourth run
below gives the whole-design figures.

=============== ========= ======= ========== ======================== =============== ===================
run             port bits failing worst      worst port               time, memory    make target
                          ports   slack (ps)
=============== ========= ======= ========== ======================== =============== ===================
ev_lsu alone    2,968     19      −740.4     ``chk.instr`` (input)    24 s, 0.99 GB   ``make synth-lsu``
ev_lane alone   3,851     25      −852.0     ``fdiv_issue_ok_i``      47 s, 0.90 GB   ``make synth-lane``
=============== ========= ======= ========== ======================== =============== ===================

After the third run the LSU's load row write and the page checker's flush
entry were changed (design review R119 and R120). ``ev_lsu_rd_row`` and
``ev_lsu_chk`` were each synthesized alone with ``syn/synth.tcl``, from a file
list of the module with its submodules, packages and interfaces, and timed
with ``syn/sta.tcl`` and with ``syn/budget.tcl`` under ``BUDGET_MODULE=ev_lsu``,
so that their ports which are ports of ``ev_lsu`` take its budgets and delay
pairs. The same runs on the tree before the change give the first column. The
other ports of the two modules lie inside ``ev_lsu`` and are not judged here.
Neither ``make synth-lsu`` nor ``make synth`` has been run on the change.

==================================== ========== =========== ==========
port of ``ev_lsu``                   limit (ps) before (ps)  after (ps)
==================================== ========== =========== ==========
``vrf_wr.row`` (arrival)             500        388.4       113.6
``vrf_wr.id`` (arrival)              500        262.2       110.3
``vrf_wr.valid`` (arrival)           500        266.2       212.1
``vrf_wr.ready`` (required, pair)    2,000      2,226.6     2,205.0
``chk.ready`` (arrival)              500        616.2       455.3
``mmu.flush_req`` (required)         2,000      1,883.8     2,250.0
==================================== ========== =========== ==========

The worst slack of ``ev_lsu_rd_row`` went from +516.0 to +497.9 ps and that of
``ev_lsu_chk`` from +761.3 to +707.5 ps, each synthesis taking about two
minutes. The lanes' write valid can only be timed in the whole design. The
LSU's row now leaves 275 ps earlier, which would put the valid at about 534 ps
if the rest of the 809 ps path stayed as it was. ``ev_perm``'s write port, which is built
the same way and whose row passes a lane path as long, met the budget in the
third run. The fourth run below puts the lanes' valid at 270.1 ps.

The flush entry of the page checker was then changed again, so that an
instruction taken in the cycle of a flush request waits in the step stage for
the flush (design review R120). ``ev_lsu_chk`` was synthesized alone and timed
in the same way, before and after that change.

==================================== ========== =========== ==========
port of ``ev_lsu``                   limit (ps) before (ps)  after (ps)
==================================== ========== =========== ==========
``chk.ready`` (arrival)              500        455.3       437.5
``mmu.flush_req`` (required)         2,000      2,250.0     2,242.7
``chk.instr`` (required, pair)       1,000      1,207.5     1,193.9
==================================== ========== =========== ==========

The worst path of both netlists runs from ``chk.instr`` into the step
register through logic the change leaves alone, and its slack went from
+707.5 to +693.9 ps. Neither ``make synth-lsu`` nor ``make synth`` has been
run on the change.

The fourth run of ``make synth`` was made on the tree with all of the changes
above except the held flush step, beside the testbench builds and the CI runs
of the same tree. It took 1 h 49 min and 5.8 GB and gave 1,582,141 cells
(203,000 µm², 21 fakeregfile macros), 149,323 flip-flops listed by
``syn/summary.py`` and +706.3 ps of worst slack with no failing endpoint. The
check failed on 10 ports with 534 port bits, worst −152.0 ps.

================== =============================== ========== ====================================
instance           port                            slack (ps) side that spends it
================== =============================== ========== ====================================
``g_lane[0..3]``   ``uop.valid`` (arrival)         −152.0     ``ev_seq``'s offer and ``ev_top``'s
                                                              gating, at 652.0 ps
``g_lane[0..3]``   ``uop.uop`` (arrival, 132 bits) −60.1      ``ev_seq``'s offer buffer read mux,
                                                              at 560.1 ps
``u_seq``          ``uop.ready`` (arrival)         −100.8     the lanes' unit readies and
                                                              ``ev_top``'s pick, at 600.8 ps
``u_lsu``          ``vrf_wr.valid`` (required)     −31.1      the lanes, which take a shared row
                                                              on their own ready
================== =============================== ========== ====================================

Every row of the third run's list passes now: the lanes' ``lsu_wr.valid``
arrives at 270.1 ps, ``fdiv_wr_go_i`` and ``fdiv_wr_next_i`` at 284.4 and
401.8 ps, ``chk.ready`` at 420.9 ps, the LSU's ``vrf_wr.row`` is required at
1,783.7 ps against its pair's 1,700, and ``ev_cmt``'s ``resp_in`` ports carry no
logic behind them. The micro-op channel failed on the receiving side before
and fails on the sending side now. ``ev_seq`` alone sends ``uop.uop`` at
430.8 ps, but the 135 bits leave its offer buffers through a read mux and
reach four lanes, and the lanes' valid passes ``ev_top``'s gating. ``uop.ready``
is the lanes' unit ready picked by the micro-op's unit field, which arrives
with the micro-op. The LSU's ``vrf_wr.valid`` now reaches the lanes' bank write
enables on each lane's own ready and misses by 31.1 ps, where ``ev_perm``'s and
``ev_red``'s pass by 43.2 and 15.6 ps. The budget check stays a miss after
three rounds, and the held flush step, which came after this run, has been
timed only in ``ev_lsu_chk`` alone.

Planted faults
~~~~~~~~~~~~~~

The faults below were put into two scratch copies of the tree, never into the
design, and ``make elab`` was run once on each copy. The first copy holds one
fault in each of five units, and each part failed on its own fault:

========================================= ================== ===========================
fault                                     unit               result
========================================= ================== ===========================
``always_comb`` without the default of    ev_v0_bcast        ``ev_v0_bcast`` fails,
one variable                                                 loop through the latch's
                                                             multiplexers (6 bits)
``always_latch``                          ev_lane_mask_join  ``ev_lane_mask_join``
                                                             fails, latch cell
loop of two assignments                   ev_lane_join       ``ev_lane_join`` fails,
                                                             logic loop
variable that nothing assigns             ev_cmt             ``ev_cmt`` fails, undriven
                                                             net named
second driver on a ``wire``               ev_perm            ``ev_perm`` fails,
                                                             multiple drivers
========================================= ================== ===========================

In that run the nets of ``ev_top`` passed, and the pass across units did not
run, because it needs the port arcs of every unit. The second copy holds one
fault. The lane's ``uop.unit_ready`` was made to depend on bit 0 of
``uop.uop``, which ev_seq already derives from ``unit_ready`` through its
arbiter. Every unit part passed, and only the pass across units failed, with
17 loops through ev_seq and the lanes. That copy was run before the nets of
``ev_top`` had a part of their own, with the same pass across units.

Two one-line faults were run against the top-level tests of masked accesses and
store order. They are deliberate test bugs. Each was applied by a text
substitution that had to match exactly once, in its own copy of the tree at
commit 9612082, never in the design. In the v0 fault, ``assign v0_ok_o =
free_now & free_d1_q & free_d2_q & free_d3_q;`` lost ``& free_d3_q``, so the
LSU uses its v0 copy after three free cycles of the v0 limit instead of four.
In the segment-store fault, ``assign commit_valid_o = rr_hs && !rr_instr.seg;``
became ``assign commit_valid_o = rr_hs;``, so segment stores report their reads
at the request. The testbench of each copy was built with ``make
dvtop-build`` (``DVTOP_JOBS=2``, 15.5 and 15.7 minutes, at most 4.7 GB in one
process). On each build we ran 30 lines with their own commands and the cycle
watchdog as the only limit: every line of ``mask_fma_v0``,
``mask_noaccess_random``, ``seg_store_war`` and ``random_store_war`` in
``dv/tests/top.list`` and the 20 ``random_store_war`` lines of
``dv/tests/top_long.list``. No build of the unchanged commit was made. The 30
lines pass on the v0 copy, whose ``ev_lsu_wr_rows`` is as designed.

=================== ============================= ===== ===================================
fault               file                          lines result
=================== ============================= ===== ===================================
v0 wait             ``rtl/lsu/ev_lsu_v0.sv``      30    survives, every line passes
segment-store reads ``rtl/lsu/ev_lsu_wr_rows.sv`` 30    killed by every line, first by
                                                        ``a_prog_live_monotonic`` of
                                                        ``ev_sb_chk``
=================== ============================= ===== ===================================

The segment-store fault stops each line at its first segment store, the mask
tests included, within 6 s. That assertion needs no younger writer, so we ran
``seg_store_war`` (seed 98) and ``random_store_war`` (seeds 181 to 183) on the
same build twice more. With ``+verilator+error+limit+100000``,
``a_no_younger_write`` of ``ev_top_war_chk`` fails in all four as well. With
``+RTL_ASSERT_OFF`` all four fail on the testbench's own check, first on a W
byte that no store writes. The 20 seeds of ``dv/tests/top_long.list`` were not
run in these two ways.

The v0 fault survives. We compared the ``+VERBOSE`` logs of the three
``mask_fma_v0`` lines on its build with those of the segment-store build run
with ``+RTL_ASSERT_OFF``, whose ``ev_lsu_v0`` is unchanged. The fault moved the
first transfer of 50 of the 216 cases one cycle earlier and changed nothing
else, and every result stayed right. The fault can change an outcome only when
the access reads its v0 copy while a v0 row that decides one of its pages is
still on its way. In this test the FMA's last v0 row decides a page only for
the accesses at SEW 8, LMUL 8 and vl 512. In ``mask_fma_v0`` the FMA's sources
are ready, and the moved first transfers came 25 to 84 cycles after the FMA was
accepted, so we expect every row to have landed before the access read the
copy. ``mask_noaccess_random`` writes v0 in the same way and was not compared.
We expected the following case to catch the fault.

* Program: at SEW 64 and LMUL 1, ``vle64.v v8`` on a bus with 40 cycles of
  latency, then ``vfmacc.vv v0, v16, v8`` with v16 of 1.0 and v8 chosen so that
  the new v0 clears bits 256 to 511 that the old one had set, then ``vsetvli``
  to SEW 8, LMUL 8 and vl 512, and ``vse8.v v24, (a0), v0.t`` with a0 256 bytes
  below a page boundary. The FMA waits for the load, so the store is already
  waiting for v0 when the FMA's last row is written.
* Expected: no AW or W on the second page, which only inactive elements touch,
  and the first page written under bits 0 to 255 of the new v0.
* Seen with the fault (predicted): the store reads its copy one cycle before
  the last row arrives and writes the second page under the old bits.

That case is now ``mask_fma_v0_late`` (seed 179), with loads beside the
stores, 0 to 8 instructions between the FMA and the ``vsetvli``, and 16, 40 or
72 cycles of latency, 18 rounds in all. It passes on the design, and it also
passes with the v0 fault, so the fault still survives. Both testbenches were
built from the same tree with ``make dvtop-build`` (``DVTOP_JOBS=2``), in 17.6
minutes for the design and 16.2 minutes for the copy with the fault, at most
4.6 GB in one process, and the test ran in 5.6 and 5.8 s. With the fault, the
first transfer of every one of the 18 accesses came one cycle earlier (29 to
35 cycles after the data of v8 were due instead of 30 to 36), every AR, AW and
W stayed on the lower page, and the loaded groups and memory matched the model.
In 12 rounds the access was accepted before those data were due, and in the
other six 21 to 23 cycles after. The prediction above therefore does not hold,
because the FMA's last row was written before the access read its copy, also
one cycle early. No case that catches the fault has been found, and no other
test was run on the build with the fault.

Stage times
~~~~~~~~~~~

A ``.ci/run`` of an earlier version, without coverage, ran on a clean clone
with an empty ``HOME``, pinned to two of the eight cores (``taskset -c 0,1
bash .ci/run``, so ``JOBS=2``), while a layout ran on four of the other cores.
It passed all 139 checks in
5,096 s (84.9 minutes, against the 90 of the budget) with 8,202 s of CPU
(7,983 s user, 219 s system) and at most 3.2 GB in one process. Its lines
ended as follows (wall and CPU time of the line, and when its chain ended):

================================== ============ ============ ================
line                               time (s)     CPU (s)      chain ended (s)
================================== ============ ============ ================
``build:top``, two cores           978          1,704
top-level tests, 120 lines         0.5 to 164   2,155        5,096
``red_unit``                       423          656
``lane_unit``                      226          289
other unit tests, 12 lines         10 to 137    876          3,546
``lint``                           378          379
``elab``                           284          513
``formal``                         142          263
``docs``                           4            4            5,042
``mutants``, schema copies         957          1,356        1,936
================================== ============ ============ ================

The mutant stage killed every row but M042, which is waived, in 15.9 minutes
of run time and 22.6 minutes of CPU summed over the rows. The longest
top-level tests were ``red_widen_limits`` (164 s) and ``segidx_fields``
(155 s). On eight cores the CI of the version before it took 1,616 s.

The run before, on the version without the changes below, was pinned to six
cores while a layout and an instrumented ``make coverage`` run shared the
machine. It passed in 2,700 s with 11,692 s of CPU: ``build:top`` 2,617 s,
the top-level tests 2,118 s, ``red_unit`` 953 s, ``lane_unit`` 417 s, the
other unit tests 1,083 s, ``lint`` 399 s, ``elab`` 1,087 s, ``formal`` 229 s
and the mutant stage 2,787 s of CPU. Its top-level tests were queued behind
the unit tests and started about 20 minutes after their build had ended.
The cuts since then are the top-level build flags, the elaboration over port
arcs (see Elaboration cost), the ev_seq progress watchdog, the ev_red mutant rows
on the FP sums alone and the lane unit testbench at ``-O0``. Their separate
figures follow, each taken on the loaded machine, so the two runs differ by
load as well.

The unit-test lines of that run are mostly builds. Summed over the runs of
each test, Verilator reported 107 s of simulation CPU for ``red_unit``
(953 s for the line), 18 s for ``lane_unit`` (417 s), 77 s for ``lsu_unit``
(218 s), 28 s for ``seq_unit`` (164 s) and 7 to 12 s for each of ``fma_unit``,
``perm_unit``, ``ialu_unit``, ``sb_unit`` and ``lsu_chk_unit``. Fewer seeds
could therefore save at most that share, so the unit tests keep their seeds
and lengths in CI and have no long form.

In the mutant stage, M045 took 15.1 minutes of CPU, almost all of it the
``-O1`` build of the ev_red copy, and M001 and M005 took 6.2 and 3.8 minutes
running on to the ev_seq testbench's 2,000,000-cycle limit. With the ev_seq
progress watchdog, the end of an ev_red seed at its first stuck case, the
ev_red rows on the FP sums alone and the ev_red copy at ``-O0``, ``make
mutants-ci MUTANT_JOBS=1`` killed M001 to M005 in 2.8 minutes of CPU (2.7 of
them M001 with the copy's build) and M045 and M046 in 5.6 minutes (5.4 of
them M045 with the build, whose simulation took 5.4 s), against 10.1 and 16.3
minutes in the rehearsal. ``make -f dv/unit/red/red.mk test-red`` and ``make
-f dv/unit/seq/seq.mk test-seq`` passed after these changes with 775 s and
205 s of CPU at a load of 12 to 18, the red seeds in the same 159,791,
159,938 and 160,471 cycles as before. The ev_red build at ``-O0``
(``--hierarchical``, two jobs) took 343 s of CPU and 0.7 GB, and 416 FP-sum
cases of seed 1 then ran in 102 s. At that rate a whole ev_red seed would take
about ten minutes at ``-O0`` (not run), so the unit test itself stays at ``-O1``.

The lane testbench was built and run three ways, one after another at a load
of 11 to 18 (``make -f dv/unit/lane/lane.mk test-lane``, CPU of the whole
line): at ``-O0`` 287 s with 91 s in the four seeds, at ``-O1`` 329 s with
13 s, and with only its fast code at ``-O1`` 341 s with 18 s. It now builds
at ``-O0``. Each figure is one run on a loaded machine, so the difference of
42 s is a small margin. The perm testbench went the other way: ``make -f
dv/unit/perm/perm.mk test-perm`` took 230 s of CPU at ``-O0`` (174 s in its
three seeds) and 96 s at its own flags (12 s), so it keeps them. The other
unit testbenches were not tried at ``-O0``.

The flags of the top-level build were then measured on the same shared
machine, at a load of 10 to 16 with every job pinned to six cores and ccache
off. We built the testbench twice with ``make dvtop-build DVTOP_JOBS=4``,
timed by ``/usr/bin/time -v``: once with the flags of the run above, and once
with the lane units kept out of the root class (``dv/top.vlt``) and the
run-once code compiled at ``-O0``. Each binary then ran the ten longest
tests of ``dv/tests/top.list`` with the seeds of the list, one after another
(``dv/run_tests.py``, the lines of ``make test-top``).

============================================= ============ ======== ======== ======== ===========
build                                         C++ (files)  wall     CPU      peak     ten tests
============================================= ============ ======== ======== ======== ===========
every module inlined, model at ``-O1``        320 MB (347) 2,561 s  2,651 s  3.1 GB   1,039 s CPU
lane units apart, run-once code at ``-O0``    282 MB (378) 1,589 s  2,022 s  3.1 GB   973 s CPU
============================================= ============ ======== ======== ======== ===========

Inlined, every unit of the four lanes was emitted once per lane into the
root class. Kept apart, ev_fma, ev_ialu, ev_cvt, ev_fdiv, ev_lane_red and
ev_lane_issue each have one class that all four lanes share. ev_vrf still
has a class per lane, because its ``LANE`` parameter differs, and the
reduction unit's FMA has its own ev_fma class. The root class went from
325 MB to 152 MB of C++. The run-once code (81 MB of the 282 MB) runs only
at the start of a test. Compiled alone, without the precompiled header, two
of its largest files took 15.6 and 18.5 s of CPU at ``-O0`` against 20.8 and
28.4 s at ``-O1``. About 13 s of each is the shared header, which the build
reads precompiled. The two changes were built only together, so
their shares of the saving are not known. The wall times differ more than the
CPU times, because the load changed between the two builds, and the peak is
Verilator's own pass in both.

The ten tests passed on both binaries and ended at the same cycles. Their
CPU times differ by less than the load moved them (``red_widen_limits`` took
211 s against 202 s, ``trace_int_fixed`` 94 s against 110 s), so we count
the tests as no slower, and build and tests together took 2,995 s of CPU
against 3,690 s. The load was 10 to 15 during the first binary's tests and 6
to 14 during the second's, and the runner started some of the second
binary's tests beside another on cores it measured idle. Of the other 110
tests of the list, the 71 that were run on the new binary, two at a time,
passed, and the remaining 39 were not run on it. The instrumented build of
``make coverage`` was not run with these flags.

Before that run, the 122 top-level tests that ``dv/tests/top.list`` then held were
timed on a plain build of the tree of the time, two at a time, with ``DVTOP_COVDIR`` set as ``make coverage``
sets it, while other jobs kept the machine at a load of 7 to 12. They took
1,811 s of wall time and 3,175 s of CPU together (``dv/run_tests.py
dv/tests/top.list --jobs 2``, the lines of ``make test-top``). The longest
were ``red_widen_limits`` (252 s of CPU), ``trace_int_fixed`` (242 s),
``segidx_fields`` (234 s), ``trace_fp_cvt_div`` (111 s) and
``seg_fault_page`` (102 s). CI now replays the first 543 instructions of the
``int_fixed`` trace, its SEW 8 and SEW 16 parts (117.6 s of CPU, passed), and
the whole trace runs as ``trace_int_fixed_full`` in
``dv/tests/top_long.list``. Seed 144 of ``random_wrport_b2b`` (about 20 s) moved
there too, and ``random_review_memwait`` at seed 77 (27 s) has no line of its
own, because ``two_timings`` runs exactly that test and seed first. With
these three changes the runs of the list hit the same 1,275 cover bins as
before, and ``dv/tb/cov_report.py --no-code`` passes on them.
``red_widen_limits`` and ``segidx_fields`` have a fixed length in the
testbench and no plusarg to shorten them, so they still run whole.

Lint is almost all Verilator's pass: ``make lint-verilator`` took 247 s of
CPU in one thread (439 s of wall time at that load, 2.0 GB) and ``make
lint-slang`` 4.6 s. Neither was changed.

In the same conditions, with ``ELAB_JOBS=1``, the pass of ``make elab``
across units (``syn/elab_top.tcl``) alone took 663 s of CPU and 912 s of
wall time at 3.7 GB, against 156 s in the earlier measurement below. Yosys
puts 47% of it in ``proc_prune`` and 11% in ``opt_expr``. The elaboration
scripts are unchanged.

The estimate below, of about 4,700 s of CPU and 15 minutes on eight cores,
was far too low. It assumed about 30 s per mutant row, and the ev_red rows
take 13 to 16 minutes and the ev_lsu rows at ``-O0`` up to 48.

The figures below were measured on the shared eight-core build machine at a
load of 7 to 13, with the job counts given. CPU time is user plus system time.

============================================== ========== ========= ==========
run (make target)                              wall time  CPU time  peak memory
============================================== ========== ========= ==========
``make elab``, two parts at a time             169 s      347 s     3.7 GB
``make dvtop-build DVTOP_JOBS=3`` at ``-O1``   303 s      612 s     2.5 GB
same, fast code ``-Os``, slow code ``-O0``     300 s      672 s     2.5 GB
``make test-top`` lines, 113 tests, two jobs   628 s      717 s
unit tests of ``dv/tests.list``, one at a time 572 s      790 s     1.8 GB
19 mutant rows of 8 units, one at a time       407 s      535 s
============================================== ========== ========= ==========

The earlier build at ``-Os`` took about 2,050 s of CPU (see below). The
``-O1`` model also ran the tests faster than the one with its fast code at
``-Os`` (CPU seconds):

========================== ======== ====================
test                       ``-O1``  fast code ``-Os``
========================== ======== ====================
``smoke``                  0.2      0.2
``random_review_memwait``  9.0      12.1
``red_widen_limits``       67.1     92.4
``trace_int_fixed``        60.7     91.4
========================== ======== ====================

So the top-level testbench is built at ``-O1``. Before, the 76 tests of the
list took 57 minutes summed at ``-Os``. The longest tests are now
``red_widen_limits`` (125 s) and ``trace_int_fixed`` (116 s), so no test was
moved to ``dv/tests/top_long.list``.

The unit testbenches took the build and run times below (CPU seconds, build
at two jobs). The flags in bold were the ones the makefiles then used. The ev_seq
model is one large C++ file, and its runs take seconds, so it builds at
``-O0``. The reduction testbench builds at ``-O1``, and the lane testbench,
after the later measurement in the stage times above, at ``-O0``. At ``-O0`` a
reduction seed once ran past 14 minutes.

=========== ============= ============= =============================
unit test   build         runs          flags
=========== ============= ============= =============================
``seq``     47            3.7           **-O0**
``seq``     236           0.7           -O1 (most of 16 min at -Os)
``lane``    112           3.8           **-O1**
``lane``    154           5.0           -Os
``red``     233 (1.8 GB)  92, 3 seeds   **-O1**
=========== ============= ============= =============================

The other eleven unit tests (``make`` of each line of ``dv/tests.list`` but
those three) took 299 s of CPU together, 3 to 45 s each. None of the three
long unit tests needed shorter seeds or streams in CI, so their lists are
unchanged.

Every part of ``make elab`` took under 17 s of CPU but the pass across units
(156 s, 3.7 GB), ``ev_lsu`` (99 s, 2.9 GB) and each lane (17 s, 1.1 GB). The
planted faults below were put into a scratch copy of the tree, never into
the design, and ``make -k elab`` run there once with all of them:

======================================= ============ ==========================
fault                                   unit         failing part
======================================= ============ ==========================
``always_comb`` without its default     ev_cmt       ``ev_cmt``, loop through
                                                     the latch's multiplexers,
                                                     and the pass across units
``always_latch``                        ev_seq       ``ev_seq``, latch cell
loop of two assignments                 ev_sb        ``ev_sb``, logic loop
assignment removed                      ev_perm      ``ev_perm``, undriven net
second driver on a ``wire``             ev_red       ``ev_red``, multiple drivers
a lane's write ready follows the        ev_lane,     pass across units only, a
shared write go                         ev_top       loop through each lane
======================================= ============ ==========================

The four lane parts passed on that copy, since the last loop closes only
through ``ev_top``. Before the undriven check was added, the removed
assignment passed ``check``, because ``read_slang`` drives the variable with
``x``. The earlier single-pass script relied on the same ``check`` and was
not run on that copy.

Nineteen mutant rows were run at ``-O0`` by ``dv/mutants/run.py --jobs 1``
in two runs, and every one was killed. Per unit, in minutes of wall time
summed over its rows: ev_seq 2.9 (5 rows), lane 1.5 (2), perm 0.6 (2), sb 0.5
(2), ialu 0.5 (2), fdiv 0.4 (2), cvt 0.2 (2) and cmt 0.1 (2). The longest row
was M001 (ev_seq, 1.1 minutes). The rows of fma, lsu, lsu_chk and red and the
whole ``make mutants-ci`` were not run with the new runner, and neither was a
whole ``make ci`` or ``.ci/run``.

The following is an estimate, not a measurement. By the CPU times above, with
lint (233 s) and the proofs (328 s) as measured for the previous version, and
about 30 s per mutant row (the mean of the 19 rows above is 28 s) and about 265 s
for each of the two ev_red rows (its build and one seed), ``make ci`` needs
about 4,700 s of CPU, against 390 minutes before. On two jobs that is at
least 40 minutes, and we expect about 45 to 50 minutes for ``.ci/run``. On
eight idle cores it is bounded by the top-level chain, about 3 minutes of
build and the longest test of about 2 minutes, and by the mutant chain, so we
expect about 15 minutes.

Older figures follow.

A ``.ci/run`` of an earlier version, without coverage, passed in 56.5 minutes
(351.8 minutes of user CPU) on a clean clone and the eight-core, 23 GB build
machine. Another testbench build and a small Yosys run shared the machine for
most of that time. The steps ended as follows:

======================================== ====================== =================
step                                     time of its own (s)    chain ended (s)
======================================== ====================== =================
``build:top`` (``make dvtop-build``)     2,103
top-level tests                                                 2,787
unit tests, longest ``seq_unit``         1,372                  2,760
``lint``                                 1,079
``elab``                                 2,553 (8.4 GB)
``formal``                               820
``docs``                                 6
``mutants``, 41 rows                     3,388                  3,388
======================================== ====================== =================

Every mutant row ended as the table expects (40 killed, M042 waived). The
mutant chain ends last because of ev_red. Its unmutated run took 18.0 minutes
and M045 and M046 23.1 and 23.2 minutes, because each of its three seeds ran
on to the whole-run watchdog. Since that run the ev_red and ev_seq unit tests
end at their first failing run, which was not timed in a whole run. The rows
summed to 178.2 minutes.

The figures below were measured earlier on the same machine while other
builds and syntheses ran on it, so they vary by a factor of up to two between
runs.

The ``.ci/run`` of the previous version, on a clean clone and eight otherwise
idle cores, took 4,283 s. Every check passed except the mutant stage, which
ended with 37 rows passed and 4 failed, 504.7 minutes summed over its runs. It
ran eight mutant copies at a time, each building with two threads, beside
the rest of CI, and every copy at ``-Os``. Two of the failed rows were M045
and M046, because the unmutated ev_red run passed the runner's 30-minute
limit. Which two rows of M001 to M033 failed is not known, because only the
tail of the table was kept.

The mutant stage was then run in two parts on the shared machine, at a load
of 20 to 27 (two and a half to three and a half times its cores), with three
copies at a time. The first part was ``make mutants-ci MUTANT_JOBS=3`` on the
previous version, every copy at its test's own flags. It was stopped after
32.4 minutes (4,139 s of CPU), when the unmutated runs of 11 units and 13 rows
had ended. The memory guard of the shared machine killed the unmutated
ev_red build during verilation, and that runner counted the kill as ``no
build``. The second part was ``dv/mutants/run.py --jobs 3`` of this version
(copies at ``-O0`` except ev_red) on the other 28 rows. The unmutated runs
took:

========== ====== ================= =================
unit       rows   own flags (min)   ``-O0`` (min)
========== ====== ================= =================
seq        5      16.4              4.7
lane       2      9.9               7.7
fma        4      5.6               4.5
lsu        9      5.4               6.3
lsu_chk    7      2.3               not run
perm       2      2.2               5.3
ialu       2      2.2               2.7
sb         2      1.9               3.8
fdiv       2      1.4               2.6
cmt        2      1.2               0.8
cvt        2      1.2               1.2
red        2      43.8, second part more than 27
========== ====== ================= =================

The load rose between the two parts, so only large differences count. The
build of ev_seq's testbench holds one 20 MB C++ file, which ``-Os`` compiles
for most of its 16 minutes, while its simulations take seconds. ev_red is the
other way round. At ``-O0`` (``make -f dv/unit/red/red.mk test-red`` with the
runner's ``-O0`` flags and without ccache) its build took 771 s (509 s of CPU,
1.8 GB), and its first seed had not ended after 14 minutes, when it was
stopped. So ev_red
keeps its own flags and every other unit is built at ``-O0``. ev_red's 43.8
minutes at its own flags are two attempts: the memory guard killed the first
after 32 minutes, while its two model files still compiled, and the second,
which found the verilated files in place, took about 11 minutes after the
runner's one-minute wait. Both ev_red figures are longer than the runs of
any other unit, so ev_red's unmutated run and its rows decide the length of
the mutant chain.

Summed over the ten units that both parts ran unmutated (all but lsu_chk and
red), the unmutated runs took 47.4 minutes at their own flags and 39.6
minutes at ``-O0``, most of the difference in ev_seq. At ``-O0`` the 26 rows
of those units took 104.2 minutes summed. Most rows that a check kills ended
within 0.2 to 5.3 minutes, and the rows that run into a cycle watchdog took
longest: M028 (LSU) 14.1 minutes, and M001 and M005 (ev_seq), which reached
the row limit of that run at 18.8 minutes (see the mutant page). At their
own flags the 13 rows of the first part, all LSU and page checker rows, took
1.0 to 6.9 minutes and 40.1 minutes summed. In ``make ci`` the mutant chain
is therefore set by ev_red, whose unmutated run and then its two rows each
build the four-lane model at ``-Os``. The two ev_red rows of the second part
were still building when the run was stopped, so they have no time here. The
second part took 64.2 minutes and 5,560 s of CPU until then, counting the
killed first attempt of ev_red's unmutated run and the stopped rows.

At the same load, ``make lint`` took 335 s (233 s of CPU, 2.0 GB), ``make
formal JOBS=3`` 586 s (328 s of CPU) and ``make docs`` 7 s, one after another
on a clean copy of the previous version. ``make elab`` and the top-level
testbench were not built again for these figures.

The build of the top-level testbench (``make dvtop-build``) takes about 290 s
of CPU to verilate, most of it on one thread, and 1,760 s of CPU to compile at
``-Os``. The largest compile unit takes about 110 s of CPU, so the compilation
spreads evenly over the jobs, and verilation now peaks at 2.1 GB.

========================================= ======================= ===================
run (make target)                         wall time               peak memory
========================================= ======================= ===================
``make dvtop-build``, ``DVTOP_JOBS=4``    34.7 min (2,050 s CPU)  2.1 GB
``make dvtop-build``, 2, 4 and 8 jobs     19.5, 12.2 and 8.5 min  computed from the
                                                                  CPU of each unit
``make lint-verilator``                   4.5 min                 1.9 GB
``make elab``                             5.7 min                 5.2 GB
``make formal``, ``JOBS=3``               4.0 min
``make mutants-ci``, ``MUTANT_JOBS=3``    48.4 min (7,570 s CPU)  0.8 GB per process
``make mutants-ci``, schema copies        27.1 min (4,715 s CPU)  1.8 GB per process
``make test-top`` lines, 76 tests, summed 57 min
``trace_int_fixed``                       439 s and 459 s
``red_widen_limits``                      320 s and 370 s
``trace_fp_cvt_div``                      310 s
``random_units_b2b``                      17 s and 29 s
========================================= ======================= ===================

Where a test has two times, they come from two builds of the same sources at
different loads. The 2, 4 and 8 job figures of the build add the verilation to
the measured CPU time of each compile unit, packed onto that many idle cores.
They were not measured.

With coverage on and the earlier settings (every module inlined, the model at
``-Os``), the unit tests of ``dv/tests.list`` took the wall times below at two
jobs, build included, on the same loaded machine. Their simulations are
short next to their builds. The ev_sb unit test used 15.6 s of CPU for its
three seeds with coverage and 18.0 s without, so its slowdown is within the
noise of the machine. ev_seq took 240.6 s with coverage and 239.0 s without,
build included. The top-level testbench with coverage built in 36 minutes on a
shared machine. The slowdown of the top-level tests and the time of a whole
``make ci`` with coverage were not measured. ``make docs`` takes 5 s.

==================== ========= ==================== =========
unit test            wall time unit test            wall time
==================== ========= ==================== =========
``lane_unit``        1,930 s   ``lsu_unit``         802 s
``fma_unit``         2,963 s   ``ialu_unit``        743 s
``sb_unit``          1,675 s   ``cvt_unit``         523 s
``lsu_chk_unit``     395 s     ``fdiv_unit``        515 s
``seq_unit``         361 s     ``perm_unit``        269 s
``cmt_unit``         203 s     ``lsu_planq_unit``   89 s
==================== ========= ==================== =========

With the current coverage settings (see Code coverage), the parts of
``make coverage`` took the wall times below on the shared machine at a load of
15 to 19. The instrumented top-level testbench (``make dvtop-build COVERAGE=1
DVTOP_JOBS=4``) built in 2,457 s. The unit tests ran at two jobs beside it,
build included:

==================== ========= ==================== =========
unit test            wall time unit test            wall time
==================== ========= ==================== =========
``lane_unit``        796 s     ``lsu_unit``         602 s
``fma_unit``         428 s     ``lsu_planq_unit``   52 s
``sb_unit``          370 s     ``ialu_unit``        228 s
``seq_unit``         1,680 s   ``cvt_unit``         75 s
``lsu_chk_unit``     556 s     ``fdiv_unit``        79 s
``cmt_unit``         141 s     ``perm_unit``        85 s
==================== ========= ==================== =========

The build of ``red_unit`` was stopped by the memory guard after 57 minutes,
while one file of its model compiled at 3 GB, and ``fp_ref_unit`` did not
run, so they have no time here.

The top-level tests ran at four jobs on the instrumented testbench. The 69
tests that had finished after about 3,700 s took 11,456 s summed, and 30 had
not finished.
``trace_int_fixed`` took 1,288 s against 439 s and 459 s without coverage,
``trace_fp_cvt_div`` 716 s against 310 s and ``red_widen_limits`` 1,349 s
against 320 s and 370 s, so the tests ran about three times slower. Part of
that is the load, and part the ``-O1`` model and the counters, which these
runs do not separate. The report itself (``cov_report.py`` over 125
data files, 72 MB) took about a minute.

On the RTL with the rewritten functions (see Code coverage), at a
load of 19 to 26, the instrumented top-level testbench (``make dvtop-build
COVERAGE=1 DVTOP_JOBS=2``) verilated in 19 minutes into 339 MB of C++, with
the Verilator process at 2.6 GB at most. Its compile then built about one of
its 47 compile units every three minutes. At that rate the compile alone would
take over two hours, less if the units of slow code compile faster (an
estimate), so its total wall time and peak memory are not known. The unit
tests of the changed units took the wall times below with coverage, build
included. The first four ran one at a time, and ``lane_unit`` ran beside them
with ``seq_unit`` in a second run.

==================== =========
unit test            wall time
==================== =========
``perm_unit``        389 s
``ialu_unit``        517 s
``lsu_chk_unit``     799 s
``lsu_unit``         1,233 s
``lane_unit``        1,176 s
``seq_unit``         2,084 s
==================== =========

The slowdown of the top-level tests with coverage on an idle core is still
not measured. The plain testbench that it needs was stopped to give its
build slot to the instrumented one, and neither build finished.

By these figures, and about 2,000 s for the unit tests (an estimate, not
measured), the whole ``make ci`` needs about 16,000 s of CPU, so it cannot end
in under about 33 minutes on eight cores. The mutant runs are about half of
that. Lint, elaboration and the tests are bounded by the verilation on one
thread (about 5 minutes), the compilation and the longest top-level test, which
comes to about 15 minutes on an idle machine. Neither CI budget (ten minutes for
lint, elaboration and tests, half an hour for the whole run) is met.

With coverage in ``make ci``, the instrumented top-level testbench takes the
place of the plain one and serves the top-level tests, so the first chain is
the instrumented build and then the longest instrumented top-level test, and
the report follows the last chain. By the coverage times above, measured at
four jobs on a loaded machine (2,457 s to build and 1,349 s for
``red_widen_limits``), that chain alone comes to about 64 minutes. Eight build
jobs and a quieter machine would shorten it, but by how much was not measured.
The instrumented ev_red unit build (57 minutes before it was stopped, in
``make coverage``) runs in the second chain beside it. The whole run with
coverage is timed under Whole run.

The top-level tests are slow because the whole design simulates at about 250
cycles per second. ``trace_int_fixed_full`` runs 130,283 cycles for 1,137
instructions (105,506 with the earlier QEMU trace), since every instruction
that writes a vector register is followed by a dump and a compare of all 32
registers, and the replay waits for ``drained_o`` after every arithmetic
instruction to compare its flags. A profile of that test also spends
about a quarter of its time in the AXI slave's check of written bytes. That
check scans a list of every value ever stored to the byte, so it grows with
every dump to the same area. ``red_widen_limits`` issues 800 reductions in step
mode, and its profile is the design's own evaluation.

Before the schema copies, the mutant runs reused compiled objects: ccache
answered 314 of the 655 compilations of ``make mutants-ci`` from the cache, so
a row recompiled about four files after its unit's unmutated run. The rows compile at ``-O0``, but in
the slow units the simulation, not the build, is most of a row. A full build
and run of the unit test at ``-Os`` took 2.5 min for the LSU, 3.8 min for the
reduction unit, 2.5 min for the FMA and 4.6 min for the lane, against 6.6, 6.1,
4.0 and 5.5 min for their unmutated runs at ``-O0`` in ``make mutants-ci``.
The whole table was not run at ``-Os`` (``--optimized``).

With one schema copy per unit, ``make mutants-ci MUTANT_JOBS=3`` took 27.1
minutes and 4,715 s of CPU (peak 1.8 GB in one process) on the shared machine
at a load of 6 to 11, and every row ended as the table expects (40 killed,
M042 survived and waived). The rows of a unit run one after another, so a
unit's time is the sum of its rows. The textual column sums the per-row times
of the last runs with one copy per row (the ev_lsu rows at their own flags,
the others from a ``make mutants-ci`` at ``-O0``), taken at other loads:

========== ====== ============== ===============
unit       rows   schema (min)   textual (min)
========== ====== ============== ===============
red        2      24.7           29.2
lsu        9      25.1           26.2
seq        5      9.3            12.9
lane       2      4.9            5.6
ialu       2      2.9            2.1
fdiv       2      2.5            2.1
fma        4      2.3            4.8
perm       2      2.3            2.4
sb         2      2.1            2.0
cvt        2      1.3            0.9
lsu_chk    7      0.9            3.3
cmt        2      0.6            0.5
all        41     78.8           92.0
========== ====== ============== ===============

The saving is the 29 builds after the first of each unit. Most of the
remaining time is simulation. The ev_red rows and three ev_lsu rows run into
a watchdog (M045 17.8 minutes with the build, M046 6.9), M022, M023, M027,
M028 and M029 took 3.4 to 5.3 minutes each, and M001 and M005 run ev_seq at
``-O0`` into its cycle watchdog. The CPU time of each row was not measured in
this run. ``dv/mutants/run.py`` now prints it for every row.

Verilator lint spends 101 s of its 269 s in breaking cycles of its dataflow
optimizer. ``-fno-dfg`` halves the lint time, but then Verilator reports nine
``UNOPTFLAT`` warnings on arrays that the optimizer resolves, so lint keeps the
default. Yosys elaboration spends its time evenly in ``read_slang``,
``opt_clean`` and ``check`` (about 72 s each). No shorter run with the same
checks was found for either.

``make test-top`` builds the testbench in ``build/dvtop`` and runs
``dv/tests/top.list`` alone. ``make test-top-long`` runs
``dv/tests/top_long.list``, which is not part of CI. Six of its tests run only
there: the long streams ``random_long``, ``random_units_long``,
``random_segidx_long``, ``random_review_long`` and ``random_wrport_long``, and
the whole ``int_fixed`` trace (``trace_int_fixed_full``). The rest of that list are
further seeds of tests that CI runs with one seed (``random_b2b``,
``random_memwait``, ``random_quiet``, ``random_step``, ``hazards``,
``fma_fp16/32/64``, ``fma_widen``, ``fixed_point``, ``perm``,
``random_units_*``, ``random_red_*``, ``random_segidx_*`` and
``random_review_*``), among them seeds 401 to 420 of every random stream of
the CI list.

All 329 lines of ``make test-top-long`` passed on this version, in 963 s on
six jobs. When the list held 327 lines, all of them had passed on the
testbench of a ``.ci/run``, with the reference model's ``vmadc`` and ``vmsbc``
fixed. Before that, 38 of the 280 new seeds had been run on the previous
design and model, and ``random_units_memwait_401`` with
``random_units_b2b_401`` and ``random_review_memwait_403`` with
``random_review_b2b_403`` failed there, each pair one program with the same
wrong bytes. They pass now. The model's ``vmadc`` and ``vmsbc`` fault is the
likely cause, because an unmasked ``vmadc`` writes the v0 mask of a masked
load whose destination held the wrong bytes in seed 401, but the design
changed as well and the cause was not confirmed step by step.

The traces ``int_fixed``, ``fp_cvt_div``, ``perm_mask`` and ``reductions`` hold
the integer and fixed-point, the conversion and divide, the permutation and
mask, and the reduction programs of ``dv/tests/cases``. Spike adds the elements
of an unordered sum in its own order, so the reduction program gives
``vfredusum`` and ``vfwredusum`` only values whose sum is exact in any order.
Their association order is checked by the directed tests against the model.
``mem_access`` holds segment (``vlseg3e16.v``, ``vsseg3e16.v``) and indexed
(``vluxei32.v``, ``vsoxei32.v``) accesses beside the other memory forms, and
``mem_segidx`` holds unit-stride, strided and indexed segments at nf 2 to 8,
``vlseg2e32ff.v``, indexed accesses at index EEW 8 to 64 under SEW 8 to 64,
with masks, vstart and an ordered store to repeated offsets. The model alone
passes every trace (run with ``dv/tb/ev_model_trace.sv`` on each file). A test
that cannot pass until a unit is integrated stays in
``dv/known_failures.list`` with its reason, and the line is removed once it
passes.

Reductions are generated by the ``random_units`` streams only when their
reduction share is set (``random_red_*`` use 30%, the older streams 0%).
Segment and indexed accesses are generated only by the ``random_segidx_*`` and
``random_review_*`` streams, so the older streams keep their instruction mix.

Proofs
~~~~~~

``make formal`` runs the SymbiYosys proofs of ``formal/formal.list``. The
leading-one prediction is proved at 16 bits by k-induction (``lop_bound``).
The scoreboard core is proved at 4 IDs, 8 rows, two source slots and one
progress port against the shadow model of its bound checker, for one consumer,
producer, slot and row chosen freely at the start. The properties say that no
row is allowed to a reader before every older writer has written it, and to a
writer before every older reader has read it and every older writer has
written it. ``sb_hazard_induction`` proves them without a bound by 2-step
induction. For that the checker also asserts invariants of the core state. The
core's oldest entry holds the shadow's oldest ID, every entry holds the ranges
and fronts that the shadow gives its ID, every mask of a live pair matches its
overlap, and every registered limit or partial minimum is at or below the
masked minimum of the current fronts. ``sb_hazard_bmc`` is the bounded run of the same
properties to depth 9. Simulation checks the same invariants at the full size
in the scoreboard unit test and in every top-level test.

``sb_fixed_induction`` proves the same core with a second progress port whose
write progress is taken from its read reports (``FIXED_WR``), as ``ev_sb``
does for the FMA. The harness (``formal/sb/ev_sb_fixed_fv.sv``) plays the FMA
on that port. Its write report follows every read report by seven cycles, the
distance that ``ev_top_lat_chk`` asserts, and the row is written one cycle
before that report, because both reports are registered once more. Every ID
belongs to one of the two units, the FMA's read count stays within its
destination rows, and an ID is released only after its last write report.
These rules are assumed (``m_fixed_owner``, ``m_fixed_rows``,
``m_fixed_hold``).

Every property and invariant of ``ev_sb_chk`` is part of this proof. With the
early count they hold against the write progress that the table counts, which
runs ahead of the register file. The bound checker ``ev_sb_early_chk`` adds
two properties against the real writes. A row that ``src_lim`` allows in cycle
``c`` is written by every older writer of it no later than cycle ``c + 1``
(``f_raw_landed``), and so is a row that ``dst_lim`` allows
(``f_waw_landed``). The bound comes from the fastest consumers. The LSU uses
its v0 copy four cycles after the limit, and the copy takes a row three cycles
after its write. A younger writer writes two cycles after ``dst_lim`` at the
earliest, and every bank reader reads later than both. The checker follows
each unit's own write reports, and it counts an FMA row as written one cycle
before its report and a row of any other unit at its report. When ``src_lim``
rises in ``c`` on an FMA row, the row is written in exactly ``c + 1``, so the
source side has no cycle to spare (design review R118) and ``dst_lim`` has
one. WAR is not changed by the early count, because read progress is still
taken from the read reports.

The harness also proves ``f_early_count_rules``: an early count meets the
progress rules (a live ID, a count that never falls and stays within the
destination) one cycle before it enters the table's write port register, where
``ev_sb_chk`` assumes them. Its invariants (``i_early_pipe``,
``i_early_pending``, ``i_early_counts``) tie the core's delay stages and the
early checker's report registers to the harness's reports in flight, and the
shadow's read and write counts of every ID to its written rows and the newest
report in flight. The induction runs six steps deep, and its base case runs
from reset to depth 6. ``sb_fixed_cover`` shows that the early count is
reached: at step 8 a row is allowed to a younger reader before the FMA has
reported writing it. With ``FIXED_WR_DELAY`` set to 1 in the harness, a
bounded run to depth 14 (not in the list) fails ``f_raw_landed`` at step 11,
so the bound holds with the delay of ``ev_sb`` and no shorter one. That run
took 6 minutes, most of it in steps 10 and 11, so this proof has no bounded
task of its own.

Every proved property also runs in simulation as a concurrent assertion of a
bound checker. The table gives the twin of each and the tests whose
testbenches compile that checker (``rtl/ev_top_chk.f`` for the top level).
These tests build with ``--assert``, and a failing assertion stops the test.

The leading-one twins check the lane FMA on live data, per region of every
format at the full sum width, against the true leading zeros of the sum
magnitude. The proof feeds A and B with a zero top bit and one segment.
``a_lop_top_zero`` asserts that the FMA meets this in every segment of the
frame, so the proof's environment is the one the design gives the predictor.
Note that the proof covers one segment only. The narrower formats split the
frame into several, and those are checked by the simulation twins alone.

The scoreboard proof picks one consumer, producer, slot and row. Its twins
``a_raw_row``, ``a_waw_row`` and ``a_war_row`` state the same thing for every
consumer, producer, slot and row at once, with each row set held as a bit
vector. ``a_limit_safe`` is stronger than these three, because it bounds a
limit by the producer's lowest open row even where the consumer's own range
ends below that row, so it is kept beside them and is not counted as a twin.
The invariants that make the proof inductive are the same assertions in both,
because they sit outside the ``FORMAL`` guard. The input rules that the proof
assumes (``m_*``) are asserted in simulation, so the proof's environment is
checked too.

The twins of the early checker, ``a_raw_landed`` and ``a_waw_landed``, check
every consumer, producer, slot and row in the same way. They run in
``sb_unit``, where every port reports its own writes, and in
``sb_fixed_unit``, the same testbench built with ``FMA_FIXED_WR``. There the
lane unit writes every step six cycles after its read report and reports the
write one cycle later, and every model unit takes the limits as late as the
fastest consumer in ``ev_top``, reading three cycles and writing two cycles
after the limit. The model checks each read and write against the rows the
model units have written, and the store reads a row of the lane two cycles
after its write. ``ev_sb_early_chk`` is not in ``rtl/ev_top_chk.f``, so no
top-level test runs it.

=============== ========================= ========================= =================== ===========================
proof           property                  twin                      checker             tests
=============== ========================= ========================= =================== ===========================
``lop_bound``   ``a_within_one``          ``a_lop_within_one``      ``ev_fma_chk``      ``fma_unit``, ``red_unit``,
                                                                                        top level
``lop_bound``   ``a_exact``               ``a_lop_exact``           ``ev_fma_chk``      ``fma_unit``, ``red_unit``,
                                                                                        top level
``lop_bound``   A and B with a zero top   ``a_lop_top_zero``        ``ev_fma_chk``      ``fma_unit``, ``red_unit``,
                bit (assumed)                                                           top level
``sb_hazard_*`` ``f_raw_row``             ``a_raw_row``             ``ev_sb_chk``       ``sb_unit``, top level
``sb_hazard_*`` ``f_waw_row``             ``a_waw_row``             ``ev_sb_chk``       ``sb_unit``, top level
``sb_hazard_*`` ``f_war_row``             ``a_war_row``             ``ev_sb_chk``       ``sb_unit``, top level
``sb_hazard_*`` ``f_idle_zero``           ``a_idle_zero``           ``ev_sb_chk``       ``sb_unit``, top level
``sb_hazard_*`` ``a_front_matches``,      the same assertions       ``ev_sb_chk``       ``sb_unit``, top level
                ``a_mask_matches``,
                ``a_stage_below_fronts``,
                ``a_live_contiguous``,
                ``a_head_matches``
``sb_hazard_*`` ``m_alloc_in_order``,     ``a_alloc_in_order``,     ``ev_sb_chk``       ``sb_unit``, top level
                ``m_free_oldest``,        ``a_free_oldest``,
                ``m_prog_live_monotonic`` ``a_prog_live_monotonic``
                (assumed)
``sb_fixed_*``  ``f_raw_landed``          ``a_raw_landed``          ``ev_sb_early_chk`` ``sb_unit``, ``sb_fixed_unit``
``sb_fixed_*``  ``f_waw_landed``          ``a_waw_landed``          ``ev_sb_early_chk`` ``sb_unit``, ``sb_fixed_unit``
``sb_fixed_*``  ``f_early_count_rules``   ``a_prog_live_monotonic`` ``ev_sb_chk``       ``sb_fixed_unit``, top level
                                          on the early count
``sb_fixed_*``  ``m_fixed_owner``,        none
                ``m_fixed_rows``,
                ``m_fixed_hold``
                (assumed)
=============== ========================= ========================= =================== ===========================

The sb harness also assumes that the run starts in reset, which every
testbench does. The ``prove`` task of ``ev_sb.sby`` (abc pdr) is not in
``formal/formal.list`` and was not run. The rules of the FMA's port in
``ev_sb_fixed_fv`` have no twin. At the top level ``ev_top_lat_chk`` asserts
the seven-cycle write they model, and ``sb_fixed_unit`` keeps them because of
the way its lane unit writes and its releases wait. The harness's invariants
name its own model of the port, so they run in the proof only.

Each twin was shown to run by a one-line fault on a copy of the tree. The unit
testbench was built from the copy and run with ``+verilator+error+limit`` so
that every failing assertion is listed. In a plain run another assertion may
stop the test first (``a_stage_below_fronts`` does for the RAW fault).

.. list-table::
   :header-rows: 1
   :widths: 60 20 30

   * - fault on a copy
     - run
     - fired
   * - ``ev_sb_core.sv``: ``raw_cand[s][j] = raw_mask_q[i][s][j] ? wr_front_q[j] : NO_LIMIT;`` made ``raw_cand[s][j] = NO_LIMIT;``
     - ``test-sb`` binary, seeds 1 to 3
     - ``a_raw_row``
   * - ``ev_sb_core.sv``: ``waw_cand[j] = waw_mask_q[i][j] ? wr_front_q[j] : NO_LIMIT;`` made ``waw_cand[j] = NO_LIMIT;``
     - seeds 1 to 3
     - ``a_waw_row``
   * - ``ev_sb_core.sv``: ``war_cand[s][j] = war_mask_q[i][s][j] ? rd_front_q[j][s] : NO_LIMIT;`` made ``war_cand[s][j] = NO_LIMIT;``
     - seeds 1 to 3
     - ``a_war_row``
   * - ``ev_sb_core.sv``: ``if (shift) head_q <= free_id_i + 1'b1;`` made ``if (shift) head_q <= free_id_i;``
     - seeds 1 to 3
     - ``a_head_matches``, ``a_mask_matches``, ``a_front_matches``, ``a_idle_zero``
   * - ``ev_sb_core.sv``: ``front = dst_base_q[j] + EXT_W'(wr_count[j]);`` with ``-`` for ``+``
     - seeds 1 to 3
     - ``a_front_matches``, ``a_stage_below_fronts``
   * - ``ev_sb.sv``: ``localparam int unsigned FMA_WR_DELAY = 2;`` made ``localparam int unsigned FMA_WR_DELAY = 1;``
     - ``test-sb-fixed`` binary, seed 1
     - ``a_raw_landed``, and the chaining distance of the testbench fell to one cycle
   * - ``ev_sb_core.sv``: the ``waw_cand`` fault above
     - ``test-sb-fixed`` binary, seed 1
     - ``a_waw_landed``, ``a_waw_row``, ``a_limit_safe``, ``a_stage_below_fronts``, ``a_settled_exact``
   * - ``ev_fma_add3.sv``: ``lop_a_o    = a_fmt[f];`` made ``lop_a_o    = ~a_fmt[f];``
     - ``test-fma`` binary, ``fma_directed.vec``
     - ``a_lop_top_zero``
   * - ``ev_lop3.sv``: ``assign neg_o       = nonzero & ~plus_below;`` with ``|`` for ``&``
     - ``fma_directed.vec``
     - ``a_lop_within_one``, ``a_lop_exact``
   * - ``ev_fma_lopfix.sv``: ``assign first_bad_o = bad_i[0];`` made ``assign first_bad_o = 1'b0;``
     - ``fma_directed.vec``
     - ``a_lop_exact``

``a_live_contiguous`` reads only the checker's shadow state, so no fault in the
core can fire it. It fails only on an input order that ``a_alloc_in_order`` or
``a_free_oldest`` reports as well. The three input-rule assertions check
whatever drives the core (the testbench in ``sb_unit``, the sequencer at the
top level), and none of these faults touched it, so they were not fault-tested.

With these assertions ``make formal`` (``JOBS=1``) passed all five tasks
(``lop_bound`` 10.0 s, ``sb_hazard_bmc`` 39.1 s, ``sb_hazard_induction``
71.2 s, ``sb_fixed_induction`` 219.9 s and ``sb_fixed_cover`` 6.0 s, 280 s in
all, the last two started beside the others on idle cores), and ``test-sb``
(seeds 1 to 3) and ``test-sb-fixed`` (seed 1) passed. ``test-fma`` and
``test-red`` passed with the leading-one twins in an earlier run. The
top-level tests compile the same checkers (``rtl/ev_top_chk.f``), so the twins
run in every top-level test as well.

The early FMA count is proved at the scoreboard core by
``sb_fixed_induction``, with the FMA's write distance that ``ev_top_lat_chk``
asserts in every top-level test, and ``ev_sb_early_chk`` checks the same
bound in every top-level test. The consumer latencies behind the bound of
``c + 1`` are taken from the microarchitecture and are not asserted at the top
level. The write pipe's report of a store row as read at its request is in no
proof. It rests on the LSU read bound of ``ev_top_lat_chk`` (a register read
at its bank within five cycles of its request) and on the top-level checkers
``ev_sb_chk``, ``ev_top_raw_chk`` and ``ev_top_war_chk``. ``mask_fma_v0``
puts FMA writers of v0 right in front of masked memory accesses, which is the
case where the LSU's v0 copy has no cycle to spare (design review R118).
``mask_fma_v0_late`` makes the FMA wait for a slow load, so the access is
already waiting for v0 when the last row is written. Both tests still pass with
a planted fault that takes that cycle away (see Planted faults).
Younger writers right behind strided segment stores (R117) are the cases of
``seg_store_war`` and ``random_store_war``.

Synthesis and layout
--------------------

Synthesis, the netlist checks and the layout run outside CI. The README
gives their latest figures, and this section gives how they were run and the
history of each run. Synthesis figures are at the ASAP7 slow corner at 2.5 ns,
before placement, with ideal clocks and wires.

Whole-design synthesis
~~~~~~~~~~~~~~~~~~~~~~

The latest ``make synth`` ran on the tree with the registered unit ports, and
its cells, flip-flops and slack are given under Port budgets. Its area is
200,159 µm² with 21 fakeregfile macros, and its worst path runs from ev_perm's
engine into its value register. The run before it, on the tree before those
port changes (a tree not kept as a commit), gave 1,551,615 cells (198,000 µm², 149,266
flip-flops) and +256.3 ps of worst slack with no failing endpoint, on a path
from the LSU write pipe's register read request through a lane's bank read.

An earlier ``make synth`` of the whole design gave 1,508,338 cells
(192,000 µm², 142,119 flip-flops, 21 fakeregfile macros) and a worst slack of
−221.9 ps with 16,384 failing endpoints. It ran on the tree before the store
interleave, the pick change of design review R38 and the registered write
owners of R44, in 2 h 04 min with at most 7.97 GB, and was not run again on
that tree.

The first run gave −969.5 ps and 18,779 failing endpoints, on the shared
register read ports. Their ready in each lane depended on that lane's
arbitration between the ports and was ANDed over the four lanes. Each lane now
makes those ports ready from a flop, and none of the failing paths of the
second run passes through them. Every failing endpoint of the second run is a
bank flip-flop of a lane's register file at the end of the shared write ports'
chain (R44). The worst path starts at ev_perm's mask writer and runs through
the four-lane AND of the ``perm_wr`` readies, each lane's write arbitration,
the AND of the ``red_wr`` readies, the divide buffer's ready and
``fdiv_wr_go`` into a bank's write address. Each lane now holds a registered
owner for each bank and for v0, chosen a cycle ahead, so a write port's ready
is an owner flop selected by its own row and a fire reaches only the bank
write enables. The lane unit test, ``make ready-cone`` and ``make synth-lane``
were run on it and pass, and so did every top-level test of ``make test`` in a
``.ci/run``. Outside the lanes' banks the worst slack of the second run is
+280.1 ps.

The units of that run are given below. Cells and area include a unit's
submodules, and a lane holds ev_fma, ev_ialu, ev_cvt, ev_fdiv and the
register file with its two banks. ev_red is flattened into the top level, so
its cells are counted with the top's own logic. The worst slack is that of
the unit's endpoints, with the start of that path. Units whose endpoints all
have more than 1 ns of slack show ">1,000".

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (µm²)
     - flip-flops
     - macros
     - worst slack (ps)
     - worst path starts at
     - make target
   * - four lanes
     - 889,202
     - 110,620
     - 82,800
     - 0
     - −221.9 (bank write)
     - ev_perm's mask writer
     - ``make synth``
   * - ev_lsu
     - 205,884
     - 31,733
     - 23,751
     - 21
     - +840.5
     - the write pipe's address generator
     - ``make synth``
   * - ev_perm
     - 190,001
     - 22,800
     - 18,317
     - 0
     - +514.3
     - its mask writer
     - ``make synth``
   * - ev_sb
     - 89,907
     - 10,100
     - 4,188
     - 0
     - +918.1
     - its write fronts
     - ``make synth``
   * - ev_seq
     - 56,478
     - 7,500
     - 9,356
     - 0
     - +896.1
     - an issue stage's current instruction
     - ``make synth``
   * - ev_cmt
     - 6,598
     - 901
     - 1,003
     - 0
     - >1,000
     - 
     - ``make synth``
   * - ev_red and the top's own logic
     - 70,268
     - 8,346
     - 2,704
     - 0
     - +837.7 (ev_red's FMA), +865.7 (top)
     - ev_red's sum engine, ev_perm's mask writer
     - ``make synth``
   * - whole design
     - 1,508,338
     - 192,000
     - 142,119
     - 21
     - −221.9
     - ev_perm's mask writer
     - ``make synth``

Inside the lanes, the endpoints of ev_fdiv have +378.5 ps and the lane's own
logic +280.1 ps at worst, both on paths from the same start. ev_fma, ev_ialu
and ev_cvt have more than 1 ns at every endpoint.


Unit syntheses
~~~~~~~~~~~~~~

Each unit's synth target synthesizes it alone under the same conditions. The
lane units take their tag through a wrapper in ``syn/<unit>/`` that gives them
the lane's tag type and a fifth of the period outside each port.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - flip-flops
     - worst slack (ps)
     - worst path
     - make target
   * - ev_fma
     - 42,406 (5,120 µm²)
     - 2,582
     - +765.8
     - from an operand input into the first stage's slice register
     - ``make synth-fma``
   * - ev_sb (ev_sb_core), with the FMA port's early write count
     - 89,896
     - 4,451
     - +888.7
     - from a hazard mask register (``raw_mask_q``) to a source limit register (``src_lim_o``)
     - ``make synth-sb``
   * - ev_perm, with the row pipeline split into its plan and pass stages
     - 187,113
     - 18,317
     - +680.6
     - from the engine's body flag to the value register
     - ``make synth-perm``
   * - ev_lsu, this version
     - 247,897 (21 fakeregfile macros)
     - not counted
     - +631.2
     - from the page checker's instruction input (``chk.instr``) into its first step's range register (``s1_lo``)
     - ``make synth-lsu``
   * - ev_lsu, with the store interleave
     - 257,794 (21 fakeregfile macros)
     - 28,200
     - +759.6
     - not recorded
     - ``make synth-lsu``
   * - ev_lsu, before the store interleave
     - 206,216 (21 fakeregfile macros)
     - 23,751
     - +687.9
     - from the checker's instruction input through the range multiply of a
       segment access into its step register
     - ``make synth-lsu``
   * - ev_fdiv, one carry-save recurrence shared by the SIMD slices
     - 35,424 (4,020 µm²)
     - 1,749
     - +885.0
     - from the element width register of slice 0 into that slice's integer
       result register
     - ``make synth-fdiv``
   * - one lane (lane 0) with its units and its reduction engine
     - 223,837
     - 20,652
     - +755.4
     - from ``fdiv_issue_ok_i`` through the micro-op pick and the bank port
       addresses into the shared read response registers of ev_perm and
       ev_red (R45)
     - ``make synth-lane``
   * - ev_red
     - 69,647 (its FMA 41,894)
     - 4,866
     - +876.7
     - from the sum engine's step counter into the first FMA stage
     - ``make synth-red``

The lane run has the registered grant of the shared read ports and the
registered owners of the shared write ports, and every bank flip-flop has
more than 1 ns of slack. The run before the write owners, also before the
pick change of R38, gave 222,132 cells and +626.4 ps on the same path, and
223,512 cells and +502.1 ps before the registered read grant. The per-slot
divide unit that the shared ev_fdiv replaced counted 27,032 cells inside the
lane, so sharing the recurrence has not made the unit smaller.

ev_lsu grew by 55,082 cells with the segment buffer, most of them in the
buffer's read-out network as it was then (31,609 cells in the synthesis step
of ``make pnr-lsu_rd_pick``). The network now takes each output byte straight
from its source bytes, which that step counts at 12,717 cells, and
``make synth-lsu`` has not been run on it. Reading out 16 bytes per cycle
would save little, because 16 output bytes would still need 1,676 byte paths,
against 1,858 for 32. The store row buffer (8 rows, 2,472 bits), the segment
buffer and the store interleave (2 banks of 8 rows, 4,096 bits each) are at
or under the 4,096-bit limit and stay in flip-flops.

Netlist checks
~~~~~~~~~~~~~~

``make netlist-sim`` and ``make netlist-xreset`` have no result on the whole
netlist (1,508,338 cells, 853 MB of Verilog written by ``make synth``). The
first step of ``make netlist-sim``, in which Yosys flattens the netlist and
replaces every cell by its Liberty function for Verilator, reached 17.4 GB in
7 minutes and was stopped before the 23 GB machine ran out. Icarus Verilog,
compiling the netlist with the platform's cell models for
``make netlist-xreset``, was stopped twice, once when memory ran out beside
that Yosys run and once alone at 14.6 GB after 5 minutes, still growing. Both
checks therefore run on the netlist of one unit at a time (``UNIT=<unit>``).
That checks each unit's gates, but the wiring between units stays RTL in every
build, and a unit netlist is synthesized on its own, with ideal port timing.
Without ``UNIT``, ``make netlist-xreset`` runs no proofs and fails on any X
bit.

``make netlist-sim UNIT=<unit>`` turns the netlist of the unit's synth
target into plain Verilog with every cell replaced by its Liberty function,
wraps it in a module with the unit's RTL ports, and builds the top-level
testbench with that module in place of the unit. Every other unit stays RTL
with its bound checkers, and only the replaced unit's checkers are left out.
It then runs ``smoke`` and one or two tests that work the unit, from
``dv/netlist/<unit>.list``.

The lane units (ev_fma, ev_ialu, ev_cvt and ev_fdiv) take their tag as a
type parameter, which is one bit by default. Their synth targets therefore
synthesize each of them through a wrapper in ``syn/<unit>/`` that gives it the
tag the lane gives it (``fma_tag_t`` or ``unit_tag_t``) under the unit's own port
names, so the netlist maps straight onto the RTL ports. The four lanes share
one module of each unit, so in ``make netlist-sim`` the netlist takes the
unit's place in every lane. The FMA netlist also takes the place of the
ev_fma inside ev_red's sum engine, whose tag is narrower than ``fma_tag_t``.
Verilator connects that tag zero-extended and takes the low bits of the
result back, which is right only while the FMA carries its tag through
unchanged. The width warnings of that connection are hidden by ``-Wno-lint``
of the testbench build, and the FMA build has not run.

Verilator inlines the unit netlist into each of the four lanes, so a lane
unit's netlist weighs four times in the build. With the ev_cvt netlist
(``make netlist-sim UNIT=cvt DVTOP_JOBS=4``) the Verilator process peaked at
4.52 GB, against 2.6 GB with the small ev_cmt netlist, and with its four compile
jobs beside it the build's processes held 7.56 GB together (sampled every
5 s). A larger lane unit can therefore need fewer compile jobs to stay
within a given memory.

``make netlist-xreset UNIT=<unit>`` compiles the
unit netlist in Icarus with the platform's cell models, so every flip-flop
starts at X. It holds ``rst_ni`` low for one rising edge, the shortest reset
the specification allows, with every other input at 0, then releases it.
Every bit of the unit's control outputs listed in
``dv/netlist/xreset_outputs.list`` is checked after that edge (cycle 0) and in
each of the 16 cycles after release (cycles 1 to 16), and the log names every
bit that is X and its cycle.

The cell models give X wherever logic reconverges on an unknown value, so a
bit can be X in simulation although the gates give it one value from every
starting state. ``dv/netlist/xreset_tb.py`` therefore runs a proof in Yosys for
every bit and cycle that is X, and the check passes only when each of them
is proved 0 or 1. A bit that is X in cycle 0 and is driven by a flip-flop on
``clk_i``, directly or through buffers and inverters, is decided by
``make netlist-reset-d UNIT=<unit> D_NET=<net> VALUE=<v>``. It cuts the
flip-flops open and proves that the D input is v whenever ``rst_ni`` is low,
with every input and flip-flop free, so the flip-flop takes v at the reset
edge from any state. Every other X bit, one driven through logic from several
flip-flops or one that is X in a later cycle, is proved as the output bit
itself by ``make netlist-reset-out UNIT=<unit> OUT_BIT=<bit> CYCLE=<n>
VALUE=<v>``. That proof unrolls the netlist over the reset edge and the n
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
took 6 GB before the proof began. ``make netlist-reset-d`` is cut the same
way, to the gates between the flip-flops and the D net. A value the output
proof finds is therefore the bit's value in that cycle from every state the
netlist can power up in, which is what the simulation would show without
the pessimism of X. We
prove the output bit rather than every flip-flop in its input cone, because
a cone often holds data flip-flops that are not reset and are masked by a
control bit, and those would fail a proof that the output does not depend
on. Yosys steps every flip-flop once per time step, which matches the
netlist only when every flip-flop is clocked by ``clk_i``, so the output proof
first asserts that every sequential cell is a rising-edge flip-flop on
``clk_i`` and fails otherwise. Each value is tried as 0 and then as 1. A
proof that ends without a result (a Yosys error, its 30-minute time-out or
more memory than ``PROOF_MEM_GB``, 8 GB by default), a bit that is proved
neither 0 nor 1, more than 64 proofs, a simulation log without its end line
and any line of it that the script does not read fail the check, as does a
listed output that the netlist lacks. Once one cycle of a bit has failed,
its later cycles are not tried, because their proofs are longer and the
check has already failed. ``make netlist-units`` runs both checks
on every unit.

The unrolled proof grows with every cycle, because each step brings in the
D logic of one more stage of flip-flops. On the lane netlist it took 15,211
variables in cycle 0 and 5.35 million in cycle 4, with 5.2 GB, so cycle 16
is out of reach. For a bit listed in ``dv/netlist/xreset_hold.list``, the
cycles from 2 on are therefore proved by induction. The list names nets of
the netlist and the value each holds after release. Each of those nets is
first proved to have its value in cycle 1 by ``make netlist-reset-out``. Then
``make netlist-reset-hold UNIT=<unit> OUT_BIT=<bit> HOLD='<net>=<v> ...'
VALUE=<v>`` proves one step from any state in which the held nets have their
values, with ``rst_ni`` high and the inputs at 0: in the next cycle they have
them again and the bit is v. Together these give the bit's value in every
cycle from 2 on, not only up to cycle 16. We choose the nets by reading the
RTL, which decides only whether the proof can succeed. A net that does not
keep its value, or a set that leaves the bit open, fails the check. The list
holds no bit at present.

The output proof was also run by hand on the
ev_cmt netlist with a made-up simulation log that named four bits. A bit
driven by a flip-flop was proved through its D input, ``resp_in.ready`` in
cycle 0 and ``drained_o`` in cycle 2 were proved 0 as output bits, which
agrees with the simulation, and bit 3 of ``resp_value_o``, a data bit that is
not reset, was proved neither 0 nor 1 and failed the check.

The ev_fma and ev_fdiv rows are of the RTL of commit f7e007c, synthesized
and checked with the flow of this tree. The ev_ialu and ev_cvt rows
are of the RTL of commit df1c675. The other netlists were
synthesized from the RTL of commit d990599, one synthesis at a time on a
machine shared with other builds, and the reset check was run on them. The
netlist-sim results are of the netlists of commit 06b6e67. The sb netlist is
ev_sb_core with the eight progress ports of ``make synth-sb``, which replaces
ev_sb_core inside ev_sb. The perm and red netlists are those of the
flat-port synthesis wrappers, and ``syn/netlist/ev_perm_net.sv`` and
``ev_red_net.sv`` map them back onto the units' interfaces. The lane netlist
is lane 0, and lanes 1 to 3 stay RTL. The lane was synthesized again from
the RTL of commit f1bb71f, beside a layout and a testbench build, and its
row gives that run. The reset checks of the other units were not run again
after the proofs were cut down, and of them only the sb check needed a
proof.

The ev_ialu and ev_cvt rows stand for the current RTL, because no logic that
those two units use has changed since their netlists. ev_fma has since moved
its logic into its two layout halves, ev_fma_front and ev_fma_back, so its
netlist has the current logic in the older hierarchy. Every other unit has
changed since the commit of its row, so its row is of the older RTL:

* ev_fdiv drives ``out_soon_o`` from a flip-flop of its own.
* ev_cmt registers its done ports, entry readies and release, forms its status
  outputs from registers, and sends the answer's element as the value of every
  answered memory record.
* ev_sb_core registers its registration, progress and release ports, and counts
  FMA rows as written from their read reports.
* ev_perm waits on registered scoreboard limits, registers its read responses
  and sends its writes from a port register.
* ev_red waits on registered scoreboard limits and sends its reads, write valid
  and byte enables from registers.
* ev_seq buffers each sequencer's micro-ops, sends the micro-op channel from a
  register, keeps the instruction queue's head in a register and registers the
  scoreboard limits at its port.
* ev_lsu picks each byte of a segment field row straight from its source
  bytes, sends its register reads, register writes and bus beats from port
  queues, reports store data as read from the request and finds the pages of
  a masked unit-stride access without an active element.
* The lane registers its shared reads, its divide permission and the reduction
  rows of its lane tree, no longer drives the micro-op ``ready``, and contains
  the changed ev_fdiv.

.. list-table::
   :header-rows: 1

   * - unit
     - netlist (cells, flip-flops, worst slack)
     - synthesis time, peak memory
     - netlist-sim tests
     - netlist-sim result
     - xreset outputs checked
     - bits X in simulation
     - bits proved
     - xreset result
     - make targets
   * - ev_fma (ev_fma_syn)
     - 42,406 cells, 2,582 flip-flops, +765.8 ps
     - 6 min 4 s, 0.89 GB
     - ``smoke``, ``fma_fp16``, ``fma_fp64``
     - not run
     - 1 (1 bit): ``out_valid_o``
     - none
     - none needed
     - pass, 21 s and 0.48 GB
     - ``make synth-fma``, ``make netlist-sim UNIT=fma``, ``make netlist-xreset UNIT=fma``
   * - ev_ialu (ev_ialu_syn)
     - 35,648 cells, 2,234 flip-flops, +698.7 ps
     - 4 min 19 s, 0.25 GB
     - ``smoke``, ``int_extremes``, ``fixed_point``
     - not run
     - 1 (1 bit): ``out_valid_o``
     - none
     - none needed
     - pass, 15 s and 0.41 GB
     - ``make synth-ialu``, ``make netlist-sim UNIT=ialu``, ``make netlist-xreset UNIT=ialu``
   * - ev_cvt (ev_cvt_syn)
     - 23,742 cells, 1,887 flip-flops, +1,115.8 ps
     - 1 min 49 s, 0.21 GB
     - ``smoke``, ``fp_convert``
     - pass (both), build 18 min 40 s and 4.52 GB
     - 1 (1 bit): ``out_valid_o``
     - none
     - none needed
     - pass, 15 s and 0.27 GB
     - ``make synth-cvt``, ``make netlist-sim UNIT=cvt``, ``make netlist-xreset UNIT=cvt``
   * - ev_fdiv (ev_fdiv_syn)
     - 35,424 cells, 1,749 flip-flops, +885.0 ps
     - 7 min 32 s, 0.27 GB
     - ``smoke``, ``trace_fp_cvt_div``, ``wrport_div``
     - not run
     - 3 (3 bits): ``in_ready_o``, ``out_valid_o``, ``out_soon_o``
     - none
     - none needed
     - pass, 24 s and 0.40 GB
     - ``make synth-fdiv``, ``make netlist-sim UNIT=fdiv``, ``make netlist-xreset UNIT=fdiv``
   * - ev_cmt
     - 6,762 cells, 1,003 flip-flops, +1,113.9 ps
     - 7 s, 0.16 GB
     - ``smoke``, ``flags``
     - pass (both)
     - 8 (8 bits): ``resp_in.ready``, ``resp_in.spare``, ``sb.free_valid``, ``resp_valid_o``, ``fflags_valid_o``, ``vxsat_valid_o``, ``drained_o``, ``mem_busy_o``
     - none
     - none needed
     - pass
     - ``make synth-cmt``, ``make netlist-sim UNIT=cmt``, ``make netlist-xreset UNIT=cmt``
   * - ev_seq
     - 56,632 cells, 9,356 flip-flops, +668.4 ps
     - 3 min 24 s, not measured
     - ``smoke``, ``hazards``
     - not run
     - 13 (13 bits): ``issue_ready_o``, ``idle_o``, the valids of ``resp``, ``chk``, ``ld``, ``st``, ``perm``, ``red``, ``sb.alloc`` and ``uop``, and the ``v0_busy`` of ``chk``, ``ld`` and ``st``
     - none
     - none needed
     - pass
     - ``make synth-seq``, ``make netlist-sim UNIT=seq``, ``make netlist-xreset UNIT=seq``
   * - ev_sb (ev_sb_core)
     - 89,622 cells, 4,188 flip-flops, +615.7 ps
     - 2 min 44 s, 0.84 GB
     - ``smoke``, ``chaining``
     - not run
     - 2 (560 bits): every bit of ``src_lim_o`` and ``dst_lim_o``
     - 1: ``src_lim_o[147]`` (ID 5, source slot 1, bit 0) in cycle 0
     - 1, proved 0 through its flip-flop (``make netlist-reset-d UNIT=sb D_NET=src_lim_o_DFFHQx4_ASAP7_75t_R_Q_134_D VALUE=0``)
     - pass
     - ``make synth-sb``, ``make netlist-sim UNIT=sb``, ``make netlist-xreset UNIT=sb``
   * - ev_red
     - 69,647 cells, 4,866 flip-flops, +876.7 ps
     - 2 min 52 s, 0.88 GB
     - ``smoke``, ``trace_reductions``
     - not run
     - 8 (11 bits): ``instr_ready_o``, ``busy_o``, the valids of the read request, write, both progress ports and done, and the four ``lane_row_valid_o`` bits
     - none
     - none needed
     - pass
     - ``make synth-red``, ``make netlist-sim UNIT=red``, ``make netlist-xreset UNIT=red``
   * - ev_perm
     - 188,925 cells, 18,317 flip-flops, +645.7 ps
     - 8 min 4 s, 1.60 GB
     - ``smoke``, ``perm``
     - not run
     - 10 (10 bits): ``instr_ready_o``, ``busy_o``, both credits, and the valids of the read request, write, both progress ports, done and value
     - none
     - none needed
     - pass
     - ``make synth-perm``, ``make netlist-sim UNIT=perm``, ``make netlist-xreset UNIT=perm``
   * - ev_lane (lane 0)
     - 223,303 cells, 20,652 flip-flops, +782.5 ps
     - 22 min 38 s, 3.49 GB
     - ``smoke``, ``fma_loop_64``
     - not run
     - 31 (34 bits), listed
     - 1: ``fdiv_wr_ready_o`` in all 17 checks (cycles 0 to 16)
     - cycles 0 and 1 proved 0 as an output bit (``make netlist-reset-out UNIT=lane OUT_BIT=fdiv_wr_ready_o CYCLE=<n> VALUE=0``), cycles 2 to 16 proved 0 by the induction over the four held owner and wait bits of ``dv/netlist/xreset_hold.list`` (``make netlist-reset-hold UNIT=lane``), 7 proofs, 8 min 43 s and 2.5 GB for the whole check
     - pass
     - ``make synth-lane``, ``make netlist-sim UNIT=lane``, ``make netlist-xreset UNIT=lane``
   * - ev_lsu
     - 257,794 cells, 28,200 flip-flops, 21 register file macros, +759.6 ps
     - 18 min 8 s, 4.95 GB
     - ``smoke``, ``seg_access``
     - not run
     - 21 (21 bits), listed
     - none
     - none needed
     - pass
     - ``make synth-lsu``, ``make netlist-sim UNIT=lsu``, ``make netlist-xreset UNIT=lsu``

The ev_fma netlist has also been run in the unit testbench in place of the
RTL, without the unit's bound checker. Its simulation netlist and wrapper
were written by the Yosys and ``unit_wrap.py`` steps of ``make netlist-sim
UNIT=fma``, run by hand, and ``make -f dv/unit/fma/fma.mk test-fma
FMA_DIR=build/netlist/fma/unit FMA_RTL='rtl/fma/ev_fma_pkg.sv
build/netlist/fma/netlist_sim.v build/netlist/fma/wrap.sv'`` passed the 4,177
directed and 117,000 random elements of the unit test (10 elements in flight
at the test's mid-run reset are left unchecked by the testbench). The build took
5 min 47 s and 1.56 GB. The ev_fdiv testbench reads a state register inside
the unit, so it does not build on the netlist.

The times are those of ``/usr/bin/time`` around each make target (for
netlist-sim, around its testbench build, which ``build.time`` in the unit's
folder records), except for the synthesis of seq, whose time is from the
build slot's log and whose memory was not measured. The peak memory is that of the largest process.
The synthesis times of the units from commit d990599 are about a fifth of
those of earlier runs of the same targets, and the cause was not looked into.



``make netlist-sim`` has run on two units. With the ev_cmt netlist in place of
its RTL, ``smoke`` and ``flags`` pass, and that testbench build took 56 minutes
and 2.6 GB at a low priority on a loaded machine. With the ev_cvt netlist in
every lane, ``smoke`` and ``fp_convert`` pass, and the build took 18 min 40 s
and 4.52 GB. The builds of ev_fma, ev_ialu, ev_fdiv, ev_seq, ev_sb, ev_red,
ev_perm, the lane and ev_lsu have not run. Each needs a testbench build of
about 20 minutes on the shared machine, and ev_fdiv, ev_sb and ev_lsu a unit
synthesis of the current RTL first, because their latest unit syntheses in the
README are of older RTL. The generated wrappers of ev_ialu and
ev_cvt were elaborated in ev_top with slang without an error. The generated
wrappers of ev_cmt and ev_seq were read, and the order in which the unpacked
row limits are streamed into a netlist port was checked against Yosys in a
small Verilator run. The generated wrappers of ev_fma and ev_fdiv were read,
and the fdiv build's file list was elaborated with slang, which reported
errors only in testbench files (declaration order in two bus models and a
time scale), none in the netlist or its wrapper. The hand-written wrappers of
ev_perm and ev_red have not been compiled. The lane's wrapper, which keeps
lanes 1 to 3 as RTL through a renamed copy of ev_lane, has not been run at
all.

The reset checks of ev_cmt, ev_seq, ev_sb, ev_red, ev_perm and ev_lsu ran on
netlists of commit d990599, before the proofs were cut to the bit's cone, and
were not run again. The RTL of all six units has changed since, as listed
above.

In the ev_sb_core netlist, bit 147 of ``src_lim_o`` (ID 5, source slot 1,
bit 0) is X in Icarus after the one reset edge and known from the next edge
on, although the RTL resets that register synchronously. The platform's cell
models give X where the logic reconverges on an unknown value.
``make netlist-xreset UNIT=sb`` proves the flip-flop's D input 0 under reset
through ``make netlist-reset-d`` and passes. The proof covers the gates'
functions from the Liberty files, and the X of the cell models in the
simulation is not a fault of the netlist (design review R62).

Layout
~~~~~~


``make pnr`` lays the design out with the stock OpenROAD flow on ASAP7, block by
block, outside CI, and ``make pnr-<block>`` lays out one block. The whole design
(about 1.5 million cells) is far too large for one layout, so every block
holds at most 40,000 cells after synthesis. All blocks share one flow
configuration, ``syn/pnr/config.mk``, which picks the block with ``BLOCK=<name>``,
and one constraint file, ``syn/pnr/constraint.sdc``. The flow runs in the
layout folder, ``$(BUILD)/pnr``. The clock is 2.5 ns. Inputs have a maximum
delay of 500 ps and a minimum of 60 ps, and outputs a maximum of 500 ps and a
minimum of 30 ps, except that the ports of the eight delay pairs of
``syn/pnr/port_budget.tcl`` (Port budgets) take the pair's maximum delay.
There is no timing exception. The lane joins
(``ev_lane_join``, ``ev_lane_mask_join``) have no clock port, so their ports are
timed against a virtual clock of the same period. Synthesis and repair use
the slow corner (WC), and the routed block is timed at WC and BC.

``make pnr`` lays out two blocks at once (``PNR_JOBS``), each on its share of
the cores that ``nproc`` reports, and a child always before its parent.
Detailed routing takes about 0.35 GB per thousand cells (12.0 GB for the
34,897 cells of ``red_fsum`` on four threads, 9.5 GB for the 29,381 of ``sb``
on three), so two blocks of 35,000 cells would not fit beside each other in
23 GB. A block of more than 20,000 cells after synthesis (``PNR_ALONE_CELLS``)
is therefore laid out with no other block beside it once its synthesis is
done, and two smaller blocks share the machine. The flow's exit status is kept per
block, and the summary fails a block whose flow stopped or never ran, even
where an earlier run left its reports behind. The flow redoes a step only when
its own sources change, so a block laid out before a change to the flow files
in ``syn/pnr`` is cleared and laid out again from the start.

The minimum input delay stands for the neighbouring block that drives the
input. Its flip-flop is clocked through at least the root and one leaf buffer
of its own clock tree, and its output leaves through the port buffer that the
flow places on every block output. ``syn/pnr/neighbour.v`` holds that path with
the smallest cells (BUFx2 and DFFHQNx1) and no wire, and ``make hold-budget``
times it. The input changes 64.7 ps after the clock edge at the neighbour's
clock port at BC and 132.8 ps at WC. One figure serves both corners, so it has
to hold at BC, and 60 ps is the BC figure rounded down. ``make hold-budget``
fails if the constraint file ever sets more. The WC hold check is therefore
about 70 ps stricter than the model needs, and the hold repair pays for that
with buffers. The model assumes that the clock reaches the clock ports of
neighbouring blocks at the same time. The top level is not laid out, so the
skew between blocks is not counted yet and will come off the blocks' hold
slack.

The flow repairs hold after clock tree synthesis and again after global
routing, and it stops the step with an error (RSZ-0060) once the new buffers
reach a fifth of the instance count. ``syn/pnr/hold_repair.tcl`` raises that
cap to one buffer per instance in both steps. A block whose repair stays under
the flow's own cap is laid out exactly as before.

Both repairs work on estimated wires, and the flow does not repair hold after
detailed routing. A block can therefore set a hold margin in ps
(``HOLD_MARGIN_<block>`` in ``syn/pnr/config.mk``), which both repairs then
leave on every endpoint. ``lsu_rd_req`` sets 50 ps, because in its routed
layout the clock reached the flip-flops that write its plan RAM macros about
47 ps earlier at BC than the estimate after global routing, and the macros
only about 17 ps earlier. The macros' address and data pins, which these
flip-flops drive directly, went from +3.9 ps of hold slack to −27.9 ps.

A block passes when it has at most 40,000 cells, every signal net is routed,
the detailed router reports no DRC violation, and the worst setup and hold
slack are not negative at WC or BC. ``syn/pnr/report.py`` prints these figures
per block with its area, utilization and run time, and fails on a missing
report or an unparsed line.

A unit over 40,000 cells is laid out as its submodules, and its own logic in a
parent block that holds the children as macros, placed from the abstracts that
the children's layouts write. Macros are one level deep. A child block is
laid out with ``syn/pnr/block_pdn.tcl`` as its power grid, which adds to the
platform's block grid a grid that ties the M4 rails of the block's RAM macros
to its M5 stripes. The platform's block grid alone leaves those rails
unconnected, and a block laid out with it failed the final power check.
A child routes on M2 to M5 only. Its abstract blocks every layer it uses over
its whole area, so a single child wire on M6 would keep the parent's M6
stripes from the child's M5 power pins and the parent's own wires from
crossing the child.
The lane block, for example, holds ``ev_lane`` with the register file's own
logic and operand collector, and places the arithmetic units, ``ev_lane_red``
and the two register banks as macros. The arithmetic units go through
wrappers in ``syn/pnr/`` that give them the lane's tag type, so their pins
match the lane. The FMA (42,614 cells as one block) is placed as its two halves,
``ev_fma_front`` (stages 1 and 2, block ``fma_front``) and ``ev_fma_back`` (stages
3 to 5, block ``fma_back``), which meet at the stage-3 flip-flops, so the
outputs of both halves come straight from flip-flops. The valid pipeline of
``ev_fma`` is part of the lane block.
ev_sb is laid out as its core at 8 IDs, with the FMA port's write count
taken from its read reports as in ev_top (29,381 cells in the synthesis step
of ``make pnr-sb``), because the core at 16 IDs is more than twice the cell
limit (the README gives its count in ``make synth-sb``). The row
pipeline of ev_perm (67,136 cells) is laid out as its two stages,
``ev_perm_rows_plan`` (39,335 cells) and ``ev_perm_rows_pass`` (36,311 cells),
which ``ev_perm_rows`` only connects. The sum engine of the
reduction unit, ``ev_red_fsum``, is 35,178 cells since its rebuild (94,019
before), so it stays one block. These three counts come from the synthesis
step of ``make pnr-perm_plan``, ``make pnr-perm_pass`` and ``make pnr-red_fsum``.
ev_seq is laid out as its instruction queue (``seq_iq``, ev_seq_iq with the
sequencer's instruction record through ``syn/pnr/ev_seq_iq_instr.sv``) and the
rest of the sequencer (``seq``), which places the queue as a macro. The entry
stage and the dispatcher would not do as blocks. Their queues hold whole
instruction records, and synthesis drops the fields that no unit reads only
when a queue and its readers are in the same block, so ev_seq_disp on its own
came out larger than all of ev_seq in a trial synthesis. ev_lsu_rd is laid out
as its request side (``lsu_rd_req``), row assembly (``lsu_rd_asm``), row write
stage (``lsu_rd_row``) and segment read-out network (``lsu_rd_pick``), which ``lsu``
places as macros beside the page checker and the write pipe, with the wiring
of ev_lsu_rd and ev_lsu's own logic, as ``lane`` does with the register banks.
The core utilization is 40% unless a block sets its own (``UTIL_<block>`` in
``syn/pnr/config.mk``). The v0 broadcast and the two lane joins have far more
pins than cells, so theirs is set low (12%, 5% and 8%) to give the pins room
around the die. The segment read-out network (``lsu_rd_pick``) is set to 30%,
because at 40% its global routing ended with two overflowing M4 edges
(GRT-0116). The pin placer puts a pin on every second M4 and M5 track by
default, about 40.6 positions per micron of die side, so a die at 40% holds
fewer positions than some blocks have port bits. The request side of the read
pipe (``lsu_rd_req``, then 5,525 port bits) stopped in pin placement
(PPL-0024) at 40%, where its die has about 4,520 positions. A block whose port
bits, with 5% to spare, do not fit at that spacing has its pins on every
track, twice as many positions, and only where they still do not fit is it
laid out at the highest utilization at which they do.
``syn/pnr/pin_util.py`` works out the spacing and utilization from the port
bit count and area in the block's synthesis report when the floorplan starts.
``lsu_rd_req`` (5,624 port bits), ``lsu_rd_row`` (6,198), ``perm_plan``
(5,462), ``perm_pass`` (5,202) and ``perm_cmp`` (4,924) need the closer
spacing. At two tracks the first two were laid out at 23% and 18%, on dies
1.7 and 2.2 times the area that 40% gives.

Blocks laid out to the end, each with ``make pnr-<block>`` (figures from
``syn/pnr/report.py``), on a machine shared with other builds. ``cmt`` and the
lane joins were laid out in an earlier run, before ``syn/pnr/hold_repair.tcl``
and the model behind the minimum input delay, with the same 60 ps figure, and
were not laid out again. Their repair stayed under the flow's cap, so the
larger cap would not change them. The README's layout table gives the RTL of
each run and the blocks whose RTL has changed since, which must be laid out
again. The area and run time of ``vrf_bank``, ``seq_iq`` and ``lsu_chk`` are
not recorded.

.. list-table::
   :header-rows: 1

   * - block
     - top
     - cells after synthesis
     - cells after layout
     - area (µm²)
     - utilization
     - WC setup / hold slack (ps)
     - BC setup / hold slack (ps)
     - DRC violations
     - run time
     - result
   * - ``cmt``
     - ``ev_cmt``
     - 7,113
     - 8,096
     - 1,023.6
     - 43.7%
     - +916.9 / +16.7
     - +1,238.4 / +26.0
     - 0
     - 122.1 min
     - pass
   * - ``red_int``
     - ``ev_red_int``
     - 5,634
     - 6,017
     - 637.0
     - 41.2%
     - +671.1 / +10.7
     - +1,121.8 / +30.3
     - 0
     - 52.6 min
     - pass
   * - ``v0_bcast``
     - ``ev_v0_bcast``
     - 692
     - 2,399
     - 258.8
     - 22.2%
     - +1,517.0 / +8.6
     - +1,771.2 / +28.6
     - 0
     - 17.1 min
     - pass
   * - ``lane_join``
     - ``ev_lane_join``
     - 12
     - 68
     - 3.7
     - 19.3%
     - +1,369.4 / +102.2
     - +1,441.5 / +95.9
     - 0
     - 3.5 min
     - pass
   * - ``mask_join``
     - ``ev_lane_mask_join``
     - 77
     - 454
     - 31.9
     - 35.1%
     - +1,365.1 / +102.2
     - +1,439.0 / +95.9
     - 0
     - 4.2 min
     - pass
   * - ``cvt``
     - ``ev_cvt_lane``
     - 24,123
     - 24,878
     - 2,929.9
     - 41.2%
     - +945.7 / +42.6
     - +1,539.2 / +33.5
     - 0
     - 28.6 min
     - pass
   * - ``ialu``
     - ``ev_ialu_lane``
     - 36,941
     - 39,771
     - 4,975.5
     - 42.1%
     - +327.0 / +54.0
     - +1,248.0 / +24.7
     - 0
     - 26.2 min
     - pass
   * - ``fdiv``
     - ``ev_fdiv_lane``
     - 35,884
     - 36,983
     - 4,162.3
     - 41.0%
     - +59.7 / +91.6
     - +1,353.4 / +48.9
     - 0
     - 35.7 min
     - pass
   * - ``lsu_rd_asm``
     - ``ev_lsu_rd_asm``
     - 15,334
     - 17,425
     - 2,210.3
     - 44.0%
     - +820.1 / +38.9
     - +1,191.7 / +30.2
     - 0
     - 96.4 min
     - pass
   * - ``fma_front``
     - ``ev_fma_front_lane``
     - 20,259
     - 21,872
     - 2,626.6
     - 41.9%
     - +624.9 / +42.7
     - +1,386.6 / +32.0
     - 0
     - 91.6 min
     - pass
   * - ``fma_back``
     - ``ev_fma_back_lane``
     - 22,939
     - 25,611
     - 2,883.5
     - 43.2%
     - +440.6 / +38.7
     - +1,527.5 / +28.8
     - 0
     - 50.2 min
     - pass
   * - ``lane_red``
     - ``ev_lane_red``
     - 20,302
     - 20,991
     - 2,776.0
     - 41.6%
     - +492.7 / +47.2
     - +1,039.7 / +34.1
     - 0
     - 43.2 min
     - pass
   * - ``vrf_bank``
     - ``ev_vrf_bank``
     - 17,612
     - 17,977
     - not recorded
     - 41.3%
     - +690.0 / +43.2
     - +1,081.0 / +31.4
     - 0
     - not recorded
     - pass
   * - ``seq_iq``
     - ``ev_seq_iq_instr``
     - 25,505
     - 28,809
     - not recorded
     - 43.9%
     - +832.8 / +79.3
     - +1,394.6 / +42.5
     - 0
     - not recorded
     - pass
   * - ``lsu_chk``
     - ``ev_lsu_chk``
     - 34,105 (16 macros)
     - 47,955
     - not recorded
     - 44.9%
     - +298.2 / +103.6
     - +1,168.7 / +23.4
     - 0
     - not recorded
     - pass
   * - ``sb``
     - ``ev_sb_core``
     - 29,381
     - 30,803
     - 3,598.0
     - 41.6%
     - +754.9 / +69.1
     - +1,670.3 / +34.9
     - 0
     - 73.5 min
     - pass
   * - ``lsu_rd_req``
     - ``ev_lsu_rd_req``
     - 32,114
     - 44,141
     - 5,737.4
     - 27.5%
     - +121.1 / +102.7
     - +867.6 / +19.0
     - 0
     - 105.1 min
     - pass
   * - ``lsu_rd_row``
     - ``ev_lsu_rd_row``
     - 32,620
     - 44,812
     - 5,350.4
     - 21.9%
     - +12.9 / +79.4
     - +821.8 / +36.0
     - 0
     - 70.7 min
     - pass

Every signal net of these blocks is routed. The router needed five passes on
``red_int`` (2,206, 320, 301, 3 and 0 violations) and on ``lsu_rd_asm`` (3,993,
432, 205, 1 and 0), and seven on ``fma_front`` (4,013, 463, 273, 5, 3, 3 and 0) and ``fma_back``
(6,607, 1,055, 810, 13, 1, 1 and 0), and on ``lane_red`` (4,485, 541, 254, 3,
2, 2 and 0). These three ran with four threads (``NUM_CORES=4``). The detailed routing of ``lsu_rd_asm`` took 70 minutes on
the flow's two threads and at most 5.4 GB, and its clock tree step placed
1,470 hold buffers. Its detailed routing was
stopped once when the memory that the machine had free fell under 3 GB, and
restarted from the global routing result. The run time counts the restarted
routing only.

``sb`` needed eight router passes (9,335, 1,430, 895, 19, 6, 4, 4 and 0
violations). Its clock tree step placed 2,185 hold buffers, and the repair
after global routing found nothing left to do. The detailed routing took 60
minutes on three threads (``NUM_CORES=3``) and at most 9.5 GB. It was stopped
once, 22 minutes in, when the memory that the machine had free fell under
2.5 GB, and restarted from the global routing result. The run time counts the
restarted routing only. The worst setup path at WC starts at the table's head
register and runs through the match of a progress ID against the entries, the
add and compare of the new read front and the move down into a read front
(``rd_front_q``). The worst hold path at WC runs from the delayed FMA read
count (``fixed_count``) into the registered write count.

``lsu_rd_req`` was laid out twice on this version, at 23%. The first run
routed without a violation after five passes (9,960, 1,463, 740, 24 and 0)
and met setup at both corners (+118.4 ps at WC, +872.9 ps at BC) and hold at
WC (+19.0 ps), but failed hold at BC on 46 address and data pins of the plan
RAM macros (``u_plan``), by −27.9 ps at worst and −722.8 ps in all. The worst
of these paths runs from a flip-flop of the address generator's output
(``u_ag.out_o``) without a gate into a write data pin. That run had 42,404
cells after layout, with 2,569 hold buffers from clock tree synthesis and 9
from global routing, and took 74.6 minutes, 51 of them in detailed routing
at up to 16.7 GB. The second run, with the hold margin of 50 ps described
above, placed 4,085 hold buffers after clock tree synthesis and 176 after
global routing, and its router needed five passes (9,788, 1,507, 864, 15 and
0). Its detailed routing peaked at 16.7 GB and was stopped for 21 minutes
while that of ``sb`` ran, which its run time includes. The worst setup path
ends at the output ``xlat.ready`` in the first run and at ``addr_ready_o``,
from ``u_ag.out_o`` through the ready logic, in the second. On older
RTL (29,093 cells) the block stopped in pin placement at 40%, and at 24% it
was ended by the out-of-memory killer at 14.3 GB in the second pass of
detailed routing while a CI run shared the machine.

``lsu_rd_row`` (32,620 cells after synthesis, 5,099 of them flip-flops) was
laid out at 18% for its 6,198 port bits and passed on its first complete run
of this version. Its clock tree step placed 7,367 hold buffers and the repair
after global routing 4 more. The router needed seven passes (10,233, 1,686,
991, 41, 1, 1 and 0 violations), which took 45 minutes on three threads at
up to 18.2 GB, with nothing else heavy on the machine. After global routing
the worst setup slack at WC was +0.3 ps, on a path through the block from the
instruction index of the emit queue's head (``emit.head.tab``) through the
segment buffer's group match to ``emit.ready``. That path passes nine hold
buffers (343 ps) that the hold repair placed for the flip-flops on the same
nets. After detailed routing the worst setup path at WC runs from the same
input into a byte-enable register of the row write stage (``e2_be_q``), at
+12.9 ps. Two earlier starts on this RTL were stopped in detailed routing by
low free memory beside the routing of ``lsu_rd_req``.

``v0_bcast`` is a pin-limited block (1,180 input and 295 output bits) whose 294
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
straight from the lanes' v0 flip-flops (the registered ``v0_wr`` of each lane's
v0 copy), and taking the register out of the broadcast would only move the
same port, gate and flip-flop paths into the lanes and the LSU.

The other blocks have not passed:

- ``lsu_rd_pick`` (12,717 cells after synthesis) was laid out once at 40%. Its
  global routing ended with congestion (GRT-0116), two overflowing M4 edges
  after 30 extra iterations at 77% of the routing resources in use, 24
  minutes into the run. After clock tree synthesis (the flow's metrics, WC)
  it had 14,658 cells, a worst setup slack of +344.0 ps and hold slack of
  +153.5 ps. A second run at 30% has not been started, because the layout
  runs were stopped after ``lsu_rd_asm`` to give the machine to ``make coverage``.
- ``perm_cmp`` was started once in an earlier run and stopped 10 minutes later,
  still in the technology mapping of its synthesis, when the memory that the
  machine had free fell under 3 GB. It has no cell count yet.
- ``lsu_wr`` went through the synthesis step of ``make pnr-lsu_wr`` on this
  version in 37 minutes at up to 6.0 GB and came out at 112,309 cells, 12,437
  of them flip-flops, with 3 fakeregfile macros. That is nearly three times
  the limit, so the run was stopped in its floorplan, and the write pipe is now
  configured as children placed in ``lsu``. Their synthesis steps gave
  22,225 cells for the row reader (``lsu_wr_rows``), 12,442 for the store
  address generator (``lsu_wr_ag``) and 11,148 for the beat stage
  (``lsu_wr_beat``). The store interleave came to 47,238 cells as one block
  (30 min, 4.5 GB), so its banks are now split by stream row into two blocks.
  Their synthesis steps gave 29,416 cells for the lower half with the bank
  control (``lsu_wr_seglow``, 9 min, 1.2 GB) and 21,363 for the upper half
  (``lsu_wr_seghigh``, 7 min, 1.2 GB), 2,154 and 2,064 of them flip-flops.
  None of the five has been laid out. An earlier start of the same
  synthesis was stopped by low free memory beside the detailed routing of
  ``lsu_rd_row``.
  ``perm_plan``, ``perm_pass`` and ``red_fsum`` were synthesized only, in an
  earlier run. These counts come from the synthesis step of
  ``make pnr-<block>``. Before the read pipe was split into its stages, the
  flow's synthesis of trial blocks counted 10,155 cells for its address
  generator (``ev_lsu_ag``), 14,167 for its instruction table (``ev_lsu_itab``)
  and 56,909 for the segment buffer with its read-out network
  (``ev_lsu_segbuf``). The read-out network that shifted the bank and then
  chose each output byte among 32 positions came to 31,609 cells in
  ``lsu_rd_pick``, and the present one, which takes each output byte straight
  from its source bytes, to 12,717.
- ``perm_mwr`` has not been laid out, and ``perm_plan``,
  ``perm_pass`` and ``red_fsum`` have not gone past their synthesis. ``make
  synth`` (before placement, about 7% below the flow's own count on
  ``ev_cmt``) counts 30,537 cells for ``ev_lsu_wr`` before the store
  interleave.
- The flow's synthesis of the whole of ``ev_seq`` was ended by the
  out-of-memory killer at 11.7 GB in an earlier run. The ``seq`` block leaves
  out the instruction queue but still holds the decoder, and its synthesis
  was not tried again. The parents ``seq``, ``vrf``, ``lane``, ``perm``, ``red`` and
  ``lsu`` have not been laid out, because they need their children's
  abstracts first.

The top level's own logic (the status outputs, the AND of the lanes' ready
signals and the valid gating of the shared ports, the pick of the micro-op
ready and the divide issue and write agreement) is in no block, and only
``make synth`` times it. The ``lane`` block is lane 0. Lanes 1 to 3 differ
from it only in what their ``LANE`` parameter selects (the operand exchange's
source words and the slots of the lane's mask bits) and are not laid out.

Traces from Spike
-----------------

The RVV test programs of ``dv/tests/cases`` are replayed from traces of Spike,
the RISC-V ISA simulator, version 0.0.5.dev20 of the Python package ``spike``,
whose wheel carries the Spike executable and ``libriscv.so``. ``make traces``
installs that package, ``gcc-riscv64-unknown-elf`` and
``device-tree-compiler`` (Spike calls ``dtc`` when it starts), builds every
program bare-metal and runs it on Spike. The traces are committed with their
generator, ``dv/tests/gen_traces.py``, so CI neither installs nor runs Spike.
``make traces`` writes every committed trace again byte for byte with
``gcc-riscv64-unknown-elf`` 14.2.0 (Debian 14.2.0+19) and its binutils 2.44,
whose objdump gives the disassembly in each line's comment. On a machine with
none of these tools it installs them and takes about 15 s. Debian's version is
not pinned. A later compiler or binutils can change the traces, which ``git
diff`` shows after ``make traces``.

Each program is linked by ``dv/tests/cases/ev_test.ld`` at 0x10000 behind the
start-up file ``ev_start.S``. The start-up runs in machine mode. It clears every
integer and FP register, sets mstatus.FS and mstatus.VS, installs a trap
handler and jumps to the program, which ends by writing 1 to ``tohost``. Spike
is run as::

    spike --isa=rv64gcv_zvl512b_zve64d_zvfh_zicclsm -m0x10000:0x100000 \
      --log-commits <program>

``zvl512b`` gives VLEN 512, ``zve64d`` ELEN 64 and ``zvfh`` the FP16 vector
instructions. ``zicclsm`` makes Spike access a misaligned element, as the
interface specification requires of the design, where it would otherwise raise
an address-misaligned exception. The start-up reads vlenb, and the generator
stops unless the log shows 64 there. It also stops on any vector register in
the log that is not 64 bytes wide.

The generator follows every commit of the log, so it knows the integer, FP and
vector registers and the CSRs fflags, frm, vxsat, vxrm, vl, vtype and vstart
before each instruction. For each vector instruction of the program it writes
the operands from that state, the response value, every vector register that
Spike wrote (whole, also when its value did not change) and every stored byte.
The comment gives fflags and vxsat before and after the instruction. An
unparsed log field, a store outside the program's output buffer, an
unexpected trap or a log that ends before the program's exit stops it.

Spike raises an illegal-instruction exception on every vector arithmetic
instruction issued with a nonzero vstart. RVV 1.0 permits this (section "Vector
Start Index CSR vstart"), and the interface specification has the design run
them. The trap handler skips such an instruction and clears vstart, and the
generator writes its line without expectations and with "not run on Spike" in
the comment, so the design is checked there by the reference model alone. The
destination registers of a skipped instruction hold a different value on
Spike from then on, so the generator stops if a later instruction writes part
of one before the whole register is written again. The divide of
``fp_cvt_div`` was moved to the end of its program for that reason. These six
instructions are skipped, and every program runs on Spike:

============== =========================================== ======
trace          instruction                                 vstart
============== =========================================== ======
``fp_cvt_div`` ``vfdiv.vv v24, v16, v8`` (SEW 64)          3
``int_fixed``  ``vadd.vv v24, v16, v8`` (SEW 64, LMUL 8)   5
``int_fixed``  ``vmsltu.vv v2, v16, v8, v0.t``             3
``int_fixed``  ``vsmul.vv v3, v16, v8`` (SEW 8)            2
``perm_mask``  ``vslidedown.vi v24, v16, 2``               4
``perm_mask``  ``vmand.mm v2, v1, v0``                     7
============== =========================================== ======

The trace replay (``dv/tb/ev_trace_replay.svh``) issues every line in step
mode. For each register of a line it compares the model's register with Spike's
and then the design's, read back by a register dump. A stored byte is compared
in the model's memory and on the bus, and the response value of the design and
of the model with Spike's. After each arithmetic instruction the replay waits
for ``drained_o`` and compares the fflags and vxsat that the design raised for
that instruction, and those that the model raised, with Spike's before and
after it. A raised flag must be set after, a flag that rises on Spike must have
been raised, and where the flags were clear before, the two must be equal.
``fp_cvt_div`` and ``reductions`` clear fflags before every FP instruction, and
``int_fixed`` clears vxsat around every saturating instruction, so their flags
are compared exactly. A difference between Spike and the model fails the test
with both values, as does a difference between Spike and the design.

On the Spike traces ``make -f dv/tests/traces.mk model-traces`` passes every
trace, and the 13 trace tests of ``dv/tests/top.list`` and
``dv/tests/top_long.list`` pass on the testbench of this version. Copies of a
trace with one fflags value, one vxsat value, one register byte or one stored
byte changed fail, in the model replay and in the top-level
replay, with the values of both sides.

Spike against QEMU
~~~~~~~~~~~~~~~~~~

The traces were taken from QEMU user mode (``qemu-user`` 10.0) before. When the
flow moved to Spike, every new trace was compared once, outside CI, with the
QEMU trace of the same program by ``dv/tests/trace_diff.py``. It pairs the
instructions by their words, moves data addresses by the distance between the
two data sections, and compares operands, response values, the whole register
state after each instruction, stored bytes and fflags (the QEMU traces held no
vxsat). Over the 2,512 instructions of the ten programs, no value, fflags or vl
differed. The differences were traps, and RVV 1.0 allows either answer in each:

* The six instructions above. QEMU ran them from vstart, and Spike refused
  them. The design and the model run them, as the interface specification
  requires, so nothing was changed. In ``fp_cvt_div`` the moved divide also
  shows as a reordering, and the instruction behind its old place differs in
  the fflags that QEMU's divide had raised.
* ``mem_segidx``: ``vluxei8.v v4, (s1), v30`` at SEW 64 with byte offsets such
  as 3 and 17. QEMU accessed the misaligned elements, and Spike without
  ``zicclsm`` raised an address-misaligned exception (RVV 1.0 section "Vector
  Memory Alignment Constraints"). The design and the model access them, as the
  interface specification requires, so the flow runs Spike with ``zicclsm``.

QEMU is no longer part of the trace flow.

Trace format
------------

A trace is a text file with one line per vector instruction, produced from an
RVV program run on Spike. Fields are separated by spaces or tabs, numbers
are hexadecimal with or without ``0x``, and ``#`` starts a comment. Blank lines
and comments are skipped. Two kinds of set-up line may appear before the
instructions:

* ``map <va> <pa>`` maps the 4 KiB page of va to that of pa,
* ``mem <va> <bytes>`` preloads memory, bytes as hex digits with the lowest
  address first; the pages are mapped one to one if no ``map`` names them.

An instruction line starts with the instruction word, rs1, rs2, frm and vxrm,
followed by any number of expectations:

* ``x=<value>`` the response value (the new vl of vset*, the old CSR value, the
  scalar result of ``vmv.x.s``, ``vfmv.f.s``, ``vcpop.m`` and ``vfirst.m``),
* ``v<n>=<hex>`` the whole register vn after the instruction, VLEN/4 hex digits
  with the most significant byte first,
* ``m<va>=<bytes>`` bytes in memory after the instruction, lowest address first.

For example::

    # vsetvli x5, x10, e64, m1 with a0 = 4
    0x0185f2d7 0x4 0x0 0 0 x=4
    0x0205f407 0x80001000 0x0 0 0 v8=0000...3ff0000000000000

The comment of a generated line ends with ``vxsat <before> to <after>, fflags
<before> to <after>`` (fflags in hex), and the replay compares the flags where
it finds them. A line whose comment says ``not run on Spike`` has no
expectations and no flags.

An unknown field is an error, so a trace is never read in part. The replay runs
in step mode. The reference model checks every response as well, so a trace
only has to list the writes it wants checked. Every instruction of a trace is
legal, so an illegal answer is an error, reported with its line and the
mnemonic from the trace comment, and listed again at the end of the run. When
the model predicts the illegal answer too, the unit does not execute the
instruction, and the trace cannot pass until it does.
