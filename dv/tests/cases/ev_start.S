# Machine-mode start-up of the RVV test programs on Spike

  .equ MSTATUS_FS_INITIAL, 1 << 13
  .equ MSTATUS_VS_INITIAL, 1 << 9

  .option norelax
  .section .text.init, "ax", @progbits
  .globl _start
_start:
# every scalar register starts at zero, so that the traced operands do not depend on the boot ROM
  .irp reg, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  li x\reg, 0
  .endr
  la t0, trap
  csrw mtvec, t0
  la t0, trap_save
  csrw mscratch, t0
  li t0, MSTATUS_FS_INITIAL | MSTATUS_VS_INITIAL
  csrs mstatus, t0
  csrwi fcsr, 0
  .irp reg, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31
  fmv.d.x f\reg, zero
  .endr

# The trace generator reads t0 here and stops unless it is 64 (VLEN 512)
  .globl vlenb_check
vlenb_check:
  csrr t0, vlenb
  li t0, 0
  j test_main

  .globl test_pass
test_pass:
  li t0, 1
  la t1, tohost
  sd t0, 0(t1)
1:
  j 1b

# Spike may refuse a vector arithmetic instruction when vstart is not zero, as RVV 1.0
# allows. We skip such an instruction here, with vstart cleared as if it had run, and the
# trace generator marks it. Any other trap ends the run with exit code 64 + mcause.
  .equ CAUSE_ILLEGAL, 2
  .balign 4
  .globl trap
trap:
  csrrw sp, mscratch, sp
  sd t0, 0(sp)
  sd t1, 8(sp)
  csrr t0, mcause
  li t1, CAUSE_ILLEGAL
  bne t0, t1, trap_exit
  csrr t1, vstart
  beqz t1, trap_exit
  csrw vstart, zero
  .globl trap_mepc
trap_mepc:
  csrr t1, mepc
  addi t1, t1, 4
  csrw mepc, t1
  ld t0, 0(sp)
  ld t1, 8(sp)
  csrrw sp, mscratch, sp
  mret

trap_exit:
  andi t0, t0, 63
  addi t0, t0, 64
  slli t0, t0, 1
  ori t0, t0, 1
  la t1, tohost
  sd t0, 0(t1)
2:
  j 2b

# Spike's host interface, and the registers the trap handler saves
  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0
  .balign 64
trap_save:
  .dword 0, 0
