# FP add, subtract, reverse subtract and multiply with special values and NaN-boxed scalars
  .include "ev_test.inc"
  TEST_START

  la s1, spec16
  la s2, spec32
  la s3, spec64
  la s4, obuf
  li s0, 32

# FP16: special operands against rotated copies of themselves
  vsetvli t0, s0, e16, m1, ta, ma
  vle16.v v1, (s1)
  addi t3, s1, 10
  vle16.v v2, (t3)
  csrwi fflags, 0
  vfadd.vv v3, v1, v2
  csrwi fflags, 0
  vfsub.vv v4, v1, v2
  csrwi fflags, 0
  vfmul.vv v5, v1, v2
  csrwi fflags, 0
  la t2, box16
  fld fa0, 0(t2)
  vfrsub.vf v6, v1, fa0
  fld fa1, 8(t2)
  vfmul.vf v7, v1, fa1
  vse16.v v3, (s4)

# FP32 under RDN and RUP
  vsetvli t0, s0, e32, m2, ta, ma
  vle32.v v8, (s2)
  addi t3, s2, 12
  vle32.v v10, (t3)
  fsrmi 2
  csrwi fflags, 0
  vfadd.vv v12, v8, v10
  vfsub.vv v14, v10, v8
  fsrmi 3
  csrwi fflags, 0
  vfmul.vv v16, v8, v10
  la t2, box32
  fld fa2, 0(t2)
  vfadd.vf v18, v8, fa2
  fld fa3, 8(t2)
  vfsub.vf v20, v8, fa3
  addi t4, s4, 64
  vse32.v v12, (t4)

# FP64 under RTZ and RMM
  vsetvli t0, s0, e64, m4, ta, ma
  vle64.v v24, (s3)
  addi t3, s3, 56
  vle64.v v28, (t3)
  fsrmi 1
  csrwi fflags, 0
  vfmul.vv v4, v24, v28
  fsrmi 4
  csrwi fflags, 0
  vfadd.vv v8, v24, v28
  vfrsub.vf v12, v24, fa2
  fsrmi 0
  addi t4, s4, 256
  vse64.v v4, (t4)
  TEST_EXIT

  .data
  .balign 8
box16: .8byte 0xffffffffffff3e00, 0xffffffff00003c00
box32: .8byte 0xffffffff3f800001, 0x000000003f800000
spec16: .2byte 0x0000, 0x8000, 0x7c00, 0xfc00, 0x7e00, 0x7c01, 0x0001, 0x83ff
        .2byte 0x0400, 0x7bff, 0xfbff, 0x3c00, 0xbc00, 0x3c01, 0x0200, 0x7800
        .2byte 0x5bff, 0xdbfe, 0x0401, 0x8400, 0x3555, 0xb555, 0x7a00, 0x1000
        .2byte 0x03ff, 0x8001, 0x3bff, 0xc000, 0x4000, 0x6000, 0xe000, 0x0002
spec32: .4byte 0x00000000, 0x80000000, 0x7f800000, 0xff800000, 0x7fc00000, 0x7f800001
        .4byte 0x00000001, 0x807fffff, 0x00800000, 0x7f7fffff, 0xff7fffff, 0x3f800000
        .4byte 0xbf800000, 0x3f800001, 0x00400000, 0x7f000000, 0x5f7fffff, 0xdf7ffffe
        .4byte 0x00800001, 0x80800000, 0x3eaaaaab, 0xbeaaaaab, 0x7e800000, 0x20000000
        .4byte 0x007fffff, 0x80000001, 0x3f7fffff, 0xc0000000, 0x40000000, 0x60000000
        .4byte 0xe0000000, 0x00000002
spec64: .8byte 0x0000000000000000, 0x8000000000000000, 0x7ff0000000000000
        .8byte 0xfff0000000000000, 0x7ff8000000000000, 0x7ff0000000000001
        .8byte 0x0000000000000001, 0x800fffffffffffff, 0x0010000000000000
        .8byte 0x7fefffffffffffff, 0xffefffffffffffff, 0x3ff0000000000000
        .8byte 0xbff0000000000000, 0x3ff0000000000001, 0x0008000000000000
        .8byte 0x7fe0000000000000, 0x5fefffffffffffff, 0xdfeffffffffffffe
        .8byte 0x0010000000000001, 0x8010000000000000, 0x3fd5555555555555
        .8byte 0xbfd5555555555555, 0x7fd0000000000000, 0x2000000000000000
        .8byte 0x000fffffffffffff, 0x8000000000000001, 0x3fefffffffffffff
        .8byte 0xc000000000000000, 0x4000000000000000, 0x6000000000000000
        .8byte 0xe000000000000000, 0x0000000000000002
  OBUF
