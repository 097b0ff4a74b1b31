# vrgather, vrgatherei16 and vcompress at every SEW and a spread of LMUL, masked and with vstart

    .option norvc

    # v8 group restored from fill, one instruction from v16 with indices in v24, stored at s0
    .macro gather op, sew, lmul, nregs, avl, operand, mask=u, start=0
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

    .macro gather_x sew, lmul, nregs, avl, index, mask=u
    li t2, \index
    gather vrgather.vx, \sew, \lmul, \nregs, \avl, t2, \mask
    .endm

    # vcompress with the mask in v1, v2 or v3
    .macro compress sew, lmul, nregs, avl, mask_reg
    vl8re8.v v8, (s2)
    li t1, \avl
    vsetvli t0, t1, \sew, \lmul, tu, mu
    vcompress.vm v8, v16, \mask_reg
    vs\nregs\()r.v v8, (s0)
    addi s0, s0, 64 * \nregs
    .endm

    # Indices of width SEW come from the table of that width, 16-bit ones from index16
    .macro gather_set sew, lmul, nregs, avl, vlmax, table
    la a0, \table
    vl8re8.v v24, (a0)
    gather vrgather.vv, \sew, \lmul, \nregs, \avl, v24
    gather vrgather.vv, \sew, \lmul, \nregs, \avl, v24, m
    gather vrgather.vv, \sew, \lmul, \nregs, \avl, v24, u, 3
    .irp index, 0, 1, \vlmax-1, \vlmax, 0x100000000, -1
    gather_x \sew, \lmul, \nregs, \avl, \index
    .endr
    gather_x \sew, \lmul, \nregs, \avl, 2, m
    gather vrgather.vi, \sew, \lmul, \nregs, \avl, 0
    gather vrgather.vi, \sew, \lmul, \nregs, \avl, 7
    gather vrgather.vi, \sew, \lmul, \nregs, \avl, 31, m
    compress \sew, \lmul, \nregs, \avl, v1
    compress \sew, \lmul, \nregs, \avl, v2
    compress \sew, \lmul, \nregs, \avl, v3
    .endm

    .macro ei16_set sew, lmul, nregs, avl
    la a0, index16
    vl8re8.v v24, (a0)
    gather vrgatherei16.vv, \sew, \lmul, \nregs, \avl, v24
    gather vrgatherei16.vv, \sew, \lmul, \nregs, \avl, v24, m
    gather vrgatherei16.vv, \sew, \lmul, \nregs, \avl, v24, u, 1
    .endm

    .text
    .globl _start
_start:
    la s0, out
    la s2, fill
    la a0, source
    vl8re8.v v16, (a0)
    la a0, masks
    vl1re8.v v0, (a0)
    vl1re8.v v1, (a0)
    addi a0, a0, 64
    vl1re8.v v2, (a0)
    addi a0, a0, 64
    vl1re8.v v3, (a0)

    gather_set e8, mf8, 1, 7, 8, index8
    gather_set e8, m1, 1, 60, 64, index8
    gather_set e8, m4, 4, 256, 256, index8
    gather_set e8, m8, 8, 509, 512, index8
    gather_set e16, mf4, 1, 8, 8, index16
    gather_set e16, m2, 2, 50, 64, index16
    gather_set e16, m8, 8, 256, 256, index16
    gather_set e32, mf2, 1, 8, 8, index32
    gather_set e32, m4, 4, 63, 64, index32
    gather_set e64, m1, 1, 5, 8, index64
    gather_set e64, m8, 8, 64, 64, index64

    ei16_set e8, mf8, 1, 8
    ei16_set e8, m2, 2, 100
    ei16_set e8, m4, 4, 256
    ei16_set e16, m1, 1, 31
    ei16_set e16, m8, 8, 256
    ei16_set e32, m2, 2, 30
    ei16_set e64, m1, 1, 8
    ei16_set e64, m8, 8, 64

    # vl = 0 writes nothing
    gather_x e32, m1, 1, 0, 1
    compress e32, m1, 1, 0, v1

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

    # Mostly small indices, with some at the top of each width
index8:
    .set i, 0
    .rept 512
    .if (i % 11) == 5
    .byte 0xff
    .else
    .byte (i * 29 + 7) % 80
    .endif
    .set i, i + 1
    .endr
index16:
    .set i, 0
    .rept 256
    .if (i % 13) == 4
    .hword 0xffff
    .elseif (i % 13) == 9
    .hword 0x8001
    .else
    .hword (i * 53 + 3) % 300
    .endif
    .set i, i + 1
    .endr
index32:
    .set i, 0
    .rept 128
    .if (i % 7) == 3
    .word 0x80000002
    .elseif (i % 7) == 6
    .word 0x00010001
    .else
    .word (i * 19 + 1) % 90
    .endif
    .set i, i + 1
    .endr
index64:
    .set i, 0
    .rept 64
    .if (i % 5) == 2
    .dword 0x100000001
    .elseif (i % 5) == 4
    .dword 0x8000000000000003
    .else
    .dword (i * 7 + 2) % 12
    .endif
    .set i, i + 1
    .endr

    # v0, then a sparse and a dense mask for vcompress (v1 is v0's copy)
masks:
    .set i, 0
    .rept 64
    .byte ((i * 0x9d + 0x3b) ^ (i >> 1)) & 0xff
    .set i, i + 1
    .endr
    .set i, 0
    .rept 64
    .byte (1 << (i % 8)) & ((i * 0x35) >> 2)
    .set i, i + 1
    .endr
    .set i, 0
    .rept 64
    .byte 0xff ^ (1 << ((i * 3) % 8))
    .set i, i + 1
    .endr
    .balign 64
out:
    .space 64 * 900
    .balign 64
data_end:
