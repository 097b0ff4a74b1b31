# loads feeding permutations at once, and stores overlapping the loads around them

    .option norvc

    # One configuration. a0 walks the buffer: unit-stride, strided, indexed and segment
    # accesses read and write overlapping bytes back to back, and every load result goes
    # straight into a slide, gather, compress, reduction or scalar move.
    .macro mchain sew, lmul, avl, base, shift, nf, ebytes, fielda=0, fieldb=0
    li t1, \avl
    vsetvli t0, t1, e\sew, m\lmul, tu, mu
    la a0, buf + \base

    # unit-stride load into a slide and a reduction, then a store over its tail
    vle\sew\().v v8, (a0)
    vslideup.vx v16, v8, s4
    vredsum.vs v4, v8, v5
    vmv.x.s a1, v4
    vse\sew\().v v16, (a0)
    vle\sew\().v v24, (a0), v0.t
    vslidedown.vx v8, v24, s5
    addi a2, a0, 3 * \ebytes
    vse\sew\().v v8, (a2)
    vle8.v v16, (a0)
    vredxor.vs v5, v16, v4

    # strided load, slide, store on the same stride one element on, load again
    addi a2, a0, 1024
    li t2, 3 * \ebytes
    vlse\sew\().v v8, (a2), t2
    vslide1down.vx v16, v8, a1
    addi a3, a2, \ebytes
    vsse\sew\().v v16, (a3), t2
    vlse\sew\().v v24, (a2), t2, v0.t
    vmsltu.vx v1, v24, s8
    vcompress.vm v8, v24, v1
    vse\sew\().v v8, (a3)
    li t2, -2 * \ebytes
    addi a3, a2, 512
    vlse\sew\().v v16, (a3), t2
    vredmaxu.vs v4, v16, v5
    vmv.x.s a1, v4
    vlse\sew\().v v24, (a2), zero
    vrgather.vx v8, v24, a1

    # indices from viota and vid straight into indexed accesses
    viota.m v16, v1
    vsll.vi v16, v16, \shift
    li t4, 2048
    add a3, a0, t4
    vluxei\sew\().v v24, (a3), v16
    vredsum.vs v6, v24, v4
    vsoxei\sew\().v v8, (a3), v16
    vloxei\sew\().v v24, (a3), v16, v0.t
    vslide1up.vx v8, v24, a1
    vid.v v24
    vsll.vi v24, v24, \shift
    # SEW 8 indices repeat past 256 elements, so that store is ordered
    .if \sew == 8
    vsoxei\sew\().v v8, (a3), v24
    .else
    vsuxei\sew\().v v8, (a3), v24
    .endif
    vluxei\sew\().v v16, (a3), v24
    vrgather.vv v8, v16, v24

    # index groups and v0 made by the permutation unit and read at once by the probe
    vslide1down.vx v16, v24, zero
    vluxei\sew\().v v8, (a3), v16
    vrgather.vi v16, v24, 3
    vloxei\sew\().v v8, (a3), v16, v0.t
    vmsbf.m v2, v1
    vmxor.mm v0, v1, v2
    vle\sew\().v v8, (a0), v0.t
    vmsif.m v0, v2
    li t2, \ebytes
    vsse\sew\().v v16, (a3), t2, v0.t
    vlse\sew\().v v8, (a3), t2
    vmv.x.s a4, v8
    andi a4, a4, 0x1f8
    add a4, a4, a3
    vle\sew\().v v16, (a4)
    vredminu.vs v7, v16, v6
    vmv.x.s a5, v7
    add s10, s10, a5

    # loads of every form back to back, then stores, then a load over what they wrote
    li t2, 5 * \ebytes
    li t5, -\ebytes
    vlse\sew\().v v8, (a0), t2
    vluxei\sew\().v v16, (a3), v24
    vle\sew\().v v8, (a3)
    vlse\sew\().v v16, (a3), t5
    vloxei\sew\().v v8, (a0), v24, v0.t
    vlse\sew\().v v16, (a0), zero
    vredsum.vs v4, v16, v4
    vredsum.vs v5, v8, v4
    vsse\sew\().v v8, (a0), t2
    vsoxei\sew\().v v16, (a3), v24
    vse\sew\().v v8, (a3)
    vsse\sew\().v v16, (a3), t5, v0.t
    vle\sew\().v v8, (a3)
    vslide1up.vx v16, v8, a5
    vredmax.vs v5, v16, v5

    # fault-only-first load into a reduction and a read of vl
    addi a2, a0, 1536
    vle\sew\()ff.v v24, (a2)
    vredsum.vs v4, v24, v7
    csrr t3, vl
    add s10, s10, t3
    # every element but 0 active, so a fault on the page trims the next load at element 1
    vid.v v16
    vmsne.vi v0, v16, 0
    vle\sew\()ff.v v16, (a2), v0.t
    vredor.vs v5, v16, v4, v0.t

    # segments: load, slide a field, store over it shifted by one element, load again
    .if \nf
    li t4, 2560
    add a2, a0, t4
    vlseg\nf\()e\sew\().v v8, (a2)
    vslidedown.vi v24, v\fielda, 1
    addi a3, a2, \ebytes
    vsseg\nf\()e\sew\().v v8, (a3)
    vlseg\nf\()e\sew\().v v16, (a2), v0.t
    vredsum.vs v4, v\fieldb, v4
    vmv.x.s a1, v4
    li t2, \nf * \ebytes + 8
    vlsseg\nf\()e\sew\().v v8, (a2), t2
    vcompress.vm v24, v8, v1
    vssseg\nf\()e\sew\().v v8, (a3), t2
    vlseg\nf\()e\sew\()ff.v v16, (a2)
    vredxor.vs v5, v16, v4
    .endif

    # store of a permutation result, loaded back at once
    vse\sew\().v v24, (a0)
    vl1re8.v v4, (a0)
    vredsum.vs v6, v24, v4
    vs1r.v v6, (a0)
    vle\sew\().v v8, (a0)
    vslideup.vi v16, v8, 1
    vs8r.v v16, (s0)
    addi s0, s0, 512
    .endm

    # FP side: loads into ordered and min/max reductions and FP slides
    .macro fchain sew, lmul, avl, base
    li t1, \avl
    vsetvli t0, t1, e\sew, m\lmul, tu, mu
    la a0, buf + \base
    vle\sew\().v v8, (a0)
    vfredosum.vs v4, v8, v5
    vfmv.f.s ft0, v4
    vfslide1down.vf v16, v8, ft0
    vse\sew\().v v16, (a0)
    vle\sew\().v v24, (a0), v0.t
    vfredmax.vs v5, v24, v4, v0.t
    li t2, 2 * (\sew / 8)
    vlse\sew\().v v8, (a0), t2
    vfredmin.vs v6, v8, v5
    vfmv.f.s ft1, v6
    vfslide1up.vf v24, v8, ft1
    vsse\sew\().v v24, (a0), t2
    vle\sew\().v v16, (a0)
    vfredosum.vs v7, v16, v6
    vs8r.v v16, (s0)
    addi s0, s0, 512
    .endm

    .text
    .globl _start
_start:
    la s0, out
    li s4, 5
    li s5, 2
    li s8, 0x7f7f7f7f7f7f7f7f
    li s10, 0
    la a0, fill
    vl8re8.v v8, (a0)
    vl8re8.v v16, (a0)
    vl8re8.v v24, (a0)
    la a0, masks
    vl4re8.v v0, (a0)
    vl4re8.v v4, (a0)

    mchain 8, 1, 64, 0, 1, 4, 1, 9, 17
    mchain 8, 2, 128, 4096, 1, 3, 1, 10, 18
    mchain 8, 4, 256, 8192, 1, 2, 1, 12, 20
    mchain 8, 8, 500, 12288, 1, 0, 1
    mchain 16, 1, 32, 200, 2, 8, 2, 9, 17
    mchain 16, 2, 61, 4296, 2, 4, 2, 10, 18
    mchain 16, 4, 128, 8392, 2, 2, 2, 12, 20
    mchain 16, 8, 256, 12488, 2, 0, 2
    mchain 32, 1, 16, 400, 3, 7, 4, 9, 17
    mchain 32, 2, 32, 4496, 3, 3, 4, 10, 18
    mchain 32, 4, 50, 8592, 3, 2, 4, 12, 20
    mchain 32, 8, 128, 12688, 3, 0, 4
    mchain 64, 1, 8, 600, 4, 5, 8, 9, 17
    mchain 64, 2, 16, 4696, 4, 4, 8, 10, 18
    mchain 64, 4, 29, 8792, 4, 2, 8, 12, 20
    mchain 64, 8, 64, 12888, 4, 0, 8

    la a0, fpdata
    vl8re8.v v8, (a0)
    fchain 16, 1, 32, 16384
    fchain 16, 8, 256, 16384
    fchain 32, 2, 32, 16896
    fchain 32, 8, 100, 16896
    fchain 64, 4, 32, 17408
    fchain 64, 8, 64, 17408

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
buf:
    .set i, 0
    .rept 2048
    .dword (i * 0x9e3779b97f4a7c15 + 0x0123456789abcdef) & 0xffffffffffffffff
    .set i, i + 1
    .endr
    # FP values of every width: small normal numbers of both signs
    .set i, 0
    .rept 64
    .hword 0x3c00 + ((i * 97) & 0x3ff), 0xbc00 + ((i * 61) & 0x7ff), 0x4100 + i, 0xc2e0 - i
    .set i, i + 1
    .endr
    .set i, 0
    .rept 64
    .word 0x3f800000 + ((i * 0x9e37) & 0x7fffff), 0xc0000000 + ((i * 0x51f1) & 0x3fffff)
    .set i, i + 1
    .endr
    .set i, 0
    .rept 64
    .dword 0x3ff0000000000000 + (i * 0x0000123456789abc), 0xc010000000000000 + (i << 40)
    .set i, i + 1
    .endr
    .space 1024
fill:
    .set i, 0
    .rept 512
    .byte (i * 37 + (i >> 8) * 101 + 11) & 0xff
    .set i, i + 1
    .endr
fpdata:
    .set i, 0
    .rept 256
    .hword 0x3800 + ((i * 131) & 0xfff)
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
    .space 512 * 24
    .balign 64
data_end:
