# vlm.v and vsm.v over mask lengths, and masks that come from vlm.v

    .option norvc

    # vlm.v and vsm.v at one vl, source and destination offsets in bytes
    .macro mask_copy avl, sew, lmul, from, to, reg
    li t1, \avl
    vsetvli t0, t1, \sew, \lmul, ta, ma
    la a2, masks + \from
    vlm.v \reg, (a2)
    la a3, out + \to
    vsm.v \reg, (a3)
    .endm

    .text
    .globl _start
_start:
    # prefill the registers so that the tails are visible
    la a0, fill
    vl8re8.v v0, (a0)
    vl8re8.v v8, (a0)
    vl8re8.v v16, (a0)
    vl8re8.v v24, (a0)

    # lengths around byte and register edges
    mask_copy 1, e8, m1, 0, 0, v1
    mask_copy 7, e8, m1, 1, 8, v2
    mask_copy 8, e16, m1, 2, 16, v3
    mask_copy 9, e32, m1, 3, 24, v4
    mask_copy 63, e8, m1, 4, 32, v5
    mask_copy 64, e8, m1, 5, 48, v6
    mask_copy 65, e8, m2, 6, 64, v7
    mask_copy 100, e32, m8, 7, 80, v9
    mask_copy 255, e8, m4, 8, 96, v10
    mask_copy 512, e8, m8, 9, 192, v11
    mask_copy 512, e8, m8, 0, 256, v12
    mask_copy 0, e8, m1, 10, 320, v13
    mask_copy 4, e16, mf4, 11, 328, v14
    mask_copy 33, e16, mf2, 12, 336, v15

    # same register, mask store then reload of the stored bytes
    mask_copy 77, e8, m1, 13, 352, v0
    la a3, out + 352
    vlm.v v31, (a3)
    la a3, out + 368
    vsm.v v31, (a3)

    # v0 from vlm.v masks loads and stores, both mask policies
    li t1, 128
    vsetvli t0, t1, e32, m8, ta, mu
    la a2, masks + 32
    vlm.v v0, (a2)
    la a2, words
    vle32.v v8, (a2), v0.t
    la a3, out + 384
    vse32.v v8, (a3)
    vsetvli t0, t1, e32, m8, ta, ma
    vle32.v v16, (a2), v0.t
    la a3, out + 896
    vse32.v v16, (a3), v0.t
    li t1, 13
    vsetvli t0, t1, e32, m1, tu, mu
    la a2, masks + 50
    vlm.v v0, (a2)
    la a2, words + 4
    vle32.v v24, (a2), v0.t
    la a3, out + 1408
    vs1r.v v24, (a3)

    # dump region and exit
    la a1, data_begin
    la a2, data_end
    sub a2, a2, a1
    li a0, 1
    li a7, 64
    ecall
    li a0, 0
    li a7, 93
    ecall

    .data
    .balign 64
data_begin:
masks:
    .set index, 0
    .rept 128
    .byte ((index * 0x6d + 0x3b) ^ (index >> 2)) & 0xff
    .set index, index + 1
    .endr
fill:
    .set index, 0
    .rept 512
    .byte 0xc0 | (index & 0x3f)
    .set index, index + 1
    .endr
words:
    .set index, 0
    .rept 132
    .word 0x10000 + index
    .set index, index + 1
    .endr
    .balign 64
out:
    .set index, 0
    .rept 1472 / 8
    .dword 0x5a5a5a5a00000000 | index
    .set index, index + 1
    .endr
    .balign 64
data_end:
