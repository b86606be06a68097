# Integer, multiply, divide and fixed-point instructions at every SEW, masked and unmasked
  .include "ev_test.inc"

# vxsat is cleared around each saturating instruction, so that the trace shows the vxsat
# of every instruction on its own
  .macro S insn:vararg
  csrwi vxsat, 0
  \insn
  csrwi vxsat, 0
  .endm

# Single-width operations at the current vtype: sources v16 and v8, destination v24
  .macro SINGLE_OPS
  vadd.vv v24, v16, v8
  vadd.vx v24, v16, a1, v0.t
  vadd.vi v24, v16, -7
  vsub.vv v24, v16, v8, v0.t
  vsub.vx v24, v16, a2
  vrsub.vx v24, v16, a3
  vrsub.vi v24, v16, 11, v0.t
  vand.vv v24, v16, v8
  vand.vx v24, v16, a1
  vand.vi v24, v16, -3, v0.t
  vor.vv v24, v16, v8, v0.t
  vor.vx v24, v16, a2
  vor.vi v24, v16, 9
  vxor.vv v24, v16, v8
  vxor.vx v24, v16, a3, v0.t
  vxor.vi v24, v16, -1
  vsll.vv v24, v16, v8
  vsll.vx v24, v16, a4, v0.t
  vsll.vi v24, v16, 31
  vsrl.vv v24, v16, v8, v0.t
  vsrl.vx v24, v16, a5
  vsrl.vi v24, v16, 3
  vsra.vv v24, v16, v8
  vsra.vx v24, v16, a4
  vsra.vi v24, v16, 17, v0.t
  vminu.vv v24, v16, v8
  vminu.vx v24, v16, a1, v0.t
  vmin.vv v24, v16, v8, v0.t
  vmin.vx v24, v16, a2
  vmaxu.vv v24, v16, v8
  vmaxu.vx v24, v16, a3
  vmax.vv v24, v16, v8
  vmax.vx v24, v16, a1, v0.t
  vmerge.vvm v24, v16, v8, v0
  vmerge.vxm v24, v16, a2, v0
  vmerge.vim v24, v16, -9, v0
  vmv.v.v v24, v8
  vmv.v.x v24, a3
  vmv.v.i v24, 13
  vadc.vvm v24, v16, v8, v0
  vadc.vxm v24, v16, a1, v0
  vadc.vim v24, v16, 5, v0
  vsbc.vvm v24, v16, v8, v0
  vsbc.vxm v24, v16, a2, v0
  vmadc.vvm v1, v16, v8, v0
  vmadc.vxm v1, v16, a1, v0
  vmadc.vim v1, v16, -2, v0
  vmadc.vv v1, v16, v8
  vmadc.vx v1, v16, a3
  vmadc.vi v1, v16, 15
  vmsbc.vvm v1, v16, v8, v0
  vmsbc.vxm v1, v16, a2, v0
  vmsbc.vv v1, v16, v8
  vmsbc.vx v1, v16, a1
  vmseq.vv v2, v16, v8
  vmseq.vx v2, v16, a1, v0.t
  vmseq.vi v2, v16, 7
  vmsne.vv v2, v16, v8, v0.t
  vmsne.vx v2, v16, a2
  vmsne.vi v2, v16, -16
  vmsltu.vv v2, v16, v8
  vmsltu.vx v2, v16, a3, v0.t
  vmslt.vv v2, v16, v8
  vmslt.vx v2, v16, a1
  vmsleu.vv v2, v16, v8, v0.t
  vmsleu.vx v2, v16, a2
  vmsleu.vi v2, v16, -5
  vmsle.vv v2, v16, v8
  vmsle.vx v2, v16, a3
  vmsle.vi v2, v16, 3, v0.t
  vmsgtu.vx v2, v16, a1
  vmsgtu.vi v2, v16, -8, v0.t
  vmsgt.vx v2, v16, a2, v0.t
  vmsgt.vi v2, v16, 0
  vmul.vv v24, v16, v8
  vmul.vx v24, v16, a1, v0.t
  vmulh.vv v24, v16, v8, v0.t
  vmulh.vx v24, v16, a2
  vmulhu.vv v24, v16, v8
  vmulhu.vx v24, v16, a3
  vmulhsu.vv v24, v16, v8
  vmulhsu.vx v24, v16, a1, v0.t
  vmv.v.v v24, v16
  vmacc.vv v24, v8, v16
  vmacc.vx v24, a1, v8, v0.t
  vnmsac.vv v24, v8, v16, v0.t
  vnmsac.vx v24, a2, v16
  vmadd.vv v24, v8, v16
  vmadd.vx v24, a3, v16, v0.t
  vnmsub.vv v24, v8, v16
  vnmsub.vx v24, a1, v8
  vdivu.vv v24, v16, v8
  vdivu.vx v24, v16, a2, v0.t
  vdiv.vv v24, v16, v8, v0.t
  vdiv.vx v24, v16, zero
  vremu.vv v24, v16, v8
  vremu.vx v24, v16, zero
  vrem.vv v24, v16, v8
  vrem.vx v24, v16, a3, v0.t
  .endm

# Fixed point under every vxrm
  .macro FIXED_OPS
  .irp mode, 0, 1, 2, 3
  csrwi vxrm, \mode
  S vsaddu.vv v24, v16, v8
  S vsaddu.vx v24, v16, a1, v0.t
  S vsaddu.vi v24, v16, -1
  S vsadd.vv v24, v16, v8, v0.t
  S vsadd.vx v24, v16, a2
  S vsadd.vi v24, v16, 15
  S vssubu.vv v24, v16, v8
  S vssubu.vx v24, v16, a3
  S vssub.vv v24, v16, v8
  S vssub.vx v24, v16, a1, v0.t
  vaaddu.vv v24, v16, v8
  vaaddu.vx v24, v16, a2, v0.t
  vaadd.vv v24, v16, v8, v0.t
  vaadd.vx v24, v16, a3
  vasubu.vv v24, v16, v8
  vasubu.vx v24, v16, a1
  vasub.vv v24, v16, v8
  vasub.vx v24, v16, a2, v0.t
  S vsmul.vv v24, v16, v8
  S vsmul.vv v24, v8, v8
  S vsmul.vx v24, v16, a3, v0.t
  vssrl.vv v24, v16, v8
  vssrl.vx v24, v16, a4, v0.t
  vssrl.vi v24, v16, 5
  vssra.vv v24, v16, v8, v0.t
  vssra.vx v24, v16, a5
  vssra.vi v24, v16, 1
  .endr
  csrwi vxrm, 0
  .endm

# Widening and narrowing at SEW 8 to 32: wide destination v24, narrow destination v28
  .macro WIDE_OPS
  vwaddu.vv v24, v16, v8
  vwaddu.vx v24, v16, a1, v0.t
  vwadd.vv v24, v16, v8, v0.t
  vwadd.vx v24, v16, a2
  vwsubu.vv v24, v16, v8
  vwsubu.vx v24, v16, a3
  vwsub.vv v24, v16, v8
  vwsub.vx v24, v16, a1, v0.t
  vwaddu.wv v24, v24, v8
  vwaddu.wx v24, v24, a2
  vwadd.wv v24, v24, v16, v0.t
  vwadd.wx v24, v24, a3
  vwsubu.wv v24, v24, v8, v0.t
  vwsubu.wx v24, v24, a1
  vwsub.wv v24, v24, v16
  vwsub.wx v24, v24, a2, v0.t
  vwmul.vv v24, v16, v8
  vwmul.vx v24, v16, a3, v0.t
  vwmulu.vv v24, v16, v8, v0.t
  vwmulu.vx v24, v16, a1
  vwmulsu.vv v24, v16, v8
  vwmulsu.vx v24, v16, a2
  vwmacc.vv v24, v16, v8
  vwmacc.vx v24, a3, v8, v0.t
  vwmaccu.vv v24, v16, v8, v0.t
  vwmaccu.vx v24, a1, v16
  vwmaccsu.vv v24, v16, v8
  vwmaccsu.vx v24, a2, v8
  vwmaccus.vx v24, a3, v16, v0.t
  vnsrl.wv v28, v8, v16
  vnsrl.wx v28, v8, a4, v0.t
  vnsrl.wi v28, v8, 7
  vnsra.wv v28, v8, v16, v0.t
  vnsra.wx v28, v8, a5
  vnsra.wi v28, v8, 0
  .irp mode, 0, 1, 2, 3
  csrwi vxrm, \mode
  S vnclipu.wv v28, v8, v16
  S vnclipu.wx v28, v8, a4, v0.t
  S vnclipu.wi v28, v8, 3
  S vnclip.wv v28, v8, v16, v0.t
  S vnclip.wx v28, v8, a5
  S vnclip.wi v28, v8, 9
  .endr
  csrwi vxrm, 0
  .endm

  TEST_START
  la t0, data_a
  vl8re64.v v16, (t0)
  la t0, data_b
  vl8re64.v v8, (t0)
  la t0, mask_data
  vl1re8.v v0, (t0)
  li a1, 0x8000000000000000
  li a2, 0x7ffffffffffffff3
  li a3, -3
  li a4, 0x123456789abcdef5
  li a5, 1

  li t1, 50
  vsetvli t0, t1, e8, m1, tu, mu
  SINGLE_OPS
  FIXED_OPS
  WIDE_OPS
  li t1, 45
  vsetvli t0, t1, e16, m2, tu, mu
  SINGLE_OPS
  FIXED_OPS
  WIDE_OPS
  vzext.vf2 v24, v8
  vsext.vf2 v24, v8, v0.t
  li t1, 7
  vsetvli t0, t1, e32, mf2, tu, mu
  SINGLE_OPS
  FIXED_OPS
  WIDE_OPS
  vzext.vf2 v24, v8, v0.t
  vsext.vf4 v24, v8
  li t1, 60
  vsetvli t0, t1, e32, m4, tu, mu
  SINGLE_OPS
  vsext.vf2 v24, v16
  vzext.vf4 v24, v8, v0.t
  li t1, 8
  vsetvli t0, t1, e64, m1, tu, mu
  SINGLE_OPS
  FIXED_OPS
  vzext.vf2 v24, v8
  vsext.vf4 v24, v8, v0.t
  vzext.vf8 v24, v8
  vsext.vf8 v24, v16

# vstart above zero and a carry chain across an LMUL 8 group
  li t1, 64
  vsetvli t0, t1, e64, m8, tu, mu
  csrwi vstart, 5
  vadd.vv v24, v16, v8
  csrwi vstart, 3
  vmsltu.vv v2, v16, v8, v0.t
  vmv.v.i v24, -1
  vadc.vim v24, v24, 0, v0
  vmadc.vim v1, v24, 1, v0
  vsetvli t0, t1, e8, mf8, tu, mu
  csrwi vstart, 2
  S vsmul.vv v3, v16, v8
  TEST_EXIT

  .data
  .balign 64
data_a: RANDOM_DATA 64, 8, 51, 0xffffffffffffffff, 0
data_b: RANDOM_DATA 64, 8, 52, 0xffffffffffffffff, 0
mask_data: RANDOM_DATA 8, 8, 53, 0xffffffffffffffff, 0
  OBUF
