# mask logic, vmsbf/vmsif/vmsof, viota, vid, vcpop, vfirst and the scalar moves

    .option norvc

    # Destination restored from fill, the whole group stored at s0 after the instruction
    .macro keep nregs
    vs\nregs\()r.v v8, (s0)
    addi s0, s0, 64 * \nregs
    .endm

    .macro setup sew, lmul, avl, start=0
    vl8re8.v v8, (s2)
    li t1, \avl
    vsetvli t0, t1, \sew, \lmul, tu, mu
    .if \start
    csrwi vstart, \start
    .endif
    .endm

    # Mask logic honours vstart; the set-before-first family and viota do not take one
    .macro mask_set sew, lmul, nregs, avl
    .irp op, vmand.mm, vmnand.mm, vmandn.mm, vmxor.mm, vmor.mm, vmnor.mm, vmorn.mm, vmxnor.mm
    setup \sew, \lmul, \avl
    \op v8, v16, v17
    keep 1
    .endr
    setup \sew, \lmul, \avl, 5
    vmxor.mm v8, v16, v17
    keep 1
    .irp op, vmsbf.m, vmsif.m, vmsof.m
    .irp source, v16, v17, v18
    setup \sew, \lmul, \avl
    \op v8, \source
    keep 1
    setup \sew, \lmul, \avl
    \op v8, \source, v0.t
    keep 1
    .endr
    .endr
    setup \sew, \lmul, \avl
    viota.m v8, v16
    keep \nregs
    setup \sew, \lmul, \avl
    viota.m v8, v17, v0.t
    keep \nregs
    setup \sew, \lmul, \avl
    vid.v v8
    keep \nregs
    setup \sew, \lmul, \avl
    vid.v v8, v0.t
    keep \nregs
    setup \sew, \lmul, \avl, 3
    vid.v v8, v0.t
    keep \nregs
    .irp source, v16, v17, v18
    setup \sew, \lmul, \avl
    vcpop.m a1, \source
    vfirst.m a2, \source
    vcpop.m a3, \source, v0.t
    vfirst.m a4, \source, v0.t
    .endr
    .endm

    # Scalar moves: element 0 only, sign extension and NaN boxing
    .macro move_set sew, nregs
    setup \sew, m1, 5
    vmv.s.x v8, s3
    keep 1
    setup \sew, m1, 0
    vmv.s.x v8, s3
    keep 1
    setup \sew, m1, 5, 5
    vmv.s.x v8, s3
    keep 1
    setup \sew, m8, 0
    vmv.x.s a1, v17
    .endm

    .macro fmove_set sew
    setup \sew, m1, 5
    vfmv.s.f v8, fs0
    keep 1
    setup \sew, m1, 5
    vfmv.s.f v8, fs1
    keep 1
    setup \sew, m1, 0
    vfmv.s.f v8, fs0
    keep 1
    setup \sew, m2, 3
    vfmv.f.s fa1, v17
    fsd fa1, 0(s0)
    addi s0, s0, 8
    setup \sew, m1, 0
    vfmv.f.s fa2, v18
    fsd fa2, 0(s0)
    addi s0, s0, 8
    .endm

    .text
    .globl _start
_start:
    la s0, out
    la s2, fill
    li s3, 0x8123456789abcd8f
    la a0, masks
    vl1re8.v v0, (a0)
    vl1re8.v v16, (a0)
    addi a0, a0, 64
    vl1re8.v v17, (a0)
    addi a0, a0, 64
    vl1re8.v v18, (a0)

    mask_set e8, mf8, 1, 8
    mask_set e8, m1, 1, 64
    mask_set e8, m4, 4, 200
    mask_set e8, m8, 8, 512
    mask_set e16, mf2, 1, 13
    mask_set e16, m8, 8, 256
    mask_set e32, m2, 2, 31
    mask_set e64, m1, 1, 8
    mask_set e64, m8, 8, 61

    move_set e8, 1
    move_set e16, 1
    move_set e32, 1
    move_set e64, 1

    li t2, 0xffffffffffff3555
    fmv.d.x fs0, t2
    li t2, 0xfffffffe00003555
    fmv.d.x fs1, t2
    fmove_set e16
    li t2, 0xffffffffc0490fdb
    fmv.d.x fs0, t2
    li t2, 0x7fffffffc0490fdb
    fmv.d.x fs1, t2
    fmove_set e32
    li t2, 0x400921fb54442d18
    fmv.d.x fs0, t2
    fmove_set e64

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
    .rept 512
    .byte 0xa0 ^ (i & 0x1f) ^ ((i >> 5) << 1)
    .set i, i + 1
    .endr

    # v0 and v16 (dense), v17 (sparse, first bit late), v18 (all zero)
masks:
    .set i, 0
    .rept 64
    .byte ((i * 0x9d + 0x3b) ^ (i >> 1)) & 0xff
    .set i, i + 1
    .endr
    .set i, 0
    .rept 64
    .if i < 3
    .byte 0
    .else
    .byte (1 << (i % 8)) & ((i * 0x35) >> 2)
    .endif
    .set i, i + 1
    .endr
    .rept 64
    .byte 0
    .endr
    .balign 64
out:
    .space 64 * 800
    .balign 64
data_end:
