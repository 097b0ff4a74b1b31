# segment loads and stores, unit-stride, strided and indexed, NF 2 to 8

    .option norvc
    .text
    .globl _start

# Unit-stride segments into v8 and back out to dst
.macro SU nf, sew, lmul, eew, avl, soff, doff, masked=0, vstart=0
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
    vlseg\nf\()e\eew\().v v8, (a0), v0.t
    vsseg\nf\()e\eew\().v v8, (a1), v0.t
    .else
    vlseg\nf\()e\eew\().v v8, (a0)
    vsseg\nf\()e\eew\().v v8, (a1)
    .endif
.endm

# Strided segments
.macro SS nf, sew, lmul, eew, avl, stride, soff, doff, masked=0, vstart=0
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
    vlsseg\nf\()e\eew\().v v8, (a0), t1, v0.t
    vssseg\nf\()e\eew\().v v8, (a1), t1, v0.t
    .else
    vlsseg\nf\()e\eew\().v v8, (a0), t1
    vssseg\nf\()e\eew\().v v8, (a1), t1
    .endif
.endm

# Indexed segments, index group v16 from TABLE, KIND u or o
.macro SX kind, nf, sew, lmul, ieew, avl, table, soff, doff, masked=0, vstart=0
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
    vl\kind\()xseg\nf\()ei\ieew\().v v8, (a0), v16, v0.t
    vs\kind\()xseg\nf\()ei\ieew\().v v8, (a1), v16, v0.t
    .else
    vl\kind\()xseg\nf\()ei\ieew\().v v8, (a0), v16
    vs\kind\()xseg\nf\()ei\ieew\().v v8, (a1), v16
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

    # unit-stride
    SU 2, 32, 4, 32, 64, 0, 0
    SU 3, 16, 2, 16, 64, 6, 2
    SU 4, 8, 2, 8, 100, 1, 3
    SU 5, 64, 1, 64, 8, 8, 16
    SU 6, 32, 1, 32, 16, 12, 4
    SU 7, 16, f2, 16, 16, 2, 10
    SU 8, 8, 1, 8, 64, 5, 0
    SU 8, 64, 1, 8, 8, 0, 3
    SU 2, 8, f2, 64, 32, 16, 8
    SU 4, 16, 1, 32, 32, 4, 4000
    SU 3, 32, 1, 8, 16, 4090, 4093

    # strided, with gaps, negative, across pages and zero stride (load only)
    SS 2, 32, 2, 32, 32, 16, 0, 0
    SS 3, 16, 1, 16, 32, 100, 2, 4
    SS 4, 64, 2, 64, 16, -40, 8000, 9000
    SS 5, 8, 1, 8, 64, 7, 3, 1
    SS 6, 16, 1, 16, 3, 4106, 2, 6
    SS 7, 32, 1, 32, 16, 28, 4, 8
    SS 8, 64, 1, 64, 8, 72, 8, 16
    SS 8, 16, f4, 8, 8, -9, 700, 900
    li a5, 100
    vsetvli t0, a5, e8, m2, tu, mu
    vlsseg2e16.v v8, (s0), x0
    addi a1, s1, 2
    vsseg2e16.v v8, (a1)

    # indexed
    SX u, 2, 32, 2, 16, 32, ix16s, 0, 0
    SX o, 3, 16, 1, 8, 32, ix8, 2, 2
    SX u, 4, 64, 2, 32, 16, ix32s, 0, 8
    SX o, 5, 8, 1, 64, 16, ix64, 1, 3
    SX u, 6, 16, 1, 16, 32, ix16s, 4, 6
    SX o, 7, 32, 1, 32, 16, ix32s, 0, 4
    SX u, 8, 64, 1, 64, 8, ix64s, 0, 0
    SX o, 2, 8, 4, 8, 128, ix8, 3, 5
    SX u, 8, 8, 1, 8, 32, ix8, 0, 0

    # masked and restarted from a nonzero vstart
    SU 2, 16, 2, 16, 64, 2, 6, 1
    SU 4, 32, 2, 32, 32, 0, 48, 1, 5
    SU 8, 8, 1, 8, 64, 0, 2, 0, 33
    SS 3, 64, 1, 64, 8, 40, 8, 8, 1
    SS 2, 8, 4, 8, 200, -3, 900, 1200, 1, 150
    SX o, 4, 16, 1, 16, 32, ix16s, 2, 2, 1
    SX u, 2, 32, 1, 64, 16, ix64s, 4, 0, 1, 7
    SX o, 3, 8, 2, 16, 100, ix16s, 1, 1, 0, 60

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
    .rept 8
    .dword 0x0f1e2d3c4b5a6978
    .endr
dst:
    .set index, 0
    .rept 2048
    .dword 0xa5a5a5a500000000 | index
    .set index, index + 1
    .endr
    .rept 8
    .dword 0
    .endr

# index tables, 512 bytes each: offsets 8 or 64 bytes apart, so that the segments of
# one unordered store never overlap
ix8:
    .set index, 0
    .rept 512
    .byte ((index * 37) % 32) * 8
    .set index, index + 1
    .endr
ix16s:
    .set index, 0
    .rept 256
    .hword ((index * 613) % 255) * 64
    .set index, index + 1
    .endr
ix32s:
    .set index, 0
    .rept 128
    .word ((index * 613 + 5) % 255) * 64
    .set index, index + 1
    .endr
ix64:
    .set index, 0
    .rept 64
    .dword ((index * 97 + 3) % 1024) * 8
    .set index, index + 1
    .endr
ix64s:
    .set index, 0
    .rept 64
    .dword ((index * 97 + 3) % 255) * 64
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
