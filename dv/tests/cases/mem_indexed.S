# indexed loads and stores, ordered and unordered, index EEW 8 to 64 against every SEW

    .option norvc
    .text
    .globl _start

# An indexed load into v8 and its store back through the same indices. The index
# group is v16, read from TABLE by a whole-register load. KIND is u or o.
.macro IX kind, sew, lmul, ieew, avl, table, soff, doff, masked=0, vstart=0
    li a5, \avl
    vsetvli t0, a5, e\sew, m\lmul, tu, mu
    la a2, \table
    vl8re\ieew\().v v16, (a2)
    li t2, \soff
    add a0, s0, t2
    li t2, \doff
    add a1, s1, t2
    .if \vstart
    li t2, \vstart
    csrw vstart, t2
    .endif
    .if \masked
    vl\kind\()xei\ieew\().v v8, (a0), v16, v0.t
    vs\kind\()xei\ieew\().v v8, (a1), v16, v0.t
    .else
    vl\kind\()xei\ieew\().v v8, (a0), v16
    vs\kind\()xei\ieew\().v v8, (a1), v16
    .endif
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

    # unordered, every index EEW against every SEW
    IX o, 8, 1, 8, 64, ix8, 0, 0
    IX u, 8, 1, 16, 64, ix16, 5, 3
    IX u, 8, 2, 32, 128, ix32, 1, 7
    IX u, 8, f2, 64, 32, ix64, 64, 0
    IX u, 16, 1, 8, 32, ix8, 2, 4
    IX u, 16, 4, 16, 128, ix16, 6, 8
    IX u, 16, 2, 64, 64, ix64, 0, 2
    IX u, 32, 1, 8, 16, ix8, 4, 8
    IX u, 32, 8, 16, 128, ix16, 0, 4
    IX u, 32, 4, 32, 64, ix32, 8, 12
    IX u, 32, 2, 64, 32, ix64, 4, 0
    IX u, 64, 1, 8, 8, ix8, 0, 8
    IX u, 64, 8, 32, 64, ix32, 8, 16
    IX u, 64, 4, 64, 32, ix64, 16, 0

    # ordered
    IX o, 8, 4, 8, 256, ix8, 7, 1
    IX o, 16, f2, 16, 16, ix16, 10, 12
    IX o, 32, 2, 16, 32, ix16, 12, 4
    IX o, 32, f2, 64, 8, ix64, 0, 0
    IX o, 64, 2, 16, 16, ix16, 8, 24
    IX o, 64, 8, 64, 64, ix64, 0, 8
    IX o, 16, 4, 32, 100, ix32, 2, 2

    # repeated indices: ordered stores end with the last element
    IX o, 32, 1, 8, 16, rep8, 0, 0
    IX o, 64, 1, 16, 8, rep16, 8, 8

    # masked and restarted from a nonzero vstart
    IX u, 8, 1, 8, 32, ix8, 3, 9, 1
    IX o, 16, 2, 32, 64, ix32, 0, 6, 1
    IX u, 32, 4, 16, 64, ix16, 4, 4, 1, 17
    IX o, 64, 8, 8, 64, ix8, 0, 0, 1
    IX o, 32, 1, 64, 16, ix64, 12, 0, 0, 9
    IX u, 16, 4, 8, 128, ix8w, 0, 6, 1, 100

    # indices zero-extended to 64 bits and wrapped: each table adds 2^(EEW-1)
    # (2^64 - 4096 for EEW 64) and the base takes it off again
    li a5, 16
    vsetvli t0, a5, e8, m1, tu, mu
    la a2, wx8
    vl1re8.v v16, (a2)
    li t2, -0x80
    add a0, s0, t2
    vluxei8.v v9, (a0), v16
    add a1, s1, t2
    vsoxei8.v v9, (a1), v16
    li a5, 32
    vsetvli t0, a5, e16, m1, tu, mu
    la a2, wx16
    vl1re16.v v16, (a2)
    li t2, -0x8000
    add a0, s0, t2
    vloxei16.v v10, (a0), v16
    add a1, s1, t2
    vsuxei16.v v10, (a1), v16
    li a5, 16
    vsetvli t0, a5, e32, m1, tu, mu
    la a2, wx32
    vl1re32.v v16, (a2)
    li t2, -0x80000000
    add a0, s0, t2
    vluxei32.v v11, (a0), v16
    add a1, s1, t2
    vsuxei32.v v11, (a1), v16
    li a5, 8
    vsetvli t0, a5, e64, m1, tu, mu
    la a2, wx64
    vl1re64.v v16, (a2)
    li t2, 0x1000
    add a0, s0, t2
    vluxei64.v v12, (a0), v16
    add a1, s1, t2
    vsoxei64.v v12, (a1), v16

    # destination on its own index group at equal EEW
    li a5, 16
    vsetvli t0, a5, e32, m1, tu, mu
    la a2, ix32
    vl1re32.v v20, (a2)
    vluxei32.v v20, (s0), v20
    vse32.v v20, (s1)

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

# index tables, 512 bytes each, offsets that are multiples of 8
ix8:
    .set index, 0
    .rept 512
    .byte ((index * 37) % 32) * 8
    .set index, index + 1
    .endr
ix8w:
    .set index, 0
    .rept 512
    .byte ((index * 37) % 128) * 2
    .set index, index + 1
    .endr
ix16:
    .set index, 0
    .rept 256
    .hword ((index * 613) % 1024) * 8
    .set index, index + 1
    .endr
ix32:
    .set index, 0
    .rept 128
    .word ((index * 613 + 5) % 1024) * 8
    .set index, index + 1
    .endr
ix64:
    .set index, 0
    .rept 64
    .dword ((index * 97 + 3) % 1024) * 8
    .set index, index + 1
    .endr
rep8:
    .set index, 0
    .rept 512
    .byte ((index * 5) % 3) * 8
    .set index, index + 1
    .endr
rep16:
    .set index, 0
    .rept 256
    .hword ((index * 7) % 5) * 8
    .set index, index + 1
    .endr
wx8:
    .set index, 0
    .rept 64
    .byte 0x80 + ((index * 37) % 16) * 8
    .set index, index + 1
    .endr
wx16:
    .set index, 0
    .rept 32
    .hword 0x8000 + ((index * 613) % 1024) * 8
    .set index, index + 1
    .endr
wx32:
    .set index, 0
    .rept 16
    .word 0x80000000 + ((index * 613) % 1024) * 8
    .set index, index + 1
    .endr
wx64:
    .set index, 0
    .rept 8
    .dword 0xfffffffffffff000 + ((index * 97) % 1024) * 8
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
