Design review
=============

The architecture plan was reviewed before any RTL was written, by working
concrete cases through it. A second review of the plan later added cases R13 to
R18, and a review of the lane units, the permutation unit and the segment
accesses added R19 and R20. Every finding below changed the plan or the design, and each one is
covered by the named top-level test (``make test``, ``dv/tests/top.list``) or
run. The status of each test is in the README's known issues.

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
     - none, the case is documented, not tested
