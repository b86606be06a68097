# Chained load, FMA and store loops at SEW 64, 32 and 16 under every rounding mode
  .include "ev_test.inc"
  TEST_START

# y = a * x + y at SEW 64, LMUL 8, strip-mined over 100 elements
  li s0, 100
  la s1, x64
  la s2, y64
  la s3, obuf
  la t2, alpha64
  fld fa0, 0(t2)
loop64:
  vsetvli t0, s0, e64, m8, ta, ma
  vle64.v v8, (s1)
  vle64.v v16, (s2)
  vfmacc.vf v16, fa0, v8
  vse64.v v16, (s3)
  sub s0, s0, t0
  slli t1, t0, 3
  add s1, s1, t1
  add s2, s2, t1
  add s3, s3, t1
  bnez s0, loop64

# SEW 32, LMUL 4: each rounding mode in turn, negated forms chained on one accumulator
  la t2, alpha32
  flw fa1, 0(t2)
  li s4, 0
loop32:
  fsrm s4
  li s0, 40
  la s1, x32
  la s2, y32
  la s3, obuf
  vsetvli t0, s0, e32, m4, ta, ma
  vle32.v v4, (s1)
  vle32.v v12, (s2)
  vfmacc.vv v12, v4, v4
  vfnmsac.vv v12, v4, v12
  vfmsac.vf v12, fa1, v4
  vfnmacc.vv v12, v12, v4
  vfmadd.vv v4, v12, v12
  vfnmadd.vf v4, fa1, v12
  vse32.v v4, (s3)
  addi s4, s4, 1
  li t1, 5
  bne s4, t1, loop32

# SEW 16, LMUL 2: vfmsub and vfnmsub with a scalar operand, then an exact cancellation under RDN
  fsrmi 0
  la t2, alpha16
  flh fa2, 0(t2)
  li s0, 64
  la s1, x16
  la s2, y16
  la s3, obuf
  vsetvli t0, s0, e16, m2, ta, ma
  vle16.v v2, (s1)
  vle16.v v6, (s2)
  vfmsub.vf v6, fa2, v2
  vfnmsub.vv v6, v2, v2
  vfmul.vv v10, v2, v6
  vle16.v v14, (s1)
  la t2, one16
  flh fa3, 0(t2)
  fsrmi 2
  vfnmsac.vf v14, fa3, v2
  vse16.v v6, (s3)
  addi s3, s3, 128
  vse16.v v14, (s3)
  fsrmi 0
  TEST_EXIT

  .data
  .balign 8
alpha64: .8byte 0x3ff8000000000001
x64: RANDOM_DATA 100, 8, 11, 0x800fffffffffffff, 0x3fe0000000000000
y64: RANDOM_DATA 100, 8, 12, 0x800fffffffffffff, 0x3ff0000000000000
x32: RANDOM_DATA 40, 4, 13, 0x807fffff, 0x3f000000
y32: RANDOM_DATA 40, 4, 14, 0x807fffff, 0x3f800000
alpha32: .4byte 0xbfc00001
alpha16: .2byte 0x3e01
one16: .2byte 0x3c00
x16: RANDOM_DATA 64, 2, 15, 0x83ff, 0x3800
y16: RANDOM_DATA 64, 2, 16, 0x83ff, 0x3c00
  OBUF
