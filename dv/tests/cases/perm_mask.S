# Slides, gathers, compress, mask logic, mask scans, iota, id and scalar moves
  .include "ev_test.inc"

# Permutations at the current vtype: data v16, indices v8, destination v24
  .macro PERM_OPS
  vslideup.vx v24, v16, zero
  vslideup.vx v24, v16, a1, v0.t
  vslideup.vx v24, v16, a2
  vslideup.vx v24, v16, a3
  vslideup.vx v24, v16, a4
  vslideup.vi v24, v16, 1
  vslideup.vi v24, v16, 31, v0.t
  vslidedown.vx v24, v16, zero, v0.t
  vslidedown.vx v24, v16, a1
  vslidedown.vx v24, v16, a2
  vslidedown.vx v24, v16, a3, v0.t
  vslidedown.vx v24, v16, a4
  vslidedown.vi v24, v16, 3
  vslidedown.vi v24, v16, 0
  vslide1up.vx v24, v16, a5
  vslide1up.vx v24, v16, a4, v0.t
  vslide1down.vx v24, v16, a5, v0.t
  vslide1down.vx v24, v16, a1
  vrgather.vv v24, v16, v8
  vrgather.vv v24, v16, v8, v0.t
  vrgather.vx v24, v16, a1
  vrgather.vx v24, v16, a4, v0.t
  vrgather.vi v24, v16, 5
  vrgather.vi v24, v16, 31
  vrgatherei16.vv v24, v16, v12
  vrgatherei16.vv v24, v16, v12, v0.t
  vcompress.vm v24, v16, v1
  vcompress.vm v24, v16, v3
  vcompress.vm v24, v16, v4
  viota.m v24, v1
  viota.m v24, v1, v0.t
  vid.v v24
  vid.v v24, v0.t
  vmv.s.x v24, a5
  vmv.x.s a6, v16
  vmv.x.s a6, v24
  vmv.v.i v24, 0
  .endm

# Mask instructions on v1, v3 (all zero), v4 (all one) and v0 into v2 and v5
  .macro MASK_OPS
  vmand.mm v2, v1, v0
  vmnand.mm v2, v1, v0
  vmandn.mm v2, v1, v0
  vmxor.mm v2, v1, v0
  vmor.mm v2, v1, v0
  vmnor.mm v2, v1, v0
  vmorn.mm v2, v1, v0
  vmxnor.mm v2, v1, v0
  vmmv.m v2, v1
  vmnot.m v2, v1
  vmclr.m v2
  vmset.m v2
  vcpop.m a6, v1
  vcpop.m a6, v1, v0.t
  vcpop.m a6, v3
  vcpop.m a6, v0
  vfirst.m a6, v0
  vfirst.m a6, v1
  vfirst.m a6, v1, v0.t
  vfirst.m a6, v3
  vfirst.m a6, v4, v0.t
  vmsbf.m v2, v1
  vmsbf.m v5, v1, v0.t
  vmsbf.m v2, v3
  vmsif.m v2, v1, v0.t
  vmsif.m v5, v3
  vmsif.m v2, v4
  vmsof.m v2, v1
  vmsof.m v5, v1, v0.t
  vmsof.m v2, v3
  .endm

  TEST_START
  la t0, data
  vl8re64.v v16, (t0)
  la t0, masks
  vl1re8.v v0, (t0)
  addi t0, t0, 64
  vl1re8.v v1, (t0)
  addi t0, t0, 64
  vl1re8.v v4, (t0)
  la t0, fscalars
  flh fa0, 0(t0)
  fld fa1, 8(t0)
  li a5, 0x0123456789abcdef
  li a4, -1

# SEW 8, LMUL 1: indices partly out of range, repeated
  li t1, 53
  vsetvli t0, t1, e8, m1, tu, mu
  la t0, index8
  vle8.v v8, (t0)
  vsetvli t0, t1, e16, m2, tu, mu
  la t0, index16
  vle16.v v12, (t0)
  vsetvli t0, t1, e8, m1, tu, mu
  li a1, 1
  li a2, 52
  li a3, 64
  PERM_OPS
  MASK_OPS

# SEW 16, LMUL 2
  li t1, 40
  vsetvli t0, t1, e16, m2, tu, mu
  la t0, index16
  vle16.v v8, (t0)
  li a1, 1
  li a2, 63
  li a3, 64
  PERM_OPS
  vfslide1up.vf v24, v16, fa0
  vfslide1down.vf v24, v16, fa1, v0.t
  vfmv.f.s fa2, v16
  vfmv.s.f v24, fa0
  vfmv.s.f v24, fa1

# SEW 32, LMUL 1/2 and LMUL 4
  li t1, 6
  vsetvli t0, t1, e32, mf2, tu, mu
  li a1, 1
  li a2, 7
  li a3, 8
  PERM_OPS
  MASK_OPS
  vfslide1down.vf v24, v16, fa0
  vfmv.f.s fa2, v16
  li t1, 64
  vsetvli t0, t1, e32, m4, tu, mu
  la t0, index32
  vle32.v v8, (t0)
  li a1, 5
  li a2, 63
  li a3, 64
  PERM_OPS

# SEW 64, LMUL 8
  li t1, 64
  vsetvli t0, t1, e64, m8, tu, mu
  li a1, 1
  li a2, 63
  li a3, 64
  vsetvli t0, t1, e64, m8, tu, mu
  vslideup.vx v24, v16, a1
  vslidedown.vx v24, v16, a2, v0.t
  vslide1up.vx v24, v16, a5
  vrgather.vx v24, v16, a2
  vcompress.vm v24, v16, v1
  viota.m v24, v1
  vid.v v24, v0.t
  vfmv.f.s fa2, v16
  vfslide1up.vf v24, v16, fa1, v0.t
  MASK_OPS

# vstart above zero, whole-register moves and a mask tail at vl below VLEN
  li t1, 30
  vsetvli t0, t1, e16, m1, tu, mu
  csrwi vstart, 4
  vslidedown.vi v24, v16, 2
  csrwi vstart, 7
  vmand.mm v2, v1, v0
  vmv1r.v v25, v16
  vmv2r.v v26, v18
  vmv4r.v v28, v20
  vmv8r.v v24, v8
  TEST_EXIT

  .data
  .balign 64
data: RANDOM_DATA 64, 8, 71, 0xffffffffffffffff, 0
masks: RANDOM_DATA 8, 8, 72, 0xffffffffffffffff, 0
  RANDOM_DATA 8, 8, 73, 0x0000f00000000000, 0x0800000000000000
  .fill 64, 1, 0xff
index8: RANDOM_DATA 32, 2, 74, 0x3f3f, 0
  .byte 0x80, 0xff, 0x40, 0x35, 3, 3, 3, 3
index16: RANDOM_DATA 64, 2, 75, 0x7f, 0
index32: RANDOM_DATA 64, 4, 76, 0x4f, 0
fscalars:
  .8byte 0xffffffffffff3c00
  .8byte 0xc00921fb54442d18
  OBUF
