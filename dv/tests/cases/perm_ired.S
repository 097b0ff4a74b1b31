# integer reductions and widening sums at every SEW and a spread of LMUL, masked and with vl 0

    .option norvc

    # v8 restored from fill, vd = v8 from vs2 = v16 and vs1 = v24, v8 stored at s0
    .macro red op, sew, lmul, avl, mask=u
    vl1re8.v v8, (s2)
    li t1, \avl
    vsetvli t0, t1, \sew, \lmul, tu, mu
    .ifc \mask,m
    \op v8, v16, v24, v0.t
    .else
    \op v8, v16, v24
    .endif
    vs1r.v v8, (s0)
    addi s0, s0, 64
    .endm

    .macro red_set sew, lmul, avl
    .irp op, vredsum.vs, vredand.vs, vredor.vs, vredxor.vs, vredminu.vs, vredmin.vs, vredmaxu.vs, vredmax.vs
    red \op, \sew, \lmul, \avl
    red \op, \sew, \lmul, \avl, m
    .endr
    .endm

    .macro wred_set sew, lmul, avl
    .irp op, vwredsumu.vs, vwredsum.vs
    red \op, \sew, \lmul, \avl
    red \op, \sew, \lmul, \avl, m
    .endr
    .endm

    # Sources from one table, vs1 from another, for each pass
    .macro sources data, scalar
    la a0, \data
    vl8re8.v v16, (a0)
    la a0, \scalar
    vl1re8.v v24, (a0)
    .endm

    .text
    .globl _start
_start:
    la s0, out
    la s2, fill
    la a0, masks
    vl1re8.v v0, (a0)

    .irp pass, 0, 1
    .if \pass == 0
    sources extremes, scalars
    .else
    sources mixed, scalars + 64
    .endif
    red_set e8, mf8, 8
    red_set e8, m1, 61
    red_set e8, m8, 512
    red_set e16, mf4, 3
    red_set e16, m2, 64
    red_set e16, m8, 255
    red_set e32, mf2, 8
    red_set e32, m4, 50
    red_set e64, m1, 8
    red_set e64, m8, 63
    wred_set e8, mf8, 8
    wred_set e8, m4, 200
    wred_set e8, m8, 512
    wred_set e16, mf2, 16
    wred_set e16, m8, 256
    wred_set e32, m1, 16
    wred_set e32, m8, 127
    .endr

    # vl = 0 writes nothing, a mask with no active element gives vs1[0]
    red vredsum.vs, e32, m1, 0
    red vwredsum.vs, e16, m1, 0
    la a0, masks + 64
    vl1re8.v v0, (a0)
    red vredmax.vs, e16, m2, 40, m
    red vwredsumu.vs, e8, m1, 64, m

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
fill:
    .set i, 0
    .rept 64
    .byte 0xa0 ^ i
    .set i, i + 1
    .endr

    # Sign bits set and clear, maxima and minima of every width
extremes:
    .set i, 0
    .rept 16
    .dword 0x7fff80007f807fff ^ (i * 0x0101010101010101), 0x8000ffff0080ff80 + i
    .dword 0x00017ffe80017f01 - i, 0xffffffffffffffff ^ (i << 7)
    .set i, i + 1
    .endr
mixed:
    .set i, 0
    .rept 512
    .byte (i * 37 + (i >> 8) * 101 + 11) & 0xff
    .set i, i + 1
    .endr
scalars:
    .dword 0x8000000000000000, 0x0123456789abcdef, 0, 0, 0, 0, 0, 0
    .dword 0x7ffffffffffffff1, 0xfedcba9876543210, 0, 0, 0, 0, 0, 0
masks:
    .set i, 0
    .rept 64
    .byte ((i * 0x9d + 0x3b) ^ (i >> 1)) & 0xff
    .set i, i + 1
    .endr
    .rept 64
    .byte 0
    .endr
    .balign 64
out:
    .space 64 * 480
    .balign 64
data_end:
