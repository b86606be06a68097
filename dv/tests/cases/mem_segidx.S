# Segment and indexed accesses at nf 2 to 8, index EEW 8 to 64, with masks and vstart
  .include "ev_test.inc"
  TEST_START

  la s1, src
  la s4, obuf
  la t2, mask_bits
  vsetvli t0, x0, e8, m1, ta, mu
  vlm.v v0, (t2)

# unit-stride segments from misaligned bases
  li s0, 13
  vsetvli t0, s0, e8, m1, ta, mu
  addi t3, s1, 5
  vlseg2e8.v v2, (t3)
  vlseg8e8.v v8, (t3), v0.t
  addi t4, s4, 3
  vsseg8e8.v v8, (t4)
  li s0, 9
  vsetvli t0, s0, e16, m2, ta, mu
  addi t3, s1, 6
  vlseg4e16.v v16, (t3)
  addi t4, s4, 130
  vsseg4e16.v v16, (t4), v0.t
  li s0, 5
  vsetvli t0, s0, e64, m1, ta, mu
  vlseg7e64.v v1, (s1)
  addi t4, s4, 240
  vsseg7e64.v v1, (t4)
  vsetvli t0, x0, e32, mf2, ta, mu
  addi t3, s1, 12
  vlseg5e32.v v10, (t3), v0.t
  addi t4, s4, 520
  vsseg5e32.v v10, (t4)

# EEW other than SEW, and vstart
  li s0, 12
  vsetvli t0, s0, e32, m2, ta, mu
  vlseg3e16.v v24, (s1)
  vlseg2e8.v v28, (s1), v0.t
  li t1, 3
  csrw vstart, t1
  addi t3, s1, 64
  vlseg3e16.v v24, (t3)
  li t1, 2
  csrw vstart, t1
  addi t4, s4, 760
  vsseg3e16.v v24, (t4), v0.t
  vlseg2e32ff.v v12, (s1)

# strided segments: positive, negative and smaller than the segment
  li s0, 10
  vsetvli t0, s0, e16, m1, ta, mu
  li t1, 14
  vlsseg3e16.v v4, (s1), t1
  addi t4, s4, 900
  li t1, 22
  vssseg3e16.v v4, (t4), t1, v0.t
  li t1, -24
  addi t3, s1, 400
  vlsseg2e32.v v12, (t3), t1
  addi t4, s4, 1340
  vssseg2e32.v v12, (t4), t1
  li t1, 4
  addi t4, s4, 1360
  vssseg3e16.v v4, (t4), t1

# indexed: byte offsets of EEW 8 and 64 under SEW 64 and 8, ordered store on repeated offsets
  li s0, 16
  la t3, idx8
  vsetvli t0, s0, e8, m1, ta, mu
  vle8.v v30, (t3)
  vsetvli t0, s0, e64, m4, ta, mu
  vluxei8.v v4, (s1), v30
  addi t4, s4, 1420
  vsoxei8.v v4, (t4), v30, v0.t
  la t3, idx64
  vsetvli t0, s0, e64, m2, ta, mu
  vle64.v v20, (t3)
  vsetvli t0, s0, e8, mf4, ta, mu
  vloxei64.v v3, (s1), v20
  addi t4, s4, 1640
  vsuxei64.v v3, (t4), v20

# indexed with vstart and a mask, and indexed segments
  la t3, idx16
  vsetvli t0, s0, e16, m1, ta, mu
  vle16.v v22, (t3)
  vsetvli t0, s0, e32, m2, ta, mu
  li t1, 4
  csrw vstart, t1
  vluxei16.v v12, (s1), v22, v0.t
  vsetvli t0, s0, e16, m1, ta, mu
  vluxseg3ei16.v v9, (s1), v22
  addi t4, s4, 1720
  vsoxseg3ei16.v v9, (t4), v22, v0.t
  la t3, idx32
  vsetvli t0, s0, e32, m2, ta, mu
  vle32.v v16, (t3)
  vsetvli t0, s0, e16, m1, ta, mu
  vloxseg4ei32.v v4, (s1), v16, v0.t
  vsuxseg2ei32.v v4, (s4), v16
  vsetvli t0, s0, e8, m1, ta, mu
  vluxseg8ei32.v v24, (s1), v16
  TEST_EXIT

  .data
  .balign 8
mask_bits: .8byte 0x5a5ac3c36db6db6d
idx8: .byte 0, 24, 8, 24, 40, 3, 100, 64, 17, 8, 120, 0, 56, 33, 90, 128
  .balign 8
idx16: .2byte 0, 36, 12, 90, 48, 6, 150, 200, 60, 18, 240, 102, 72, 180, 126, 30
  .balign 8
idx32: .4byte 52, 0, 104, 13, 195, 26, 65, 39, 182, 78, 169, 91, 156, 117, 143, 130
  .balign 8
idx64: .8byte 7, 0, 21, 14, 35, 28, 49, 42, 63, 56, 77, 70, 91, 84, 105, 98
  .balign 64
src: RANDOM_DATA 160, 4, 47, 0xffffffff, 0
  OBUF
