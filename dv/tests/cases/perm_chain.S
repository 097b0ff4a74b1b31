# dependent permutation chains at every SEW and LMUL: each instruction reads the one before

    .option norvc

    .macro keep_groups
    vs8r.v v8, (s0)
    vs8r.v v16, (s1)
    vs4r.v v4, (s11)
    addi s0, s0, 512
    addi s1, s1, 512
    addi s11, s11, 256
    .endm

    # Integer chain over the groups v8, v16 and v24 with masks in v1 to v3 and reduction
    # scalars in v4 to v7. vl changes to avl2 half way and, where the group allows it,
    # SEW and LMUL double for a few instructions at the same vl.
    .macro ichain sew, lmul, avl1, avl2, indexmask, wsew=0, wlmul=0
    li t1, \avl1
    vsetvli t0, t1, e\sew, m\lmul, tu, mu

    # slides, each from the one before
    vadd.vx v8, v8, s3
    vslideup.vx v16, v8, s4
    vslidedown.vx v24, v16, s5, v0.t
    vslide1up.vx v8, v24, s6
    vslide1down.vx v16, v8, s7, v0.t
    srli t3, t1, 1
    vsetvli zero, t3, e\sew, m\lmul, tu, mu
    vslideup.vi v24, v16, 7, v0.t
    vsetvli zero, t1, e\sew, m\lmul, tu, mu
    vslidedown.vi v8, v24, 1

    # gathers on indices made by the ALU from the previous result
    li t2, \indexmask
    vand.vx v24, v8, t2
    vrgather.vv v16, v8, v24
    vrgather.vv v8, v16, v24, v0.t
    vrgather.vx v24, v8, s4
    vrgather.vi v16, v24, 5, v0.t
    .if (\sew > 8) || (\lmul < 8)
    vrgatherei16.vv v8, v16, v24
    .else
    vrgather.vv v8, v16, v24
    .endif

    # compress on a mask the ALU made from the gather result
    vmsltu.vx v1, v8, s8
    vcompress.vm v24, v8, v1
    vmsne.vi v0, v24, 0
    vcompress.vm v16, v24, v0

    # in place, and overwritten while the one before may still read it
    vslidedown.vx v16, v16, s5
    vslide1down.vx v24, v24, s7, v0.t
    vrgather.vv v8, v16, v24
    vslide1up.vx v16, v24, s6
    vredsum.vs v24, v24, v8
    vredmaxu.vs v24, v24, v24
    vmand.mm v1, v1, v0
    vmor.mm v2, v1, v2

    # one group written by several instructions in a row
    vslideup.vx v16, v8, s4
    vslidedown.vx v16, v24, s5, v0.t
    vrgather.vv v16, v8, v24
    vcompress.vm v16, v8, v1
    vredsum.vs v4, v16, v5
    vredmax.vs v4, v8, v5
    vid.v v16, v0.t
    vslide1up.vx v24, v16, s6

    # reductions, each taking the last one's result as vs1
    vredsum.vs v4, v16, v5
    vredmaxu.vs v5, v24, v4, v0.t
    vredxor.vs v4, v16, v5
    addi t3, t1, -3
    vsetvli zero, t3, e\sew, m\lmul, tu, mu
    vredminu.vs v5, v8, v4
    vsetvli zero, t1, e\sew, m\lmul, tu, mu
    vredmin.vs v4, v24, v5, v0.t
    vredmax.vs v5, v16, v4
    vredand.vs v4, v8, v5
    vredor.vs v5, v24, v4, v0.t

    # one kind after another, each reading the last result
    vredsum.vs v4, v16, v5
    vredsum.vs v5, v24, v4
    vredsum.vs v4, v8, v5, v0.t
    vredsum.vs v4, v16, v4
    vredmaxu.vs v5, v24, v4
    vredmaxu.vs v5, v8, v5, v0.t
    .if \sew < 64
    vwredsumu.vs v6, v8, v5
    vwredsumu.vs v6, v16, v6
    vwredsum.vs v7, v24, v6, v0.t
    vwredsum.vs v6, v8, v7
    .endif

    # results of the unit as the next one's group, index and mask
    vredsum.vs v24, v16, v4
    vslide1down.vx v8, v24, s7
    vmv.s.x v16, a0
    vslideup.vi v24, v16, 2
    vid.v v16
    vrgather.vv v8, v24, v16
    viota.m v16, v1
    vrgather.vv v24, v8, v16, v0.t
    vmsif.m v0, v2
    vslidedown.vx v8, v24, s5, v0.t
    vcompress.vm v16, v8, v0
    vcompress.vm v24, v16, v2

    # scalar result used at once for the next offset and scalar operand
    vmv.x.s a0, v5
    andi a1, a0, 31
    vslidedown.vx v8, v16, a1
    xor a2, a0, s9
    vmv.s.x v6, a2
    vredsum.vs v7, v8, v6, v0.t
    vmv.x.s a3, v7
    add s10, s10, a3
    vadd.vx v24, v8, a3

    # widening sums, then SEW and LMUL doubled at the same vl
    .if \sew < 64
    vwredsumu.vs v6, v24, v7
    vwredsum.vs v7, v16, v6, v0.t
    .if \lmul < 8
    vsetvli zero, zero, e\wsew, m\wlmul, tu, mu
    vmv.x.s a4, v7
    vredsum.vs v6, v16, v7
    vslide1down.vx v24, v16, a4
    vredmaxu.vs v7, v24, v6
    li t1, \avl1
    vsetvli t0, t1, e\sew, m\lmul, tu, mu
    .endif
    .endif

    # new vl, then the mask family, each from the one before
    li t1, \avl2
    vsetvli t0, t1, e\sew, m\lmul, tu, mu
    vredsum.vs v4, v24, v7
    vmseq.vx v1, v24, a3
    vmsltu.vx v1, v16, s9
    vmsbf.m v2, v1
    vmsif.m v3, v2, v0.t
    vmsof.m v2, v3
    vmsif.m v3, v1
    vmsbf.m v2, v3, v0.t
    vmxor.mm v1, v2, v3
    vmnand.mm v2, v1, v3
    vmsof.m v3, v2, v0.t
    viota.m v8, v1
    viota.m v16, v2, v0.t
    vid.v v24, v0.t
    vadd.vv v24, v24, v8
    vredsum.vs v5, v24, v4
    vcpop.m a2, v1
    vslideup.vx v8, v24, a2
    vcpop.m a3, v2, v0.t
    vfirst.m a4, v3
    vfirst.m a5, v2, v0.t
    add a3, a3, a4
    add a3, a3, a5
    vslide1up.vx v16, v8, a3
    vmv.x.s a0, v16
    add s10, s10, a0
    vmv.s.x v4, s10
    vredxor.vs v6, v16, v4
    vmsgtu.vx v0, v8, s8

    # scalar results back to back
    vcpop.m a0, v1
    vfirst.m a1, v2, v0.t
    vmv.x.s a2, v24
    vredsum.vs v4, v8, v4
    vmv.x.s a3, v4
    vcpop.m a4, v3, v0.t
    vfirst.m a5, v1
    vmv.x.s a6, v16
    add s10, s10, a6
    keep_groups
    .endm

    # FP chain. The unordered sums see only integers from -2 to 1, so every order of
    # addition gives one result, and the ordered sum, min and max take any data.
    .macro fchain sew, lmul, avl, wsew=0
    li t1, \avl
    vsetvli t0, t1, e\sew, m\lmul, tu, mu
    vand.vi v8, v8, 3
    vadd.vi v8, v8, -2
    vfcvt.f.x.v v16, v8
    vfslide1down.vf v24, v16, fs0
    vfmv.s.f v5, fs1
    vfredusum.vs v4, v24, v5
    vfredusum.vs v6, v16, v4, v0.t
    vfmv.f.s ft0, v6
    vfslide1up.vf v8, v24, ft0
    vfredusum.vs v5, v8, v6
    vfslide1down.vf v8, v8, fs0
    vfmacc.vv v24, v16, v8
    vfredosum.vs v4, v24, v5
    vfredmax.vs v6, v24, v4, v0.t
    vfredmin.vs v5, v16, v6
    vfmv.f.s ft1, v5
    fmv.x.d t2, ft1
    add s10, s10, t2
    vfslide1down.vf v16, v24, ft1, v0.t
    vfmul.vv v8, v16, v24
    vfredosum.vs v7, v8, v5, v0.t
    vrgather.vv v24, v8, v16
    vfredmax.vs v4, v24, v7
    vfmv.f.s ft2, v4
    vfmv.s.f v6, ft2
    vfredmin.vs v5, v8, v6, v0.t
    vfredmax.vs v6, v24, v5
    vfredmax.vs v4, v16, v6, v0.t
    vfredmin.vs v6, v8, v4
    vfredmin.vs v6, v24, v6
    vfredosum.vs v4, v8, v6
    vfredosum.vs v4, v24, v4, v0.t
    .if \sew < 64
    vsetivli zero, 1, e\wsew, m1, tu, mu
    vfmv.s.f v7, fs2
    vsetvli t0, t1, e\sew, m\lmul, tu, mu
    vand.vi v8, v8, 3
    vadd.vi v8, v8, -2
    vfcvt.f.x.v v16, v8
    vfwredusum.vs v6, v16, v7
    vfwredusum.vs v7, v16, v6, v0.t
    vfwredosum.vs v6, v24, v7
    vmv.x.s a0, v6
    add s10, s10, a0
    .endif
    vfmv.f.s ft3, v5
    vfmerge.vfm v16, v24, ft3, v0
    vcompress.vm v8, v16, v0
    vfredosum.vs v4, v8, v5
    vfmv.f.s ft4, v4
    vfredmax.vs v6, v8, v4
    vfmv.f.s ft5, v6
    vmv.x.s a0, v5
    vfmv.f.s ft6, v16
    keep_groups
    .endm

    .text
    .globl _start
_start:
    la s0, out
    la s1, out + 512 * 40
    la s11, out + 1024 * 40
    li s3, 0x3c0f5a9600ff7e81
    li s4, 3
    li s5, 1
    li s6, 0x8123456789abcdef
    li s7, -2
    li s8, 0x1f2f3f4f5f6f7f8f
    li s9, 0x40
    li s10, 0
    la a0, source
    vl8re8.v v8, (a0)
    addi a0, a0, 512
    vl8re8.v v16, (a0)
    addi a0, a0, 512
    vl8re8.v v24, (a0)
    la a0, masks
    vl4re8.v v0, (a0)
    vl4re8.v v4, (a0)

    ichain 8, 1, 64, 37, 127, 16, 2
    ichain 8, 2, 100, 128, 255, 16, 4
    ichain 8, 4, 256, 3, 255, 16, 8
    ichain 8, 8, 512, 300, 255
    ichain 16, 1, 32, 17, 63, 32, 2
    ichain 16, 2, 50, 64, 127, 32, 4
    ichain 16, 4, 128, 0, 255, 32, 8
    ichain 16, 8, 256, 255, 511
    ichain 32, 1, 16, 1, 31, 64, 2
    ichain 32, 2, 29, 32, 63, 64, 4
    ichain 32, 4, 64, 40, 127, 64, 8
    ichain 32, 8, 128, 127, 255
    ichain 64, 1, 8, 5, 15
    ichain 64, 2, 16, 9, 31
    ichain 64, 4, 31, 32, 63
    ichain 64, 8, 64, 64, 127

    # FP scalars: 1.0, -2.0 at SEW, and 2.0 at twice SEW
    li t2, 0xffffffffffff3c00
    fmv.d.x fs0, t2
    li t2, 0xffffffffffffc000
    fmv.d.x fs1, t2
    li t2, 0xffffffff40000000
    fmv.d.x fs2, t2
    fchain 16, 1, 32, 32
    fchain 16, 2, 61, 32
    fchain 16, 4, 128, 32
    fchain 16, 8, 128, 32
    li t2, 0xffffffff3f800000
    fmv.d.x fs0, t2
    li t2, 0xffffffffc0000000
    fmv.d.x fs1, t2
    li t2, 0x4000000000000000
    fmv.d.x fs2, t2
    fchain 32, 1, 16, 64
    fchain 32, 2, 32, 64
    fchain 32, 4, 57, 64
    fchain 32, 8, 128, 64
    li t2, 0x3ff0000000000000
    fmv.d.x fs0, t2
    li t2, 0xc000000000000000
    fmv.d.x fs1, t2
    fchain 64, 1, 8
    fchain 64, 2, 13
    fchain 64, 4, 32
    fchain 64, 8, 64

    la a0, result
    sd s10, 0(a0)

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
    .rept 1536
    .byte (i * 37 + (i >> 8) * 101 + 11) & 0xff
    .set i, i + 1
    .endr
masks:
    .set i, 0
    .rept 256
    .byte ((i * 0x9d + 0x3b) ^ (i >> 1)) & 0xff
    .set i, i + 1
    .endr
result:
    .dword 0
    .balign 64
out:
    .space 1280 * 40
    .balign 64
data_end:
