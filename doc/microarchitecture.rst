Microarchitecture
=================

This page describes how the units of Eichstatt-VPU work together: the data
layout, the transfers between units and the rules each unit keeps. What is seen
at the ports of ``ev_top`` is specified in the interface specification
(``interface.rst``). Types, widths and encodings named here are defined in
``ev_pkg``, and each transfer is a SystemVerilog interface in ``rtl/if``.

Data layout
-----------

We keep the architectural byte order of every register. Bytes 0 to 63 of a
register form eight 64-bit words, and word ``w`` lives in lane ``w mod 4``.
A row is one word in every lane (256 bits, one AXI beat), so a register has two
rows. Rows are numbered absolutely from 0 to 63: register ``r`` holds rows
``2r`` and ``2r+1``. Row ``2r + h`` is held in bank ``h`` of every lane, so
consecutive rows alternate banks.

Element ``e`` of an operand at SEW ``s`` bytes starts at group byte ``e*s``. It
sits in group row ``(e*s) / 32``, lane ``((e*s) / 8) mod 4``, and slot
``e mod (8/s)`` of that lane word. A row therefore holds the contiguous
elements ``[r*32/s, (r+1)*32/s)`` of the group, and lane ``l`` of row ``r``
holds elements ``(4r + l)*(8/s) + k`` for slot ``k``.

Instruction flow
----------------

``ev_seq`` decodes one instruction per cycle at entry. Legal vector
instructions are written into the 16-entry instruction queue together with the
vtype, vl and vstart they recorded, and vstart returns to zero. vset* and CSR
accesses finish at entry. Every instruction pushes one record into the response
queue of ``ev_cmt`` at entry (``ev_resp_if``). A memory instruction also goes
to the page checker in ``ev_lsu`` at entry (``ev_mem_if`` ``chk``) and its record
is marked ``mem``; entry stays closed until the checker answers on ``ev_ans_if``.
The answer fills in the pending record and, for a fault or trim, updates vstart
or vl at entry. After an illegal instruction or a fault answer, entry stays
closed until ``issue_trap_taken_i`` is seen.

The dispatcher takes the queue head, allocates the next of 16 IDs in circular
order, registers the instruction with ``ev_sb`` (``alloc_*``) and pushes it into
the four-deep queue of its unit. IDs are freed in the same circular order by
``ev_cmt``, so ID age follows from the distance to the oldest live ID.

Every lane unit is fed by a micro-op sequencer in ``ev_seq``. It sends one
``lane_uop_t`` per destination row, in row order, to all four lanes at once,
and only when ``ev_sb`` allows every row the micro-op reads and writes. Loads
and stores go as whole instructions (``mem_instr_t`` with their ID) to the read
and write pipes of ``ev_lsu``, which step through the rows themselves and check
``ev_sb`` row by row.

Lane micro-ops
--------------

A lane micro-op covers destination row ``vd_row`` of instruction ``id``. Its
``sew`` is the SEW of vtype, so for a widening micro-op the destination
elements are ``2*sew`` wide. The
``step`` field is the row index inside the destination group, which gives the
element numbers of the row (see the data layout). Source rows are absolute:
``vs1_row``, ``vs2_row`` and, for the multiply-add forms, ``vd_row`` as a
source. For a widening micro-op the narrow sources come from half
``src_half`` of their row, where ``vs*_row = base + step/2`` and
``src_half = step mod 2``. A ``vs2_wide`` micro-op (``.wv``/``.wf`` forms) reads
vs2 as a full-width row. ``use_scalar`` replaces vs1 by ``scalar``, which
``ev_seq`` has already NaN-box checked (the canonical NaN replaces an
improperly boxed value) and replicated over the element slots. For a widening
operation the narrow scalar sits in the low half of every wide slot, which is
the layout the FMA takes for a narrow operand.

Element ``e`` of the micro-op is active when ``vstart <= e < vl`` and, if
``vm`` is low, bit ``e`` of v0 is set. Only active elements are written and
only their flags are kept. Inactive and tail elements are left undisturbed,
which the agnostic policies allow.

Sequencers emit every row of the destination group, also rows that hold no
active element, so every instruction reports progress up to its last row.

Scoreboard
----------

``ev_sb`` keeps, for every live ID, the absolute destination range and up to
four source ranges (``SRC_VS1``, ``SRC_VS2``, ``SRC_VD`` for vd read as a
source or the store data vs3, and ``SRC_V0`` for the mask) with their rate:

============ ==============================================================
rate         step ``i`` reads
============ ==============================================================
RATE_SAME    row ``base + i``
RATE_HALF    row ``base + i/2`` (narrow source of a widening operation)
RATE_DOUBLE  rows ``base + 2i`` and ``base + 2i + 1`` (wide source of a
             narrowing operation)
RATE_WHOLE   every row before step 0; released only when the ID is freed
============ ==============================================================

Units report progress per ID on ``ev_prog_if``: ``rd_count`` steps have read
all their sources and ``wr_count`` destination rows are written. Counts only
grow, and a unit that leaves row order reports a conservative count. Every
unit reports ``wr_count`` equal to the destination row count and ``rd_count``
equal to the step count before it reports the instruction done.

Each cycle ``ev_sb`` registers, for every live ID, the limits ``src_lim`` per
source slot and ``dst_lim``. Row ``a`` of source slot ``s`` may be read when
``a < src_lim[id][s]``, and destination row ``a`` may be written when
``a < dst_lim[id]``.

* ``src_lim`` is the lowest unwritten absolute row over all older, unfinished
  writers whose destination range overlaps the source range (RAW), or
  ``NUM_ROWS`` when there is none.
* ``dst_lim`` is the lowest unwritten row of older writers (WAW) and the lowest
  unread row of older readers (WAR) whose range overlaps the destination range.

v0 is a source like any other (``SRC_V0`` with ``RATE_WHOLE``), so a masked
instruction starts when every older writer of v0 has finished writing it, and
a younger writer of v0 waits until the masked instruction has been freed.

The limits are registered, so a consumer's first row is read at least two
cycles after its producer wrote it. That is the one-row chaining distance.
The limits of an ID that is not live read zero, and they stay zero in the
cycle after its ``alloc_valid``, so a unit can never run ahead of its own
registration.

Register file and lanes
-----------------------

Each lane holds its 64-bit word of every row in two banks of 32 x 64 bits (bank
``h`` holds rows ``2r + h``), each with three reads and one write per cycle.
Lanes run in lockstep: every lane receives the same micro-ops, LSU writes and
LSU reads, and arbitrates identically, so lane 0 reports progress and completion
for all four. A bound checker asserts that the lanes agree.

A micro-op waits in the operand collector until its bank's read ports are free.
The words it reads (vs1, vs2, vd) go to the operand exchange
(``xchg_word_o``), which registers them and shows every lane's words to every
lane (``xchg_words_i``). For a widening operation lane ``l`` of destination row
``r`` takes its narrow elements from lane ``2*(r mod 2) + l/2``, half ``l mod 2``
of that word, and places narrow slot ``k`` in the low half of wide slot ``k``.

Writes to a bank are arbitrated between the lane's own units and the shared
write port (``ev_vrf_wr_if``). Lane units have priority, because their
pipelines never stall, and the shared port waits. A shared read
(``ev_vrf_rd_if``) competes for the read ports of its bank with the collector.
Every write to rows 0 and 1 also leaves the lane on ``v0_wr``, and
``ev_v0_bcast`` broadcasts it, registered, to the v0 copy of every lane and of
the LSU.

FMA
---

``ev_fma`` computes ``(-1)^neg_prod * a * b + (-1)^neg_addend * c`` with one
rounding in the format ``in_fmt_i`` over one FP64, two FP32 or four FP16 slots
of a 64-bit word. ``in_b_one_i`` replaces b by 1.0 (additions), and
``in_mul_only_i`` drops the addend, so a product keeps its own signed zero.
A ``*_narrow`` operand holds, in the low half of each wide slot, a value of
half the width, which is converted exactly. The lane maps the operations as
follows (``f`` is the scalar of a ``.vf`` form, which takes the place of vs1):

========= ==================== ==========
operation result               a, b, c
========= ==================== ==========
vfadd     vs2 + vs1            vs2, 1, vs1
vfsub     vs2 - vs1            vs2, 1, -vs1
vfrsub    f - vs2              f, 1, -vs2
vfmul     vs2 * vs1            vs2, vs1, none
vfmacc    +(vs1*vs2) + vd      vs1, vs2, vd
vfnmacc   -(vs1*vs2) - vd      vs1, vs2, -vd with negated product
vfmsac    +(vs1*vs2) - vd      vs1, vs2, -vd
vfnmsac   -(vs1*vs2) + vd      vs1, vs2, vd with negated product
vfmadd    +(vs1*vd) + vs2      vs1, vd, vs2
vfnmadd   -(vs1*vd) - vs2      vs1, vd, -vs2 with negated product
vfmsub    +(vs1*vd) - vs2      vs1, vd, -vs2
vfnmsub   -(vs1*vd) + vs2      vs1, vd, vs2 with negated product
========= ==================== ==========

The widening forms use the same table with the narrow operands flagged. The
unit has a fixed latency of five cycles and takes one operation every cycle.

Memory path
-----------

``ev_lsu`` has a page checker, a read pipe and a write pipe, each in program
order. The checker takes each memory instruction at entry, before it has an ID,
walks every page its active elements can touch from vstart to evl, looks each
up in the 16-entry micro-TLB (asking the MMU on a miss) and finds the first
faulting element. For a masked instruction whose check finds a fault, the
checker waits until ``v0_busy`` is low, then reads its v0 copy and ignores
faults of inactive elements. For a unit-stride access whose pages hit in the micro-TLB the answer comes at
most two cycles after the ``chk`` handshake, and ``ev_cmt`` may put it on the
response port in the cycle it arrives, so the core sees it at most three
cycles after the instruction was accepted. It answers on ``ev_ans_if`` and passes to the
instruction's pipe every translation in visit order (``ev_xlat_if``) and then
the element limit (``ev_chkres_if``). The pipes never translate again, so a
store that was answered no-fault always finds its pages. A page that only
inactive elements touch is passed with ``no_access`` and is never accessed.

A micro-TLB flush request is acknowledged once no checked memory instruction
is still moving data (``ld_retire_i`` and ``st_retire_i`` count them down) and
the entries are invalid. No instruction is checked while a flush is pending.

A ``mem_instr_t`` carries the register group as follows. For a whole-register
access ``sew`` equals ``eew``, ``vlmul`` is the register count and ``nf`` the raw
field (register count minus one). For ``vlm.v`` and ``vsm.v`` ``eew`` and
``sew`` are 8, ``vlmul`` is 1 and ``evl`` is ``ceil(vl/8)``. Every other access
carries vtype's ``sew`` and ``vlmul``, so EMUL is ``eew/sew * LMUL``.

In the read pipe, R beats enter a two-entry queue, and ``r_ready`` comes from
its count alone, so no AXI output depends on the lanes. Assembled rows wait in
a four-entry queue for their write. A row write is held for a cycle when a
lane unit has reserved its bank, and the queue lets the R beats keep flowing
meanwhile. The last beat of a misaligned full-group load carries nothing for
the row above the group, so the row below it closes the instruction and the
write stage keeps one free cycle per instruction to catch up. Both pipes check
a transfer against the other pipe's older instructions by byte range. The
first and last block of a unit-stride access are checked with the access's own
first and last byte, so a misaligned load does not wait for the last bytes of
the store just before it.

A segment access carries its field count in ``nf`` and is registered with
``ev_sb`` as one group of ``(nf+1) * EMUL`` registers (one register per field
for a fractional EMUL). The checker walks it one segment per step, so a fault
anywhere in a segment stops the walk at that segment. In the pipes a segment
access is walked like a strided one, with the stride ``(nf+1) * EEW`` bytes
for the unit-stride form, and every element is followed by its fields in
turn. Each field is its own transfer (two where it crosses a beat), and its
destination row is ``field * 2 * max(EMUL, 1)`` rows above the row of the
element in the first field. This is the segment transpose. The read pipe
writes each field into its row with byte enables, so the rows of one load
are written out of order, and it reports write progress only when the
instruction closes. The write pipe's row reader reads the row of every field
of every element in the same order as the address generator, tagged with a
running field count, and the beat stage pairs each transfer with the read of
the same count and drops the reads of inactive elements. A segment store
reports read progress only when it closes.

A pipe takes the instruction from its dispatch queue, waits for its check
result and processes the elements from vstart below the limit. It pops one
translation whenever its access moves to a page other than that of the
previous translation of the instruction. It gates each row on ``ev_sb``,
reports progress and reports the instruction done. A load is done once all its
R beats are in and its rows written. A store is done once all its data rows are
read and its last beat has been formed, so its ID does not wait for the B
responses, which take a full memory round trip. The store stays in the write
pipe's table until its last B response, where it keeps ordering against younger
loads and holds ``wr_busy_o``, which ``ev_cmt`` adds to ``mem_busy_o`` and so to
``drained_o``.

Completion
----------

``ev_cmt`` sends the response records in order as they become known, marks IDs
done from ``ev_done_if`` (the lanes, the read pipe, the write pipe), ORs the
flags into a per-ID accumulator and retires done IDs in order, freeing them in
``ev_sb``. At retirement it emits the instruction's fflags and vxsat as a
sticky update.
