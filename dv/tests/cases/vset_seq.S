# vsetvli, vsetivli and vsetvl sequences, CSR reads and an unsupported vtype
  .include "ev_test.inc"
  TEST_START
  la a3, vdata

  li a1, 0
  vsetvli t0, a1, e8, m1, ta, ma
  li a1, 1
  vsetvli t0, a1, e16, mf2, tu, mu
  li a1, 1000
  vsetvli t0, a1, e32, m8, ta, mu
  vsetvli t1, x0, e64, m4, tu, ma
  vsetvli x0, x0, e32, m2, ta, ma
  vsetivli t2, 17, e8, mf4, ta, ma
  vsetivli t2, 31, e16, m1, tu, mu
  csrr s5, vl
  csrr s6, vtype
  csrr s7, vlenb
  li a1, 37
  li a2, 0xd3
  vsetvl t3, a1, a2
  vle32.v v16, (a3)
  li a2, 0x99
  vsetvl t3, a1, a2
  vle64.v v2, (a3), v0.t
  li a1, 200
  vsetvli t4, a1, e8, m4, ta, ma
  vle8.v v4, (a3)
  vsetvli t4, a1, e16, m8, ta, ma
  vle16.v v8, (a3)

# unsupported vtypes set vill and vl to zero
  li a2, 0x1f
  vsetvl t5, a1, a2
  csrr s8, vtype
  csrr s9, vl
  li a2, 0x04
  vsetvl t5, a1, a2
  csrr s8, vtype
  li a2, 0x2000000000000000
  vsetvl t5, a1, a2
  csrr s8, vtype

# back to a legal type; rs1 = rd = x0 keeps vl when the ratio SEW/LMUL is unchanged
  li a1, 12
  vsetvli t0, a1, e32, m1, ta, ma
  vsetvli x0, x0, e64, m2, ta, ma
  vsetvli x0, x0, e16, mf2, tu, mu
  vle16.v v3, (a3)
  csrr s10, vl

# fixed-point averaging and scaling shifts carry vxrm with them
  li a1, 40
  vsetvli t0, a1, e8, m1, ta, ma
  vle8.v v5, (a3)
  addi a4, a3, 64
  vle8.v v6, (a4)
  csrwi vxrm, 2
  vaadd.vv v7, v5, v6
  csrwi vxrm, 1
  vssrl.vi v8, v6, 2
  csrwi vxrm, 0
  TEST_EXIT

  .data
  .balign 64
vdata: RANDOM_DATA 128, 4, 41, 0xffffffff, 0
  OBUF
