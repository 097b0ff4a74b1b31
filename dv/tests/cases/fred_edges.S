# Ordered FP sums, minimum and maximum on overflowing, tiny, cancelling and special data

    .option norvc

    # v8 restored from fill, vd = v8 from vs2 = v16 and vs1 = v24, v8 stored at s0, then
    # the flags are read and cleared so that each reduction's flags are checked alone
    .macro fred op, sew, lmul, avl, mask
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
    fsflags t3, zero
    .endm

    # vs2 from a table at an element offset, vs1 from the table's scalar
    .macro sources table, offset, scalar
    la a0, \table + \offset
    vl8re8.v v16, (a0)
    la a0, \scalar
    vl1re8.v v24, (a0)
    .endm

    # One rounding mode: the ordered sum, a minimum or maximum, and the widening sum
    .macro mode rm, sew, lmul, avl, mask, minmax, wide
    fsrmi \rm
    fred vfredosum.vs, \sew, \lmul, \avl, \mask
    fred \minmax, \sew, \lmul, \avl, \mask
    .ifc \wide,w
    fred vfwredosum.vs, \sew, \lmul, \avl, \mask
    .endif
    .endm

    # A table in all five rounding modes, each at its own LMUL, vl and window of the table
    .macro table name, sew, bytes, wide, l1, l2, l3, l4, l5
    sources \name, 0, \name\()_scalar
    mode 0, \sew, m1, \l1, u, vfredmin.vs, \wide
    sources \name, 3 * \bytes, \name\()_scalar
    mode 1, \sew, m2, \l2, m, vfredmax.vs, \wide
    sources \name, 24 * \bytes, \name\()_scalar
    mode 2, \sew, m4, \l3, u, vfredmin.vs, \wide
    sources \name, 40 * \bytes, \name\()_scalar
    mode 3, \sew, m8, \l4, m, vfredmax.vs, \wide
    sources \name, 101 * \bytes, \name\()_scalar
    .ifc \sew,e64
    mode 4, \sew, m1, \l5, m, vfredmin.vs, \wide
    .else
    mode 4, \sew, mf2, \l5, m, vfredmin.vs, \wide
    .endif
    .endm

    .text
    .globl _start
_start:
    la s0, out
    la s2, fill
    la a0, masks
    vl1re8.v v0, (a0)

    .irp kind, ovf, tiny, cancel, sparse
    table \kind\()16, e16, 2, w, 31, 45, 77, 201, 13
    table \kind\()32, e32, 4, w, 13, 29, 59, 125, 7
    table \kind\()64, e64, 8, n, 7, 13, 29, 61, 3
    .endr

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
    .byte 0x5c ^ i
    .set i, i + 1
    .endr

    # Element i of a table comes from a hash of i. Formats: directive, exponent bias,
    # largest finite exponent, mantissa bits.
    .macro hash index
    .set h, ((\index * 0x9e3779b1) ^ ((\index >> 3) * 0x85ebca6b)) & 0xffffffff
    .endm

    .macro mant bits
    .if \bits == 52
    .set m, (h * 0x2545f491) & 0xfffffffffffff
    .else
    .set m, h & ((1 << \bits) - 1)
    .endif
    .endm

    # Near the largest finite value, one in eight negative
    .macro ovf_table kind, count, width, bias, top, bits
    .set i, 0
    .rept \count
    hash i
    mant \bits
    .set s, ((h >> 29) == 0)
    \kind (s << (\width - 1)) | ((\top - ((h >> 20) % 3)) << \bits) | m
    .set i, i + 1
    .endr
    .endm

    # Subnormals and the smallest normals of both signs
    .macro tiny_table kind, count, width, bias, top, bits
    .set i, 0
    .rept \count
    hash i
    mant \bits
    \kind ((h >> 31) << (\width - 1)) | (((h >> 20) % 3) << \bits) | m
    .set i, i + 1
    .endr
    .endm

    # Large values, their exact negations, small values and middling ones
    .macro cancel_table kind, count, width, bias, top, bits
    .set i, 0
    .rept \count
    .set k, i % 4
    .if k == 1
    hash (i - 1)
    .else
    hash i
    .endif
    mant \bits
    .set s, h >> 31
    .if k == 0
    \kind (s << (\width - 1)) | ((\bias + \bits + 1 + ((h >> 20) % 3)) << \bits) | m
    .elseif k == 1
    \kind ((1 - s) << (\width - 1)) | ((\bias + \bits + 1 + ((h >> 20) % 3)) << \bits) | m
    .elseif k == 2
    \kind (s << (\width - 1)) | ((\bias - ((h >> 20) % 5)) << \bits) | m
    .else
    \kind (s << (\width - 1)) | ((\bias + ((h >> 20) % 8)) << \bits) | m
    .endif
    .set i, i + 1
    .endr
    .endm

    # Normal values with NaNs, infinities and zeros now and then
    .macro sparse_table kind, count, width, bias, top, bits
    .set i, 0
    .rept \count
    hash i
    mant \bits
    .set s, h >> 31
    .set inf, (\top + 1) << \bits
    .if i % 97 == 60
    \kind inf | (1 << (\bits - 1))
    .elseif i % 89 == 40
    \kind inf | (1 << (\bits - 3)) | 1
    .elseif i % 53 == 20
    \kind inf
    .elseif i % 59 == 33
    \kind (1 << (\width - 1)) | inf
    .elseif i % 13 == 7
    \kind 1 << (\width - 1)
    .elseif i % 17 == 2
    \kind 0
    .else
    \kind (s << (\width - 1)) | ((\bias - 6 + ((h >> 20) % 13)) << \bits) | m
    .endif
    .set i, i + 1
    .endr
    .endm

    .irp kind, ovf, tiny, cancel, sparse
    .balign 64
\kind\()16:
    \kind\()_table .hword, 512, 16, 15, 30, 10
    .balign 64
\kind\()32:
    \kind\()_table .word, 256, 32, 127, 254, 23
    .balign 64
\kind\()64:
    \kind\()_table .dword, 128, 64, 1023, 2046, 52
    .endr

    # The scalar of each table: element 0 at SEW, and the same bits read at 2 x SEW
    .balign 64
ovf16_scalar:
    .dword 0x4780780047807800
    .balign 64
tiny16_scalar:
    .dword 0x8001000380010003
    .balign 64
cancel16_scalar:
    .dword 0x4b00c1004b00c100
    .balign 64
sparse16_scalar:
    .dword 0x8000800080008000
    .balign 64
ovf32_scalar:
    .dword 0x47e000007f000000
    .balign 64
tiny32_scalar:
    .dword 0x8000000000000005
    .balign 64
cancel32_scalar:
    .dword 0x41700000c0200000
    .balign 64
sparse32_scalar:
    .dword 0x8000000080000000
    .balign 64
ovf64_scalar:
    .dword 0x7fe0000000000000
    .balign 64
tiny64_scalar:
    .dword 0x0000000000000007
    .balign 64
cancel64_scalar:
    .dword 0xc004000000000000
    .balign 64
sparse64_scalar:
    .dword 0x8000000000000000
    .balign 64
masks:
    .set i, 0
    .rept 64
    .byte ((i * 0xb5 + 0x17) ^ (i >> 2)) & 0xff
    .set i, i + 1
    .endr
    .balign 64
out:
    .space 64 * 170
    .balign 64
data_end:
