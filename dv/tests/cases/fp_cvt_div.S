# Conversions, divide, square root, estimates, sign injection, min/max, classify, merge and
# compares at SEW 16, 32 and 64 under every rounding mode
  .include "ev_test.inc"

# Each FP instruction starts from clear flags, so that the trace shows its own
  .macro F insn:vararg
  csrwi fflags, 0
  \insn
  .endm

# Operations at one FP SEW: sources v16 and v8, destination v24, masks into v2
  .macro FP_OPS
  F vfsgnj.vv v24, v16, v8
  F vfsgnj.vf v24, v16, fa0, v0.t
  F vfsgnjn.vv v24, v16, v8, v0.t
  F vfsgnjn.vf v24, v16, fa1
  F vfsgnjx.vv v24, v16, v8
  F vfsgnjx.vf v24, v16, fa2
  F vfmin.vv v24, v16, v8
  F vfmin.vf v24, v16, fa0, v0.t
  F vfmax.vv v24, v16, v8, v0.t
  F vfmax.vf v24, v16, fa1
  F vfclass.v v24, v16
  F vfclass.v v24, v8, v0.t
  F vfmerge.vfm v24, v16, fa2, v0
  F vfmv.v.f v24, fa1
  F vmfeq.vv v2, v16, v8
  F vmfeq.vf v2, v16, fa0, v0.t
  F vmfne.vv v2, v16, v8, v0.t
  F vmfne.vf v2, v16, fa2
  F vmflt.vv v2, v16, v8
  F vmflt.vf v2, v16, fa1
  F vmfle.vv v2, v16, v8, v0.t
  F vmfle.vf v2, v16, fa0
  F vmfgt.vf v2, v16, fa2, v0.t
  F vmfge.vf v2, v16, fa1
  F vfrsqrt7.v v24, v16
  F vfrsqrt7.v v24, v8, v0.t
  F vfcvt.rtz.xu.f.v v24, v16
  F vfcvt.rtz.x.f.v v24, v8, v0.t
  .irp mode, 0, 1, 2, 3, 4
  fsrmi \mode
  F vfdiv.vv v24, v16, v8
  F vfdiv.vf v24, v16, fa1, v0.t
  F vfrdiv.vf v24, v8, fa0
  F vfsqrt.v v24, v16, v0.t
  F vfsqrt.v v24, v8
  F vfrec7.v v24, v16
  F vfrec7.v v24, v8, v0.t
  F vfcvt.xu.f.v v24, v16
  F vfcvt.x.f.v v24, v8, v0.t
  F vfcvt.f.xu.v v24, v16
  F vfcvt.f.x.v v24, v8
  F vfcvt.f.x.v v24, v16, v0.t
  .endr
  fsrmi 0
  .endm

# Widening and narrowing conversions from SEW 16 and 32: wide v24, narrow v28
  .macro FP_WIDE_OPS
  F vfwcvt.f.f.v v24, v16
  F vfwcvt.f.f.v v24, v8, v0.t
  F vfwcvt.rtz.xu.f.v v24, v16
  F vfwcvt.rtz.x.f.v v24, v8, v0.t
  F vfncvt.rod.f.f.w v28, v16
  F vfncvt.rod.f.f.w v28, v8, v0.t
  F vfncvt.rtz.xu.f.w v28, v16
  F vfncvt.rtz.x.f.w v28, v8
  .irp mode, 0, 1, 2, 3, 4
  fsrmi \mode
  F vfwcvt.xu.f.v v24, v16, v0.t
  F vfwcvt.x.f.v v24, v8
  F vfwcvt.f.xu.v v24, v16
  F vfwcvt.f.x.v v24, v8, v0.t
  F vfncvt.xu.f.w v28, v16
  F vfncvt.x.f.w v28, v8, v0.t
  F vfncvt.f.xu.w v28, v16, v0.t
  F vfncvt.f.x.w v28, v8
  F vfncvt.f.f.w v28, v16
  F vfncvt.f.f.w v28, v8, v0.t
  .endr
  fsrmi 0
  .endm

  TEST_START
  la t0, mask_data
  vl1re8.v v0, (t0)
  li t3, 48

# FP16: special values in v16, random values in v8
  la t0, fp16_a
  vl8re16.v v16, (t0)
  la t0, fp16_b
  vl8re16.v v8, (t0)
  la t0, scalars
  flh fa0, 0(t0)
  flh fa1, 2(t0)
  flw fa2, 4(t0)
  vsetvli t0, t3, e16, m1, tu, mu
  FP_OPS
  FP_WIDE_OPS
# integer sources at SEW 8 into FP16 and back
  vsetvli t0, t3, e8, mf2, tu, mu
  .irp mode, 0, 2, 3
  fsrmi \mode
  F vfwcvt.f.xu.v v24, v16
  F vfwcvt.f.x.v v24, v8, v0.t
  F vfncvt.xu.f.w v28, v16, v0.t
  F vfncvt.x.f.w v28, v8
  F vfncvt.rtz.x.f.w v28, v16
  .endr
  fsrmi 0

# FP32
  la t0, fp32_a
  vl8re32.v v16, (t0)
  la t0, fp32_b
  vl8re32.v v8, (t0)
  la t0, scalars
  flw fa0, 8(t0)
  flw fa1, 12(t0)
  fld fa2, 16(t0)
  li t3, 29
  vsetvli t0, t3, e32, m2, tu, mu
  FP_OPS
  FP_WIDE_OPS

# FP64
  la t0, fp64_a
  vl8re64.v v16, (t0)
  la t0, fp64_b
  vl8re64.v v8, (t0)
  la t0, scalars
  fld fa0, 24(t0)
  fld fa1, 32(t0)
  fld fa2, 40(t0)
  li t3, 8
  vsetvli t0, t3, e64, m1, tu, mu
  FP_OPS
# narrowing from FP64 and 64-bit integers
  vsetvli t0, t3, e32, mf2, tu, mu
  FP_WIDE_OPS

# A divide with vstart above zero comes last, because Spike does not run it and its
# register differs on Spike from then on
  vsetvli t0, t3, e64, m1, tu, mu
  csrwi vstart, 3
  F vfdiv.vv v24, v16, v8
  TEST_EXIT

  .data
  .balign 64
mask_data: RANDOM_DATA 8, 8, 61, 0xffffffffffffffff, 0
# +-0, +-inf, qNaN, sNaN, +-min subnormal, +-max subnormal, +-min normal, +-max normal, 1, -1,
# 0.5, 2.5 (tie), 65504 and values near integer limits
fp16_a:
  .2byte 0x0000, 0x8000, 0x7c00, 0xfc00, 0x7e00, 0x7d00, 0x0001, 0x8001
  .2byte 0x03ff, 0x83ff, 0x0400, 0x8400, 0x7bff, 0xfbff, 0x3c00, 0xbc00
  .2byte 0x3800, 0x4100, 0x7bff, 0x5bf8, 0x5c00, 0xd800, 0xd801, 0x3a00
  .2byte 0xb800, 0xba00, 0x4500, 0xc500, 0x3e00, 0xbe00, 0x7400, 0x5800
  RANDOM_DATA 224, 2, 62, 0xffff, 0
fp16_b: RANDOM_DATA 256, 2, 63, 0xbfff, 0x0400
fp32_a:
  .4byte 0x00000000, 0x80000000, 0x7f800000, 0xff800000, 0x7fc00000, 0x7fa00000, 0x00000001
  .4byte 0x80000001, 0x007fffff, 0x807fffff, 0x00800000, 0x80800000, 0x7f7fffff, 0xff7fffff
  .4byte 0x3f800000, 0xbf800000, 0x4f000000, 0xcf000000, 0x4effffff, 0xcf000001, 0x4f800000
  .4byte 0x4f7fffff, 0xbf000000, 0x40200000, 0x00718abc, 0x7f765432, 0x33800000, 0x3f7fffff
  .4byte 0x477fe000, 0x477ff000, 0x5f000000, 0xdf000000
  RANDOM_DATA 96, 4, 64, 0xffffffff, 0
fp32_b: RANDOM_DATA 128, 4, 65, 0xbfffffff, 0x00800000
fp64_a:
  .8byte 0x0000000000000000, 0x8000000000000000, 0x7ff0000000000000, 0xfff0000000000000
  .8byte 0x7ff8000000000000, 0x7ff4000000000000, 0x0000000000000001, 0x800fffffffffffff
  .8byte 0x0010000000000000, 0x7fefffffffffffff, 0x43e0000000000000, 0xc3e0000000000000
  .8byte 0x43dfffffffffffff, 0x43f0000000000000, 0xbfe0000000000000, 0x4004000000000000
  .8byte 0x41dfffffffc00000, 0xc1e0000000200000, 0x41efffffffe00000, 0x3810000000000000
  .8byte 0x36a0000000000000, 0x47efffffe0000000, 0x47effffff0000000, 0x3ff0000000000001
  RANDOM_DATA 40, 8, 66, 0xffffffffffffffff, 0
fp64_b: RANDOM_DATA 64, 8, 67, 0xbfffffffffffffff, 0x0010000000000000
scalars:
  .2byte 0xbd55, 0x7d01
  .4byte 0x3fa00003
  .4byte 0xc0490fdb, 0x7f800001
  .8byte 0xffffffff3f800000
  .8byte 0xc00921fb54442d18, 0x7ff0000000000001, 0x0008000000000000
  OBUF
