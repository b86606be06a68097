Design review
=============

The architecture plan was reviewed before any RTL was written, by working
concrete cases through it. A second review of the plan later added cases R13 to
R18, and a review of the lane units, the permutation unit and the segment
accesses added R19 and R20. A review of the reduction unit's scoreboard windows,
the indexed accesses and the credits of the compare mask rows, worked from the
specification alone, added R21 to R29. A review of the planned unit-stride segment
accesses in 64-byte bursts through a segment buffer, worked from the
specification alone, added R30 to R37, of which R30 and R33 changed that plan.
The burst path is built for segment loads. Segment stores still move one field
per transfer, so the store cases of R33 and R34 and of their tests are ahead of
the design. Rows R1 to R20 changed the plan or the
design. Of the later rows, those whose fix reads "none" record a case that was
worked through and found to be handled by the specification as written, so
they name the rule that handles it and the test that keeps it. Each row is
covered by the named top-level test (``make test``, ``dv/tests/top.list``) or
run. The status of each test is in the README's known issues. The tests named
by R21 to R29 and ``rev_pending_value`` (R20) pass on the design.
``random_review_memwait`` once failed with store bytes that the model did not
expect. The fault was in the reference model, which gave the unmasked ``vmadc``
and ``vmsbc`` a carry or borrow in from v0. Row R53 records a failure of
``seg_reset`` that was also traced to the reference model.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Responses were tied to completion, so in the loop vle64, vfmacc.vf,
       vse64 at SEW 64 and LMUL 8 the vfmacc could not start before the load
       finished, about 82 cycles per iteration.
     - critical
     - Responses are decoupled from completion. Memory instructions are
       answered once their pages are checked, within three cycles for a
       unit-stride hit.
     - ``fma_loop_64``, ``answer_latency``
   * - R2
     - vset* and CSR writes finished at entry were not undone when younger
       instructions were discarded after a fault, so a resumed load ran with the
       wrong vtype.
     - critical
     - Entry closes behind an unanswered memory instruction and after an
       illegal instruction. Nothing is ever discarded.
     - ``trap_holdoff``
   * - R3
     - An illegal instruction behind a long instruction did not stop younger
       instructions from writing registers.
     - critical
     - As R2.
     - ``illegal_behind_long``
   * - R4
     - vstart was cleared at completion, so an instruction entering behind a
       resumed load recorded the load's vstart and skipped elements.
     - critical
     - vstart returns to zero when an instruction records it at entry.
     - ``resume_vstart``
   * - R5
     - A load wrote bytes of the faulting element when the element straddled
       a page whose translation failed after the first burst returned.
     - critical
     - Every page is checked before data moves. Row assembly and WSTRB stop
       below the faulting element.
     - ``straddle``, ``mem_faults``
   * - R6
     - Unit-stride stores had no rotate, so a store to a base that is not
       32-byte aligned wrote to the aligned address.
     - major
     - The write pipe has its own rotate with a one-row carry and per-beat
       WSTRB.
     - ``offsets``
   * - R7
     - A flag update from an older instruction could land after the core
       cleared fflags.
     - major
     - The core waits for ``drained_o`` before it reads or writes fflags,
       fcsr, vxsat or vcsr.
     - ``flags``
   * - R8
     - A reset of the VPU alone left AXI bursts half done.
     - major
     - The VPU reset is asserted only together with the core, MMU and
       interconnect.
     - ``reset``
   * - R9
     - The FMA's fourth stage (wide add, sign select and full shift) did not
       fit the clock.
     - critical
     - The adder starts in stage 3 and the correction moves to stage 5. The
       split is set from a slow-corner synthesis.
     - ``make -f syn/fma/fma.mk`` timing run
   * - R10
     - One in-order address stage for reads and writes gave about 80% of the
       FMA-loop target.
     - major
     - Page checker, read pipe and write pipe each work in program order,
       ordered by byte-range checks.
     - ``fma_loop_64``
   * - R11
     - The gather budget assumed micro-TLB hits for random indices over a
       large table.
     - major
     - The gather figure is stated for a 64 KiB table in 4 KiB pages.
     - not built yet (indexed accesses)
   * - R12
     - Two-beat bursts on a 16-byte aligned access move 18 beats for 16.
     - major
     - An end block touched in one beat gets a single-beat burst.
     - ``fma_loop_16``
   * - R13
     - A masked load whose inactive elements lie on an unmapped page was
       answered with a page fault, although inactive elements never fault.
     - major
     - A masked access whose check finds a fault waits until v0 is final and
       then ignores faults of inactive elements. Pages touched only by
       inactive elements are never accessed.
     - ``masked_unmapped``
   * - R14
     - The core could run a scalar load to an address of a vector store that
       was answered but had not yet written memory.
     - major
     - ``mem_busy_o`` shows outstanding vector accesses. The core holds
       scalar accesses while it is high and finishes older scalar stores
       before sending a vector memory instruction.
     - ``mem_busy``
   * - R15
     - The instruction after a faulting one could be accepted in the cycle
       after the fault response, and then cleared vstart.
     - critical
     - After an illegal or fault response entry stays closed until the core
       pulses ``issue_trap_taken_i``. The core may withdraw its pending
       instruction meanwhile.
     - ``trap_holdoff``
   * - R16
     - A narrow single-beat transfer of a misaligned element inside a beat
       moved only part of the element under AXI's size rules.
     - major
     - Every transfer uses AxSIZE of 32 bytes with the address aligned to the
       beat, and the slave model corrupts bytes outside the transfer.
     - ``strided_in_beat``
   * - R17
     - Byte-range ordering on virtual addresses missed a load and a store
       through two virtual pages of one physical page.
     - major
     - Ordering is checked on physical addresses, and on page offsets while
       physical pages are unknown.
     - ``mem_overlap``
   * - R18
     - A store answered no-fault could fault later, because its pages were
       translated again after the micro-TLB evicted them.
     - major
     - The checker keeps every translation of an instruction for its pipe,
       up to 512 pages, and the pipes never translate again.
     - ``stale_translation``
   * - R19
     - Three compares at LMUL 1 behind a masked vfmacc at LMUL 8 that holds
       v0: the first compare writes v0, so its mask row waits in the mask
       assembly queue, the second fills the two-row queue and the third row
       is dropped. Its destination is never written and the unit hangs once
       the IDs run out.
     - critical
     - The lane sequencer starts a compare only when both rows of its mask
       destination may be written. Port starvation alone can still fill the
       queue (see the README's known issues).
     - ``mask_blocked``
   * - R20
     - A pending ``vmv.x.s`` behind a long vfdiv fills the four-entry
       response queue after three younger instructions, so entry closes and
       the no-fault answer of a younger load waits for the value, against the
       three-cycle answer of the specification.
     - minor
     - The specification now states the queue depth and that answers wait
       behind a pending value.
     - ``rev_pending_value`` (the three younger instructions are accepted
       before the value, the fourth after it, every younger answer leaves
       after it)
   * - R21
     - A reduction at LMUL 8 reads a ``vs2`` group that an older ``vfdiv`` is
       still writing, and a ``vfmacc`` right behind it rewrites ``vs2``. The
       reduction does not read its rows in order, so a release row by row, as
       the lane units give, would let the ``vfmacc`` overwrite a row that is
       still to be read (WAR). The same holds for ``vs1`` and for v0 when a
       younger compare rewrites the mask.
     - critical
     - none. The reduction holds ``vs2``, ``vs1`` and v0 until it has read
       every source row and releases them together (specification,
       Reductions, Timing and windows), and it reads ``vs2`` only as the
       ``vfdiv`` releases its rows.
     - ``rev_red_window``, ``random_review_b2b``
   * - R22
     - The same reduction writes ``vd`` on the first register of ``vs2``, inside
       ``vs2`` or on v0 under the mask, and the next instruction takes ``vd``
       as its ``vs1`` while a ``vs1r.v`` stores it. Element 0 is written only at
       the end, so a reader released before that reads the old value, and with
       vl of 0 nothing is ever written.
     - critical
     - none. ``vd`` is released as a whole register once element 0 is
       written, or at completion when vl is 0, and every source row is read
       before that write, so an overlap with ``vs2`` or v0 reads the old values.
     - ``rev_red_window``
   * - R23
     - A load into ``vs2`` faults at element 40 and the trap handler resumes it
       from vstart 40, with the reduction right behind. A reduction with vstart
       above 0 is illegal, so the resumed load must leave vstart at 0.
     - major
     - none. vstart returns to zero once an instruction is accepted (R4), so
       the reduction is legal and reads all 64 elements after the load.
     - ``rev_red_window``
   * - R24
     - A reset while an ordered sum at LMUL 8 holds ``vs2`` against a younger
       ``vfmacc``. A window left over from before the reset would hold the first
       writer of ``vs2`` after it forever.
     - major
     - none. After reset all queues are empty, and nothing is in flight. The
       first instruction after reset is taken in its first cycle.
     - ``rev_red_reset``
   * - R25
     - An indexed access whose index group an older ``vdivu`` is still writing,
       with a ``vadd`` that rewrites the index group right behind it and a
       ``vfmacc`` that rewrites the store data. The page checker reads the index
       rows after dispatch, and the pipes move the data later, so the younger
       writers must wait for both (WAR), and the checker must wait for the
       divide (RAW).
     - critical
     - none. The answer comes after every older writer of the index rows has
       written them and every element has been checked, and entry stays closed
       until the answer (specification, Memory instructions and Issue port),
       so a younger writer of the index enters only after the check. The data
       group is a source under the scoreboard like that of any store.
     - ``rev_idx_window``, ``idx_index_hazard``
   * - R26
     - The same rules close the issue port for as long as the older writer of
       an index group takes. A ``vdivu`` at SEW 64 and LMUL 8 (16 elements per
       lane at 38 cycles each, about 600 cycles) in front of a gather keeps
       every younger instruction out, also those of idle units.
     - minor
     - none, a throughput limit of the specification as written. The test
       prints the answer time of a gather behind a ``vdivu`` at LMUL 4.
     - ``rev_idx_window`` (answer time printed, no figure is specified)
   * - R27
     - A gather whose data group is its own index group (equal widths) or
       starts at its lowest register (SEW 32 data, index EEW 64), as RVV
       allows. The gather writes rows that hold indices it has still to use.
     - major
     - none. Every index row is read and checked before the answer and
       before the first data row is written.
     - ``rev_idx_window``
   * - R28
     - Every kind of indexed access faults at element k, and the handler makes
       a new index group with a ``vdivu`` and resumes from vstart k. Elements
       below k must stay as the first run left them, and the resumed run must
       read the new index rows.
     - major
     - none. The fault rules of the specification (R5) and the index hazard
       of R25 together give the result.
     - ``rev_idx_window``, ``idx_faults``
   * - R29
     - Compares at LMUL 1 and 1/2 back to back into v0 (masked, and ``vmadc``
       with v0 as carry in) and into v1 to v3, with masked FMAs that read v0
       between them, while loads hold the VRF write port under AXI and response
       backpressure. A compare whose mask row cannot enter the two-row queue
       must not issue, or its row is lost as in R19.
     - critical
     - none. The credits of R19 hold a compare step until the queue has a free
       entry, so the compares only wait. No figure is specified for the rate of
       short compares (two per round trip through the lane pipeline), and the
       test prints it.
     - ``rev_compare_rate`` (rate printed), ``mask_blocked``
   * - R30
     - Twelve ``vlseg2e8.v`` at SEW 8 and LMUL 4 (256 segments, 512 bytes
       each) back to back. The page checker walks a segment access one
       segment per step, and entry stays closed until the answer, so each
       access holds the port for about 256 cycles and the stream moves at
       most 2 bytes per cycle. At EEW 8 the bound is nf bytes per cycle, below
       the 16 of the segment rate target at every nf.
     - major
     - The checker checks a unit-stride segment access in one step like a
       unit-stride access, with segments as its elements, and finds the
       segment of a faulting byte by a multiply with a reciprocal of nf+1.
       Strided and indexed segment accesses are still walked one segment per
       step.
     - ``seg_rate`` (rate and answer time printed)
   * - R31
     - ``vlseg2e32.v v8, (a0), v0.t`` at LMUL 1 with ``a0`` 64 bytes below an
       unmapped page and v0 = 0x00FF, so segments 8 to 15 are inactive and
       lie on that page. The range rule (every beat with a byte of the range
       from vstart to evl is transferred) reads the unmapped page, against the
       rule that a page only inactive elements touch is never accessed, and
       reads inactive segments, against the rule that inactive elements never
       access memory.
     - minor
     - open. The specification should exempt the beats of pages that only
       inactive segments touch, as the ``no_access`` translations of the
       checker do, and allow the reads of inactive bytes that share a beat
       with active ones.
     - ``masked_unmapped_segidx``
   * - R32
     - ``vlseg2e64.v v8`` at LMUL 4 behind a ``vfmacc`` at LMUL 8 that keeps
       the lanes writing, with ``vfmacc.vf v16, f, v8`` chained on field 0.
       Write progress ``g+1`` is reported once group ``g`` is read out of the
       segment buffer, but its field rows then wait in the write queue and
       can be held by lane reservations. The consumer may read row ``g`` of
       v8 before it is written.
     - critical
     - Progress ``g+1`` is reported when row ``g`` of field 0 is written to
       the register file, in the cycle after its write, and not when the
       group is read out of the segment buffer.
     - ``seg_overlap_b2b``
   * - R33
     - ``vsseg3e16.v v16, (a0)`` whose segment 10 straddles into an unmapped
       page, so the range ends at segment 10, and the same store resumed from
       vstart 10. The write pipe sent a stream row with the row's active-byte
       mask, described by v0 alone. Without vstart and the limit in that mask,
       the bytes of segment 10 below the page, and on resume those of segments
       0 to 9, go out with WSTRB on.
     - critical
     - The byte enables of a store stream row are off for inactive segments,
       below vstart and at and above the limit, and only the stream rows
       inside the range leave the store segment buffer.
     - ``seg_fault_page``, ``seg_resume_mu``
   * - R34
     - Reset while a ``vsseg8e64`` write burst is stopped after its first beat
       and a ``vlseg8e64`` has reads in flight, so the segment buffers hold a
       closed bank. A bank left closed after reset would write rows of the old
       load into the destination of the first segment load after reset.
     - major
     - none. After reset every queue is empty (specification, Clock and
       reset), the segment buffers included, and the first access after reset
       is taken in its first cycle.
     - ``seg_reset``
   * - R35
     - ``vlseg4e16ff.v`` trimmed at segment 9, which starts 4 bytes below an
       unmapped page, so segments 8 and 9 share a 64-byte block. The block is
       read, and no field of segment 9 may be written.
     - major
     - none. The range ends at the trimming segment, and the load side masks
       every field row by the limit.
     - ``seg_ff_burst``
   * - R36
     - ``vlseg4e32.v v8`` and ``vlseg3e32.v v10`` back to back (WAW on v10 and
       v11), a ``vfmacc`` reading field 1, a ``vsseg2e32.v v11`` and a
       ``vlseg2e32.v v11`` right behind it (WAR). The loads write their field
       rows out of row order.
     - major
     - none. Every row write is gated on ``dst_lim`` by its own row, and a
       segment load reports progress only for field 0 before it closes, so
       the younger writers and readers of the other fields wait.
     - ``seg_overlap_b2b``
   * - R37
     - Segment accesses at nf 2 to 8 whose base is 1, 31, 33 or 63 bytes into a
       block, or 100 bytes below a page boundary, with vl below VLMAX.
     - minor
     - none. The stream rows of the range are walked as for ``vle8``, so the
       bursts, rotate and page pops are those of a misaligned unit-stride
       access.
     - ``seg_misaligned``, ``seg_rate`` (byte counts at the port)
   * - R53
     - Reset while ``vlseg8e64.v v16`` and ``vlseg2e64.v v8`` have reads in
       flight, and the reset cuts off the second before it writes v8. After
       the reset ``vsseg8e64.v v8`` stores v8 and ``vlseg3e8.v v24`` loads
       bytes of that range back. The model expected v24 to hold the v8 data
       of the cut-off load, which the design never wrote.
     - minor
     - none in the design. Register contents are undefined after reset
       (specification, Clock and reset), so the stored bytes and the loaded
       v24 bytes are undefined as well. The reference model now takes a load
       of bytes stored from unknown registers as unknown, and the segment
       buffer's checker asserts that a reset empties the buffer.
     - ``seg_reset``
