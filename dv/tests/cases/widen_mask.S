# Widening FP operations at SEW 16 and 32 under a mask with the undisturbed policy
  .include "ev_test.inc"
  TEST_START

# FP16 to FP32: mask from a compare, accumulator preloaded so that undisturbed elements show
  li s0, 32
  la s1, a16
  la s2, b16
  la s3, acc32
  la s4, obuf
  la t2, scalar16
  flh fa0, 0(t2)
  vsetvli t0, s0, e16, m1, ta, mu
  vle16.v v1, (s1)
  vle16.v v2, (s2)
  la t2, mask16
  vlm.v v0, (t2)
  vsetvli t0, s0, e32, m2, ta, mu
  vle32.v v4, (s3)
  vle32.v v6, (s3)
  vle32.v v8, (s3)
  vsetvli t0, s0, e16, m1, ta, mu
  vfwmacc.vv v4, v1, v2, v0.t
  vfwnmacc.vf v4, fa0, v2, v0.t
  vfwmsac.vv v6, v2, v1, v0.t
  vfwnmsac.vf v6, fa0, v1
  vfwadd.vv v8, v1, v2, v0.t
  vfwsub.wv v8, v8, v1, v0.t
  vfwadd.wf v8, v8, fa0
  vfwmul.vv v10, v1, v2, v0.t
  vfwsub.vf v12, v2, fa0, v0.t
  vsetvli t0, s0, e32, m2, ta, mu
  vse32.v v4, (s4)
  addi s4, s4, 128
  vse32.v v6, (s4)
  addi s4, s4, 128
  vse32.v v8, (s4), v0.t

# FP32 to FP64 at LMUL 2 with a mask loaded from memory and a tail shorter than the group
  li s0, 27
  la s1, a32
  la s2, b32
  la s3, acc64
  la s4, obuf
  addi s4, s4, 512
  la t2, mask_bits
  la t3, scalar32
  flw fa1, 0(t3)
  fsrmi 3
  vsetvli t0, s0, e32, m2, ta, mu
  vlm.v v0, (t2)
  vle32.v v2, (s1)
  vle32.v v6, (s2)
  vsetvli t0, s0, e64, m4, ta, mu
  vle64.v v8, (s3)
  vle64.v v12, (s3)
  vsetvli t0, s0, e32, m2, ta, mu
  vfwmacc.vf v8, fa1, v2, v0.t
  vfwmsac.vv v8, v6, v2, v0.t
  vfwnmsac.vv v12, v2, v6
  vfwadd.vf v16, v2, fa1, v0.t
  vfwmul.vf v20, v6, fa1
  vfwsub.wv v12, v12, v6, v0.t
  vsetvli t0, s0, e64, m4, ta, mu
  vse64.v v8, (s4)
  addi s4, s4, 256
  vse64.v v12, (s4), v0.t
  addi s4, s4, 256
  vse64.v v16, (s4)
  fsrmi 0
  TEST_EXIT

  .data
  .balign 8
scalar16: .2byte 0xbd55
  .balign 4
scalar32: .4byte 0x3fa00003
mask_bits: .4byte 0x5a3c96e1
mask16: .4byte 0x93e1c5a7
  .balign 8
a16: RANDOM_DATA 32, 2, 21, 0x83ff, 0x3400
b16: RANDOM_DATA 32, 2, 22, 0x83ff, 0x3800
acc32: RANDOM_DATA 32, 4, 23, 0x807fffff, 0x3e800000
a32: RANDOM_DATA 32, 4, 24, 0x807fffff, 0x3f000000
b32: RANDOM_DATA 32, 4, 25, 0x807fffff, 0x3f800000
acc64: RANDOM_DATA 32, 8, 26, 0x800fffffffffffff, 0x3fd0000000000000
  OBUF
