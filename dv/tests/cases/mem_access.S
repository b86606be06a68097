# Unit-stride, strided, indexed, mask and whole-register accesses with vstart and masks
  .include "ev_test.inc"
  TEST_START

  la s1, src
  la s4, obuf
  la t2, mask_bits
  vsetvli t0, x0, e8, m1, ta, mu
  vlm.v v0, (t2)

# unit-stride at every SEW, from a misaligned base, masked and unmasked
  li s0, 61
  vsetvli t0, s0, e8, m1, ta, mu
  addi t3, s1, 3
  vle8.v v1, (t3)
  vle8.v v2, (t3), v0.t
  addi t4, s4, 5
  vse8.v v1, (t4), v0.t
  li s0, 40
  vsetvli t0, s0, e16, m2, ta, mu
  addi t3, s1, 6
  vle16.v v2, (t3), v0.t
  addi t4, s4, 70
  vse16.v v2, (t4)
  vsetvli t0, x0, e32, m4, ta, mu
  vle32.v v4, (s1)
  addi t4, s4, 164
  vse32.v v4, (t4), v0.t
  li s0, 13
  vsetvli t0, s0, e64, m1, ta, mu
  addi t3, s1, 8
  vle64.v v9, (t3)
  addi t4, s4, 424
  vse64.v v9, (t4)

# resume with vstart under the mask-undisturbed policy, load and store
  li s0, 30
  vsetvli t0, s0, e32, m2, ta, mu
  vle32.v v12, (s1)
  li t1, 5
  csrw vstart, t1
  addi t3, s1, 128
  vle32.v v12, (t3), v0.t
  csrr t5, vstart
  li t1, 7
  csrw vstart, t1
  addi t4, s4, 560
  vse32.v v12, (t4), v0.t
  li t1, 3
  csrw vstart, t1
  vse32.v v12, (t4)

# strided: positive, negative and zero stride
  li s0, 16
  vsetvli t0, s0, e16, m1, ta, mu
  li t1, 6
  vlse16.v v14, (s1), t1
  addi t4, s4, 704
  li t1, 10
  vsse16.v v14, (t4), t1, v0.t
  vsetvli t0, s0, e64, m2, ta, mu
  li t1, -24
  addi t3, s1, 480
  vlse64.v v16, (t3), t1
  addi t4, s4, 1200
  vsse64.v v16, (t4), t1
  li t1, 0
  addi t4, s4, 1208
  vsse64.v v16, (t4), t1, v0.t

# indexed: byte offsets from a table, unordered load, ordered store with a repeated offset
  li s0, 8
  la t3, offsets
  vsetvli t0, s0, e32, m1, ta, mu
  vle32.v v18, (t3)
  vluxei32.v v19, (s1), v18
  addi t4, s4, 1280
  vsoxei32.v v19, (t4), v18, v0.t

# mask store, whole-register load and store, and a segment load and store
  li s0, 50
  vsetvli t0, s0, e8, m1, ta, mu
  addi t4, s4, 1400
  vsm.v v0, (t4)
  vl2re32.v v20, (s1)
  addi t4, s4, 1408
  vs2r.v v20, (t4)
  li t1, 9
  csrw vstart, t1
  vl1re8.v v22, (s1)
  li s0, 6
  vsetvli t0, s0, e16, m1, ta, mu
  vlseg3e16.v v24, (s1), v0.t
  addi t4, s4, 1600
  vsseg3e16.v v24, (t4)
  TEST_EXIT

  .data
  .balign 8
mask_bits: .8byte 0x6db6db6d5a5ac3c3
offsets: .4byte 12, 0, 40, 4, 40, 100, 8, 60
  .balign 64
src: RANDOM_DATA 160, 4, 31, 0xffffffff, 0
  OBUF
