# Integer and FP reductions at every SEW, masked and unmasked, with NaNs, vl of 0 and
# vfredmax/vfredmin specials. Spike adds the elements of vfredusum and vfwredusum in its own
# order, which need not be ours, so those two only see values whose sum is exact in any order
# (small integers, and FP32 values near 1 widened to FP64).
  .include "ev_test.inc"
  TEST_START

  la s1, int_data
  la s2, int_scalars
  la s4, obuf
  li s0, 512
  vsetvli t0, s0, e8, m8, ta, ma
  la t2, mask_data
  vlm.v v0, (t2)
  vl8re64.v v8, (s1)
  addi t2, s1, 512
  vl8re64.v v16, (t2)
  vl1re64.v v1, (s2)
  addi t2, s2, 64
  vl1re64.v v2, (t2)

# Integer reductions: v1 holds random scalars, v2 the extremes
  .macro INT_REDS
  vredsum.vs v3, v8, v1
  vredsum.vs v4, v16, v2, v0.t
  vredand.vs v5, v8, v2
  vredor.vs v6, v16, v1, v0.t
  vredxor.vs v7, v8, v1
  vredminu.vs v3, v8, v2, v0.t
  vredmin.vs v4, v16, v2
  vredmaxu.vs v5, v8, v1
  vredmax.vs v6, v16, v2, v0.t
  vredmin.vs v7, v8, v1, v0.t
  vredmax.vs v3, v8, v1
  vredminu.vs v4, v16, v1
  vredmaxu.vs v5, v16, v2, v0.t
  .endm

  .macro WIDE_REDS
  vwredsum.vs v3, v8, v1
  vwredsumu.vs v4, v8, v2
  vwredsum.vs v5, v16, v2, v0.t
  vwredsumu.vs v6, v16, v1, v0.t
  .endm

  li s0, 512
  vsetvli t0, s0, e8, m8, ta, ma
  INT_REDS
  WIDE_REDS
  li s0, 27
  vsetvli t0, s0, e8, mf2, ta, ma
  INT_REDS
  WIDE_REDS
  li s0, 200
  vsetvli t0, s0, e16, m4, ta, ma
  INT_REDS
  WIDE_REDS
  li s0, 32
  vsetvli t0, s0, e16, m1, ta, ma
  INT_REDS
  li s0, 29
  vsetvli t0, s0, e32, m2, ta, ma
  INT_REDS
  WIDE_REDS
  li s0, 8
  vsetvli t0, s0, e32, mf2, ta, ma
  INT_REDS
  WIDE_REDS
  li s0, 64
  vsetvli t0, s0, e64, m8, ta, ma
  INT_REDS
  li s0, 5
  vsetvli t0, s0, e64, m1, ta, ma
  INT_REDS

# vl of 0 leaves vd unchanged
  li s0, 0
  vsetvli t0, s0, e32, m1, ta, ma
  vredsum.vs v3, v8, v1
  vwredsum.vs v4, v8, v1

# Ordered FP sums of random values under several rounding modes
  la s1, fp_data
  vl8re64.v v8, (s1)
  addi t2, s1, 512
  vl8re64.v v16, (t2)
  la t2, fp_scalars
  vl1re64.v v1, (t2)

  .macro FP_ORDERED
  csrwi fflags, 0
  vfredosum.vs v3, v8, v1
  csrwi fflags, 0
  vfredosum.vs v4, v16, v1, v0.t
  csrwi fflags, 0
  vfredmax.vs v5, v8, v1
  csrwi fflags, 0
  vfredmin.vs v6, v16, v1, v0.t
  .endm

  .macro FP_WIDE_ORDERED
  csrwi fflags, 0
  vfwredosum.vs v7, v8, v1
  csrwi fflags, 0
  vfwredosum.vs v3, v16, v1, v0.t
  .endm

  li s0, 128
  vsetvli t0, s0, e16, m2, ta, ma
  fsrmi 0
  FP_ORDERED
  FP_WIDE_ORDERED
  fsrmi 2
  FP_ORDERED
  li s0, 256
  vsetvli t0, s0, e16, m8, ta, ma
  fsrmi 3
  FP_ORDERED
  FP_WIDE_ORDERED
  li s0, 64
  vsetvli t0, s0, e32, m4, ta, ma
  fsrmi 1
  FP_ORDERED
  FP_WIDE_ORDERED
  li s0, 7
  vsetvli t0, s0, e32, mf2, ta, ma
  fsrmi 4
  FP_ORDERED
  FP_WIDE_ORDERED
  li s0, 64
  vsetvli t0, s0, e64, m8, ta, ma
  fsrmi 0
  FP_ORDERED
  li s0, 3
  vsetvli t0, s0, e64, m1, ta, ma
  fsrmi 2
  FP_ORDERED

# NaN in the middle of the vector: a quiet NaN at element 5 and a signaling one at 9
  la t2, nan32
  li s0, 16
  vsetvli t0, s0, e32, m1, ta, ma
  vle32.v v24, (t2)
  addi t2, t2, 64
  vle32.v v25, (t2)
  fsrmi 0
  csrwi fflags, 0
  vfredosum.vs v3, v24, v1
  csrwi fflags, 0
  vfredosum.vs v4, v25, v1
  csrwi fflags, 0
  vfredmax.vs v5, v24, v1
  csrwi fflags, 0
  vfredmin.vs v6, v25, v1
  li s0, 32
  vsetvli t0, s0, e16, m1, ta, ma
  csrwi fflags, 0
  vfwredosum.vs v4, v25, v1

# vfredmax and vfredmin: every element a NaN, signed zeros, and a signaling NaN scalar
  la t2, special32
  li s0, 16
  vsetvli t0, s0, e32, m1, ta, ma
  vle32.v v26, (t2)
  addi t2, t2, 64
  vle32.v v27, (t2)
  addi t2, t2, 64
  vle32.v v28, (t2)
  csrwi fflags, 0
  vfredmax.vs v3, v26, v26
  csrwi fflags, 0
  vfredmin.vs v4, v26, v27
  csrwi fflags, 0
  vfredmax.vs v5, v27, v28
  csrwi fflags, 0
  vfredmin.vs v6, v27, v28
  csrwi fflags, 0
  vfredmax.vs v7, v28, v26
  csrwi fflags, 0
  vfredmin.vs v3, v28, v28, v0.t

# vl of 0 and no active element: vd unchanged, then vs1[0] copied, a signaling NaN included
  li s0, 0
  vsetvli t0, s0, e32, m1, ta, ma
  csrwi fflags, 0
  vfredosum.vs v4, v8, v26
  csrwi fflags, 0
  vfredusum.vs v5, v8, v26
  li s0, 16
  vsetvli t0, s0, e32, m1, ta, ma
  vmxor.mm v0, v0, v0
  csrwi fflags, 0
  vfredosum.vs v6, v8, v26, v0.t
  csrwi fflags, 0
  vfredmax.vs v7, v8, v26, v0.t
  csrwi fflags, 0
  vfredusum.vs v3, v8, v26, v0.t
  vredsum.vs v4, v8, v2, v0.t
  la t2, mask_data
  li s0, 512
  vsetvli t0, s0, e8, m8, ta, ma
  vlm.v v0, (t2)

# Unordered sums of small integers, exact in any order, under every rounding mode
  la t2, small_int
  li s0, 256
  vsetvli t0, s0, e16, m8, ta, ma
  vle16.v v8, (t2)
  vrsub.vi v8, v8, 7
  vfcvt.f.x.v v8, v8
  li s0, 128
  vsetvli t0, s0, e32, m8, ta, ma
  vle32.v v16, (t2)
  vsrl.vi v16, v16, 10
  vfcvt.f.x.v v16, v16
  la t2, exact_scalars
  vl1re64.v v1, (t2)

  .macro FP_UNORDERED
  csrwi fflags, 0
  vfredusum.vs v3, v8, v1
  csrwi fflags, 0
  vfredusum.vs v4, v8, v1, v0.t
  csrwi fflags, 0
  vfwredusum.vs v5, v8, v1
  csrwi fflags, 0
  vfwredusum.vs v6, v8, v1, v0.t
  .endm

  .irp mode, 0, 1, 2, 3, 4
  fsrmi \mode
  li s0, 256
  vsetvli t0, s0, e16, m8, ta, ma
  FP_UNORDERED
  li s0, 45
  vsetvli t0, s0, e16, m2, ta, ma
  FP_UNORDERED
  li s0, 13
  vsetvli t0, s0, e16, mf4, ta, ma
  FP_UNORDERED
  li s0, 128
  vsetvli t0, s0, e32, m8, ta, ma
  csrwi fflags, 0
  vfredusum.vs v7, v16, v1
  csrwi fflags, 0
  vfredusum.vs v3, v16, v1, v0.t
  .endr

# FP32 values in [0.5, 2) widened to FP64, whose sum is exact in any order
  la t2, fp_scalars
  vl1re64.v v1, (t2)
  la t2, near_one32
  li s0, 128
  vsetvli t0, s0, e32, m8, ta, ma
  vle32.v v16, (t2)
  fsrmi 3
  csrwi fflags, 0
  vfwredusum.vs v4, v16, v1
  csrwi fflags, 0
  vfwredusum.vs v5, v16, v1, v0.t
  li s0, 21
  vsetvli t0, s0, e32, m2, ta, ma
  csrwi fflags, 0
  vfwredusum.vs v6, v16, v1
  fsrmi 0

# A reduction result stored
  vsetivli t0, 1, e64, m1, ta, ma
  vse64.v v6, (s4)
  TEST_EXIT

  .data
  .balign 64
int_data: RANDOM_DATA 128, 8, 71, 0xffffffffffffffff, 0
int_scalars: RANDOM_DATA 8, 8, 72, 0xffffffffffffffff, 0
  .8byte 0x7fffffffffffffff, 0x8000000000000000, 0, 0, 0, 0, 0, 0
mask_data: RANDOM_DATA 8, 8, 73, 0xffffffffffffffff, 0
fp_data: RANDOM_DATA 128, 8, 74, 0x8fff8fff8fff8fff, 0x3000300030003000
fp_scalars: .8byte 0x3ff0000000003c00, 0, 0, 0, 0, 0, 0, 0
# element 5 a quiet NaN, element 9 a signaling NaN (the second row also at e16)
nan32: .4byte 0x3f800000, 0x40000000, 0xbf000000, 0x3e800000, 0x41200000, 0x7fc00000
  .4byte 0x3f000000, 0x40400000, 0x3f800000, 0x3f800000, 0xc0000000, 0x3f800000
  .4byte 0x3f800000, 0x3f800000, 0x3f800000, 0x3f800000
  .4byte 0x3f800000, 0x40000000, 0xbf000000, 0x3e800000, 0x7d003f80, 0x3f800000
  .4byte 0x3f000000, 0x40400000, 0x3f800000, 0x7fa00000, 0xc0000000, 0x3f800000
  .4byte 0x3f800000, 0x3f800000, 0x3f800000, 0x3f800000
# all NaNs; signed zeros and numbers; a signaling NaN first, then numbers and NaNs
special32: .4byte 0x7fc00000, 0xffc00001, 0x7f800001, 0x7fc12345, 0x7fc00000, 0x7fc00000
  .4byte 0x7fc00000, 0x7fc00000, 0x7fc00000, 0x7fc00000, 0x7fc00000, 0x7fc00000
  .4byte 0x7fc00000, 0x7fc00000, 0x7fc00000, 0x7fc00000
  .4byte 0x00000000, 0x80000000, 0x00000000, 0x80000000, 0x7fc00000, 0x80000000
  .4byte 0x00000000, 0x80000000, 0x00000000, 0x80000000, 0x00000000, 0x80000000
  .4byte 0x00000000, 0x80000000, 0x00000000, 0x00000000
  .4byte 0x7f800001, 0x3f800000, 0xff800000, 0x7fc00000, 0x7f7fffff, 0x00000001
  .4byte 0x80000001, 0x3f800000, 0x7f800000, 0xff7fffff, 0x7fc00000, 0x00800000
  .4byte 0x3f800000, 0x3f800000, 0x3f800000, 0x3f800000
small_int: RANDOM_DATA 256, 2, 75, 0x000f, 0
exact_scalars: .8byte 0x0000000041400000, 0, 0, 0, 0, 0, 0, 0
near_one32: RANDOM_DATA 128, 4, 76, 0x00ffffff, 0x3f000000
  .balign 64
  OBUF
