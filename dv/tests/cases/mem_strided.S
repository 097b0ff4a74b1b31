# strided loads and stores at every EEW against several SEW and LMUL settings

    .option norvc
    .text
    .globl _start

# One strided load and its store back with the same stride. SOFF and DOFF place the
# first element in src and dst; a negative stride starts near the end of a buffer.
.macro LS sew, lmul, eew, avl, stride, soff, doff, vd, masked=0, vstart=0
    li a5, \avl
    vsetvli t0, a5, e\sew, m\lmul, tu, mu
    li t1, \stride
    li t2, \soff
    add a0, s0, t2
    li t2, \doff
    add a1, s1, t2
    .if \vstart
    li t2, \vstart
    csrw vstart, t2
    .endif
    .if \masked
    vlse\eew\().v v\vd, (a0), t1, v0.t
    vsse\eew\().v v\vd, (a1), t1, v0.t
    .else
    vlse\eew\().v v\vd, (a0), t1
    vsse\eew\().v v\vd, (a1), t1
    .endif
.endm

_start:
    # every register starts from a known pattern, v0 holds the mask
    la s0, src
    la s1, dst
    la a0, fill
    vl8re64.v v8, (a0)
    vl8re64.v v16, (a0)
    vl8re64.v v24, (a0)
    la a0, masks
    vl1re8.v v0, (a0)

    # positive strides, one element per stride
    LS 8, 1, 8, 64, 3, 0, 0, 8
    LS 8, 2, 16, 100, 6, 512, 512, 8
    LS 8, 1, 32, 64, 36, 1024, 1024, 8
    LS 8, f2, 64, 32, 40, 4096, 4096, 8
    LS 16, 1, 16, 32, 128, 64, 2048, 16
    LS 16, 4, 32, 128, 12, 0, 6144, 8
    LS 16, f4, 8, 8, 1, 3000, 3000, 16
    LS 32, 8, 32, 128, 64, 0, 0, 8
    LS 32, 2, 64, 32, 264, 8, 8000, 16
    LS 32, f2, 16, 3, 4098, 2, 2, 24
    LS 64, 8, 64, 64, 8, 256, 12288, 8
    LS 64, 1, 8, 8, 1025, 5, 7, 24
    LS 64, 4, 16, 29, 510, 30, 32, 16

    # strides that cross pages on every element
    LS 32, 1, 32, 4, 4100, 12, 16, 8
    LS 8, 4, 8, 30, 511, 1, 3, 16

    # negative strides
    LS 8, 1, 8, 64, -1, 4000, 4000, 8
    LS 16, 2, 32, 64, -72, 8000, 14000, 8
    LS 32, 4, 64, 64, -8, 9000, 10000, 16
    LS 64, 2, 64, 4, -4104, 16376, 16376, 24
    LS 16, 8, 16, 128, -2, 1000, 15000, 8

    # zero stride through a register and through x0: a load is a splat, and every
    # element stored is that same value, so the store ends the same in any order
    li a5, 19
    vsetvli t0, a5, e32, m2, tu, mu
    addi a0, s0, 48
    li t1, 0
    vlse32.v v8, (a0), t1
    vlse32.v v10, (a0), x0
    addi a1, s1, 96
    vsse32.v v8, (a1), x0
    addi a1, s1, 104
    vsse32.v v10, (a1), t1
    li a5, 7
    vsetvli t0, a5, e8, m1, tu, mu
    addi a0, s0, 301
    vlse8.v v12, (a0), x0, v0.t
    addi a0, s0, 304
    vlse64.v v16, (a0), x0
    li a5, 5
    vsetvli t0, a5, e64, m1, tu, mu
    addi a0, s0, 304
    vlse64.v v17, (a0), x0

    # masked, tail undisturbed, and restarted from a nonzero vstart
    LS 8, 1, 8, 60, 5, 100, 100, 8, 1
    LS 16, 2, 16, 64, -6, 7000, 7000, 8, 1
    LS 32, 1, 32, 16, 20, 40, 9600, 24, 1
    LS 64, 8, 64, 64, 16, 0, 6144, 8, 1
    LS 32, 4, 8, 64, 7, 11, 13, 16, 0, 9
    LS 16, 1, 64, 32, 24, 16, 4000, 24, 1, 5
    LS 8, 4, 16, 250, -4, 8190, 8190, 16, 1, 200
    LS 64, 1, 32, 8, 1020, 4, 8, 8, 0, 7

    # store the registers so that every written byte reaches the final state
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
    .rept 2048
    .dword (index * 0x9e3779b97f4a7c15 + 0x0123456789abcdef) & 0xffffffffffffffff
    .set index, index + 1
    .endr
dst:
    .set index, 0
    .rept 2048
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
