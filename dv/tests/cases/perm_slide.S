# slides at every SEW and a spread of LMUL, offsets at and past VLMAX, masked, vstart

    .option norvc

    # v8 group restored from fill, one slide from v16, the whole group stored at s0
    .macro slide op, sew, lmul, nregs, avl, operand, mask=u, start=0
    vl8re8.v v8, (s2)
    li t1, \avl
    vsetvli t0, t1, \sew, \lmul, tu, mu
    .if \start
    csrwi vstart, \start
    .endif
    .ifc \mask,m
    \op v8, v16, \operand, v0.t
    .else
    \op v8, v16, \operand
    .endif
    vs\nregs\()r.v v8, (s0)
    addi s0, s0, 64 * \nregs
    .endm

    .macro slide_x op, sew, lmul, nregs, avl, offset, mask=u, start=0
    li t2, \offset
    slide \op, \sew, \lmul, \nregs, \avl, t2, \mask, \start
    .endm

    # One configuration: avl below VLMAX so that the tail shows
    .macro slide_set sew, lmul, nregs, avl, vlmax
    .irp off, 0, 1, 5, \vlmax-1, \vlmax, \vlmax+3, -1
    slide_x vslideup.vx, \sew, \lmul, \nregs, \avl, \off
    slide_x vslidedown.vx, \sew, \lmul, \nregs, \avl, \off
    .endr
    slide_x vslideup.vx, \sew, \lmul, \nregs, \avl, 0x100000001
    slide_x vslidedown.vx, \sew, \lmul, \nregs, \avl, 0x100000001
    slide vslideup.vi, \sew, \lmul, \nregs, \avl, 3
    slide vslideup.vi, \sew, \lmul, \nregs, \avl, 31
    slide vslidedown.vi, \sew, \lmul, \nregs, \avl, 0
    slide vslidedown.vi, \sew, \lmul, \nregs, \avl, 31
    slide vslide1up.vx, \sew, \lmul, \nregs, \avl, s3
    slide vslide1down.vx, \sew, \lmul, \nregs, \avl, s3
    slide_x vslideup.vx, \sew, \lmul, \nregs, \avl, 2, m
    slide_x vslidedown.vx, \sew, \lmul, \nregs, \avl, 2, m
    slide vslide1up.vx, \sew, \lmul, \nregs, \avl, s3, m
    slide vslide1down.vx, \sew, \lmul, \nregs, \avl, s3, m
    slide_x vslideup.vx, \sew, \lmul, \nregs, \avl, 1, u, 2
    slide_x vslidedown.vx, \sew, \lmul, \nregs, \avl, 1, m, 3
    slide vslide1up.vx, \sew, \lmul, \nregs, \avl, s3, u, 1
    slide vslide1down.vx, \sew, \lmul, \nregs, \avl, s3, u, 1
    .endm

    # vfslide1up and vfslide1down with a boxed and, below 64 bits, an unboxed scalar
    .macro fslide_set sew, lmul, nregs, avl
    slide vfslide1up.vf, \sew, \lmul, \nregs, \avl, fs0
    slide vfslide1down.vf, \sew, \lmul, \nregs, \avl, fs0
    slide vfslide1up.vf, \sew, \lmul, \nregs, \avl, fs1, m
    slide vfslide1down.vf, \sew, \lmul, \nregs, \avl, fs1, m
    slide vfslide1down.vf, \sew, \lmul, \nregs, \avl, fs2, u, 2
    .endm

    .text
    .globl _start
_start:
    la s0, out
    la s2, fill
    li s3, 0x8123456789abcdef
    la a0, source
    vl8re8.v v16, (a0)
    la a0, masks
    vl1re8.v v0, (a0)

    slide_set e8, mf8, 1, 7, 8
    slide_set e8, m1, 1, 60, 64
    slide_set e8, m8, 8, 509, 512
    slide_set e16, mf4, 1, 8, 8
    slide_set e16, m2, 2, 50, 64
    slide_set e32, mf2, 1, 8, 8
    slide_set e32, m4, 4, 63, 64
    slide_set e64, m1, 1, 5, 8
    slide_set e64, m8, 8, 64, 64

    # vl = 0 writes nothing
    slide_x vslideup.vx, e32, m1, 1, 0, 1
    slide_x vslidedown.vx, e32, m1, 1, 0, 1
    slide vslide1down.vx, e16, m1, 1, 0, s3

    # FP scalars: boxed FP16 and FP32, an unboxed one, and FP64
    li t2, 0xffffffffffffbc00
    fmv.d.x fs0, t2
    li t2, 0xffffffff0000c000
    fmv.d.x fs1, t2
    li t2, 0x12345678
    fmv.d.x fs2, t2
    fslide_set e16, m1, 1, 30
    fslide_set e16, m4, 4, 128
    li t2, 0xffffffff3fc00000
    fmv.d.x fs0, t2
    li t2, 0xffff0000ffffc000
    fmv.d.x fs1, t2
    fslide_set e32, mf2, 1, 7
    fslide_set e32, m2, 2, 32
    li t2, 0xc008000000000000
    fmv.d.x fs0, t2
    fmv.d.x fs1, t2
    fslide_set e64, m1, 1, 8
    fslide_set e64, m8, 8, 61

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
source:
    .set i, 0
    .rept 512
    .byte (i * 37 + (i >> 8) * 101 + 11) & 0xff
    .set i, i + 1
    .endr
fill:
    .set i, 0
    .rept 512
    .byte 0xa0 ^ (i & 0x1f) ^ ((i >> 5) << 1)
    .set i, i + 1
    .endr
masks:
    .set i, 0
    .rept 64
    .byte ((i * 0x9d + 0x3b) ^ (i >> 1)) & 0xff
    .set i, i + 1
    .endr
    .balign 64
out:
    .space 64 * 1000
    .balign 64
data_end:
