# fault-only-first loads, unit-stride and segment, with vl read back after each

    .option norvc
    .text
    .globl _start

.macro FF sew, lmul, eew, avl, soff, doff, vd, masked=0, vstart=0
    li a5, \avl
    vsetvli t0, a5, e\sew, m\lmul, tu, mu
    li t2, \soff
    add a0, s0, t2
    li t2, \doff
    add a1, s1, t2
    .if \vstart
    li t2, \vstart
    csrw vstart, t2
    .endif
    .if \masked
    vle\eew\()ff.v v\vd, (a0), v0.t
    .else
    vle\eew\()ff.v v\vd, (a0)
    .endif
    csrr t3, vl
    vse\eew\().v v\vd, (a1)
.endm

.macro FFSEG nf, sew, lmul, eew, avl, soff, doff, masked=0, vstart=0
    li a5, \avl
    vsetvli t0, a5, e\sew, m\lmul, tu, mu
    li t2, \soff
    add a0, s0, t2
    li t2, \doff
    add a1, s1, t2
    .if \vstart
    li t2, \vstart
    csrw vstart, t2
    .endif
    .if \masked
    vlseg\nf\()e\eew\()ff.v v8, (a0), v0.t
    .else
    vlseg\nf\()e\eew\()ff.v v8, (a0)
    .endif
    csrr t3, vl
    vsseg\nf\()e\eew\().v v8, (a1)
.endm

_start:
    la s0, src
    la s1, dst
    la a0, fill
    vl8re64.v v8, (a0)
    vl8re64.v v16, (a0)
    vl8re64.v v24, (a0)
    la a0, masks
    vl1re8.v v0, (a0)

    FF 8, 8, 8, 512, 3, 5, 8
    FF 16, 1, 16, 32, 2, 1000, 16
    FF 32, f2, 32, 8, 4088, 2000, 17
    FF 64, 4, 64, 32, 4064, 3000, 24
    FF 8, 1, 32, 64, 4, 4000, 8
    FF 64, 1, 16, 8, 6, 5000, 18
    FF 32, 8, 32, 128, 0, 6000, 8, 1
    FF 16, 2, 8, 64, 1, 7000, 20, 1, 9
    FF 8, 1, 64, 40, 8, 7504, 24, 0, 39

    FFSEG 2, 32, 4, 32, 64, 0, 8000
    FFSEG 3, 16, 1, 16, 32, 4094, 9000
    FFSEG 4, 8, 2, 8, 100, 1, 9600
    FFSEG 8, 64, 1, 64, 8, 8, 10000
    FFSEG 5, 8, f2, 16, 30, 2, 10800, 1
    FFSEG 7, 32, 1, 32, 16, 4, 11400, 1, 6
    FFSEG 6, 16, f2, 8, 16, 4090, 12000, 0, 3

    la a1, dump
    vs8r.v v8, (a1)
    addi a1, a1, 512
    vs8r.v v16, (a1)
    addi a1, a1, 512
    vs8r.v v24, (a1)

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
src:
    .set index, 0
    .rept 1024
    .dword (index * 0x9e3779b97f4a7c15 + 0x0123456789abcdef) & 0xffffffffffffffff
    .set index, index + 1
    .endr
dst:
    .set index, 0
    .rept 1664
    .dword 0xa5a5a5a500000000 | index
    .set index, index + 1
    .endr
fill:
    .set index, 0
    .rept 64
    .dword (index * 0x5851f42d4c957f2d + 0x14057b7ef767814f) & 0xffffffffffffffff
    .set index, index + 1
    .endr
masks:
    .dword 0x6db6db6dbbf7ddef, 0x123456789abcdef0, 0xf0f0f0f00ff00ff0, 0x8000000000000001
    .dword 0xfedcba9876543210, 0x5555aaaa5555aaaa, 0x0000ffffffff0000, 0xc3c3c3c33c3c3c3c
dump:
    .rept 192
    .dword 0
    .endr
    .balign 64
data_end:
